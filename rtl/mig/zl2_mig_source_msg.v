// Outgoing messages of a swap's initiator side. The initiator names the
// message to send (a MIG sub-operation, or a mapping update to one agent),
// and this block fills in its destination and fields from the swap's
// description, including the key, value and holder of a table change.
module zl2_mig_source_msg #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    bank_id,
    sub,
    map,
    change,
    pin,
    pin_only,
    fixed,
    own_frame,
    partner_frame,
    partner,
    page_out,
    page_in,
    page_out_none,
    page_in_none,
    own_vector,
    own_count,
    own_entry,
    map_cluster,
    map_second,
    tx_dst,
    tx_op,
    tx_aux,
    tx_addr,
    tx_cpn,
    tx_pay
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  input [BANK_W-1:0] bank_id;
  input [MIG_SUB_W-1:0] sub;
  input map;
  input [1:0] change;
  input pin;
  input pin_only;
  input fixed;
  input [CPN_W-1:0] own_frame;
  input [CPN_W-1:0] partner_frame;
  input [BANK_W-1:0] partner;
  input [PAGE_W-1:0] page_out;
  input [PAGE_W-1:0] page_in;
  input page_out_none;
  input page_in_none;
  input [LINES_PER_PAGE-1:0] own_vector;
  input [MIG_COUNT_W-1:0] own_count;
  input [HEAT_ENTRY_W-1:0] own_entry;
  input [CLUSTER_W-1:0] map_cluster;
  input map_second;
  output [EP_W-1:0] tx_dst;
  output [OP_W-1:0] tx_op;
  output [DATA_AUX_W-1:0] tx_aux;
  output [LINE_ADDR_W-1:0] tx_addr;
  output [CPN_W-1:0] tx_cpn;
  output [MIG_PAY_W-1:0] tx_pay;

  wire [EP_W-1:0] partner_ep = bank_ep({{(STOP_W - BANK_W) {1'b0}}, partner});

  // Key, value, holder and pin of a table change
  reg [CPN_W-1:0] change_key;
  reg [CPN_W-1:0] change_value;
  reg [BANK_W-1:0] change_holder;
  reg change_pin;

  always @(*) begin
    change_pin = 1'b0;
    case (change)
      CHANGE_FWD_OUT: begin
        change_key = {1'b0, page_out};
        change_value = pin_only ? own_frame : partner_frame;
        change_holder = page_out[BANK_W-1:0];
        change_pin = pin;
      end
      CHANGE_FWD_IN: begin
        change_key = {1'b0, page_in};
        change_value = own_frame;
        change_holder = page_in[BANK_W-1:0];
      end
      CHANGE_INV_OWN: begin
        change_key = own_frame;
        change_value = {page_in_none, page_in};
        change_holder = bank_id;
      end
      default: begin
        change_key = partner_frame;
        change_value = {page_out_none, page_out};
        change_holder = partner;
      end
    endcase
  end

  // Message fields
  reg [EP_W-1:0] tx_dst_r;
  reg [OP_W-1:0] tx_op_r;
  reg [DATA_AUX_W-1:0] tx_aux_r;
  reg [LINE_ADDR_W-1:0] tx_addr_r;
  reg [CPN_W-1:0] tx_cpn_r;
  reg [MIG_PAY_W-1:0] tx_pay_r;

  always @(*) begin
    tx_dst_r  = partner_ep;
    tx_op_r   = OP_MIG;
    tx_aux_r  = {DATA_AUX_W{1'b0}};
    tx_addr_r = {page_out, {LINE_IN_PAGE_W{1'b0}}};
    tx_cpn_r  = own_frame;
    tx_pay_r  = {MIG_PAY_W{1'b0}};
    if (map) begin
      tx_dst_r  = agent_ep({{(STOP_W - CLUSTER_W) {1'b0}}, map_cluster});
      tx_op_r   = OP_MAP_UPDATE;
      tx_addr_r = {map_second ? page_in : page_out, {LINE_IN_PAGE_W{1'b0}}};
      tx_cpn_r  = map_second ? own_frame : partner_frame;
    end else begin
      case (sub)
        MIG_FRAME_REQ: begin
          tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_FRAME_REQ;
          tx_aux_r[MIG_PIN_BIT] = pin;
          tx_aux_r[MIG_FIXED_BIT] = fixed;
          tx_aux_r[MIG_EMPTY_BIT] = page_out_none;
          tx_pay_r[0+:CPN_W] = partner_frame;
          tx_pay_r[CPN_W+:CPN_W] = {1'b0, page_in};
        end
        MIG_TBL_RESERVE, MIG_TBL_COMMIT, MIG_TBL_RELEASE: begin
          tx_dst_r = bank_ep({{(STOP_W - BANK_W) {1'b0}}, change_holder});
          tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = sub;
          tx_aux_r[MIG_INVERSE_BIT] = change[1];
          tx_aux_r[MIG_PIN_BIT] = change_pin;
          tx_aux_r[MIG_CHANGE_LSB+:MIG_CHANGE_W] = change;
          tx_pay_r[0+:CPN_W] = change_key;
          tx_pay_r[CPN_W+:CPN_W] = change_value;
        end
        MIG_PRESENCE: begin
          tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_PRESENCE;
          tx_aux_r[MIG_OK_BIT] = 1'b1;
          tx_pay_r[0+:LINES_PER_PAGE] = own_vector;
        end
        MIG_STREAM: begin
          tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_STREAM;
          tx_aux_r[MIG_COUNT_LSB+:MIG_COUNT_W] = own_count;
        end
        MIG_HEAT: begin
          tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_HEAT;
          tx_pay_r[0+:HEAT_ENTRY_W] = own_entry;
        end
        MIG_LOCK, MIG_UNLOCK, MIG_CANCEL: begin
          tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = sub;
        end
        default: begin
          tx_aux_r = {DATA_AUX_W{1'b0}};
        end
      endcase
    end
  end

  assign tx_dst  = tx_dst_r;
  assign tx_op   = tx_op_r;
  assign tx_aux  = tx_aux_r;
  assign tx_addr = tx_addr_r;
  assign tx_cpn  = tx_cpn_r;
  assign tx_pay  = tx_pay_r;

endmodule
