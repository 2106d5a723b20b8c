// One ring (control or data) at a stop, both directions and the local bypass.
// Each endpoint lane offers one flit, which goes clockwise, counter-clockwise
// or into the bypass queue of its destination endpoint. A flit arriving for
// this stop is ejected in the same cycle, and a bypass flit leaves its queue
// through an ejection slot that no ring flit uses, one cycle after its
// handshake when the ring leaves room.

module zl2_ring_channel #(
    parameter FLIT_W = 118,
    parameter LANES = 3,
    parameter ENDPOINTS = 3,
    parameter DST_LSB = 0,
    parameter STOP_W = 4,
    parameter PORT_W = 2,
    parameter NUM_STOPS = 10,
    parameter STOP_ID = 0,
    parameter STARVE_CYCLES = 32,
    parameter AGE_W = 8,
    parameter [LANES*AGE_W-1:0] AGE_CYCLES = {LANES{8'd32}}
) (
    input  wire                              clk,
    input  wire                              rst_n,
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
  localparam integer STOP_ID_I = STOP_ID;
  localparam [STOP_W-1:0] OWN_STOP = STOP_ID_I[STOP_W-1:0];

  // Stops reached counter-clockwise, with ties going clockwise
  function automatic [STOP_SPACE-1:0] ccw_stop_mask;
    input integer own;
    integer stop;
    integer distance;
    begin
      ccw_stop_mask = {STOP_SPACE{1'b0}};
      for (stop = 0; stop < NUM_STOPS; stop = stop + 1) begin
        distance = (stop >= own) ? stop - own : stop + NUM_STOPS - own;
        ccw_stop_mask[stop] = (2 * distance > NUM_STOPS);
      end
    end
  endfunction

  localparam [STOP_SPACE-1:0] CCW_STOPS = ccw_stop_mask(STOP_ID);

  // Candidate routing
  reg     [       CANDIDATES-1:0] want_local;
  reg     [       CANDIDATES-1:0] want_cw;
  reg     [       CANDIDATES-1:0] want_ccw;
  reg     [CANDIDATES*PORT_W-1:0] dst_port;
  reg     [           STOP_W-1:0] dst_stop;

  always @* begin : route_candidates
    integer candidate;

    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      dst_stop = s_flit[candidate*FLIT_W+DST_LSB+PORT_W+:STOP_W];
      dst_port[candidate*PORT_W+:PORT_W] = s_flit[candidate*FLIT_W+DST_LSB+:PORT_W];
      want_local[candidate] = s_valid[candidate] && (dst_stop == OWN_STOP);
      want_cw[candidate] = s_valid[candidate] && (dst_stop != OWN_STOP) && !CCW_STOPS[dst_stop];
      want_ccw[candidate] = s_valid[candidate] && (dst_stop != OWN_STOP) && CCW_STOPS[dst_stop];
    end
  end

  // Waiting time per candidate
  reg     [CANDIDATES*AGE_W-1:0] wait_reg;
  reg     [      CANDIDATES-1:0] aged;
  integer                        lane;

  always @* begin : age_candidates
    integer candidate;

    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      lane = candidate / ENDPOINTS;
      aged[candidate] = (wait_reg[candidate*AGE_W+:AGE_W] >= AGE_CYCLES[lane*AGE_W+:AGE_W]);
    end
  end

  always @(posedge clk) begin : count_waits
    integer candidate;

    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      if (!rst_n || !s_valid[candidate] || s_ready[candidate]) begin
        wait_reg[candidate*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
      end else if (!aged[candidate]) begin
        wait_reg[candidate*AGE_W+:AGE_W] <= wait_reg[candidate*AGE_W+:AGE_W] + 1'b1;
      end
    end
  end

  // Both directions
  wire [CANDIDATES-1:0] cw_grant;
  wire                  cw_eject_valid;
  wire [    PORT_W-1:0] cw_eject_port;
  wire [    FLIT_W-1:0] cw_eject_flit;
  wire [CANDIDATES-1:0] ccw_grant;
  wire                  ccw_eject_valid;
  wire [    PORT_W-1:0] ccw_eject_port;
  wire [    FLIT_W-1:0] ccw_eject_flit;

  zl2_ring_dir #(
      .FLIT_W(FLIT_W),
      .LANES(LANES),
      .ENDPOINTS(ENDPOINTS),
      .DST_LSB(DST_LSB),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .STOP_ID(STOP_ID),
      .STARVE_CYCLES(STARVE_CYCLES)
  ) u_cw (
      .clk(clk),
      .rst_n(rst_n),
      .s_slot(s_cw_slot),
      .m_slot(m_cw_slot),
      .request(want_cw),
      .aged(aged),
      .flit(s_flit),
      .grant(cw_grant),
      .eject_valid(cw_eject_valid),
      .eject_port(cw_eject_port),
      .eject_flit(cw_eject_flit)
  );

  zl2_ring_dir #(
      .FLIT_W(FLIT_W),
      .LANES(LANES),
      .ENDPOINTS(ENDPOINTS),
      .DST_LSB(DST_LSB),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .STOP_ID(STOP_ID),
      .STARVE_CYCLES(STARVE_CYCLES)
  ) u_ccw (
      .clk(clk),
      .rst_n(rst_n),
      .s_slot(s_ccw_slot),
      .m_slot(m_ccw_slot),
      .request(want_ccw),
      .aged(aged),
      .flit(s_flit),
      .grant(ccw_grant),
      .eject_valid(ccw_eject_valid),
      .eject_port(ccw_eject_port),
      .eject_flit(ccw_eject_flit)
  );

  // Local bypass. Each destination endpoint has a two-entry queue, which is
  // emptied oldest first into the ejection slots that the ring leaves free.
  wire [CANDIDATES-1:0] bypass_grant;
  wire [EJECT_SLOTS-1:0] bypass_valid;
  wire [EJECT_SLOTS*FLIT_W-1:0] bypass_flit;
  wire [ENDPOINTS*CANDIDATES-1:0] port_grant;

  genvar port;
  generate
    for (port = 0; port < ENDPOINTS; port = port + 1) begin : g_bypass
      localparam [PORT_W-1:0] PORT_NUMBER = port;

      reg     [CANDIDATES-1:0] request;
      reg     [           1:0] pointer_reg;
      reg     [           1:0] pointer_next;
      reg     [           3:0] aged_pointer_reg;
      reg     [           3:0] aged_pointer_next;
      reg     [ ENDPOINTS-1:0] last_served;
      reg     [           3:0] last_next_index;
      reg     [    FLIT_W-1:0] first_flit;
      reg     [    FLIT_W-1:0] second_flit;
      wire    [CANDIDATES-1:0] first;
      wire    [CANDIDATES-1:0] second;

      always @* begin : bypass_requests
        integer index;

        for (index = 0; index < CANDIDATES; index = index + 1) begin
          request[index] = want_local[index] && (dst_port[index*PORT_W+:PORT_W] == PORT_NUMBER);
        end
      end

      zl2_ring_pick #(
          .LANES(LANES),
          .ENDPOINTS(ENDPOINTS)
      ) u_first (
          .request(request),
          .aged(aged),
          .pointer(pointer_reg),
          .aged_pointer(aged_pointer_reg),
          .grant(first)
      );

      zl2_ring_pick #(
          .LANES(LANES),
          .ENDPOINTS(ENDPOINTS)
      ) u_second (
          .request(request & ~first),
          .aged(aged),
          .pointer(pointer_reg),
          .aged_pointer(aged_pointer_reg),
          .grant(second)
      );

      always @* begin : bypass_flits
        integer index;

        first_flit  = {FLIT_W{1'b0}};
        second_flit = {FLIT_W{1'b0}};
        for (index = 0; index < CANDIDATES; index = index + 1) begin
          if (first[index]) begin
            first_flit = first_flit | s_flit[index*FLIT_W+:FLIT_W];
          end
          if (second[index]) begin
            second_flit = second_flit | s_flit[index*FLIT_W+:FLIT_W];
          end
        end
      end

      // Ejection slots the ring leaves free this cycle
      wire              cw_free = !(cw_eject_valid && (cw_eject_port == PORT_NUMBER));
      wire              ccw_free = !(ccw_eject_valid && (ccw_eject_port == PORT_NUMBER));

      // Queue drain, the older entry into the clockwise slot when it is free
      reg  [       1:0] count_reg;
      reg  [       1:0] count_next;
      reg  [FLIT_W-1:0] older_reg;
      reg  [FLIT_W-1:0] older_next;
      reg  [FLIT_W-1:0] newer_reg;
      reg  [FLIT_W-1:0] newer_next;

      wire              drain_older = (count_reg != 2'd0) && (cw_free || ccw_free);
      wire              drain_newer = (count_reg == 2'd2) && cw_free && ccw_free;
      wire [       1:0] drained = {1'b0, drain_older} + {1'b0, drain_newer};
      wire [       1:0] kept = count_reg - drained;
      wire              take_first = (kept != 2'd2) && (|first);
      wire              take_second = (kept == 2'd0) && (|second);

      assign bypass_valid[port*2] = drain_older && cw_free;
      assign bypass_valid[port*2+1] = (drain_older && !cw_free) || drain_newer;
      assign bypass_flit[(port*2)*FLIT_W+:FLIT_W] = older_reg;
      assign bypass_flit[(port*2+1)*FLIT_W+:FLIT_W] = cw_free ? newer_reg : older_reg;
      assign port_grant[port*CANDIDATES+:CANDIDATES] =
          (take_first ? first : {CANDIDATES{1'b0}}) | (take_second ? second : {CANDIDATES{1'b0}});

      always @* begin
        older_next = older_reg;
        newer_next = newer_reg;
        count_next = kept + {1'b0, take_first} + {1'b0, take_second};
        if (kept == 2'd0) begin
          older_next = first_flit;
          newer_next = second_flit;
        end else if (kept == 2'd1) begin
          older_next = (drained == 2'd1) ? newer_reg : older_reg;
          newer_next = first_flit;
        end
      end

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

      always @(posedge clk) begin
        if (!rst_n) begin
          pointer_reg      <= 2'd0;
          aged_pointer_reg <= 4'd0;
          count_reg        <= 2'd0;
        end else begin
          pointer_reg      <= pointer_next;
          aged_pointer_reg <= aged_pointer_next;
          count_reg        <= count_next;
        end
      end

      // Payload is not reset
      always @(posedge clk) begin
        older_reg <= older_next;
        newer_reg <= newer_next;
      end
    end
  endgenerate

  reg     [CANDIDATES-1:0] bypass_any;

  always @* begin : bypass_grants
    integer slot;

    bypass_any = {CANDIDATES{1'b0}};
    for (slot = 0; slot < ENDPOINTS; slot = slot + 1) begin
      bypass_any = bypass_any | port_grant[slot*CANDIDATES+:CANDIDATES];
    end
  end

  assign bypass_grant = bypass_any;

  // Ready is held low in reset
  assign s_ready = rst_n ? (cw_grant | ccw_grant | bypass_grant) : {CANDIDATES{1'b0}};

  // Ejection, straight from the arriving slot or the bypass queue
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
