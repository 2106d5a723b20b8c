// Eviction buffer. A victim arrives with its directory from the decide stage
// and its data two cycles later, and the inverse table gives its OS address.
// Every sharer is then back-invalidated, dirty snoop data replaces the line,
// and a dirty line goes to its bridge as MEM_WR under one writeback credit
// per bridge. The entry frees on WR_ACK, or when the snoops are done for a
// clean line. A victim whose inverse entry has a parity error can be neither
// snooped nor written without its OS page, so it is reported as lost with its
// cache address and its entry frees. A poisoned line from the line mover is
// reported with its OS address before anything else happens to it.
module zl2_evict #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    free_valid,
    free_index,
    look_set,
    look_tag,
    look_match,
    look_index,
    held_valid,
    held_cpn,
    alloc_valid,
    alloc_index,
    alloc_set,
    alloc_tag,
    alloc_sharers,
    alloc_dirty,
    alloc_poison,
    alloc_addr_valid,
    alloc_addr,
    alloc_maint,
    alloc_drop,
    alloc_nodata,
    alloc_wake_valid,
    alloc_wake_index,
    data_valid,
    data_index,
    data_line,
    data_bad,
    inv_valid,
    inv_ready,
    inv_cpn,
    inv_rsp_valid,
    inv_rsp_page,
    inv_rsp_no_occupant,
    inv_rsp_error,
    snoop_credit,
    snoop_valid,
    snoop_index,
    snoop_core,
    snoop_addr,
    snoop_take,
    ack_valid,
    ack_index,
    ack_core,
    sdat_valid,
    sdat_index,
    sdat_core,
    sdat_beat,
    sdat_data,
    m_dat_valid,
    m_dat_ready,
    m_dat_flit,
    wr_ack_valid,
    wr_ack_bridge,
    wr_ack_err,
    maint_done_valid,
    maint_done_written,
    maint_done_cause,
    wake_valid,
    wake_index,
    wake_err,
    m_err_valid,
    m_err_cause,
    m_err_addr,
    poison_valid,
    poison_ready,
    poison_addr,
    release_now,
    busy,
    lock_frame,
    lock_busy
);

  `include "zl2_defs.vh"

  localparam EV_W = 3;
  localparam TRK_W = 4;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  output free_valid;
  output [EV_W-1:0] free_index;
  // Lookup from the decide stage
  input [SET_W-1:0] look_set;
  input [TAG_W-1:0] look_tag;
  output look_match;
  output [EV_W-1:0] look_index;
  output held_valid;
  output [CPN_W-1:0] held_cpn;
  // Victim from the decide stage, data from the response stage
  input alloc_valid;
  input [EV_W-1:0] alloc_index;
  input [SET_W-1:0] alloc_set;
  input [TAG_W-1:0] alloc_tag;
  input [NUM_CORES-1:0] alloc_sharers;
  input alloc_dirty;
  // Poisoned line, given with its OS address
  input alloc_poison;
  // OS address given with the line, which skips the inverse lookup
  input alloc_addr_valid;
  input [LINE_ADDR_W-1:0] alloc_addr;
  // Maintenance entries: a flush or clean write, an invalidate that writes
  // nothing, and the tracker entry that holds a cleaned line meanwhile
  input alloc_maint;
  input alloc_drop;
  // No line data follows (an invalidate, or a clean line with a bad copy)
  input alloc_nodata;
  input alloc_wake_valid;
  input [TRK_W-1:0] alloc_wake_index;
  input data_valid;
  input [EV_W-1:0] data_index;
  input [LINE_BITS-1:0] data_line;
  input data_bad;
  // Inverse lookup
  output inv_valid;
  input inv_ready;
  output [CPN_W-1:0] inv_cpn;
  input inv_rsp_valid;
  input [PAGE_W-1:0] inv_rsp_page;
  input inv_rsp_no_occupant;
  input inv_rsp_error;
  // Snoop issue
  input [NUM_CLUSTERS-1:0] snoop_credit;
  output snoop_valid;
  output [EV_W-1:0] snoop_index;
  output [CORE_W-1:0] snoop_core;
  output [LINE_ADDR_W-1:0] snoop_addr;
  input snoop_take;
  // Snoop answers
  input [1:0] ack_valid;
  input [2*EV_W-1:0] ack_index;
  input [2*CORE_W-1:0] ack_core;
  input [1:0] sdat_valid;
  input [2*EV_W-1:0] sdat_index;
  input [2*CORE_W-1:0] sdat_core;
  input [1:0] sdat_beat;
  input [2*RING_DATA_W-1:0] sdat_data;
  // Memory writes
  output m_dat_valid;
  input m_dat_ready;
  output [DF_W-1:0] m_dat_flit;
  input [1:0] wr_ack_valid;
  input [1:0] wr_ack_bridge;
  input [1:0] wr_ack_err;
  // Maintenance entry finished
  output maint_done_valid;
  output maint_done_written;
  output [MAINT_CAUSE_W-1:0] maint_done_cause;
  output wake_valid;
  output [TRK_W-1:0] wake_index;
  output wake_err;
  // Errors
  output m_err_valid;
  output [3:0] m_err_cause;
  output [LINE_ADDR_W-1:0] m_err_addr;
  output poison_valid;
  input poison_ready;
  output [LINE_ADDR_W-1:0] poison_addr;
  output [EVICT_ENTRIES-1:0] release_now;
  output [EVICT_ENTRIES-1:0] busy;
  input [2*CPN_W-1:0] lock_frame;
  output [1:0] lock_busy;

  localparam CORE_IDX_W = $clog2(NUM_CORES);
  localparam N = EVICT_ENTRIES;

  localparam [2:0] V_FREE = 3'd0;
  localparam [2:0] V_ADDR = 3'd1;
  localparam [2:0] V_SNOOP = 3'd2;
  localparam [2:0] V_WRITE = 3'd3;
  localparam [2:0] V_ACK = 3'd4;

  localparam [3:0] ERR_CAUSE_LOST = 4'd0;
  localparam [3:0] ERR_CAUSE_REMAP = 4'd2;

  reg [2:0] state_reg[0:N-1];
  reg [SET_W-1:0] set_reg[0:N-1];
  reg [TAG_W-1:0] tag_reg[0:N-1];
  reg [LINE_ADDR_W-1:0] addr_reg[0:N-1];
  reg [NUM_CORES-1:0] to_send_reg[0:N-1];
  reg [NUM_CORES-1:0] pending_reg[0:N-1];
  reg dirty_reg[0:N-1];
  reg have_data_reg[0:N-1];
  reg have_addr_reg[0:N-1];
  reg inv_sent_reg[0:N-1];
  reg [BEATS_PER_LINE-1:0] sdat_beats_reg[0:N-1];
  reg [LINE_BITS-1:0] line_reg[0:N-1];
  reg maint_reg[0:N-1];
  reg drop_reg[0:N-1];
  reg wake_reg[0:N-1];
  reg [TRK_W-1:0] wake_index_reg[0:N-1];
  reg bad_reg[0:N-1];
  reg report_reg[0:N-1];


  // Allocation register. alloc_valid comes at the end of stage C, so the
  // entry is written a cycle later, and until then the free, lookup, busy
  // and lock outputs take the registered victim as if it were in its entry.
  reg alloc_valid_reg;
  reg [EV_W-1:0] alloc_index_reg;
  reg [SET_W-1:0] alloc_set_reg;
  reg [TAG_W-1:0] alloc_tag_reg;
  reg [NUM_CORES-1:0] alloc_sharers_reg;
  reg alloc_dirty_reg;
  reg alloc_poison_reg;
  reg alloc_addr_valid_reg;
  reg [LINE_ADDR_W-1:0] alloc_addr_reg;
  reg alloc_maint_reg;
  reg alloc_drop_reg;
  reg alloc_nodata_reg;
  reg alloc_wake_valid_reg;
  reg [TRK_W-1:0] alloc_wake_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
    end else begin
      alloc_valid_reg <= alloc_valid;
    end
    alloc_index_reg <= alloc_index;
    alloc_set_reg <= alloc_set;
    alloc_tag_reg <= alloc_tag;
    alloc_sharers_reg <= alloc_sharers;
    alloc_dirty_reg <= alloc_dirty;
    alloc_poison_reg <= alloc_poison;
    alloc_addr_valid_reg <= alloc_addr_valid;
    alloc_addr_reg <= alloc_addr;
    alloc_maint_reg <= alloc_maint;
    alloc_drop_reg <= alloc_drop;
    alloc_nodata_reg <= alloc_nodata;
    alloc_wake_valid_reg <= alloc_wake_valid;
    alloc_wake_index_reg <= alloc_wake_index;
  end

  reg [N-1:0] alloc_vec;
  reg [SET_W-1:0] line_set[0:N-1];
  reg [TAG_W-1:0] line_tag[0:N-1];

  always @(*) begin : allocated_lines
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      alloc_vec[i] = alloc_valid_reg && alloc_index_reg == i[EV_W-1:0];
      line_set[i]  = alloc_vec[i] ? alloc_set_reg : set_reg[i];
      line_tag[i]  = alloc_vec[i] ? alloc_tag_reg : tag_reg[i];
    end
  end

  // Frame of a victim from its tag and set
  wire [CPN_W-1:0] own_bank_cpn = {{(CPN_W - BANK_W) {1'b0}}, bank_id};
  wire [CPN_W-1:0] frame_cpn[0:N-1];
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_cpn
      wire [CPN_W-1:0] tag_wide = {{(CPN_W - TAG_W) {1'b0}}, line_tag[g]};
      wire [CPN_W-1:0] set_wide = {{(CPN_W - SET_W) {1'b0}}, line_set[g]};
      assign frame_cpn[g] = (tag_wide << (BANK_W + PAGE_SET_W))
          | ((set_wide >> LINE_IN_PAGE_W) << BANK_W) | own_bank_cpn;
    end
  endgenerate

  // Free entry
  reg [N-1:0] free_reg;
  reg [EV_W-1:0] free_pick;

  always @(*) begin : free_scan
    integer i;
    free_pick = {EV_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (free_reg[i]) begin
        free_pick = i[EV_W-1:0];
      end
    end
  end

  assign free_valid = |free_reg;
  assign free_index = free_pick;

  // Lookup
  reg [N-1:0] busy_vec;
  reg look_found;
  reg [EV_W-1:0] look_pick;

  always @(*) begin : line_lookup
    integer i;
    look_found = 1'b0;
    look_pick = {EV_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      busy_vec[i] = !free_reg[i];
      if (busy_vec[i] && line_set[i] == look_set && line_tag[i] == look_tag) begin
        look_found = 1'b1;
        look_pick = i[EV_W-1:0];
      end
    end
  end

  assign look_match = look_found;
  assign look_index = look_pick;
  assign busy = busy_vec;

  // Entries holding a line of a frame being swapped
  reg [1:0] lock_busy_vec;

  always @(*) begin : lock_lookup
    integer f;
    integer i;
    lock_busy_vec = 2'b00;
    for (f = 0; f < 2; f = f + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (busy_vec[i] && frame_cpn[i] == lock_frame[f*CPN_W+:CPN_W]) begin
          lock_busy_vec[f] = 1'b1;
        end
      end
    end
  end

  assign lock_busy = lock_busy_vec;

  // Inverse lookups
  reg [N-1:0] inv_want;
  reg [EV_W-1:0] inv_lowest;
  reg [EV_W-1:0] inv_pick;
  reg inv_wait_reg;
  reg [EV_W-1:0] inv_wait_pick_reg;
  wire inv_fifo_ready;
  // Inverse lookups are answered in order, so a response always has a waiting entry
  // verilator lint_off UNUSEDSIGNAL
  wire inv_fifo_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [EV_W-1:0] inv_fifo_index;

  // A lookup that the remap unit has not taken keeps its entry, so that a
  // younger entry at a lower index cannot change the request under it
  always @(*) begin : inverse_pick
    integer i;
    inv_lowest = {EV_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      inv_want[i] = state_reg[i] == V_ADDR && !inv_sent_reg[i];
      if (inv_want[i]) begin
        inv_lowest = i[EV_W-1:0];
      end
    end
    inv_pick = (inv_wait_reg && inv_want[inv_wait_pick_reg]) ? inv_wait_pick_reg : inv_lowest;
  end

  assign inv_valid = |inv_want && inv_fifo_ready;
  assign inv_cpn = frame_cpn[inv_pick];

  always @(posedge clk) begin
    if (!rst_n) begin
      inv_wait_reg <= 1'b0;
      inv_wait_pick_reg <= {EV_W{1'b0}};
    end else begin
      inv_wait_reg <= inv_valid && !inv_ready;
      inv_wait_pick_reg <= inv_pick;
    end
  end
  wire inv_issue = inv_valid && inv_ready;

  zl2_fifo #(
      .WIDTH(EV_W),
      .DEPTH(N)
  ) u_inv_order (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(inv_issue),
      .s_ready(inv_fifo_ready),
      .s_data(inv_pick),
      .m_valid(inv_fifo_valid),
      .m_ready(inv_rsp_valid),
      .m_data(inv_fifo_index),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // A frame with no occupant holds no OS page, so its data is dropped and a
  // dirty loss is reported. A parity error leaves the occupant unknown, so the
  // line is dropped as lost and reported with its cache address (frame and
  // line). Cores may still hold it, but the remap unit has quarantined the
  // inverse set, so every request to the page is answered with the error flag
  // and no core can take the line again.
  wire inv_none = inv_rsp_valid && inv_rsp_no_occupant && !inv_rsp_error;
  wire inv_lost = inv_rsp_valid && inv_rsp_error;
  wire [CPN_W-1:0] lost_cpn = frame_cpn[inv_fifo_index];
  wire [LINE_IN_PAGE_W-1:0] lost_line = set_reg[inv_fifo_index][LINE_IN_PAGE_W-1:0];

  assign m_err_valid = (inv_none && dirty_reg[inv_fifo_index]) || inv_lost;
  assign m_err_cause = inv_lost ? ERR_CAUSE_LOST : ERR_CAUSE_REMAP;
  assign m_err_addr = inv_lost ? {lost_cpn[PAGE_W-1:0], lost_line} : {inv_rsp_page, lost_line};
  assign held_valid = inv_lost;
  assign held_cpn = lost_cpn;

  // Poisoned line report
  reg [N-1:0] report_vec;
  reg [EV_W-1:0] report_pick;

  always @(*) begin : report_scan
    integer i;
    report_pick = {EV_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      report_vec[i] = report_reg[i];
      if (report_vec[i]) begin
        report_pick = i[EV_W-1:0];
      end
    end
  end

  // The offered entry is held until it is taken
  reg report_active_reg;
  reg [EV_W-1:0] report_index_reg;
  wire [EV_W-1:0] report_index = report_active_reg ? report_index_reg : report_pick;

  assign poison_valid = |report_vec;
  assign poison_addr = addr_reg[report_index];
  wire report_done = poison_valid && poison_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_active_reg <= 1'b0;
      report_index_reg <= {EV_W{1'b0}};
    end else if (poison_valid) begin
      report_active_reg <= !poison_ready;
      report_index_reg <= report_index;
    end
  end

  // Snoop choice
  reg [NUM_CORES-1:0] core_credit;
  reg [NUM_CORES-1:0] eligible[0:N-1];
  reg [N-1:0] snoop_ready_vec;
  reg [EV_W-1:0] snoop_pick;
  reg [CORE_W-1:0] snoop_core_pick;

  always @(*) begin : snoop_choice
    integer i;
    integer c;
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      core_credit[c] = snoop_credit[c/2];
    end
    snoop_pick = {EV_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      eligible[i] = (state_reg[i] == V_SNOOP) ? (to_send_reg[i] & core_credit) : {NUM_CORES{1'b0}};
      snoop_ready_vec[i] = |eligible[i];
      if (snoop_ready_vec[i]) begin
        snoop_pick = i[EV_W-1:0];
      end
    end
    snoop_core_pick = {CORE_W{1'b0}};
    for (c = NUM_CORES - 1; c >= 0; c = c - 1) begin
      if (eligible[snoop_pick][c]) begin
        snoop_core_pick = c[CORE_W-1:0];
      end
    end
  end

  assign snoop_valid = |snoop_ready_vec;
  assign snoop_index = snoop_pick;
  assign snoop_core = snoop_core_pick;
  assign snoop_addr = addr_reg[snoop_pick];

  // Memory write, one line at a time per bridge
  reg [1:0] wb_credit_reg;
  reg [EV_W-1:0] wb_owner_reg[0:1];
  reg [N-1:0] write_want;
  reg [EV_W-1:0] write_pick;
  reg [BEATS_PER_LINE-1:0] write_beat_reg;
  reg write_active_reg;
  reg [EV_W-1:0] write_index_reg;

  always @(*) begin : write_scan
    integer i;
    write_pick = {EV_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      write_want[i] = state_reg[i] == V_WRITE && wb_credit_reg[line_bridge(addr_reg[i])];
      if (write_want[i]) begin
        write_pick = i[EV_W-1:0];
      end
    end
  end

  // The chosen line is held from its first offer to its last beat
  wire [EV_W-1:0] write_index = write_active_reg ? write_index_reg : write_pick;
  wire [LINE_ADDR_W-1:0] write_addr = addr_reg[write_index];
  wire write_bridge = line_bridge(write_addr);
  wire [STOP_W-1:0] own_bank_wide = widen_bank(bank_id);

  wire [DATA_AUX_W-1:0] write_aux = {{(DATA_AUX_W - 1) {1'b0}}, maint_reg[write_index]};
  wire [RING_DATA_W-1:0] write_payload;
  wire write_last;

  generate
    if (BEATS_PER_LINE == 1) begin : g_one_beat
      assign write_payload = line_reg[write_index];
      assign write_last = 1'b1;
    end else begin : g_two_beats
      assign write_payload = write_beat_reg[0] ? line_reg[write_index][RING_DATA_W+:RING_DATA_W]
          : line_reg[write_index][0+:RING_DATA_W];
      assign write_last = write_beat_reg[0];
    end
  endgenerate

  wire [TXN_W-1:0] write_txn = {{(TXN_W - EV_W) {1'b0}}, write_index};
  wire [0:0] write_beat_field = (BEATS_PER_LINE == 1) ? 1'b0 : write_beat_reg[0];

  assign m_dat_valid = write_active_reg || |write_want;
  assign m_dat_flit = {
    LANE_DAT,
    bridge_ep(write_bridge),
    bank_ep(own_bank_wide),
    OP_MEM_WR,
    {CORE_W{1'b0}},
    write_txn,
    write_addr,
    {CPN_W{1'b0}},
    write_beat_field,
    write_aux,
    write_payload
  };

  wire write_fire = m_dat_valid && m_dat_ready;
  wire write_done = write_fire && write_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_active_reg <= 1'b0;
      write_beat_reg <= {BEATS_PER_LINE{1'b0}};
      write_index_reg <= {EV_W{1'b0}};
    end else if (m_dat_valid) begin
      write_active_reg <= !write_done;
      write_index_reg <= write_index;
      if (write_fire) begin
        write_beat_reg <= write_last ? {BEATS_PER_LINE{1'b0}} : write_beat_reg + 1'b1;
      end
    end
  end

  // Snoop data beats
  reg [BEATS_PER_LINE-1:0] sdat_beats_now[0:N-1];
  reg [N-1:0] sdat_complete;

  always @(*) begin : snoop_data_beats
    integer i;
    integer p;
    for (i = 0; i < N; i = i + 1) begin
      sdat_beats_now[i] = sdat_beats_reg[i];
      for (p = 0; p < 2; p = p + 1) begin
        if (sdat_valid[p] && sdat_index[p*EV_W+:EV_W] == i[EV_W-1:0]) begin
          sdat_beats_now[i][sdat_beat[p]] = 1'b1;
        end
      end
      sdat_complete[i] = sdat_beats_now[i] == {BEATS_PER_LINE{1'b1}};
    end
  end

  // Entry updates
  reg [N-1:0] release_vec;

  always @(posedge clk) begin : write_credits
    integer p;
    if (!rst_n) begin
      wb_credit_reg <= 2'b11;
    end else begin
      for (p = 0; p < 2; p = p + 1) begin
        if (wr_ack_valid[p]) begin
          wb_credit_reg[wr_ack_bridge[p]] <= 1'b1;
        end
      end
      if (write_done) begin
        wb_credit_reg[write_bridge] <= 1'b0;
        wb_owner_reg[write_bridge] <= write_index;
      end
    end
  end

  // An invalidate writes nothing, and a clean never writes a line that
  // failed its ECC check, because that line stays in the cache poisoned.
  reg [N-1:0] skip_write;
  reg [N-1:0] acked_vec;
  reg [N-1:0] ack_err_vec;

  always @(*) begin : releases
    integer i;
    integer p;
    release_vec = {N{1'b0}};
    acked_vec = {N{1'b0}};
    ack_err_vec = {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      skip_write[i] = drop_reg[i] || (wake_reg[i] && bad_reg[i]);
      if (state_reg[i] == V_SNOOP && to_send_reg[i] == {NUM_CORES{1'b0}}
          && pending_reg[i] == {NUM_CORES{1'b0}} && (!dirty_reg[i] || skip_write[i])) begin
        release_vec[i] = 1'b1;
      end
      if (state_reg[i] == V_ADDR && (inv_none || inv_lost) && inv_fifo_index == i[EV_W-1:0]) begin
        release_vec[i] = 1'b1;
      end
      for (p = 0; p < 2; p = p + 1) begin
        if (wr_ack_valid[p] && state_reg[i] == V_ACK
            && wb_owner_reg[wr_ack_bridge[p]] == i[EV_W-1:0]) begin
          release_vec[i] = 1'b1;
          acked_vec[i] = 1'b1;
          ack_err_vec[i] = wr_ack_err[p];
        end
      end
    end
  end

  assign release_now = release_vec;

  // Free vector, registered a cycle ahead. An entry is free in the next
  // cycle if it is free now or released, and neither the allocation
  // register nor this cycle's allocation holds it. The free choice and
  // busy then start from flops, because the ingress and stage C use them
  // at the start of long paths.
  always @(posedge clk) begin : free_vector
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        free_reg[i] <= 1'b1;
      end else begin
        free_reg[i] <= !alloc_vec[i] && (state_reg[i] == V_FREE || release_vec[i])
            && !(alloc_valid && alloc_index == i[EV_W-1:0]);
      end
    end
  end

  // Maintenance report. One command runs at a time, so at most one entry
  // carries the maintenance flag.
  reg done_found;
  reg done_written;
  reg done_bad;
  reg done_ack_err;
  reg done_wake;
  reg [TRK_W-1:0] done_wake_index;

  always @(*) begin : maint_report
    integer i;
    done_found = 1'b0;
    done_written = 1'b0;
    done_bad = 1'b0;
    done_ack_err = 1'b0;
    done_wake = 1'b0;
    done_wake_index = {TRK_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (release_vec[i] && maint_reg[i]) begin
        done_found = 1'b1;
        done_written = acked_vec[i] && !ack_err_vec[i];
        done_bad = bad_reg[i];
        done_ack_err = ack_err_vec[i];
        done_wake = wake_reg[i];
        done_wake_index = wake_index_reg[i];
      end
    end
  end

  assign maint_done_valid = done_found;
  assign maint_done_written = done_written;
  assign maint_done_cause = done_bad ? MAINT_CAUSE_DATA
      : done_ack_err ? MAINT_CAUSE_AXI_WRITE : MAINT_CAUSE_NONE;
  assign wake_valid = done_found && done_wake;
  assign wake_index = done_wake_index;
  assign wake_err = done_bad || done_ack_err;

  always @(posedge clk) begin : entry_updates
    integer i;
    integer p;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        state_reg[i] <= V_FREE;
        have_data_reg[i] <= 1'b0;
        have_addr_reg[i] <= 1'b0;
        inv_sent_reg[i] <= 1'b0;
        to_send_reg[i] <= {NUM_CORES{1'b0}};
        pending_reg[i] <= {NUM_CORES{1'b0}};
        sdat_beats_reg[i] <= {BEATS_PER_LINE{1'b0}};
        dirty_reg[i] <= 1'b0;
        maint_reg[i] <= 1'b0;
        drop_reg[i] <= 1'b0;
        wake_reg[i] <= 1'b0;
        bad_reg[i] <= 1'b0;
        report_reg[i] <= 1'b0;
      end else if (alloc_vec[i]) begin
        state_reg[i] <= V_ADDR;
        have_data_reg[i] <= alloc_nodata_reg;
        have_addr_reg[i] <= alloc_addr_valid_reg;
        inv_sent_reg[i] <= alloc_addr_valid_reg;
        to_send_reg[i] <= alloc_sharers_reg;
        pending_reg[i] <= {NUM_CORES{1'b0}};
        sdat_beats_reg[i] <= {BEATS_PER_LINE{1'b0}};
        dirty_reg[i] <= alloc_dirty_reg;
        maint_reg[i] <= alloc_maint_reg;
        drop_reg[i] <= alloc_drop_reg;
        wake_reg[i] <= alloc_wake_valid_reg;
        bad_reg[i] <= 1'b0;
        report_reg[i] <= alloc_poison_reg && alloc_addr_valid_reg;
      end else begin
        if (release_vec[i]) begin
          state_reg[i] <= V_FREE;
        end else if (state_reg[i] == V_ADDR && have_data_reg[i] && have_addr_reg[i]
                     && !report_reg[i]) begin
          state_reg[i] <= V_SNOOP;
        end else if (state_reg[i] == V_SNOOP && to_send_reg[i] == {NUM_CORES{1'b0}}
                     && pending_reg[i] == {NUM_CORES{1'b0}}) begin
          state_reg[i] <= V_WRITE;
        end else if (state_reg[i] == V_WRITE && write_done && write_index == i[EV_W-1:0]) begin
          state_reg[i] <= V_ACK;
        end

        if (data_valid && data_index == i[EV_W-1:0]) begin
          have_data_reg[i] <= 1'b1;
          bad_reg[i] <= data_bad && dirty_reg[i] && !drop_reg[i];
        end
        if (inv_issue && inv_pick == i[EV_W-1:0]) begin
          inv_sent_reg[i] <= 1'b1;
        end
        if (report_done && report_index == i[EV_W-1:0]) begin
          report_reg[i] <= 1'b0;
        end
        if (inv_rsp_valid && inv_fifo_index == i[EV_W-1:0]) begin
          have_addr_reg[i] <= 1'b1;
        end

        if (snoop_take && snoop_pick == i[EV_W-1:0]) begin
          to_send_reg[i][snoop_core_pick[CORE_IDX_W-1:0]] <= 1'b0;
          pending_reg[i][snoop_core_pick[CORE_IDX_W-1:0]] <= 1'b1;
        end
        for (p = 0; p < 2; p = p + 1) begin
          if (ack_valid[p] && ack_index[p*EV_W+:EV_W] == i[EV_W-1:0]) begin
            pending_reg[i][ack_core[p*CORE_W+:CORE_IDX_W]] <= 1'b0;
          end
          if (sdat_valid[p] && sdat_index[p*EV_W+:EV_W] == i[EV_W-1:0]) begin
            dirty_reg[i] <= 1'b1;
            bad_reg[i] <= 1'b0;
            if (sdat_complete[i]) begin
              pending_reg[i][sdat_core[p*CORE_W+:CORE_IDX_W]] <= 1'b0;
            end
          end
        end
        sdat_beats_reg[i] <= sdat_complete[i] ? {BEATS_PER_LINE{1'b0}} : sdat_beats_now[i];
      end
    end
  end

  // Addresses and line data
  always @(posedge clk) begin : entry_data
    integer i;
    integer p;
    for (i = 0; i < N; i = i + 1) begin
      if (alloc_vec[i]) begin
        set_reg[i] <= alloc_set_reg;
        tag_reg[i] <= alloc_tag_reg;
        wake_index_reg[i] <= alloc_wake_index_reg;
      end
      if (alloc_vec[i] && alloc_addr_valid_reg) begin
        addr_reg[i] <= alloc_addr_reg;
      end
      if (inv_rsp_valid && inv_fifo_index == i[EV_W-1:0]) begin
        addr_reg[i] <= {inv_rsp_page, set_reg[i][LINE_IN_PAGE_W-1:0]};
      end
      if (data_valid && data_index == i[EV_W-1:0]) begin
        line_reg[i] <= data_line;
      end
      for (p = 0; p < 2; p = p + 1) begin
        if (sdat_valid[p] && sdat_index[p*EV_W+:EV_W] == i[EV_W-1:0]) begin
          line_reg[i][sdat_beat[p]*RING_DATA_W+:RING_DATA_W] <= sdat_data[p*RING_DATA_W+:RING_DATA_W];
        end
      end
    end
  end

endmodule
