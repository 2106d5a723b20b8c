// Zarasai-L2 top level.
// The ring has one stop per cluster and one per memory bridge, in the order
// M0, the first half of the clusters, M1, the rest. Each cluster stop carries
// the cluster's agent at port 0 and its two banks at ports 1 and 2, and a
// memory stop carries only its bridge at port 0. The CSR block reaches every
// bank over a registered side-band star and collects their error events.
module zl2_top #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = (BANK_BYTES / 512 < 1024) ? BANK_BYTES / 512 : 1024
) (
    clk,
    rst_n,
    pclk,
    presetn,
    s_req_valid,
    s_req_ready,
    s_req_core,
    s_req_op,
    s_req_id,
    s_req_addr,
    m_rsp_valid,
    m_rsp_ready,
    m_rsp_core,
    m_rsp_id,
    m_rsp_op,
    m_rsp_err,
    m_rdat_valid,
    m_rdat_ready,
    m_rdat_core,
    m_rdat_id,
    m_rdat_state,
    m_rdat_beat,
    m_rdat_last,
    m_rdat_err,
    m_rdat_data,
    m_snp_valid,
    m_snp_ready,
    m_snp_core,
    m_snp_op,
    m_snp_id,
    m_snp_addr,
    s_srsp_valid,
    s_srsp_ready,
    s_srsp_core,
    s_srsp_id,
    s_wdat_valid,
    s_wdat_ready,
    s_wdat_core,
    s_wdat_kind,
    s_wdat_id,
    s_wdat_beat,
    s_wdat_last,
    s_wdat_data,
    s_hint_valid,
    s_hint_ready,
    s_hint_core,
    s_hint_page,
    m_axi0_awid,
    m_axi0_awaddr,
    m_axi0_awlen,
    m_axi0_awsize,
    m_axi0_awburst,
    m_axi0_awlock,
    m_axi0_awcache,
    m_axi0_awprot,
    m_axi0_awqos,
    m_axi0_awvalid,
    m_axi0_awready,
    m_axi0_wdata,
    m_axi0_wstrb,
    m_axi0_wlast,
    m_axi0_wvalid,
    m_axi0_wready,
    m_axi0_bid,
    m_axi0_bresp,
    m_axi0_bvalid,
    m_axi0_bready,
    m_axi0_arid,
    m_axi0_araddr,
    m_axi0_arlen,
    m_axi0_arsize,
    m_axi0_arburst,
    m_axi0_arlock,
    m_axi0_arcache,
    m_axi0_arprot,
    m_axi0_arqos,
    m_axi0_arvalid,
    m_axi0_arready,
    m_axi0_rid,
    m_axi0_rdata,
    m_axi0_rresp,
    m_axi0_rlast,
    m_axi0_rvalid,
    m_axi0_rready,
    m_axi1_awid,
    m_axi1_awaddr,
    m_axi1_awlen,
    m_axi1_awsize,
    m_axi1_awburst,
    m_axi1_awlock,
    m_axi1_awcache,
    m_axi1_awprot,
    m_axi1_awqos,
    m_axi1_awvalid,
    m_axi1_awready,
    m_axi1_wdata,
    m_axi1_wstrb,
    m_axi1_wlast,
    m_axi1_wvalid,
    m_axi1_wready,
    m_axi1_bid,
    m_axi1_bresp,
    m_axi1_bvalid,
    m_axi1_bready,
    m_axi1_arid,
    m_axi1_araddr,
    m_axi1_arlen,
    m_axi1_arsize,
    m_axi1_arburst,
    m_axi1_arlock,
    m_axi1_arcache,
    m_axi1_arprot,
    m_axi1_arqos,
    m_axi1_arvalid,
    m_axi1_arready,
    m_axi1_rid,
    m_axi1_rdata,
    m_axi1_rresp,
    m_axi1_rlast,
    m_axi1_rvalid,
    m_axi1_rready,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_pready,
    s_apb_prdata,
    s_apb_pslverr,
    irq
);

  `include "zl2_defs.vh"

  // Port widths
  localparam CORE_SEL_W = 1;
  localparam REQ_OP_W = 2;
  localparam REQ_ID_W = 4;
  localparam RSP_OP_W = 2;
  localparam SNP_OP_W = 1;
  localparam SNP_ID_W = 8;
  localparam BEAT_DATA_W = 256;
  localparam AXI_ID_W = 4;
  localparam AXI_DATA_W = 256;
  localparam AXI_STRB_W = AXI_DATA_W / 8;
  localparam AXI_LEN_W = 8;
  localparam AXI_SIZE_W = 3;
  localparam AXI_BURST_W = 2;
  localparam AXI_CACHE_W = 4;
  localparam AXI_PROT_W = 3;
  localparam AXI_QOS_W = 4;
  localparam AXI_RESP_W = 2;
  localparam APB_ADDR_W = 16;
  localparam APB_DATA_W = 32;
  localparam APB_STRB_W = APB_DATA_W / 8;
  localparam SB_ADDR_W = 6;
  localparam SB_DATA_W = 32;
  localparam ERR_CAUSE_W = 4;
  localparam RATE_CAP_W = 16;
  localparam ERR_SOURCES = NUM_BANKS + NUM_BRIDGES;

  localparam STOP_EPS = NUM_STOPS * EP_PER_STOP;
  localparam EJECT_PORTS = 2 * STOP_EPS;
  localparam integer BRIDGE0_EP = 0;
  localparam integer BRIDGE1_EP = HALF_STOP_I * EP_PER_STOP;

  input clk;
  input rst_n;
  input pclk;
  input presetn;

  // Cluster ports
  input [NUM_CLUSTERS-1:0] s_req_valid;
  output [NUM_CLUSTERS-1:0] s_req_ready;
  input [NUM_CLUSTERS*CORE_SEL_W-1:0] s_req_core;
  input [NUM_CLUSTERS*REQ_OP_W-1:0] s_req_op;
  input [NUM_CLUSTERS*REQ_ID_W-1:0] s_req_id;
  input [NUM_CLUSTERS*PA_W-1:0] s_req_addr;
  output [NUM_CLUSTERS-1:0] m_rsp_valid;
  input [NUM_CLUSTERS-1:0] m_rsp_ready;
  output [NUM_CLUSTERS*CORE_SEL_W-1:0] m_rsp_core;
  output [NUM_CLUSTERS*REQ_ID_W-1:0] m_rsp_id;
  output [NUM_CLUSTERS*RSP_OP_W-1:0] m_rsp_op;
  output [NUM_CLUSTERS-1:0] m_rsp_err;
  output [NUM_CLUSTERS-1:0] m_rdat_valid;
  input [NUM_CLUSTERS-1:0] m_rdat_ready;
  output [NUM_CLUSTERS*CORE_SEL_W-1:0] m_rdat_core;
  output [NUM_CLUSTERS*REQ_ID_W-1:0] m_rdat_id;
  output [NUM_CLUSTERS*STATE_W-1:0] m_rdat_state;
  output [NUM_CLUSTERS-1:0] m_rdat_beat;
  output [NUM_CLUSTERS-1:0] m_rdat_last;
  output [NUM_CLUSTERS-1:0] m_rdat_err;
  output [NUM_CLUSTERS*BEAT_DATA_W-1:0] m_rdat_data;
  output [NUM_CLUSTERS-1:0] m_snp_valid;
  input [NUM_CLUSTERS-1:0] m_snp_ready;
  output [NUM_CLUSTERS*CORE_SEL_W-1:0] m_snp_core;
  output [NUM_CLUSTERS*SNP_OP_W-1:0] m_snp_op;
  output [NUM_CLUSTERS*SNP_ID_W-1:0] m_snp_id;
  output [NUM_CLUSTERS*PA_W-1:0] m_snp_addr;
  input [NUM_CLUSTERS-1:0] s_srsp_valid;
  output [NUM_CLUSTERS-1:0] s_srsp_ready;
  input [NUM_CLUSTERS*CORE_SEL_W-1:0] s_srsp_core;
  input [NUM_CLUSTERS*SNP_ID_W-1:0] s_srsp_id;
  input [NUM_CLUSTERS-1:0] s_wdat_valid;
  output [NUM_CLUSTERS-1:0] s_wdat_ready;
  input [NUM_CLUSTERS*CORE_SEL_W-1:0] s_wdat_core;
  input [NUM_CLUSTERS-1:0] s_wdat_kind;
  input [NUM_CLUSTERS*SNP_ID_W-1:0] s_wdat_id;
  input [NUM_CLUSTERS-1:0] s_wdat_beat;
  input [NUM_CLUSTERS-1:0] s_wdat_last;
  input [NUM_CLUSTERS*BEAT_DATA_W-1:0] s_wdat_data;
  input [NUM_CLUSTERS-1:0] s_hint_valid;
  output [NUM_CLUSTERS-1:0] s_hint_ready;
  input [NUM_CLUSTERS*CORE_SEL_W-1:0] s_hint_core;
  input [NUM_CLUSTERS*PAGE_W-1:0] s_hint_page;

  // Memory port 0
  output [AXI_ID_W-1:0] m_axi0_awid;
  output [PA_W-1:0] m_axi0_awaddr;
  output [AXI_LEN_W-1:0] m_axi0_awlen;
  output [AXI_SIZE_W-1:0] m_axi0_awsize;
  output [AXI_BURST_W-1:0] m_axi0_awburst;
  output m_axi0_awlock;
  output [AXI_CACHE_W-1:0] m_axi0_awcache;
  output [AXI_PROT_W-1:0] m_axi0_awprot;
  output [AXI_QOS_W-1:0] m_axi0_awqos;
  output m_axi0_awvalid;
  input m_axi0_awready;
  output [AXI_DATA_W-1:0] m_axi0_wdata;
  output [AXI_STRB_W-1:0] m_axi0_wstrb;
  output m_axi0_wlast;
  output m_axi0_wvalid;
  input m_axi0_wready;
  input [AXI_ID_W-1:0] m_axi0_bid;
  input [AXI_RESP_W-1:0] m_axi0_bresp;
  input m_axi0_bvalid;
  output m_axi0_bready;
  output [AXI_ID_W-1:0] m_axi0_arid;
  output [PA_W-1:0] m_axi0_araddr;
  output [AXI_LEN_W-1:0] m_axi0_arlen;
  output [AXI_SIZE_W-1:0] m_axi0_arsize;
  output [AXI_BURST_W-1:0] m_axi0_arburst;
  output m_axi0_arlock;
  output [AXI_CACHE_W-1:0] m_axi0_arcache;
  output [AXI_PROT_W-1:0] m_axi0_arprot;
  output [AXI_QOS_W-1:0] m_axi0_arqos;
  output m_axi0_arvalid;
  input m_axi0_arready;
  input [AXI_ID_W-1:0] m_axi0_rid;
  input [AXI_DATA_W-1:0] m_axi0_rdata;
  input [AXI_RESP_W-1:0] m_axi0_rresp;
  input m_axi0_rlast;
  input m_axi0_rvalid;
  output m_axi0_rready;

  // Memory port 1
  output [AXI_ID_W-1:0] m_axi1_awid;
  output [PA_W-1:0] m_axi1_awaddr;
  output [AXI_LEN_W-1:0] m_axi1_awlen;
  output [AXI_SIZE_W-1:0] m_axi1_awsize;
  output [AXI_BURST_W-1:0] m_axi1_awburst;
  output m_axi1_awlock;
  output [AXI_CACHE_W-1:0] m_axi1_awcache;
  output [AXI_PROT_W-1:0] m_axi1_awprot;
  output [AXI_QOS_W-1:0] m_axi1_awqos;
  output m_axi1_awvalid;
  input m_axi1_awready;
  output [AXI_DATA_W-1:0] m_axi1_wdata;
  output [AXI_STRB_W-1:0] m_axi1_wstrb;
  output m_axi1_wlast;
  output m_axi1_wvalid;
  input m_axi1_wready;
  input [AXI_ID_W-1:0] m_axi1_bid;
  input [AXI_RESP_W-1:0] m_axi1_bresp;
  input m_axi1_bvalid;
  output m_axi1_bready;
  output [AXI_ID_W-1:0] m_axi1_arid;
  output [PA_W-1:0] m_axi1_araddr;
  output [AXI_LEN_W-1:0] m_axi1_arlen;
  output [AXI_SIZE_W-1:0] m_axi1_arsize;
  output [AXI_BURST_W-1:0] m_axi1_arburst;
  output m_axi1_arlock;
  output [AXI_CACHE_W-1:0] m_axi1_arcache;
  output [AXI_PROT_W-1:0] m_axi1_arprot;
  output [AXI_QOS_W-1:0] m_axi1_arqos;
  output m_axi1_arvalid;
  input m_axi1_arready;
  input [AXI_ID_W-1:0] m_axi1_rid;
  input [AXI_DATA_W-1:0] m_axi1_rdata;
  input [AXI_RESP_W-1:0] m_axi1_rresp;
  input m_axi1_rlast;
  input m_axi1_rvalid;
  output m_axi1_rready;

  // Configuration port
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [APB_ADDR_W-1:0] s_apb_paddr;
  input [APB_DATA_W-1:0] s_apb_pwdata;
  input [APB_STRB_W-1:0] s_apb_pstrb;
  input [AXI_PROT_W-1:0] s_apb_pprot;
  output s_apb_pready;
  output [APB_DATA_W-1:0] s_apb_prdata;
  output s_apb_pslverr;
  output irq;

  // Stop injection, one slot per endpoint position
  wire [STOP_EPS-1:0] inject_req_valid;
  wire [STOP_EPS-1:0] inject_req_ready;
  wire [STOP_EPS*CF_W-1:0] inject_req_flit;
  wire [STOP_EPS-1:0] inject_snp_valid;
  wire [STOP_EPS-1:0] inject_snp_ready;
  wire [STOP_EPS*CF_W-1:0] inject_snp_flit;
  wire [STOP_EPS-1:0] inject_rsp_valid;
  wire [STOP_EPS-1:0] inject_rsp_ready;
  wire [STOP_EPS*CF_W-1:0] inject_rsp_flit;
  wire [STOP_EPS-1:0] inject_dat_valid;
  wire [STOP_EPS-1:0] inject_dat_ready;
  wire [STOP_EPS*DF_W-1:0] inject_dat_flit;
  wire [STOP_EPS-1:0] inject_mig_valid;
  wire [STOP_EPS-1:0] inject_mig_ready;
  wire [STOP_EPS*DF_W-1:0] inject_mig_flit;

  // Stop ejection, two per endpoint position. Ports 1 and 2 of the memory
  // stops have no endpoint, so their ejection outputs are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EJECT_PORTS-1:0] eject_ctrl_valid;
  wire [EJECT_PORTS*CF_W-1:0] eject_ctrl_flit;
  wire [EJECT_PORTS-1:0] eject_data_valid;
  wire [EJECT_PORTS*DF_W-1:0] eject_data_flit;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ring links, indexed by the stop that drives them
  wire [NUM_STOPS*CTRL_SLOT_W-1:0] cw_ctrl_slot;
  wire [NUM_STOPS*CTRL_SLOT_W-1:0] ccw_ctrl_slot;
  wire [NUM_STOPS*DATA_SLOT_W-1:0] cw_data_slot;
  wire [NUM_STOPS*DATA_SLOT_W-1:0] ccw_data_slot;

  // Side-band star and error events
  wire [NUM_BANKS-1:0] sb_request_valid;
  wire [NUM_BANKS-1:0] sb_request_write;
  wire [NUM_BANKS*SB_ADDR_W-1:0] sb_request_addr;
  wire [NUM_BANKS*SB_DATA_W-1:0] sb_request_wdata;
  wire [NUM_BANKS-1:0] sb_answer_valid;
  wire [NUM_BANKS*SB_DATA_W-1:0] sb_answer_rdata;
  wire [31:0] cfg_ctrl;
  wire [31:0] cfg_thresh;
  wire [RATE_CAP_W-1:0] cfg_rate_cap;
  wire [ERR_SOURCES-1:0] err_valid;
  wire [ERR_SOURCES*ERR_CAUSE_W-1:0] err_cause;
  wire [ERR_SOURCES*LINE_ADDR_W-1:0] err_addr;
  wire [ERR_SOURCES*ERR_CAUSES-1:0] err_causes;
  wire [ERR_SOURCES*ERR_COUNT_W-1:0] err_count;

  // Migration permits, pins and page queries
  wire [NUM_BANKS-1:0] arb_req_valid;
  wire [NUM_BANKS*BANK_W-1:0] arb_req_partner;
  wire [NUM_BANKS-1:0] arb_req_forced;
  wire [NUM_BANKS-1:0] arb_rsp_valid;
  wire [NUM_BANKS-1:0] arb_rsp_ok;
  wire [NUM_BANKS-1:0] arb_release;
  wire [NUM_BANKS-1:0] arb_claim;
  wire [NUM_BANKS*LOAD_W-1:0] bank_load;
  wire [NUM_BANKS*LOAD_W-1:0] load_vector;
  wire [NUM_BANKS-1:0] prox_req_valid;
  wire [NUM_BANKS*NUM_CLUSTERS-1:0] prox_req_sharers;
  wire [NUM_BANKS-1:0] prox_rsp_valid;
  wire [PROX_ENTRY_W-1:0] prox_rsp_entry;
  wire mig_running;
  wire [NUM_BANKS-1:0] pin_valid;
  wire pin_unpin;
  wire [PAGE_W-1:0] pin_page;
  wire [BANK_W-1:0] pin_bank;
  wire [NUM_BANKS-1:0] pin_done_valid;
  wire [NUM_BANKS-1:0] pin_done_ok;
  wire [NUM_BANKS*PIN_CAUSE_W-1:0] pin_done_cause;
  wire [NUM_BANKS-1:0] query_valid;
  wire [PAGE_W-1:0] query_page;
  wire [NUM_BANKS-1:0] query_answer_valid;
  wire [NUM_BANKS*CPN_W-1:0] query_answer_cpn;
  wire [NUM_BANKS-1:0] query_answer_pin;
  wire [NUM_BANKS-1:0] query_answer_err;

  // Maintenance commands
  wire [NUM_BANKS-1:0] maint_valid;
  wire [MAINT_OP_W-1:0] maint_op;
  wire maint_setway;
  wire [LINE_ADDR_W-1:0] maint_addr;
  wire [SET_W-1:0] maint_set;
  wire [WAY_W-1:0] maint_way;
  wire [NUM_BANKS-1:0] maint_done_valid;
  wire [NUM_BANKS*MAINT_FLAGS_W-1:0] maint_done_flags;
  wire [NUM_BANKS*MAINT_CAUSE_W-1:0] maint_done_cause;

  zl2_mig_arb #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_mig_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(arb_req_valid),
      .s_req_partner(arb_req_partner),
      .s_req_forced(arb_req_forced),
      .m_rsp_valid(arb_rsp_valid),
      .m_rsp_ok(arb_rsp_ok),
      .s_release(arb_release),
      .s_claim(arb_claim),
      .s_load(bank_load),
      .m_load(load_vector),
      .cfg_ctrl(cfg_ctrl),
      .cfg_rate_cap(cfg_rate_cap),
      .running(mig_running)
  );

  // Proximity table, one lookup per cycle for the placement units
  zl2_prox #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_prox (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(prox_req_valid),
      .s_req_sharers(prox_req_sharers),
      .m_rsp_valid(prox_rsp_valid),
      .m_rsp_entry(prox_rsp_entry)
  );

  // Init sweep
  wire [NUM_BANKS-1:0] bank_init_done;
  reg init_done_all_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_all_reg <= 1'b0;
    end else begin
      init_done_all_reg <= &bank_init_done;
    end
  end

  // Ring stops
  genvar stop;
  generate
    for (stop = 0; stop < NUM_STOPS; stop = stop + 1) begin : g_stop
      localparam integer UPSTREAM = (stop == 0) ? NUM_STOPS - 1 : stop - 1;
      localparam integer DOWNSTREAM = (stop == NUM_STOPS - 1) ? 0 : stop + 1;
      localparam integer STOP_NUM_I = stop;
      localparam [STOP_W-1:0] STOP_NUM = STOP_NUM_I[STOP_W-1:0];

      zl2_ring #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) u_ring (
          .clk(clk),
          .rst_n(rst_n),
          .stop_id(STOP_NUM),
          .s_req_valid(inject_req_valid[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_req_ready(inject_req_ready[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_req_flit(inject_req_flit[stop*EP_PER_STOP*CF_W+:EP_PER_STOP*CF_W]),
          .s_snp_valid(inject_snp_valid[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_snp_ready(inject_snp_ready[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_snp_flit(inject_snp_flit[stop*EP_PER_STOP*CF_W+:EP_PER_STOP*CF_W]),
          .s_rsp_valid(inject_rsp_valid[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_rsp_ready(inject_rsp_ready[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_rsp_flit(inject_rsp_flit[stop*EP_PER_STOP*CF_W+:EP_PER_STOP*CF_W]),
          .s_dat_valid(inject_dat_valid[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_dat_ready(inject_dat_ready[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_dat_flit(inject_dat_flit[stop*EP_PER_STOP*DF_W+:EP_PER_STOP*DF_W]),
          .s_mig_valid(inject_mig_valid[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_mig_ready(inject_mig_ready[stop*EP_PER_STOP+:EP_PER_STOP]),
          .s_mig_flit(inject_mig_flit[stop*EP_PER_STOP*DF_W+:EP_PER_STOP*DF_W]),
          .m_ctrl_valid(eject_ctrl_valid[stop*2*EP_PER_STOP+:2*EP_PER_STOP]),
          .m_ctrl_flit(eject_ctrl_flit[stop*2*EP_PER_STOP*CF_W+:2*EP_PER_STOP*CF_W]),
          .m_data_valid(eject_data_valid[stop*2*EP_PER_STOP+:2*EP_PER_STOP]),
          .m_data_flit(eject_data_flit[stop*2*EP_PER_STOP*DF_W+:2*EP_PER_STOP*DF_W]),
          .s_cw_ctrl_slot(cw_ctrl_slot[UPSTREAM*CTRL_SLOT_W+:CTRL_SLOT_W]),
          .m_cw_ctrl_slot(cw_ctrl_slot[stop*CTRL_SLOT_W+:CTRL_SLOT_W]),
          .s_ccw_ctrl_slot(ccw_ctrl_slot[DOWNSTREAM*CTRL_SLOT_W+:CTRL_SLOT_W]),
          .m_ccw_ctrl_slot(ccw_ctrl_slot[stop*CTRL_SLOT_W+:CTRL_SLOT_W]),
          .s_cw_data_slot(cw_data_slot[UPSTREAM*DATA_SLOT_W+:DATA_SLOT_W]),
          .m_cw_data_slot(cw_data_slot[stop*DATA_SLOT_W+:DATA_SLOT_W]),
          .s_ccw_data_slot(ccw_data_slot[DOWNSTREAM*DATA_SLOT_W+:DATA_SLOT_W]),
          .m_ccw_data_slot(ccw_data_slot[stop*DATA_SLOT_W+:DATA_SLOT_W])
      );
    end
  endgenerate

  // Clusters: agent at port 0, banks 2c and 2c+1 at ports 1 and 2
  genvar cluster;
  generate
    for (cluster = 0; cluster < NUM_CLUSTERS; cluster = cluster + 1) begin : g_cluster
      localparam integer STOP_I = (cluster < NUM_CLUSTERS / 2) ? cluster + 1 : cluster + 2;
      localparam integer AGENT_EP = STOP_I * EP_PER_STOP;
      localparam integer CLUSTER_NUM_I = cluster;
      localparam [CLUSTER_W-1:0] CLUSTER_NUM = CLUSTER_NUM_I[CLUSTER_W-1:0];

      // Agents never inject snoops
      assign inject_snp_valid[AGENT_EP] = 1'b0;
      assign inject_snp_flit[AGENT_EP*CF_W+:CF_W] = {CF_W{1'b0}};

      zl2_agent #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) u_agent (
          .clk(clk),
          .rst_n(rst_n),
          .cluster_id(CLUSTER_NUM),
          .init_done(init_done_all_reg),
          .s_req_valid(s_req_valid[cluster]),
          .s_req_ready(s_req_ready[cluster]),
          .s_req_core(s_req_core[cluster*CORE_SEL_W+:CORE_SEL_W]),
          .s_req_op(s_req_op[cluster*REQ_OP_W+:REQ_OP_W]),
          .s_req_id(s_req_id[cluster*REQ_ID_W+:REQ_ID_W]),
          .s_req_addr(s_req_addr[cluster*PA_W+:PA_W]),
          .m_rsp_valid(m_rsp_valid[cluster]),
          .m_rsp_ready(m_rsp_ready[cluster]),
          .m_rsp_core(m_rsp_core[cluster*CORE_SEL_W+:CORE_SEL_W]),
          .m_rsp_id(m_rsp_id[cluster*REQ_ID_W+:REQ_ID_W]),
          .m_rsp_op(m_rsp_op[cluster*RSP_OP_W+:RSP_OP_W]),
          .m_rsp_err(m_rsp_err[cluster]),
          .m_rdat_valid(m_rdat_valid[cluster]),
          .m_rdat_ready(m_rdat_ready[cluster]),
          .m_rdat_core(m_rdat_core[cluster*CORE_SEL_W+:CORE_SEL_W]),
          .m_rdat_id(m_rdat_id[cluster*REQ_ID_W+:REQ_ID_W]),
          .m_rdat_state(m_rdat_state[cluster*STATE_W+:STATE_W]),
          .m_rdat_beat(m_rdat_beat[cluster]),
          .m_rdat_last(m_rdat_last[cluster]),
          .m_rdat_err(m_rdat_err[cluster]),
          .m_rdat_data(m_rdat_data[cluster*BEAT_DATA_W+:BEAT_DATA_W]),
          .m_snp_valid(m_snp_valid[cluster]),
          .m_snp_ready(m_snp_ready[cluster]),
          .m_snp_core(m_snp_core[cluster*CORE_SEL_W+:CORE_SEL_W]),
          .m_snp_op(m_snp_op[cluster*SNP_OP_W+:SNP_OP_W]),
          .m_snp_id(m_snp_id[cluster*SNP_ID_W+:SNP_ID_W]),
          .m_snp_addr(m_snp_addr[cluster*PA_W+:PA_W]),
          .s_srsp_valid(s_srsp_valid[cluster]),
          .s_srsp_ready(s_srsp_ready[cluster]),
          .s_srsp_core(s_srsp_core[cluster*CORE_SEL_W+:CORE_SEL_W]),
          .s_srsp_id(s_srsp_id[cluster*SNP_ID_W+:SNP_ID_W]),
          .s_wdat_valid(s_wdat_valid[cluster]),
          .s_wdat_ready(s_wdat_ready[cluster]),
          .s_wdat_core(s_wdat_core[cluster*CORE_SEL_W+:CORE_SEL_W]),
          .s_wdat_kind(s_wdat_kind[cluster]),
          .s_wdat_id(s_wdat_id[cluster*SNP_ID_W+:SNP_ID_W]),
          .s_wdat_beat(s_wdat_beat[cluster]),
          .s_wdat_last(s_wdat_last[cluster]),
          .s_wdat_data(s_wdat_data[cluster*BEAT_DATA_W+:BEAT_DATA_W]),
          .s_hint_valid(s_hint_valid[cluster]),
          .s_hint_ready(s_hint_ready[cluster]),
          .s_hint_core(s_hint_core[cluster*CORE_SEL_W+:CORE_SEL_W]),
          .s_hint_page(s_hint_page[cluster*PAGE_W+:PAGE_W]),
          .m_ring_req_valid(inject_req_valid[AGENT_EP]),
          .m_ring_req_ready(inject_req_ready[AGENT_EP]),
          .m_ring_req_flit(inject_req_flit[AGENT_EP*CF_W+:CF_W]),
          .m_ring_rsp_valid(inject_rsp_valid[AGENT_EP]),
          .m_ring_rsp_ready(inject_rsp_ready[AGENT_EP]),
          .m_ring_rsp_flit(inject_rsp_flit[AGENT_EP*CF_W+:CF_W]),
          .m_ring_dat_valid(inject_dat_valid[AGENT_EP]),
          .m_ring_dat_ready(inject_dat_ready[AGENT_EP]),
          .m_ring_dat_flit(inject_dat_flit[AGENT_EP*DF_W+:DF_W]),
          .m_ring_mig_valid(inject_mig_valid[AGENT_EP]),
          .m_ring_mig_ready(inject_mig_ready[AGENT_EP]),
          .m_ring_mig_flit(inject_mig_flit[AGENT_EP*DF_W+:DF_W]),
          .s_ring_ctrl_valid(eject_ctrl_valid[AGENT_EP*2+:2]),
          .s_ring_ctrl_flit(eject_ctrl_flit[AGENT_EP*2*CF_W+:2*CF_W]),
          .s_ring_data_valid(eject_data_valid[AGENT_EP*2+:2]),
          .s_ring_data_flit(eject_data_flit[AGENT_EP*2*DF_W+:2*DF_W])
      );
    end
  endgenerate

  // Banks
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      localparam integer STOP_I = (bank / 2 < NUM_CLUSTERS / 2) ? bank / 2 + 1 : bank / 2 + 2;
      localparam integer BANK_EP = STOP_I * EP_PER_STOP + 1 + bank % 2;
      localparam integer BANK_NUM_I = bank;
      localparam [BANK_W-1:0] BANK_NUM = BANK_NUM_I[BANK_W-1:0];

      zl2_bank #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .bank_id(BANK_NUM),
          .m_ring_req_valid(inject_req_valid[BANK_EP]),
          .m_ring_req_ready(inject_req_ready[BANK_EP]),
          .m_ring_req_flit(inject_req_flit[BANK_EP*CF_W+:CF_W]),
          .m_ring_snp_valid(inject_snp_valid[BANK_EP]),
          .m_ring_snp_ready(inject_snp_ready[BANK_EP]),
          .m_ring_snp_flit(inject_snp_flit[BANK_EP*CF_W+:CF_W]),
          .m_ring_rsp_valid(inject_rsp_valid[BANK_EP]),
          .m_ring_rsp_ready(inject_rsp_ready[BANK_EP]),
          .m_ring_rsp_flit(inject_rsp_flit[BANK_EP*CF_W+:CF_W]),
          .m_ring_dat_valid(inject_dat_valid[BANK_EP]),
          .m_ring_dat_ready(inject_dat_ready[BANK_EP]),
          .m_ring_dat_flit(inject_dat_flit[BANK_EP*DF_W+:DF_W]),
          .m_ring_mig_valid(inject_mig_valid[BANK_EP]),
          .m_ring_mig_ready(inject_mig_ready[BANK_EP]),
          .m_ring_mig_flit(inject_mig_flit[BANK_EP*DF_W+:DF_W]),
          .s_ring_ctrl_valid(eject_ctrl_valid[BANK_EP*2+:2]),
          .s_ring_ctrl_flit(eject_ctrl_flit[BANK_EP*2*CF_W+:2*CF_W]),
          .s_ring_data_valid(eject_data_valid[BANK_EP*2+:2]),
          .s_ring_data_flit(eject_data_flit[BANK_EP*2*DF_W+:2*DF_W]),
          .s_sb_valid(sb_request_valid[bank]),
          .s_sb_write(sb_request_write[bank]),
          .s_sb_addr(sb_request_addr[bank*SB_ADDR_W+:SB_ADDR_W]),
          .s_sb_wdata(sb_request_wdata[bank*SB_DATA_W+:SB_DATA_W]),
          .m_sb_valid(sb_answer_valid[bank]),
          .m_sb_rdata(sb_answer_rdata[bank*SB_DATA_W+:SB_DATA_W]),
          .cfg_ctrl(cfg_ctrl),
          .cfg_thresh(cfg_thresh),
          .cfg_rate_cap(cfg_rate_cap),
          // The bank's own counters take the access events
          // verilator lint_off PINCONNECTEMPTY
          .m_acc_valid(),
          .m_acc_cpn(),
          .m_acc_core(),
          .m_acc_hit(),
          // verilator lint_on PINCONNECTEMPTY
          .m_err_valid(err_valid[bank]),
          .m_err_cause(err_cause[bank*ERR_CAUSE_W+:ERR_CAUSE_W]),
          .m_err_addr(err_addr[bank*LINE_ADDR_W+:LINE_ADDR_W]),
          .m_err_causes(err_causes[bank*ERR_CAUSES+:ERR_CAUSES]),
          .m_err_count(err_count[bank*ERR_COUNT_W+:ERR_COUNT_W]),
          .arb_req_valid(arb_req_valid[bank]),
          .arb_req_partner(arb_req_partner[bank*BANK_W+:BANK_W]),
          .arb_req_forced(arb_req_forced[bank]),
          .arb_rsp_valid(arb_rsp_valid[bank]),
          .arb_rsp_ok(arb_rsp_ok[bank]),
          .arb_release(arb_release[bank]),
          .arb_claim(arb_claim[bank]),
          .load(bank_load[bank*LOAD_W+:LOAD_W]),
          .load_vector(load_vector),
          .prox_req_valid(prox_req_valid[bank]),
          .prox_req_sharers(prox_req_sharers[bank*NUM_CLUSTERS+:NUM_CLUSTERS]),
          .prox_rsp_valid(prox_rsp_valid[bank]),
          .prox_rsp_entry(prox_rsp_entry),
          .s_pin_valid(pin_valid[bank]),
          .s_pin_unpin(pin_unpin),
          .s_pin_page(pin_page),
          .s_pin_bank(pin_bank),
          .m_pin_done_valid(pin_done_valid[bank]),
          .m_pin_done_ok(pin_done_ok[bank]),
          .m_pin_done_cause(pin_done_cause[bank*PIN_CAUSE_W+:PIN_CAUSE_W]),
          .s_query_valid(query_valid[bank]),
          .s_query_page(query_page),
          .m_query_valid(query_answer_valid[bank]),
          .m_query_cpn(query_answer_cpn[bank*CPN_W+:CPN_W]),
          .m_query_pin(query_answer_pin[bank]),
          .m_query_err(query_answer_err[bank]),
          .s_maint_valid(maint_valid[bank]),
          .s_maint_op(maint_op),
          .s_maint_setway(maint_setway),
          .s_maint_addr(maint_addr),
          .s_maint_set(maint_set),
          .s_maint_way(maint_way),
          .m_maint_done_valid(maint_done_valid[bank]),
          .m_maint_done_flags(maint_done_flags[bank*MAINT_FLAGS_W+:MAINT_FLAGS_W]),
          .m_maint_done_cause(maint_done_cause[bank*MAINT_CAUSE_W+:MAINT_CAUSE_W]),
          .init_done(bank_init_done[bank])
      );
    end
  endgenerate

  // Memory stops: the bridge injects responses and data only, ports 1 and 2 are empty
  genvar bridge;
  generate
    for (bridge = 0; bridge < NUM_BRIDGES; bridge = bridge + 1) begin : g_bridge_ties
      localparam integer BRIDGE_EP = (bridge == 0) ? BRIDGE0_EP : BRIDGE1_EP;

      assign inject_req_valid[BRIDGE_EP] = 1'b0;
      assign inject_req_flit[BRIDGE_EP*CF_W+:CF_W] = {CF_W{1'b0}};
      assign inject_snp_valid[BRIDGE_EP] = 1'b0;
      assign inject_snp_flit[BRIDGE_EP*CF_W+:CF_W] = {CF_W{1'b0}};
      assign inject_mig_valid[BRIDGE_EP] = 1'b0;
      assign inject_mig_flit[BRIDGE_EP*DF_W+:DF_W] = {DF_W{1'b0}};

      assign inject_req_valid[BRIDGE_EP+1+:2] = {2{1'b0}};
      assign inject_req_flit[(BRIDGE_EP+1)*CF_W+:2*CF_W] = {2 * CF_W{1'b0}};
      assign inject_snp_valid[BRIDGE_EP+1+:2] = {2{1'b0}};
      assign inject_snp_flit[(BRIDGE_EP+1)*CF_W+:2*CF_W] = {2 * CF_W{1'b0}};
      assign inject_rsp_valid[BRIDGE_EP+1+:2] = {2{1'b0}};
      assign inject_rsp_flit[(BRIDGE_EP+1)*CF_W+:2*CF_W] = {2 * CF_W{1'b0}};
      assign inject_dat_valid[BRIDGE_EP+1+:2] = {2{1'b0}};
      assign inject_dat_flit[(BRIDGE_EP+1)*DF_W+:2*DF_W] = {2 * DF_W{1'b0}};
      assign inject_mig_valid[BRIDGE_EP+1+:2] = {2{1'b0}};
      assign inject_mig_flit[(BRIDGE_EP+1)*DF_W+:2*DF_W] = {2 * DF_W{1'b0}};
    end
  endgenerate

  zl2_mem #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .BRIDGE_ID(0)
  ) u_mem0 (
      .clk(clk),
      .rst_n(rst_n),
      .m_ring_rsp_valid(inject_rsp_valid[BRIDGE0_EP]),
      .m_ring_rsp_ready(inject_rsp_ready[BRIDGE0_EP]),
      .m_ring_rsp_flit(inject_rsp_flit[BRIDGE0_EP*CF_W+:CF_W]),
      .m_ring_dat_valid(inject_dat_valid[BRIDGE0_EP]),
      .m_ring_dat_ready(inject_dat_ready[BRIDGE0_EP]),
      .m_ring_dat_flit(inject_dat_flit[BRIDGE0_EP*DF_W+:DF_W]),
      .s_ring_ctrl_valid(eject_ctrl_valid[BRIDGE0_EP*2+:2]),
      .s_ring_ctrl_flit(eject_ctrl_flit[BRIDGE0_EP*2*CF_W+:2*CF_W]),
      .s_ring_data_valid(eject_data_valid[BRIDGE0_EP*2+:2]),
      .s_ring_data_flit(eject_data_flit[BRIDGE0_EP*2*DF_W+:2*DF_W]),
      .m_axi_awid(m_axi0_awid),
      .m_axi_awaddr(m_axi0_awaddr),
      .m_axi_awlen(m_axi0_awlen),
      .m_axi_awsize(m_axi0_awsize),
      .m_axi_awburst(m_axi0_awburst),
      .m_axi_awlock(m_axi0_awlock),
      .m_axi_awcache(m_axi0_awcache),
      .m_axi_awprot(m_axi0_awprot),
      .m_axi_awqos(m_axi0_awqos),
      .m_axi_awvalid(m_axi0_awvalid),
      .m_axi_awready(m_axi0_awready),
      .m_axi_wdata(m_axi0_wdata),
      .m_axi_wstrb(m_axi0_wstrb),
      .m_axi_wlast(m_axi0_wlast),
      .m_axi_wvalid(m_axi0_wvalid),
      .m_axi_wready(m_axi0_wready),
      .m_axi_bid(m_axi0_bid),
      .m_axi_bresp(m_axi0_bresp),
      .m_axi_bvalid(m_axi0_bvalid),
      .m_axi_bready(m_axi0_bready),
      .m_axi_arid(m_axi0_arid),
      .m_axi_araddr(m_axi0_araddr),
      .m_axi_arlen(m_axi0_arlen),
      .m_axi_arsize(m_axi0_arsize),
      .m_axi_arburst(m_axi0_arburst),
      .m_axi_arlock(m_axi0_arlock),
      .m_axi_arcache(m_axi0_arcache),
      .m_axi_arprot(m_axi0_arprot),
      .m_axi_arqos(m_axi0_arqos),
      .m_axi_arvalid(m_axi0_arvalid),
      .m_axi_arready(m_axi0_arready),
      .m_axi_rid(m_axi0_rid),
      .m_axi_rdata(m_axi0_rdata),
      .m_axi_rresp(m_axi0_rresp),
      .m_axi_rlast(m_axi0_rlast),
      .m_axi_rvalid(m_axi0_rvalid),
      .m_axi_rready(m_axi0_rready),
      .m_err_valid(err_valid[NUM_BANKS+0]),
      .m_err_cause(err_cause[(NUM_BANKS+0)*ERR_CAUSE_W+:ERR_CAUSE_W]),
      .m_err_addr(err_addr[(NUM_BANKS+0)*LINE_ADDR_W+:LINE_ADDR_W]),
      .m_err_causes(err_causes[(NUM_BANKS+0)*ERR_CAUSES+:ERR_CAUSES]),
      .m_err_count(err_count[(NUM_BANKS+0)*ERR_COUNT_W+:ERR_COUNT_W])
  );

  zl2_mem #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .BRIDGE_ID(1)
  ) u_mem1 (
      .clk(clk),
      .rst_n(rst_n),
      .m_ring_rsp_valid(inject_rsp_valid[BRIDGE1_EP]),
      .m_ring_rsp_ready(inject_rsp_ready[BRIDGE1_EP]),
      .m_ring_rsp_flit(inject_rsp_flit[BRIDGE1_EP*CF_W+:CF_W]),
      .m_ring_dat_valid(inject_dat_valid[BRIDGE1_EP]),
      .m_ring_dat_ready(inject_dat_ready[BRIDGE1_EP]),
      .m_ring_dat_flit(inject_dat_flit[BRIDGE1_EP*DF_W+:DF_W]),
      .s_ring_ctrl_valid(eject_ctrl_valid[BRIDGE1_EP*2+:2]),
      .s_ring_ctrl_flit(eject_ctrl_flit[BRIDGE1_EP*2*CF_W+:2*CF_W]),
      .s_ring_data_valid(eject_data_valid[BRIDGE1_EP*2+:2]),
      .s_ring_data_flit(eject_data_flit[BRIDGE1_EP*2*DF_W+:2*DF_W]),
      .m_axi_awid(m_axi1_awid),
      .m_axi_awaddr(m_axi1_awaddr),
      .m_axi_awlen(m_axi1_awlen),
      .m_axi_awsize(m_axi1_awsize),
      .m_axi_awburst(m_axi1_awburst),
      .m_axi_awlock(m_axi1_awlock),
      .m_axi_awcache(m_axi1_awcache),
      .m_axi_awprot(m_axi1_awprot),
      .m_axi_awqos(m_axi1_awqos),
      .m_axi_awvalid(m_axi1_awvalid),
      .m_axi_awready(m_axi1_awready),
      .m_axi_wdata(m_axi1_wdata),
      .m_axi_wstrb(m_axi1_wstrb),
      .m_axi_wlast(m_axi1_wlast),
      .m_axi_wvalid(m_axi1_wvalid),
      .m_axi_wready(m_axi1_wready),
      .m_axi_bid(m_axi1_bid),
      .m_axi_bresp(m_axi1_bresp),
      .m_axi_bvalid(m_axi1_bvalid),
      .m_axi_bready(m_axi1_bready),
      .m_axi_arid(m_axi1_arid),
      .m_axi_araddr(m_axi1_araddr),
      .m_axi_arlen(m_axi1_arlen),
      .m_axi_arsize(m_axi1_arsize),
      .m_axi_arburst(m_axi1_arburst),
      .m_axi_arlock(m_axi1_arlock),
      .m_axi_arcache(m_axi1_arcache),
      .m_axi_arprot(m_axi1_arprot),
      .m_axi_arqos(m_axi1_arqos),
      .m_axi_arvalid(m_axi1_arvalid),
      .m_axi_arready(m_axi1_arready),
      .m_axi_rid(m_axi1_rid),
      .m_axi_rdata(m_axi1_rdata),
      .m_axi_rresp(m_axi1_rresp),
      .m_axi_rlast(m_axi1_rlast),
      .m_axi_rvalid(m_axi1_rvalid),
      .m_axi_rready(m_axi1_rready),
      .m_err_valid(err_valid[NUM_BANKS+1]),
      .m_err_cause(err_cause[(NUM_BANKS+1)*ERR_CAUSE_W+:ERR_CAUSE_W]),
      .m_err_addr(err_addr[(NUM_BANKS+1)*LINE_ADDR_W+:LINE_ADDR_W]),
      .m_err_causes(err_causes[(NUM_BANKS+1)*ERR_CAUSES+:ERR_CAUSES]),
      .m_err_count(err_count[(NUM_BANKS+1)*ERR_COUNT_W+:ERR_COUNT_W])
  );

  zl2_csr #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_csr (
      .pclk(pclk),
      .presetn(presetn),
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .m_sb_valid(sb_request_valid),
      .m_sb_write(sb_request_write),
      .m_sb_addr(sb_request_addr),
      .m_sb_wdata(sb_request_wdata),
      .s_sb_valid(sb_answer_valid),
      .s_sb_rdata(sb_answer_rdata),
      .cfg_ctrl(cfg_ctrl),
      .cfg_thresh(cfg_thresh),
      .cfg_rate_cap(cfg_rate_cap),
      .s_err_valid(err_valid),
      .s_err_cause(err_cause),
      .s_err_addr(err_addr),
      .s_err_causes(err_causes),
      .s_err_count(err_count),
      .m_pin_valid(pin_valid),
      .m_pin_unpin(pin_unpin),
      .m_pin_page(pin_page),
      .m_pin_bank(pin_bank),
      .s_pin_done_valid(pin_done_valid),
      .s_pin_done_ok(pin_done_ok),
      .s_pin_done_cause(pin_done_cause),
      .m_query_valid(query_valid),
      .m_query_page(query_page),
      .s_query_valid(query_answer_valid),
      .s_query_cpn(query_answer_cpn),
      .s_query_pin(query_answer_pin),
      .s_query_err(query_answer_err),
      .m_maint_valid(maint_valid),
      .m_maint_op(maint_op),
      .m_maint_setway(maint_setway),
      .m_maint_addr(maint_addr),
      .m_maint_set(maint_set),
      .m_maint_way(maint_way),
      .s_maint_done_valid(maint_done_valid),
      .s_maint_done_flags(maint_done_flags),
      .s_maint_done_cause(maint_done_cause),
      .mig_running(mig_running),
      .init_done(init_done_all_reg),
      .irq(irq)
  );

endmodule
