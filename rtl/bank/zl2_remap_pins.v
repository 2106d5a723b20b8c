// Pin screens of the remap unit's victim choice. A victim is not named when
// its homing swap would move a pinned page: the frame's own page pinned
// elsewhere, which the forward row of the same index shows, or the page in
// the frame the swap brings a page home to, which this bank's counter table
// shows whatever that page's home. Phantom frames have no own page and are
// never named either.
module zl2_remap_pins #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    inverse,
    key,
    index,
    fwd_row,
    row_tags,
    fwd_row_quarantined,
    idle,
    deciding,
    wanted,
    known,
    barred,
    pq_valid,
    pq_ready,
    pq_frame,
    pq_frames,
    pq_rsp_valid,
    pq_rsp_pinned
);

  `include "zl2_defs.vh"

  localparam FWD_TAG_LSB = 1;
  localparam FWD_PIN_BIT = FWD_TAG_LSB + FWD_TAG_W + CPN_W;

  input clk;
  input rst_n;
  // Table change being decided
  input inverse;
  input [CPN_W-1:0] key;
  input [REMAP_SET_W-1:0] index;
  input [REMAP_WAYS*FWD_ENTRY_W-1:0] fwd_row;
  input [REMAP_WAYS*INV_TAG_W-1:0] row_tags;
  input fwd_row_quarantined;
  input idle;
  input deciding;
  // A reservation that must name a victim
  input wanted;
  output known;
  output [REMAP_WAYS-1:0] barred;
  // Counter table
  output pq_valid;
  input pq_ready;
  output [CPN_W-1:0] pq_frame;
  output [REMAP_WAYS*CPN_W-1:0] pq_frames;
  input pq_rsp_valid;
  input [REMAP_WAYS-1:0] pq_rsp_pinned;

  // Own pages pinned in the forward row. A row with a parity error tells
  // nothing, and then every frame may be named.
  reg [REMAP_WAYS-1:0] own_page_pinned;
  reg [REMAP_WAYS-1:0] pin_way_bad;
  reg [REMAP_WAYS-1:0] phantom;
  reg [INV_TAG_W-1:0] tag;
  integer own_way;
  integer pin_way;

  always @(*) begin
    for (pin_way = 0; pin_way < REMAP_WAYS; pin_way = pin_way + 1) begin
      pin_way_bad[pin_way] = ^fwd_row[pin_way*FWD_ENTRY_W+:FWD_ENTRY_W];
    end
    for (own_way = 0; own_way < REMAP_WAYS; own_way = own_way + 1) begin
      tag = row_tags[own_way*INV_TAG_W+:INV_TAG_W];
      phantom[own_way] = inverse && tag[INV_TAG_W-1];
      own_page_pinned[own_way] = 1'b0;
      for (pin_way = 0; pin_way < REMAP_WAYS; pin_way = pin_way + 1) begin
        if (fwd_row[pin_way*FWD_ENTRY_W] && fwd_row[pin_way*FWD_ENTRY_W+FWD_PIN_BIT]
            && fwd_row[pin_way*FWD_ENTRY_W+FWD_TAG_LSB+:FWD_TAG_W] == tag[FWD_TAG_W-1:0]) begin
          own_page_pinned[own_way] = 1'b1;
        end
      end
      own_page_pinned[own_way] = own_page_pinned[own_way] && inverse && !tag[INV_TAG_W-1]
          && !fwd_row_quarantined && !(|pin_way_bad);
    end
  end

  // Candidate frames: F of an inverse victim F to X, Q of a forward victim Q to P
  reg [REMAP_WAYS*CPN_W-1:0] frames;
  integer frame_way;

  always @(*) begin
    for (frame_way = 0; frame_way < REMAP_WAYS; frame_way = frame_way + 1) begin
      frames[frame_way*CPN_W+:CPN_W] = inverse
          ? {row_tags[frame_way*INV_TAG_W+:INV_TAG_W], index, key[BANK_W-1:0]}
          : {1'b0, row_tags[frame_way*INV_TAG_W+:FWD_TAG_W], index, key[BANK_W-1:0]};
    end
  end

  // Counter table query, once per table change and only when a victim is needed
  reg known_reg;
  reg asked_reg;
  reg [REMAP_WAYS-1:0] frame_pinned_reg;

  assign pq_valid = deciding && wanted && !known_reg && !asked_reg;
  assign pq_frame = inverse ? key : {1'b0, key[PAGE_W-1:0]};
  assign pq_frames = frames;

  always @(posedge clk) begin
    if (!rst_n || idle) begin
      known_reg <= 1'b0;
      asked_reg <= 1'b0;
      frame_pinned_reg <= {REMAP_WAYS{1'b0}};
    end else begin
      if (pq_valid && pq_ready) begin
        asked_reg <= 1'b1;
      end
      if (deciding && pq_rsp_valid) begin
        known_reg <= 1'b1;
        frame_pinned_reg <= pq_rsp_pinned;
      end
    end
  end

  assign known  = known_reg;
  assign barred = own_page_pinned | phantom | frame_pinned_reg;

endmodule
