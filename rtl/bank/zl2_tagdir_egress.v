// Outgoing messages of the tag block. Snoops from the tracker and the
// eviction buffer take turns under one SNP credit per cluster, forwarded
// requests wait in the forward queue for a REQ credit of their destination
// bank, and read data leaves the read-data queue as BEATS_PER_LINE flits.
module zl2_tagdir_egress #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    snp_credit_valid,
    snp_credit_clusters,
    req_credit_valid,
    req_credit_banks,
    snoop_credit,
    trk_snoop_valid,
    trk_snoop_index,
    trk_snoop_core,
    trk_snoop_down,
    trk_snoop_addr,
    take_trk_snoop,
    ev_snoop_valid,
    ev_snoop_index,
    ev_snoop_core,
    ev_snoop_addr,
    take_ev_snoop,
    fwd_push_valid,
    fwd_push_ready,
    fwd_push_flit,
    home_push_valid,
    home_push_ready,
    home_push_flit,
    rsp_push_valid,
    rsp_push_ready,
    rsp_push_flit,
    fill_rsp_valid,
    fill_rsp_ready,
    fill_rsp_flit,
    dat_push_valid,
    dat_push_entry,
    dat_count,
    ev_dat_valid,
    ev_dat_ready,
    ev_dat_flit,
    m_req_valid,
    m_req_ready,
    m_req_flit,
    m_home_valid,
    m_home_ready,
    m_home_flit,
    m_snp_valid,
    m_snp_ready,
    m_snp_flit,
    m_rsp_valid,
    m_rsp_ready,
    m_rsp_flit,
    m_dat_valid,
    m_dat_ready,
    m_dat_flit
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam EV_W = 3;
  localparam DAT_DEPTH = 7;
  localparam DAT_COUNT_W = $clog2(DAT_DEPTH + 1);
  localparam DAT_ENTRY_W = CORE_W + TXN_W + LINE_ADDR_W + CPN_W + STATE_W + 1 + LINE_BITS;
  localparam SNOOP_KIND_BIT = 4;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  // Credit returns
  input [1:0] snp_credit_valid;
  input [2*CLUSTER_W-1:0] snp_credit_clusters;
  input [1:0] req_credit_valid;
  input [2*BANK_W-1:0] req_credit_banks;
  // Snoops from the tracker and the eviction buffer
  output [NUM_CLUSTERS-1:0] snoop_credit;
  input trk_snoop_valid;
  input [TRK_W-1:0] trk_snoop_index;
  input [CORE_W-1:0] trk_snoop_core;
  input trk_snoop_down;
  input [LINE_ADDR_W-1:0] trk_snoop_addr;
  output take_trk_snoop;
  input ev_snoop_valid;
  input [EV_W-1:0] ev_snoop_index;
  input [CORE_W-1:0] ev_snoop_core;
  input [LINE_ADDR_W-1:0] ev_snoop_addr;
  output take_ev_snoop;
  // Queue pushes
  input fwd_push_valid;
  output fwd_push_ready;
  input [CF_W-1:0] fwd_push_flit;
  input home_push_valid;
  output home_push_ready;
  input [CF_W-1:0] home_push_flit;
  input rsp_push_valid;
  output rsp_push_ready;
  input [CF_W-1:0] rsp_push_flit;
  input fill_rsp_valid;
  output fill_rsp_ready;
  input [CF_W-1:0] fill_rsp_flit;
  input dat_push_valid;
  input [DAT_ENTRY_W-1:0] dat_push_entry;
  output [DAT_COUNT_W-1:0] dat_count;
  input ev_dat_valid;
  output ev_dat_ready;
  input [DF_W-1:0] ev_dat_flit;
  // Injection
  output m_req_valid;
  input m_req_ready;
  output [CF_W-1:0] m_req_flit;
  output m_home_valid;
  input m_home_ready;
  output [CF_W-1:0] m_home_flit;
  output m_snp_valid;
  input m_snp_ready;
  output [CF_W-1:0] m_snp_flit;
  output m_rsp_valid;
  input m_rsp_ready;
  output [CF_W-1:0] m_rsp_flit;
  output m_dat_valid;
  input m_dat_ready;
  output [DF_W-1:0] m_dat_flit;

  wire [STOP_W-1:0] own_bank_wide = widen_bank(bank_id);
  wire [EP_W-1:0] own_ep = bank_ep(own_bank_wide);

  // Endpoint numbers back to cluster and bank. The helpers take whole fields
  // and use only some of their bits.
  // verilator lint_off UNUSEDSIGNAL
  function automatic [STOP_W-1:0] ep_cluster;
    input [EP_W-1:0] ep;
    reg [STOP_W-1:0] stop;
    begin
      stop = ep[EP_W-1:PORT_W];
      if (stop < HALF_STOP) begin
        ep_cluster = stop - 4'd1;
      end else begin
        ep_cluster = stop - 4'd2;
      end
    end
  endfunction

  function automatic [BANK_W-1:0] ep_bank;
    input [EP_W-1:0] ep;
    reg [STOP_W-1:0] cluster;
    reg [STOP_W:0] bank_wide;
    begin
      cluster = ep_cluster(ep);
      bank_wide = {cluster, ep[PORT_W-1:0] == PORT_BANK_ODD};
      ep_bank = bank_wide[BANK_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  wire [CLUSTER_W-1:0] snp_credit_cluster[0:1];
  wire [BANK_W-1:0] req_credit_bank[0:1];

  assign snp_credit_cluster[0] = snp_credit_clusters[0+:CLUSTER_W];
  assign snp_credit_cluster[1] = snp_credit_clusters[CLUSTER_W+:CLUSTER_W];
  assign req_credit_bank[0] = req_credit_banks[0+:BANK_W];
  assign req_credit_bank[1] = req_credit_banks[BANK_W+:BANK_W];

  // Snoop credits and issue

  reg [1:0] snoop_credit_reg[0:NUM_CLUSTERS-1];
  reg [NUM_CLUSTERS-1:0] snoop_credit;

  always @(*) begin : snoop_credit_flags
    integer k;
    for (k = 0; k < NUM_CLUSTERS; k = k + 1) begin
      snoop_credit[k] = snoop_credit_reg[k] != 2'd0;
    end
  end


  reg snoop_out_valid_reg;
  reg [CF_W-1:0] snoop_out_flit_reg;
  reg snoop_turn_reg;

  wire snoop_load = !snoop_out_valid_reg || m_snp_ready;
  assign take_trk_snoop = snoop_load && trk_snoop_valid && (!ev_snoop_valid || !snoop_turn_reg);
  assign take_ev_snoop = snoop_load && ev_snoop_valid && !take_trk_snoop;
  wire [CORE_W-1:0] snoop_core = take_trk_snoop ? trk_snoop_core : ev_snoop_core;
  wire [STOP_W-1:0] snoop_cluster = {{(STOP_W - CORE_W + 1) {1'b0}}, snoop_core[CORE_W-1:1]};
  wire [TXN_W-1:0] snoop_txn = take_trk_snoop ? {{(TXN_W - TRK_W) {1'b0}}, trk_snoop_index}
      : {{(TXN_W - SNOOP_KIND_BIT - 1) {1'b0}}, 1'b1, {(SNOOP_KIND_BIT - EV_W) {1'b0}},
         ev_snoop_index};
  wire [OP_W-1:0] snoop_op = (take_trk_snoop && trk_snoop_down) ? OP_SNP_DOWN : OP_SNP_INV;
  wire [LINE_ADDR_W-1:0] snoop_addr = take_trk_snoop ? trk_snoop_addr : ev_snoop_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_out_valid_reg <= 1'b0;
      snoop_turn_reg <= 1'b0;
    end else if (snoop_load) begin
      snoop_out_valid_reg <= take_trk_snoop || take_ev_snoop;
      if (take_trk_snoop || take_ev_snoop) begin
        snoop_turn_reg <= take_trk_snoop;
      end
    end
    if (snoop_load) begin
      snoop_out_flit_reg <= {
        LANE_SNP,
        agent_ep(snoop_cluster),
        own_ep,
        snoop_op,
        snoop_core,
        snoop_txn,
        snoop_addr,
        {CPN_W{1'b0}},
        {CTRL_AUX_W{1'b0}}
      };
    end
  end

  assign m_snp_valid = snoop_out_valid_reg;
  assign m_snp_flit = snoop_out_flit_reg;

  always @(posedge clk) begin : snoop_credits
    integer k;
    for (k = 0; k < NUM_CLUSTERS; k = k + 1) begin
      if (!rst_n) begin
        snoop_credit_reg[k] <= CREDITS_SNOOP[1:0];
      end else begin
        snoop_credit_reg[k] <= snoop_credit_reg[k]
            + {1'b0, snp_credit_valid[0] && snp_credit_cluster[0] == k[CLUSTER_W-1:0]}
            + {1'b0, snp_credit_valid[1] && snp_credit_cluster[1] == k[CLUSTER_W-1:0]}
            - {1'b0, (take_trk_snoop || take_ev_snoop) && snoop_core[CORE_W-1:1] == k[CORE_W-2:0]};
      end
    end
  end

  // Forward queue, one REQ credit per destination bank
  wire fwd_head_valid;
  wire [CF_W-1:0] fwd_head_flit;
  wire [BANK_W-1:0] fwd_head_bank = ep_bank(fwd_head_flit[CF_DST_LSB+:EP_W]);
  reg [1:0] req_credit_reg[0:NUM_BANKS-1];
  wire fwd_send = fwd_head_valid && req_credit_reg[fwd_head_bank] != 2'd0;

  zl2_fifo #(
      .WIDTH(CF_W),
      .DEPTH(FORWARD_ENTRIES)
  ) u_forward (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fwd_push_valid),
      .s_ready(fwd_push_ready),
      .s_data(fwd_push_flit),
      .m_valid(fwd_head_valid),
      .m_ready(fwd_send && m_req_ready),
      .m_data(fwd_head_flit),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign m_req_valid = fwd_send;
  assign m_req_flit = fwd_head_flit;

  always @(posedge clk) begin : request_credits
    integer k;
    for (k = 0; k < NUM_BANKS; k = k + 1) begin
      if (!rst_n) begin
        req_credit_reg[k] <= CREDITS_BANK_BANK[1:0];
      end else begin
        req_credit_reg[k] <= req_credit_reg[k]
            + {1'b0, req_credit_valid[0] && req_credit_bank[0] == k[BANK_W-1:0]}
            + {1'b0, req_credit_valid[1] && req_credit_bank[1] == k[BANK_W-1:0]}
            - {1'b0, fwd_send && m_req_ready && fwd_head_bank == k[BANK_W-1:0]};
      end
    end
  end

  // Home queue. MISS and MERGE for pages homed here bypass the ring and its
  // single bank-to-bank credit, and go to the own MSHR. A request leaves its
  // slot when it enters this queue, and is answered with RETRY when it is full.
  zl2_fifo #(
      .WIDTH(CF_W),
      .DEPTH(FORWARD_ENTRIES)
  ) u_home (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(home_push_valid),
      .s_ready(home_push_ready),
      .s_data(home_push_flit),
      .m_valid(m_home_valid),
      .m_ready(m_home_ready),
      .m_data(m_home_flit),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Response queue
  wire rsp_head_valid;
  wire rsp_head_ready;
  wire [CF_W-1:0] rsp_head_flit;

  zl2_fifo #(
      .WIDTH(CF_W),
      .DEPTH(4)
  ) u_response (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(rsp_push_valid),
      .s_ready(rsp_push_ready),
      .s_data(rsp_push_flit),
      .m_valid(rsp_head_valid),
      .m_ready(rsp_head_ready),
      .m_data(rsp_head_flit),
      // verilator lint_off PINCONNECTEMPTY
      .count()
      // verilator lint_on PINCONNECTEMPTY
  );

  zl2_bank_arb #(
      .N(2),
      .WIDTH(CF_W)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid({fill_rsp_valid, rsp_head_valid}),
      .s_ready({fill_rsp_ready, rsp_head_ready}),
      .s_data({fill_rsp_flit, rsp_head_flit}),
      .m_valid(m_rsp_valid),
      .m_ready(m_rsp_ready),
      .m_data(m_rsp_flit)
  );

  // Read data queue, whole lines sent as BEATS_PER_LINE flits
  wire dat_head_valid;
  wire dat_head_pop;
  wire [DAT_ENTRY_W-1:0] dat_head;
  reg dat_beat_reg;

  zl2_fifo #(
      .WIDTH(DAT_ENTRY_W),
      .DEPTH(DAT_DEPTH)
  ) u_read_data (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(dat_push_valid),
      // The read data queue is pushed only under a reservation made at the pick
      // verilator lint_off PINCONNECTEMPTY
      .s_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .s_data(dat_push_entry),
      .m_valid(dat_head_valid),
      .m_ready(dat_head_pop),
      .m_data(dat_head),
      .count(dat_count)
  );

  wire [LINE_BITS-1:0] dat_line = dat_head[LINE_BITS-1:0];
  wire dat_err = dat_head[LINE_BITS];
  wire [STATE_W-1:0] dat_state = dat_head[LINE_BITS+1+:STATE_W];
  wire [CPN_W-1:0] dat_cpn = dat_head[LINE_BITS+1+STATE_W+:CPN_W];
  wire [LINE_ADDR_W-1:0] dat_addr = dat_head[LINE_BITS+1+STATE_W+CPN_W+:LINE_ADDR_W];
  wire [TXN_W-1:0] dat_head_txn = dat_head[LINE_BITS+1+STATE_W+CPN_W+LINE_ADDR_W+:TXN_W];
  wire [CORE_W-1:0] dat_head_core = dat_head[LINE_BITS+1+STATE_W+CPN_W+LINE_ADDR_W+TXN_W+:CORE_W];
  wire [STOP_W-1:0] dat_cluster = {{(STOP_W - CORE_W + 1) {1'b0}}, dat_head_core[CORE_W-1:1]};
  wire [DATA_AUX_W-1:0] dat_aux = {{(DATA_AUX_W - 3) {1'b0}}, dat_err, dat_state};
  wire dat_last = (BEATS_PER_LINE == 1) || dat_beat_reg;
  wire [RING_DATA_W-1:0] dat_payload_out = dat_beat_reg ? dat_line[LINE_BITS-1-:RING_DATA_W]
      : dat_line[RING_DATA_W-1:0];
  wire [DF_W-1:0] rd_data_flit = {
    LANE_DAT,
    agent_ep(dat_cluster),
    own_ep,
    OP_RD_DATA,
    dat_head_core,
    dat_head_txn,
    dat_addr,
    dat_cpn,
    dat_beat_reg,
    dat_aux,
    dat_payload_out
  };
  wire rd_data_ready;

  assign dat_head_pop = dat_head_valid && rd_data_ready && dat_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_beat_reg <= 1'b0;
    end else if (dat_head_valid && rd_data_ready) begin
      dat_beat_reg <= !dat_last;
    end
  end

  zl2_bank_arb #(
      .N(2),
      .WIDTH(DF_W)
  ) u_dat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid({ev_dat_valid, dat_head_valid}),
      .s_ready({ev_dat_ready, rd_data_ready}),
      .s_data({ev_dat_flit, rd_data_flit}),
      .m_valid(m_dat_valid),
      .m_ready(m_dat_ready),
      .m_data(m_dat_flit)
  );

endmodule
