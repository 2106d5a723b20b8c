// Lane-E stages D to F of the engine. D writes the data array, F sends the
// eviction line and the answer to the mover, and a clean line that reads an
// uncorrectable error at F goes to the repair register (with a backlog
// behind it) instead of being answered. The held-way masks come from the
// same registers, so they are formed here too.
module zl2_tagdir_engine_answer #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    c_valid,
    c_fix,
    c_kind,
    c_id,
    c_retry,
    c_go,
    c_set,
    c_addr,
    c_cpn,
    c_line,
    c_rsp_record,
    dec_ok,
    dec_present,
    dec_way,
    dec_quarantined,
    dec_holds_way,
    dec_read,
    dec_data_write,
    dec_data_way,
    dec_victim,
    dec_ev_line,
    dec_sharers,
    dec_owner,
    dec_dirty,
    dec_poison,
    ev_free_index,
    fix_take,
    r_f_valid,
    r_f_id,
    r_f_retry,
    r_f_flit,
    le_rd_rsp_data,
    le_rd_rsp_uncorrectable,
    d_c_set,
    le_wr_valid,
    le_wr_set,
    le_wr_way,
    le_wr_data,
    le_ev_data_valid,
    le_ev_data_index,
    le_ev_data_line,
    le_ev_data_bad,
    eop_rsp_valid,
    eop_rsp_kind,
    eop_rsp_id,
    eop_rsp_retry,
    eop_rsp_ok,
    eop_rsp_present,
    eop_rsp_way,
    eop_rsp_sharers,
    eop_rsp_owner,
    eop_rsp_dirty,
    eop_rsp_poison,
    eop_rsp_uncorrectable,
    eop_rsp_quarantined,
    eop_rsp_record_valid,
    eop_rsp_record_kind,
    eop_rsp_record_core,
    eop_rsp_record_txn,
    eop_rsp_line,
    eop_rsp_flit,
    f_new_error,
    f_addr,
    fix_valid,
    fix_issued,
    fix_id,
    fix_kind,
    fix_addr,
    fix_cpn,
    fix_way,
    fix_sharers,
    fix_record,
    other_set,
    held_ways,
    own_held,
    other_held
);

  `include "zl2_defs.vh"

  localparam EV_W = $clog2(EVICT_ENTRIES);
  localparam REC_W = 1 + REQ_KIND_W + CORE_W + TXN_W;

  input clk;
  input rst_n;
  // Stage C of lane E
  input c_valid;
  input c_fix;
  input [EOP_KIND_W-1:0] c_kind;
  input [EOP_ID_W-1:0] c_id;
  input c_retry;
  input c_go;
  input [SET_W-1:0] c_set;
  input [LINE_ADDR_W-1:0] c_addr;
  input [CPN_W-1:0] c_cpn;
  input [LINE_BITS-1:0] c_line;
  input [REC_W-1:0] c_rsp_record;
  input dec_ok;
  input dec_present;
  input [WAY_W-1:0] dec_way;
  input dec_quarantined;
  input dec_holds_way;
  input dec_read;
  input dec_data_write;
  input [WAY_W-1:0] dec_data_way;
  input dec_victim;
  input dec_ev_line;
  input [NUM_CORES-1:0] dec_sharers;
  input dec_owner;
  input dec_dirty;
  input dec_poison;
  input [EV_W-1:0] ev_free_index;
  input fix_take;
  // Replay answer
  input r_f_valid;
  input [EOP_ID_W-1:0] r_f_id;
  input r_f_retry;
  input [CF_W-1:0] r_f_flit;
  // Lane E read data at F
  input [LINE_BITS-1:0] le_rd_rsp_data;
  input le_rd_rsp_uncorrectable;
  input [SET_W-1:0] d_c_set;
  // Data write and eviction line
  output le_wr_valid;
  output [SET_W-1:0] le_wr_set;
  output [WAY_W-1:0] le_wr_way;
  output [LINE_BITS-1:0] le_wr_data;
  output le_ev_data_valid;
  output [EV_W-1:0] le_ev_data_index;
  output [LINE_BITS-1:0] le_ev_data_line;
  output le_ev_data_bad;
  // Answer to the mover
  output eop_rsp_valid;
  output [EOP_KIND_W-1:0] eop_rsp_kind;
  output [EOP_ID_W-1:0] eop_rsp_id;
  output eop_rsp_retry;
  output eop_rsp_ok;
  output eop_rsp_present;
  output [WAY_W-1:0] eop_rsp_way;
  output [NUM_CORES-1:0] eop_rsp_sharers;
  output eop_rsp_owner;
  output eop_rsp_dirty;
  output eop_rsp_poison;
  output eop_rsp_uncorrectable;
  output eop_rsp_quarantined;
  output eop_rsp_record_valid;
  output [REQ_KIND_W-1:0] eop_rsp_record_kind;
  output [CORE_W-1:0] eop_rsp_record_core;
  output [TXN_W-1:0] eop_rsp_record_txn;
  output [LINE_BITS-1:0] eop_rsp_line;
  output [CF_W-1:0] eop_rsp_flit;
  // Error log entry at F
  output f_new_error;
  output [LINE_ADDR_W-1:0] f_addr;
  // Repair pass
  output fix_valid;
  output fix_issued;
  output [EOP_ID_W-1:0] fix_id;
  output [EOP_KIND_W-1:0] fix_kind;
  output [LINE_ADDR_W-1:0] fix_addr;
  output [CPN_W-1:0] fix_cpn;
  output [WAY_W-1:0] fix_way;
  output [NUM_CORES-1:0] fix_sharers;
  output [REC_W-1:0] fix_record;
  // Held ways for lane D's, our own and the other engine decision's set at C
  input [SET_W-1:0] other_set;
  output [WAYS-1:0] held_ways;
  output [WAYS-1:0] own_held;
  output [WAYS-1:0] other_held;

  // Repair pass for a clean line that extraction found uncorrectable
  reg fix_valid_reg;
  reg fix_issued_reg;
  reg [EOP_ID_W-1:0] fix_id_reg;
  reg [EOP_KIND_W-1:0] fix_kind_reg;
  reg [LINE_ADDR_W-1:0] fix_addr_reg;
  reg [CPN_W-1:0] fix_cpn_reg;
  reg [SET_W-1:0] fix_set_reg;
  reg [WAY_W-1:0] fix_way_reg;
  reg [NUM_CORES-1:0] fix_sharers_reg;
  reg [REC_W-1:0] fix_record_reg;

  assign fix_valid = fix_valid_reg;
  assign fix_issued = fix_issued_reg;
  assign fix_id = fix_id_reg;
  assign fix_kind = fix_kind_reg;
  assign fix_addr = fix_addr_reg;
  assign fix_cpn = fix_cpn_reg;
  assign fix_way = fix_way_reg;
  assign fix_sharers = fix_sharers_reg;
  assign fix_record = fix_record_reg;

  // D, E and F registers
  reg d_valid_reg;
  reg d_fix_reg;
  reg [EOP_KIND_W-1:0] d_kind_reg;
  reg [EOP_ID_W-1:0] d_id_reg;
  reg d_retry_reg;
  reg d_ok_reg;
  reg d_present_reg;
  reg [WAY_W-1:0] d_way_reg;
  reg d_quarantined_reg;
  reg d_holds_way_reg;
  reg d_read_reg;
  reg d_write_reg;
  reg [WAY_W-1:0] d_data_way_reg;
  reg d_ev_reg;
  reg d_ev_line_reg;
  reg [EV_W-1:0] d_ev_index_reg;
  reg [REC_W-1:0] d_record_reg;
  reg [NUM_CORES-1:0] d_sharers_reg;
  reg d_owner_reg;
  reg d_dirty_reg;
  reg d_poison_reg;
  reg [SET_W-1:0] d_set_reg;
  reg [LINE_ADDR_W-1:0] d_addr_reg;
  reg [CPN_W-1:0] d_cpn_reg;
  reg [LINE_BITS-1:0] d_line_reg;

  reg e_valid_reg;
  reg e_fix_reg;
  reg [EOP_KIND_W-1:0] e_kind_reg;
  reg [EOP_ID_W-1:0] e_id_reg;
  reg e_retry_reg;
  reg e_ok_reg;
  reg e_present_reg;
  reg [WAY_W-1:0] e_way_reg;
  reg e_quarantined_reg;
  reg e_holds_way_reg;
  reg e_read_reg;
  reg e_ev_reg;
  reg e_ev_line_reg;
  reg [EV_W-1:0] e_ev_index_reg;
  reg [REC_W-1:0] e_record_reg;
  reg [NUM_CORES-1:0] e_sharers_reg;
  reg e_owner_reg;
  reg e_dirty_reg;
  reg e_poison_reg;
  reg [SET_W-1:0] e_set_reg;
  reg [LINE_ADDR_W-1:0] e_addr_reg;
  reg [CPN_W-1:0] e_cpn_reg;
  reg [LINE_BITS-1:0] e_line_reg;

  reg f_valid_reg;
  reg f_fix_reg;
  reg [EOP_KIND_W-1:0] f_kind_reg;
  reg [EOP_ID_W-1:0] f_id_reg;
  reg f_retry_reg;
  reg f_ok_reg;
  reg f_present_reg;
  reg [WAY_W-1:0] f_way_reg;
  reg f_quarantined_reg;
  reg f_holds_way_reg;
  reg f_read_reg;
  reg f_ev_reg;
  reg f_ev_line_reg;
  reg [EV_W-1:0] f_ev_index_reg;
  reg [REC_W-1:0] f_record_reg;
  reg [NUM_CORES-1:0] f_sharers_reg;
  reg f_owner_reg;
  reg f_dirty_reg;
  reg f_poison_reg;
  reg [SET_W-1:0] f_set_reg;
  reg [LINE_ADDR_W-1:0] f_addr_reg;
  reg [CPN_W-1:0] f_cpn_reg;
  reg [LINE_BITS-1:0] f_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
      f_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid;
      e_valid_reg <= d_valid_reg;
      f_valid_reg <= e_valid_reg;
    end
    d_fix_reg <= c_fix;
    d_kind_reg <= c_kind;
    d_id_reg <= c_id;
    d_retry_reg <= c_retry;
    d_ok_reg <= dec_ok && !c_retry;
    d_present_reg <= dec_present;
    d_way_reg <= dec_way;
    d_quarantined_reg <= dec_quarantined;
    d_holds_way_reg <= dec_holds_way && !c_retry;
    d_read_reg <= c_go && dec_read;
    d_write_reg <= c_go && dec_data_write;
    d_data_way_reg <= dec_data_way;
    d_ev_reg <= c_go && dec_victim;
    d_ev_line_reg <= dec_ev_line;
    d_ev_index_reg <= ev_free_index;
    d_record_reg <= c_rsp_record;
    d_sharers_reg <= dec_sharers;
    d_owner_reg <= dec_owner;
    d_dirty_reg <= dec_dirty;
    d_poison_reg <= dec_poison;
    d_set_reg <= c_set;
    d_addr_reg <= c_addr;
    d_cpn_reg <= c_cpn;
    d_line_reg <= c_line;

    e_fix_reg <= d_fix_reg;
    e_kind_reg <= d_kind_reg;
    e_id_reg <= d_id_reg;
    e_retry_reg <= d_retry_reg;
    e_ok_reg <= d_ok_reg;
    e_present_reg <= d_present_reg;
    e_way_reg <= d_way_reg;
    e_quarantined_reg <= d_quarantined_reg;
    e_holds_way_reg <= d_holds_way_reg;
    e_read_reg <= d_read_reg;
    e_ev_reg <= d_ev_reg;
    e_ev_line_reg <= d_ev_line_reg;
    e_ev_index_reg <= d_ev_index_reg;
    e_record_reg <= d_record_reg;
    e_sharers_reg <= d_sharers_reg;
    e_owner_reg <= d_owner_reg;
    e_dirty_reg <= d_dirty_reg;
    e_poison_reg <= d_poison_reg;
    e_set_reg <= d_set_reg;
    e_addr_reg <= d_addr_reg;
    e_cpn_reg <= d_cpn_reg;
    e_line_reg <= d_line_reg;

    f_fix_reg <= e_fix_reg;
    f_kind_reg <= e_kind_reg;
    f_id_reg <= e_id_reg;
    f_retry_reg <= e_retry_reg;
    f_ok_reg <= e_ok_reg;
    f_present_reg <= e_present_reg;
    f_way_reg <= e_way_reg;
    f_quarantined_reg <= e_quarantined_reg;
    f_holds_way_reg <= e_holds_way_reg;
    f_read_reg <= e_read_reg;
    f_ev_reg <= e_ev_reg;
    f_ev_line_reg <= e_ev_line_reg;
    f_ev_index_reg <= e_ev_index_reg;
    f_record_reg <= e_record_reg;
    f_sharers_reg <= e_sharers_reg;
    f_owner_reg <= e_owner_reg;
    f_dirty_reg <= e_dirty_reg;
    f_poison_reg <= e_poison_reg;
    f_set_reg <= e_set_reg;
    f_addr_reg <= e_addr_reg;
    f_cpn_reg <= e_cpn_reg;
    f_line_reg <= e_line_reg;
  end

  // D: data write
  assign le_wr_valid = d_valid_reg && d_write_reg;
  assign le_wr_set = d_set_reg;
  assign le_wr_way = d_data_way_reg;
  assign le_wr_data = d_line_reg;

  // F: eviction data, the operation's own line or the victim read at C
  assign le_ev_data_valid = f_valid_reg && f_ev_reg;
  assign le_ev_data_index = f_ev_index_reg;
  assign le_ev_data_line = f_ev_line_reg ? f_line_reg : le_rd_rsp_data;
  assign le_ev_data_bad = !f_ev_line_reg && le_rd_rsp_uncorrectable;

  // F: answer. A clean line with an uncorrectable error is answered after
  // its repair pass instead. A line that was already poisoned is not a new
  // error, so it is neither logged nor answered as uncorrectable.
  wire f_uncorrectable = f_read_reg && le_rd_rsp_uncorrectable;
  wire f_clean_error = f_valid_reg && f_uncorrectable && !f_dirty_reg;
  assign f_new_error = f_valid_reg && f_uncorrectable && !f_poison_reg;
  assign f_addr = f_addr_reg;

  // A repair pass that must retry stays in the repair register and answers nothing
  assign eop_rsp_valid = (f_valid_reg && !f_clean_error && !(f_fix_reg && f_retry_reg)) || r_f_valid;
  assign eop_rsp_kind = r_f_valid ? EOP_REPLAY : f_kind_reg;
  assign eop_rsp_id = r_f_valid ? r_f_id : f_id_reg;
  assign eop_rsp_retry = r_f_valid ? r_f_retry : f_retry_reg;
  assign eop_rsp_ok = r_f_valid ? !r_f_retry : f_ok_reg;
  assign eop_rsp_present = !r_f_valid && f_present_reg;
  assign eop_rsp_way = f_way_reg;
  assign eop_rsp_sharers = f_sharers_reg;
  assign eop_rsp_owner = f_owner_reg;
  assign eop_rsp_dirty = f_dirty_reg;
  assign eop_rsp_poison = f_poison_reg;
  assign eop_rsp_uncorrectable = !r_f_valid
      && (f_fix_reg || (f_uncorrectable && !f_poison_reg));
  assign eop_rsp_quarantined = !r_f_valid && f_quarantined_reg;
  assign eop_rsp_record_valid = !r_f_valid && f_record_reg[REC_W-1];
  assign eop_rsp_record_kind = f_record_reg[CORE_W+TXN_W+:REQ_KIND_W];
  assign eop_rsp_record_core = f_record_reg[TXN_W+:CORE_W];
  assign eop_rsp_record_txn = f_record_reg[0+:TXN_W];
  assign eop_rsp_line = le_rd_rsp_data;
  assign eop_rsp_flit = r_f_flit;

  // Repair register. Operations picked before the first clean error reached
  // F can meet one too, up to four behind it, so later ones wait in a backlog
  // instead of overwriting the register.
  localparam FIX_W = EOP_ID_W + EOP_KIND_W + LINE_ADDR_W + CPN_W + SET_W + WAY_W + NUM_CORES
      + REC_W;
  localparam BACKLOG = 4;

  reg [BACKLOG-1:0] backlog_valid_reg;
  reg [FIX_W-1:0] backlog_reg[0:BACKLOG-1];

  wire [FIX_W-1:0] f_fix_entry = {
    f_id_reg, f_kind_reg, f_addr_reg, f_cpn_reg, f_set_reg, f_way_reg, f_sharers_reg, f_record_reg
  };
  wire fix_done = c_valid && c_fix && !c_retry;
  wire fix_retried = c_valid && c_fix && c_retry;
  wire head_free = !fix_valid_reg || fix_done;
  wire head_from_backlog = head_free && backlog_valid_reg[0];
  wire head_from_f = head_free && !backlog_valid_reg[0] && f_clean_error;
  wire backlog_push = f_clean_error && !head_from_f;

  always @(posedge clk) begin : backlog_update
    integer k;
    reg [BACKLOG-1:0] valid_next;
    reg [FIX_W-1:0] entry_next[0:BACKLOG-1];
    integer fill;
    valid_next = backlog_valid_reg;
    for (k = 0; k < BACKLOG; k = k + 1) begin
      entry_next[k] = backlog_reg[k];
    end
    if (head_from_backlog) begin
      for (k = 0; k < BACKLOG - 1; k = k + 1) begin
        entry_next[k] = backlog_reg[k+1];
      end
      valid_next = {1'b0, backlog_valid_reg[BACKLOG-1:1]};
    end
    fill = 0;
    for (k = 0; k < BACKLOG; k = k + 1) begin
      if (valid_next[k]) begin
        fill = k + 1;
      end
    end
    if (backlog_push && fill < BACKLOG) begin
      entry_next[fill] = f_fix_entry;
      valid_next[fill] = 1'b1;
    end
    if (!rst_n) begin
      backlog_valid_reg <= {BACKLOG{1'b0}};
    end else begin
      backlog_valid_reg <= valid_next;
    end
    for (k = 0; k < BACKLOG; k = k + 1) begin
      backlog_reg[k] <= entry_next[k];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fix_valid_reg  <= 1'b0;
      fix_issued_reg <= 1'b0;
    end else begin
      if (head_from_backlog || head_from_f) begin
        fix_valid_reg  <= 1'b1;
        fix_issued_reg <= 1'b0;
      end else if (fix_done) begin
        fix_valid_reg  <= 1'b0;
        fix_issued_reg <= 1'b0;
      end else if (fix_retried) begin
        fix_issued_reg <= 1'b0;
      end else if (fix_take) begin
        fix_issued_reg <= 1'b1;
      end
    end
    if (head_from_backlog) begin
      {fix_id_reg, fix_kind_reg, fix_addr_reg, fix_cpn_reg, fix_set_reg, fix_way_reg, fix_sharers_reg,
       fix_record_reg} <= backlog_reg[0];
    end else if (head_from_f) begin
      {fix_id_reg, fix_kind_reg, fix_addr_reg, fix_cpn_reg, fix_set_reg, fix_way_reg, fix_sharers_reg,
       fix_record_reg} <= f_fix_entry;
    end
  end

  // Ways the mover's table does not show yet: the last three reserved,
  // vacated or installed ways, and the way of a line waiting for its repair
  // pass. One mask for each lane's set at C.
  function automatic [WAYS-1:0] held_in;
    input [SET_W-1:0] set;
    integer k;
    begin
      held_in = {WAYS{1'b0}};
      if (d_valid_reg && d_holds_way_reg && d_set_reg == set) begin
        held_in[d_way_reg] = 1'b1;
      end
      if (e_valid_reg && e_holds_way_reg && e_set_reg == set) begin
        held_in[e_way_reg] = 1'b1;
      end
      if (f_valid_reg && f_holds_way_reg && f_set_reg == set) begin
        held_in[f_way_reg] = 1'b1;
      end
      if (fix_valid_reg && fix_set_reg == set) begin
        held_in[fix_way_reg] = 1'b1;
      end
      for (k = 0; k < BACKLOG; k = k + 1) begin
        if (backlog_valid_reg[k] && backlog_reg[k][WAY_W+NUM_CORES+REC_W+:SET_W] == set) begin
          held_in[backlog_reg[k][NUM_CORES+REC_W+:WAY_W]] = 1'b1;
        end
      end
    end
  endfunction

  // Lane D looks the mover's table up at B, so its mask also holds the way
  // answered at F in the last cycle, which the table shows only from now on
  reg g_valid_reg;
  reg g_holds_way_reg;
  reg [SET_W-1:0] g_set_reg;
  reg [WAY_W-1:0] g_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g_valid_reg <= 1'b0;
    end else begin
      g_valid_reg <= f_valid_reg;
    end
    g_holds_way_reg <= f_holds_way_reg;
    g_set_reg <= f_set_reg;
    g_way_reg <= f_way_reg;
  end

  wire [WAYS-1:0] g_held = {{(WAYS - 1) {1'b0}}, g_valid_reg && g_holds_way_reg && g_set_reg == d_c_set}
      << g_way_reg;

  assign held_ways = held_in(d_c_set) | g_held;
  assign own_held = held_in(c_set);
  assign other_held = held_in(other_set);

endmodule
