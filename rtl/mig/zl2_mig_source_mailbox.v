// Mailbox of the initiator. The answers of the partner and the table holders
// can come before the initiator waits for them, so each kind raises its own
// flag until the state that needs it takes it. The answer's fields are kept
// with the flag, and a counter entry from the partner on its own.
module zl2_mig_source_mailbox #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    msg_valid,
    msg_sub,
    msg_aux,
    msg_cpn,
    msg_pay,
    clear,
    frame_rsp_take,
    tbl_rsp_take,
    presence_take,
    locked_take,
    heat_take,
    finish_take,
    got_tbl_done,
    frame_rsp,
    tbl_rsp,
    presence,
    locked,
    heat,
    finish,
    rsp_aux,
    rsp_cpn,
    rsp_pay,
    partner_entry
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  input clk;
  input rst_n;
  input msg_valid;
  input [MIG_SUB_W-1:0] msg_sub;
  input [DATA_AUX_W-1:0] msg_aux;
  input [CPN_W-1:0] msg_cpn;
  input [MIG_PAY_W-1:0] msg_pay;
  input clear;
  input frame_rsp_take;
  input tbl_rsp_take;
  input presence_take;
  input locked_take;
  input heat_take;
  input finish_take;
  output got_tbl_done;
  output frame_rsp;
  output tbl_rsp;
  output presence;
  output locked;
  output heat;
  output finish;
  output [DATA_AUX_W-1:0] rsp_aux;
  output [CPN_W-1:0] rsp_cpn;
  output [MIG_PAY_W-1:0] rsp_pay;
  output [HEAT_ENTRY_W-1:0] partner_entry;

  wire msg_to_source = msg_valid && msg_aux[MIG_TO_SOURCE_BIT];
  wire got_frame_rsp = msg_to_source && msg_sub == MIG_FRAME_RSP;
  wire got_tbl_rsp = msg_to_source && msg_sub == MIG_TBL_RSP;
  wire got_presence = msg_to_source && msg_sub == MIG_PRESENCE;
  wire got_locked = msg_to_source && msg_sub == MIG_LOCKED;
  wire got_heat = msg_to_source && msg_sub == MIG_HEAT;
  wire got_finish = msg_to_source && msg_sub == MIG_FINISH;

  assign got_tbl_done = msg_to_source && msg_sub == MIG_TBL_DONE;

  reg frame_rsp_reg;
  reg tbl_rsp_reg;
  reg presence_reg;
  reg locked_reg;
  reg heat_reg;
  reg finish_reg;
  reg [DATA_AUX_W-1:0] rsp_aux_reg;
  reg [CPN_W-1:0] rsp_cpn_reg;
  reg [MIG_PAY_W-1:0] rsp_pay_reg;
  reg [HEAT_ENTRY_W-1:0] partner_entry_reg;

  // A take clears its flag even when another answer of that kind arrives in
  // the same cycle
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      frame_rsp_reg <= 1'b0;
      tbl_rsp_reg <= 1'b0;
      presence_reg <= 1'b0;
      locked_reg <= 1'b0;
      heat_reg <= 1'b0;
      finish_reg <= 1'b0;
    end else begin
      frame_rsp_reg <= !frame_rsp_take && (frame_rsp_reg || got_frame_rsp);
      tbl_rsp_reg <= !tbl_rsp_take && (tbl_rsp_reg || got_tbl_rsp);
      presence_reg <= !presence_take && (presence_reg || got_presence);
      locked_reg <= !locked_take && (locked_reg || got_locked);
      heat_reg <= !heat_take && (heat_reg || got_heat);
      finish_reg <= !finish_take && (finish_reg || got_finish);
    end
  end

  // Fields of the answer
  always @(posedge clk) begin
    if (got_frame_rsp || got_tbl_rsp || got_presence || got_locked) begin
      rsp_aux_reg <= msg_aux;
      rsp_cpn_reg <= msg_cpn;
      rsp_pay_reg <= msg_pay;
    end
    if (got_heat) begin
      partner_entry_reg <= msg_pay[0+:HEAT_ENTRY_W];
    end
  end

  assign frame_rsp = frame_rsp_reg;
  assign tbl_rsp = tbl_rsp_reg;
  assign presence = presence_reg;
  assign locked = locked_reg;
  assign heat = heat_reg;
  assign finish = finish_reg;
  assign rsp_aux = rsp_aux_reg;
  assign rsp_cpn = rsp_cpn_reg;
  assign rsp_pay = rsp_pay_reg;
  assign partner_entry = partner_entry_reg;

endmodule
