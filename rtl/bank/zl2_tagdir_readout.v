// Data stages of the tag pipeline. D writes the data array, from the landing
// buffer, E waits for the array, whose inputs are registered in front of the
// macros, and F sends the read data or a victim's line. A read that finds an
// uncorrectable error takes an entry of the repair queue, which offers one
// repair pass at a time to the scheduler.
module zl2_tagdir_readout #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    c_go,
    c_data,
    c_write,
    c_from_land,
    c_victim,
    c_victim_index,
    c_set,
    c_way,
    c_core,
    c_txn,
    c_addr,
    c_cpn,
    c_grant,
    c_err,
    c_check_ecc,
    c_log_ecc,
    c_dirty,
    c_tracker,
    c_link,
    d_data,
    e_data,
    f_data,
    ecc_take,
    ecc_decided,
    ecc_done,
    trk_retire,
    ev_release,
    ecc_valid,
    ecc_way,
    ecc_addr,
    ecc_cpn,
    ecc_requester,
    ecc_reader,
    ecc_core,
    ecc_txn,
    ecc_tracker,
    ecc_link,
    ecc_room,
    ecc_line_queued,
    land_rd_line,
    rd_rsp_data,
    rd_rsp_uncorrectable,
    wr_valid,
    wr_set,
    wr_way,
    wr_data,
    dat_push_valid,
    dat_push_entry,
    ev_data_valid,
    ev_data_index,
    ev_data_line,
    ev_data_bad,
    f_err_valid,
    f_err_addr
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam EV_W = 3;
  localparam ECC_ENTRIES = 4;
  localparam ECC_IDX_W = 2;
  localparam DAT_ENTRY_W = CORE_W + TXN_W + LINE_ADDR_W + CPN_W + STATE_W + 1 + LINE_BITS;

  input clk;
  input rst_n;
  // Operation leaving stage C
  input c_go;
  input c_data;
  input c_write;
  input c_from_land;
  input c_victim;
  input [EV_W-1:0] c_victim_index;
  input [SET_W-1:0] c_set;
  input [WAY_W-1:0] c_way;
  input [CORE_W-1:0] c_core;
  input [TXN_W-1:0] c_txn;
  input [LINE_ADDR_W-1:0] c_addr;
  input [CPN_W-1:0] c_cpn;
  input [STATE_W-1:0] c_grant;
  input c_err;
  input c_check_ecc;
  // Logged without a repair pass (a flush removes the line anyway)
  input c_log_ecc;
  input c_dirty;
  input [TRK_W-1:0] c_tracker;
  input c_link;
  // Data in flight, for the scheduler
  output d_data;
  output e_data;
  output f_data;
  // Repair register
  input ecc_take;
  input ecc_decided;
  input ecc_done;
  input [TRACKER_ENTRIES-1:0] trk_retire;
  input [EVICT_ENTRIES-1:0] ev_release;
  output ecc_valid;
  output [WAY_W-1:0] ecc_way;
  output [LINE_ADDR_W-1:0] ecc_addr;
  output [CPN_W-1:0] ecc_cpn;
  output ecc_requester;
  output ecc_reader;
  output [CORE_W-1:0] ecc_core;
  output [TXN_W-1:0] ecc_txn;
  output [TRK_W-1:0] ecc_tracker;
  output ecc_link;
  output ecc_room;
  output ecc_line_queued;
  // Landing buffer and data array
  input [LINE_BITS-1:0] land_rd_line;
  input [LINE_BITS-1:0] rd_rsp_data;
  input rd_rsp_uncorrectable;
  output wr_valid;
  output [SET_W-1:0] wr_set;
  output [WAY_W-1:0] wr_way;
  output [LINE_BITS-1:0] wr_data;
  // Read data and victims
  output dat_push_valid;
  output [DAT_ENTRY_W-1:0] dat_push_entry;
  output ev_data_valid;
  output [EV_W-1:0] ev_data_index;
  output [LINE_BITS-1:0] ev_data_line;
  output ev_data_bad;
  output f_err_valid;
  output [LINE_ADDR_W-1:0] f_err_addr;

  reg d_valid_reg;
  reg d_data_reg;
  reg d_write_reg;
  reg d_from_land_reg;
  reg d_victim_reg;
  reg [EV_W-1:0] d_victim_index_reg;
  reg [SET_W-1:0] d_set_reg;
  reg [WAY_W-1:0] d_way_reg;
  reg [CORE_W-1:0] d_core_reg;
  reg [TXN_W-1:0] d_txn_reg;
  reg [LINE_ADDR_W-1:0] d_addr_reg;
  reg [CPN_W-1:0] d_cpn_reg;
  reg [STATE_W-1:0] d_grant_reg;
  reg d_err_reg;
  reg d_check_ecc_reg;
  reg d_log_ecc_reg;
  reg d_dirty_reg;
  reg [TRK_W-1:0] d_tracker_reg;
  reg d_link_reg;

  reg e_valid_reg;
  reg e_data_reg;
  reg e_from_land_reg;
  reg e_victim_reg;
  reg [EV_W-1:0] e_victim_index_reg;
  reg [WAY_W-1:0] e_way_reg;
  reg [CORE_W-1:0] e_core_reg;
  reg [TXN_W-1:0] e_txn_reg;
  reg [LINE_ADDR_W-1:0] e_addr_reg;
  reg [CPN_W-1:0] e_cpn_reg;
  reg [STATE_W-1:0] e_grant_reg;
  reg e_err_reg;
  reg e_check_ecc_reg;
  reg e_log_ecc_reg;
  reg e_dirty_reg;
  reg [TRK_W-1:0] e_tracker_reg;
  reg e_link_reg;
  reg [LINE_BITS-1:0] e_land_line_reg;

  reg f_valid_reg;
  reg f_data_reg;
  reg f_from_land_reg;
  reg f_victim_reg;
  reg [EV_W-1:0] f_victim_index_reg;
  reg [WAY_W-1:0] f_way_reg;
  reg [CORE_W-1:0] f_core_reg;
  reg [TXN_W-1:0] f_txn_reg;
  reg [LINE_ADDR_W-1:0] f_addr_reg;
  reg [CPN_W-1:0] f_cpn_reg;
  reg [STATE_W-1:0] f_grant_reg;
  reg f_err_reg;
  reg f_check_ecc_reg;
  reg f_log_ecc_reg;
  reg f_dirty_reg;
  reg [TRK_W-1:0] f_tracker_reg;
  reg f_link_reg;
  reg [LINE_BITS-1:0] f_land_line_reg;

  // Uncorrectable-error repair queue
  reg [ECC_ENTRIES-1:0] ecc_valid_reg;
  reg [ECC_ENTRIES-1:0] ecc_armed_reg;
  reg ecc_pass_reg;
  reg [ECC_IDX_W-1:0] ecc_pass_index_reg;
  reg [WAY_W-1:0] ecc_way_reg[0:ECC_ENTRIES-1];
  reg [LINE_ADDR_W-1:0] ecc_addr_reg[0:ECC_ENTRIES-1];
  reg [CPN_W-1:0] ecc_cpn_reg[0:ECC_ENTRIES-1];
  reg ecc_requester_reg[0:ECC_ENTRIES-1];
  reg ecc_reader_reg[0:ECC_ENTRIES-1];
  reg [CORE_W-1:0] ecc_core_reg[0:ECC_ENTRIES-1];
  reg [TXN_W-1:0] ecc_txn_reg[0:ECC_ENTRIES-1];
  reg [TRK_W-1:0] ecc_tracker_reg[0:ECC_ENTRIES-1];
  reg ecc_link_reg[0:ECC_ENTRIES-1];

  // Repair queue. Every read that finds an uncorrectable error takes an
  // entry, and a clean line read for a requester is taken over with the
  // requester, whose read data is then held back. An entry is offered once
  // armed, and after a retry again only when a tracker or eviction entry has
  // freed. The pass in flight keeps its entry selected, because stage C reads
  // the requester fields straight from here.
  reg [ECC_ENTRIES-1:0] ecc_free_vec;
  reg [ECC_IDX_W-1:0] ecc_alloc;
  reg [ECC_IDX_W-1:0] ecc_pick;
  reg [ECC_IDX_W:0] ecc_free_count;

  always @(*) begin : ecc_scan
    integer i;
    ecc_alloc = {ECC_IDX_W{1'b0}};
    ecc_pick = {ECC_IDX_W{1'b0}};
    ecc_free_count = {(ECC_IDX_W + 1) {1'b0}};
    for (i = ECC_ENTRIES - 1; i >= 0; i = i - 1) begin
      ecc_free_vec[i] = !ecc_valid_reg[i] || (ecc_done && ecc_pass_index_reg == i[ECC_IDX_W-1:0]);
      if (ecc_free_vec[i]) begin
        ecc_alloc = i[ECC_IDX_W-1:0];
      end
      if (ecc_valid_reg[i] && ecc_armed_reg[i]) begin
        ecc_pick = i[ECC_IDX_W-1:0];
      end
      if (!ecc_valid_reg[i]) begin
        ecc_free_count = ecc_free_count + {{ECC_IDX_W{1'b0}}, 1'b1};
      end
    end
  end

  wire ecc_capture = f_valid_reg && f_check_ecc_reg && rd_rsp_uncorrectable && |ecc_free_vec;
  wire ecc_takes_requester = ecc_capture && !f_dirty_reg && f_data_reg;
  wire [ECC_IDX_W-1:0] ecc_sel = ecc_pass_reg ? ecc_pass_index_reg : ecc_pick;

  // A read that checks ECC may start at C only while it and every such read
  // in D, E and F can still take an entry
  wire [1:0] checks_in_flight = {1'b0, d_valid_reg && d_check_ecc_reg}
      + {1'b0, e_valid_reg && e_check_ecc_reg} + {1'b0, f_valid_reg && f_check_ecc_reg};
  assign ecc_room = ecc_free_count > {1'b0, checks_in_flight};

  // Line at C already waiting for its repair
  reg [ECC_ENTRIES-1:0] ecc_line_match;

  always @(*) begin : ecc_match
    integer i;
    for (i = 0; i < ECC_ENTRIES; i = i + 1) begin
      ecc_line_match[i] = ecc_valid_reg[i] && ecc_addr_reg[i] == c_addr;
    end
  end

  assign ecc_line_queued = |ecc_line_match;

  // One repair pass at a time. A second pass picked before the first has
  // decided could meet the same line and answer its requester twice.
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_pass_reg <= 1'b0;
      ecc_pass_index_reg <= {ECC_IDX_W{1'b0}};
    end else if (ecc_take) begin
      ecc_pass_reg <= 1'b1;
      ecc_pass_index_reg <= ecc_pick;
    end else if (ecc_decided) begin
      ecc_pass_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin : ecc_entries
    integer i;
    for (i = 0; i < ECC_ENTRIES; i = i + 1) begin
      if (!rst_n) begin
        ecc_valid_reg[i] <= 1'b0;
        ecc_armed_reg[i] <= 1'b0;
      end else begin
        if (ecc_take && ecc_pick == i[ECC_IDX_W-1:0]) begin
          ecc_armed_reg[i] <= 1'b0;
        end
        if (ecc_done && ecc_pass_index_reg == i[ECC_IDX_W-1:0]) begin
          ecc_valid_reg[i] <= 1'b0;
        end
        if (|trk_retire || |ev_release) begin
          ecc_armed_reg[i] <= 1'b1;
        end
        if (ecc_capture && ecc_alloc == i[ECC_IDX_W-1:0]) begin
          ecc_valid_reg[i] <= 1'b1;
          ecc_armed_reg[i] <= 1'b1;
        end
      end
      if (ecc_capture && ecc_alloc == i[ECC_IDX_W-1:0]) begin
        ecc_way_reg[i] <= f_way_reg;
        ecc_addr_reg[i] <= f_addr_reg;
        ecc_cpn_reg[i] <= f_cpn_reg;
        ecc_requester_reg[i] <= ecc_takes_requester;
        ecc_reader_reg[i] <= f_data_reg;
        ecc_core_reg[i] <= f_core_reg;
        ecc_txn_reg[i] <= f_txn_reg;
        ecc_tracker_reg[i] <= f_tracker_reg;
        ecc_link_reg[i] <= f_link_reg;
      end
    end
  end

  // D: data write

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_go;
    end
    d_data_reg <= c_data;
    d_write_reg <= c_write;
    d_from_land_reg <= c_from_land;
    d_victim_reg <= c_victim;
    d_victim_index_reg <= c_victim_index;
    d_set_reg <= c_set;
    d_way_reg <= c_way;
    d_core_reg <= c_core;
    d_txn_reg <= c_txn;
    d_addr_reg <= c_addr;
    d_cpn_reg <= c_cpn;
    d_grant_reg <= c_grant;
    d_err_reg <= c_err;
    d_check_ecc_reg <= c_check_ecc;
    d_log_ecc_reg <= c_log_ecc;
    d_dirty_reg <= c_dirty;
    d_tracker_reg <= c_tracker;
    d_link_reg <= c_link;
  end

  assign wr_valid = d_valid_reg && d_write_reg;
  assign wr_set = d_set_reg;
  assign wr_way = d_way_reg;
  assign wr_data = land_rd_line;

  // E: array access

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
    end
    e_data_reg <= d_data_reg;
    e_from_land_reg <= d_from_land_reg;
    e_victim_reg <= d_victim_reg;
    e_victim_index_reg <= d_victim_index_reg;
    e_way_reg <= d_way_reg;
    e_core_reg <= d_core_reg;
    e_txn_reg <= d_txn_reg;
    e_addr_reg <= d_addr_reg;
    e_cpn_reg <= d_cpn_reg;
    e_grant_reg <= d_grant_reg;
    e_err_reg <= d_err_reg;
    e_check_ecc_reg <= d_check_ecc_reg;
    e_log_ecc_reg <= d_log_ecc_reg;
    e_dirty_reg <= d_dirty_reg;
    e_tracker_reg <= d_tracker_reg;
    e_link_reg <= d_link_reg;
    e_land_line_reg <= land_rd_line;
  end

  // F: read data and response

  always @(posedge clk) begin
    if (!rst_n) begin
      f_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= e_valid_reg;
    end
    f_data_reg <= e_data_reg;
    f_from_land_reg <= e_from_land_reg;
    f_victim_reg <= e_victim_reg;
    f_victim_index_reg <= e_victim_index_reg;
    f_way_reg <= e_way_reg;
    f_core_reg <= e_core_reg;
    f_txn_reg <= e_txn_reg;
    f_addr_reg <= e_addr_reg;
    f_cpn_reg <= e_cpn_reg;
    f_grant_reg <= e_grant_reg;
    f_err_reg <= e_err_reg;
    f_check_ecc_reg <= e_check_ecc_reg;
    f_log_ecc_reg <= e_log_ecc_reg;
    f_dirty_reg <= e_dirty_reg;
    f_tracker_reg <= e_tracker_reg;
    f_link_reg <= e_link_reg;
    f_land_line_reg <= e_land_line_reg;
  end

  wire f_uncorrectable = f_check_ecc_reg && rd_rsp_uncorrectable;
  wire [LINE_BITS-1:0] f_line = f_from_land_reg ? f_land_line_reg : rd_rsp_data;

  assign dat_push_valid = f_valid_reg && f_data_reg && !ecc_takes_requester;
  assign dat_push_entry = {
    f_core_reg, f_txn_reg, f_addr_reg, f_cpn_reg, f_grant_reg, f_err_reg || f_uncorrectable, f_line
  };

  assign ev_data_valid = f_valid_reg && f_victim_reg;
  assign ev_data_index = f_victim_index_reg;
  assign ev_data_line = rd_rsp_data;
  assign ev_data_bad = rd_rsp_uncorrectable;

  assign d_data = d_valid_reg && d_data_reg;
  assign e_data = e_valid_reg && e_data_reg;
  assign f_data = f_valid_reg && f_data_reg;
  assign ecc_valid = |(ecc_valid_reg & ecc_armed_reg) && !ecc_pass_reg;
  assign ecc_way = ecc_way_reg[ecc_sel];
  assign ecc_addr = ecc_addr_reg[ecc_sel];
  assign ecc_cpn = ecc_cpn_reg[ecc_sel];
  assign ecc_requester = ecc_requester_reg[ecc_sel];
  assign ecc_reader = ecc_reader_reg[ecc_sel];
  assign ecc_core = ecc_core_reg[ecc_sel];
  assign ecc_txn = ecc_txn_reg[ecc_sel];
  assign ecc_tracker = ecc_tracker_reg[ecc_sel];
  assign ecc_link = ecc_link_reg[ecc_sel];
  assign f_err_valid = f_valid_reg && (f_uncorrectable || (f_log_ecc_reg && rd_rsp_uncorrectable));
  assign f_err_addr = f_addr_reg;

endmodule
