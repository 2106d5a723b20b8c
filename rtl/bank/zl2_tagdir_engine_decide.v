// Decision of an engine operation at tag stage C. From the operation's C
// fields and the same tag, tracker and eviction buffer lookups as demand we
// decide what the operation writes this cycle and what its answer carries. An
// operation that cannot finish now is answered with retry.
module zl2_tagdir_engine_decide #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    c_fix,
    c_kind,
    c_way,
    c_sharers,
    c_owner,
    c_dirty,
    c_poison,
    c_record,
    c_line_valid,
    c_tag,
    hit,
    hit_way,
    hit_entry,
    way_valid,
    victim_found,
    victim_way,
    victim_entry,
    victim_needs_evict,
    victim_stuck,
    set_bad,
    trk_look_match,
    trk_look_miss_record,
    trk_look_index,
    trk_look_store,
    trk_look_core,
    trk_look_txn,
    trk_look_kind,
    store_free_valid,
    store_free_index,
    trk_resv_valid,
    trk_resv_index,
    ev_free_valid,
    ev_all_held,
    replay_free,
    dec_retry,
    dec_ok,
    dec_present,
    dec_way,
    dec_quarantined,
    dec_holds_way,
    dec_read,
    dec_ev_line,
    dec_record,
    dec_sharers,
    dec_owner,
    dec_dirty,
    dec_poison,
    dec_entry_write,
    dec_entry_way,
    dec_entry,
    dec_touch,
    dec_quarantine,
    dec_trk,
    dec_trk_index,
    dec_trk_state,
    dec_trk_store,
    dec_victim,
    dec_ev_tag,
    dec_ev_sharers,
    dec_ev_dirty,
    dec_ev_addr_valid,
    dec_ev_carried,
    dec_data_read,
    dec_data_write,
    dec_data_way
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;

  // Tracker states written here
  localparam [TRK_STATE_W-1:0] T_FREE = 4'd0;
  localparam [TRK_STATE_W-1:0] T_MISS = 4'd1;
  localparam [TRK_STATE_W-1:0] T_RESV = 4'd9;

  localparam REC_W = 1 + REQ_KIND_W + CORE_W + TXN_W;

  // Operation at C
  input c_fix;
  input [EOP_KIND_W-1:0] c_kind;
  input [WAY_W-1:0] c_way;
  input [NUM_CORES-1:0] c_sharers;
  input c_owner;
  input c_dirty;
  input c_poison;
  input [REC_W-1:0] c_record;
  input c_line_valid;
  input [TAG_W-1:0] c_tag;
  // Stage C lookups
  input hit;
  input [WAY_W-1:0] hit_way;
  input [TAG_ENTRY_W-1:0] hit_entry;
  input [WAYS-1:0] way_valid;
  input victim_found;
  input [WAY_W-1:0] victim_way;
  input [TAG_ENTRY_W-1:0] victim_entry;
  input victim_needs_evict;
  input victim_stuck;
  input set_bad;
  input trk_look_match;
  input trk_look_miss_record;
  input [TRK_W-1:0] trk_look_index;
  input trk_look_store;
  input [CORE_W-1:0] trk_look_core;
  input [TXN_W-1:0] trk_look_txn;
  input [REQ_KIND_W-1:0] trk_look_kind;
  // Record store slots
  input store_free_valid;
  input [TRK_W-1:0] store_free_index;
  input trk_resv_valid;
  input [TRK_W-1:0] trk_resv_index;
  input ev_free_valid;
  input ev_all_held;
  input replay_free;
  // Decision
  output dec_retry;
  output dec_ok;
  output dec_present;
  output [WAY_W-1:0] dec_way;
  output dec_quarantined;
  output dec_holds_way;
  output dec_read;
  output dec_ev_line;
  output [REC_W-1:0] dec_record;
  output [NUM_CORES-1:0] dec_sharers;
  output dec_owner;
  output dec_dirty;
  output dec_poison;
  output dec_entry_write;
  output [WAY_W-1:0] dec_entry_way;
  output [TAG_ENTRY_W-1:0] dec_entry;
  output dec_touch;
  output dec_quarantine;
  output dec_trk;
  output [TRK_W-1:0] dec_trk_index;
  output [TRK_STATE_W-1:0] dec_trk_state;
  output dec_trk_store;
  output dec_victim;
  output [TAG_W-1:0] dec_ev_tag;
  output [NUM_CORES-1:0] dec_ev_sharers;
  output dec_ev_dirty;
  output dec_ev_addr_valid;
  output dec_ev_carried;
  output dec_data_read;
  output dec_data_write;
  output [WAY_W-1:0] dec_data_way;

  wire c_record_valid = c_record[REC_W-1];
  wire record_open = trk_look_match && trk_look_miss_record;

  reg dec_retry;
  reg dec_ok;
  reg dec_present;
  reg [WAY_W-1:0] dec_way;
  reg dec_quarantined;
  reg dec_holds_way;
  reg dec_read;
  reg dec_ev_line;
  reg [REC_W-1:0] dec_record;
  reg [NUM_CORES-1:0] dec_sharers;
  reg dec_owner;
  reg dec_dirty;
  reg dec_poison;

  reg dec_entry_write;
  reg [WAY_W-1:0] dec_entry_way;
  reg [TAG_ENTRY_W-1:0] dec_entry;
  reg dec_touch;
  reg dec_quarantine;
  reg dec_trk;
  reg [TRK_W-1:0] dec_trk_index;
  reg [TRK_STATE_W-1:0] dec_trk_state;
  reg dec_trk_store;
  reg dec_victim;
  reg [TAG_W-1:0] dec_ev_tag;
  reg [NUM_CORES-1:0] dec_ev_sharers;
  reg dec_ev_dirty;
  reg dec_ev_addr_valid;
  reg dec_ev_carried;
  reg dec_data_read;
  reg dec_data_write;
  reg [WAY_W-1:0] dec_data_way;

  // A moved line or one that has no place, put in the eviction buffer
  task evict_line;
    begin
      dec_victim = 1'b1;
      dec_ev_tag = c_tag;
      dec_ev_sharers = c_sharers;
      dec_ev_dirty = c_dirty;
      dec_ev_addr_valid = 1'b1;
      dec_ev_line = 1'b1;
    end
  endtask

  // A moved pending-miss record takes a reserved store slot
  task install_record;
    begin
      dec_trk = 1'b1;
      dec_trk_store = 1'b1;
      dec_trk_index = trk_resv_index;
      dec_trk_state = T_MISS;
    end
  endtask

  always @(*) begin
    dec_retry = 1'b0;
    dec_ok = 1'b1;
    dec_present = 1'b0;
    dec_way = c_way;
    dec_quarantined = 1'b0;
    dec_holds_way = 1'b0;
    dec_read = 1'b0;
    dec_ev_line = 1'b0;
    dec_record = {REC_W{1'b0}};
    dec_sharers = {NUM_CORES{1'b0}};
    dec_owner = 1'b0;
    dec_dirty = 1'b0;
    dec_poison = 1'b0;
    dec_entry_write = 1'b0;
    dec_entry_way = c_way;
    dec_entry = {TAG_ENTRY_W{1'b0}};
    dec_touch = 1'b0;
    dec_quarantine = 1'b0;
    dec_trk = 1'b0;
    dec_trk_index = trk_resv_index;
    dec_trk_state = T_FREE;
    dec_trk_store = 1'b0;
    dec_victim = 1'b0;
    dec_ev_tag = victim_entry[E_TAG_LSB+:TAG_W];
    dec_ev_sharers = victim_entry[E_SHARERS_LSB+:NUM_CORES];
    dec_ev_dirty = victim_entry[E_DIRTY];
    dec_ev_addr_valid = 1'b0;
    dec_ev_carried = 1'b0;
    dec_data_read = 1'b0;
    dec_data_write = 1'b0;
    dec_data_way = c_way;

    if (c_fix) begin
      // Repair pass: the line already left its way, so only its sharers
      // are invalidated. The data is clean and never written.
      dec_record = c_record;
      dec_present = 1'b0;
      dec_holds_way = 1'b1;
      if (!ev_free_valid) begin
        dec_retry = 1'b1;
      end else begin
        dec_victim = 1'b1;
        dec_ev_tag = c_tag;
        dec_ev_sharers = c_sharers;
        dec_ev_dirty = 1'b0;
        dec_ev_addr_valid = 1'b1;
        dec_ev_line = 1'b1;
      end
    end else begin
      case (c_kind)
        EOP_SCAN: begin
          dec_present = hit && !set_bad;
          dec_record[REC_W-1] = record_open;
          dec_quarantined = set_bad;
        end

        EOP_RESERVE: begin
          if (set_bad) begin
            dec_ok = 1'b0;
            dec_quarantined = 1'b1;
          end else if (victim_stuck || (victim_needs_evict && ev_all_held)) begin
            dec_ok = 1'b0;
          end else if (!victim_found || (victim_needs_evict && !ev_free_valid)) begin
            dec_retry = 1'b1;
          end else begin
            dec_way = victim_way;
            dec_holds_way = 1'b1;
            if (victim_needs_evict) begin
              dec_victim = 1'b1;
              dec_data_read = 1'b1;
              dec_data_way = victim_way;
              dec_entry_write = 1'b1;
              dec_entry_way = victim_way;
            end
          end
        end

        EOP_EXTRACT: begin
          if (trk_look_match && !trk_look_miss_record) begin
            dec_retry = 1'b1;
          end else begin
            if (record_open) begin
              dec_record = {1'b1, trk_look_kind, trk_look_core, trk_look_txn};
              dec_trk = 1'b1;
              dec_trk_store = trk_look_store;
              dec_trk_index = trk_look_index;
              dec_trk_state = T_FREE;
            end
            if (set_bad) begin
              dec_ok = 1'b0;
              dec_quarantined = 1'b1;
            end else if (hit) begin
              dec_present = 1'b1;
              dec_way = hit_way;
              dec_holds_way = 1'b1;
              dec_read = 1'b1;
              dec_sharers = hit_entry[E_SHARERS_LSB+:NUM_CORES];
              dec_owner = hit_entry[E_OWNER];
              dec_dirty = hit_entry[E_DIRTY];
              dec_poison = hit_entry[E_POISON];
              dec_data_read = 1'b1;
              dec_data_way = hit_way;
              dec_entry_write = 1'b1;
              dec_entry_way = hit_way;
            end else begin
              dec_ok = 1'b0;
            end
          end
        end

        EOP_INSTALL, EOP_EVICT: begin
          if (c_record_valid) begin
            install_record();
          end
          if (c_line_valid && c_kind == EOP_INSTALL && !set_bad && !way_valid[c_way]) begin
            dec_entry_write = 1'b1;
            dec_entry[E_VALID] = 1'b1;
            dec_entry[E_TAG_LSB+:TAG_W] = c_tag;
            dec_entry[E_SHARERS_LSB+:NUM_CORES] = c_sharers;
            dec_entry[E_OWNER] = c_owner;
            dec_entry[E_DIRTY] = c_dirty;
            dec_entry[E_POISON] = c_poison;
            dec_touch = 1'b1;
            dec_data_write = 1'b1;
          end else if (c_line_valid) begin
            // No way for it here, such as a set quarantined meanwhile
            evict_line();
          end
          if ((c_record_valid && !trk_resv_valid) || (dec_victim && !ev_free_valid)) begin
            dec_retry = 1'b1;
          end
        end

        // Extraction and install of the carried line in one pass. The
        // carried record takes the entry or slot of the record it closes, or
        // a reserved slot, so the pass writes the tracker once.
        EOP_EXCHANGE: begin
          if (trk_look_match && !trk_look_miss_record) begin
            dec_retry = 1'b1;
          end else begin
            if (record_open) begin
              dec_record = {1'b1, trk_look_kind, trk_look_core, trk_look_txn};
              dec_trk = 1'b1;
              dec_trk_store = trk_look_store;
              dec_trk_index = trk_look_index;
              dec_trk_state = T_FREE;
            end
            if (c_record_valid) begin
              dec_trk = 1'b1;
              dec_trk_store = !record_open || trk_look_store;
              dec_trk_index = record_open ? trk_look_index : trk_resv_index;
              dec_trk_state = T_MISS;
            end
            if (set_bad) begin
              dec_ok = 1'b0;
              dec_quarantined = 1'b1;
            end else if (hit) begin
              dec_present = 1'b1;
              dec_way = hit_way;
              dec_holds_way = 1'b1;
              dec_read = 1'b1;
              dec_sharers = hit_entry[E_SHARERS_LSB+:NUM_CORES];
              dec_owner = hit_entry[E_OWNER];
              dec_dirty = hit_entry[E_DIRTY];
              dec_poison = hit_entry[E_POISON];
              dec_data_read = 1'b1;
              dec_data_way = hit_way;
              dec_entry_write = 1'b1;
              dec_entry_way = hit_way;
            end
            if (c_line_valid && !set_bad && (hit || !way_valid[c_way])) begin
              dec_entry_write = 1'b1;
              dec_entry[E_VALID] = 1'b1;
              dec_entry[E_TAG_LSB+:TAG_W] = c_tag;
              dec_entry[E_SHARERS_LSB+:NUM_CORES] = c_sharers;
              dec_entry[E_OWNER] = c_owner;
              dec_entry[E_DIRTY] = c_dirty;
              dec_entry[E_POISON] = c_poison;
              dec_touch = 1'b1;
              dec_data_write = 1'b1;
            end else if (c_line_valid) begin
              evict_line();
              dec_ev_carried = 1'b1;
            end
            if ((c_record_valid && !record_open && !trk_resv_valid)
                || (dec_victim && !ev_free_valid)) begin
              dec_retry = 1'b1;
            end
          end
        end

        EOP_QUARANTINE: begin
          dec_quarantine = 1'b1;
          if (c_record_valid) begin
            install_record();
            dec_retry = !trk_resv_valid;
          end
        end

        EOP_TRK_RESERVE: begin
          dec_trk = 1'b1;
          dec_trk_store = 1'b1;
          dec_trk_index = store_free_index;
          dec_trk_state = T_RESV;
          dec_retry = !store_free_valid;
        end

        EOP_TRK_RELEASE: begin
          dec_trk = trk_resv_valid;
          dec_trk_store = 1'b1;
          dec_trk_index = trk_resv_index;
          dec_trk_state = T_FREE;
        end

        EOP_REPLAY: begin
          dec_retry = !replay_free;
        end

        default: begin
          dec_ok = 1'b0;
        end
      endcase
    end
    if (dec_retry) begin
      dec_ok = 1'b0;
      dec_holds_way = 1'b0;
    end
  end

endmodule
