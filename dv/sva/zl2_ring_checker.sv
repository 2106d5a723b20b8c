// Ring stop checkers, bound to every zl2_ring

module zl2_ring_offer_checker #(
    parameter int FLIT_W = 118,
    parameter int DST_LSB = 0,
    parameter int SRC_LSB = 0,
    parameter int LANE_LSB = 0,
    parameter int LANE_W = 2,
    parameter int STOP_W = 4,
    parameter int PORT_W = 2,
    parameter int NUM_STOPS = 10,
    parameter int ENDPOINT = 0,
    parameter logic [1:0] LANE_CODE = 2'd0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [STOP_W-1:0] stop_id,
    input logic              valid,
    input logic              ready,
    input logic [FLIT_W-1:0] flit
);

  wire [STOP_W-1:0] src_stop = flit[SRC_LSB+PORT_W+:STOP_W];
  wire [PORT_W-1:0] src_port = flit[SRC_LSB+:PORT_W];
  wire [STOP_W-1:0] dst_stop = flit[DST_LSB+PORT_W+:STOP_W];
  wire [PORT_W-1:0] dst_port = flit[DST_LSB+:PORT_W];
  wire [LANE_W-1:0] lane = flit[LANE_LSB+:LANE_W];

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ready);

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(flit));

  a_offer_lane :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> lane == LANE_CODE[LANE_W-1:0]);

  a_offer_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> src_stop == stop_id && src_port == ENDPOINT);

  a_offer_destination :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> dst_stop < NUM_STOPS && dst_port < 3);

endmodule

module zl2_ring_direction_checker #(
    parameter int FLIT_W = 118,
    parameter int DST_LSB = 0,
    parameter int SRC_LSB = 0,
    parameter int STOP_W = 4,
    parameter int PORT_W = 2,
    parameter int NUM_STOPS = 10,
    parameter int DIRECTION = 0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [       STOP_W-1:0] stop_id,
    input  logic [FLIT_W+STOP_W+1:0] in_slot,
    input  logic [FLIT_W+STOP_W+1:0] out_slot,
    input  logic                     taken,
    input  logic [       FLIT_W-1:0] taken_flit,
    input  logic                     pending,
    input  logic [              5:0] m_valid,
    input  logic [     6*FLIT_W-1:0] m_flit,
    output logic                     in_here,
    output logic [       PORT_W-1:0] in_port
);

  localparam int SLOT_W = FLIT_W + STOP_W + 2;
  localparam int EP_W = STOP_W + PORT_W;

  function automatic int cw_distance(input int from_stop, input int to_stop);
    return (to_stop >= from_stop) ? to_stop - from_stop : to_stop + NUM_STOPS - from_stop;
  endfunction

  function automatic logic [STOP_W-1:0] stop_of(input logic [EP_W-1:0] endpoint);
    return endpoint[PORT_W+:STOP_W];
  endfunction

  function automatic logic [PORT_W-1:0] port_of(input logic [EP_W-1:0] endpoint);
    return endpoint[PORT_W-1:0];
  endfunction

  wire in_valid = in_slot[SLOT_W-1];
  wire in_reserved = in_slot[SLOT_W-2];
  wire [STOP_W-1:0] in_reserver = in_slot[FLIT_W+:STOP_W];
  wire [FLIT_W-1:0] in_flit = in_slot[FLIT_W-1:0];
  wire out_valid = out_slot[SLOT_W-1];
  wire out_reserved = out_slot[SLOT_W-2];
  wire [STOP_W-1:0] out_reserver = out_slot[FLIT_W+:STOP_W];
  wire [FLIT_W-1:0] out_flit = out_slot[FLIT_W-1:0];

  assign in_here = in_valid && stop_of(in_flit[DST_LSB+:EP_W]) == stop_id;
  assign in_port = port_of(in_flit[DST_LSB+:EP_W]);
  wire               in_transit = in_valid && !in_here;
  wire               in_ours = in_reserved && in_reserver == stop_id;

  // Previous cycle, kept once for every check below
  logic              past_live;
  logic              past_transit;
  logic              past_taken;
  logic [FLIT_W-1:0] past_flit;
  logic [  EP_W-1:0] past_taken_dst;

  always_ff @(posedge clk) begin
    past_live <= rst_n;
    past_transit <= in_transit && rst_n;
    past_taken <= taken && rst_n;
    past_flit <= in_flit;
    past_taken_dst <= taken_flit[DST_LSB+:EP_W];
  end

  wire [FLIT_W-1:0] ejected_flit = m_flit[(in_port*2+DIRECTION)*FLIT_W+:FLIT_W];

  // Nothing dropped, duplicated or made up
  a_transit_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_transit |-> out_valid && out_flit == past_flit);

  a_injection_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_taken |-> out_valid && out_flit[DST_LSB+:EP_W] == past_taken_dst);

  a_no_injection_over_transit :
  assert property (@(posedge clk) disable iff (!rst_n) in_transit |-> !taken);

  a_no_flit_from_nowhere :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_live && !past_transit && !past_taken |-> !out_valid);

  a_ejected :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_here && in_port < 3 |-> m_valid[in_port*2+DIRECTION] && ejected_flit == in_flit);

  a_arrival_port :
  assert property (@(posedge clk) disable iff (!rst_n) in_here |-> port_of(
      in_flit[DST_LSB+:EP_W]
  ) < 3);

  // Reservations
  a_reserved_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_reserved && !in_ours |=> out_reserved && out_reserver == $past(
      in_reserver
  ));

  a_reserved_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n) in_reserved && !in_ours |-> !taken);

  a_mark_only_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_reserved |=> !out_reserved || out_reserver == stop_id);

  a_mark_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) in_ours |=> !out_reserved);

  a_mark_returns_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_ours |-> !in_transit);

  a_mark_known_stop :
  assert property (@(posedge clk) disable iff (!rst_n) in_reserved |-> in_reserver < NUM_STOPS);

  a_mark_expected :
  assert property (@(posedge clk) disable iff (!rst_n) in_ours |-> pending);

  // A mark comes home exactly NUM_STOPS cycles after it was placed
  int pending_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !pending) pending_cycles <= 0;
    else pending_cycles <= pending_cycles + 1;
  end

  a_mark_not_orphaned :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> pending_cycles < NUM_STOPS);

  // A transit flit lies on the short path from its source, so it makes
  // at most NUM_STOPS / 2 hops
  int from_source;
  int source_to_destination;

  always_comb begin
    int source;
    int destination;
    source = stop_of(in_flit[SRC_LSB+:EP_W]);
    destination = stop_of(in_flit[DST_LSB+:EP_W]);
    if (DIRECTION == 0) begin
      from_source = cw_distance(source, stop_id);
      source_to_destination = cw_distance(source, destination);
    end else begin
      from_source = cw_distance(stop_id, source);
      source_to_destination = cw_distance(destination, source);
    end
  end

  a_transit_on_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_transit |-> from_source >= 1 && from_source < source_to_destination);

  a_transit_short_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_transit |-> (DIRECTION == 0) ? (2 * source_to_destination <= NUM_STOPS)
                              : (2 * source_to_destination < NUM_STOPS));

endmodule

module zl2_ring_bypass_checker #(
    parameter int CANDIDATES = 9
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [CANDIDATES-1:0] waiting,
    input logic [CANDIDATES-1:0] taken,
    input logic                  ring_cw,
    input logic                  ring_ccw,
    input logic                  eject_cw,
    input logic                  eject_ccw
);

  // Heads for an endpoint leave exactly when and as often as the ring leaves
  // its ejection slots free
  int waiting_now;
  int taken_now;
  int delivered_now;

  always_comb begin
    waiting_now = $countones(waiting);
    taken_now = $countones(taken);
    delivered_now = int'(eject_cw && !ring_cw) + int'(eject_ccw && !ring_ccw);
  end

  a_bypass_taken_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (taken & ~waiting) == '0);

  a_bypass_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) delivered_now == taken_now);

  a_bypass_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_now > 0 && !(ring_cw && ring_ccw) |-> delivered_now > 0);

  a_bypass_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_now > 1 && !ring_cw && !ring_ccw |-> delivered_now == 2);

endmodule

module zl2_ring_channel_checker #(
    parameter int FLIT_W = 118,
    parameter int LANES = 3,
    parameter int DST_LSB = 0,
    parameter int SRC_LSB = 0,
    parameter int LANE_LSB = 0,
    parameter int LANE_W = 2,
    parameter int STOP_W = 4,
    parameter int PORT_W = 2,
    parameter int NUM_STOPS = 10,
    parameter logic [LANES*2-1:0] LANE_CODES = '0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [        STOP_W-1:0] stop_id,
    input logic [       LANES*3-1:0] s_valid,
    input logic [       LANES*3-1:0] s_ready,
    input logic [LANES*3*FLIT_W-1:0] s_flit,
    input logic [               5:0] m_valid,
    input logic [      6*FLIT_W-1:0] m_flit,
    input logic [ FLIT_W+STOP_W+1:0] s_cw_slot,
    input logic [ FLIT_W+STOP_W+1:0] m_cw_slot,
    input logic [ FLIT_W+STOP_W+1:0] s_ccw_slot,
    input logic [ FLIT_W+STOP_W+1:0] m_ccw_slot,
    input logic                      cw_pending,
    input logic                      ccw_pending,
    input logic [       LANES*3-1:0] head_valid,
    input logic [LANES*3*FLIT_W-1:0] head_flit,
    input logic [       LANES*3-1:0] head_taken
);

  localparam int CANDIDATES = LANES * 3;
  localparam int SLOT_W = FLIT_W + STOP_W + 2;
  localparam int EP_W = STOP_W + PORT_W;

  function automatic int cw_distance(input int from_stop, input int to_stop);
    return (to_stop >= from_stop) ? to_stop - from_stop : to_stop + NUM_STOPS - from_stop;
  endfunction

  function automatic logic [STOP_W-1:0] stop_of(input logic [EP_W-1:0] endpoint);
    return endpoint[PORT_W+:STOP_W];
  endfunction

  function automatic logic [PORT_W-1:0] port_of(input logic [EP_W-1:0] endpoint);
    return endpoint[PORT_W-1:0];
  endfunction

  // Direction each queue head must take: clockwise, counter-clockwise or bypass
  logic [CANDIDATES-1:0] head_local;
  logic [CANDIDATES-1:0] head_cw;
  logic [CANDIDATES-1:0] head_ccw;

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      int dst_stop;
      dst_stop = stop_of(head_flit[c*FLIT_W+DST_LSB+:EP_W]);
      head_local[c] = head_valid[c] && (dst_stop == stop_id);
      head_cw[c] = head_valid[c] && (dst_stop != stop_id) &&
          (2 * cw_distance(stop_id, dst_stop) <= NUM_STOPS);
      head_ccw[c] = head_valid[c] && (dst_stop != stop_id) && !head_cw[c];
    end
  end

  wire [CANDIDATES-1:0] taken_cw = head_taken & head_cw;
  wire [CANDIDATES-1:0] taken_ccw = head_taken & head_ccw;
  wire [CANDIDATES-1:0] taken_local = head_taken & head_local;

  logic [FLIT_W-1:0] taken_cw_flit;
  logic [FLIT_W-1:0] taken_ccw_flit;

  always_comb begin
    taken_cw_flit  = '0;
    taken_ccw_flit = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      if (taken_cw[c]) taken_cw_flit = head_flit[c*FLIT_W+:FLIT_W];
      if (taken_ccw[c]) taken_ccw_flit = head_flit[c*FLIT_W+:FLIT_W];
    end
  end

  // Only a waiting head is taken, and ready never depends on valid because
  // an injection queue with room takes a flit whatever the ring does
  a_taken_head :
  assert property (@(posedge clk) disable iff (!rst_n) (head_taken & ~head_valid) == '0);

  a_empty_queue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (~head_valid & ~s_ready) == '0);

  // Injection ports
  generate
    for (genvar c = 0; c < CANDIDATES; c++) begin : g_offer
      zl2_ring_offer_checker #(
          .FLIT_W(FLIT_W),
          .DST_LSB(DST_LSB),
          .SRC_LSB(SRC_LSB),
          .LANE_LSB(LANE_LSB),
          .LANE_W(LANE_W),
          .STOP_W(STOP_W),
          .PORT_W(PORT_W),
          .NUM_STOPS(NUM_STOPS),
          .ENDPOINT(c % 3),
          .LANE_CODE(LANE_CODES[(c/3)*2+:2])
      ) u_offer (
          .clk  (clk),
          .rst_n(rst_n),
          .stop_id(stop_id),
          .valid(s_valid[c]),
          .ready(s_ready[c]),
          .flit (s_flit[c*FLIT_W+:FLIT_W])
      );
    end
  endgenerate

  // At most one injection per direction
  a_one_cw :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(taken_cw) <= 1);

  a_one_ccw :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(taken_ccw) <= 1);

  // Both directions
  wire              in_here_cw;
  wire              in_here_ccw;
  wire [PORT_W-1:0] in_port_cw;
  wire [PORT_W-1:0] in_port_ccw;

  zl2_ring_direction_checker #(
      .FLIT_W(FLIT_W),
      .DST_LSB(DST_LSB),
      .SRC_LSB(SRC_LSB),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .NUM_STOPS(NUM_STOPS),
      .DIRECTION(0)
  ) u_cw (
      .clk(clk),
      .rst_n(rst_n),
      .stop_id(stop_id),
      .in_slot(s_cw_slot),
      .out_slot(m_cw_slot),
      .taken(|taken_cw),
      .taken_flit(taken_cw_flit),
      .pending(cw_pending),
      .m_valid(m_valid),
      .m_flit(m_flit),
      .in_here(in_here_cw),
      .in_port(in_port_cw)
  );

  zl2_ring_direction_checker #(
      .FLIT_W(FLIT_W),
      .DST_LSB(DST_LSB),
      .SRC_LSB(SRC_LSB),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .NUM_STOPS(NUM_STOPS),
      .DIRECTION(1)
  ) u_ccw (
      .clk(clk),
      .rst_n(rst_n),
      .stop_id(stop_id),
      .in_slot(s_ccw_slot),
      .out_slot(m_ccw_slot),
      .taken(|taken_ccw),
      .taken_flit(taken_ccw_flit),
      .pending(ccw_pending),
      .m_valid(m_valid),
      .m_flit(m_flit),
      .in_here(in_here_ccw),
      .in_port(in_port_ccw)
  );

  // Bypass queues
  generate
    for (genvar p = 0; p < 3; p++) begin : g_bypass
      logic [CANDIDATES-1:0] waiting_for_port;

      always_comb begin
        for (int c = 0; c < CANDIDATES; c++) begin
          waiting_for_port[c] = head_local[c] && port_of(head_flit[c*FLIT_W+DST_LSB+:EP_W]) == p;
        end
      end

      zl2_ring_bypass_checker #(
          .CANDIDATES(CANDIDATES)
      ) u_bypass (
          .clk(clk),
          .rst_n(rst_n),
          .waiting(waiting_for_port),
          .taken(taken_local & waiting_for_port),
          .ring_cw(in_here_cw && in_port_cw == p),
          .ring_ccw(in_here_ccw && in_port_ccw == p),
          .eject_cw(m_valid[p*2]),
          .eject_ccw(m_valid[p*2+1])
      );
    end
  endgenerate

  generate
    for (genvar slot = 0; slot < 6; slot++) begin : g_slot
      a_eject_destination :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_valid[slot] |-> m_flit[slot*FLIT_W+DST_LSB+:EP_W] == {stop_id, 2'(slot / 2)});
    end
  endgenerate

endmodule

module zl2_ring_checker (
    clk,
    rst_n,
    stop_id,
    s_req_valid,
    s_req_ready,
    s_req_flit,
    s_snp_valid,
    s_snp_ready,
    s_snp_flit,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_flit,
    s_dat_valid,
    s_dat_ready,
    s_dat_flit,
    s_mig_valid,
    s_mig_ready,
    s_mig_flit,
    m_ctrl_valid,
    m_ctrl_flit,
    m_data_valid,
    m_data_flit,
    s_cw_ctrl_slot,
    m_cw_ctrl_slot,
    s_ccw_ctrl_slot,
    m_ccw_ctrl_slot,
    s_cw_data_slot,
    m_cw_data_slot,
    s_ccw_data_slot,
    m_ccw_data_slot,
    ctrl_cw_pending,
    ctrl_ccw_pending,
    data_cw_pending,
    data_ccw_pending,
    ctrl_head_valid,
    ctrl_head_flit,
    ctrl_head_taken,
    data_head_valid,
    data_head_flit,
    data_head_taken
);
  parameter NUM_BANKS = 16;
  parameter BANK_BYTES = 2097152;
  parameter RING_DATA_W = 512;
  parameter REMAP_ENTRIES = 1024;

  `include "zl2_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [STOP_W-1:0] stop_id;
  input logic [2:0] s_req_valid;
  input logic [2:0] s_req_ready;
  input logic [3*CF_W-1:0] s_req_flit;
  input logic [2:0] s_snp_valid;
  input logic [2:0] s_snp_ready;
  input logic [3*CF_W-1:0] s_snp_flit;
  input logic [2:0] s_rsp_valid;
  input logic [2:0] s_rsp_ready;
  input logic [3*CF_W-1:0] s_rsp_flit;
  input logic [2:0] s_dat_valid;
  input logic [2:0] s_dat_ready;
  input logic [3*DF_W-1:0] s_dat_flit;
  input logic [2:0] s_mig_valid;
  input logic [2:0] s_mig_ready;
  input logic [3*DF_W-1:0] s_mig_flit;
  input logic [5:0] m_ctrl_valid;
  input logic [6*CF_W-1:0] m_ctrl_flit;
  input logic [5:0] m_data_valid;
  input logic [6*DF_W-1:0] m_data_flit;
  input logic [CTRL_SLOT_W-1:0] s_cw_ctrl_slot;
  input logic [CTRL_SLOT_W-1:0] m_cw_ctrl_slot;
  input logic [CTRL_SLOT_W-1:0] s_ccw_ctrl_slot;
  input logic [CTRL_SLOT_W-1:0] m_ccw_ctrl_slot;
  input logic [DATA_SLOT_W-1:0] s_cw_data_slot;
  input logic [DATA_SLOT_W-1:0] m_cw_data_slot;
  input logic [DATA_SLOT_W-1:0] s_ccw_data_slot;
  input logic [DATA_SLOT_W-1:0] m_ccw_data_slot;
  input logic ctrl_cw_pending;
  input logic ctrl_ccw_pending;
  input logic data_cw_pending;
  input logic data_ccw_pending;
  input logic [8:0] ctrl_head_valid;
  input logic [9*CF_W-1:0] ctrl_head_flit;
  input logic [8:0] ctrl_head_taken;
  input logic [5:0] data_head_valid;
  input logic [6*DF_W-1:0] data_head_flit;
  input logic [5:0] data_head_taken;

  // The stop number is a tie-off
  a_stop_id_static :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(stop_id) && $stable(stop_id));

  // Control ring, lanes RSP, SNP, REQ
  zl2_ring_channel_checker #(
      .FLIT_W(CF_W),
      .LANES(3),
      .DST_LSB(CF_DST_LSB),
      .SRC_LSB(CF_SRC_LSB),
      .LANE_LSB(CF_LANE_LSB),
      .LANE_W(CTRL_LANE_W),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .NUM_STOPS(NUM_STOPS),
      .LANE_CODES({LANE_REQ, LANE_SNP, LANE_RSP})
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .stop_id(stop_id),
      .s_valid({s_req_valid, s_snp_valid, s_rsp_valid}),
      .s_ready({s_req_ready, s_snp_ready, s_rsp_ready}),
      .s_flit({s_req_flit, s_snp_flit, s_rsp_flit}),
      .m_valid(m_ctrl_valid),
      .m_flit(m_ctrl_flit),
      .s_cw_slot(s_cw_ctrl_slot),
      .m_cw_slot(m_cw_ctrl_slot),
      .s_ccw_slot(s_ccw_ctrl_slot),
      .m_ccw_slot(m_ccw_ctrl_slot),
      .cw_pending(ctrl_cw_pending),
      .ccw_pending(ctrl_ccw_pending),
      .head_valid(ctrl_head_valid),
      .head_flit(ctrl_head_flit),
      .head_taken(ctrl_head_taken)
  );

  // Data ring, lanes DAT, MIG
  zl2_ring_channel_checker #(
      .FLIT_W(DF_W),
      .LANES(2),
      .DST_LSB(RING_DATA_W + DH_DST_LSB),
      .SRC_LSB(RING_DATA_W + DH_SRC_LSB),
      .LANE_LSB(RING_DATA_W + DH_LANE_LSB),
      .LANE_W(1),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .NUM_STOPS(NUM_STOPS),
      .LANE_CODES({1'b0, LANE_MIG, 1'b0, LANE_DAT})
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .stop_id(stop_id),
      .s_valid({s_mig_valid, s_dat_valid}),
      .s_ready({s_mig_ready, s_dat_ready}),
      .s_flit({s_mig_flit, s_dat_flit}),
      .m_valid(m_data_valid),
      .m_flit(m_data_flit),
      .s_cw_slot(s_cw_data_slot),
      .m_cw_slot(m_cw_data_slot),
      .s_ccw_slot(s_ccw_data_slot),
      .m_ccw_slot(m_ccw_data_slot),
      .cw_pending(data_cw_pending),
      .ccw_pending(data_ccw_pending),
      .head_valid(data_head_valid),
      .head_flit(data_head_flit),
      .head_taken(data_head_taken)
  );

endmodule

bind zl2_ring zl2_ring_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_ring_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stop_id(stop_id),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_flit(s_req_flit),
    .s_snp_valid(s_snp_valid),
    .s_snp_ready(s_snp_ready),
    .s_snp_flit(s_snp_flit),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_ready(s_rsp_ready),
    .s_rsp_flit(s_rsp_flit),
    .s_dat_valid(s_dat_valid),
    .s_dat_ready(s_dat_ready),
    .s_dat_flit(s_dat_flit),
    .s_mig_valid(s_mig_valid),
    .s_mig_ready(s_mig_ready),
    .s_mig_flit(s_mig_flit),
    .m_ctrl_valid(m_ctrl_valid),
    .m_ctrl_flit(m_ctrl_flit),
    .m_data_valid(m_data_valid),
    .m_data_flit(m_data_flit),
    .s_cw_ctrl_slot(s_cw_ctrl_slot),
    .m_cw_ctrl_slot(m_cw_ctrl_slot),
    .s_ccw_ctrl_slot(s_ccw_ctrl_slot),
    .m_ccw_ctrl_slot(m_ccw_ctrl_slot),
    .s_cw_data_slot(s_cw_data_slot),
    .m_cw_data_slot(m_cw_data_slot),
    .s_ccw_data_slot(s_ccw_data_slot),
    .m_ccw_data_slot(m_ccw_data_slot),
    .ctrl_cw_pending(u_ctrl.u_cw.reserve_pending_reg),
    .ctrl_ccw_pending(u_ctrl.u_ccw.reserve_pending_reg),
    .data_cw_pending(u_data.u_cw.reserve_pending_reg),
    .data_ccw_pending(u_data.u_ccw.reserve_pending_reg),
    .ctrl_head_valid(u_ctrl.head_valid),
    .ctrl_head_flit(u_ctrl.head_flit),
    .ctrl_head_taken(u_ctrl.head_taken),
    .data_head_valid(u_data.head_valid),
    .data_head_flit(u_data.head_flit),
    .data_head_taken(u_data.head_taken)
);
