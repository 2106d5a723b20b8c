// Receive window of the line mover. Incoming MIG_LINE flits land in the slot
// named by their sequence number, so the two beats of a line may come in
// either order. Slots are offered for installation in sequence order and
// freed in that order too, up to two a cycle, because the sender reuses a
// slot number as soon as its window credit comes back.
module zl2_mig_window #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    restart,
    s_valid,
    s_flit,
    local_swap,
    local_frame,
    credit_valid,
    credit_count,
    handoff_valid,
    handoff_flit,
    end_valid,
    head_valid,
    head_slot,
    head_marker,
    head_take,
    head_skip,
    head_side,
    head_index,
    head_line_valid,
    head_quarantine,
    head_addr,
    head_sharers,
    head_owner,
    head_dirty,
    head_poison,
    head_record_valid,
    head_record_kind,
    head_record_core,
    head_record_txn,
    retry_slot,
    retry_side,
    retry_index,
    retry_line_valid,
    retry_quarantine,
    retry_addr,
    retry_sharers,
    retry_owner,
    retry_dirty,
    retry_poison,
    retry_record_valid,
    retry_record_kind,
    retry_record_core,
    retry_record_txn,
    rd_valid,
    rd_slot,
    rd_line,
    done_valid,
    done_slot,
    done_side,
    done_index,
    done_line,
    done_record,
    done2_valid,
    done2_slot,
    done2_side,
    done2_index,
    done2_line,
    done2_record,
    freed,
    freed_odd,
    freed_marker,
    freed2,
    freed2_odd,
    freed2_marker,
    empty,
    record_arrived
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  // Sequence numbers start again at 0 with every swap
  input restart;
  input s_valid;
  input [DF_W-1:0] s_flit;
  input local_swap;
  input [CPN_W-1:0] local_frame;
  output credit_valid;
  output [MIG_CREDIT_W-1:0] credit_count;
  output handoff_valid;
  output [CF_W-1:0] handoff_flit;
  output end_valid;
  output head_valid;
  output [SWAP_SEQ_W-1:0] head_slot;
  output head_marker;
  input head_take;
  // Taken without an operation, as a marker is
  input head_skip;
  output head_side;
  output [LINE_IN_PAGE_W-1:0] head_index;
  output head_line_valid;
  output head_quarantine;
  output [LINE_ADDR_W-1:0] head_addr;
  output [NUM_CORES-1:0] head_sharers;
  output head_owner;
  output head_dirty;
  output head_poison;
  output head_record_valid;
  output [REQ_KIND_W-1:0] head_record_kind;
  output [CORE_W-1:0] head_record_core;
  output [TXN_W-1:0] head_record_txn;
  // Slot of an operation handed back for another try
  input [SWAP_SEQ_W-1:0] retry_slot;
  output retry_side;
  output [LINE_IN_PAGE_W-1:0] retry_index;
  output retry_line_valid;
  output retry_quarantine;
  output [LINE_ADDR_W-1:0] retry_addr;
  output [NUM_CORES-1:0] retry_sharers;
  output retry_owner;
  output retry_dirty;
  output retry_poison;
  output retry_record_valid;
  output [REQ_KIND_W-1:0] retry_record_kind;
  output [CORE_W-1:0] retry_record_core;
  output [TXN_W-1:0] retry_record_txn;
  input rd_valid;
  input [SWAP_SEQ_W-1:0] rd_slot;
  output [LINE_BITS-1:0] rd_line;
  input done_valid;
  input [SWAP_SEQ_W-1:0] done_slot;
  output done_side;
  output [LINE_IN_PAGE_W-1:0] done_index;
  output done_line;
  output done_record;
  // Answers on the second channel
  input done2_valid;
  input [SWAP_SEQ_W-1:0] done2_slot;
  output done2_side;
  output [LINE_IN_PAGE_W-1:0] done2_index;
  output done2_line;
  output done2_record;
  output freed;
  output freed_odd;
  output freed_marker;
  output freed2;
  output freed2_odd;
  output freed2_marker;
  output empty;
  output record_arrived;

  localparam BEAT_COUNT_W = 2;
  localparam META_W = 1 + LINE_IN_PAGE_W + 1 + 1 + 1 + LINE_ADDR_W + NUM_CORES + 1 + 1 + 1 + 1
      + REQ_KIND_W + CORE_W + TXN_W;

  // Flit fields
  wire [DATA_AUX_W-1:0] aux = s_flit[RING_DATA_W+DH_AUX_LSB+:DATA_AUX_W];
  wire [MIG_SUB_W-1:0] sub = aux[MIG_SUB_LSB+:MIG_SUB_W];
  wire [CPN_W-1:0] flit_cpn = s_flit[RING_DATA_W+DH_CPN_LSB+:CPN_W];
  wire flit_beat = s_flit[RING_DATA_W+DH_BEAT_LSB];
  wire [SWAP_SEQ_W-1:0] flit_slot = aux[ML_SEQ_LSB+:SWAP_SEQ_W];
  wire flit_line = aux[ML_LINE_BIT];
  wire line_flit = s_valid && sub == MIG_LINE;
  wire [BEAT_COUNT_W-1:0] beats_needed = flit_line ? BEATS_PER_LINE[BEAT_COUNT_W-1:0] : 2'd1;

  wire [META_W-1:0] flit_meta = {
    local_swap && flit_cpn == local_frame,
    aux[ML_INDEX_LSB+:LINE_IN_PAGE_W],
    flit_line,
    aux[ML_QUARANTINE_BIT],
    aux[ML_LAST_BIT],
    s_flit[RING_DATA_W+DH_ADDR_LSB+:LINE_ADDR_W],
    aux[ML_SHARERS_LSB+:NUM_CORES],
    aux[ML_OWNER_BIT],
    aux[ML_DIRTY_BIT],
    aux[ML_POISON_BIT],
    aux[ML_RECORD_BIT],
    aux[ML_RECORD_KIND_LSB+:REQ_KIND_W],
    aux[ML_RECORD_CORE_LSB+:CORE_W],
    aux[ML_RECORD_TXN_LSB+:TXN_W]
  };

  assign credit_valid = s_valid && sub == MIG_LINE_CREDIT;
  assign credit_count = aux[MIG_CREDIT_LSB+:MIG_CREDIT_W];
  assign handoff_valid = s_valid && sub == MIG_HANDOFF;
  assign handoff_flit = s_flit[CF_W-1:0];
  assign end_valid = s_valid && sub == MIG_XFER_END;

  // Slot state
  reg [META_W-1:0] meta_reg[0:SWAP_WINDOW-1];
  reg [BEAT_COUNT_W-1:0] beats_reg[0:SWAP_WINDOW-1];
  reg [SWAP_WINDOW-1:0] full_reg;
  reg [SWAP_WINDOW-1:0] done_reg;
  reg [SWAP_SEQ_W-1:0] issue_ptr_reg;
  reg [SWAP_SEQ_W-1:0] free_ptr_reg;
  reg [SWAP_SEQ_W:0] pending_reg;

  wire free_now = pending_reg != {(SWAP_SEQ_W + 1) {1'b0}} && done_reg[free_ptr_reg];
  wire [SWAP_SEQ_W-1:0] free_next_ptr = free_ptr_reg + 1'b1;
  wire free2_now = free_now && pending_reg > {{SWAP_SEQ_W{1'b0}}, 1'b1} && done_reg[free_next_ptr];
  wire [BEAT_COUNT_W-1:0] beats_now = beats_reg[flit_slot] + 2'd1;
  wire complete_now = line_flit && beats_now == beats_needed;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      full_reg <= {SWAP_WINDOW{1'b0}};
      done_reg <= {SWAP_WINDOW{1'b0}};
      issue_ptr_reg <= {SWAP_SEQ_W{1'b0}};
      free_ptr_reg <= {SWAP_SEQ_W{1'b0}};
      pending_reg <= {(SWAP_SEQ_W + 1) {1'b0}};
    end else begin
      if (complete_now) begin
        full_reg[flit_slot] <= 1'b1;
      end
      if (done_valid) begin
        done_reg[done_slot] <= 1'b1;
      end
      if (done2_valid) begin
        done_reg[done2_slot] <= 1'b1;
      end
      if (head_take && (head_marker || head_skip)) begin
        done_reg[issue_ptr_reg] <= 1'b1;
      end
      if (head_take) begin
        issue_ptr_reg <= issue_ptr_reg + 1'b1;
      end
      if (free_now) begin
        full_reg[free_ptr_reg] <= 1'b0;
        done_reg[free_ptr_reg] <= 1'b0;
        free_ptr_reg <= free_next_ptr;
      end
      if (free2_now) begin
        full_reg[free_next_ptr] <= 1'b0;
        done_reg[free_next_ptr] <= 1'b0;
        free_ptr_reg <= free_next_ptr + 1'b1;
      end
      pending_reg <= pending_reg + {{SWAP_SEQ_W{1'b0}}, head_take} - {{SWAP_SEQ_W{1'b0}}, free_now}
          - {{SWAP_SEQ_W{1'b0}}, free2_now};
    end
  end

  always @(posedge clk) begin : slot_fill
    integer k;
    for (k = 0; k < SWAP_WINDOW; k = k + 1) begin
      if (!rst_n || restart) begin
        beats_reg[k] <= {BEAT_COUNT_W{1'b0}};
      end else if (line_flit && flit_slot == k[SWAP_SEQ_W-1:0]) begin
        beats_reg[k] <= complete_now ? {BEAT_COUNT_W{1'b0}} : beats_now;
      end
    end
    if (line_flit) begin
      meta_reg[flit_slot] <= flit_meta;
    end
  end

  // Head of the window
  wire [META_W-1:0] head_meta = meta_reg[issue_ptr_reg];

  assign head_slot = issue_ptr_reg;
  assign head_valid = full_reg[issue_ptr_reg] && pending_reg != SWAP_WINDOW[SWAP_SEQ_W:0];
  assign head_marker = head_meta[META_W-1-LINE_IN_PAGE_W-3];
  assign freed = free_now;
  assign freed_odd = meta_reg[free_ptr_reg][META_W-1-LINE_IN_PAGE_W];
  assign freed_marker = meta_reg[free_ptr_reg][META_W-1-LINE_IN_PAGE_W-3];
  assign freed2 = free2_now;
  assign freed2_odd = meta_reg[free_next_ptr][META_W-1-LINE_IN_PAGE_W];
  assign freed2_marker = meta_reg[free_next_ptr][META_W-1-LINE_IN_PAGE_W-3];
  assign record_arrived = complete_now && aux[ML_RECORD_BIT];
  assign empty = pending_reg == {(SWAP_SEQ_W + 1) {1'b0}} && full_reg == {SWAP_WINDOW{1'b0}};

  // Head slot and retry slot, looked up apart so that the head's lookup
  // starts at the issue pointer and not at the mover's choice of source
  assign {head_side, head_index, head_line_valid, head_quarantine} =
      head_meta[META_W-1-:LINE_IN_PAGE_W+3];
  assign {head_addr, head_sharers, head_owner, head_dirty, head_poison, head_record_valid,
          head_record_kind, head_record_core, head_record_txn} =
      head_meta[META_W-LINE_IN_PAGE_W-5:0];

  // A retried slot never holds a marker, so its marker bit is not read
  // verilator lint_off UNUSEDSIGNAL
  wire [META_W-1:0] retry_meta = meta_reg[retry_slot];
  // verilator lint_on UNUSEDSIGNAL
  assign {retry_side, retry_index, retry_line_valid, retry_quarantine} =
      retry_meta[META_W-1-:LINE_IN_PAGE_W+3];
  assign {retry_addr, retry_sharers, retry_owner, retry_dirty, retry_poison, retry_record_valid,
          retry_record_kind, retry_record_core, retry_record_txn} =
      retry_meta[META_W-LINE_IN_PAGE_W-5:0];

  // Slot of an answered operation
  wire [META_W-1:0] done_meta = meta_reg[done_slot];
  assign {done_side, done_index, done_line} = done_meta[META_W-1-:LINE_IN_PAGE_W+2];
  assign done_record = done_meta[REQ_KIND_W+CORE_W+TXN_W];

  wire [META_W-1:0] done2_meta = meta_reg[done2_slot];
  assign {done2_side, done2_index, done2_line} = done2_meta[META_W-1-:LINE_IN_PAGE_W+2];
  assign done2_record = done2_meta[REQ_KIND_W+CORE_W+TXN_W];

  // Line data, one RAM per ring beat
  genvar beat;
  generate
    for (beat = 0; beat < BEATS_PER_LINE; beat = beat + 1) begin : g_beat
      zl2_ram_1r1w #(
          .WIDTH(RING_DATA_W),
          .DEPTH(SWAP_WINDOW)
      ) u_ram (
          .clk(clk),
          .re(rd_valid),
          .raddr(rd_slot),
          .rdata(rd_line[beat*RING_DATA_W+:RING_DATA_W]),
          .we(line_flit && flit_line && flit_beat == beat),
          .waddr(flit_slot),
          .wdata(s_flit[RING_DATA_W-1:0])
      );
    end
  endgenerate

endmodule
