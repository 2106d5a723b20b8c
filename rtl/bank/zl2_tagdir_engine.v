// Engine operations of the line mover in the tag pipeline. An operation
// waits in a two-entry queue for the scheduler, is decided at stage C by
// zl2_tagdir_engine_decide from the same lookups as demand, and is answered
// at stage F with the read data, so one answer leaves per cycle. A clean line
// whose extraction reads an uncorrectable error is evicted by a second pass of
// our own before its answer goes out.
module zl2_tagdir_engine #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    eop_valid,
    eop_ready,
    eop_kind,
    eop_id,
    eop_set,
    eop_way,
    eop_addr,
    eop_cpn,
    eop_sharers,
    eop_owner,
    eop_dirty,
    eop_poison,
    eop_record_valid,
    eop_record_kind,
    eop_record_core,
    eop_record_txn,
    eop_line_valid,
    eop_line,
    eop_flit,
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
    eng_valid,
    eng_replay,
    eng_addr,
    eng_cpn,
    eng_flit,
    eng_may_write,
    eng_take,
    c_set,
    c_tag,
    c_addr,
    c_cpn,
    hit,
    hit_way,
    hit_entry,
    way_valid,
    victim_found,
    victim_way,
    victim_entry,
    victim_needs_evict,
    victim_stuck,
    set_bad,
    trk_look_match,
    trk_look_miss_record,
    trk_look_index,
    trk_look_core,
    trk_look_txn,
    trk_look_kind,
    trk_free_valid,
    trk_free_index,
    trk_resv_valid,
    trk_resv_index,
    ev_free_valid,
    ev_all_held,
    replay_free,
    c_engine,
    c_replay,
    eng_entry_write,
    eng_entry_way,
    eng_entry,
    eng_touch,
    eng_quarantine,
    eng_trk,
    eng_trk_index,
    eng_trk_state,
    eng_trk_core,
    eng_trk_txn,
    eng_trk_op,
    eng_victim,
    eng_ev_tag,
    eng_ev_sharers,
    eng_ev_dirty,
    eng_ev_poison,
    eng_ev_addr_valid,
    eng_data_read,
    eng_data_write,
    eng_data_way,
    held_ways,
    d_write,
    d_line,
    f_ev_line_valid,
    f_ev_line,
    rd_rsp_data,
    rd_rsp_uncorrectable
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;

  localparam REC_W = 1 + REQ_KIND_W + CORE_W + TXN_W;

  input clk;
  input rst_n;
  // Operations from the line mover
  input eop_valid;
  output eop_ready;
  input [EOP_KIND_W-1:0] eop_kind;
  input [EOP_ID_W-1:0] eop_id;
  // The frame gives the set bits above the line bits
  // verilator lint_off UNUSEDSIGNAL
  input [SET_W-1:0] eop_set;
  // verilator lint_on UNUSEDSIGNAL
  input [WAY_W-1:0] eop_way;
  // The line bits come from the set
  // verilator lint_off UNUSEDSIGNAL
  input [LINE_ADDR_W-1:0] eop_addr;
  // verilator lint_on UNUSEDSIGNAL
  input [CPN_W-1:0] eop_cpn;
  input [NUM_CORES-1:0] eop_sharers;
  input eop_owner;
  input eop_dirty;
  input eop_poison;
  input eop_record_valid;
  input [REQ_KIND_W-1:0] eop_record_kind;
  input [CORE_W-1:0] eop_record_core;
  input [TXN_W-1:0] eop_record_txn;
  input eop_line_valid;
  input [LINE_BITS-1:0] eop_line;
  input [CF_W-1:0] eop_flit;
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
  // Scheduler source
  output eng_valid;
  output eng_replay;
  output [LINE_ADDR_W-1:0] eng_addr;
  output [CPN_W-1:0] eng_cpn;
  output [CF_W-1:0] eng_flit;
  output eng_may_write;
  input eng_take;
  // Stage C lookups
  input [SET_W-1:0] c_set;
  input [TAG_W-1:0] c_tag;
  input [LINE_ADDR_W-1:0] c_addr;
  input [CPN_W-1:0] c_cpn;
  input hit;
  input [WAY_W-1:0] hit_way;
  input [TAG_ENTRY_W-1:0] hit_entry;
  input [WAYS-1:0] way_valid;
  input victim_found;
  input [WAY_W-1:0] victim_way;
  input [TAG_ENTRY_W-1:0] victim_entry;
  input victim_needs_evict;
  input victim_stuck;
  input set_bad;
  input trk_look_match;
  input trk_look_miss_record;
  input [TRK_W-1:0] trk_look_index;
  input [CORE_W-1:0] trk_look_core;
  input [TXN_W-1:0] trk_look_txn;
  input [REQ_KIND_W-1:0] trk_look_kind;
  input trk_free_valid;
  input [TRK_W-1:0] trk_free_index;
  input trk_resv_valid;
  input [TRK_W-1:0] trk_resv_index;
  input ev_free_valid;
  input ev_all_held;
  input replay_free;
  // Stage C decision
  output c_engine;
  output c_replay;
  output eng_entry_write;
  output [WAY_W-1:0] eng_entry_way;
  output [TAG_ENTRY_W-1:0] eng_entry;
  output eng_touch;
  output eng_quarantine;
  output eng_trk;
  output [TRK_W-1:0] eng_trk_index;
  output [TRK_STATE_W-1:0] eng_trk_state;
  output [CORE_W-1:0] eng_trk_core;
  output [TXN_W-1:0] eng_trk_txn;
  output [OP_W-1:0] eng_trk_op;
  output eng_victim;
  output [TAG_W-1:0] eng_ev_tag;
  output [NUM_CORES-1:0] eng_ev_sharers;
  output eng_ev_dirty;
  output eng_ev_poison;
  output eng_ev_addr_valid;
  output eng_data_read;
  output eng_data_write;
  output [WAY_W-1:0] eng_data_way;
  output [WAYS-1:0] held_ways;
  // Data stages
  output d_write;
  output [LINE_BITS-1:0] d_line;
  output f_ev_line_valid;
  output [LINE_BITS-1:0] f_ev_line;
  input [LINE_BITS-1:0] rd_rsp_data;
  input rd_rsp_uncorrectable;

  // Repair pass for a clean line that extraction found uncorrectable
  reg fix_valid_reg;
  reg fix_issued_reg;
  reg [EOP_ID_W-1:0] fix_id_reg;
  reg [LINE_ADDR_W-1:0] fix_addr_reg;
  reg [CPN_W-1:0] fix_cpn_reg;
  reg [SET_W-1:0] fix_set_reg;
  reg [WAY_W-1:0] fix_way_reg;
  reg [NUM_CORES-1:0] fix_sharers_reg;
  reg [REC_W-1:0] fix_record_reg;
  reg [CF_W-1:0] fix_flit_reg;

  // Operations queue here before the scheduler sees them. The queue's ready
  // comes from its count alone, so the mover's state never waits on this
  // cycle's scheduler pick. Two entries keep one operation per cycle.
  localparam QUEUE_W = EOP_KIND_W + EOP_ID_W + LINE_ADDR_W + WAY_W + CPN_W + NUM_CORES + 3 + REC_W
      + 1 + LINE_BITS + CF_W;

  wire queue_valid;
  wire [QUEUE_W-1:0] queue_data;
  wire queue_take;
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  zl2_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(2)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(eop_valid),
      .s_ready(eop_ready),
      .s_data({
        eop_kind,
        eop_id,
        eop_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W],
        eop_set[LINE_IN_PAGE_W-1:0],
        eop_way,
        eop_cpn,
        eop_sharers,
        eop_owner,
        eop_dirty,
        eop_poison,
        eop_record_valid,
        eop_record_kind,
        eop_record_core,
        eop_record_txn,
        eop_line_valid,
        eop_line,
        eop_flit
      }),
      .m_valid(queue_valid),
      .m_ready(queue_take),
      .m_data(queue_data),
      .count(queue_count)
  );

  wire [EOP_KIND_W-1:0] op_kind;
  wire [EOP_ID_W-1:0] op_id;
  wire [LINE_ADDR_W-1:0] op_line_addr;
  wire [WAY_W-1:0] op_way;
  wire [CPN_W-1:0] op_cpn;
  wire [NUM_CORES-1:0] op_sharers;
  wire op_owner;
  wire op_dirty;
  wire op_poison;
  wire [REC_W-1:0] op_record;
  wire op_line_valid;
  wire [LINE_BITS-1:0] op_line;
  wire [CF_W-1:0] op_flit;

  assign {op_kind, op_id, op_line_addr, op_way, op_cpn, op_sharers, op_owner, op_dirty, op_poison,
          op_record, op_line_valid, op_line, op_flit} = queue_data;

  wire fix_offer = fix_valid_reg && !fix_issued_reg;
  wire op_offer = queue_valid && !fix_valid_reg;

  assign eng_valid = fix_offer || op_offer;
  assign eng_replay = !fix_valid_reg && op_kind == EOP_REPLAY;
  assign eng_addr = fix_valid_reg ? fix_addr_reg : op_line_addr;
  assign eng_cpn = fix_valid_reg ? fix_cpn_reg : op_cpn;
  assign eng_flit = op_flit;
  assign eng_may_write = !fix_valid_reg && op_kind == EOP_INSTALL && op_line_valid;
  assign queue_take = eng_take && !fix_valid_reg;

  wire fix_take = eng_take && fix_valid_reg;
  wire op_take = eng_take && !fix_valid_reg;

  // B and C registers
  reg b_valid_reg;
  reg b_fix_reg;
  reg [EOP_KIND_W-1:0] b_kind_reg;
  reg [EOP_ID_W-1:0] b_id_reg;
  reg [WAY_W-1:0] b_way_reg;
  reg [NUM_CORES-1:0] b_sharers_reg;
  reg b_owner_reg;
  reg b_dirty_reg;
  reg b_poison_reg;
  reg [REC_W-1:0] b_record_reg;
  reg b_line_valid_reg;
  reg [LINE_BITS-1:0] b_line_reg;
  reg [CF_W-1:0] b_flit_reg;

  reg c_valid_reg;
  reg c_fix_reg;
  reg [EOP_KIND_W-1:0] c_kind_reg;
  reg [EOP_ID_W-1:0] c_id_reg;
  reg [WAY_W-1:0] c_way_reg;
  reg [NUM_CORES-1:0] c_sharers_reg;
  reg c_owner_reg;
  reg c_dirty_reg;
  reg c_poison_reg;
  reg [REC_W-1:0] c_record_reg;
  reg c_line_valid_reg;
  reg [LINE_BITS-1:0] c_line_reg;
  reg [CF_W-1:0] c_flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= eng_take;
      c_valid_reg <= b_valid_reg;
    end
    b_fix_reg <= fix_take;
    if (fix_take) begin
      b_kind_reg <= EOP_EXTRACT;
      b_id_reg <= fix_id_reg;
      b_way_reg <= fix_way_reg;
      b_sharers_reg <= fix_sharers_reg;
      b_owner_reg <= 1'b0;
      b_dirty_reg <= 1'b0;
      b_poison_reg <= 1'b0;
      b_record_reg <= fix_record_reg;
      b_line_valid_reg <= 1'b0;
      b_flit_reg <= fix_flit_reg;
    end else begin
      b_kind_reg <= op_kind;
      b_id_reg <= op_id;
      b_way_reg <= op_way;
      b_sharers_reg <= op_sharers;
      b_owner_reg <= op_owner;
      b_dirty_reg <= op_dirty;
      b_poison_reg <= op_poison;
      b_record_reg <= op_record;
      b_line_valid_reg <= op_line_valid;
      b_flit_reg <= op_flit;
    end
    if (op_take) begin
      b_line_reg <= op_line;
    end
    c_fix_reg <= b_fix_reg;
    c_kind_reg <= b_kind_reg;
    c_id_reg <= b_id_reg;
    c_way_reg <= b_way_reg;
    c_sharers_reg <= b_sharers_reg;
    c_owner_reg <= b_owner_reg;
    c_dirty_reg <= b_dirty_reg;
    c_poison_reg <= b_poison_reg;
    c_record_reg <= b_record_reg;
    c_line_valid_reg <= b_line_valid_reg;
    c_line_reg <= b_line_reg;
    c_flit_reg <= b_flit_reg;
  end

  // C: decide

  wire [REQ_KIND_W-1:0] c_record_kind = c_record_reg[CORE_W+TXN_W+:REQ_KIND_W];
  wire [CORE_W-1:0] c_record_core = c_record_reg[TXN_W+:CORE_W];
  wire [TXN_W-1:0] c_record_txn = c_record_reg[0+:TXN_W];

  wire dec_retry;
  wire dec_ok;
  wire dec_present;
  wire [WAY_W-1:0] dec_way;
  wire dec_quarantined;
  wire dec_holds_way;
  wire dec_read;
  wire dec_ev_line;
  wire [REC_W-1:0] dec_record;
  wire [NUM_CORES-1:0] dec_sharers;
  wire dec_owner;
  wire dec_dirty;
  wire dec_poison;
  wire dec_entry_write;
  wire [WAY_W-1:0] dec_entry_way;
  wire [TAG_ENTRY_W-1:0] dec_entry;
  wire dec_touch;
  wire dec_quarantine;
  wire dec_trk;
  wire [TRK_W-1:0] dec_trk_index;
  wire [TRK_STATE_W-1:0] dec_trk_state;
  wire dec_trk_record;
  wire dec_victim;
  wire [TAG_W-1:0] dec_ev_tag;
  wire [NUM_CORES-1:0] dec_ev_sharers;
  wire dec_ev_dirty;
  wire dec_ev_addr_valid;
  wire dec_data_read;
  wire dec_data_write;
  wire [WAY_W-1:0] dec_data_way;

  zl2_tagdir_engine_decide #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_decide (
      .c_fix(c_fix_reg),
      .c_kind(c_kind_reg),
      .c_way(c_way_reg),
      .c_sharers(c_sharers_reg),
      .c_owner(c_owner_reg),
      .c_dirty(c_dirty_reg),
      .c_poison(c_poison_reg),
      .c_record(c_record_reg),
      .c_line_valid(c_line_valid_reg),
      .c_tag(c_tag),
      .hit(hit),
      .hit_way(hit_way),
      .hit_entry(hit_entry),
      .way_valid(way_valid),
      .victim_found(victim_found),
      .victim_way(victim_way),
      .victim_entry(victim_entry),
      .victim_needs_evict(victim_needs_evict),
      .victim_stuck(victim_stuck),
      .set_bad(set_bad),
      .trk_look_match(trk_look_match),
      .trk_look_miss_record(trk_look_miss_record),
      .trk_look_index(trk_look_index),
      .trk_look_core(trk_look_core),
      .trk_look_txn(trk_look_txn),
      .trk_look_kind(trk_look_kind),
      .trk_free_valid(trk_free_valid),
      .trk_free_index(trk_free_index),
      .trk_resv_valid(trk_resv_valid),
      .trk_resv_index(trk_resv_index),
      .ev_free_valid(ev_free_valid),
      .ev_all_held(ev_all_held),
      .replay_free(replay_free),
      .dec_retry(dec_retry),
      .dec_ok(dec_ok),
      .dec_present(dec_present),
      .dec_way(dec_way),
      .dec_quarantined(dec_quarantined),
      .dec_holds_way(dec_holds_way),
      .dec_read(dec_read),
      .dec_ev_line(dec_ev_line),
      .dec_record(dec_record),
      .dec_sharers(dec_sharers),
      .dec_owner(dec_owner),
      .dec_dirty(dec_dirty),
      .dec_poison(dec_poison),
      .dec_entry_write(dec_entry_write),
      .dec_entry_way(dec_entry_way),
      .dec_entry(dec_entry),
      .dec_touch(dec_touch),
      .dec_quarantine(dec_quarantine),
      .dec_trk(dec_trk),
      .dec_trk_index(dec_trk_index),
      .dec_trk_state(dec_trk_state),
      .dec_trk_record(dec_trk_record),
      .dec_victim(dec_victim),
      .dec_ev_tag(dec_ev_tag),
      .dec_ev_sharers(dec_ev_sharers),
      .dec_ev_dirty(dec_ev_dirty),
      .dec_ev_addr_valid(dec_ev_addr_valid),
      .dec_data_read(dec_data_read),
      .dec_data_write(dec_data_write),
      .dec_data_way(dec_data_way)
  );

  wire c_replay_op = c_valid_reg && !c_fix_reg && c_kind_reg == EOP_REPLAY;
  wire c_go = c_valid_reg && !c_replay_op && !dec_retry;

  assign c_engine = c_valid_reg && !c_replay_op;
  assign c_replay = c_replay_op;
  assign eng_entry_write = c_go && dec_entry_write;
  assign eng_entry_way = dec_entry_way;
  assign eng_entry = dec_entry;
  assign eng_touch = c_go && dec_touch;
  assign eng_quarantine = c_go && dec_quarantine;
  assign eng_trk = c_go && dec_trk;
  assign eng_trk_index = dec_trk_index;
  assign eng_trk_state = dec_trk_state;
  assign eng_trk_core = c_record_core;
  assign eng_trk_txn = c_record_txn;
  assign eng_trk_op = {{(OP_W - REQ_KIND_W) {1'b0}}, c_record_kind};
  assign eng_victim = c_go && dec_victim;
  assign eng_ev_tag = dec_ev_tag;
  assign eng_ev_sharers = dec_ev_sharers;
  assign eng_ev_dirty = dec_ev_dirty;
  assign eng_ev_poison = dec_ev_line && !c_fix_reg && c_poison_reg;
  assign eng_ev_addr_valid = dec_ev_addr_valid;
  assign eng_data_read = c_go && dec_data_read;
  assign eng_data_write = c_go && dec_data_write;
  assign eng_data_way = dec_data_way;

  // Record answered with an install or quarantine is not echoed
  wire [REC_W-1:0] c_rsp_record = dec_trk_record ? {REC_W{1'b0}} : dec_record;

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
  reg d_ev_line_reg;
  reg [REC_W-1:0] d_record_reg;
  reg [NUM_CORES-1:0] d_sharers_reg;
  reg d_owner_reg;
  reg d_dirty_reg;
  reg d_poison_reg;
  reg [SET_W-1:0] d_set_reg;
  reg [LINE_ADDR_W-1:0] d_addr_reg;
  reg [CPN_W-1:0] d_cpn_reg;
  reg [LINE_BITS-1:0] d_line_reg;
  reg [CF_W-1:0] d_flit_reg;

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
  reg e_ev_line_reg;
  reg [REC_W-1:0] e_record_reg;
  reg [NUM_CORES-1:0] e_sharers_reg;
  reg e_owner_reg;
  reg e_dirty_reg;
  reg e_poison_reg;
  reg [SET_W-1:0] e_set_reg;
  reg [LINE_ADDR_W-1:0] e_addr_reg;
  reg [CPN_W-1:0] e_cpn_reg;
  reg [LINE_BITS-1:0] e_line_reg;
  reg [CF_W-1:0] e_flit_reg;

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
  reg f_ev_line_reg;
  reg [REC_W-1:0] f_record_reg;
  reg [NUM_CORES-1:0] f_sharers_reg;
  reg f_owner_reg;
  reg f_dirty_reg;
  reg f_poison_reg;
  reg [SET_W-1:0] f_set_reg;
  reg [LINE_ADDR_W-1:0] f_addr_reg;
  reg [CPN_W-1:0] f_cpn_reg;
  reg [LINE_BITS-1:0] f_line_reg;
  reg [CF_W-1:0] f_flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
      f_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
      e_valid_reg <= d_valid_reg;
      f_valid_reg <= e_valid_reg;
    end
    d_fix_reg <= c_fix_reg;
    d_kind_reg <= c_kind_reg;
    d_id_reg <= c_id_reg;
    d_retry_reg <= dec_retry;
    d_ok_reg <= dec_ok;
    d_present_reg <= dec_present;
    d_way_reg <= dec_way;
    d_quarantined_reg <= dec_quarantined;
    d_holds_way_reg <= dec_holds_way;
    d_read_reg <= c_go && dec_read;
    d_write_reg <= c_go && dec_data_write;
    d_ev_line_reg <= c_go && dec_ev_line;
    d_record_reg <= c_rsp_record;
    d_sharers_reg <= dec_sharers;
    d_owner_reg <= dec_owner;
    d_dirty_reg <= dec_dirty;
    d_poison_reg <= dec_poison;
    d_set_reg <= c_set;
    d_addr_reg <= c_addr;
    d_cpn_reg <= c_cpn;
    d_line_reg <= c_line_reg;
    d_flit_reg <= c_flit_reg;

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
    e_ev_line_reg <= d_ev_line_reg;
    e_record_reg <= d_record_reg;
    e_sharers_reg <= d_sharers_reg;
    e_owner_reg <= d_owner_reg;
    e_dirty_reg <= d_dirty_reg;
    e_poison_reg <= d_poison_reg;
    e_set_reg <= d_set_reg;
    e_addr_reg <= d_addr_reg;
    e_cpn_reg <= d_cpn_reg;
    e_line_reg <= d_line_reg;
    e_flit_reg <= d_flit_reg;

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
    f_ev_line_reg <= e_ev_line_reg;
    f_record_reg <= e_record_reg;
    f_sharers_reg <= e_sharers_reg;
    f_owner_reg <= e_owner_reg;
    f_dirty_reg <= e_dirty_reg;
    f_poison_reg <= e_poison_reg;
    f_set_reg <= e_set_reg;
    f_addr_reg <= e_addr_reg;
    f_cpn_reg <= e_cpn_reg;
    f_line_reg <= e_line_reg;
    f_flit_reg <= e_flit_reg;
  end

  assign d_write = d_valid_reg && d_write_reg;
  assign d_line = d_line_reg;
  assign f_ev_line_valid = f_valid_reg && f_ev_line_reg;
  assign f_ev_line = f_line_reg;

  // F: answer. A clean line with an uncorrectable error is answered after
  // its repair pass instead.
  wire f_clean_error = f_valid_reg && f_read_reg && rd_rsp_uncorrectable && !f_dirty_reg;

  assign eop_rsp_valid = f_valid_reg && !f_clean_error;
  assign eop_rsp_kind = f_kind_reg;
  assign eop_rsp_id = f_id_reg;
  assign eop_rsp_retry = f_retry_reg;
  assign eop_rsp_ok = f_ok_reg;
  assign eop_rsp_present = f_present_reg;
  assign eop_rsp_way = f_way_reg;
  assign eop_rsp_sharers = f_sharers_reg;
  assign eop_rsp_owner = f_owner_reg;
  assign eop_rsp_dirty = f_dirty_reg;
  assign eop_rsp_poison = f_poison_reg;
  assign eop_rsp_uncorrectable = f_fix_reg || (f_read_reg && rd_rsp_uncorrectable);
  assign eop_rsp_quarantined = f_quarantined_reg;
  assign eop_rsp_record_valid = f_record_reg[REC_W-1];
  assign eop_rsp_record_kind = f_record_reg[CORE_W+TXN_W+:REQ_KIND_W];
  assign eop_rsp_record_core = f_record_reg[TXN_W+:CORE_W];
  assign eop_rsp_record_txn = f_record_reg[0+:TXN_W];
  assign eop_rsp_line = rd_rsp_data;
  assign eop_rsp_flit = f_flit_reg;

  // Repair register
  always @(posedge clk) begin
    if (!rst_n) begin
      fix_valid_reg  <= 1'b0;
      fix_issued_reg <= 1'b0;
    end else begin
      if (f_clean_error) begin
        fix_valid_reg  <= 1'b1;
        fix_issued_reg <= 1'b0;
      end else if (c_valid_reg && c_fix_reg) begin
        fix_valid_reg  <= dec_retry;
        fix_issued_reg <= 1'b0;
      end else if (fix_take) begin
        fix_issued_reg <= 1'b1;
      end
    end
    if (f_clean_error) begin
      fix_id_reg <= f_id_reg;
      fix_addr_reg <= f_addr_reg;
      fix_cpn_reg <= f_cpn_reg;
      fix_set_reg <= f_set_reg;
      fix_way_reg <= f_way_reg;
      fix_sharers_reg <= f_sharers_reg;
      fix_record_reg <= f_record_reg;
      fix_flit_reg <= f_flit_reg;
    end
  end

  // Ways the mover's table does not show yet: the last three reserved or
  // vacated ways, and the way of a line waiting for its repair pass
  reg [WAYS-1:0] held_mask;

  always @(*) begin
    held_mask = {WAYS{1'b0}};
    if (d_valid_reg && d_holds_way_reg && d_set_reg == c_set) begin
      held_mask[d_way_reg] = 1'b1;
    end
    if (e_valid_reg && e_holds_way_reg && e_set_reg == c_set) begin
      held_mask[e_way_reg] = 1'b1;
    end
    if (f_valid_reg && f_holds_way_reg && f_set_reg == c_set) begin
      held_mask[f_way_reg] = 1'b1;
    end
    if (fix_valid_reg && fix_set_reg == c_set) begin
      held_mask[fix_way_reg] = 1'b1;
    end
  end

  assign held_ways = held_mask;

endmodule
