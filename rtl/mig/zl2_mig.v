// Swap engine of one bank. MIG control flits are queued on arrival
// (zl2_mig_receive) and handed to the initiator side (zl2_mig_source), the
// partner side (zl2_mig_dest) or the table holder (zl2_mig_holder).
// zl2_mig_home serves pins and page queries at the page's home, and
// zl2_mig_start picks the initiator's next swap. This module shares the remap
// table port, the counter ports, the line mover and the ring injection
// register among these parts.
module zl2_mig #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    s_ring_valid,
    s_ring_flit,
    m_ring_valid,
    m_ring_ready,
    m_ring_flit,
    xf_cmd_valid,
    xf_cmd_ready,
    xf_cmd_op,
    xf_cmd_frame,
    xf_cmd_partner_frame,
    xf_cmd_partner_ep,
    xf_cmd_page_out,
    xf_cmd_page_in,
    xf_cmd_vector,
    xf_cmd_count,
    xf_cmd_empty,
    xf_done_valid,
    xf_done_ok,
    xf_done_vector,
    xf_done_count,
    xf_drained,
    mv_valid,
    mv_ready,
    mv_frame,
    mv_dest,
    fc_valid,
    fc_ready,
    fc_rsp_valid,
    fc_rsp_ok,
    fc_rsp_frame,
    hx_rd_valid,
    hx_rd_frame,
    hx_rd_rsp_valid,
    hx_rd_rsp_entry,
    hx_wr_valid,
    hx_wr_frame,
    hx_wr_entry,
    hx_pin_valid,
    hx_pin_frame,
    hx_pin_value,
    arb_req_valid,
    arb_req_partner,
    arb_req_forced,
    arb_rsp_valid,
    arb_rsp_ok,
    arb_release,
    arb_claim,
    tbl_valid,
    tbl_ready,
    tbl_op,
    tbl_inverse,
    tbl_key,
    tbl_value,
    tbl_pin,
    tbl_rsp_valid,
    tbl_rsp_ok,
    tbl_rsp_victim_key,
    tbl_rsp_victim_value,
    tbl_rsp_pin,
    s_pin_valid,
    s_pin_unpin,
    s_pin_page,
    s_pin_bank,
    m_pin_done_valid,
    m_pin_done_ok,
    m_pin_done_cause,
    s_query_valid,
    s_query_page,
    m_query_valid,
    m_query_cpn,
    m_query_pin,
    m_query_err,
    event_migration,
    event_cancel
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  localparam KIND_W = 3;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  input [1:0] s_ring_valid;
  input [2*DF_W-1:0] s_ring_flit;
  output m_ring_valid;
  input m_ring_ready;
  output [DF_W-1:0] m_ring_flit;
  output xf_cmd_valid;
  input xf_cmd_ready;
  output [XF_OP_W-1:0] xf_cmd_op;
  output [CPN_W-1:0] xf_cmd_frame;
  output [CPN_W-1:0] xf_cmd_partner_frame;
  output [EP_W-1:0] xf_cmd_partner_ep;
  output [PAGE_W-1:0] xf_cmd_page_out;
  output [PAGE_W-1:0] xf_cmd_page_in;
  output [LINES_PER_PAGE-1:0] xf_cmd_vector;
  output [MIG_COUNT_W-1:0] xf_cmd_count;
  output [1:0] xf_cmd_empty;
  input xf_done_valid;
  input xf_done_ok;
  input [LINES_PER_PAGE-1:0] xf_done_vector;
  input [MIG_COUNT_W-1:0] xf_done_count;
  input xf_drained;
  input mv_valid;
  output mv_ready;
  input [CPN_W-1:0] mv_frame;
  input [BANK_W-1:0] mv_dest;
  output fc_valid;
  input fc_ready;
  input fc_rsp_valid;
  input fc_rsp_ok;
  input [CPN_W-1:0] fc_rsp_frame;
  output hx_rd_valid;
  output [CPN_W-1:0] hx_rd_frame;
  input hx_rd_rsp_valid;
  input [HEAT_ENTRY_W-1:0] hx_rd_rsp_entry;
  output hx_wr_valid;
  output [CPN_W-1:0] hx_wr_frame;
  output [HEAT_ENTRY_W-1:0] hx_wr_entry;
  output hx_pin_valid;
  output [CPN_W-1:0] hx_pin_frame;
  output hx_pin_value;
  output arb_req_valid;
  output [BANK_W-1:0] arb_req_partner;
  output arb_req_forced;
  input arb_rsp_valid;
  input arb_rsp_ok;
  output arb_release;
  output arb_claim;
  output tbl_valid;
  input tbl_ready;
  output [1:0] tbl_op;
  output tbl_inverse;
  output [CPN_W-1:0] tbl_key;
  output [CPN_W-1:0] tbl_value;
  output tbl_pin;
  input tbl_rsp_valid;
  input tbl_rsp_ok;
  input [CPN_W-1:0] tbl_rsp_victim_key;
  input [CPN_W-1:0] tbl_rsp_victim_value;
  input tbl_rsp_pin;
  input s_pin_valid;
  input s_pin_unpin;
  input [PAGE_W-1:0] s_pin_page;
  input [BANK_W-1:0] s_pin_bank;
  output m_pin_done_valid;
  output m_pin_done_ok;
  output [PIN_CAUSE_W-1:0] m_pin_done_cause;
  input s_query_valid;
  input [PAGE_W-1:0] s_query_page;
  output m_query_valid;
  output [CPN_W-1:0] m_query_cpn;
  output m_query_pin;
  output m_query_err;
  output event_migration;
  output event_cancel;

  // Receive
  wire holder_free;
  wire pin_free;
  wire [1:0] ack_count;
  wire msg_valid;
  wire [MIG_SUB_W-1:0] msg_sub;
  wire [BANK_W-1:0] msg_txn;
  wire [DATA_AUX_W-1:0] msg_aux;
  wire [LINE_ADDR_W-1:0] msg_addr;
  wire [CPN_W-1:0] msg_cpn;
  wire [MIG_PAY_W-1:0] msg_pay;

  zl2_mig_receive #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_receive (
      .clk(clk),
      .rst_n(rst_n),
      .s_ring_valid(s_ring_valid),
      .s_ring_flit(s_ring_flit),
      .holder_free(holder_free),
      .pin_free(pin_free),
      .ack_count(ack_count),
      .msg_valid(msg_valid),
      .msg_sub(msg_sub),
      .msg_txn(msg_txn),
      .msg_aux(msg_aux),
      .msg_addr(msg_addr),
      .msg_cpn(msg_cpn),
      .msg_pay(msg_pay)
  );

  // Table-port owners
  localparam OWNER_W = 3;
  localparam [OWNER_W-1:0] OWN_NONE = 3'd0;
  localparam [OWNER_W-1:0] OWN_HOLDER = 3'd1;
  localparam [OWNER_W-1:0] OWN_DEST = 3'd2;
  localparam [OWNER_W-1:0] OWN_SOURCE = 3'd3;
  localparam [OWNER_W-1:0] OWN_PIN = 3'd4;
  localparam [OWNER_W-1:0] OWN_QUERY = 3'd5;

  reg [OWNER_W-1:0] tbl_owner_reg;
  wire tbl_free = tbl_owner_reg == OWN_NONE;
  wire grant_holder;
  wire grant_dest;
  wire grant_source;
  wire grant_pin;
  wire grant_query;
  wire dest_tbl_valid;
  wire source_tbl_valid;
  reg [BANK_W-1:0] dest_source_bank;

  // Holder of table changes
  wire holder_tbl;
  wire [1:0] holder_tbl_op;
  wire holder_tbl_inverse;
  wire [CPN_W-1:0] holder_tbl_key;
  wire [CPN_W-1:0] holder_tbl_value;
  wire holder_tbl_pin;
  wire holder_tx;
  wire holder_sent;
  wire [BANK_W-1:0] holder_tx_source;
  wire [DATA_AUX_W-1:0] holder_tx_aux;
  wire [CPN_W-1:0] holder_tx_cpn;
  wire [MIG_PAY_W-1:0] holder_tx_pay;
  wire holder_victim;
  wire holder_victim_inverse;

  zl2_mig_holder #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_holder (
      .clk(clk),
      .rst_n(rst_n),
      .msg_valid(msg_valid),
      .msg_sub(msg_sub),
      .msg_txn(msg_txn),
      .msg_aux(msg_aux),
      .msg_key(msg_pay[0+:CPN_W]),
      .msg_value(msg_pay[CPN_W+:CPN_W]),
      .free(holder_free),
      .tbl_request(holder_tbl),
      .tbl_taken(tbl_ready && tbl_free && grant_holder),
      .tbl_op(holder_tbl_op),
      .tbl_inverse(holder_tbl_inverse),
      .tbl_key(holder_tbl_key),
      .tbl_value(holder_tbl_value),
      .tbl_pin(holder_tbl_pin),
      .tbl_rsp_valid(tbl_owner_reg == OWN_HOLDER && tbl_rsp_valid),
      .tbl_rsp_ok(tbl_rsp_ok),
      .tbl_rsp_pin(tbl_rsp_pin),
      .tbl_rsp_victim_key(tbl_rsp_victim_key),
      .tbl_rsp_victim_value(tbl_rsp_victim_value),
      .tx_valid(holder_tx),
      .tx_ready(holder_sent),
      .tx_source(holder_tx_source),
      .tx_aux(holder_tx_aux),
      .tx_cpn(holder_tx_cpn),
      .tx_pay(holder_tx_pay),
      .victim_valid(holder_victim),
      .victim_inverse(holder_victim_inverse)
  );

  // Pins and page queries at the page's home
  wire pin_tbl;
  wire [PAGE_W-1:0] pin_page;
  wire query_tbl;
  wire [PAGE_W-1:0] query_page;
  wire pin_tx;
  wire pin_sent;
  wire [EP_W-1:0] pin_tx_dst;
  wire [DATA_AUX_W-1:0] pin_tx_aux;
  wire [LINE_ADDR_W-1:0] pin_tx_addr;
  wire [CPN_W-1:0] pin_tx_cpn;
  wire home_fail;

  zl2_mig_home #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_home (
      .clk(clk),
      .rst_n(rst_n),
      .s_pin_valid(s_pin_valid),
      .s_pin_unpin(s_pin_unpin),
      .s_pin_page(s_pin_page),
      .s_pin_bank(s_pin_bank),
      .s_query_valid(s_query_valid),
      .s_query_page(s_query_page),
      .m_query_valid(m_query_valid),
      .m_query_cpn(m_query_cpn),
      .m_query_pin(m_query_pin),
      .m_query_err(m_query_err),
      .pin_tbl_request(pin_tbl),
      .pin_tbl_taken(tbl_ready && tbl_free && grant_pin),
      .pin_tbl_rsp_valid(tbl_owner_reg == OWN_PIN && tbl_rsp_valid),
      .pin_page(pin_page),
      .query_tbl_request(query_tbl),
      .query_tbl_taken(tbl_ready && tbl_free && grant_query),
      .query_tbl_rsp_valid(tbl_owner_reg == OWN_QUERY && tbl_rsp_valid),
      .query_page(query_page),
      .tbl_rsp_ok(tbl_rsp_ok),
      .tbl_rsp_value(tbl_rsp_victim_value),
      .tbl_rsp_pin(tbl_rsp_pin),
      .tx_valid(pin_tx),
      .tx_ready(pin_sent),
      .tx_dst(pin_tx_dst),
      .tx_aux(pin_tx_aux),
      .tx_addr(pin_tx_addr),
      .tx_cpn(pin_tx_cpn),
      .fail(home_fail)
  );

  // Initiator and partner sides

  wire source_start_valid;
  wire source_start_ready;
  wire [KIND_W-1:0] source_start_kind;
  wire [CPN_W-1:0] source_start_frame;
  wire [PAGE_W-1:0] source_start_page;
  wire [BANK_W-1:0] source_start_bank;
  wire source_start_pinned;
  wire source_tx_valid;
  wire source_tx_ready;
  wire [EP_W-1:0] source_tx_dst;
  wire [OP_W-1:0] source_tx_op;
  wire [DATA_AUX_W-1:0] source_tx_aux;
  wire [LINE_ADDR_W-1:0] source_tx_addr;
  wire [CPN_W-1:0] source_tx_cpn;
  wire [MIG_PAY_W-1:0] source_tx_pay;
  wire source_tbl_inverse;
  wire [CPN_W-1:0] source_tbl_key;
  wire source_xf_valid;
  wire [XF_OP_W-1:0] source_xf_op;
  wire [CPN_W-1:0] source_xf_frame;
  wire [CPN_W-1:0] source_xf_partner_frame;
  wire [EP_W-1:0] source_xf_partner_ep;
  wire [PAGE_W-1:0] source_xf_page_out;
  wire [PAGE_W-1:0] source_xf_page_in;
  wire [LINES_PER_PAGE-1:0] source_xf_vector;
  wire [MIG_COUNT_W-1:0] source_xf_count;
  wire [1:0] source_xf_empty;
  wire source_hx_rd_valid;
  wire [CPN_W-1:0] source_hx_rd_frame;
  wire source_hx_wr_valid;
  wire [CPN_W-1:0] source_hx_wr_frame;
  wire [HEAT_ENTRY_W-1:0] source_hx_wr_entry;
  wire source_hx_pin_valid;
  wire [CPN_W-1:0] source_hx_pin_frame;
  wire source_hx_pin_value;
  wire source_done_valid;
  wire source_done_pin;
  wire source_done_ok;
  wire [PIN_CAUSE_W-1:0] source_done_cause;
  wire source_migration;

  wire dest_tx_valid;
  wire dest_tx_ready;
  wire [EP_W-1:0] dest_tx_dst;
  wire [DATA_AUX_W-1:0] dest_tx_aux;
  wire [CPN_W-1:0] dest_tx_cpn;
  wire [MIG_PAY_W-1:0] dest_tx_pay;
  wire [1:0] dest_tbl_op;
  wire [CPN_W-1:0] dest_tbl_key;
  wire [CPN_W-1:0] dest_tbl_value;
  wire dest_xf_valid;
  wire [XF_OP_W-1:0] dest_xf_op;
  wire [CPN_W-1:0] dest_xf_frame;
  wire [CPN_W-1:0] dest_xf_partner_frame;
  wire [EP_W-1:0] dest_xf_partner_ep;
  wire [PAGE_W-1:0] dest_xf_page_out;
  wire [PAGE_W-1:0] dest_xf_page_in;
  wire [LINES_PER_PAGE-1:0] dest_xf_vector;
  wire [MIG_COUNT_W-1:0] dest_xf_count;
  wire [1:0] dest_xf_empty;
  wire dest_hx_rd_valid;
  wire [CPN_W-1:0] dest_hx_rd_frame;
  wire dest_hx_wr_valid;
  wire [CPN_W-1:0] dest_hx_wr_frame;
  wire [HEAT_ENTRY_W-1:0] dest_hx_wr_entry;
  wire dest_hx_pin_valid;
  wire [CPN_W-1:0] dest_hx_pin_frame;
  wire dest_migration;

  // Counter-port sharing: one entry read at a time
  localparam [1:0] HX_NONE = 2'd0;
  localparam [1:0] HX_SOURCE = 2'd1;
  localparam [1:0] HX_DEST = 2'd2;

  reg [1:0] hx_owner_reg;
  wire hx_rd_source = hx_owner_reg == HX_NONE && source_hx_rd_valid;
  wire hx_rd_dest = hx_owner_reg == HX_NONE && !source_hx_rd_valid && dest_hx_rd_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      hx_owner_reg <= HX_NONE;
    end else if (hx_rd_rsp_valid) begin
      hx_owner_reg <= HX_NONE;
    end else if (hx_rd_source) begin
      hx_owner_reg <= HX_SOURCE;
    end else if (hx_rd_dest) begin
      hx_owner_reg <= HX_DEST;
    end
  end

  // The counter unit takes one command per cycle: a read, then a write,
  // then a pin
  wire hx_any_read = hx_rd_source || hx_rd_dest;
  wire hx_wr_source = !hx_any_read && source_hx_wr_valid;
  wire hx_wr_dest = !hx_any_read && !source_hx_wr_valid && dest_hx_wr_valid;
  wire hx_any_write = hx_wr_source || hx_wr_dest;
  wire hx_pin_source = !hx_any_read && !hx_any_write && source_hx_pin_valid;
  wire hx_pin_dest = !hx_any_read && !hx_any_write && !source_hx_pin_valid && dest_hx_pin_valid;

  assign hx_rd_valid = hx_any_read;
  assign hx_rd_frame = hx_rd_source ? source_hx_rd_frame : dest_hx_rd_frame;
  assign hx_wr_valid = hx_any_write;
  assign hx_wr_frame = hx_wr_source ? source_hx_wr_frame : dest_hx_wr_frame;
  assign hx_wr_entry = hx_wr_source ? source_hx_wr_entry : dest_hx_wr_entry;
  assign hx_pin_valid = hx_pin_source || hx_pin_dest;
  assign hx_pin_frame = hx_pin_source ? source_hx_pin_frame : dest_hx_pin_frame;
  assign hx_pin_value = hx_pin_source ? source_hx_pin_value : 1'b1;

  // Table-port sharing, one operation in flight
  assign grant_holder = holder_tbl;
  assign grant_dest = !holder_tbl && dest_tbl_valid;
  assign grant_source = !holder_tbl && !dest_tbl_valid && source_tbl_valid;
  assign grant_pin = !holder_tbl && !dest_tbl_valid && !source_tbl_valid && pin_tbl;
  assign grant_query = !holder_tbl && !dest_tbl_valid && !source_tbl_valid && !pin_tbl && query_tbl;

  reg [1:0] tbl_op_r;
  reg tbl_inverse_r;
  reg [CPN_W-1:0] tbl_key_r;
  reg [CPN_W-1:0] tbl_value_r;
  reg tbl_pin_r;
  reg [OWNER_W-1:0] tbl_next_owner;

  always @(*) begin
    tbl_op_r = TBL_OP_LOOKUP;
    tbl_inverse_r = 1'b0;
    tbl_key_r = {1'b0, query_page};
    tbl_value_r = {CPN_W{1'b0}};
    tbl_pin_r = 1'b0;
    tbl_next_owner = OWN_QUERY;
    if (grant_holder) begin
      tbl_op_r = holder_tbl_op;
      tbl_inverse_r = holder_tbl_inverse;
      tbl_key_r = holder_tbl_key;
      tbl_value_r = holder_tbl_value;
      tbl_pin_r = holder_tbl_pin;
      tbl_next_owner = OWN_HOLDER;
    end else if (grant_dest) begin
      tbl_op_r = dest_tbl_op;
      tbl_inverse_r = 1'b1;
      tbl_key_r = dest_tbl_key;
      tbl_value_r = dest_tbl_value;
      tbl_next_owner = OWN_DEST;
    end else if (grant_source) begin
      tbl_inverse_r = source_tbl_inverse;
      tbl_key_r = source_tbl_key;
      tbl_next_owner = OWN_SOURCE;
    end else if (grant_pin) begin
      tbl_key_r = {1'b0, pin_page};
      tbl_next_owner = OWN_PIN;
    end
  end

  assign tbl_valid = tbl_free && (grant_holder || grant_dest || grant_source || grant_pin
                                  || grant_query);
  assign tbl_op = tbl_op_r;
  assign tbl_inverse = tbl_inverse_r;
  assign tbl_key = tbl_key_r;
  assign tbl_value = tbl_value_r;
  assign tbl_pin = tbl_pin_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_owner_reg <= OWN_NONE;
    end else if (tbl_rsp_valid) begin
      tbl_owner_reg <= OWN_NONE;
    end else if (tbl_valid && tbl_ready) begin
      tbl_owner_reg <= tbl_next_owner;
    end
  end

  wire source_tbl_ready = tbl_ready && tbl_free && grant_source;
  wire dest_tbl_ready = tbl_ready && tbl_free && grant_dest;

  // Ring injection, one flit register
  localparam TX_SOURCES = 4;

  reg out_valid_reg;
  reg [DF_W-1:0] out_flit_reg;
  wire out_load = !out_valid_reg || m_ring_ready;

  wire [TX_SOURCES-1:0] tx_request = {pin_tx, source_tx_valid, dest_tx_valid, holder_tx};
  wire [TX_SOURCES-1:0] tx_grant = tx_request & (~tx_request + 1'b1);

  assign holder_sent = out_load && tx_grant[0];
  assign dest_tx_ready = out_load && tx_grant[1];
  assign source_tx_ready = out_load && tx_grant[2];
  assign pin_sent = out_load && tx_grant[3];

  reg [EP_W-1:0] tx_dst;
  reg [OP_W-1:0] tx_op;
  reg [TXN_W-1:0] tx_txn;
  reg [DATA_AUX_W-1:0] tx_aux;
  reg [LINE_ADDR_W-1:0] tx_addr;
  reg [CPN_W-1:0] tx_cpn;
  reg [MIG_PAY_W-1:0] tx_pay;

  always @(*) begin
    tx_op   = OP_MIG;
    tx_txn  = {{(TXN_W - BANK_W) {1'b0}}, bank_id};
    tx_addr = {LINE_ADDR_W{1'b0}};
    tx_pay  = {MIG_PAY_W{1'b0}};
    if (tx_grant[0]) begin
      tx_dst = bank_ep({{(STOP_W - BANK_W) {1'b0}}, holder_tx_source});
      tx_txn = {{(TXN_W - BANK_W) {1'b0}}, holder_tx_source};
      tx_aux = holder_tx_aux;
      tx_cpn = holder_tx_cpn;
      tx_pay = holder_tx_pay;
    end else if (tx_grant[1]) begin
      tx_dst = dest_tx_dst;
      tx_txn = {{(TXN_W - BANK_W) {1'b0}}, dest_source_bank};
      tx_aux = dest_tx_aux;
      tx_cpn = dest_tx_cpn;
      tx_pay = dest_tx_pay;
    end else if (tx_grant[2]) begin
      tx_dst  = source_tx_dst;
      tx_op   = source_tx_op;
      tx_aux  = source_tx_aux;
      tx_addr = source_tx_addr;
      tx_cpn  = source_tx_cpn;
      tx_pay  = source_tx_pay;
    end else begin
      tx_dst  = pin_tx_dst;
      tx_aux  = pin_tx_aux;
      tx_addr = pin_tx_addr;
      tx_cpn  = pin_tx_cpn;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg <= |tx_request;
    end
    if (out_load) begin
      out_flit_reg <= {
        LANE_MIG,
        tx_dst,
        bank_ep(widen_bank(bank_id)),
        tx_op,
        {CORE_W{1'b0}},
        tx_txn,
        tx_addr,
        tx_cpn,
        1'b0,
        tx_aux,
        {(RING_DATA_W - MIG_PAY_W) {1'b0}},
        tx_pay
      };
    end
  end

  assign m_ring_valid = out_valid_reg;
  assign m_ring_flit  = out_flit_reg;

  // Start of a swap or pin
  wire dest_victim;

  wire pin_waiting = !pin_free;

  zl2_mig_start #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .pin_valid(msg_valid && msg_sub == MIG_PIN),
      .pin_free(pin_free),
      .pin_aux(msg_aux),
      .pin_page(msg_addr[LINE_IN_PAGE_W+:PAGE_W]),
      .pin_cpn(msg_cpn),
      .victim_found(holder_victim || dest_victim),
      .victim_inverse(holder_victim ? holder_victim_inverse : 1'b1),
      .victim_key(tbl_rsp_victim_key),
      .victim_value(tbl_rsp_victim_value),
      .mv_valid(mv_valid),
      .mv_ready(mv_ready),
      .mv_frame(mv_frame),
      .mv_dest(mv_dest),
      .start_valid(source_start_valid),
      .start_ready(source_start_ready),
      .start_kind(source_start_kind),
      .start_frame(source_start_frame),
      .start_page(source_start_page),
      .start_bank(source_start_bank),
      .start_pinned(source_start_pinned),
      .done_valid(source_done_valid),
      .done_ok(source_done_ok),
      .done_cause(source_done_cause)
  );

  zl2_mig_source #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_source (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .start_valid(source_start_valid),
      .start_ready(source_start_ready),
      .start_kind(source_start_kind),
      .start_frame(source_start_frame),
      .start_page(source_start_page),
      .start_bank(source_start_bank),
      .start_pinned(source_start_pinned),
      .pin_waiting(pin_waiting),
      .msg_valid(msg_valid),
      .msg_sub(msg_sub),
      .msg_aux(msg_aux),
      .msg_cpn(msg_cpn),
      .msg_pay(msg_pay),
      .ack_count(ack_count),
      .tx_valid(source_tx_valid),
      .tx_ready(source_tx_ready),
      .tx_dst(source_tx_dst),
      .tx_op(source_tx_op),
      .tx_aux(source_tx_aux),
      .tx_addr(source_tx_addr),
      .tx_cpn(source_tx_cpn),
      .tx_pay(source_tx_pay),
      .tbl_valid(source_tbl_valid),
      .tbl_ready(source_tbl_ready),
      .tbl_inverse(source_tbl_inverse),
      .tbl_key(source_tbl_key),
      .tbl_rsp_valid(tbl_owner_reg == OWN_SOURCE && tbl_rsp_valid),
      .tbl_rsp_ok(tbl_rsp_ok),
      .tbl_rsp_value(tbl_rsp_victim_value),
      .xf_cmd_valid(source_xf_valid),
      .xf_cmd_ready(xf_cmd_ready && source_xf_valid),
      .xf_cmd_op(source_xf_op),
      .xf_cmd_frame(source_xf_frame),
      .xf_cmd_partner_frame(source_xf_partner_frame),
      .xf_cmd_partner_ep(source_xf_partner_ep),
      .xf_cmd_page_out(source_xf_page_out),
      .xf_cmd_page_in(source_xf_page_in),
      .xf_cmd_vector(source_xf_vector),
      .xf_cmd_count(source_xf_count),
      .xf_cmd_empty(source_xf_empty),
      .xf_done_valid(xf_done_valid),
      .xf_done_ok(xf_done_ok),
      .xf_done_vector(xf_done_vector),
      .xf_done_count(xf_done_count),
      .xf_drained(xf_drained),
      .hx_rd_valid(source_hx_rd_valid),
      .hx_rd_ready(hx_rd_source),
      .hx_rd_frame(source_hx_rd_frame),
      .hx_rd_rsp_valid(hx_owner_reg == HX_SOURCE && hx_rd_rsp_valid),
      .hx_rd_rsp_entry(hx_rd_rsp_entry),
      .hx_wr_valid(source_hx_wr_valid),
      .hx_wr_ready(hx_wr_source),
      .hx_wr_frame(source_hx_wr_frame),
      .hx_wr_entry(source_hx_wr_entry),
      .hx_pin_valid(source_hx_pin_valid),
      .hx_pin_ready(hx_pin_source),
      .hx_pin_frame(source_hx_pin_frame),
      .hx_pin_value(source_hx_pin_value),
      .arb_req_valid(arb_req_valid),
      .arb_req_partner(arb_req_partner),
      .arb_req_forced(arb_req_forced),
      .arb_rsp_valid(arb_rsp_valid),
      .arb_rsp_ok(arb_rsp_ok),
      .arb_release(arb_release),
      .arb_claim(arb_claim),
      .done_valid(source_done_valid),
      .done_pin(source_done_pin),
      .done_ok(source_done_ok),
      .done_cause(source_done_cause),
      .event_migration(source_migration),
      .event_cancel(event_cancel)
  );

  always @(posedge clk) begin
    if (msg_valid && msg_sub == MIG_FRAME_REQ && !msg_aux[MIG_TO_SOURCE_BIT]) begin
      dest_source_bank <= msg_txn;
    end
  end

  zl2_mig_dest #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_dest (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .msg_valid(msg_valid),
      .msg_sub(msg_sub),
      .msg_txn(msg_txn),
      .msg_aux(msg_aux),
      .msg_addr(msg_addr),
      .msg_cpn(msg_cpn),
      .msg_pay(msg_pay),
      .tx_valid(dest_tx_valid),
      .tx_ready(dest_tx_ready),
      .tx_dst(dest_tx_dst),
      .tx_aux(dest_tx_aux),
      .tx_cpn(dest_tx_cpn),
      .tx_pay(dest_tx_pay),
      .tbl_valid(dest_tbl_valid),
      .tbl_ready(dest_tbl_ready),
      .tbl_op(dest_tbl_op),
      .tbl_key(dest_tbl_key),
      .tbl_value(dest_tbl_value),
      .tbl_rsp_valid(tbl_owner_reg == OWN_DEST && tbl_rsp_valid),
      .tbl_rsp_ok(tbl_rsp_ok),
      .tbl_rsp_value(tbl_rsp_victim_value),
      .tbl_rsp_victim_key(tbl_rsp_victim_key),
      .tbl_rsp_pin(tbl_rsp_pin),
      .fc_valid(fc_valid),
      .fc_ready(fc_ready),
      .fc_rsp_valid(fc_rsp_valid),
      .fc_rsp_ok(fc_rsp_ok),
      .fc_rsp_frame(fc_rsp_frame),
      .xf_cmd_valid(dest_xf_valid),
      .xf_cmd_ready(xf_cmd_ready && !source_xf_valid),
      .xf_cmd_op(dest_xf_op),
      .xf_cmd_frame(dest_xf_frame),
      .xf_cmd_partner_frame(dest_xf_partner_frame),
      .xf_cmd_partner_ep(dest_xf_partner_ep),
      .xf_cmd_page_out(dest_xf_page_out),
      .xf_cmd_page_in(dest_xf_page_in),
      .xf_cmd_vector(dest_xf_vector),
      .xf_cmd_count(dest_xf_count),
      .xf_cmd_empty(dest_xf_empty),
      .xf_done_valid(xf_done_valid),
      .xf_done_ok(xf_done_ok),
      .xf_done_vector(xf_done_vector),
      .xf_done_count(xf_done_count),
      .xf_drained(xf_drained),
      .hx_rd_valid(dest_hx_rd_valid),
      .hx_rd_ready(hx_rd_dest),
      .hx_rd_frame(dest_hx_rd_frame),
      .hx_rd_rsp_valid(hx_owner_reg == HX_DEST && hx_rd_rsp_valid),
      .hx_rd_rsp_entry(hx_rd_rsp_entry),
      .hx_wr_valid(dest_hx_wr_valid),
      .hx_wr_ready(hx_wr_dest),
      .hx_wr_frame(dest_hx_wr_frame),
      .hx_wr_entry(dest_hx_wr_entry),
      .hx_pin_valid(dest_hx_pin_valid),
      .hx_pin_ready(hx_pin_dest),
      .hx_pin_frame(dest_hx_pin_frame),
      .victim_valid(dest_victim),
      .event_migration(dest_migration)
  );

  // Line mover: only one side of this bank drives it at a time
  assign xf_cmd_valid = source_xf_valid || dest_xf_valid;
  assign xf_cmd_op = source_xf_valid ? source_xf_op : dest_xf_op;
  assign xf_cmd_frame = source_xf_valid ? source_xf_frame : dest_xf_frame;
  assign xf_cmd_partner_frame = source_xf_valid ? source_xf_partner_frame : dest_xf_partner_frame;
  assign xf_cmd_partner_ep = source_xf_valid ? source_xf_partner_ep : dest_xf_partner_ep;
  assign xf_cmd_page_out = source_xf_valid ? source_xf_page_out : dest_xf_page_out;
  assign xf_cmd_page_in = source_xf_valid ? source_xf_page_in : dest_xf_page_in;
  assign xf_cmd_vector = source_xf_valid ? source_xf_vector : dest_xf_vector;
  assign xf_cmd_count = source_xf_valid ? source_xf_count : dest_xf_count;
  assign xf_cmd_empty = source_xf_valid ? source_xf_empty : dest_xf_empty;

  // Pin results and events
  reg pin_done_valid_reg;
  reg pin_done_ok_reg;
  reg [PIN_CAUSE_W-1:0] pin_done_cause_reg;
  reg migration_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_done_valid_reg <= 1'b0;
      pin_done_ok_reg <= 1'b0;
      pin_done_cause_reg <= PIN_CAUSE_NONE;
      migration_reg <= 1'b0;
    end else begin
      pin_done_valid_reg <= home_fail || (source_done_valid && source_done_pin);
      pin_done_ok_reg <= !home_fail && source_done_ok;
      pin_done_cause_reg <= home_fail ? PIN_CAUSE_ERROR : source_done_cause;
      migration_reg <= source_migration || dest_migration;
    end
  end

  assign m_pin_done_valid = pin_done_valid_reg;
  assign m_pin_done_ok = pin_done_ok_reg;
  assign m_pin_done_cause = pin_done_cause_reg;
  assign event_migration = migration_reg;

endmodule
