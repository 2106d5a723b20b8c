// Requests served at a page's OS home. A pin or unpin from the register block
// reads the page's forward entry and goes on as MIG_PIN to the bank that holds
// the page, and a page query reads the same entry and answers with the frame
// and the pin bit.
module zl2_mig_home #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    s_pin_valid,
    s_pin_unpin,
    s_pin_page,
    s_pin_bank,
    s_query_valid,
    s_query_page,
    m_query_valid,
    m_query_cpn,
    m_query_pin,
    m_query_err,
    pin_tbl_request,
    pin_tbl_taken,
    pin_tbl_rsp_valid,
    pin_page,
    query_tbl_request,
    query_tbl_taken,
    query_tbl_rsp_valid,
    query_page,
    tbl_rsp_ok,
    tbl_rsp_value,
    tbl_rsp_pin,
    tx_valid,
    tx_ready,
    tx_dst,
    tx_aux,
    tx_addr,
    tx_cpn,
    fail
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  input clk;
  input rst_n;
  input s_pin_valid;
  input s_pin_unpin;
  input [PAGE_W-1:0] s_pin_page;
  input [BANK_W-1:0] s_pin_bank;
  input s_query_valid;
  input [PAGE_W-1:0] s_query_page;
  output m_query_valid;
  output [CPN_W-1:0] m_query_cpn;
  output m_query_pin;
  output m_query_err;
  output pin_tbl_request;
  input pin_tbl_taken;
  input pin_tbl_rsp_valid;
  output [PAGE_W-1:0] pin_page;
  output query_tbl_request;
  input query_tbl_taken;
  input query_tbl_rsp_valid;
  output [PAGE_W-1:0] query_page;
  input tbl_rsp_ok;
  input [CPN_W-1:0] tbl_rsp_value;
  input tbl_rsp_pin;
  output tx_valid;
  input tx_ready;
  output [EP_W-1:0] tx_dst;
  output [DATA_AUX_W-1:0] tx_aux;
  output [LINE_ADDR_W-1:0] tx_addr;
  output [CPN_W-1:0] tx_cpn;
  output fail;

  // Pins
  localparam [1:0] P_IDLE = 2'd0;
  localparam [1:0] P_TABLE = 2'd1;
  localparam [1:0] P_WAIT = 2'd2;
  localparam [1:0] P_SEND = 2'd3;

  reg [1:0] pin_state_reg;
  reg pin_unpin_reg;
  reg [PAGE_W-1:0] pin_page_reg;
  reg [BANK_W-1:0] pin_bank_reg;
  reg [CPN_W-1:0] pin_frame_reg;
  reg pin_pinned_reg;
  reg fail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_state_reg <= P_IDLE;
      fail_reg <= 1'b0;
    end else begin
      fail_reg <= 1'b0;
      case (pin_state_reg)
        P_IDLE: begin
          if (s_pin_valid) begin
            pin_state_reg <= P_TABLE;
          end
        end
        P_TABLE: begin
          if (pin_tbl_taken) begin
            pin_state_reg <= P_WAIT;
          end
        end
        P_WAIT: begin
          if (pin_tbl_rsp_valid) begin
            fail_reg <= !tbl_rsp_ok;
            pin_state_reg <= tbl_rsp_ok ? P_SEND : P_IDLE;
          end
        end
        default: begin
          if (tx_ready) begin
            pin_state_reg <= P_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (pin_state_reg == P_IDLE && s_pin_valid) begin
      pin_unpin_reg <= s_pin_unpin;
      pin_page_reg  <= s_pin_page;
      pin_bank_reg  <= s_pin_bank;
    end
    if (pin_tbl_rsp_valid) begin
      pin_frame_reg  <= tbl_rsp_value;
      pin_pinned_reg <= tbl_rsp_pin;
    end
  end

  reg [DATA_AUX_W-1:0] tx_aux_r;

  always @(*) begin
    tx_aux_r = {DATA_AUX_W{1'b0}};
    tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_PIN;
    tx_aux_r[MIG_BANK_LSB+:BANK_W] = pin_bank_reg;
    tx_aux_r[MIG_UNPIN_BIT] = pin_unpin_reg;
    tx_aux_r[MIG_PINNED_BIT] = pin_pinned_reg;
  end

  assign pin_tbl_request = pin_state_reg == P_TABLE;
  assign pin_page = pin_page_reg;
  assign tx_valid = pin_state_reg == P_SEND;
  assign tx_dst = bank_ep({{(STOP_W - BANK_W) {1'b0}}, pin_frame_reg[BANK_W-1:0]});
  assign tx_aux = tx_aux_r;
  assign tx_addr = {pin_page_reg, {LINE_IN_PAGE_W{1'b0}}};
  assign tx_cpn = pin_frame_reg;
  assign fail = fail_reg;

  // Page queries
  localparam [1:0] Q_IDLE = 2'd0;
  localparam [1:0] Q_TABLE = 2'd1;
  localparam [1:0] Q_WAIT = 2'd2;

  reg [1:0] query_state_reg;
  reg [PAGE_W-1:0] query_page_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      query_state_reg <= Q_IDLE;
    end else begin
      case (query_state_reg)
        Q_IDLE: begin
          if (s_query_valid) begin
            query_state_reg <= Q_TABLE;
          end
        end
        Q_TABLE: begin
          if (query_tbl_taken) begin
            query_state_reg <= Q_WAIT;
          end
        end
        default: begin
          if (query_tbl_rsp_valid) begin
            query_state_reg <= Q_IDLE;
          end
        end
      endcase
    end
    if (query_state_reg == Q_IDLE && s_query_valid) begin
      query_page_reg <= s_query_page;
    end
  end

  assign query_tbl_request = query_state_reg == Q_TABLE;
  assign query_page = query_page_reg;

  reg query_valid_reg;
  reg [CPN_W-1:0] query_cpn_reg;
  reg query_pin_reg;
  reg query_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      query_valid_reg <= 1'b0;
    end else begin
      query_valid_reg <= query_tbl_rsp_valid;
    end
    if (query_tbl_rsp_valid) begin
      query_cpn_reg <= tbl_rsp_value;
      query_pin_reg <= tbl_rsp_pin;
      query_err_reg <= !tbl_rsp_ok;
    end
  end

  assign m_query_valid = query_valid_reg;
  assign m_query_cpn   = query_cpn_reg;
  assign m_query_pin   = query_pin_reg;
  assign m_query_err   = query_err_reg;

endmodule
