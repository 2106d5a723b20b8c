// Maintenance commands of a bank. A command from the register block, or one
// that must run again here, enters the pipeline through the bank's local
// ingress slot as a MAINT request, and the tag pipeline decides it like any
// request (stale forwarding, parking, busy lines). We collect its outcome from
// stage C or from the eviction buffer and report it to the register block, or
// send MAINT_DONE to the line's OS home bank. A command by set and way first
// reads the named way and then the inverse entry of its frame with two probe
// passes, and then runs by address on that line, or, when the way belongs to
// a frame being swapped, on the line that the way held before the swap. A way
// that the swap reserved for an arriving line held none, so such a command
// ends at once.
module zl2_maint #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    s_maint_valid,
    s_maint_op,
    s_maint_setway,
    s_maint_addr,
    s_maint_set,
    s_maint_way,
    m_maint_done_valid,
    m_maint_done_flags,
    m_maint_done_cause,
    m_slot_valid,
    m_slot_ready,
    m_slot_flit,
    res_valid,
    res_code,
    res_found,
    res_poisoned,
    res_cause,
    res_addr,
    res_cpn,
    res_aux,
    res_way_valid,
    res_way_tag,
    res_occupant,
    res_no_occupant,
    res_lock_set,
    res_way_held,
    res_set_locked,
    probe_set,
    probe_way,
    probe_reserved,
    lock_valid,
    lock_frame,
    swap_cmd_take,
    swap_page_out,
    swap_page_in,
    ev_valid,
    ev_written,
    ev_cause,
    s_done_valid,
    s_done_flit,
    m_done_valid,
    m_done_ready,
    m_done_flit,
    m_err_valid,
    m_err_ready,
    m_err_addr
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  // Register block
  input s_maint_valid;
  input [MAINT_OP_W-1:0] s_maint_op;
  input s_maint_setway;
  input [LINE_ADDR_W-1:0] s_maint_addr;
  input [SET_W-1:0] s_maint_set;
  input [WAY_W-1:0] s_maint_way;
  output m_maint_done_valid;
  output [MAINT_FLAGS_W-1:0] m_maint_done_flags;
  output [MAINT_CAUSE_W-1:0] m_maint_done_cause;
  // Local ingress slot
  output m_slot_valid;
  input m_slot_ready;
  output [CF_W-1:0] m_slot_flit;
  // Outcome at stage C
  input res_valid;
  input [1:0] res_code;
  input res_found;
  input res_poisoned;
  input [MAINT_CAUSE_W-1:0] res_cause;
  input [LINE_ADDR_W-1:0] res_addr;
  input [CPN_W-1:0] res_cpn;
  input [CTRL_AUX_W-1:0] res_aux;
  input res_way_valid;
  input [TAG_W-1:0] res_way_tag;
  input [PAGE_W-1:0] res_occupant;
  input res_no_occupant;
  input [1:0] res_lock_set;
  input res_way_held;
  input res_set_locked;
  // Line mover's mark of the named way, reserved before the lock
  output [SET_W-1:0] probe_set;
  output [WAY_W-1:0] probe_way;
  input probe_reserved;
  // Swap locks and the pages of the line mover's command
  input [1:0] lock_valid;
  input [2*CPN_W-1:0] lock_frame;
  input swap_cmd_take;
  input [PAGE_W-1:0] swap_page_out;
  input [PAGE_W-1:0] swap_page_in;
  // Outcome of the eviction buffer
  input ev_valid;
  input ev_written;
  input [MAINT_CAUSE_W-1:0] ev_cause;
  // MAINT_DONE in and out
  input [1:0] s_done_valid;
  input [2*CF_W-1:0] s_done_flit;
  output m_done_valid;
  input m_done_ready;
  output [CF_W-1:0] m_done_flit;
  // Poisoned line removed, for the error log
  output m_err_valid;
  input m_err_ready;
  output [LINE_ADDR_W-1:0] m_err_addr;

  // aux[2] by set and way, aux[3] probe, aux[7:4] the probed way
  localparam MAINT_AUX_SETWAY = 2;
  localparam MAINT_AUX_WAY_LSB = 4;

  localparam [1:0] MC_DONE = 2'd0;
  localparam [1:0] MC_EVICT = 2'd1;
  localparam [1:0] MC_PROBE = 2'd2;
  localparam [1:0] MC_REPASS = 2'd3;

  localparam [1:0] P_IDLE = 2'd0;
  localparam [1:0] P_WAY = 2'd1;
  localparam [1:0] P_FRAME = 2'd2;

  wire [BANK_W-1:0] own_bank = bank_id;
  wire [STOP_W-1:0] own_bank_wide = widen_bank(bank_id);
  wire [  EP_W-1:0] own_ep = bank_ep(own_bank_wide);

  // A probe looks up a page homed elsewhere, so its remap answer comes from
  // the inverse table alone
  wire [PAGE_W-1:0] probe_page = {{(PAGE_W - BANK_W) {1'b0}}, ~own_bank};

  function automatic [CF_W-1:0] maint_flit;
    input [LINE_ADDR_W-1:0] addr;
    input [CPN_W-1:0] cpn;
    input [CTRL_AUX_W-1:0] aux;
    begin
      maint_flit = {
        LANE_REQ, own_ep, own_ep, OP_MAINT, {CORE_W{1'b0}}, {TXN_W{1'b0}}, addr, cpn, aux
      };
    end
  endfunction

  // Command by set and way
  reg [1:0] probe_state_reg;
  reg [MAINT_OP_W-1:0] probe_op_reg;
  reg [SET_W-1:0] probe_set_reg;
  reg [WAY_W-1:0] probe_way_reg;
  reg [CPN_W-1:0] probe_frame_reg;

  wire [CTRL_AUX_W-1:0] setway_aux = {{(CTRL_AUX_W - MAINT_OP_W - 1) {1'b0}}, 1'b1, probe_op_reg};
  wire [CTRL_AUX_W-1:0] probe_aux = {
    {(CTRL_AUX_W - MAINT_AUX_WAY_LSB - WAY_W) {1'b0}}, probe_way_reg, 2'b11, probe_op_reg
  };
  wire [CTRL_AUX_W-1:0] new_probe_aux = {
    {(CTRL_AUX_W - MAINT_AUX_WAY_LSB - WAY_W) {1'b0}}, s_maint_way, 2'b11, s_maint_op
  };

  // Frame of a tag in a set of this bank. The shifts keep this legal when a
  // page set is a single set.
  function automatic [CPN_W-1:0] frame_of;
    input [TAG_W-1:0] tag;
    input [SET_W-1:0] set;
    reg [CPN_W-1:0] tag_wide;
    reg [CPN_W-1:0] set_wide;
    begin
      tag_wide = {{(CPN_W - TAG_W) {1'b0}}, tag};
      set_wide = {{(CPN_W - SET_W) {1'b0}}, set};
      frame_of = (tag_wide << (BANK_W + PAGE_SET_W)) | ((set_wide >> LINE_IN_PAGE_W) << BANK_W)
          | {{(CPN_W - BANK_W) {1'b0}}, own_bank};
    end
  endfunction

  wire [CPN_W-1:0] new_probe_cpn = frame_of({TAG_W{1'b0}}, s_maint_set);
  wire [LINE_IN_PAGE_W-1:0] probe_line = probe_set_reg[LINE_IN_PAGE_W-1:0];
  wire [CPN_W-1:0] way_frame = frame_of(res_way_tag, probe_set_reg);
  wire [TAG_W-1:0] frame_tag = probe_frame_reg[CPN_W-1:CPN_W-TAG_W];

  wire probe_result = res_valid && res_code == MC_PROBE;
  wire way_result = probe_result && probe_state_reg == P_WAY;
  wire frame_result = probe_result && probe_state_reg == P_FRAME;
  wire frame_gone = !res_way_valid || res_way_tag != frame_tag || res_no_occupant;

  // The first probe names no real frame, so only its tag check counts
  wire probe_clean = way_result ? res_cause != MAINT_CAUSE_TAG_PARITY : res_cause == MAINT_CAUSE_NONE;

  // Pages that leave the two lock frames, copied as the mover takes them
  reg [PAGE_W-1:0] swap_page_reg[0:1];

  always @(posedge clk) begin
    if (swap_cmd_take) begin
      swap_page_reg[0] <= swap_page_out;
      swap_page_reg[1] <= swap_page_in;
    end
  end

  // Way of a locked frame. Either it holds a line under the frame's tag, or
  // the swap has taken its line out, so the mover holds the way and the frame
  // has no line left in the set.
  wire [CPN_W-1:0] lock_frame_0 = lock_frame[0+:CPN_W];
  wire [CPN_W-1:0] lock_frame_1 = lock_frame[CPN_W+:CPN_W];
  wire way_emptied = !res_way_valid && res_way_held && !res_set_locked;
  wire [1:0] way_tag_locked = {
    res_way_tag == lock_frame_1[CPN_W-1:CPN_W-TAG_W],
    res_way_tag == lock_frame_0[CPN_W-1:CPN_W-TAG_W]
  };

  // A way that the mover reserved before the lock was empty at the lock, and
  // at most the arriving line has been put there since. Such a way would
  // otherwise pass for an emptied one, or for one holding the frame's line,
  // and send the command after a line that never sat in it.
  reg way_reserved_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      way_reserved_reg <= 1'b0;
    end else begin
      way_reserved_reg <= probe_reserved;
    end
  end

  wire way_reserved = probe_clean && way_reserved_reg && res_lock_set != 2'b00
      && (!res_way_valid || |(way_tag_locked & res_lock_set));
  wire [1:0] way_locked = res_lock_set & (res_way_valid ? way_tag_locked : {2{way_emptied}})
      & {2{!way_reserved}};

  // Such a way sends the frame probe to the lock frame, and the last pass
  // after the line that left it. An emptied way in a set that both frames of a
  // one-bank swap cover could have held either line, so that probe runs again
  // after the unlock.
  wire follow = probe_result && probe_clean && way_locked[0] != way_locked[1];
  wire swap_wait = probe_result && probe_clean && &way_locked;
  wire follow_side = way_locked[1];
  wire [CPN_W-1:0] follow_frame = follow_side ? lock_frame_1 : lock_frame_0;
  wire reserved_finish = probe_result && way_reserved;
  wire way_next = way_result && !follow && !swap_wait && !way_reserved;
  wire frame_next = frame_result && !follow && !swap_wait && !way_reserved;

  // Local slot
  reg slot_valid_reg;
  reg [CF_W-1:0] slot_flit_reg;
  reg unlock_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
      probe_state_reg <= P_IDLE;
      unlock_wait_reg <= 1'b0;
    end else begin
      if (m_slot_ready) begin
        slot_valid_reg <= 1'b0;
      end

      if (s_maint_valid && s_maint_setway) begin
        slot_valid_reg <= 1'b1;
        probe_state_reg <= P_WAY;
      end else if (s_maint_valid) begin
        slot_valid_reg <= 1'b1;
      end

      if (way_next) begin
        slot_valid_reg <= probe_clean && res_way_valid;
        probe_state_reg <= (probe_clean && res_way_valid) ? P_FRAME : P_IDLE;
      end

      if (frame_next) begin
        slot_valid_reg <= probe_clean && !frame_gone;
        probe_state_reg <= P_IDLE;
      end

      if (reserved_finish) begin
        slot_valid_reg <= 1'b0;
        probe_state_reg <= P_IDLE;
      end

      if (follow) begin
        slot_valid_reg <= 1'b1;
        probe_state_reg <= way_result ? P_FRAME : P_IDLE;
      end

      if (swap_wait) begin
        unlock_wait_reg <= 1'b1;
      end else if (unlock_wait_reg && lock_valid == 2'b00) begin
        slot_valid_reg <= 1'b1;
        unlock_wait_reg <= 1'b0;
      end

      if (res_valid && res_code == MC_REPASS) begin
        slot_valid_reg <= 1'b1;
      end
    end

    if (s_maint_valid) begin
      probe_op_reg <= s_maint_op;
      probe_set_reg <= s_maint_set;
      probe_way_reg <= s_maint_way;
    end
    if (way_result) begin
      probe_frame_reg <= follow ? follow_frame : way_frame;
    end

    if (s_maint_valid && s_maint_setway) begin
      slot_flit_reg <=
          maint_flit({probe_page, s_maint_set[LINE_IN_PAGE_W-1:0]}, new_probe_cpn, new_probe_aux);
    end else if (s_maint_valid) begin
      slot_flit_reg <= maint_flit(
          s_maint_addr,
          {
            1'b0, s_maint_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W]
          },
          {
            {(CTRL_AUX_W - MAINT_OP_W) {1'b0}}, s_maint_op
          }
      );
    end else if (follow && way_result) begin
      slot_flit_reg <= maint_flit({probe_page, probe_line}, follow_frame, probe_aux);
    end else if (follow) begin
      slot_flit_reg <=
          maint_flit({swap_page_reg[follow_side], probe_line}, follow_frame, setway_aux);
    end else if (way_next) begin
      slot_flit_reg <= maint_flit({probe_page, probe_line}, way_frame, probe_aux);
    end else if (frame_next) begin
      slot_flit_reg <= maint_flit({res_occupant, probe_line}, probe_frame_reg, setway_aux);
    end else if (res_valid && res_code == MC_REPASS) begin
      slot_flit_reg <= maint_flit(res_addr, res_cpn, res_aux);
    end
  end

  assign probe_set = probe_set_reg;
  assign probe_way = probe_way_reg;

  assign m_slot_valid = slot_valid_reg;
  assign m_slot_flit = slot_flit_reg;

  // Outcomes. A command that left its line to the eviction buffer finishes
  // with the buffer's report.
  reg ev_wait_reg;
  reg [LINE_ADDR_W-1:0] wait_addr_reg;
  reg wait_setway_reg;
  reg wait_removal_reg;
  reg wait_found_reg;
  reg wait_poisoned_reg;
  reg [MAINT_CAUSE_W-1:0] wait_cause_reg;

  wire res_setway = res_aux[MAINT_AUX_SETWAY];
  wire res_removal = res_aux[MAINT_OP_W-1:0] != MAINT_CLEAN;
  wire way_finish = way_next && !(probe_clean && res_way_valid);
  wire frame_finish = frame_next && (!probe_clean || frame_gone);
  wire done_finish = res_valid && res_code == MC_DONE;
  wire ev_finish = ev_valid && ev_wait_reg;

  reg finish;
  reg finish_local;
  reg [LINE_ADDR_W-1:0] finish_addr;
  reg [MAINT_FLAGS_W-1:0] finish_flags;
  reg [MAINT_CAUSE_W-1:0] finish_cause;
  reg finish_log;

  always @(*) begin
    finish = way_finish || frame_finish || reserved_finish || done_finish || ev_finish;
    finish_local = 1'b1;
    finish_addr = res_addr;
    finish_flags = {MAINT_FLAGS_W{1'b0}};
    finish_cause = res_cause;
    finish_log = 1'b0;
    if (ev_finish) begin
      finish_local = wait_setway_reg || home_bank(wait_addr_reg) == own_bank;
      finish_addr = wait_addr_reg;
      // A line already poisoned is expected to read bad, so only new errors count
      finish_cause = wait_cause_reg != MAINT_CAUSE_NONE ? wait_cause_reg
          : (wait_poisoned_reg && ev_cause == MAINT_CAUSE_DATA) ? MAINT_CAUSE_NONE : ev_cause;
      finish_flags[MAINT_FLAG_FOUND] = wait_found_reg;
      finish_flags[MAINT_FLAG_WRITTEN] = ev_written;
      finish_flags[MAINT_FLAG_POISONED] = wait_poisoned_reg || ev_cause == MAINT_CAUSE_DATA;
      finish_log = wait_poisoned_reg && wait_removal_reg;
    end else if ((way_finish && probe_clean) || reserved_finish) begin
      finish_cause = MAINT_CAUSE_NONE;
    end else if (done_finish) begin
      finish_local = res_setway || home_bank(res_addr) == own_bank;
      finish_flags[MAINT_FLAG_FOUND] = res_found;
      finish_flags[MAINT_FLAG_POISONED] = res_poisoned;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_wait_reg <= 1'b0;
    end else if (res_valid && res_code == MC_EVICT) begin
      ev_wait_reg <= 1'b1;
    end else if (ev_valid) begin
      ev_wait_reg <= 1'b0;
    end
    if (res_valid && res_code == MC_EVICT) begin
      wait_addr_reg <= res_addr;
      wait_setway_reg <= res_setway;
      wait_removal_reg <= res_removal;
      wait_found_reg <= res_found;
      wait_poisoned_reg <= res_poisoned;
      wait_cause_reg <= res_cause;
    end
  end

  // Done toward the register block, from here or from a MAINT_DONE
  reg done_valid_reg;
  reg [MAINT_FLAGS_W-1:0] done_flags_reg;
  reg [MAINT_CAUSE_W-1:0] done_cause_reg;
  wire ring_port = !s_done_valid[0];
  wire [MAINT_FLAGS_W-1:0] ring_done_flags = s_done_flit[ring_port*CF_W+CF_AUX_LSB+:MAINT_FLAGS_W];
  wire [MAINT_CAUSE_W-1:0] ring_done_cause = s_done_flit[ring_port*CF_W+CF_TXN_LSB+:MAINT_CAUSE_W];
  wire ring_done = |s_done_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      done_flags_reg <= {MAINT_FLAGS_W{1'b0}};
      done_cause_reg <= {MAINT_CAUSE_W{1'b0}};
    end else begin
      done_valid_reg <= (finish && finish_local) || ring_done;
      if (finish && finish_local) begin
        done_flags_reg <= finish_flags;
        done_cause_reg <= finish_cause;
      end else if (ring_done) begin
        done_flags_reg <= ring_done_flags;
        done_cause_reg <= ring_done_cause;
      end
    end
  end

  assign m_maint_done_valid = done_valid_reg;
  assign m_maint_done_flags = done_flags_reg;
  assign m_maint_done_cause = done_cause_reg;

  // MAINT_DONE to the OS home bank
  reg send_valid_reg;
  reg [CF_W-1:0] send_flit_reg;
  wire [BANK_W-1:0] finish_home = home_bank(finish_addr);
  // Zero-extended to the width bank_ep takes
  // verilator lint_off UNUSEDSIGNAL
  wire [STOP_W+BANK_W-1:0] finish_home_padded = {{STOP_W{1'b0}}, finish_home};
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (!rst_n) begin
      send_valid_reg <= 1'b0;
    end else if (finish && !finish_local) begin
      send_valid_reg <= 1'b1;
    end else if (m_done_ready) begin
      send_valid_reg <= 1'b0;
    end
    if (finish && !finish_local) begin
      send_flit_reg <= {
        LANE_RSP,
        bank_ep(finish_home_padded[STOP_W-1:0]),
        own_ep,
        OP_MAINT_DONE,
        {CORE_W{1'b0}},
        {{(TXN_W - MAINT_CAUSE_W) {1'b0}}, finish_cause},
        finish_addr,
        {CPN_W{1'b0}},
        {{(CTRL_AUX_W - MAINT_FLAGS_W) {1'b0}}, finish_flags}
      };
    end
  end

  assign m_done_valid = send_valid_reg;
  assign m_done_flit = send_flit_reg;

  // A poisoned line removed by a flush or an invalidate is logged with its PA
  reg err_valid_reg;
  reg [LINE_ADDR_W-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else if (finish && finish_log) begin
      err_valid_reg <= 1'b1;
    end else if (m_err_ready) begin
      err_valid_reg <= 1'b0;
    end
    if (finish && finish_log) begin
      err_addr_reg <= finish_addr;
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_addr = err_addr_reg;

endmodule
