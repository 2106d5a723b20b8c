// Assertions for zl2_agent
module zl2_agent_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    cluster_id,
    init_done,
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
    s_wdat_valid,
    s_wdat_ready,
    s_wdat_core,
    s_wdat_kind,
    s_wdat_id,
    s_wdat_last,
    s_hint_valid,
    s_hint_ready,
    m_ring_req_valid,
    m_ring_req_ready,
    m_ring_req_flit,
    m_ring_rsp_valid,
    m_ring_rsp_ready,
    m_ring_rsp_flit,
    m_ring_dat_valid,
    m_ring_dat_ready,
    m_ring_dat_flit,
    m_ring_mig_valid,
    m_ring_mig_ready,
    m_ring_mig_flit,
    s_ring_ctrl_valid,
    s_ring_ctrl_flit,
    s_ring_data_valid,
    s_ring_data_flit,
    protocol_unexpected,
    storage_overflow
);

  `include "zl2_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CLUSTER_W-1:0] cluster_id;
  input logic init_done;
  input logic s_req_valid;
  input logic s_req_ready;
  input logic s_req_core;
  input logic [1:0] s_req_op;
  input logic [3:0] s_req_id;
  input logic [PA_W-1:0] s_req_addr;
  input logic m_rsp_valid;
  input logic m_rsp_ready;
  input logic m_rsp_core;
  input logic [3:0] m_rsp_id;
  input logic [1:0] m_rsp_op;
  input logic m_rsp_err;
  input logic m_rdat_valid;
  input logic m_rdat_ready;
  input logic m_rdat_core;
  input logic [3:0] m_rdat_id;
  input logic [STATE_W-1:0] m_rdat_state;
  input logic m_rdat_beat;
  input logic m_rdat_last;
  input logic m_rdat_err;
  input logic [255:0] m_rdat_data;
  input logic m_snp_valid;
  input logic m_snp_ready;
  input logic m_snp_core;
  input logic m_snp_op;
  input logic [7:0] m_snp_id;
  input logic [PA_W-1:0] m_snp_addr;
  input logic s_srsp_valid;
  input logic s_srsp_ready;
  input logic s_wdat_valid;
  input logic s_wdat_ready;
  input logic s_wdat_core;
  input logic s_wdat_kind;
  input logic [7:0] s_wdat_id;
  input logic s_wdat_last;
  input logic s_hint_valid;
  input logic s_hint_ready;
  input logic m_ring_req_valid;
  input logic m_ring_req_ready;
  input logic [CF_W-1:0] m_ring_req_flit;
  input logic m_ring_rsp_valid;
  input logic m_ring_rsp_ready;
  input logic [CF_W-1:0] m_ring_rsp_flit;
  input logic m_ring_dat_valid;
  input logic m_ring_dat_ready;
  input logic [DF_W-1:0] m_ring_dat_flit;
  input logic m_ring_mig_valid;
  input logic m_ring_mig_ready;
  input logic [DF_W-1:0] m_ring_mig_flit;
  input logic [1:0] s_ring_ctrl_valid;
  input logic [2*CF_W-1:0] s_ring_ctrl_flit;
  input logic [1:0] s_ring_data_valid;
  input logic [2*DF_W-1:0] s_ring_data_flit;
  input logic protocol_unexpected;
  input logic storage_overflow;

  logic [EP_W-1:0] agent_endpoint;

  assign agent_endpoint = agent_ep(widen_cluster(cluster_id));

  // The cluster number is a tie-off
  a_cluster_id_static :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(cluster_id) && $stable(cluster_id));

  // Nothing is taken in reset or before the banks have swept
  a_req_ready_init :
  assert property (@(posedge clk) !init_done || !rst_n |-> !s_req_ready);

  a_srsp_ready_init :
  assert property (@(posedge clk) !init_done || !rst_n |-> !s_srsp_ready);

  a_wdat_ready_init :
  assert property (@(posedge clk) !init_done || !rst_n |-> !s_wdat_ready);

  a_hint_ready_init :
  assert property (@(posedge clk) !init_done || !rst_n |-> !s_hint_ready);

  // Cluster-side outputs hold until taken
  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid && !m_rsp_ready |=> m_rsp_valid &&
      $stable(
      {m_rsp_core, m_rsp_id, m_rsp_op, m_rsp_err}
  ));

  a_rdat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rdat_valid && !m_rdat_ready |=> m_rdat_valid && $stable(
      {m_rdat_core, m_rdat_id, m_rdat_state, m_rdat_beat, m_rdat_last, m_rdat_err, m_rdat_data}
  ));

  a_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid && !m_snp_ready |=> m_snp_valid &&
      $stable(
      {m_snp_core, m_snp_op, m_snp_id, m_snp_addr}
  ));

  // A line that failed may come back in I with the error flag
  a_rdat_state_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rdat_valid && !m_rdat_err |-> m_rdat_state != STATE_I);

  // Ring-side outputs hold until taken
  a_ring_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ring_req_valid && !m_ring_req_ready |=> m_ring_req_valid && $stable(
      m_ring_req_flit
  ));

  a_ring_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ring_rsp_valid && !m_ring_rsp_ready |=> m_ring_rsp_valid && $stable(
      m_ring_rsp_flit
  ));

  a_ring_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ring_dat_valid && !m_ring_dat_ready |=> m_ring_dat_valid && $stable(
      m_ring_dat_flit
  ));

  a_ring_mig_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ring_mig_valid && !m_ring_mig_ready |=> m_ring_mig_valid && $stable(
      m_ring_mig_flit
  ));

  // Injected flits name this agent and their own lane
  a_req_flit_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_ring_req_valid |->
      m_ring_req_flit[CF_SRC_LSB+:EP_W] == agent_endpoint &&
      m_ring_req_flit[CF_LANE_LSB+:CTRL_LANE_W] == LANE_REQ);

  a_rsp_flit_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_ring_rsp_valid |->
      m_ring_rsp_flit[CF_SRC_LSB+:EP_W] == agent_endpoint &&
      m_ring_rsp_flit[CF_LANE_LSB+:CTRL_LANE_W] == LANE_RSP);

  a_dat_flit_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_ring_dat_valid |->
      m_ring_dat_flit[RING_DATA_W+DH_SRC_LSB+:EP_W] == agent_endpoint &&
      m_ring_dat_flit[RING_DATA_W+DH_LANE_LSB] == LANE_DAT);

  a_mig_flit_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_ring_mig_valid |->
      m_ring_mig_flit[RING_DATA_W+DH_SRC_LSB+:EP_W] == agent_endpoint &&
      m_ring_mig_flit[RING_DATA_W+DH_LANE_LSB] == LANE_MIG);

  // Ejected flits are ours
  genvar port;
  generate
    for (port = 0; port < 2; port++) begin : g_eject
      a_ctrl_dst :
      assert property (@(posedge clk) disable iff (!rst_n) s_ring_ctrl_valid[port] |->
          s_ring_ctrl_flit[port*CF_W+CF_DST_LSB+:EP_W] == agent_endpoint);

      a_data_dst :
      assert property (@(posedge clk) disable iff (!rst_n) s_ring_data_valid[port] |->
          s_ring_data_flit[port*DF_W+RING_DATA_W+DH_DST_LSB+:EP_W] == agent_endpoint);
    end
  endgenerate

  // Every answer matches an outstanding request, snoop or lookup. A testbench
  // sets stray_expected while it sends a stray answer on purpose, so the
  // violation is counted instead of stopping the simulation.
  logic stray_expected;
  int unsigned stray_count;

  initial begin
    stray_expected = 1'b0;
    stray_count = 0;
  end

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !protocol_unexpected)
  else begin
    stray_count++;
    if (!stray_expected) $error("zl2_agent: answer matches nothing outstanding");
  end

  // Credits, snoop slots and buffers never overflow
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !storage_overflow);

  // The two wdat beats of a line are adjacent on the channel
  logic wdat_open_reg;
  logic [9:0] wdat_owner_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdat_open_reg <= 1'b0;
    end else if (s_wdat_valid && s_wdat_ready) begin
      wdat_open_reg  <= !s_wdat_last;
      wdat_owner_reg <= {s_wdat_core, s_wdat_kind, s_wdat_id};
    end
  end

  a_wdat_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) s_wdat_valid && s_wdat_ready |->
      (wdat_open_reg ? (s_wdat_last && {s_wdat_core, s_wdat_kind, s_wdat_id} == wdat_owner_reg) :
      !s_wdat_last));

endmodule

bind zl2_agent zl2_agent_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_agent_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cluster_id(cluster_id),
    .init_done(init_done),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_core(s_req_core),
    .s_req_op(s_req_op),
    .s_req_id(s_req_id),
    .s_req_addr(s_req_addr),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_core(m_rsp_core),
    .m_rsp_id(m_rsp_id),
    .m_rsp_op(m_rsp_op),
    .m_rsp_err(m_rsp_err),
    .m_rdat_valid(m_rdat_valid),
    .m_rdat_ready(m_rdat_ready),
    .m_rdat_core(m_rdat_core),
    .m_rdat_id(m_rdat_id),
    .m_rdat_state(m_rdat_state),
    .m_rdat_beat(m_rdat_beat),
    .m_rdat_last(m_rdat_last),
    .m_rdat_err(m_rdat_err),
    .m_rdat_data(m_rdat_data),
    .m_snp_valid(m_snp_valid),
    .m_snp_ready(m_snp_ready),
    .m_snp_core(m_snp_core),
    .m_snp_op(m_snp_op),
    .m_snp_id(m_snp_id),
    .m_snp_addr(m_snp_addr),
    .s_srsp_valid(s_srsp_valid),
    .s_srsp_ready(s_srsp_ready),
    .s_wdat_valid(s_wdat_valid),
    .s_wdat_ready(s_wdat_ready),
    .s_wdat_core(s_wdat_core),
    .s_wdat_kind(s_wdat_kind),
    .s_wdat_id(s_wdat_id),
    .s_wdat_last(s_wdat_last),
    .s_hint_valid(s_hint_valid),
    .s_hint_ready(s_hint_ready),
    .m_ring_req_valid(m_ring_req_valid),
    .m_ring_req_ready(m_ring_req_ready),
    .m_ring_req_flit(m_ring_req_flit),
    .m_ring_rsp_valid(m_ring_rsp_valid),
    .m_ring_rsp_ready(m_ring_rsp_ready),
    .m_ring_rsp_flit(m_ring_rsp_flit),
    .m_ring_dat_valid(m_ring_dat_valid),
    .m_ring_dat_ready(m_ring_dat_ready),
    .m_ring_dat_flit(m_ring_dat_flit),
    .m_ring_mig_valid(m_ring_mig_valid),
    .m_ring_mig_ready(m_ring_mig_ready),
    .m_ring_mig_flit(m_ring_mig_flit),
    .s_ring_ctrl_valid(s_ring_ctrl_valid),
    .s_ring_ctrl_flit(s_ring_ctrl_flit),
    .s_ring_data_valid(s_ring_data_valid),
    .s_ring_data_flit(s_ring_data_flit),
    .protocol_unexpected(protocol_unexpected),
    .storage_overflow(storage_overflow)
);

// Remap caches: a cache is written only in a yield cycle, when no request is
// taken, and a map update, which writes both caches, comes alone
module zl2_agent_remap_checker (
    input logic clk,
    input logic rst_n,
    input logic yield,
    input logic install_valid,
    input logic update_valid
);

  a_update_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> yield && !install_valid);

  a_install_in_yield :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid |-> yield);

endmodule

bind zl2_agent zl2_agent_remap_checker u_remap_checker (
    .clk(clk),
    .rst_n(rst_n),
    .yield(yield_reg),
    .install_valid(install_valid),
    .update_valid(update_valid)
);

// Hint register: a held hint keeps its page until it probes, and it probes
// only in a yield cycle
module zl2_agent_hint_checker #(
    parameter WIDTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic s_hint_valid,
    input logic s_hint_ready,
    input logic yield_reg,
    input logic hint_valid_reg,
    input logic hint_take,
    input logic [WIDTH-1:0] hint_word
);

  a_hint_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hint_valid_reg && !hint_take |=> hint_valid_reg && $stable(
      hint_word
  ));

  a_hint_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hint_valid && s_hint_ready |=> hint_valid_reg);

  a_hint_yield :
  assert property (@(posedge clk) disable iff (!rst_n) hint_take |-> yield_reg);

endmodule

bind zl2_agent zl2_agent_hint_checker #(
    .WIDTH(PAGE_W + 1)
) u_hint_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_hint_valid(s_hint_valid),
    .s_hint_ready(s_hint_ready),
    .yield_reg(yield_reg),
    .hint_valid_reg(hint_valid_reg),
    .hint_take(hint_take),
    .hint_word({hint_core_reg, hint_page_reg})
);
