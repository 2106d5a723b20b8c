// Request buffer of the line mover, used as the park buffer and as the
// handoff buffer. Requests leave in arrival order to be replayed, and a
// replay that the pipeline hands back is written in again, and a request
// popped with pass set leaves for good (a handoff to the partner). Room is counted
// with the replays still in the pipeline, so a returned request always fits.
module zl2_park #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input clk,
    input rst_n,
    input s_valid,
    output s_ready,
    input [WIDTH-1:0] s_data,
    input back_valid,
    input [WIDTH-1:0] back_data,
    input done,
    input pass,
    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data,
    output empty
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer FULL_COUNT_I = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = FULL_COUNT_I[COUNT_W-1:0];

  reg [WIDTH-1:0] slot_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] inflight_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;
  wire [PTR_W-1:0] second_ptr = write_ptr_reg + 1'b1;

  // Requests held, buffered or in the pipeline, and the room they leave.
  // Both are registered from their next values, so s_ready comes from a flop
  // and not from the sum of the two counts.
  reg [COUNT_W-1:0] held_reg;
  reg room_reg;
  wire [COUNT_W-1:0] held_next = held_reg + {{(COUNT_W - 1) {1'b0}}, push}
      - {{(COUNT_W - 1) {1'b0}}, pop && pass} - {{(COUNT_W - 1) {1'b0}}, done};

  assign s_ready = room_reg;
  assign m_valid = count_reg != {COUNT_W{1'b0}};
  assign m_data  = slot_reg[read_ptr_reg];
  assign empty   = held_reg == {COUNT_W{1'b0}};

  // Pointers and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      inflight_reg <= {COUNT_W{1'b0}};
      held_reg <= {COUNT_W{1'b0}};
      room_reg <= 1'b1;
    end else begin
      held_reg <= held_next;
      room_reg <= held_next < FULL_COUNT;
      write_ptr_reg <= write_ptr_reg + {{(PTR_W - 1) {1'b0}}, push} + {{(PTR_W - 1) {1'b0}}, back_valid};
      read_ptr_reg <= read_ptr_reg + {{(PTR_W - 1) {1'b0}}, pop};
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} + {{(COUNT_W - 1) {1'b0}}, back_valid}
          - {{(COUNT_W - 1) {1'b0}}, pop};
      inflight_reg <= inflight_reg + {{(COUNT_W - 1) {1'b0}}, pop && !pass}
          - {{(COUNT_W - 1) {1'b0}}, back_valid} - {{(COUNT_W - 1) {1'b0}}, done};
    end
  end

  // Storage, a returned replay first when both arrive together
  always @(posedge clk) begin
    if (back_valid) begin
      slot_reg[write_ptr_reg] <= back_data;
    end
    if (push) begin
      slot_reg[back_valid?second_ptr : write_ptr_reg] <= s_data;
    end
  end

endmodule
