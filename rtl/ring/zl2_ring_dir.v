// One direction of one ring at a stop: eject, pass on, inject, reserve.
// A slot arriving on s_slot is ejected when its flit is addressed to this stop
// and otherwise passes to the m_slot register, so transit never waits. The
// arbiter fills a slot that is empty, or just ejected, unless another stop has
// reserved it. After STARVE_CYCLES without an injection we mark one passing
// flit's slot with our stop number so that, once that flit is ejected further
// on, the slot comes back round empty and nobody else may fill it. The
// bypass asks for the same mark on any slot with reserve, because the slot
// that comes home empty leaves our ejection slots free for one cycle.

module zl2_ring_dir #(
    parameter FLIT_W = 118,
    parameter LANES = 3,
    parameter ENDPOINTS = 3,
    parameter DST_LSB = 0,
    parameter STOP_W = 4,
    parameter PORT_W = 2,
    parameter STARVE_CYCLES = 32
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [                STOP_W-1:0] stop_id,
    input  wire [         FLIT_W+STOP_W+1:0] s_slot,
    output wire [         FLIT_W+STOP_W+1:0] m_slot,
    input  wire [       LANES*ENDPOINTS-1:0] request,
    input  wire [       LANES*ENDPOINTS-1:0] aged,
    input  wire [LANES*ENDPOINTS*FLIT_W-1:0] flit,
    output wire [       LANES*ENDPOINTS-1:0] grant,
    output wire                              eject_valid,
    output wire [                PORT_W-1:0] eject_port,
    output wire [                FLIT_W-1:0] eject_flit,
    input  wire                              reserve,
    output wire                              mark_home
);

  localparam CANDIDATES = LANES * ENDPOINTS;
  localparam SLOT_W = FLIT_W + STOP_W + 2;
  localparam SLOT_VALID_BIT = SLOT_W - 1;
  localparam SLOT_RESERVED_BIT = SLOT_W - 2;
  localparam SLOT_RESERVER_LSB = FLIT_W;
  localparam STARVE_W = $clog2(STARVE_CYCLES + 1);
  localparam [STARVE_W-1:0] STARVE_LIMIT = STARVE_CYCLES;

  // Incoming slot
  wire              in_valid = s_slot[SLOT_VALID_BIT];
  wire              in_reserved = s_slot[SLOT_RESERVED_BIT];
  wire [STOP_W-1:0] in_reserver = s_slot[SLOT_RESERVER_LSB+:STOP_W];
  wire [FLIT_W-1:0] in_flit = s_slot[FLIT_W-1:0];
  wire [STOP_W-1:0] in_dst_stop = in_flit[DST_LSB+PORT_W+:STOP_W];

  wire              in_here = in_valid && (in_dst_stop == stop_id);
  wire              in_transit = in_valid && !in_here;
  wire              in_ours = in_reserved && (in_reserver == stop_id);
  wire              slot_free = !in_transit && (!in_reserved || in_ours);

  assign eject_valid = in_here;
  assign eject_port  = in_flit[DST_LSB+:PORT_W];
  assign eject_flit  = in_flit;

  // Injection arbiter
  reg  [           1:0] pointer_reg;
  reg  [           1:0] pointer_next;
  reg  [           3:0] aged_pointer_reg;
  reg  [           3:0] aged_pointer_next;
  wire [CANDIDATES-1:0] pick;

  zl2_ring_pick #(
      .LANES(LANES),
      .ENDPOINTS(ENDPOINTS)
  ) u_pick (
      .request(request),
      .aged(aged),
      .pointer(pointer_reg),
      .aged_pointer(aged_pointer_reg),
      .grant(pick)
  );

  wire inject = slot_free && (|request);
  assign grant = slot_free ? pick : {CANDIDATES{1'b0}};

  // Winning flit, endpoint and candidate
  reg     [   FLIT_W-1:0] inject_flit;
  reg     [ENDPOINTS-1:0] winner;
  reg     [          3:0] winner_next_index;
  integer                 candidate;

  always @* begin
    inject_flit = {FLIT_W{1'b0}};
    winner = {ENDPOINTS{1'b0}};
    winner_next_index = 4'd0;
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      if (pick[candidate]) begin
        inject_flit = inject_flit | flit[candidate*FLIT_W+:FLIT_W];
        winner[candidate%ENDPOINTS] = 1'b1;
        winner_next_index = (candidate == CANDIDATES - 1) ? 4'd0 : candidate[3:0] + 4'd1;
      end
    end
  end

  // Both pointers move past the winner
  always @* begin
    pointer_next = pointer_reg;
    aged_pointer_next = aged_pointer_reg;
    if (inject) begin
      case (winner)
        3'b001:  pointer_next = 2'd1;
        3'b010:  pointer_next = 2'd2;
        default: pointer_next = 2'd0;
      endcase
      if (|(pick & aged)) begin
        aged_pointer_next = winner_next_index;
      end
    end
  end

  // Starvation count and reservation
  reg [STARVE_W-1:0] starve_count_reg;
  reg [STARVE_W-1:0] starve_count_next;
  reg reserve_pending_reg;
  reg reserve_pending_next;

  wire starving = (starve_count_reg == STARVE_LIMIT);
  wire place_mark = !reserve_pending_reg && !in_reserved && ((starving && in_transit) || reserve);

  assign mark_home = in_ours;

  // Using our own reserved slot keeps the stop starving, so it marks the next
  // slot at once and gets one slot per trip round the ring until it catches up.
  always @* begin
    starve_count_next = starve_count_reg;
    if ((inject && !in_ours) || !(|request)) begin
      starve_count_next = {STARVE_W{1'b0}};
    end else if (!starving) begin
      starve_count_next = starve_count_reg + 1'b1;
    end
  end

  // A returning mark is always removed, used or not, so a reservation whose
  // flit found another slot first cannot stay on the ring.
  always @* begin
    reserve_pending_next = reserve_pending_reg;
    if (in_ours) begin
      reserve_pending_next = 1'b0;
    end else if (place_mark) begin
      reserve_pending_next = 1'b1;
    end
  end

  // Outgoing slot
  reg              out_valid_reg;
  reg              out_reserved_reg;
  reg [STOP_W-1:0] out_reserver_reg;
  reg [FLIT_W-1:0] out_flit_reg;

  reg              out_valid_next;
  reg              out_reserved_next;
  reg [STOP_W-1:0] out_reserver_next;
  reg [FLIT_W-1:0] out_flit_next;

  always @* begin
    out_valid_next = 1'b0;
    out_reserved_next = 1'b0;
    out_reserver_next = {STOP_W{1'b0}};
    out_flit_next = in_flit;
    if (in_transit) begin
      out_valid_next = 1'b1;
    end else if (inject) begin
      out_valid_next = 1'b1;
      out_flit_next  = inject_flit;
    end

    if (in_reserved && !in_ours) begin
      out_reserved_next = 1'b1;
      out_reserver_next = in_reserver;
    end else if (place_mark) begin
      out_reserved_next = 1'b1;
      out_reserver_next = stop_id;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg         <= 2'd0;
      aged_pointer_reg    <= 4'd0;
      starve_count_reg    <= {STARVE_W{1'b0}};
      reserve_pending_reg <= 1'b0;
      out_valid_reg       <= 1'b0;
      out_reserved_reg    <= 1'b0;
      out_reserver_reg    <= {STOP_W{1'b0}};
    end else begin
      pointer_reg         <= pointer_next;
      aged_pointer_reg    <= aged_pointer_next;
      starve_count_reg    <= starve_count_next;
      reserve_pending_reg <= reserve_pending_next;
      out_valid_reg       <= out_valid_next;
      out_reserved_reg    <= out_reserved_next;
      out_reserver_reg    <= out_reserver_next;
    end
  end

  // Payload is not reset
  always @(posedge clk) begin
    if (out_valid_next) begin
      out_flit_reg <= out_flit_next;
    end
  end

  assign m_slot = {out_valid_reg, out_reserved_reg, out_reserver_reg, out_flit_reg};

endmodule
