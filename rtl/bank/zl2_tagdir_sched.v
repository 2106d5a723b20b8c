// Scheduler, stage A of the tag pipeline. Each cycle it picks one demand
// operation for lane D, with repairs first, then tracker passes, fills, and
// replays in the cycles ingress slots leave, and one engine operation for lane
// E in another sub-bank, and starts the tag and remap reads for them. In a
// cycle without any demand source lane D may take an engine install instead.
// While an eviction entry is kept for a maintenance command, the slots go
// first. We only pick what the later stages are sure to take, because nothing
// stalls after the pick.
module zl2_tagdir_sched #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter WBUF_DEPTH = 12,
    parameter SLOT_W = 5,
    parameter DAT_DEPTH = 6
) (
    clk,
    rst_n,
    bank_id,
    array_ready,
    scrub_pending,
    maint_kept,
    wbuf_count,
    dat_count,
    c_tag_writer,
    c_data,
    d_data,
    e_data,
    f_data,
    ecc_valid,
    ecc_addr,
    ecc_cpn,
    ecc_way,
    ecc_core,
    ecc_txn,
    ecc_take,
    slot_valid,
    slot_index,
    slot_flit,
    slot_take,
    trk_op_valid,
    trk_op_index,
    trk_op_wbdata,
    trk_op_way,
    trk_op_addr,
    trk_op_cpn,
    trk_op_core,
    trk_op_txn,
    trk_op_op,
    trk_op_grant,
    trk_op_err,
    trk_op_dirty_data,
    trk_op_link_valid,
    trk_op_link_fill,
    trk_op_take,
    fill_op_valid,
    fill_op_index,
    fill_op_merged,
    fill_op_addr,
    fill_op_cpn,
    fill_op_core,
    fill_op_txn,
    fill_op_kind,
    fill_op_err,
    fill_op_tracker,
    fill_op_more,
    fill_op_take,
    eng_valid,
    eng_replay,
    eng_flit,
    eng_take,
    le_valid,
    le_addr,
    le_cpn,
    le_sub_busy,
    le_d_sub,
    le_room,
    le_b_valid,
    le_b_may_write,
    le_b_sub,
    le_c_valid,
    le_take,
    le_rd_valid,
    le_rd_set,
    ld_valid,
    ld_addr,
    ld_cpn,
    ld_b_valid,
    ld_b_may_write,
    ld_b_sub,
    ld_c_valid,
    ld_take,
    tag_rd_valid,
    tag_rd_set,
    lk_valid,
    lk_page,
    lk_cpn,
    lk_fwd,
    b_valid,
    b_kind,
    b_src,
    b_op,
    b_core,
    b_txn,
    b_addr,
    b_cpn,
    b_aux,
    b_way,
    b_grant,
    b_err,
    b_flag,
    b_link_valid,
    b_link_fill,
    b_tracker,
    b_may_data,
    b_writes_tag
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam FILL_IDX_W = BANK_W;
  localparam WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);
  localparam DAT_COUNT_W = $clog2(DAT_DEPTH + 1);
  localparam SRC_W = 6;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  input array_ready;
  input scrub_pending;
  input maint_kept;
  input [WBUF_COUNT_W-1:0] wbuf_count;
  input [DAT_COUNT_W-1:0] dat_count;
  // Work behind the pick
  input c_tag_writer;
  input c_data;
  input d_data;
  input e_data;
  input f_data;
  // Sources
  input ecc_valid;
  input [LINE_ADDR_W-1:0] ecc_addr;
  input [CPN_W-1:0] ecc_cpn;
  input [WAY_W-1:0] ecc_way;
  input [CORE_W-1:0] ecc_core;
  input [TXN_W-1:0] ecc_txn;
  output ecc_take;
  input slot_valid;
  input [SLOT_W-1:0] slot_index;
  // verilator lint_off UNUSEDSIGNAL
  input [CF_W-1:0] slot_flit;
  // verilator lint_on UNUSEDSIGNAL
  output slot_take;
  input trk_op_valid;
  input [TRK_W-1:0] trk_op_index;
  input trk_op_wbdata;
  input [WAY_W-1:0] trk_op_way;
  input [LINE_ADDR_W-1:0] trk_op_addr;
  input [CPN_W-1:0] trk_op_cpn;
  input [CORE_W-1:0] trk_op_core;
  input [TXN_W-1:0] trk_op_txn;
  input [OP_W-1:0] trk_op_op;
  input [STATE_W-1:0] trk_op_grant;
  input trk_op_err;
  input trk_op_dirty_data;
  input trk_op_link_valid;
  input [FILL_IDX_W-1:0] trk_op_link_fill;
  output trk_op_take;
  input fill_op_valid;
  input [FILL_IDX_W-1:0] fill_op_index;
  input fill_op_merged;
  input [LINE_ADDR_W-1:0] fill_op_addr;
  input [CPN_W-1:0] fill_op_cpn;
  input [CORE_W-1:0] fill_op_core;
  input [TXN_W-1:0] fill_op_txn;
  input [REQ_KIND_W-1:0] fill_op_kind;
  input fill_op_err;
  input [TRK_W-1:0] fill_op_tracker;
  input fill_op_more;
  output fill_op_take;
  input eng_valid;
  input eng_replay;
  // verilator lint_off UNUSEDSIGNAL
  input [CF_W-1:0] eng_flit;
  // verilator lint_on UNUSEDSIGNAL
  output eng_take;
  // Lane E
  input le_valid;
  input [LINE_ADDR_W-1:0] le_addr;
  input [CPN_W-1:0] le_cpn;
  output [3:0] le_sub_busy;
  output [3:0] le_d_sub;
  input le_room;
  input le_b_valid;
  input le_b_may_write;
  input [1:0] le_b_sub;
  input le_c_valid;
  output le_take;
  output le_rd_valid;
  output [SET_W-1:0] le_rd_set;
  // Installs in lane D
  input ld_valid;
  input [LINE_ADDR_W-1:0] ld_addr;
  input [CPN_W-1:0] ld_cpn;
  input ld_b_valid;
  input ld_b_may_write;
  input [1:0] ld_b_sub;
  input ld_c_valid;
  output ld_take;
  // Reads started for the pick
  output tag_rd_valid;
  output [SET_W-1:0] tag_rd_set;
  output lk_valid;
  output [PAGE_W-1:0] lk_page;
  output [CPN_W-1:0] lk_cpn;
  output lk_fwd;
  // The picked operation, registered
  output b_valid;
  output [2:0] b_kind;
  output [SRC_W-1:0] b_src;
  output [OP_W-1:0] b_op;
  output [CORE_W-1:0] b_core;
  output [TXN_W-1:0] b_txn;
  output [LINE_ADDR_W-1:0] b_addr;
  output [CPN_W-1:0] b_cpn;
  output [CTRL_AUX_W-1:0] b_aux;
  output [WAY_W-1:0] b_way;
  output [STATE_W-1:0] b_grant;
  output b_err;
  output b_flag;
  output b_link_valid;
  output [FILL_IDX_W-1:0] b_link_fill;
  output [TRK_W-1:0] b_tracker;
  output b_may_data;
  output b_writes_tag;

  localparam [2:0] K_REQ = 3'd0;
  localparam [2:0] K_INSTALL = 3'd1;
  localparam [2:0] K_MERGED = 3'd2;
  localparam [2:0] K_COMPLETE = 3'd3;
  localparam [2:0] K_WBDATA = 3'd4;
  localparam [2:0] K_ECC = 3'd5;

  wire [BANK_W-1:0] own_bank = bank_id;

  // Only the line and frame bits of the address form the set
  // verilator lint_off UNUSEDSIGNAL
  function automatic [SET_W-1:0] set_of;
    input [LINE_ADDR_W-1:0] addr;
    input [CPN_W-1:0] cpn;
    reg [CPN_W+LINE_IN_PAGE_W-1:0] wide;
    begin
      wide   = {cpn >> BANK_W, addr[LINE_IN_PAGE_W-1:0]};
      set_of = wide[SET_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  reg b_valid_reg;
  reg [2:0] b_kind_reg;
  reg [SRC_W-1:0] b_src_reg;
  reg [OP_W-1:0] b_op_reg;
  reg [CORE_W-1:0] b_core_reg;
  reg [TXN_W-1:0] b_txn_reg;
  reg [LINE_ADDR_W-1:0] b_addr_reg;
  reg [CPN_W-1:0] b_cpn_reg;
  reg [CTRL_AUX_W-1:0] b_aux_reg;
  reg [WAY_W-1:0] b_way_reg;
  reg [STATE_W-1:0] b_grant_reg;
  reg b_err_reg;
  reg b_flag_reg;
  reg b_link_valid_reg;
  reg [FILL_IDX_W-1:0] b_link_fill_reg;
  reg [TRK_W-1:0] b_tracker_reg;
  reg b_may_data_reg;
  reg b_may_write_reg;
  reg b_writes_tag_reg;


  // Room checks for whatever is in flight behind A. Lane E needs room for
  // three writes, its own and demand's in this cycle and the next, so it
  // never takes a place that demand would need. An install in lane D needs
  // the same, and with both engine picks in one cycle the three cover them
  // and demand's write in the next cycle, because demand picked nothing.
  wire [3:0] tag_writers = {3'd0, b_valid_reg && b_writes_tag_reg}
      + {3'd0, c_tag_writer} + {3'd0, le_b_valid} + {3'd0, le_c_valid} + {3'd0, ld_b_valid}
      + {3'd0, ld_c_valid};
  wire [7:0] wbuf_used = {{(8 - WBUF_COUNT_W) {1'b0}}, wbuf_count} + {4'd0, tag_writers};
  wire wbuf_room = wbuf_used + 8'd1 <= WBUF_DEPTH;
  wire le_wbuf_room = wbuf_used + 8'd3 <= WBUF_DEPTH;
  wire [3:0] data_inflight = {3'd0, b_valid_reg && b_may_data_reg}
      + {3'd0, c_data} + {3'd0, d_data} + {3'd0, e_data} + {3'd0, f_data};
  wire dat_room = {{(8 - DAT_COUNT_W) {1'b0}}, dat_count} + {4'd0, data_inflight}
      + 8'd1 <= DAT_DEPTH;

  wire slot_may_data = slot_flit[CF_OP_LSB+:OP_W] != OP_WRITEBACK
      && slot_flit[CF_OP_LSB+:OP_W] != OP_REMAP_LOOKUP;
  wire [LINE_ADDR_W-1:0] slot_addr = slot_flit[CF_ADDR_LSB+:LINE_ADDR_W];

  // A write at D and a read at C must use different data sub-banks, and the
  // ops now in B of both lanes are the ones that will write at D when the
  // pick reaches C. The sub-bank is set bits 1:0, the low line bits. An
  // install at B is lane D's writer there, and an engine write like lane E's.
  reg [3:0] d_sub_busy;
  reg [3:0] e_sub_busy;

  always @(*) begin : sub_busy
    integer k;
    for (k = 0; k < 4; k = k + 1) begin
      d_sub_busy[k] = b_valid_reg && b_may_write_reg && b_addr_reg[1:0] == k[1:0];
      e_sub_busy[k] = (le_b_valid && le_b_may_write && le_b_sub == k[1:0])
          || (ld_b_valid && ld_b_may_write && ld_b_sub == k[1:0]);
    end
  end

  wire [3:0] sub_busy_any = d_sub_busy | e_sub_busy;
  wire [LINE_ADDR_W-1:0] replay_addr = eng_flit[CF_ADDR_LSB+:LINE_ADDR_W];
  wire ecc_half_busy = sub_busy_any[ecc_addr[1:0]];
  wire trk_half_busy = sub_busy_any[trk_op_addr[1:0]];
  wire fill_half_busy = sub_busy_any[fill_op_addr[1:0]];
  wire slot_half_busy = sub_busy_any[slot_addr[1:0]];
  wire eng_half_busy = sub_busy_any[replay_addr[1:0]];

  // Demand sources held back by an engine write at B. Neither engine pick is
  // made then, so demand waits at most one cycle for it.
  wire demand_held_by_e = (ecc_valid && e_sub_busy[ecc_addr[1:0]])
      || (trk_op_valid && e_sub_busy[trk_op_addr[1:0]])
      || (fill_op_valid && e_sub_busy[fill_op_addr[1:0]])
      || (eng_valid && eng_replay && e_sub_busy[replay_addr[1:0]])
      || (slot_valid && e_sub_busy[slot_addr[1:0]]);
  wire replay_may_data = eng_flit[CF_OP_LSB+:OP_W] != OP_WRITEBACK
      && eng_flit[CF_OP_LSB+:OP_W] != OP_REMAP_LOOKUP;
  wire eng_may_data = eng_replay && replay_may_data;

  wire pick_open = array_ready && !scrub_pending && wbuf_room;

  // Any demand source offered, picked or not, keeps installs out of lane D.
  // The engine picks do not leave out the offered sources' sub-banks, because
  // that puts the sources' addresses in front of lane E's whole choice and
  // its tag read address past the cycle.
  wire demand_offered = ecc_valid || trk_op_valid || fill_op_valid || (eng_valid && eng_replay)
      || slot_valid;

  // A replay takes a cycle that no ready slot wants, or goes first once it
  // has waited REPLAY_WAIT_MAX cycles. The wait starts over at every replay,
  // so a slot loses at most one cycle in five to a burst after an unlock.
  localparam [2:0] REPLAY_WAIT_MAX = 3'd4;
  reg [2:0] replay_wait_reg;
  wire slot_ready = slot_valid && !slot_half_busy && (dat_room || !slot_may_data);
  wire eng_turn = replay_wait_reg == REPLAY_WAIT_MAX || !slot_ready;

  // Source order as if stage A were open. While an eviction entry is kept for
  // a maintenance command, the slots go first, so that the command's slot
  // reaches the offer register and passes before anything that the kept
  // entry sends back.
  wire slot_kept = maint_kept && slot_ready;
  wire first_ecc = !slot_kept && ecc_valid && !ecc_half_busy;
  wire first_trk = !slot_kept && !first_ecc && trk_op_valid && !trk_half_busy && dat_room;
  wire first_fill = !slot_kept && !first_ecc && !first_trk && fill_op_valid && !fill_half_busy
      && dat_room;
  wire first_eng = !slot_kept && !first_ecc && !first_trk && !first_fill && eng_valid && eng_replay
      && eng_turn && !eng_half_busy && (dat_room || !eng_may_data);
  wire first_slot = slot_kept || (!first_ecc && !first_trk && !first_fill && !first_eng && slot_ready);

  wire pick_ecc = pick_open && first_ecc;
  wire pick_trk = pick_open && first_trk;
  wire pick_fill = pick_open && first_fill;
  wire pick_eng = pick_open && first_eng;
  wire pick_slot = pick_open && first_slot;

  assign eng_take = pick_eng;
  assign ecc_take = pick_ecc;
  assign trk_op_take = pick_trk;
  assign fill_op_take = pick_fill;
  assign slot_take = pick_slot;

  reg a_valid;
  reg [2:0] a_kind;
  reg [SRC_W-1:0] a_src;
  reg [OP_W-1:0] a_op;
  reg [CORE_W-1:0] a_core;
  reg [TXN_W-1:0] a_txn;
  reg [LINE_ADDR_W-1:0] a_addr;
  reg [CPN_W-1:0] a_cpn;
  reg [CTRL_AUX_W-1:0] a_aux;
  reg [WAY_W-1:0] a_way;
  reg [STATE_W-1:0] a_grant;
  reg a_err;
  reg a_flag;
  reg a_link_valid;
  reg [FILL_IDX_W-1:0] a_link_fill;
  reg [TRK_W-1:0] a_tracker;
  reg a_may_data;
  reg a_may_write;
  reg a_stale_check;

  always @(*) begin
    a_valid = pick_ecc || pick_trk || pick_fill || pick_eng || pick_slot;
    a_kind = K_REQ;
    a_src = {SRC_W{1'b0}};
    a_op = slot_flit[CF_OP_LSB+:OP_W];
    a_core = slot_flit[CF_CORE_LSB+:CORE_W];
    a_txn = slot_flit[CF_TXN_LSB+:TXN_W];
    a_addr = slot_addr;
    a_cpn = slot_flit[CF_CPN_LSB+:CPN_W];
    a_aux = slot_flit[CF_AUX_LSB+:CTRL_AUX_W];
    a_way = {WAY_W{1'b0}};
    a_grant = STATE_I;
    a_err = 1'b0;
    a_flag = 1'b0;
    a_link_valid = 1'b0;
    a_link_fill = {FILL_IDX_W{1'b0}};
    a_tracker = {TRK_W{1'b0}};
    a_may_data = slot_may_data;
    a_may_write = 1'b0;
    a_stale_check = 1'b1;
    if (pick_ecc) begin
      a_kind = K_ECC;
      a_core = ecc_core;
      a_txn = ecc_txn;
      a_addr = ecc_addr;
      a_cpn = ecc_cpn;
      a_way = ecc_way;
      a_may_data = 1'b0;
      a_stale_check = 1'b0;
    end else if (pick_trk) begin
      a_kind = trk_op_wbdata ? K_WBDATA : K_COMPLETE;
      a_src = {{(SRC_W - TRK_W) {1'b0}}, trk_op_index};
      a_op = trk_op_op;
      a_core = trk_op_core;
      a_txn = trk_op_txn;
      a_addr = trk_op_addr;
      a_cpn = trk_op_cpn;
      a_way = trk_op_way;
      a_grant = trk_op_grant;
      a_err = trk_op_err;
      a_flag = trk_op_dirty_data;
      a_link_valid = trk_op_link_valid;
      a_link_fill = trk_op_link_fill;
      a_tracker = trk_op_index;
      a_may_data = !trk_op_wbdata;
      a_may_write = trk_op_wbdata || trk_op_dirty_data;
      a_stale_check = 1'b0;
    end else if (pick_fill) begin
      a_kind = fill_op_merged ? K_MERGED : K_INSTALL;
      a_src = {{(SRC_W - FILL_IDX_W) {1'b0}}, fill_op_index};
      a_op = {{(OP_W - REQ_KIND_W) {1'b0}}, fill_op_kind};
      a_core = fill_op_core;
      a_txn = fill_op_txn;
      a_addr = fill_op_addr;
      a_cpn = fill_op_cpn;
      a_err = fill_op_err;
      a_flag = fill_op_more;
      a_tracker = fill_op_tracker;
      a_may_data = 1'b1;
      a_may_write = !fill_op_merged;
      a_stale_check = !fill_op_merged;
    end else if (pick_eng) begin
      a_op = eng_flit[CF_OP_LSB+:OP_W];
      a_core = eng_flit[CF_CORE_LSB+:CORE_W];
      a_txn = eng_flit[CF_TXN_LSB+:TXN_W];
      a_addr = replay_addr;
      a_cpn = eng_flit[CF_CPN_LSB+:CPN_W];
      a_aux = eng_flit[CF_AUX_LSB+:CTRL_AUX_W];
      a_may_data = replay_may_data;
    end else begin
      a_src = {{(SRC_W - SLOT_W) {1'b0}}, slot_index};
    end
  end

  wire [SET_W-1:0] a_set = set_of(a_addr, a_cpn);

  // An install takes lane D only with no demand offered, so the demand
  // source order is empty and the install's sub-bank selects lane E's
  // choice. Like the demand sub-bank, it leaves out the room checks.
  wire ld_go = ld_valid && !demand_offered;
  wire [3:0] ld_sub = {3'd0, ld_go} << ld_addr[1:0];
  wire le_open = array_ready && !scrub_pending && le_wbuf_room && le_room;

  assign ld_take = ld_go && le_open;

  assign tag_rd_valid = a_valid || ld_take;
  assign tag_rd_set = demand_offered ? a_set : set_of(ld_addr, ld_cpn);

  // Lane E pick. Both lanes' sub-banks are set bits 1:0 in both arrays, so
  // the two picks of a cycle are in different sets. The engine offers its
  // oldest operation that fits beside the stage B writes and lane D's pick,
  // which also tells it whether lane D leaves the shared ports free. Lane D's
  // sub-bank is taken from the source order without pick_open, which keeps
  // the write buffer count off lane E's tag read address. When stage A is
  // closed lane E picks nothing either, because it needs more room.
  reg [3:0] a_sub;

  always @(*) begin : lane_d_sub
    integer k;
    for (k = 0; k < 4; k = k + 1) begin
      a_sub[k] = (first_ecc && ecc_addr[1:0] == k[1:0])
          || (first_trk && trk_op_addr[1:0] == k[1:0])
          || (first_fill && fill_op_addr[1:0] == k[1:0])
          || (first_eng && replay_addr[1:0] == k[1:0])
          || (first_slot && slot_addr[1:0] == k[1:0]);
    end
  end

  assign le_sub_busy = sub_busy_any;
  assign le_d_sub = a_sub | ld_sub;
  wire [SET_W-1:0] le_set = set_of(le_addr, le_cpn);
  // A replay in lane D answers the mover at F, so lane E stays empty beside it
  wire pick_le = le_open && le_valid && !pick_eng && !demand_held_by_e;

  assign le_take = pick_le;
  assign le_rd_valid = pick_le;
  assign le_rd_set = le_set;

  assign lk_valid = a_valid && a_stale_check;
  assign lk_page = a_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W];
  assign lk_cpn = a_cpn;
  assign lk_fwd = home_bank(a_addr) == own_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      replay_wait_reg <= 3'd0;
    end else begin
      b_valid_reg <= a_valid;
      if (pick_eng || !(eng_valid && eng_replay)) begin
        replay_wait_reg <= 3'd0;
      end else if (replay_wait_reg != REPLAY_WAIT_MAX) begin
        replay_wait_reg <= replay_wait_reg + 3'd1;
      end
    end
    b_kind_reg <= a_kind;
    b_src_reg <= a_src;
    b_op_reg <= a_op;
    b_core_reg <= a_core;
    b_txn_reg <= a_txn;
    b_addr_reg <= a_addr;
    b_cpn_reg <= a_cpn;
    b_aux_reg <= a_aux;
    b_way_reg <= a_way;
    b_grant_reg <= a_grant;
    b_err_reg <= a_err;
    b_flag_reg <= a_flag;
    b_link_valid_reg <= a_link_valid;
    b_link_fill_reg <= a_link_fill;
    b_tracker_reg <= a_tracker;
    b_may_data_reg <= a_may_data;
    b_may_write_reg <= a_may_write;
    b_writes_tag_reg <= a_kind != K_REQ || a_op != OP_REMAP_LOOKUP;
  end


  assign b_valid = b_valid_reg;
  assign b_kind = b_kind_reg;
  assign b_src = b_src_reg;
  assign b_op = b_op_reg;
  assign b_core = b_core_reg;
  assign b_txn = b_txn_reg;
  assign b_addr = b_addr_reg;
  assign b_cpn = b_cpn_reg;
  assign b_aux = b_aux_reg;
  assign b_way = b_way_reg;
  assign b_grant = b_grant_reg;
  assign b_err = b_err_reg;
  assign b_flag = b_flag_reg;
  assign b_link_valid = b_link_valid_reg;
  assign b_link_fill = b_link_fill_reg;
  assign b_tracker = b_tracker_reg;
  assign b_may_data = b_may_data_reg;
  assign b_writes_tag = b_writes_tag_reg;

endmodule
