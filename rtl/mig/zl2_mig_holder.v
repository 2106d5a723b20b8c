// Holder of table changes. It applies the reservations, commits and releases
// that any swap sends to this bank's remap tables, one at a time, and answers
// each one to the swap's initiator. A reservation refused with a victim
// mapping reports the victim, so the engine can run its homing swap.
module zl2_mig_holder #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    msg_valid,
    msg_sub,
    msg_txn,
    msg_aux,
    msg_key,
    msg_value,
    free,
    tbl_request,
    tbl_taken,
    tbl_op,
    tbl_inverse,
    tbl_key,
    tbl_value,
    tbl_pin,
    tbl_rsp_valid,
    tbl_rsp_ok,
    tbl_rsp_pin,
    tbl_rsp_victim_key,
    tbl_rsp_victim_value,
    tx_valid,
    tx_ready,
    tx_source,
    tx_aux,
    tx_cpn,
    tx_pay,
    victim_valid,
    victim_inverse
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  input clk;
  input rst_n;
  input msg_valid;
  input [MIG_SUB_W-1:0] msg_sub;
  input [BANK_W-1:0] msg_txn;
  input [DATA_AUX_W-1:0] msg_aux;
  input [CPN_W-1:0] msg_key;
  input [CPN_W-1:0] msg_value;
  output free;
  output tbl_request;
  input tbl_taken;
  output [1:0] tbl_op;
  output tbl_inverse;
  output [CPN_W-1:0] tbl_key;
  output [CPN_W-1:0] tbl_value;
  output tbl_pin;
  input tbl_rsp_valid;
  input tbl_rsp_ok;
  input tbl_rsp_pin;
  input [CPN_W-1:0] tbl_rsp_victim_key;
  input [CPN_W-1:0] tbl_rsp_victim_value;
  output tx_valid;
  input tx_ready;
  output [BANK_W-1:0] tx_source;
  output [DATA_AUX_W-1:0] tx_aux;
  output [CPN_W-1:0] tx_cpn;
  output [MIG_PAY_W-1:0] tx_pay;
  output victim_valid;
  output victim_inverse;

  // States
  localparam [1:0] H_IDLE = 2'd0;
  localparam [1:0] H_TABLE = 2'd1;
  localparam [1:0] H_WAIT = 2'd2;
  localparam [1:0] H_ANSWER = 2'd3;

  reg [1:0] state_reg;
  reg [MIG_SUB_W-1:0] sub_reg;
  reg [BANK_W-1:0] source_reg;
  reg [DATA_AUX_W-1:0] aux_reg;
  reg [CPN_W-1:0] key_reg;
  reg [CPN_W-1:0] value_reg;
  reg ok_reg;
  reg pinned_reg;
  reg [CPN_W-1:0] victim_key_reg;
  reg [CPN_W-1:0] victim_value_reg;

  assign free = state_reg == H_IDLE;
  wire take = msg_valid && free
      && (msg_sub == MIG_TBL_RESERVE || msg_sub == MIG_TBL_COMMIT || msg_sub == MIG_TBL_RELEASE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= H_IDLE;
    end else begin
      case (state_reg)
        H_IDLE: begin
          if (take) begin
            state_reg <= H_TABLE;
          end
        end
        H_TABLE: begin
          if (tbl_taken) begin
            state_reg <= H_WAIT;
          end
        end
        H_WAIT: begin
          if (tbl_rsp_valid) begin
            state_reg <= H_ANSWER;
          end
        end
        default: begin
          if (tx_ready) begin
            state_reg <= H_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (take) begin
      sub_reg <= msg_sub;
      source_reg <= msg_txn;
      aux_reg <= msg_aux;
      key_reg <= msg_key;
      value_reg <= msg_value;
    end
    if (tbl_rsp_valid) begin
      ok_reg <= tbl_rsp_ok;
      pinned_reg <= tbl_rsp_pin;
      victim_key_reg <= tbl_rsp_victim_key;
      victim_value_reg <= tbl_rsp_victim_value;
    end
  end

  // Table operation
  assign tbl_request = state_reg == H_TABLE;
  assign tbl_op = sub_reg == MIG_TBL_RESERVE ? TBL_OP_RESERVE
      : sub_reg == MIG_TBL_COMMIT ? TBL_OP_COMMIT : TBL_OP_RELEASE;
  assign tbl_inverse = aux_reg[MIG_INVERSE_BIT];
  assign tbl_key = key_reg;
  assign tbl_value = value_reg;
  assign tbl_pin = aux_reg[MIG_PIN_BIT];

  // Answer to the initiator
  reg [DATA_AUX_W-1:0] tx_aux_r;
  reg [ MIG_PAY_W-1:0] tx_pay_r;

  always @(*) begin
    tx_pay_r = {MIG_PAY_W{1'b0}};
    tx_pay_r[0+:CPN_W] = victim_key_reg;
    tx_pay_r[CPN_W+:CPN_W] = victim_value_reg;
    tx_aux_r = {DATA_AUX_W{1'b0}};
    tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = sub_reg == MIG_TBL_RESERVE ? MIG_TBL_RSP : MIG_TBL_DONE;
    tx_aux_r[MIG_TO_SOURCE_BIT] = 1'b1;
    tx_aux_r[MIG_OK_BIT] = ok_reg;
    tx_aux_r[MIG_PINNED_BIT] = pinned_reg;
    tx_aux_r[MIG_CHANGE_LSB+:MIG_CHANGE_W] = aux_reg[MIG_CHANGE_LSB+:MIG_CHANGE_W];
  end

  assign tx_valid = state_reg == H_ANSWER;
  assign tx_source = source_reg;
  assign tx_aux = tx_aux_r;
  assign tx_cpn = key_reg;
  assign tx_pay = tx_pay_r;

  // Homing victim named by a refusal
  assign victim_valid = tbl_rsp_valid && sub_reg == MIG_TBL_RESERVE && !tbl_rsp_ok
      && tbl_rsp_victim_key != key_reg;
  assign victim_inverse = aux_reg[MIG_INVERSE_BIT];

endmodule
