// Proof harness of the remap tables of two banks under a model of the swap engine
module zl2_remap_formal #(
    parameter NUM_BANKS = 2,
    parameter BANK_BYTES = 65536,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 2,
    parameter PAGE_BITS = 3
) (
    input clk,
    input swap_go,
    input [PAGE_BITS:0] swap_frame_a,
    input [PAGE_BITS:0] swap_frame_b,
    input swap_cancel,
    input [1:0] step_pick,
    input step_wait,
    input check_go,
    input [1:0] lk_go,
    input [1:0] lk_fwd,
    input [2*PAGE_BITS-1:0] lk_page_pick,
    input [2*PAGE_BITS+1:0] lk_frame_pick,
    input [1:0] other_fwd_go,
    input [2*PAGE_BITS-1:0] other_fwd_pick,
    input [1:0] other_inv_go,
    input [2*PAGE_BITS+1:0] other_inv_pick
);

  `include "zl2_defs.vh"

  localparam [1:0] TBL_RESERVE = 2'd0;
  localparam [1:0] TBL_COMMIT = 2'd1;
  localparam [1:0] TBL_RELEASE = 2'd2;

  localparam [1:0] EN_IDLE = 2'd0;
  localparam [1:0] EN_NEXT = 2'd1;
  localparam [1:0] EN_ISSUE = 2'd2;
  localparam [1:0] EN_WAIT = 2'd3;

  localparam [CPN_W-1:0] NO_OCCUPANT = {1'b1, {PAGE_W{1'b0}}};

  localparam PAGES = 1 << PAGE_BITS;
  localparam FRAME_BITS = PAGE_BITS + 1;

  // With three page bits (bank, table set, one tag bit) there are pages 0 to
  // 7 and frames 0 to 15. Frame f is {phantom, page bits}, and the upper
  // address bits are zero.
  function [PAGE_W-1:0] page_key;
    input [PAGE_BITS-1:0] page;
    page_key = {{(PAGE_W - PAGE_BITS) {1'b0}}, page};
  endfunction

  function [CPN_W-1:0] frame_key;
    input [FRAME_BITS-1:0] frame;
    frame_key = {frame[PAGE_BITS], {(PAGE_W - PAGE_BITS) {1'b0}}, frame[PAGE_BITS-1:0]};
  endfunction

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  wire rst_n = !first_reg;

`ifdef ZL2_REMAP_COVER
  // The reach tasks drop other traffic, stalls and cancels to shorten their
  // search. A trace found so is a trace of the proof's harness as well.
  always @(*) begin
    assume (!swap_cancel && !step_wait && step_pick == 2'd0);
    assume (lk_go == 2'b00 && other_fwd_go == 2'b00 && other_inv_go == 2'b00);
  end
`endif

`ifdef ZL2_REMAP_SCHEDULE
  // The reach tasks swap frames ZL2_REMAP_SWAP_A and ZL2_REMAP_SWAP_B
  // ZL2_REMAP_SWAPS times, and only then check
  reg [1:0] swaps_done_reg;

  always @(posedge clk) begin
    if (!rst_n) swaps_done_reg <= 2'd0;
    else if (swap_done) swaps_done_reg <= swaps_done_reg + 2'd1;
  end

  always @(*) begin
    assume (swap_frame_a == `ZL2_REMAP_SWAP_A && swap_frame_b == `ZL2_REMAP_SWAP_B);
    assume (swap_go == (swaps_done_reg < `ZL2_REMAP_SWAPS));
    if (swaps_done_reg < `ZL2_REMAP_SWAPS) assume (!check_go);
  end
`endif

  // Watched page and frame
  (* anyconst *) reg [PAGE_BITS-1:0] watch_page;
  (* anyconst *) reg [FRAME_BITS-1:0] watch_frame;

  // The engine's map, frame of every page
  function [PAGES*FRAME_BITS-1:0] identity_map;
    input dummy;
    integer page;
    begin
      identity_map = {(PAGES * FRAME_BITS) {1'b0}};
      for (page = 0; page < PAGES; page = page + 1) begin
        identity_map[page*FRAME_BITS+:FRAME_BITS] = page[FRAME_BITS-1:0];
      end
    end
  endfunction

  localparam [PAGES*FRAME_BITS-1:0] IDENTITY = identity_map(1'b0);

  // The invariants hold from the first cycle, so the map starts as identity
  // before its reset
  reg [PAGES*FRAME_BITS-1:0] map_reg = IDENTITY;

  // {found, page}
  function [PAGE_BITS:0] occupant;
    input [PAGES*FRAME_BITS-1:0] map;
    input [FRAME_BITS-1:0] frame;
    integer page;
    begin
      occupant = {(PAGE_BITS + 1) {1'b0}};
      for (page = 0; page < PAGES; page = page + 1) begin
        if (map[page*FRAME_BITS+:FRAME_BITS] == frame) occupant = {1'b1, page[PAGE_BITS-1:0]};
      end
    end
  endfunction

  // Swap engine model. A swap of frames A and B, which hold pages X and Y
  // or nothing, reserves the changes below in any order, then commits them
  // all or releases those it holds:
  //   0: forward X to B at X's home    1: forward Y to A at Y's home
  //   2: inverse A to Y or none        3: inverse B to X or none
  reg [1:0] engine_state_reg;
  reg [1:0] phase_reg;
  reg [FRAME_BITS-1:0] frame_a_reg;
  reg [FRAME_BITS-1:0] frame_b_reg;
  reg [PAGE_BITS:0] page_x_reg;
  reg [PAGE_BITS:0] page_y_reg;
  reg [3:0] pending_reg;
  reg [3:0] reserved_reg;
  reg [1:0] step_reg;
  reg refused_reg;

  wire [PAGE_BITS:0] start_x = occupant(map_reg, swap_frame_a);
  wire [PAGE_BITS:0] start_y = occupant(map_reg, swap_frame_b);
  wire x_found = page_x_reg[PAGE_BITS];
  wire y_found = page_y_reg[PAGE_BITS];
  wire [PAGE_BITS-1:0] page_x = page_x_reg[PAGE_BITS-1:0];
  wire [PAGE_BITS-1:0] page_y = page_y_reg[PAGE_BITS-1:0];

  reg step_inverse;
  reg step_bank;
  reg [CPN_W-1:0] step_key;
  reg [CPN_W-1:0] step_value;

  always @(*) begin
    case (step_reg)
      2'd0: begin
        step_inverse = 1'b0;
        step_bank = page_x_reg[0];
        step_key = {1'b0, page_key(page_x)};
        step_value = frame_key(frame_b_reg);
      end
      2'd1: begin
        step_inverse = 1'b0;
        step_bank = page_y_reg[0];
        step_key = {1'b0, page_key(page_y)};
        step_value = frame_key(frame_a_reg);
      end
      2'd2: begin
        step_inverse = 1'b1;
        step_bank = frame_a_reg[0];
        step_key = frame_key(frame_a_reg);
        step_value = y_found ? {1'b0, page_key(page_y)} : NO_OCCUPANT;
      end
      default: begin
        step_inverse = 1'b1;
        step_bank = frame_b_reg[0];
        step_key = frame_key(frame_b_reg);
        step_value = x_found ? {1'b0, page_key(page_x)} : NO_OCCUPANT;
      end
    endcase
  end

  wire [1:0] tbl_ready;
  wire [1:0] tbl_rsp_valid;
  wire [1:0] tbl_rsp_ok;
  wire [1:0] tbl_valid = {2{engine_state_reg == EN_ISSUE}} & (step_bank ? 2'b10 : 2'b01);
  wire step_taken = tbl_ready[step_bank];
  wire step_answer = engine_state_reg == EN_WAIT && tbl_rsp_valid[step_bank];
  wire step_ok = tbl_rsp_ok[step_bank];

  // Next step, the picked one if it is still pending
  wire [3:0] left = pending_reg & ~(4'd1 << step_reg);
  wire [1:0] lowest_pending = pending_reg[0] ? 2'd0 : pending_reg[1] ? 2'd1
      : pending_reg[2] ? 2'd2 : 2'd3;

  wire swap_done = step_answer && phase_reg == TBL_COMMIT && left == 4'd0;
  wire homing_done = swap_done && (x_found && frame_b_reg == {1'b0, page_x}
      || y_found && frame_a_reg == {1'b0, page_y});

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_state_reg <= EN_IDLE;
      refused_reg <= 1'b0;
      map_reg <= IDENTITY;
    end else begin
      case (engine_state_reg)
        EN_IDLE: begin
          if (swap_go && swap_frame_a != swap_frame_b && (start_x[PAGE_BITS] || start_y[PAGE_BITS])) begin
            engine_state_reg <= EN_NEXT;
            phase_reg <= TBL_RESERVE;
            frame_a_reg <= swap_frame_a;
            frame_b_reg <= swap_frame_b;
            page_x_reg <= start_x;
            page_y_reg <= start_y;
            pending_reg <= {2'b11, start_y[PAGE_BITS], start_x[PAGE_BITS]};
            reserved_reg <= 4'd0;
            refused_reg <= 1'b0;
          end
        end

        EN_NEXT: begin
          if (phase_reg == TBL_RESERVE && swap_cancel) begin
            phase_reg   <= TBL_RELEASE;
            pending_reg <= reserved_reg;
            if (reserved_reg == 4'd0) engine_state_reg <= EN_IDLE;
          end else if (!step_wait) begin
            engine_state_reg <= EN_ISSUE;
            step_reg <= pending_reg[step_pick] ? step_pick : lowest_pending;
          end
        end

        EN_ISSUE: begin
          if (step_taken) engine_state_reg <= EN_WAIT;
        end

        default: begin
          if (step_answer) begin
            pending_reg <= left;
            engine_state_reg <= left == 4'd0 ? EN_IDLE : EN_NEXT;
            if (phase_reg == TBL_RESERVE) begin
              if (!step_ok) begin
                // Refused, so release what is held
                refused_reg <= 1'b1;
                phase_reg <= TBL_RELEASE;
                pending_reg <= reserved_reg;
                engine_state_reg <= reserved_reg == 4'd0 ? EN_IDLE : EN_NEXT;
              end else begin
                reserved_reg[step_reg] <= 1'b1;
                if (left == 4'd0) begin
                  phase_reg <= swap_cancel ? TBL_RELEASE : TBL_COMMIT;
                  pending_reg <= reserved_reg | (4'd1 << step_reg);
                  engine_state_reg <= EN_NEXT;
                end
              end
            end
            if (swap_done) begin
              if (x_found) map_reg[page_x*FRAME_BITS+:FRAME_BITS] <= frame_b_reg;
              if (y_found) map_reg[page_y*FRAME_BITS+:FRAME_BITS] <= frame_a_reg;
            end
          end
        end
      endcase
    end
  end

  // Check of the watched page's forward entry and the watched frame's
  // inverse entry, read in one cycle while no swap runs
  wire watch_page_bank = watch_page[0];
  wire watch_frame_bank = watch_frame[0];

  wire [1:0] fwd_ready;
  wire [1:0] inv_ready;
  wire [1:0] fwd_rsp_valid;
  wire [1:0] inv_rsp_valid;
  wire [CPN_W-1:0] fwd_rsp_cpn[0:1];
  wire [1:0] fwd_rsp_error;
  wire [PAGE_W-1:0] inv_rsp_page[0:1];
  wire [1:0] inv_rsp_no_occupant;
  wire [1:0] inv_rsp_error;
  wire [1:0] init_done;

  wire check_issue = check_go && engine_state_reg == EN_IDLE && fwd_ready[watch_page_bank]
      && inv_ready[watch_frame_bank];
  reg [1:0] check_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) check_pipe_reg <= 2'b00;
    else check_pipe_reg <= {check_pipe_reg[0], check_issue};
  end

  wire check_done = check_pipe_reg[1];
  wire [CPN_W-1:0] seen_frame = fwd_rsp_cpn[watch_page_bank];
  wire seen_fwd_error = fwd_rsp_error[watch_page_bank];
  wire [PAGE_W-1:0] seen_page = inv_rsp_page[watch_frame_bank];
  wire seen_none = inv_rsp_no_occupant[watch_frame_bank];
  wire seen_inv_error = inv_rsp_error[watch_frame_bank];

  wire page_to_frame = !seen_fwd_error && seen_frame == frame_key(watch_frame);
  wire frame_to_page = !seen_inv_error && !seen_none && seen_page == page_key(watch_page);
  wire [FRAME_BITS-1:0] map_frame = map_reg[watch_page*FRAME_BITS+:FRAME_BITS];
  wire [PAGE_BITS:0] map_occupant = occupant(map_reg, watch_frame);

  // Other users of the ports, and the pipeline lookups
  reg [1:0] fwd_valid;
  reg [1:0] inv_valid;
  reg [PAGE_W-1:0] fwd_page[0:1];
  reg [CPN_W-1:0] inv_cpn[0:1];
  integer bank;

  always @(*) begin
    for (bank = 0; bank < 2; bank = bank + 1) begin
      fwd_valid[bank] = other_fwd_go[bank];
      fwd_page[bank] = page_key(other_fwd_pick[bank*PAGE_BITS+:PAGE_BITS]);
      inv_valid[bank] = other_inv_go[bank];
      inv_cpn[bank] = frame_key(other_inv_pick[bank*FRAME_BITS+:FRAME_BITS]);
      if (check_issue && watch_page_bank == bank) begin
        fwd_valid[bank] = 1'b1;
        fwd_page[bank]  = page_key(watch_page);
      end
      if (check_issue && watch_frame_bank == bank) begin
        inv_valid[bank] = 1'b1;
        inv_cpn[bank]   = frame_key(watch_frame);
      end
    end
  end

  // The two banks. No frame holds a pinned page here, so a pin query is
  // answered at once with none.
  wire [1:0] pq_valid;
  genvar unit;
  generate
    for (unit = 0; unit < 2; unit = unit + 1) begin : g_bank
      zl2_remap #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .init_done(init_done[unit]),
          .lk_valid(lk_go[unit] && init_done[unit]),
          .lk_page(page_key(lk_page_pick[unit*PAGE_BITS+:PAGE_BITS])),
          .lk_cpn(frame_key(lk_frame_pick[unit*FRAME_BITS+:FRAME_BITS])),
          .lk_fwd(lk_fwd[unit]),
          .lk_rsp_valid(),
          .lk_rsp_occupant(),
          .lk_rsp_no_occupant(),
          .lk_rsp_stale(),
          .lk_rsp_fwd_cpn(),
          .lk_rsp_fwd_pin(),
          .lk_rsp_error(),
          .lk_hold(),
          .fwd_valid(fwd_valid[unit]),
          .fwd_ready(fwd_ready[unit]),
          .fwd_page(fwd_page[unit]),
          .fwd_rsp_valid(fwd_rsp_valid[unit]),
          .fwd_rsp_cpn(fwd_rsp_cpn[unit]),
          .fwd_rsp_error(fwd_rsp_error[unit]),
          .inv_valid(inv_valid[unit]),
          .inv_ready(inv_ready[unit]),
          .inv_cpn(inv_cpn[unit]),
          .inv_rsp_valid(inv_rsp_valid[unit]),
          .inv_rsp_page(inv_rsp_page[unit]),
          .inv_rsp_no_occupant(inv_rsp_no_occupant[unit]),
          .inv_rsp_error(inv_rsp_error[unit]),
          .tbl_valid(tbl_valid[unit]),
          .tbl_ready(tbl_ready[unit]),
          .tbl_op(phase_reg),
          .tbl_inverse(step_inverse),
          .tbl_key(step_key),
          .tbl_value(step_value),
          .tbl_pin(1'b0),
          .tbl_rsp_valid(tbl_rsp_valid[unit]),
          .tbl_rsp_ok(tbl_rsp_ok[unit]),
          .tbl_rsp_victim_key(),
          .tbl_rsp_victim_value(),
          .tbl_rsp_pin(),
          .pq_valid(pq_valid[unit]),
          .pq_ready(1'b1),
          .pq_frame(),
          .pq_frames(),
          .pq_rsp_valid(pq_valid[unit]),
          .pq_rsp_pinned({REMAP_WAYS{1'b0}}),
          .m_err_valid(),
          .m_err_cause(),
          .m_err_addr()
      );
    end
  endgenerate

  // State of both remap units, bank 0 in the low half of every probe.
  // Yosys reads no hierarchical names, so the proof script connects these
  // wires to the flattened registers. The invariants below assume one way.
  localparam ENTRIES = 4;
  localparam TAG_LSB = BANK_W + REMAP_SET_W;
  localparam FWD_PIN_BIT = FWD_ENTRY_W - 2;
  localparam [2:0] TS_IDLE = 3'd0;
  localparam [2:0] TS_READ = 3'd1;
  localparam [2:0] TS_WAIT = 3'd2;
  localparam [2:0] TS_DECIDE = 3'd3;
  localparam [2:0] TS_WRITE = 3'd4;
  localparam [2:0] TS_RESPOND = 3'd5;

  wire [2*REMAP_SETS*FWD_ENTRY_W-1:0] fwd_word_probe;
  wire [2*REMAP_SETS*INV_ENTRY_W-1:0] inv_word_probe;
  wire [2*FWD_ENTRY_W-1:0] fwd_read_probe;
  wire [2*INV_ENTRY_W-1:0] inv_read_probe;
  wire [2*FWD_ENTRY_W-1:0] fwd_change_probe;
  wire [2*INV_ENTRY_W-1:0] inv_change_probe;
  wire [5:0] tbl_state_probe;
  wire [3:0] tbl_op_probe;
  wire [1:0] tbl_inverse_probe;
  wire [2*CPN_W-1:0] tbl_key_probe;
  wire [2*CPN_W-1:0] tbl_value_probe;
  wire [1:0] tbl_pin_probe;
  wire [2*REMAP_SET_W-1:0] tbl_index_probe;
  wire [1:0] tbl_quarantined_probe;
  wire [2*REMAP_SETS-1:0] fwd_quarantine_probe;
  wire [2*REMAP_SETS-1:0] inv_quarantine_probe;
  wire [2*REMAP_SET_W-1:0] init_index_probe;
  wire [2*ENTRIES-1:0] res_valid_probe;
  wire [2*ENTRIES-1:0] res_inverse_probe;
  wire [2*ENTRIES-1:0] res_write_probe;
  wire [2*ENTRIES-1:0] res_remove_probe;
  wire [2*ENTRIES-1:0] res_pin_probe;
  wire [2*ENTRIES*CPN_W-1:0] res_key_probe;
  wire [2*ENTRIES*CPN_W-1:0] res_value_probe;
  wire [2*ENTRIES*3-1:0] res_way_probe;
  wire [3:0] fwd_source_probe;
  wire [3:0] inv_source_probe;
  wire [2*PAGE_W-1:0] fwd_stage_probe;
  wire [2*CPN_W-1:0] inv_stage_probe;

`ifndef ZL2_REMAP_COVER
  // Every entry has even parity, counting its parity bit, and no forward
  // entry is pinned
  reg words_clean;
  integer row;

  always @(*) begin
    words_clean = 1'b1;
    for (row = 0; row < 2 * REMAP_SETS; row = row + 1) begin
      if (^fwd_word_probe[row*FWD_ENTRY_W+:FWD_ENTRY_W]) words_clean = 1'b0;
      if (^inv_word_probe[row*INV_ENTRY_W+:INV_ENTRY_W]) words_clean = 1'b0;
      if (fwd_word_probe[row*FWD_ENTRY_W+FWD_PIN_BIT]) words_clean = 1'b0;
    end
    for (row = 0; row < 2; row = row + 1) begin
      if (^fwd_read_probe[row*FWD_ENTRY_W+:FWD_ENTRY_W]) words_clean = 1'b0;
      if (^inv_read_probe[row*INV_ENTRY_W+:INV_ENTRY_W]) words_clean = 1'b0;
      if (^fwd_change_probe[row*FWD_ENTRY_W+:FWD_ENTRY_W]) words_clean = 1'b0;
      if (^inv_change_probe[row*INV_ENTRY_W+:INV_ENTRY_W]) words_clean = 1'b0;
      if (fwd_read_probe[row*FWD_ENTRY_W+FWD_PIN_BIT]) words_clean = 1'b0;
      if (fwd_change_probe[row*FWD_ENTRY_W+FWD_PIN_BIT]) words_clean = 1'b0;
    end
  end

  // Changes of the running swap, and which of them the RAM holds already
  wire [3:0] present = engine_state_reg == EN_IDLE ? 4'd0 : {2'b11, y_found, x_found};
  wire [3:0] change_bank = {frame_b_reg[0], frame_a_reg[0], page_y[0], page_x[0]};
  wire [2:0] step_state = tbl_state_probe[step_bank*3+:3];
  wire step_busy = engine_state_reg == EN_WAIT;
  wire step_written = step_busy && (step_state == TS_RESPOND || tbl_rsp_valid[step_bank]);
  wire step_dropped = step_written || step_busy && step_state == TS_WRITE;
  wire step_reserved = step_written && tbl_rsp_ok[step_bank];
  wire [3:0] step_mask = 4'd1 << step_reg;

  wire committing = engine_state_reg != EN_IDLE && phase_reg == TBL_COMMIT;
  wire [3:0] applied = committing ? present & (~pending_reg | (step_written ? step_mask : 4'd0))
      : 4'd0;
  wire [3:0] applied_row = applied
      | (committing && step_busy && step_state == TS_WRITE ? step_mask : 4'd0);
  wire [3:0] held = phase_reg == TBL_RESERVE
      ? present & (reserved_reg | (step_reserved ? step_mask : 4'd0))
      : present & reserved_reg & pending_reg & ~(step_dropped ? step_mask : 4'd0);

  wire [3:0] claimed = held | (committing ? present & pending_reg & ~applied : 4'd0);

  reg [CPN_W-1:0] change_key[0:3];
  reg [CPN_W-1:0] change_value[0:3];
  reg [CPN_W-1:0] change_store[0:3];
  reg [3:0] change_removal;

  always @(*) begin
    change_key[0] = {1'b0, page_key(page_x)};
    change_value[0] = frame_key(frame_b_reg);
    change_key[1] = {1'b0, page_key(page_y)};
    change_value[1] = frame_key(frame_a_reg);
    change_key[2] = frame_key(frame_a_reg);
    change_value[2] = y_found ? {1'b0, page_key(page_y)} : NO_OCCUPANT;
    change_key[3] = frame_key(frame_b_reg);
    change_value[3] = x_found ? {1'b0, page_key(page_x)} : NO_OCCUPANT;
    change_removal[0] = frame_b_reg == {1'b0, page_x};
    change_removal[1] = frame_a_reg == {1'b0, page_y};
    change_removal[2] = frame_a_reg[PAGE_BITS] ? !y_found
        : y_found && page_y == frame_a_reg[PAGE_BITS-1:0];
    change_removal[3] = frame_b_reg[PAGE_BITS] ? !x_found
        : x_found && page_x == frame_b_reg[PAGE_BITS-1:0];
    change_store[0] = change_value[0];
    change_store[1] = change_value[1];
    change_store[2] = !frame_a_reg[PAGE_BITS] && !y_found
        ? {1'b0, page_key(frame_a_reg[PAGE_BITS-1:0])} : change_value[2];
    change_store[3] = !frame_b_reg[PAGE_BITS] && !x_found
        ? {1'b0, page_key(frame_b_reg[PAGE_BITS-1:0])} : change_value[3];
  end

  // Table contents the map and the applied changes give, per word
  reg [FRAME_BITS-1:0] fwd_view[0:PAGES-1];
  reg [FRAME_BITS-1:0] fwd_view_row[0:PAGES-1];
  reg [PAGE_BITS:0] inv_view[0:2*PAGES-1];
  reg [PAGE_BITS:0] inv_view_row[0:2*PAGES-1];
  reg [FWD_ENTRY_W-2:0] fwd_expect[0:2*REMAP_SETS-1];
  reg [FWD_ENTRY_W-2:0] fwd_expect_row[0:2*REMAP_SETS-1];
  reg [INV_ENTRY_W-2:0] inv_expect[0:2*REMAP_SETS-1];
  reg [INV_ENTRY_W-2:0] inv_expect_row[0:2*REMAP_SETS-1];
  reg [2*REMAP_SETS-1:0] fwd_crowded;
  reg [2*REMAP_SETS-1:0] inv_crowded;
  reg [2*REMAP_SETS-1:0] fwd_used;
  reg [2*REMAP_SETS-1:0] inv_used;
  reg [2*REMAP_SETS-1:0] fwd_used_row;
  reg [2*REMAP_SETS-1:0] inv_used_row;
  integer key;
  integer word;
  reg has_entry;
  reg has_entry_row;
  reg [PAGE_W-1:0] entry_page;
  reg [PAGE_W-1:0] entry_page_row;
  reg [PAGE_W-1:0] page_bits;
  reg [CPN_W-1:0] frame_bits;

  always @(*) begin
    for (key = 0; key < PAGES; key = key + 1) begin
      fwd_view[key] = map_reg[key*FRAME_BITS+:FRAME_BITS];
      if (applied[0] && page_x == key) fwd_view[key] = frame_b_reg;
      if (applied[1] && page_y == key) fwd_view[key] = frame_a_reg;
      fwd_view_row[key] = map_reg[key*FRAME_BITS+:FRAME_BITS];
      if (applied_row[0] && page_x == key) fwd_view_row[key] = frame_b_reg;
      if (applied_row[1] && page_y == key) fwd_view_row[key] = frame_a_reg;
    end
    for (key = 0; key < 2 * PAGES; key = key + 1) begin
      inv_view[key] = occupant(map_reg, key[FRAME_BITS-1:0]);
      if (applied[2] && frame_a_reg == key) inv_view[key] = page_y_reg;
      if (applied[3] && frame_b_reg == key) inv_view[key] = page_x_reg;
      inv_view_row[key] = occupant(map_reg, key[FRAME_BITS-1:0]);
      if (applied_row[2] && frame_a_reg == key) inv_view_row[key] = page_y_reg;
      if (applied_row[3] && frame_b_reg == key) inv_view_row[key] = page_x_reg;
    end
    for (word = 0; word < 2 * REMAP_SETS; word = word + 1) begin
      fwd_expect[word] = {(FWD_ENTRY_W - 1) {1'b0}};
      fwd_expect_row[word] = {(FWD_ENTRY_W - 1) {1'b0}};
      inv_expect[word] = {(INV_ENTRY_W - 1) {1'b0}};
      inv_expect_row[word] = {(INV_ENTRY_W - 1) {1'b0}};
      fwd_used[word] = 1'b0;
      inv_used[word] = 1'b0;
      fwd_used_row[word] = 1'b0;
      inv_used_row[word] = 1'b0;
      fwd_crowded[word] = 1'b0;
      inv_crowded[word] = 1'b0;
    end
    for (key = 0; key < PAGES; key = key + 1) begin
      word = (key % 2) * REMAP_SETS + (key / 2) % REMAP_SETS;
      page_bits = page_key(key[PAGE_BITS-1:0]);
      if (fwd_view[key] != key) begin
        if (fwd_used[word]) fwd_crowded[word] = 1'b1;
        fwd_used[word] = 1'b1;
        fwd_expect[word] = {1'b0, frame_key(fwd_view[key]), page_bits[TAG_LSB+:FWD_TAG_W], 1'b1};
      end
      if (fwd_view_row[key] != key) begin
        fwd_used_row[word] = 1'b1;
        fwd_expect_row[word] = {
          1'b0, frame_key(fwd_view_row[key]), page_bits[TAG_LSB+:FWD_TAG_W], 1'b1
        };
      end
    end
    for (key = 0; key < 2 * PAGES; key = key + 1) begin
      word = (key % 2) * REMAP_SETS + (key / 2) % REMAP_SETS;
      frame_bits = frame_key(key[FRAME_BITS-1:0]);
      if (key >= PAGES) begin
        has_entry = inv_view[key][PAGE_BITS];
        has_entry_row = inv_view_row[key][PAGE_BITS];
      end else begin
        has_entry = inv_view[key] != {1'b1, key[PAGE_BITS-1:0]};
        has_entry_row = inv_view_row[key] != {1'b1, key[PAGE_BITS-1:0]};
      end
      entry_page = page_key(inv_view[key][PAGE_BITS] ? inv_view[key][PAGE_BITS-1:0]
                                                      : key[PAGE_BITS-1:0]);
      entry_page_row = page_key(inv_view_row[key][PAGE_BITS] ? inv_view_row[key][PAGE_BITS-1:0]
                                                              : key[PAGE_BITS-1:0]);
      if (has_entry) begin
        if (inv_used[word]) inv_crowded[word] = 1'b1;
        inv_used[word] = 1'b1;
        inv_expect[word] = {entry_page, frame_bits[TAG_LSB+:INV_TAG_W], 1'b1};
      end
      if (has_entry_row) begin
        inv_used_row[word] = 1'b1;
        inv_expect_row[word] = {entry_page_row, frame_bits[TAG_LSB+:INV_TAG_W], 1'b1};
      end
    end
  end

  // Invariants of the remap units against the engine and its map
  reg [15:0] broken;
  integer unit_index;
  integer slot;
  integer page;
  integer pair;
  integer entry;
  integer other;
  integer change;
  reg [2:0] unit_state;
  reg unit_busy;
  reg [REMAP_SET_W-1:0] unit_index_bits;
  reg entry_matched;
  reg change_found;

  always @(*) begin
    broken = 16'd0;
    entry_matched = 1'b0;
    change_found = 1'b0;
    unit_state = TS_IDLE;
    unit_busy = 1'b0;
    unit_index_bits = {REMAP_SET_W{1'b0}};
    slot = 0;
    other = 0;

    // Engine and map
    for (page = 0; page < PAGES; page = page + 1) begin
      for (pair = page + 1; pair < PAGES; pair = pair + 1) begin
        if (map_reg[page*FRAME_BITS+:FRAME_BITS] == map_reg[pair*FRAME_BITS+:FRAME_BITS]) begin
          broken[0] = 1'b1;
        end
      end
    end
    if (engine_state_reg != EN_IDLE) begin
      if (frame_a_reg == frame_b_reg || !x_found && !y_found) broken[1] = 1'b1;
      if (occupant(map_reg, frame_a_reg) != page_x_reg) broken[1] = 1'b1;
      if (occupant(map_reg, frame_b_reg) != page_y_reg) broken[1] = 1'b1;
      if (phase_reg == 2'd3 || pending_reg == 4'd0) broken[2] = 1'b1;
      if (phase_reg == TBL_RESERVE
          && ((pending_reg | reserved_reg) != present || (pending_reg & reserved_reg) != 4'd0)) begin
        broken[2] = 1'b1;
      end
      if (phase_reg == TBL_COMMIT && (reserved_reg != present || (pending_reg & ~reserved_reg) != 4'd0)) begin
        broken[2] = 1'b1;
      end
      if (phase_reg == TBL_RELEASE
          && ((pending_reg & ~reserved_reg) != 4'd0 || (reserved_reg & ~present) != 4'd0)) begin
        broken[2] = 1'b1;
      end
      if ((engine_state_reg == EN_ISSUE || engine_state_reg == EN_WAIT) && !pending_reg[step_reg]) begin
        broken[2] = 1'b1;
      end
    end
    // A check reads while no swap changes the tables
    if (check_pipe_reg != 2'b00 && init_done != 2'b11) broken[15] = 1'b1;
    if (check_pipe_reg != 2'b00 && engine_state_reg != EN_IDLE
        && (phase_reg != TBL_RESERVE || reserved_reg != 4'd0 || engine_state_reg == EN_WAIT
            || check_pipe_reg[0] && engine_state_reg != EN_NEXT)) begin
      broken[15] = 1'b1;
    end
    if (check_pipe_reg[0]) begin
      if (fwd_source_probe[watch_page_bank*2+:2] != 2'd2
          || fwd_stage_probe[watch_page_bank*PAGE_W+:PAGE_W] != page_key(watch_page)
          || fwd_read_probe[watch_page_bank*FWD_ENTRY_W+:FWD_ENTRY_W]
          != fwd_word_probe[(watch_page_bank*REMAP_SETS+watch_page[BANK_W+:REMAP_SET_W])*FWD_ENTRY_W+:FWD_ENTRY_W]
          || inv_source_probe[watch_frame_bank*2+:2] != 2'd2
          || inv_stage_probe[watch_frame_bank*CPN_W+:CPN_W] != frame_key(watch_frame)
          || inv_read_probe[watch_frame_bank*INV_ENTRY_W+:INV_ENTRY_W]
          != inv_word_probe[(watch_frame_bank*REMAP_SETS+watch_frame[BANK_W+:REMAP_SET_W])*INV_ENTRY_W+:INV_ENTRY_W]) begin
        broken[15] = 1'b1;
      end
    end
    if (init_done != 2'b11 && (map_reg != IDENTITY || engine_state_reg == EN_WAIT
                               || phase_reg != TBL_RESERVE && engine_state_reg != EN_IDLE
                               || reserved_reg != 4'd0 && engine_state_reg != EN_IDLE)) begin
      broken[3] = 1'b1;
    end

    for (unit_index = 0; unit_index < 2; unit_index = unit_index + 1) begin
      unit_state = tbl_state_probe[unit_index*3+:3];
      unit_busy = unit_state != TS_IDLE || tbl_rsp_valid[unit_index];
      unit_index_bits = tbl_index_probe[unit_index*REMAP_SET_W+:REMAP_SET_W];

      // Initialisation, in step in both banks
      if (init_done[unit_index] != init_done[0]
          || init_index_probe[unit_index*REMAP_SET_W+:REMAP_SET_W] != init_index_probe[REMAP_SET_W-1:0]) begin
        broken[3] = 1'b1;
      end
      if (!init_done[unit_index]) begin
        if (unit_busy || res_valid_probe[unit_index*ENTRIES+:ENTRIES] != 0) broken[3] = 1'b1;
        if (init_index_probe[unit_index*REMAP_SET_W+:REMAP_SET_W] != 0) begin
          if (fwd_word_probe[unit_index*REMAP_SETS*FWD_ENTRY_W+:FWD_ENTRY_W] != 0) broken[3] = 1'b1;
          if (inv_word_probe[unit_index*REMAP_SETS*INV_ENTRY_W+:INV_ENTRY_W] != 0) broken[3] = 1'b1;
        end
      end

      // No quarantine and no pins
      if (fwd_quarantine_probe[unit_index*REMAP_SETS+:REMAP_SETS] != 0
          || inv_quarantine_probe[unit_index*REMAP_SETS+:REMAP_SETS] != 0
          || tbl_quarantined_probe[unit_index]
          || tbl_pin_probe[unit_index] || res_pin_probe[unit_index*ENTRIES+:ENTRIES] != 0) begin
        broken[4] = 1'b1;
      end

      // Table words
      if (init_done[unit_index]) begin
        for (slot = unit_index * REMAP_SETS; slot < (unit_index + 1) * REMAP_SETS; slot = slot + 1) begin
          if (fwd_crowded[slot] || inv_crowded[slot]) broken[5] = 1'b1;
          if (fwd_word_probe[slot*FWD_ENTRY_W+:FWD_ENTRY_W-1] != fwd_expect[slot]) broken[5] = 1'b1;
          if (inv_word_probe[slot*INV_ENTRY_W+:INV_ENTRY_W-1] != inv_expect[slot]) broken[5] = 1'b1;
        end
      end

      // The table-change unit works on the engine's step only
      if (unit_busy != (step_busy && step_bank == unit_index)) broken[6] = 1'b1;
      if (unit_state > TS_RESPOND || tbl_rsp_valid[unit_index] && unit_state != TS_IDLE) begin
        broken[6] = 1'b1;
      end
      if (unit_state != TS_IDLE) begin
        if (tbl_op_probe[unit_index*2+:2] != phase_reg
            || tbl_inverse_probe[unit_index] != step_inverse
            || tbl_key_probe[unit_index*CPN_W+:CPN_W] != step_key
            || tbl_value_probe[unit_index*CPN_W+:CPN_W] != step_value
            || unit_index_bits != step_key[BANK_W+:REMAP_SET_W]) begin
          broken[7] = 1'b1;
        end
        if (unit_state == TS_WRITE && phase_reg != TBL_COMMIT) broken[7] = 1'b1;
        if ((unit_state == TS_WAIT || unit_state == TS_DECIDE) && phase_reg == TBL_RELEASE) begin
          broken[7] = 1'b1;
        end
      end
      if (unit_busy && (unit_state == TS_WRITE || unit_state == TS_RESPOND || tbl_rsp_valid[unit_index])
          && phase_reg != TBL_RESERVE && !tbl_rsp_ok[unit_index]) begin
        broken[8] = 1'b1;
      end

      // Rows read for the step and the row it writes
      if (unit_state == TS_WAIT || unit_state == TS_DECIDE) begin
        if (step_inverse ? (unit_state == TS_WAIT ? inv_read_probe[unit_index*INV_ENTRY_W+:INV_ENTRY_W]
                                                  : inv_change_probe[unit_index*INV_ENTRY_W+:INV_ENTRY_W])
                           != inv_word_probe[(unit_index*REMAP_SETS+unit_index_bits)*INV_ENTRY_W+:INV_ENTRY_W]
            : (unit_state == TS_WAIT ? fwd_read_probe[unit_index*FWD_ENTRY_W+:FWD_ENTRY_W]
                                     : fwd_change_probe[unit_index*FWD_ENTRY_W+:FWD_ENTRY_W])
              != fwd_word_probe[(unit_index*REMAP_SETS+unit_index_bits)*FWD_ENTRY_W+:FWD_ENTRY_W]) begin
          broken[9] = 1'b1;
        end
      end
      if (unit_state == TS_WRITE) begin
        if (step_inverse ? inv_change_probe[unit_index*INV_ENTRY_W+:INV_ENTRY_W-1]
                           != inv_expect_row[unit_index*REMAP_SETS+unit_index_bits]
            : fwd_change_probe[unit_index*FWD_ENTRY_W+:FWD_ENTRY_W-1]
              != fwd_expect_row[unit_index*REMAP_SETS+unit_index_bits]) begin
          broken[10] = 1'b1;
        end
      end

      // Reservations are exactly the held changes of this bank
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (res_valid_probe[unit_index*ENTRIES+entry]) begin
          entry_matched = 1'b0;
          for (change = 0; change < 4; change = change + 1) begin
            if (held[change] && change_bank[change] == unit_index
                && res_inverse_probe[unit_index*ENTRIES+entry] == change[1]
                && res_key_probe[(unit_index*ENTRIES+entry)*CPN_W+:CPN_W] == change_key[change]
                && res_value_probe[(unit_index*ENTRIES+entry)*CPN_W+:CPN_W] == change_store[change]
                && res_remove_probe[unit_index*ENTRIES+entry] == change_removal[change]
                && res_write_probe[unit_index*ENTRIES+entry]
                && res_way_probe[(unit_index*ENTRIES+entry)*3+:3] == 3'd0) begin
              entry_matched = 1'b1;
            end
          end
          if (!entry_matched) broken[11] = 1'b1;
          for (other = entry + 1; other < ENTRIES; other = other + 1) begin
            if (res_valid_probe[unit_index*ENTRIES+other]
                && res_inverse_probe[unit_index*ENTRIES+other] == res_inverse_probe[unit_index*ENTRIES+entry]
                && res_key_probe[(unit_index*ENTRIES+other)*CPN_W+:CPN_W]
                == res_key_probe[(unit_index*ENTRIES+entry)*CPN_W+:CPN_W]) begin
              broken[12] = 1'b1;
            end
          end
        end
      end
      for (change = 0; change < 4; change = change + 1) begin
        if (claimed[change] && change_bank[change] == unit_index) begin
          // The way of a change not yet written is free or its own, and no
          // other such change wants it
          slot = unit_index * REMAP_SETS + change_key[change][BANK_W+:REMAP_SET_W];
          if (change[1] ? inv_used[slot] && inv_expect[slot][1+:INV_TAG_W]
                          != change_key[change][TAG_LSB+:INV_TAG_W]
              : fwd_used[slot] && fwd_expect[slot][1+:FWD_TAG_W]
                != change_key[change][TAG_LSB+:FWD_TAG_W]) begin
            broken[14] = 1'b1;
          end
          for (other = change + 1; other < 4; other = other + 1) begin
            if (claimed[other] && change_bank[other] == unit_index && other[1] == change[1]
                && change_key[other][BANK_W+:REMAP_SET_W] == change_key[change][BANK_W+:REMAP_SET_W]) begin
              broken[14] = 1'b1;
            end
          end
        end
        if (held[change] && change_bank[change] == unit_index) begin
          change_found = 1'b0;
          for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
            if (res_valid_probe[unit_index*ENTRIES+entry]
                && res_inverse_probe[unit_index*ENTRIES+entry] == change[1]
                && res_key_probe[(unit_index*ENTRIES+entry)*CPN_W+:CPN_W] == change_key[change]) begin
              change_found = 1'b1;
            end
          end
          if (!change_found) broken[13] = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    begin
      clean_words : assert (words_clean);
      map_one_to_one : assert (!broken[0]);
      swap_frames_as_map : assert (!broken[1]);
      engine_steps_consistent : assert (!broken[2]);
      initialisation_in_step : assert (!broken[3]);
      no_quarantine_no_pins : assert (!broken[4]);
      words_as_map : assert (!broken[5]);
      unit_busy_with_step : assert (!broken[6]);
      unit_holds_step : assert (!broken[7]);
      step_answers_ok : assert (!broken[8]);
      rows_as_words : assert (!broken[9]);
      written_row_as_map : assert (!broken[10]);
      reservations_held : assert (!broken[11]);
      reservations_unique : assert (!broken[12]);
      held_changes_reserved : assert (!broken[13]);
      held_ways_free : assert (!broken[14]);
      check_reads_words : assert (!broken[15]);
    end
  end
`endif

  // Properties, left out of the reach tasks so that only the reach point
  // can fail there
`ifndef ZL2_REMAP_REACH
  always @(*) begin
    if (rst_n) begin
      forward_has_inverse : assert (!(check_done && page_to_frame && !frame_to_page));
      inverse_has_forward : assert (!(check_done && frame_to_page && !page_to_frame));
      check_answered : assert (!check_done
                               || fwd_rsp_valid[watch_page_bank] && inv_rsp_valid[watch_frame_bank]);
      forward_as_map : assert (!check_done
                               || !seen_fwd_error && seen_frame == frame_key(map_frame));
      inverse_as_map : assert (!check_done || !seen_inv_error && seen_none == !map_occupant[PAGE_BITS]
                               && (seen_none || seen_page
                                   == page_key(map_occupant[PAGE_BITS-1:0])));
      commit_accepted : assert (!(step_answer && phase_reg == TBL_COMMIT && !step_ok));
    end
  end
`endif

  // One cover point as a failing assertion, because abc bmc3 finds these
  // traces far sooner than a cover search
`ifdef ZL2_REMAP_REACH
  localparam REACH_POINT = `ZL2_REMAP_REACH;
  wire reach_point = REACH_POINT == 1 ? homing_done
      : REACH_POINT == 2 ? step_answer && phase_reg == TBL_RELEASE && refused_reg
      : REACH_POINT == 3 ? check_done && page_to_frame && watch_frame != {1'b0, watch_page}
      : REACH_POINT == 4 ? check_done && seen_none && !watch_frame[PAGE_BITS]
      : check_done && frame_to_page && watch_frame[PAGE_BITS];

  always @(*) begin
    if (rst_n) begin
      reach_failed : assert (!reach_point);
    end
  end
`endif

endmodule
