// Engine operation register of the line mover. The mover picks the source of
// the next operation, and this register builds the operation from it: a window
// slot's install, evict, quarantine or exchange, an item's scan, reservation
// or extraction, a tracker reservation or release, or a replay. It holds the
// operation until the tag pipeline takes it.
module zl2_mig_xfer_eop #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    load,
    window_op,
    window_kind,
    item_op,
    item_kind,
    item_side,
    item_index,
    trk_op,
    stream,
    hand_op,
    frames,
    page_out,
    page_in,
    sel_slot,
    sel_side,
    sel_index,
    sel_exchange,
    sel_way,
    sel_own_reserved,
    sel_addr,
    sel_sharers,
    sel_owner,
    sel_dirty,
    sel_poison,
    sel_record_valid,
    sel_record_kind,
    sel_record_core,
    sel_record_txn,
    sel_line_valid,
    window_line,
    hand_flit,
    park_flit,
    eop_valid,
    eop_ready,
    eop_kind,
    eop_id,
    eop_set,
    eop_tag,
    eop_way,
    eop_addr,
    eop_install_addr,
    eop_cpn,
    eop_sharers,
    eop_owner,
    eop_dirty,
    eop_poison,
    eop_record_valid,
    eop_record_kind,
    eop_record_core,
    eop_record_txn,
    eop_line_valid,
    eop_line,
    eop_flit
);

  `include "zl2_defs.vh"

  localparam INDEX_W = LINE_IN_PAGE_W;

  input clk;
  input rst_n;
  input load;
  input window_op;
  input [EOP_KIND_W-1:0] window_kind;
  input item_op;
  input [EOP_KIND_W-1:0] item_kind;
  input item_side;
  input [INDEX_W-1:0] item_index;
  input trk_op;
  input stream;
  input hand_op;
  input [2*CPN_W-1:0] frames;
  input [PAGE_W-1:0] page_out;
  input [PAGE_W-1:0] page_in;
  input [SWAP_SEQ_W-1:0] sel_slot;
  input sel_side;
  input [INDEX_W-1:0] sel_index;
  input sel_exchange;
  input [WAY_W-1:0] sel_way;
  input sel_own_reserved;
  input [LINE_ADDR_W-1:0] sel_addr;
  input [NUM_CORES-1:0] sel_sharers;
  input sel_owner;
  input sel_dirty;
  input sel_poison;
  input sel_record_valid;
  input [REQ_KIND_W-1:0] sel_record_kind;
  input [CORE_W-1:0] sel_record_core;
  input [TXN_W-1:0] sel_record_txn;
  input sel_line_valid;
  input [LINE_BITS-1:0] window_line;
  input [CF_W-1:0] hand_flit;
  input [CF_W-1:0] park_flit;
  output eop_valid;
  input eop_ready;
  output [EOP_KIND_W-1:0] eop_kind;
  output [EOP_ID_W-1:0] eop_id;
  output [SET_W-1:0] eop_set;
  output [TAG_W-1:0] eop_tag;
  output [WAY_W-1:0] eop_way;
  output [LINE_ADDR_W-1:0] eop_addr;
  output [LINE_ADDR_W-1:0] eop_install_addr;
  output [CPN_W-1:0] eop_cpn;
  output [NUM_CORES-1:0] eop_sharers;
  output eop_owner;
  output eop_dirty;
  output eop_poison;
  output eop_record_valid;
  output [REQ_KIND_W-1:0] eop_record_kind;
  output [CORE_W-1:0] eop_record_core;
  output [TXN_W-1:0] eop_record_txn;
  output eop_line_valid;
  output [LINE_BITS-1:0] eop_line;
  output [CF_W-1:0] eop_flit;

  // Set and tag of a line of a frame. The helpers take whole CPNs.
  // verilator lint_off UNUSEDSIGNAL
  function automatic [SET_W-1:0] frame_set;
    input [CPN_W-1:0] frame;
    input [INDEX_W-1:0] index;
    reg [CPN_W-BANK_W+INDEX_W-1:0] wide;
    begin
      wide = {frame[CPN_W-1:BANK_W], index};
      frame_set = wide[SET_W-1:0];
    end
  endfunction

  function automatic [TAG_W-1:0] frame_tag;
    input [CPN_W-1:0] frame;
    begin
      frame_tag = frame[CPN_W-1-:TAG_W];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  wire [CPN_W-1:0] item_frame = item_side ? frames[CPN_W+:CPN_W] : frames[0+:CPN_W];
  wire [CPN_W-1:0] sel_frame = sel_side ? frames[CPN_W+:CPN_W] : frames[0+:CPN_W];

  reg eop_valid_reg;
  reg [EOP_KIND_W-1:0] eop_kind_reg;
  reg [EOP_ID_W-1:0] eop_id_reg;
  reg [SET_W-1:0] eop_set_reg;
  reg [TAG_W-1:0] eop_tag_reg;
  reg [WAY_W-1:0] eop_way_reg;
  reg [LINE_ADDR_W-1:0] eop_addr_reg;
  reg [CPN_W-1:0] eop_cpn_reg;
  reg [NUM_CORES-1:0] eop_sharers_reg;
  reg eop_owner_reg;
  reg eop_dirty_reg;
  reg eop_poison_reg;
  reg eop_record_valid_reg;
  reg [REQ_KIND_W-1:0] eop_record_kind_reg;
  reg [CORE_W-1:0] eop_record_core_reg;
  reg [TXN_W-1:0] eop_record_txn_reg;
  reg eop_line_valid_reg;
  reg [CF_W-1:0] eop_flit_reg;
  reg [LINE_ADDR_W-1:0] eop_install_addr_reg;

  wire eop_take = eop_valid && eop_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      eop_valid_reg <= 1'b0;
    end else if (!eop_valid_reg || eop_take) begin
      eop_valid_reg <= load;
    end

    if (load) begin
      eop_kind_reg <= EOP_SCAN;
      eop_id_reg <= {EOP_ID_W{1'b0}};
      eop_set_reg <= frame_set(item_frame, item_index);
      eop_tag_reg <= frame_tag(item_frame);
      eop_way_reg <= sel_way;
      eop_addr_reg <= sel_addr;
      eop_install_addr_reg <= sel_addr;
      eop_cpn_reg <= item_frame;
      eop_sharers_reg <= sel_sharers;
      eop_owner_reg <= sel_owner;
      eop_dirty_reg <= sel_dirty;
      eop_poison_reg <= sel_poison;
      eop_record_valid_reg <= sel_record_valid;
      eop_record_kind_reg <= sel_record_kind;
      eop_record_core_reg <= sel_record_core;
      eop_record_txn_reg <= sel_record_txn;
      eop_line_valid_reg <= sel_line_valid;
      eop_flit_reg <= hand_flit;

      if (window_op) begin
        eop_kind_reg <= window_kind;
        eop_id_reg   <= {{(EOP_ID_W - SWAP_SEQ_W) {1'b0}}, sel_slot};
        eop_set_reg  <= frame_set(sel_frame, sel_index);
        eop_tag_reg  <= frame_tag(sel_frame);
        eop_cpn_reg  <= sel_frame;
        // The way only counts when the own line has gone since the scan.
        // Without a reservation we give way 0, where the carried line is
        // placed if free and evicted otherwise.
        if (sel_exchange) begin
          eop_addr_reg <= {page_out, sel_index};
          if (!sel_own_reserved) begin
            eop_way_reg <= {WAY_W{1'b0}};
          end
        end
      end else if (item_op) begin
        eop_kind_reg <= item_kind;
        eop_id_reg   <= {item_side, item_index};
        eop_addr_reg <= {item_side ? page_in : page_out, item_index};
      end else if (trk_op) begin
        eop_kind_reg <= stream ? EOP_TRK_RESERVE : EOP_TRK_RELEASE;
      end else if (hand_op) begin
        eop_kind_reg <= EOP_REPLAY;
        eop_id_reg   <= {{(EOP_ID_W - 1) {1'b0}}, 1'b1};
      end else begin
        eop_kind_reg <= EOP_REPLAY;
        eop_flit_reg <= park_flit;
      end
    end
  end

  // The RAM gives its read data for one cycle only, so a window line is kept
  // here while its operation waits for the pipeline.
  reg window_read_reg;
  reg [LINE_BITS-1:0] line_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_read_reg <= 1'b0;
    end else begin
      window_read_reg <= window_op;
    end
    if (window_read_reg) begin
      line_hold_reg <= window_line;
    end
  end

  assign eop_line = window_read_reg ? window_line : line_hold_reg;
  assign eop_valid = eop_valid_reg;
  assign eop_kind = eop_kind_reg;
  assign eop_id = eop_id_reg;
  assign eop_set = eop_set_reg;
  assign eop_tag = eop_tag_reg;
  assign eop_way = eop_way_reg;
  assign eop_addr = eop_addr_reg;
  assign eop_install_addr = eop_install_addr_reg;
  assign eop_cpn = eop_cpn_reg;
  assign eop_sharers = eop_sharers_reg;
  assign eop_owner = eop_owner_reg;
  assign eop_dirty = eop_dirty_reg;
  assign eop_poison = eop_poison_reg;
  assign eop_record_valid = eop_record_valid_reg;
  assign eop_record_kind = eop_record_kind_reg;
  assign eop_record_core = eop_record_core_reg;
  assign eop_record_txn = eop_record_txn_reg;
  assign eop_line_valid = eop_line_valid_reg;
  assign eop_flit = eop_flit_reg;

endmodule
