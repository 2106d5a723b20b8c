// Data array and bank counters, wired for the ECC counts as in zl2_bank
module zl2_data_counts_harness #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    rd_valid,
    rd_set,
    rd_way,
    wr_valid,
    wr_set,
    wr_way,
    wr_data,
    le_rd_valid,
    le_rd_set,
    le_rd_way,
    le_rd_poisoned,
    s_sb_valid,
    s_sb_addr,
    m_sb_valid,
    m_sb_rdata
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input rd_valid;
  input [SET_W-1:0] rd_set;
  input [WAY_W-1:0] rd_way;
  input wr_valid;
  input [SET_W-1:0] wr_set;
  input [WAY_W-1:0] wr_way;
  input [LINE_BITS-1:0] wr_data;
  input le_rd_valid;
  input [SET_W-1:0] le_rd_set;
  input [WAY_W-1:0] le_rd_way;
  input le_rd_poisoned;
  input s_sb_valid;
  input [5:0] s_sb_addr;
  output m_sb_valid;
  output [31:0] m_sb_rdata;

  // Read answers are checked by the zl2_data bench
  // verilator lint_off UNUSEDSIGNAL
  wire rd_rsp_valid;
  wire [LINE_BITS-1:0] rd_rsp_data;
  wire rd_rsp_corrected;
  wire rd_rsp_uncorrectable;
  wire le_rd_rsp_valid;
  wire [LINE_BITS-1:0] le_rd_rsp_data;
  wire le_rd_rsp_corrected;
  wire le_rd_rsp_uncorrectable;
  wire scrub_pending;
  // verilator lint_on UNUSEDSIGNAL
  wire ecc_corrected;
  wire ecc_uncorrectable;
  wire le_ecc_corrected;
  wire le_ecc_uncorrectable;

  zl2_data #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_way(rd_way),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_corrected(rd_rsp_corrected),
      .rd_rsp_uncorrectable(rd_rsp_uncorrectable),
      .wr_valid(wr_valid),
      .wr_set(wr_set),
      .wr_way(wr_way),
      .wr_data(wr_data),
      .le_rd_valid(le_rd_valid),
      .le_rd_set(le_rd_set),
      .le_rd_way(le_rd_way),
      .le_rd_poisoned(le_rd_poisoned),
      .le_rd_rsp_valid(le_rd_rsp_valid),
      .le_rd_rsp_data(le_rd_rsp_data),
      .le_rd_rsp_corrected(le_rd_rsp_corrected),
      .le_rd_rsp_uncorrectable(le_rd_rsp_uncorrectable),
      .le_wr_valid(1'b0),
      .le_wr_set({SET_W{1'b0}}),
      .le_wr_way({WAY_W{1'b0}}),
      .le_wr_data({LINE_BITS{1'b0}}),
      .scrub_enable(1'b0),
      .scrub_pending(scrub_pending),
      .m_ecc_corrected(ecc_corrected),
      .m_ecc_uncorrectable(ecc_uncorrectable),
      .m_le_ecc_corrected(le_ecc_corrected),
      .m_le_ecc_uncorrectable(le_ecc_uncorrectable)
  );

  zl2_bank_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_sb_valid(s_sb_valid),
      .s_sb_write(1'b0),
      .s_sb_addr(s_sb_addr),
      .s_sb_wdata(32'd0),
      .m_sb_valid(m_sb_valid),
      .m_sb_rdata(m_sb_rdata),
      .event_local_hit(1'b0),
      .event_remote_hit(1'b0),
      .event_miss(1'b0),
      .event_ecc_corrected(ecc_corrected),
      .event_ecc_uncorrectable(ecc_uncorrectable),
      .event_le_ecc_corrected(le_ecc_corrected),
      .event_le_ecc_uncorrectable(le_ecc_uncorrectable),
      .event_tag_parity(1'b0),
      .event_remap_parity(1'b0),
      .event_migration(1'b0),
      .event_cancel(1'b0),
      .event_place_cancel(1'b0),
      .init_done(1'b1),
      .quarantined(1'b0)
  );

endmodule
