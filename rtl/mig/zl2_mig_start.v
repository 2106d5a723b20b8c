// Start of the next swap of a bank's initiator side. A pin forwarded here
// goes first, then a homing victim named by a refused reservation, then a
// placement request. One victim is kept at a time, and a homing swap refused
// for a busy pair is retried after a back-off.
module zl2_mig_start #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    pin_valid,
    pin_free,
    pin_aux,
    pin_page,
    pin_cpn,
    victim_found,
    victim_inverse,
    victim_key,
    victim_value,
    mv_valid,
    mv_ready,
    mv_frame,
    mv_dest,
    start_valid,
    start_ready,
    start_kind,
    start_frame,
    start_page,
    start_bank,
    start_pinned,
    done_valid,
    done_ok,
    done_cause
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_MOVE = 3'd0;
  localparam [KIND_W-1:0] KIND_PIN = 3'd1;
  localparam [KIND_W-1:0] KIND_UNPIN = 3'd2;
  localparam [KIND_W-1:0] KIND_HOME_FWD = 3'd3;
  localparam [KIND_W-1:0] KIND_HOME_INV = 3'd4;
  localparam BACKOFF_W = 8;

  input clk;
  input rst_n;
  input pin_valid;
  output pin_free;
  input [DATA_AUX_W-1:0] pin_aux;
  input [PAGE_W-1:0] pin_page;
  input [CPN_W-1:0] pin_cpn;
  input victim_found;
  input victim_inverse;
  input [CPN_W-1:0] victim_key;
  input [CPN_W-1:0] victim_value;
  input mv_valid;
  output mv_ready;
  input [CPN_W-1:0] mv_frame;
  input [BANK_W-1:0] mv_dest;
  output start_valid;
  input start_ready;
  output [KIND_W-1:0] start_kind;
  output [CPN_W-1:0] start_frame;
  output [PAGE_W-1:0] start_page;
  output [BANK_W-1:0] start_bank;
  output start_pinned;
  input done_valid;
  input done_ok;
  input [PIN_CAUSE_W-1:0] done_cause;

  // Pin forwarded to this bank
  reg pin_wait_reg;
  reg pin_wait_unpin_reg;
  reg pin_wait_pinned_reg;
  reg [PAGE_W-1:0] pin_wait_page_reg;
  reg [CPN_W-1:0] pin_wait_frame_reg;
  reg [BANK_W-1:0] pin_wait_bank_reg;

  assign pin_free = !pin_wait_reg;

  // Homing victim
  reg victim_valid_reg;
  reg victim_inverse_reg;
  reg [CPN_W-1:0] victim_key_reg;
  reg [CPN_W-1:0] victim_value_reg;
  reg [BACKOFF_W-1:0] backoff_reg;

  // Choice
  wire victim_ready = victim_valid_reg && backoff_reg == {BACKOFF_W{1'b0}};
  wire start_pin = pin_wait_reg;
  wire start_victim = !start_pin && victim_ready;
  wire start_move = !start_pin && !victim_ready && mv_valid;

  assign start_valid = start_pin || start_victim || start_move;
  assign mv_ready = start_ready && start_move;

  reg [KIND_W-1:0] start_kind_r;
  reg [ CPN_W-1:0] start_frame_r;
  reg [PAGE_W-1:0] start_page_r;
  reg [BANK_W-1:0] start_bank_r;

  always @(*) begin
    if (start_pin) begin
      start_kind_r  = pin_wait_unpin_reg ? KIND_UNPIN : KIND_PIN;
      start_frame_r = pin_wait_frame_reg;
      start_page_r  = pin_wait_page_reg;
      start_bank_r  = pin_wait_bank_reg;
    end else if (start_victim) begin
      start_kind_r  = victim_inverse_reg ? KIND_HOME_INV : KIND_HOME_FWD;
      start_frame_r = victim_inverse_reg ? victim_key_reg : victim_value_reg;
      start_page_r  = victim_key_reg[PAGE_W-1:0];
      start_bank_r  = victim_value_reg[BANK_W-1:0];
    end else begin
      start_kind_r  = KIND_MOVE;
      start_frame_r = mv_frame;
      start_page_r  = mv_frame[PAGE_W-1:0];
      start_bank_r  = mv_dest;
    end
  end

  assign start_kind   = start_kind_r;
  assign start_frame  = start_frame_r;
  assign start_page   = start_page_r;
  assign start_bank   = start_bank_r;
  assign start_pinned = pin_wait_pinned_reg;

  wire taken = start_valid && start_ready;
  reg  homing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_wait_reg <= 1'b0;
      victim_valid_reg <= 1'b0;
      backoff_reg <= {BACKOFF_W{1'b0}};
      homing_reg <= 1'b0;
    end else begin
      if (pin_valid) begin
        pin_wait_reg <= 1'b1;
      end else if (taken && start_pin) begin
        pin_wait_reg <= 1'b0;
      end

      if (backoff_reg != {BACKOFF_W{1'b0}}) begin
        backoff_reg <= backoff_reg - 1'b1;
      end
      if (taken) begin
        homing_reg <= start_victim;
      end
      if (!victim_valid_reg && victim_found) begin
        victim_valid_reg <= 1'b1;
      end
      // A homing swap refused for a busy pair is retried later. One that
      // finds its page home or moved, or a pinned page in the way, is
      // dropped, and a later refusal names a victim again.
      if (done_valid && homing_reg) begin
        homing_reg <= 1'b0;
        if (!done_ok && done_cause == PIN_CAUSE_BUSY_BANK) begin
          backoff_reg <= {BACKOFF_W{1'b1}};
        end else begin
          victim_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!victim_valid_reg && victim_found) begin
      victim_inverse_reg <= victim_inverse;
      victim_key_reg <= victim_key;
      victim_value_reg <= victim_value;
    end
    if (pin_valid) begin
      pin_wait_unpin_reg  <= pin_aux[MIG_UNPIN_BIT];
      pin_wait_pinned_reg <= pin_aux[MIG_PINNED_BIT];
      pin_wait_page_reg   <= pin_page;
      pin_wait_frame_reg  <= pin_cpn;
      pin_wait_bank_reg   <= pin_aux[MIG_BANK_LSB+:BANK_W];
    end
  end

endmodule
