// Bank counters and status behind the side-band port.
// Every event is registered before it is counted, because most of them come
// late from the tag pipeline's stage C. The counts therefore lag by a cycle.
module zl2_bank_csr (
    input clk,
    input rst_n,

    input s_sb_valid,
    input s_sb_write,
    input [5:0] s_sb_addr,
    // Every bank register is read-only
    // verilator lint_off UNUSEDSIGNAL
    input [31:0] s_sb_wdata,
    // verilator lint_on UNUSEDSIGNAL
    output m_sb_valid,
    output [31:0] m_sb_rdata,

    input event_local_hit,
    input event_remote_hit,
    input event_miss,
    input event_ecc_corrected,
    input event_ecc_uncorrectable,
    input event_le_ecc_corrected,
    input event_le_ecc_uncorrectable,
    input event_tag_parity,
    input event_remap_parity,
    input event_migration,
    input event_cancel,
    input event_place_cancel,
    input init_done,
    input quarantined
);

  localparam [5:0] R_LOCAL_HITS = 6'd0;
  localparam [5:0] R_REMOTE_HITS = 6'd1;
  localparam [5:0] R_MISSES = 6'd2;
  localparam [5:0] R_MIGRATIONS = 6'd3;
  localparam [5:0] R_CANCELS = 6'd4;
  localparam [5:0] R_ECC_CORRECTED = 6'd5;
  localparam [5:0] R_ECC_UNCORRECTABLE = 6'd6;
  localparam [5:0] R_PARITY = 6'd7;
  localparam [5:0] R_STATUS = 6'd8;

  reg [31:0] local_hits_reg;
  reg [31:0] remote_hits_reg;
  reg [31:0] misses_reg;
  reg [31:0] ecc_corrected_reg;
  reg [31:0] ecc_uncorrectable_reg;
  reg [31:0] parity_reg;
  reg [31:0] migrations_reg;
  reg [31:0] cancels_reg;
  reg rsp_valid_reg;
  reg [31:0] rsp_data_reg;
  reg [31:0] read_value;

  reg event_local_hit_reg;
  reg event_remote_hit_reg;
  reg event_miss_reg;
  reg event_ecc_corrected_reg;
  reg event_ecc_uncorrectable_reg;
  reg event_le_ecc_corrected_reg;
  reg event_le_ecc_uncorrectable_reg;
  reg event_tag_parity_reg;
  reg event_remap_parity_reg;
  reg event_migration_reg;
  reg event_cancel_reg;
  reg event_place_cancel_reg;

  // Event registers
  always @(posedge clk) begin
    if (!rst_n) begin
      event_local_hit_reg <= 1'b0;
      event_remote_hit_reg <= 1'b0;
      event_miss_reg <= 1'b0;
      event_ecc_corrected_reg <= 1'b0;
      event_ecc_uncorrectable_reg <= 1'b0;
      event_le_ecc_corrected_reg <= 1'b0;
      event_le_ecc_uncorrectable_reg <= 1'b0;
      event_tag_parity_reg <= 1'b0;
      event_remap_parity_reg <= 1'b0;
      event_migration_reg <= 1'b0;
      event_cancel_reg <= 1'b0;
      event_place_cancel_reg <= 1'b0;
    end else begin
      event_local_hit_reg <= event_local_hit;
      event_remote_hit_reg <= event_remote_hit;
      event_miss_reg <= event_miss;
      event_ecc_corrected_reg <= event_ecc_corrected;
      event_ecc_uncorrectable_reg <= event_ecc_uncorrectable;
      event_le_ecc_corrected_reg <= event_le_ecc_corrected;
      event_le_ecc_uncorrectable_reg <= event_le_ecc_uncorrectable;
      event_tag_parity_reg <= event_tag_parity;
      event_remap_parity_reg <= event_remap_parity;
      event_migration_reg <= event_migration;
      event_cancel_reg <= event_cancel;
      event_place_cancel_reg <= event_place_cancel;
    end
  end

  wire [1:0] parity_events = {1'b0, event_tag_parity_reg} + {1'b0, event_remap_parity_reg};
  wire [1:0] cancel_events = {1'b0, event_cancel_reg} + {1'b0, event_place_cancel_reg};
  wire [1:0] corrected_events = {1'b0, event_ecc_corrected_reg} + {1'b0, event_le_ecc_corrected_reg};
  wire [1:0] uncorrectable_events = {1'b0, event_ecc_uncorrectable_reg}
      + {1'b0, event_le_ecc_uncorrectable_reg};

  // Counters
  always @(posedge clk) begin
    if (!rst_n) begin
      local_hits_reg <= 32'd0;
      remote_hits_reg <= 32'd0;
      misses_reg <= 32'd0;
      ecc_corrected_reg <= 32'd0;
      ecc_uncorrectable_reg <= 32'd0;
      parity_reg <= 32'd0;
      migrations_reg <= 32'd0;
      cancels_reg <= 32'd0;
    end else begin
      migrations_reg <= migrations_reg + {31'd0, event_migration_reg};
      cancels_reg <= cancels_reg + {30'd0, cancel_events};
      local_hits_reg <= local_hits_reg + {31'd0, event_local_hit_reg};
      remote_hits_reg <= remote_hits_reg + {31'd0, event_remote_hit_reg};
      misses_reg <= misses_reg + {31'd0, event_miss_reg};
      ecc_corrected_reg <= ecc_corrected_reg + {30'd0, corrected_events};
      ecc_uncorrectable_reg <= ecc_uncorrectable_reg + {30'd0, uncorrectable_events};
      parity_reg <= parity_reg + {30'd0, parity_events};
    end
  end

  always @(*) begin
    case (s_sb_addr)
      R_LOCAL_HITS: read_value = local_hits_reg;
      R_REMOTE_HITS: read_value = remote_hits_reg;
      R_MISSES: read_value = misses_reg;
      R_MIGRATIONS: read_value = migrations_reg;
      R_CANCELS: read_value = cancels_reg;
      R_ECC_CORRECTED: read_value = ecc_corrected_reg;
      R_ECC_UNCORRECTABLE: read_value = ecc_uncorrectable_reg;
      R_PARITY: read_value = parity_reg;
      R_STATUS: read_value = {30'd0, quarantined, init_done};
      default: read_value = 32'd0;
    endcase
  end

  // Registers are read-only, so a write is answered like a read
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_data_reg <= 32'd0;
    end else begin
      rsp_valid_reg <= s_sb_valid;
      rsp_data_reg <= s_sb_write ? 32'd0 : read_value;
    end
  end

  assign m_sb_valid = rsp_valid_reg;
  assign m_sb_rdata = rsp_data_reg;

endmodule
