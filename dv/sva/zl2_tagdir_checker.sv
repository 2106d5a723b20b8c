// Assertions for zl2_tagdir
module zl2_tagdir_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter BANK_ID = 0,
    parameter SLOT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic slot_take,
    input logic trk_op_take,
    input logic fill_op_take,
    input logic [SLOT_W-1:0] slot_index,
    input logic res_slot_valid,
    input logic [SLOT_W-1:0] res_slot_index,
    input logic rsp_push_valid,
    input logic rsp_push_ready,
    input logic fwd_push_valid,
    input logic fwd_push_ready,
    input logic dat_push_valid,
    input logic [3:0] dat_count,
    input logic ev_alloc_valid,
    input logic [2:0] ev_alloc_index,
    input logic [EVICT_ENTRIES-1:0] ev_busy,
    input logic ev_alloc_poison,
    input logic ev_alloc_addr_valid,
    input logic ev_poison_valid,
    input logic ev_poison_ready,
    input logic [LINE_ADDR_W-1:0] ev_poison_addr,
    input logic trk_cmd_valid,
    input logic [3:0] trk_cmd_index,
    input logic [3:0] trk_cmd_state,
    input logic [TRACKER_ENTRIES-1:0] trk_busy,
    input logic [TRACKER_ENTRIES-1:0] trk_reserved,
    input logic eop_valid,
    input logic eop_ready,
    input logic eop_rsp_valid,
    input logic quarantined,
    input logic tag_wr_valid,
    input logic wbuf_write_placed,
    input logic m_snp_valid,
    input logic m_snp_ready,
    input logic [CF_W-1:0] m_snp_flit,
    input logic m_req_valid,
    input logic m_req_ready,
    input logic [CF_W-1:0] m_req_flit,
    input logic m_home_valid,
    input logic m_home_ready,
    input logic [CF_W-1:0] m_home_flit,
    input logic m_acc_valid,
    input logic res_slot_free,
    input logic m_rsp_valid,
    input logic m_rsp_ready,
    input logic [CF_W-1:0] m_rsp_flit,
    input logic m_dat_valid,
    input logic m_dat_ready,
    input logic [DF_W-1:0] m_dat_flit,
    input logic lk_valid,
    input logic lk_rsp_valid,
    input logic rd_rsp_valid,
    input logic rd_valid,
    input logic wr_valid,
    input logic [SET_W-1:0] rd_set,
    input logic [SET_W-1:0] wr_set,
    input logic le_rd_valid,
    input logic le_wr_valid,
    input logic [SET_W-1:0] le_rd_set,
    input logic [SET_W-1:0] le_wr_set,
    input logic le_wbuf_write_placed,
    input logic le_tag_wr_staged,
    input logic tag_rd_valid,
    input logic [SET_W-1:0] tag_rd_set,
    input logic tag_le_rd_valid,
    input logic [SET_W-1:0] tag_le_rd_set,
    input logic d_tag_wr_valid,
    input logic [SET_W-1:0] d_tag_wr_set,
    input logic le_tag_wr_valid,
    input logic [SET_W-1:0] le_tag_wr_set,
    input logic demand_fill_victim,
    input logic [WAYS-1:0] lane_e_held,
    input logic [WAY_W-1:0] demand_victim_way,
    input logic [3:0] le_ev_count,
    input logic le_err_valid,
    input logic le_err_take,
    input logic [LINE_ADDR_W-1:0] le_err_addr,
    input logic replay_answer,
    input logic lane_e_answer,
    input logic demand_held_by_e,
    input logic le_b_valid,
    input logic fix_backlog_push,
    input logic fix_backlog_full
);

  `include "zl2_defs.vh"

  localparam DAT_DEPTH = 7;

  // One operation enters the pipeline per cycle
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({slot_take, trk_op_take, fill_op_take}));

  // A slot request comes back from the decide stage two cycles after its pick
  a_slot_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_slot_valid |-> $past(slot_take, 2) && $past(slot_index, 2) == res_slot_index);

  a_slot_result_for_every_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_take |-> ##2 res_slot_valid);

  // Queues are only pushed with room, the read data queue by reservation
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push_valid |-> rsp_push_ready);

  a_fwd_room :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_push_valid |-> fwd_push_ready);

  a_dat_room :
  assert property (@(posedge clk) disable iff (!rst_n) dat_push_valid |-> dat_count < DAT_DEPTH);

  // Entries are allocated only when free
  a_evict_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_alloc_valid |-> !ev_busy[ev_alloc_index]);

  // A poisoned line is reported by its OS address, which must come with it
  a_poison_with_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_alloc_valid && ev_alloc_poison |-> ev_alloc_addr_valid);

  a_poison_report_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_poison_valid && !ev_poison_ready |=> ev_poison_valid && $stable(ev_poison_addr));

  a_tracker_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_cmd_valid && trk_cmd_state == 4'd1
      |-> !trk_busy[trk_cmd_index] || trk_reserved[trk_cmd_index]);

  // A tracker reservation takes a free entry
  a_tracker_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_cmd_valid && trk_cmd_state == 4'd9 |-> !trk_busy[trk_cmd_index]);

  // The engine's ready drops only when it takes an operation
  a_engine_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) eop_ready && !eop_valid |=> eop_ready);

  // The tag write buffer always has room for the decide stage
  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_wr_valid |-> wbuf_write_placed);

  a_wbuf_room_lane_e :
  assert property (@(posedge clk) disable iff (!rst_n) le_tag_wr_staged |-> le_wbuf_write_placed);

  // Data array rule: the lanes' reads and writes of one cycle use four
  // different sub-banks
  logic [3:0] data_valid;
  logic [1:0] data_sub[4];
  logic data_clash;

  always_comb begin
    data_valid = {le_wr_valid, le_rd_valid, wr_valid, rd_valid};
    data_sub[0] = rd_set[1:0];
    data_sub[1] = wr_set[1:0];
    data_sub[2] = le_rd_set[1:0];
    data_sub[3] = le_wr_set[1:0];
    data_clash = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        if (data_valid[i] && data_valid[j] && data_sub[i] == data_sub[j]) begin
          data_clash = 1'b1;
        end
      end
    end
  end

  a_data_subbanks :
  assert property (@(posedge clk) disable iff (!rst_n) !data_clash);

  // Tag reads of the two lanes fall in different sub-banks
  a_tag_read_subbanks :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_rd_valid && tag_le_rd_valid |-> tag_rd_set[1:0] != tag_le_rd_set[1:0]);

  // Same-set rule: the lanes never write one set in one cycle, and a demand
  // fill never takes a way that lane E holds
  a_lanes_other_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_tag_wr_valid && le_tag_wr_valid |-> d_tag_wr_set != le_tag_wr_set);

  a_fill_victim_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      demand_fill_victim |-> !lane_e_held[demand_victim_way]);

  // Lane E quota and its error events, which wait until the port takes them
  a_lane_e_ev_quota :
  assert property (@(posedge clk) disable iff (!rst_n) le_ev_count <= LANE_E_EV_QUOTA);

  // The engine port answers one lane per cycle
  a_one_engine_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_answer && lane_e_answer));

  // A clean line found uncorrectable always finds room for its repair pass
  a_fix_backlog_room :
  assert property (@(posedge clk) disable iff (!rst_n) fix_backlog_push |-> !fix_backlog_full);

  // Demand waits at most one cycle for a lane-E write at B
  a_demand_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n) demand_held_by_e |=> !le_b_valid);

  a_lane_e_error_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      le_err_valid && !le_err_take |=> le_err_valid && $stable(le_err_addr));

  // The remap answer that C relies on arrives two cycles later, and the data
  // answer that F relies on three cycles later
  a_remap_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> ##2 lk_rsp_valid);

  a_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> ##3 rd_rsp_valid);

  // A quarantined set stays quarantined until reset
  a_quarantine_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) $past(quarantined) |-> quarantined);

  // Outputs hold until taken
  a_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid && !m_snp_ready |=> m_snp_valid && $stable(m_snp_flit));

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(m_req_flit));

  a_home_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_home_valid && !m_home_ready |=> m_home_valid && $stable(m_home_flit));

  // The home queue carries only MISS and MERGE for this bank
  a_home_to_self :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_home_valid |-> m_home_flit[CF_DST_LSB+:EP_W] == bank_ep(BANK_ID[STOP_W-1:0])
      && (m_home_flit[CF_OP_LSB+:OP_W] == OP_MISS || m_home_flit[CF_OP_LSB+:OP_W] == OP_MERGE));

  // An access event belongs to a slot request that leaves the pipeline
  a_access_frees_slot :
  assert property (@(posedge clk) disable iff (!rst_n) m_acc_valid |-> res_slot_free);

  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid && !m_rsp_ready |=> m_rsp_valid && $stable(m_rsp_flit));

  a_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_valid && !m_dat_ready |=> m_dat_valid && $stable(m_dat_flit));

endmodule

bind zl2_tagdir zl2_tagdir_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES),
    .BANK_ID(BANK_ID),
    .SLOT_W(SLOT_W)
) u_tagdir_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot_take(slot_take),
    .trk_op_take(trk_op_take),
    .fill_op_take(fill_op_take),
    .slot_index(slot_index),
    .res_slot_valid(res_slot_valid),
    .res_slot_index(res_slot_index),
    .rsp_push_valid(rsp_push_valid),
    .rsp_push_ready(rsp_push_ready),
    .fwd_push_valid(fwd_push_valid),
    .fwd_push_ready(fwd_push_ready),
    .dat_push_valid(dat_push_valid),
    .dat_count(dat_count),
    .ev_alloc_valid(ev_alloc_valid),
    .ev_alloc_index(ev_alloc_index),
    .ev_busy(ev_busy),
    .ev_alloc_poison(ev_alloc_poison),
    .ev_alloc_addr_valid(ev_alloc_addr_valid),
    .ev_poison_valid(ev_poison_valid),
    .ev_poison_ready(ev_poison_ready),
    .ev_poison_addr(ev_poison_addr),
    .trk_cmd_valid(trk_cmd_valid),
    .trk_cmd_index(trk_cmd_index),
    .trk_cmd_state(trk_cmd_state),
    .trk_busy(trk_busy),
    .trk_reserved(trk_reserved),
    .eop_valid(eop_valid),
    .eop_ready(eop_ready),
    .eop_rsp_valid(eop_rsp_valid),
    .quarantined(quarantined),
    .tag_wr_valid(tag_wr_valid),
    .wbuf_write_placed((|u_array.wr_hit) || u_array.wr_placed),
    .m_snp_valid(m_snp_valid),
    .m_snp_ready(m_snp_ready),
    .m_snp_flit(m_snp_flit),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_flit(m_req_flit),
    .m_home_valid(m_home_valid),
    .m_home_ready(m_home_ready),
    .m_home_flit(m_home_flit),
    .m_acc_valid(m_acc_valid),
    .res_slot_free(res_slot_valid && res_slot_action == 3'd0),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_flit(m_rsp_flit),
    .m_dat_valid(m_dat_valid),
    .m_dat_ready(m_dat_ready),
    .m_dat_flit(m_dat_flit),
    .lk_valid(lk_valid),
    .lk_rsp_valid(lk_rsp_valid),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_valid(rd_valid),
    .wr_valid(wr_valid),
    .rd_set(rd_set),
    .wr_set(wr_set),
    .le_rd_valid(le_rd_valid),
    .le_wr_valid(le_wr_valid),
    .le_rd_set(le_rd_set),
    .le_wr_set(le_wr_set),
    .le_wbuf_write_placed((|u_array.le_wr_hit) || u_array.le_wr_placed),
    .le_tag_wr_staged(tag_le_wr_valid),
    .tag_rd_valid(tag_rd_valid),
    .tag_rd_set(tag_rd_set),
    .tag_le_rd_valid(tag_le_rd_valid),
    .tag_le_rd_set(tag_le_rd_set),
    .d_tag_wr_valid(tag_wr_valid),
    .d_tag_wr_set(tag_wr_set),
    .le_tag_wr_valid(tag_le_wr_valid),
    .le_tag_wr_set(tag_le_wr_set),
    .demand_fill_victim(u_pipe.ev_alloc_valid && !u_pipe.le_ev_valid && u_pipe.c_kind_reg == 3'd1),
    .lane_e_held(u_pipe.eng_held_ways),
    .demand_victim_way(u_pipe.victim_way),
    .le_ev_count(4'(u_pipe.u_engine.u_lane.ev_count)),
    .le_err_valid(u_pipe.le_err_valid),
    .le_err_take(u_pipe.le_err_take),
    .le_err_addr(u_pipe.le_err_addr),
    .replay_answer(u_pipe.u_engine.r_f_valid_reg),
    .lane_e_answer(u_pipe.u_engine.f_valid_reg),
    .demand_held_by_e(u_pipe.u_sched.demand_held_by_e),
    .le_b_valid(u_pipe.le_b_valid),
    .fix_backlog_push(u_pipe.u_engine.backlog_push),
    .fix_backlog_full(u_pipe.u_engine.backlog_valid_reg[3] && !u_pipe.u_engine.head_from_backlog)
);
