// One ring (control or data) at a stop, both directions and the local bypass.
// Each endpoint lane offers its flits into a two-entry injection queue, so
// its ready depends on nothing but that queue. The queue heads go clockwise,
// counter-clockwise or, for this stop, straight into an ejection slot of
// their endpoint that no ring flit uses. A bypass flit that has waited
// STARVE_CYCLES has both directions reserve a slot, which comes back round
// empty and so leaves an ejection slot free.

module zl2_ring_channel #(
    parameter FLIT_W = 118,
    parameter LANES = 3,
    parameter ENDPOINTS = 3,
    parameter DST_LSB = 0,
    parameter STOP_W = 4,
    parameter PORT_W = 2,
    parameter NUM_STOPS = 10,
    parameter STARVE_CYCLES = 32,
    parameter AGE_W = 8,
    parameter [LANES*AGE_W-1:0] AGE_CYCLES = {LANES{8'd32}}
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                STOP_W-1:0] stop_id,
    input  wire [       LANES*ENDPOINTS-1:0] s_valid,
    output wire [       LANES*ENDPOINTS-1:0] s_ready,
    input  wire [LANES*ENDPOINTS*FLIT_W-1:0] s_flit,
    output wire [           2*ENDPOINTS-1:0] m_valid,
    output wire [    2*ENDPOINTS*FLIT_W-1:0] m_flit,
    input  wire [         FLIT_W+STOP_W+1:0] s_cw_slot,
    output wire [         FLIT_W+STOP_W+1:0] m_cw_slot,
    input  wire [         FLIT_W+STOP_W+1:0] s_ccw_slot,
    output wire [         FLIT_W+STOP_W+1:0] m_ccw_slot
);

  localparam DIRECTIONS = 2;
  localparam CANDIDATES = LANES * ENDPOINTS;
  localparam EJECT_SLOTS = ENDPOINTS * DIRECTIONS;
  localparam STOP_SPACE = 1 << STOP_W;

  // Stops reached counter-clockwise, with ties going clockwise
  function automatic [STOP_SPACE-1:0] ccw_stop_mask;
    input [STOP_W-1:0] own_stop;
    integer own;
    integer stop;
    integer distance;
    begin
      own = {{(32 - STOP_W) {1'b0}}, own_stop};
      ccw_stop_mask = {STOP_SPACE{1'b0}};
      for (stop = 0; stop < NUM_STOPS; stop = stop + 1) begin
        distance = (stop >= own) ? stop - own : stop + NUM_STOPS - own;
        ccw_stop_mask[stop] = (2 * distance > NUM_STOPS);
      end
    end
  endfunction

  wire [STOP_SPACE-1:0] ccw_stops = ccw_stop_mask(stop_id);

  // Injection queues, each entry the flit and its route
  localparam ROUTE_W = 3;
  localparam ROUTE_CW = 0;
  localparam ROUTE_CCW = 1;
  localparam ROUTE_LOCAL = 2;
  localparam STARVE_W = $clog2(STARVE_CYCLES + 1);
  localparam [STARVE_W-1:0] STARVE_LIMIT = STARVE_CYCLES;

  wire [        CANDIDATES-1:0] queue_ready;
  wire [        CANDIDATES-1:0] head_valid;
  wire [ CANDIDATES*FLIT_W-1:0] head_flit;
  wire [CANDIDATES*ROUTE_W-1:0] head_route;
  wire [        CANDIDATES-1:0] head_taken;

  genvar candidate;
  generate
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin : g_queue
      wire [STOP_W-1:0] offer_stop = s_flit[candidate*FLIT_W+DST_LSB+PORT_W+:STOP_W];
      wire offer_local = offer_stop == stop_id;
      wire offer_ccw = !offer_local && ccw_stops[offer_stop];
      wire offer_cw = !offer_local && !ccw_stops[offer_stop];

      zl2_fifo #(
          .WIDTH(FLIT_W + ROUTE_W),
          .DEPTH(2)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_valid[candidate] && rst_n),
          .s_ready(queue_ready[candidate]),
          .s_data({offer_local, offer_ccw, offer_cw, s_flit[candidate*FLIT_W+:FLIT_W]}),
          .m_valid(head_valid[candidate]),
          .m_ready(head_taken[candidate]),
          .m_data({head_route[candidate*ROUTE_W+:ROUTE_W], head_flit[candidate*FLIT_W+:FLIT_W]}),
          /* verilator lint_off PINCONNECTEMPTY */
          .count()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  // Ready is held low in reset
  assign s_ready = rst_n ? queue_ready : {CANDIDATES{1'b0}};

  // Head routing
  reg [       CANDIDATES-1:0] want_local;
  reg [       CANDIDATES-1:0] want_cw;
  reg [       CANDIDATES-1:0] want_ccw;
  reg [CANDIDATES*PORT_W-1:0] dst_port;

  always @* begin : route_heads
    integer index;

    for (index = 0; index < CANDIDATES; index = index + 1) begin
      dst_port[index*PORT_W+:PORT_W] = head_flit[index*FLIT_W+DST_LSB+:PORT_W];
      want_local[index] = head_valid[index] && head_route[index*ROUTE_W+ROUTE_LOCAL];
      want_cw[index] = head_valid[index] && head_route[index*ROUTE_W+ROUTE_CW];
      want_ccw[index] = head_valid[index] && head_route[index*ROUTE_W+ROUTE_CCW];
    end
  end

  // Waiting time of each head
  reg [CANDIDATES*AGE_W-1:0] wait_reg;
  reg [   CANDIDATES-1:0] aged;

  always @* begin : age_heads
    integer index;
    integer lane;

    for (index = 0; index < CANDIDATES; index = index + 1) begin
      lane = index / ENDPOINTS;
      aged[index] = (wait_reg[index*AGE_W+:AGE_W] >= AGE_CYCLES[lane*AGE_W+:AGE_W]);
    end
  end

  always @(posedge clk) begin : count_waits
    integer index;

    for (index = 0; index < CANDIDATES; index = index + 1) begin
      if (!rst_n || !head_valid[index] || head_taken[index]) begin
        wait_reg[index*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
      end else if (!aged[index]) begin
        wait_reg[index*AGE_W+:AGE_W] <= wait_reg[index*AGE_W+:AGE_W] + 1'b1;
      end
    end
  end

  // Both directions
  wire [CANDIDATES-1:0] cw_grant;
  wire                  cw_eject_valid;
  wire [    PORT_W-1:0] cw_eject_port;
  wire [    FLIT_W-1:0] cw_eject_flit;
  wire                  cw_mark_home;
  wire [CANDIDATES-1:0] ccw_grant;
  wire                  ccw_eject_valid;
  wire [    PORT_W-1:0] ccw_eject_port;
  wire [    FLIT_W-1:0] ccw_eject_flit;
  wire                  ccw_mark_home;
  wire                  bypass_reserve;

  zl2_ring_dir #(
      .FLIT_W(FLIT_W),
      .LANES(LANES),
      .ENDPOINTS(ENDPOINTS),
      .DST_LSB(DST_LSB),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .STARVE_CYCLES(STARVE_CYCLES)
  ) u_cw (
      .clk(clk),
      .rst_n(rst_n),
      .stop_id(stop_id),
      .s_slot(s_cw_slot),
      .m_slot(m_cw_slot),
      .request(want_cw),
      .aged(aged),
      .flit(head_flit),
      .grant(cw_grant),
      .eject_valid(cw_eject_valid),
      .eject_port(cw_eject_port),
      .eject_flit(cw_eject_flit),
      .reserve(bypass_reserve),
      .mark_home(cw_mark_home)
  );

  zl2_ring_dir #(
      .FLIT_W(FLIT_W),
      .LANES(LANES),
      .ENDPOINTS(ENDPOINTS),
      .DST_LSB(DST_LSB),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .STARVE_CYCLES(STARVE_CYCLES)
  ) u_ccw (
      .clk(clk),
      .rst_n(rst_n),
      .stop_id(stop_id),
      .s_slot(s_ccw_slot),
      .m_slot(m_ccw_slot),
      .request(want_ccw),
      .aged(aged),
      .flit(head_flit),
      .grant(ccw_grant),
      .eject_valid(ccw_eject_valid),
      .eject_port(ccw_eject_port),
      .eject_flit(ccw_eject_flit),
      .reserve(bypass_reserve),
      .mark_home(ccw_mark_home)
  );

  // Local bypass. The heads for one endpoint take the ejection slots that
  // the ring leaves free, the first pick the clockwise slot when it can.
  wire [ENDPOINTS*CANDIDATES-1:0] port_grant;
  wire [EJECT_SLOTS-1:0] bypass_valid;
  wire [EJECT_SLOTS*FLIT_W-1:0] bypass_flit;
  wire [ENDPOINTS-1:0] bypass_starving;

  genvar port;
  generate
    for (port = 0; port < ENDPOINTS; port = port + 1) begin : g_bypass
      localparam [PORT_W-1:0] PORT_NUMBER = port;

      reg  [CANDIDATES-1:0] request;
      reg  [           1:0] pointer_reg;
      reg  [           1:0] pointer_next;
      reg  [           3:0] aged_pointer_reg;
      reg  [           3:0] aged_pointer_next;
      reg  [ ENDPOINTS-1:0] last_served;
      reg  [           3:0] last_next_index;
      reg  [    FLIT_W-1:0] first_flit;
      reg  [    FLIT_W-1:0] second_flit;
      wire [CANDIDATES-1:0] first;
      wire [CANDIDATES-1:0] second;

      always @* begin : bypass_requests
        integer index;

        for (index = 0; index < CANDIDATES; index = index + 1) begin
          request[index] = want_local[index] && (dst_port[index*PORT_W+:PORT_W] == PORT_NUMBER);
        end
      end

      zl2_ring_bypass_pick #(
          .LANES(LANES),
          .ENDPOINTS(ENDPOINTS)
      ) u_pick (
          .request(request),
          .aged(aged),
          .pointer(pointer_reg),
          .aged_pointer(aged_pointer_reg),
          .grant(first),
          .second(second)
      );

      always @* begin : bypass_flits
        integer index;

        first_flit  = {FLIT_W{1'b0}};
        second_flit = {FLIT_W{1'b0}};
        for (index = 0; index < CANDIDATES; index = index + 1) begin
          if (first[index]) begin
            first_flit = first_flit | head_flit[index*FLIT_W+:FLIT_W];
          end
          if (second[index]) begin
            second_flit = second_flit | head_flit[index*FLIT_W+:FLIT_W];
          end
        end
      end

      // Ejection slots the ring leaves free this cycle
      wire cw_free = !(cw_eject_valid && (cw_eject_port == PORT_NUMBER));
      wire ccw_free = !(ccw_eject_valid && (ccw_eject_port == PORT_NUMBER));
      wire take_first = (|first) && (cw_free || ccw_free);
      wire take_second = (|second) && cw_free && ccw_free;

      assign bypass_valid[port*2] = take_first && cw_free;
      assign bypass_valid[port*2+1] = (take_first && !cw_free) || take_second;
      assign bypass_flit[(port*2)*FLIT_W+:FLIT_W] = first_flit;
      assign bypass_flit[(port*2+1)*FLIT_W+:FLIT_W] = cw_free ? second_flit : first_flit;
      assign port_grant[port*CANDIDATES+:CANDIDATES] =
          (take_first ? first : {CANDIDATES{1'b0}}) | (take_second ? second : {CANDIDATES{1'b0}});

      // Both pointers move past the last flit taken
      wire [CANDIDATES-1:0] last = take_second ? second : first;

      always @* begin : bypass_pointers
        integer index;

        last_served = {ENDPOINTS{1'b0}};
        last_next_index = 4'd0;
        for (index = 0; index < CANDIDATES; index = index + 1) begin
          if (last[index]) begin
            last_served[index%ENDPOINTS] = 1'b1;
            last_next_index = (index == CANDIDATES - 1) ? 4'd0 : index[3:0] + 4'd1;
          end
        end
        aged_pointer_next = aged_pointer_reg;
        pointer_next = pointer_reg;
        if (take_first) begin
          if (|(last & aged)) begin
            aged_pointer_next = last_next_index;
          end
          case (last_served)
            3'b001:  pointer_next = 2'd1;
            3'b010:  pointer_next = 2'd2;
            default: pointer_next = 2'd0;
          endcase
        end
      end

      // Ejection starvation. A slot freed by one of our own marks coming
      // home keeps the count, so a starving endpoint goes on reserving one
      // slot per trip round the ring until its heads are gone.
      reg [STARVE_W-1:0] starve_count_reg;
      reg [STARVE_W-1:0] starve_count_next;
      wire mark_home = cw_mark_home || ccw_mark_home;

      assign bypass_starving[port] = starve_count_reg == STARVE_LIMIT;

      always @* begin
        starve_count_next = starve_count_reg;
        if (!(|request) || (take_first && !mark_home)) begin
          starve_count_next = {STARVE_W{1'b0}};
        end else if (!bypass_starving[port]) begin
          starve_count_next = starve_count_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pointer_reg      <= 2'd0;
          aged_pointer_reg <= 4'd0;
          starve_count_reg <= {STARVE_W{1'b0}};
        end else begin
          pointer_reg      <= pointer_next;
          aged_pointer_reg <= aged_pointer_next;
          starve_count_reg <= starve_count_next;
        end
      end
    end
  endgenerate

  assign bypass_reserve = |bypass_starving;

  reg [CANDIDATES-1:0] bypass_grant;

  always @* begin : bypass_grants
    integer slot;

    bypass_grant = {CANDIDATES{1'b0}};
    for (slot = 0; slot < ENDPOINTS; slot = slot + 1) begin
      bypass_grant = bypass_grant | port_grant[slot*CANDIDATES+:CANDIDATES];
    end
  end

  assign head_taken = cw_grant | ccw_grant | bypass_grant;

  // Ejection, straight from the arriving slot or a bypass head
  reg [       EJECT_SLOTS-1:0] eject_valid;
  reg [EJECT_SLOTS*FLIT_W-1:0] eject_flit;
  reg [            PORT_W-1:0] slot_port;
  reg                          ring_eject;
  reg [            FLIT_W-1:0] ring_flit;

  always @* begin : eject_slots
    integer slot;

    for (slot = 0; slot < EJECT_SLOTS; slot = slot + 1) begin
      slot_port = slot[PORT_W:1];
      if (slot % DIRECTIONS == 0) begin
        ring_eject = cw_eject_valid && (cw_eject_port == slot_port);
        ring_flit  = cw_eject_flit;
      end else begin
        ring_eject = ccw_eject_valid && (ccw_eject_port == slot_port);
        ring_flit  = ccw_eject_flit;
      end
      eject_valid[slot] = rst_n && (ring_eject || bypass_valid[slot]);
      eject_flit[slot*FLIT_W+:FLIT_W] = ring_eject ? ring_flit : bypass_flit[slot*FLIT_W+:FLIT_W];
    end
  end

  assign m_valid = eject_valid;
  assign m_flit  = eject_flit;

endmodule
