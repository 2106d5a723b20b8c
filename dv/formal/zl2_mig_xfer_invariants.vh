// Invariants of the line mover harness, for the unbounded proof

  localparam PHASE_W = 4;
  localparam [PHASE_W-1:0] PH_IDLE = 4'd0;
  localparam [PHASE_W-1:0] PH_SCAN = 4'd1;
  localparam [PHASE_W-1:0] PH_RESERVE = 4'd2;
  localparam [PHASE_W-1:0] PH_LOCK_SETTLE = 4'd3;
  localparam [PHASE_W-1:0] PH_STREAM = 4'd6;
  localparam [PHASE_W-1:0] PH_RELEASE = 4'd7;
  localparam [PHASE_W-1:0] PH_DRAIN = 4'd8;
  localparam [PHASE_W-1:0] PH_DONE = 4'd9;
  localparam SEQ_W = INDEX_W + 1;
  localparam CREDIT_W = SWAP_SEQ_W + 1;
  localparam RETRY_W = EOP_KIND_W + EOP_ID_W;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_PTR_W = 3;
  localparam QUEUE_COUNT_W = 4;
  // Both retry queues, the first channel's entries ahead of the second's
  localparam RETRY_DEPTH = 16;
  localparam RETRY_PTR_W = 4;
  localparam RETRY_COUNT_W = 5;
  localparam RETRY_ENTRIES = 2 * RETRY_DEPTH;
  localparam OUTQ_W = 4 + REQ_KIND_W + CORE_W + TXN_W + NUM_CORES + 4 + INDEX_W + LINE_BITS;
  localparam META_W = 4 + INDEX_W + LINE_ADDR_W + NUM_CORES + 4 + REQ_KIND_W + CORE_W + TXN_W;
  localparam TRK_COUNT_W = 6;
  localparam WINDOW = SWAP_WINDOW;
  localparam HALF = SWAP_WINDOW / 2;
  localparam TAG_BITS = INDEX_W + 2;

  // Meta fields of a window slot
  localparam META_SIDE = META_W - 1;
  localparam META_INDEX = META_W - 1 - INDEX_W;
  localparam META_LINE = META_W - 2 - INDEX_W;
  localparam META_QUARANTINE = META_W - 3 - INDEX_W;
  localparam META_MARKER = META_W - 4 - INDEX_W;
  localparam META_ADDR = META_W - 4 - INDEX_W - LINE_ADDR_W;
  localparam META_RECORD = REQ_KIND_W + CORE_W + TXN_W;

  // Fields of an outgoing queue entry
  localparam OUTQ_INDEX = LINE_BITS;
  localparam OUTQ_SIDE = LINE_BITS + INDEX_W;
  localparam OUTQ_RECORD = OUTQ_W - 4;
  localparam OUTQ_LINE = OUTQ_W - 3;
  localparam OUTQ_QUARANTINE = OUTQ_W - 2;
  localparam OUTQ_MARKER = OUTQ_W - 1;

  // Fields of a MIG lane flit
  localparam FLIT_AUX = RING_DATA_W + DH_AUX_LSB;

  function automatic [MIG_SUB_W-1:0] flit_sub;
    input [DF_W-1:0] flit;
    begin
      flit_sub = flit[FLIT_AUX+MIG_SUB_LSB+:MIG_SUB_W];
    end
  endfunction

  function automatic flit_is_line;
    input [DF_W-1:0] flit;
    begin
      flit_is_line = flit_sub(flit) == MIG_LINE;
    end
  endfunction

  function automatic flit_carries;
    input [DF_W-1:0] flit;
    begin
      flit_carries = flit_is_line(flit) && flit[FLIT_AUX+ML_LINE_BIT];
    end
  endfunction

  function automatic [INDEX_W:0] flit_line;
    input [DF_W-1:0] flit;
    begin
      flit_line = flit[RING_DATA_W+DH_ADDR_LSB+:INDEX_W+1];
    end
  endfunction

  function automatic [SWAP_SEQ_W-1:0] flit_seq;
    input [DF_W-1:0] flit;
    begin
      flit_seq = flit[FLIT_AUX+ML_SEQ_LSB+:SWAP_SEQ_W];
    end
  endfunction

  function automatic [CREDIT_W-1:0] flit_credit;
    input [DF_W-1:0] flit;
    begin
      flit_credit = flit_sub(flit) == MIG_LINE_CREDIT ? flit[FLIT_AUX+MIG_CREDIT_LSB+:MIG_CREDIT_W]
          : {CREDIT_W{1'b0}};
    end
  endfunction

  // A flit a sender may have made: a line, an empty line or a marker of its
  // own page, a credit return, or the end of its handoffs
  function automatic flit_legal;
    input [DF_W-1:0] flit;
    input sender;
    reg [DATA_AUX_W-1:0] aux;
    begin
      aux = flit[FLIT_AUX+:DATA_AUX_W];
      flit_legal = flit[RING_DATA_W+DH_BEAT_LSB] == 1'b0
          && ((flit_sub(flit) == MIG_LINE_CREDIT && flit_credit(flit) != 0
               && flit_credit(flit) <= WINDOW)
              || flit_sub(flit) == MIG_XFER_END
              || (flit_is_line(flit) && !aux[ML_QUARANTINE_BIT] && !aux[ML_RECORD_BIT]
                  && !(aux[ML_LAST_BIT] && aux[ML_LINE_BIT])
                  && (aux[ML_LAST_BIT]
                      || (flit_line(flit) == {sender, aux[ML_INDEX_LSB+:INDEX_W]}
                          && flit[RING_DATA_W+DH_ADDR_LSB+INDEX_W+1+:LINE_ADDR_W-INDEX_W-1] == 0
                          && (!aux[ML_LINE_BIT]
                              || flit[TAG_BITS-1:0] == {1'b1, flit_line(flit)})))));
    end
  endfunction

  // Distance from a read pointer, one bit wider than the pointer
  function automatic [QUEUE_COUNT_W-1:0] queue_offset;
    input [QUEUE_PTR_W-1:0] slot;
    input [QUEUE_PTR_W-1:0] head;
    reg [QUEUE_PTR_W-1:0] distance;
    begin
      distance = slot - head;
      queue_offset = {1'b0, distance};
    end
  endfunction

  function automatic [RETRY_COUNT_W-1:0] retry_offset;
    input [RETRY_PTR_W-1:0] slot;
    input [RETRY_PTR_W-1:0] head;
    reg [RETRY_PTR_W-1:0] distance;
    begin
      distance = slot - head;
      retry_offset = {1'b0, distance};
    end
  endfunction

  function automatic [SWAP_SEQ_W:0] window_offset;
    input [SWAP_SEQ_W-1:0] slot;
    input [SWAP_SEQ_W-1:0] head;
    reg [SWAP_SEQ_W-1:0] distance;
    begin
      distance = slot - head;
      window_offset = {1'b0, distance};
    end
  endfunction

  // Answer kinds that take a line out of the frame, and window operations
  function automatic kind_out;
    input [EOP_KIND_W-1:0] kind;
    begin
      kind_out = kind == EOP_EXTRACT || kind == EOP_EXCHANGE;
    end
  endfunction

  function automatic kind_window;
    input [EOP_KIND_W-1:0] kind;
    begin
      kind_window = kind == EOP_INSTALL || kind == EOP_EVICT || kind == EOP_EXCHANGE
          || kind == EOP_QUARANTINE;
    end
  endfunction

  // A window entry that the sender paid a credit for: a marker, or a line
  // of the sender's own parity in a split stream
  function automatic takes_credit;
    input marker;
    input index_low;
    input sender;
    begin
      takes_credit = marker || empty != 2'b00 || index_low == sender;
    end
  endfunction

  // Operation names: own side and an index, or a window slot
  function automatic id_legal;
    input [EOP_KIND_W-1:0] kind;
    input [EOP_ID_W-1:0] id;
    begin
      id_legal = kind_window(kind) ? id[EOP_ID_W-1:SWAP_SEQ_W] == 0 : id[EOP_ID_W-1:INDEX_W] == 0;
    end
  endfunction

  // A flit of this kind may be in transit from sender to receiver
  function automatic flit_when;
    input [DF_W-1:0] flit;
    input sender_streaming;
    input sender_started;
    input receiver_streaming;
    input sender_unlocking;
    input receiver_end;
    begin
      case (flit_sub(flit))
        MIG_LINE: flit_when = sender_streaming;
        MIG_LINE_CREDIT: flit_when = sender_started && receiver_streaming;
        MIG_XFER_END: flit_when = sender_unlocking && !receiver_end;
        default: flit_when = 1'b0;
      endcase
    end
  endfunction

  // An operation of this kind may be outstanding in this step of the engine
  function automatic kind_in_step;
    input [EOP_KIND_W-1:0] kind;
    input [STEP_W-1:0] step;
    input issued;
    input [PHASE_W-1:0] phase;
    begin
      case (kind)
        EOP_SCAN: kind_in_step = issued && step == STEP_SCAN && phase == PH_SCAN;
        EOP_RESERVE: kind_in_step = issued && step == STEP_RESERVE && phase == PH_RESERVE;
        EOP_EXTRACT, EOP_EXCHANGE, EOP_INSTALL, EOP_EVICT:
        kind_in_step = issued && step == STEP_STREAM && phase == PH_STREAM;
        default: kind_in_step = 1'b0;
      endcase
    end
  endfunction

  // Probes of both movers, connected by the sby script after flattening
  wire [PHASE_W-1:0] phase_p[0:1];
  wire [XF_OP_W-1:0] op_p[0:1];
  wire [1:0] running_p;
  wire [1:0] lock_p[0:1];
  wire [3:0] settle_p[0:1];
  wire [1:0] settled_p;
  wire [1:0] drained_p;
  wire [1:0] lock_busy_p[0:1];
  wire [1:0] fail_p;
  wire [1:0] abort_p;
  wire [1:0] local_p;
  wire [1:0] install_p;
  wire [1:0] empty_p[0:1];
  wire [SEQ_W:0] seq_p[0:1];
  wire [LPP-1:0] partner_vector_p[0:1];
  wire [CPN_W-1:0] frame_p[0:1];
  wire [CPN_W-1:0] partner_frame_p[0:1];
  wire [EP_W-1:0] partner_ep_p[0:1];
  wire [PAGE_W-1:0] page_out_p[0:1];
  wire [PAGE_W-1:0] page_in_p[0:1];
  wire [4*TRK_COUNT_W-1:0] trk_p[0:1];
  wire [TRK_COUNT_W-1:0] records_seen_p[0:1];
  wire [4:0] inflight_p[0:1];
  wire [CREDIT_W-1:0] credits_p[0:1];
  wire [3:0] extract_pending_p[0:1];
  wire [CREDIT_W-1:0] own_out_p[0:1];
  wire [1:0] rx_last_p[0:1];
  wire [1:0] rx_end_p;
  wire [RETRY_W-1:0] retry_slot_p[0:2*RETRY_ENTRIES-1];
  wire [RETRY_PTR_W-1:0] retry_read_p[0:3];
  wire [RETRY_PTR_W-1:0] retry_write_p[0:3];
  wire [RETRY_COUNT_W-1:0] retry_count_p[0:3];
  wire [META_W-1:0] meta_p[0:2*WINDOW-1];
  wire [1:0] beats_p[0:2*WINDOW-1];
  wire [LINE_BITS-1:0] mem_p[0:2*WINDOW-1];
  wire [LINE_BITS-1:0] rdata_p[0:1];
  wire [WINDOW-1:0] full_p[0:1];
  wire [WINDOW-1:0] done_p[0:1];
  wire [SWAP_SEQ_W-1:0] issue_p[0:1];
  wire [SWAP_SEQ_W-1:0] free_p[0:1];
  wire [SWAP_SEQ_W:0] pending_p[0:1];
  wire [LPP-1:0] present_p[0:2*2-1];
  wire [LPP-1:0] vacated_p[0:2*2-1];
  wire [LPP-1:0] quarantine_p[0:2*2-1];
  wire [LPP-1:0] rsv_valid_p[0:2*2-1];
  wire [LPP-1:0] fix_p[0:1];
  wire [LPP-1:0] fixed_p[0:1];
  wire [1:0] window_read_p;
  wire [LINE_BITS-1:0] line_hold_p[0:1];
  wire [1:0] window_read2_p;
  wire [LINE_BITS-1:0] line_hold2_p[0:1];
  wire [OUTQ_W-1:0] outq_slot_p[0:2*QUEUE_DEPTH-1];
  wire [QUEUE_PTR_W-1:0] outq_read_p[0:1];
  wire [QUEUE_PTR_W-1:0] outq_write_p[0:1];
  wire [QUEUE_COUNT_W-1:0] outq_count_p[0:1];
  wire [1:0] markers_p[0:1];
  wire [CREDIT_W-1:0] credit_return_p[0:1];
  wire [1:0] tx_beat_p;
  wire [SWAP_SEQ_W-1:0] tx_seq_p[0:1];
  wire [1:0] out_valid_p;
  wire [DF_W-1:0] out_flit_p[0:1];
  wire [1:0] end_sent_p;
  wire [1:0] rx_valid_p;
  wire [DF_W-1:0] rx_flit_p[0:1];
  wire [4*2-1:0] park_count_p[0:1];

  genvar gp;
  genvar gk;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_probe
      (* keep *) wire [PHASE_W-1:0] phase_probe;
      (* keep *) wire [XF_OP_W-1:0] op_probe;
      (* keep *) wire running_probe;
      (* keep *) wire [1:0] lock_probe;
      (* keep *) wire [3:0] settle_probe;
      (* keep *) wire settled_probe;
      (* keep *) wire drained_probe;
      (* keep *) wire [1:0] lock_busy_probe;
      (* keep *) wire fail_probe;
      (* keep *) wire abort_probe;
      (* keep *) wire local_probe;
      (* keep *) wire install_probe;
      (* keep *) wire [1:0] empty_probe;
      (* keep *) wire [SEQ_W:0] seq_probe;
      (* keep *) wire [LPP-1:0] partner_vector_probe;
      (* keep *) wire [CPN_W-1:0] frame_probe;
      (* keep *) wire [CPN_W-1:0] partner_frame_probe;
      (* keep *) wire [EP_W-1:0] partner_ep_probe;
      (* keep *) wire [PAGE_W-1:0] page_out_probe;
      (* keep *) wire [PAGE_W-1:0] page_in_probe;
      (* keep *) wire [TRK_COUNT_W-1:0] trk_issued_probe;
      (* keep *) wire [TRK_COUNT_W-1:0] trk_reserved_probe;
      (* keep *) wire [TRK_COUNT_W-1:0] trk_used_probe;
      (* keep *) wire [TRK_COUNT_W-1:0] trk_claimed_probe;
      (* keep *) wire [TRK_COUNT_W-1:0] records_seen_probe;
      (* keep *) wire [4:0] inflight_probe;
      (* keep *) wire [CREDIT_W-1:0] credits_probe;
      (* keep *) wire [3:0] extract_pending_probe;
      (* keep *) wire [CREDIT_W-1:0] own_out_probe;
      (* keep *) wire [1:0] rx_last_probe;
      (* keep *) wire rx_end_probe;
      (* keep *) wire [RETRY_PTR_W-1:0] retry_read_probe;
      (* keep *) wire [RETRY_PTR_W-1:0] retry_write_probe;
      (* keep *) wire [RETRY_COUNT_W-1:0] retry_count_probe;
      (* keep *) wire [RETRY_PTR_W-1:0] retry2_read_probe;
      (* keep *) wire [RETRY_PTR_W-1:0] retry2_write_probe;
      (* keep *) wire [RETRY_COUNT_W-1:0] retry2_count_probe;
      (* keep *) wire [LINE_BITS-1:0] rdata_probe;
      (* keep *) wire [WINDOW-1:0] full_probe;
      (* keep *) wire [WINDOW-1:0] done_probe;
      (* keep *) wire [SWAP_SEQ_W-1:0] issue_probe;
      (* keep *) wire [SWAP_SEQ_W-1:0] free_probe;
      (* keep *) wire [SWAP_SEQ_W:0] pending_probe;
      (* keep *) wire [LPP-1:0] present0_probe;
      (* keep *) wire [LPP-1:0] present1_probe;
      (* keep *) wire [LPP-1:0] vacated0_probe;
      (* keep *) wire [LPP-1:0] vacated1_probe;
      (* keep *) wire [LPP-1:0] quarantine0_probe;
      (* keep *) wire [LPP-1:0] quarantine1_probe;
      (* keep *) wire [LPP-1:0] rsv_valid0_probe;
      (* keep *) wire [LPP-1:0] rsv_valid1_probe;
      (* keep *) wire [LPP-1:0] fix_probe;
      (* keep *) wire [LPP-1:0] fixed_probe;
      (* keep *) wire window_read_probe;
      (* keep *) wire [LINE_BITS-1:0] line_hold_probe;
      (* keep *) wire window_read2_probe;
      (* keep *) wire [LINE_BITS-1:0] line_hold2_probe;
      (* keep *) wire [QUEUE_PTR_W-1:0] outq_read_probe;
      (* keep *) wire [QUEUE_PTR_W-1:0] outq_write_probe;
      (* keep *) wire [QUEUE_COUNT_W-1:0] outq_count_probe;
      (* keep *) wire [1:0] markers_probe;
      (* keep *) wire [CREDIT_W-1:0] credit_return_probe;
      (* keep *) wire tx_beat_probe;
      (* keep *) wire [SWAP_SEQ_W-1:0] tx_seq_probe;
      (* keep *) wire out_valid_probe;
      (* keep *) wire [DF_W-1:0] out_flit_probe;
      (* keep *) wire end_sent_probe;
      (* keep *) wire rx_valid_probe;
      (* keep *) wire [DF_W-1:0] rx_flit_probe;
      (* keep *) wire [1:0] park_count_probe;
      (* keep *) wire [1:0] park_held_probe;
      (* keep *) wire [1:0] hand_count_probe;
      (* keep *) wire [1:0] hand_held_probe;

      assign phase_p[gp] = phase_probe;
      assign op_p[gp] = op_probe;
      assign running_p[gp] = running_probe;
      assign lock_p[gp] = lock_probe;
      assign settle_p[gp] = settle_probe;
      assign settled_p[gp] = settled_probe;
      assign drained_p[gp] = drained_probe;
      assign lock_busy_p[gp] = lock_busy_probe;
      assign fail_p[gp] = fail_probe;
      assign abort_p[gp] = abort_probe;
      assign local_p[gp] = local_probe;
      assign install_p[gp] = install_probe;
      assign empty_p[gp] = empty_probe;
      assign seq_p[gp] = seq_probe;
      assign partner_vector_p[gp] = partner_vector_probe;
      assign frame_p[gp] = frame_probe;
      assign partner_frame_p[gp] = partner_frame_probe;
      assign partner_ep_p[gp] = partner_ep_probe;
      assign page_out_p[gp] = page_out_probe;
      assign page_in_p[gp] = page_in_probe;
      assign trk_p[gp] = {trk_issued_probe, trk_reserved_probe, trk_used_probe, trk_claimed_probe};
      assign records_seen_p[gp] = records_seen_probe;
      assign inflight_p[gp] = inflight_probe;
      assign credits_p[gp] = credits_probe;
      assign extract_pending_p[gp] = extract_pending_probe;
      assign own_out_p[gp] = own_out_probe;
      assign rx_last_p[gp] = rx_last_probe;
      assign rx_end_p[gp] = rx_end_probe;
      assign retry_read_p[gp*2+0] = retry_read_probe;
      assign retry_write_p[gp*2+0] = retry_write_probe;
      assign retry_count_p[gp*2+0] = retry_count_probe;
      assign retry_read_p[gp*2+1] = retry2_read_probe;
      assign retry_write_p[gp*2+1] = retry2_write_probe;
      assign retry_count_p[gp*2+1] = retry2_count_probe;
      assign rdata_p[gp] = rdata_probe;
      assign full_p[gp] = full_probe;
      assign done_p[gp] = done_probe;
      assign issue_p[gp] = issue_probe;
      assign free_p[gp] = free_probe;
      assign pending_p[gp] = pending_probe;
      assign present_p[gp*2+0] = present0_probe;
      assign present_p[gp*2+1] = present1_probe;
      assign vacated_p[gp*2+0] = vacated0_probe;
      assign vacated_p[gp*2+1] = vacated1_probe;
      assign quarantine_p[gp*2+0] = quarantine0_probe;
      assign quarantine_p[gp*2+1] = quarantine1_probe;
      assign rsv_valid_p[gp*2+0] = rsv_valid0_probe;
      assign rsv_valid_p[gp*2+1] = rsv_valid1_probe;
      assign fix_p[gp] = fix_probe;
      assign fixed_p[gp] = fixed_probe;
      assign window_read_p[gp] = window_read_probe;
      assign line_hold_p[gp] = line_hold_probe;
      assign window_read2_p[gp] = window_read2_probe;
      assign line_hold2_p[gp] = line_hold2_probe;
      assign outq_read_p[gp] = outq_read_probe;
      assign outq_write_p[gp] = outq_write_probe;
      assign outq_count_p[gp] = outq_count_probe;
      assign markers_p[gp] = markers_probe;
      assign credit_return_p[gp] = credit_return_probe;
      assign tx_beat_p[gp] = tx_beat_probe;
      assign tx_seq_p[gp] = tx_seq_probe;
      assign out_valid_p[gp] = out_valid_probe;
      assign out_flit_p[gp] = out_flit_probe;
      assign end_sent_p[gp] = end_sent_probe;
      assign rx_valid_p[gp] = rx_valid_probe;
      assign rx_flit_p[gp] = rx_flit_probe;
      assign park_count_p[gp] = {park_count_probe, park_held_probe, hand_count_probe, hand_held_probe};

      for (gk = 0; gk < QUEUE_DEPTH; gk = gk + 1) begin : g_queue
        (* keep *) wire [OUTQ_W-1:0] outq_probe;

        assign outq_slot_p[gp*QUEUE_DEPTH+gk] = outq_probe;
      end

      for (gk = 0; gk < RETRY_DEPTH; gk = gk + 1) begin : g_retry
        (* keep *) wire [RETRY_W-1:0] retry_probe;
        (* keep *) wire [RETRY_W-1:0] retry2_probe;

        assign retry_slot_p[gp*RETRY_ENTRIES+gk] = retry_probe;
        assign retry_slot_p[gp*RETRY_ENTRIES+RETRY_DEPTH+gk] = retry2_probe;
      end

      for (gk = 0; gk < WINDOW; gk = gk + 1) begin : g_slot
        (* keep *) wire [META_W-1:0] meta_probe;
        (* keep *) wire [1:0] beats_probe;
        (* keep *) wire [LINE_BITS-1:0] mem_probe;

        assign meta_p[gp*WINDOW+gk] = meta_probe;
        assign beats_p[gp*WINDOW+gk] = beats_probe;
        assign mem_p[gp*WINDOW+gk] = mem_probe;
      end
    end
  endgenerate

  // Derived state of each bank
  (* keep *) reg [1:0] taken_cmd;
  (* keep *) reg [1:0] stream_started;
  reg [1:0] unlocking;
  reg [1:0] stream_over;
  reg [1:0] split_p;
  reg [1:0] parity_p;
  (* keep *) reg [QUEUE_COUNT_W-1:0] answers_full[0:1];
  (* keep *) reg [QUEUE_COUNT_W-1:0] outs_open[0:1];
  (* keep *) reg [RETRY_ENTRIES-1:0] retry_live[0:1];
  (* keep *) reg [QUEUE_DEPTH-1:0] outq_live[0:1];
  (* keep *) reg [WINDOW-1:0] consumed[0:1];
  (* keep *) reg [WINDOW-1:0] slot_issued[0:1];
  reg [WINDOW-1:0] slot_waiting[0:1];
  reg [SWAP_SEQ_W:0] occupied[0:1];
  integer vb;
  integer vk;

  always @(*) begin
    for (vb = 0; vb < 2; vb = vb + 1) begin
      taken_cmd[vb] = step_reg[vb] != STEP_SCAN || issued_reg[vb];
      stream_started[vb] = step_reg[vb] > STEP_STREAM || (step_reg[vb] == STEP_STREAM
                                                          && issued_reg[vb]);
      stream_over[vb] = step_reg[vb] > STEP_STREAM;
      unlocking[vb] = (step_reg[vb] == STEP_UNLOCK && issued_reg[vb]) || step_reg[vb] == STEP_END;
      split_p[vb] = empty == 2'b00;
      parity_p[vb] = vb[0];

      answers_full[vb] = {QUEUE_COUNT_W{1'b0}};
      outs_open[vb] = {QUEUE_COUNT_W{1'b0}};
      for (vk = 0; vk < ANSWER_SLOTS; vk = vk + 1) begin
        if (slot_full_reg[vb][vk]) begin
          answers_full[vb] = answers_full[vb] + 1'b1;
          if (kind_out(slot_kind_reg[vb][vk])) outs_open[vb] = outs_open[vb] + 1'b1;
        end
      end
      if (eop_valid[vb] && kind_out(eop_kind[vb])) outs_open[vb] = outs_open[vb] + 1'b1;

      for (vk = 0; vk < QUEUE_DEPTH; vk = vk + 1) begin
        outq_live[vb][vk] = queue_offset(vk[QUEUE_PTR_W-1:0], outq_read_p[vb]) < outq_count_p[vb];
      end
      for (vk = 0; vk < RETRY_ENTRIES; vk = vk + 1) begin
        retry_live[vb][vk] = retry_offset(vk[RETRY_PTR_W-1:0], retry_read_p[vb*2+vk/RETRY_DEPTH])
            < retry_count_p[vb*2+vk/RETRY_DEPTH];
        if (retry_live[vb][vk] && kind_out(retry_slot_p[vb*RETRY_ENTRIES+vk][RETRY_W-1-:EOP_KIND_W])) begin
          outs_open[vb] = outs_open[vb] + 1'b1;
        end
      end

      // A window slot is consumed once the pipeline has taken its operation
      // for good
      occupied[vb] = {(SWAP_SEQ_W + 1) {1'b0}};
      for (vk = 0; vk < WINDOW; vk = vk + 1) begin
        consumed[vb][vk] = done_p[vb][vk];
        slot_issued[vb][vk] = window_offset(vk[SWAP_SEQ_W-1:0], free_p[vb]) < pending_p[vb];
        slot_waiting[vb][vk] = full_p[vb][vk] && !slot_issued[vb][vk];
        if (full_p[vb][vk]) occupied[vb] = occupied[vb] + 1'b1;
      end
      for (vk = 0; vk < ANSWER_SLOTS; vk = vk + 1) begin
        if (slot_full_reg[vb][vk] && !slot_retry_reg[vb][vk]
            && kind_window(slot_kind_reg[vb][vk])) begin
          consumed[vb][slot_id_reg[vb][vk][SWAP_SEQ_W-1:0]] = 1'b1;
        end
      end
    end
  end

  // Outstanding operations of each window slot and of each own line index
  (* keep *) reg [3:0] slot_ops[0:2*WINDOW-1];
  (* keep *) reg [3:0] index_ops[0:2*LPP-1];
  (* keep *) reg [3:0] item_ops[0:2*LPP-1];
  (* keep *) reg [2*LPP-1:0] index_extracts;
  (* keep *) reg [2*LPP-1:0] index_taken;
  (* keep *) reg [2*LPP-1:0] index_exchanged;
  integer vo;

  // Own line index that an extraction or an exchange takes out
  function automatic op_takes_out;
    input [EOP_KIND_W-1:0] kind;
    input [EOP_ID_W-1:0] id;
    input [WINDOW*INDEX_W-1:0] slot_indexes;
    input [INDEX_W-1:0] index;
    begin
      op_takes_out = (kind == EOP_EXTRACT && id[INDEX_W-1:0] == index)
          || (kind == EOP_EXCHANGE && slot_indexes[id[SWAP_SEQ_W-1:0]*INDEX_W+:INDEX_W] == index);
    end
  endfunction

  function automatic op_item;
    input [EOP_KIND_W-1:0] kind;
    input [EOP_ID_W-1:0] id;
    input [INDEX_W-1:0] index;
    begin
      op_item = (kind == EOP_SCAN || kind == EOP_RESERVE || kind == EOP_EXTRACT)
          && id[INDEX_W-1:0] == index;
    end
  endfunction
  integer wb;
  integer wk;
  reg [WINDOW*INDEX_W-1:0] slot_indexes[0:1];
  (* keep *) reg [WINDOW*EOP_KIND_W-1:0] slot_kinds[0:1];
  (* keep *) reg [WINDOW-1:0] slot_kind_bad[0:1];
  reg [INDEX_W-1:0] kind_index;
  reg kind_exchange;

  always @(*) begin
    for (wb = 0; wb < 2; wb = wb + 1) begin
      for (wk = 0; wk < WINDOW; wk = wk + 1) begin
        slot_indexes[wb][wk*INDEX_W+:INDEX_W] = meta_p[wb*WINDOW+wk][META_INDEX+:INDEX_W];
        // The operation the mover builds for the slot, as it would now
        kind_index = meta_p[wb*WINDOW+wk][META_INDEX+:INDEX_W];
        kind_exchange = split_p[wb] && kind_index[0] != wb[0]
            && (!meta_p[wb*WINDOW+wk][META_LINE] || rsv_valid_p[wb*2+0][kind_index]
                || present_p[wb*2+0][kind_index])
            && !fixed_p[wb][kind_index];
        slot_kinds[wb][wk*EOP_KIND_W+:EOP_KIND_W] = kind_exchange ? EOP_EXCHANGE
            : meta_p[wb*WINDOW+wk][META_LINE] && !rsv_valid_p[wb*2+0][kind_index] ? EOP_EVICT
            : EOP_INSTALL;
      end
      slot_kind_bad[wb] = {WINDOW{1'b0}};
      if (eop_valid[wb] && kind_window(eop_kind[wb])
          && eop_kind[wb] != slot_kinds[wb][eop_id[wb][SWAP_SEQ_W-1:0]*EOP_KIND_W+:EOP_KIND_W]) begin
        slot_kind_bad[wb][0] = 1'b1;
      end
      if (eop2_valid[wb]
          && slot_kinds[wb][eop2_id[wb][SWAP_SEQ_W-1:0]*EOP_KIND_W+:EOP_KIND_W] != EOP_INSTALL) begin
        slot_kind_bad[wb][3] = 1'b1;
      end
      for (vo = 0; vo < ANSWER_SLOTS; vo = vo + 1) begin
        if (slot_full_reg[wb][vo] && kind_window(slot_kind_reg[wb][vo])
            && slot_kind_reg[wb][vo]
               != slot_kinds[wb][slot_id_reg[wb][vo][SWAP_SEQ_W-1:0]*EOP_KIND_W+:EOP_KIND_W]) begin
          slot_kind_bad[wb][1] = 1'b1;
        end
      end
      for (vo = 0; vo < RETRY_ENTRIES; vo = vo + 1) begin
        if (retry_live[wb][vo] && kind_window(retry_slot_p[wb*RETRY_ENTRIES+vo][RETRY_W-1-:EOP_KIND_W])
            && retry_slot_p[wb*RETRY_ENTRIES+vo][RETRY_W-1-:EOP_KIND_W]
               != slot_kinds[wb][retry_slot_p[wb*RETRY_ENTRIES+vo][SWAP_SEQ_W-1:0]*EOP_KIND_W+:EOP_KIND_W]) begin
          slot_kind_bad[wb][2] = 1'b1;
        end
      end
      for (wk = 0; wk < WINDOW; wk = wk + 1) begin
        slot_ops[wb*WINDOW+wk] = {3'd0, eop_valid[wb] && kind_window(eop_kind[wb])
                                  && eop_id[wb][SWAP_SEQ_W-1:0] == wk}
            + {3'd0, eop2_valid[wb] && eop2_id[wb][SWAP_SEQ_W-1:0] == wk};
        for (vo = 0; vo < ANSWER_SLOTS; vo = vo + 1) begin
          slot_ops[wb*WINDOW+wk] = slot_ops[wb*WINDOW+wk]
              + {3'd0, slot_full_reg[wb][vo] && kind_window(slot_kind_reg[wb][vo])
                 && slot_id_reg[wb][vo][SWAP_SEQ_W-1:0] == wk};
        end
        for (vo = 0; vo < RETRY_ENTRIES; vo = vo + 1) begin
          slot_ops[wb*WINDOW+wk] = slot_ops[wb*WINDOW+wk]
              + {3'd0, retry_live[wb][vo]
                 && kind_window(retry_slot_p[wb*RETRY_ENTRIES+vo][RETRY_W-1-:EOP_KIND_W])
                 && retry_slot_p[wb*RETRY_ENTRIES+vo][SWAP_SEQ_W-1:0] == wk};
        end
      end
      for (wk = 0; wk < LPP; wk = wk + 1) begin
        // Taken by the pipeline for good, not yet answered
        index_taken[wb*LPP+wk] = 1'b0;
        index_exchanged[wb*LPP+wk] = 1'b0;
        for (vo = 0; vo < ANSWER_SLOTS; vo = vo + 1) begin
          if (slot_full_reg[wb][vo] && !slot_retry_reg[wb][vo]
              && op_takes_out(slot_kind_reg[wb][vo], slot_id_reg[wb][vo], slot_indexes[wb], wk)) begin
            index_taken[wb*LPP+wk] = 1'b1;
            if (slot_kind_reg[wb][vo] == EOP_EXCHANGE) index_exchanged[wb*LPP+wk] = 1'b1;
          end
        end
        index_ops[wb*LPP+wk] = {3'd0, eop_valid[wb] && op_takes_out(eop_kind[wb], eop_id[wb], slot_indexes[wb], wk)};
        item_ops[wb*LPP+wk] = {3'd0, eop_valid[wb] && op_item(eop_kind[wb], eop_id[wb], wk)};
        index_extracts[wb*LPP+wk] = eop_valid[wb] && eop_kind[wb] == EOP_EXTRACT
            && eop_id[wb][INDEX_W-1:0] == wk;
        for (vo = 0; vo < ANSWER_SLOTS; vo = vo + 1) begin
          index_ops[wb*LPP+wk] = index_ops[wb*LPP+wk] + {3'd0, slot_full_reg[wb][vo]
              && op_takes_out(slot_kind_reg[wb][vo], slot_id_reg[wb][vo], slot_indexes[wb], wk)};
          item_ops[wb*LPP+wk] = item_ops[wb*LPP+wk] + {3'd0, slot_full_reg[wb][vo]
              && op_item(slot_kind_reg[wb][vo], slot_id_reg[wb][vo], wk)};
          if (slot_full_reg[wb][vo] && slot_kind_reg[wb][vo] == EOP_EXTRACT
              && slot_id_reg[wb][vo][INDEX_W-1:0] == wk) begin
            index_extracts[wb*LPP+wk] = 1'b1;
          end
        end
        for (vo = 0; vo < RETRY_ENTRIES; vo = vo + 1) begin
          index_ops[wb*LPP+wk] = index_ops[wb*LPP+wk] + {3'd0, retry_live[wb][vo]
              && op_takes_out(retry_slot_p[wb*RETRY_ENTRIES+vo][RETRY_W-1-:EOP_KIND_W],
                              retry_slot_p[wb*RETRY_ENTRIES+vo][EOP_ID_W-1:0], slot_indexes[wb], wk)};
          item_ops[wb*LPP+wk] = item_ops[wb*LPP+wk] + {3'd0, retry_live[wb][vo]
              && op_item(retry_slot_p[wb*RETRY_ENTRIES+vo][RETRY_W-1-:EOP_KIND_W],
                         retry_slot_p[wb*RETRY_ENTRIES+vo][EOP_ID_W-1:0], wk)};
          if (retry_live[wb][vo]
              && retry_slot_p[wb*RETRY_ENTRIES+vo][RETRY_W-1-:EOP_KIND_W] == EOP_EXTRACT
              && retry_slot_p[wb*RETRY_ENTRIES+vo][INDEX_W-1:0] == wk) begin
            index_extracts[wb*LPP+wk] = 1'b1;
          end
        end
      end
    end
  end

  // Lines in flight, counted where they are
  (* keep *) reg [5:0] carry_count[0:LINES-1];
  (* keep *) reg [5:0] where_count[0:LINES-1];
  // Where each line is carried, two bits a kind of place, for reading
  // counterexample traces
  (* keep *) reg [11:0] carry_at[0:LINES-1];
  integer vl;
  integer vs;

  always @(*) begin
    for (vl = 0; vl < LINES; vl = vl + 1) begin
      carry_count[vl] = 6'd0;
      carry_at[vl] = 12'd0;
      for (vb = 0; vb < 2; vb = vb + 1) begin
        // Answers of the pipeline
        for (vk = 0; vk < ANSWER_SLOTS; vk = vk + 1) begin
          if (slot_full_reg[vb][vk] && !slot_retry_reg[vb][vk] && kind_out(slot_kind_reg[vb][vk])
              && slot_present_reg[vb][vk] && slot_line_reg[vb][vk] == vl[INDEX_W:0]) begin
            carry_count[vl] = carry_count[vl] + 6'd1;
            carry_at[vl][0+vb] = 1'b1;
          end
        end
        // Outgoing queue
        for (vk = 0; vk < QUEUE_DEPTH; vk = vk + 1) begin
          if (outq_live[vb][vk] && !outq_slot_p[vb*QUEUE_DEPTH+vk][OUTQ_MARKER]
              && outq_slot_p[vb*QUEUE_DEPTH+vk][OUTQ_LINE]
              && {vb[0] ^ outq_slot_p[vb*QUEUE_DEPTH+vk][OUTQ_SIDE],
                  outq_slot_p[vb*QUEUE_DEPTH+vk][OUTQ_INDEX+:INDEX_W]} == vl[INDEX_W:0]) begin
            carry_count[vl] = carry_count[vl] + 6'd1;
            carry_at[vl][2+vb] = 1'b1;
          end
        end
        // Flits from bank vb to its partner
        if (out_valid_p[vb] && flit_carries(out_flit_p[vb])
            && flit_line(out_flit_p[vb]) == vl[INDEX_W:0]) begin
          carry_count[vl] = carry_count[vl] + 6'd1;
            carry_at[vl][4+vb] = 1'b1;
        end
        for (vs = 0; vs < 2; vs = vs + 1) begin
          if (lane_full_reg[vb][vs] && flit_carries(lane_flit_reg[vb][vs])
              && flit_line(lane_flit_reg[vb][vs]) == vl[INDEX_W:0]) begin
            carry_count[vl] = carry_count[vl] + 6'd1;
            carry_at[vl][6+vb] = 1'b1;
          end
        end
        if (rx_valid_p[vb] && flit_carries(rx_flit_p[vb])
            && flit_line(rx_flit_p[vb]) == vl[INDEX_W:0]) begin
          carry_count[vl] = carry_count[vl] + 6'd1;
            carry_at[vl][8+vb] = 1'b1;
        end
        // Window slots whose operation has not been taken
        for (vk = 0; vk < WINDOW; vk = vk + 1) begin
          if (full_p[vb][vk] && meta_p[vb*WINDOW+vk][META_LINE] && !consumed[vb][vk]
              && meta_p[vb*WINDOW+vk][META_ADDR+:INDEX_W+1] == vl[INDEX_W:0]) begin
            carry_count[vl] = carry_count[vl] + 6'd1;
            carry_at[vl][10+vb] = 1'b1;
          end
        end
      end
      where_count[vl] = carry_count[vl] + {5'd0, in_frame[0][vl]} + {5'd0, in_frame[1][vl]};
    end
  end

  // Invariants
  (* keep *) reg [LINES-1:0] line_bad;

  always @(*) begin
    for (vl = 0; vl < LINES; vl = vl + 1) begin
      line_bad[vl] = where_count[vl] > 6'd1 || flight_reg[vl] != (carry_count[vl] == 6'd1)
          || (installed_reg[vl] && carry_count[vl] != 6'd0)
          || ((flight_reg[vl] || installed_reg[vl]) && !stream_started[vl/LPP]);
    end
  end

  always @(*) begin
    if (rst_n && !first_reg) begin
      inv_lines : assert (line_bad == {LINES{1'b0}});
    end
  end

  // Each bank's invariants, one bit a group: phase, queues, window, outgoing
  // queue, retries, answers and flits
  wire [11:0] bank_bad[0:1];

  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_inv
      localparam OTHER = 1 - gp;
      (* keep *) reg [4:0] phase_bad;
      (* keep *) reg [5:0] queue_bad;
      reg [2:0] retry_slots;
      (* keep *) reg [8:0] step_bad;
      (* keep *) reg [WINDOW-1:0] slot_op_bad;
      (* keep *) reg [LPP-1:0] index_bad;
      (* keep *) reg [9:0] eop_bad;
      (* keep *) reg [5:0] credit_bad;
      (* keep *) reg [LPP-1:0] frame_bad;
      (* keep *) reg [2:0] vacated_bad;
      reg [INDEX_W:0] partner_line;
      reg seq_passed;
      (* keep *) reg [3:0] transit_lines;
      (* keep *) reg [3:0] marker_items;
      reg [3:0] marker_taken;
      (* keep *) reg [1:0] order_bad;
      (* keep *) reg [3:0] sent_items[0:LPP-1];
      (* keep *) reg [LPP-1:0] sent_bad;
      reg [LPP-1:0] sent_open;
      reg [LPP-1:0] sent_early;
      integer ii;
      reg after_marker;
      reg [SWAP_SEQ_W-1:0] order_slot;
      reg [QUEUE_PTR_W-1:0] order_entry;
      (* keep *) reg [6:0] credit_sum;
      (* keep *) reg [6:0] answer_sum;
      reg [DF_W-1:0] transit_flit[0:3];
      reg [3:0] transit_valid;
      reg [3:0] credit_flit_valid;
      reg [DF_W-1:0] credit_flit[0:3];
      reg [SWAP_SEQ_W-1:0] eop_slot;
      reg [META_W-1:0] eop_meta;
      reg [LINE_BITS-1:0] eop_data;
      reg [SWAP_SEQ_W-1:0] eop2_slot;
      reg [META_W-1:0] eop2_meta;
      reg [LINE_BITS-1:0] eop2_data;
      (* keep *) reg [3:0] window_bad;
      (* keep *) reg [5:0] flit_bad;
      reg [2:0] ends;
      (* keep *) reg [WINDOW-1:0] slot_bad;
      (* keep *) reg [QUEUE_DEPTH-1:0] outq_bad;
      (* keep *) reg [RETRY_ENTRIES-1:0] retry_bad;
      (* keep *) reg [ANSWER_SLOTS-1:0] answer_bad;
      integer ik;

      always @(*) begin
        // Engine step and mover phase
        phase_bad[0] = (!running_p[gp] && (taken_cmd[gp] || step_reg[gp] != STEP_SCAN))
            || (swap_done_reg && step_reg[gp] != STEP_END)
            || (taken_cmd[gp] && !started_reg)
            || (phase_p[gp] == PH_DONE && op_p[gp] == XF_UNLOCK
                && !(rx_end_p[gp] && end_sent_p[gp]));
        phase_bad[1] = issued_reg[gp] ? phase_p[gp] == PH_IDLE || op_p[gp] != step_op(step_reg[gp])
            : phase_p[gp] != PH_IDLE;
        phase_bad[2] = step_reg[gp] > STEP_END || (step_reg[gp] == STEP_END && issued_reg[gp])
            || local_p[gp] || abort_p[gp] || fail_p[gp]
            || (taken_cmd[gp] && (frame_p[gp] != frame_of(gp) || partner_frame_p[gp] != frame_of(OTHER)
                                  || partner_ep_p[gp] != bank_eps[OTHER]
                                  || page_out_p[gp] != page_of(gp) || page_in_p[gp] != page_of(OTHER)))
            || lock_p[gp] != {1'b0, (step_reg[gp] == STEP_LOCK && issued_reg[gp])
                              || step_reg[gp] == STEP_STREAM
                              || (step_reg[gp] == STEP_UNLOCK && !issued_reg[gp])}
            || install_p[gp] != (issued_reg[gp] && step_reg[gp] == STEP_STREAM
                                 && phase_p[gp] == PH_STREAM)
            || empty_p[gp] != (stream_started[gp] ? {empty[OTHER], empty[gp]} : 2'b00);
        phase_bad[3] = issued_reg[gp] && (
            (step_reg[gp] == STEP_SCAN && phase_p[gp] != PH_SCAN && phase_p[gp] != PH_DONE)
            || (step_reg[gp] == STEP_RESERVE && phase_p[gp] != PH_RESERVE && phase_p[gp] != PH_DONE)
            || (step_reg[gp] == STEP_LOCK && phase_p[gp] != PH_LOCK_SETTLE
                && phase_p[gp] != PH_DONE)
            || (step_reg[gp] == STEP_STREAM && phase_p[gp] != PH_STREAM && phase_p[gp] != PH_DONE)
            || (step_reg[gp] == STEP_UNLOCK && phase_p[gp] != PH_RELEASE
                && phase_p[gp] != PH_DRAIN && phase_p[gp] != PH_DONE));

        // Engine steps of the two banks. Reservation and lock wait for the
        // partner's step, and the partner unlocks after the initiator.
        phase_bad[4] = ((step_reg[gp] == STEP_RESERVE && issued_reg[gp]) || step_reg[gp] > STEP_RESERVE)
            && step_reg[OTHER] < STEP_RESERVE
            || ((step_reg[gp] == STEP_LOCK && issued_reg[gp]) || step_reg[gp] > STEP_LOCK)
               && step_reg[OTHER] < STEP_LOCK
            || initiator != gp[0] && (unlocking[gp] && !unlocking[OTHER]);

        // Operation counts
        // Summed wider than the counter, so that full retry queues cannot
        // wrap round to a legal count
        retry_slots = 3'd0;
        for (ik = 0; ik < ANSWER_SLOTS; ik = ik + 1) begin
          retry_slots = retry_slots + {2'd0, slot_full_reg[gp][ik] && slot_retry_reg[gp][ik]};
        end
        queue_bad[0] = {2'd0, inflight_p[gp]} != {6'd0, eop_valid[gp]} + {6'd0, eop2_valid[gp]}
            + {3'd0, answers_full[gp]} + {2'd0, retry_count_p[gp*2+0]} + {2'd0, retry_count_p[gp*2+1]}
            || {2'd0, retry_count_p[gp*2+0]} + {2'd0, retry_count_p[gp*2+1]} + {4'd0, retry_slots}
               > {5'd0, retries_reg[gp]}
            || retries_reg[gp] > RETRY_MAX[1:0];
        queue_bad[1] = extract_pending_p[gp] != outs_open[gp]
            || {1'b0, outq_count_p[gp]} + {1'b0, extract_pending_p[gp]} > QUEUE_DEPTH
            || retry_count_p[gp*2+0] > RETRY_DEPTH || retry_count_p[gp*2+1] > RETRY_DEPTH
            || outq_count_p[gp] > QUEUE_DEPTH
            || retry_write_p[gp*2+0] != retry_read_p[gp*2+0] + retry_count_p[gp*2+0][RETRY_PTR_W-1:0]
            || retry_write_p[gp*2+1] != retry_read_p[gp*2+1] + retry_count_p[gp*2+1][RETRY_PTR_W-1:0]
            || outq_write_p[gp] != outq_read_p[gp] + outq_count_p[gp][QUEUE_PTR_W-1:0];
        queue_bad[2] = slot_full_reg[gp][SLOT_ENTRIES-1] || trk_p[gp] != 0
            || records_seen_p[gp] != 0 || park_count_p[gp] != 0;
        queue_bad[4] = quarantine_p[gp*2+0] != 0 || quarantine_p[gp*2+1] != 0 || tx_beat_p[gp];
        queue_bad[5] = present_p[gp*2+1] != 0 || rsv_valid_p[gp*2+1] != 0 || lock_busy_p[gp][1];
        queue_bad[3] = eop_valid[gp] && !id_legal(eop_kind[gp], eop_id[gp]) || eop_valid[gp] && kind_window(eop_kind[gp])
            && !(full_p[gp][eop_id[gp][SWAP_SEQ_W-1:0]] && !consumed[gp][eop_id[gp][SWAP_SEQ_W-1:0]])
            || eop2_valid[gp] && (!id_legal(EOP_INSTALL, eop2_id[gp])
                                  || !full_p[gp][eop2_id[gp][SWAP_SEQ_W-1:0]]
                                  || consumed[gp][eop2_id[gp][SWAP_SEQ_W-1:0]]);

        // What each step of the engine leaves behind
        step_bad[0] = eop_valid[gp] && !kind_in_step(eop_kind[gp], step_reg[gp], issued_reg[gp],
                                                     phase_p[gp])
            || eop2_valid[gp] && !kind_in_step(EOP_INSTALL, step_reg[gp], issued_reg[gp], phase_p[gp]);
        step_bad[1] = 1'b0;
        for (ik = 0; ik < ANSWER_SLOTS; ik = ik + 1) begin
          if (slot_full_reg[gp][ik] && !kind_in_step(slot_kind_reg[gp][ik], step_reg[gp],
                                                     issued_reg[gp], phase_p[gp])) begin
            step_bad[1] = 1'b1;
          end
        end
        step_bad[2] = 1'b0;
        for (ik = 0; ik < RETRY_ENTRIES; ik = ik + 1) begin
          if (retry_live[gp][ik] && !kind_in_step(retry_slot_p[gp*RETRY_ENTRIES+ik][RETRY_W-1-:EOP_KIND_W],
                                                  step_reg[gp], issued_reg[gp], phase_p[gp])) begin
            step_bad[2] = 1'b1;
          end
        end
        step_bad[3] = (outq_count_p[gp] != 0
                       || (out_valid_p[gp] && flit_sub(out_flit_p[gp]) != MIG_XFER_END))
            && !install_p[gp];
        step_bad[4] = (tx_seq_p[gp] != 0 && !install_p[gp] && phase_p[gp] != PH_DONE)
            || markers_p[gp] != (step_reg[gp] == STEP_END || !stream_started[gp] ? 2'd0
                                 : stream_over[gp] ? 2'd1 : markers_p[gp] & 2'd1);
        step_bad[5] = ((full_p[gp] != 0 || pending_p[gp] != 0)
                       && (!stream_started[OTHER] || stream_over[gp]))
            || ((!stream_started[OTHER] || step_reg[gp] == STEP_END)
                && (free_p[gp] != 0 || issue_p[gp] != 0 || done_p[gp] != 0 || rx_end_p[gp]))
            || (!install_p[gp] && (pending_p[gp] != 0 || done_p[gp] != 0));
        step_bad[6] = rx_last_p[gp] != (step_reg[gp] == STEP_END || !stream_started[gp] ? 2'd0
                                        : stream_over[gp] ? 2'd1 : rx_last_p[gp] & 2'd1)
            || (rx_last_p[gp] != 0 && !install_p[gp] && !stream_over[gp]
                && !(step_reg[gp] == STEP_STREAM && phase_p[gp] == PH_DONE));
        step_bad[7] = !install_p[gp] && (credits_p[gp] != WINDOW || credit_return_p[gp] != 0
                                         || extract_pending_p[gp] != 0 || own_out_p[gp] != 0);

        // A finished stream has sent and taken its marker, has every credit
        // back and nothing outstanding
        step_bad[8] = issued_reg[gp] && step_reg[gp] == STEP_STREAM && phase_p[gp] == PH_DONE
            && (markers_p[gp] != 2'd1 || rx_last_p[gp] != 2'd1 || credits_p[gp] != WINDOW
                || inflight_p[gp] != 5'd0 || eop_valid[gp] || eop2_valid[gp]
                || retry_count_p[gp*2+0] != 0 || retry_count_p[gp*2+1] != 0
                || outq_count_p[gp] != 0 || full_p[gp] != 0 || pending_p[gp] != 0);

        // One operation a window slot, from its issue to its answer, and at
        // most one taking out each own line
        for (ik = 0; ik < WINDOW; ik = ik + 1) begin
          slot_op_bad[ik] = slot_kind_bad[gp][ik] || slot_ops[gp*WINDOW+ik] > 4'd1
              || (slot_ops[gp*WINDOW+ik] != 4'd0
                  && (meta_p[gp*WINDOW+ik][META_MARKER]
                      || (!meta_p[gp*WINDOW+ik][META_LINE]
                          && !(split_p[gp] && meta_p[gp*WINDOW+ik][META_INDEX] != gp[0]))))
              || (slot_ops[gp*WINDOW+ik] != 4'd0
                  && slot_kinds[gp][ik*EOP_KIND_W+:EOP_KIND_W] != EOP_EXCHANGE
                  && !vacated_p[gp*2+0][meta_p[gp*WINDOW+ik][META_INDEX+:INDEX_W]])
              || (slot_ops[gp*WINDOW+ik] == 4'd1) != (slot_issued[gp][ik] && !done_p[gp][ik]);
        end
        for (ik = 0; ik < LPP; ik = ik + 1) begin
          index_bad[ik] = index_ops[gp*LPP+ik] > 4'd1 || item_ops[gp*LPP+ik] > 4'd1
              || (index_ops[gp*LPP+ik] != 4'd0 && vacated_p[gp*2+0][ik]);
        end

        // Lines from this bank to its partner, oldest first, and credits
        // coming back
        transit_valid = {out_valid_p[gp], lane_full_reg[gp][1], lane_full_reg[gp][0],
                         rx_valid_p[OTHER]};
        transit_flit[0] = rx_flit_p[OTHER];
        transit_flit[1] = lane_flit_reg[gp][0];
        transit_flit[2] = lane_flit_reg[gp][1];
        transit_flit[3] = out_flit_p[gp];
        credit_flit_valid = {out_valid_p[OTHER], lane_full_reg[OTHER][1], lane_full_reg[OTHER][0],
                             rx_valid_p[gp]};
        credit_flit[0] = rx_flit_p[gp];
        credit_flit[1] = lane_flit_reg[OTHER][0];
        credit_flit[2] = lane_flit_reg[OTHER][1];
        credit_flit[3] = out_flit_p[OTHER];

        credit_bad[0] = 1'b0;
        transit_lines = 4'd0;
        marker_items = 4'd0;
        marker_taken = 4'd0;
        credit_sum = {4'd0, credits_p[gp]} + {4'd0, credit_return_p[OTHER]};
        answer_sum = 7'd0;
        for (ik = 0; ik < 4; ik = ik + 1) begin
          if (transit_valid[ik] && flit_is_line(transit_flit[ik])) begin
            if (flit_seq(transit_flit[ik]) != free_p[OTHER] + occupied[OTHER][SWAP_SEQ_W-1:0]
                + transit_lines[SWAP_SEQ_W-1:0]) begin
              credit_bad[0] = 1'b1;
            end
            transit_lines = transit_lines + 4'd1;
            if (transit_flit[ik][FLIT_AUX+ML_LAST_BIT]) marker_items = marker_items + 4'd1;
            if (takes_credit(transit_flit[ik][FLIT_AUX+ML_LAST_BIT],
                             transit_flit[ik][FLIT_AUX+ML_INDEX_LSB], gp[0])) begin
              credit_sum = credit_sum + 7'd1;
            end
            if (!transit_flit[ik][FLIT_AUX+ML_LAST_BIT] && split_p[gp]
                && transit_flit[ik][FLIT_AUX+ML_INDEX_LSB] == gp[0]) begin
              answer_sum = answer_sum + 7'd1;
            end
          end
          if (credit_flit_valid[ik]) begin
            credit_sum = credit_sum + {4'd0, flit_credit(credit_flit[ik])};
          end
        end
        credit_bad[1] = {1'b0, occupied[OTHER]} + transit_lines > WINDOW
            || (install_p[gp] && !stream_over[OTHER] && tx_seq_p[gp] != free_p[OTHER] + occupied[OTHER][SWAP_SEQ_W-1:0]
                + transit_lines[SWAP_SEQ_W-1:0]);
        credit_bad[2] = 1'b0;
        for (ik = 0; ik < WINDOW; ik = ik + 1) begin
          if (full_p[OTHER][ik] != (window_offset(ik[SWAP_SEQ_W-1:0], free_p[OTHER])
                                    < occupied[OTHER])) begin
            credit_bad[2] = 1'b1;
          end
          if (full_p[OTHER][ik] && takes_credit(meta_p[OTHER*WINDOW+ik][META_MARKER],
                                                meta_p[OTHER*WINDOW+ik][META_INDEX], gp[0])) begin
            credit_sum = credit_sum + 7'd1;
          end
          // The partner's own lines until the exchange is answered or a fix
          // takes over, and the answers here until they are freed
          if (full_p[OTHER][ik] && !meta_p[OTHER*WINDOW+ik][META_MARKER] && split_p[gp]
              && meta_p[OTHER*WINDOW+ik][META_INDEX] == gp[0] && !done_p[OTHER][ik]
              && !fixed_p[OTHER][meta_p[OTHER*WINDOW+ik][META_INDEX+:INDEX_W]]) begin
            answer_sum = answer_sum + 7'd1;
          end
          if (full_p[gp][ik] && !meta_p[gp*WINDOW+ik][META_MARKER] && split_p[gp]
              && meta_p[gp*WINDOW+ik][META_INDEX] == gp[0]) begin
            answer_sum = answer_sum + 7'd1;
          end
        end
        for (ik = 0; ik < WINDOW; ik = ik + 1) begin
          if (slot_waiting[OTHER][ik] && meta_p[OTHER*WINDOW+ik][META_MARKER]) begin
            marker_items = marker_items + 4'd1;
          end
          if (slot_issued[OTHER][ik] && meta_p[OTHER*WINDOW+ik][META_MARKER]) begin
            marker_taken = marker_taken + 4'd1;
          end
        end
        for (ik = 0; ik < QUEUE_DEPTH; ik = ik + 1) begin
          if (outq_live[gp][ik] && outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_MARKER]) begin
            marker_items = marker_items + 4'd1;
          end
          if (outq_live[gp][ik] && takes_credit(outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_MARKER],
                                                outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_INDEX], gp[0])) begin
            credit_sum = credit_sum + 7'd1;
          end
          if (split_p[gp] && outq_live[gp][ik] && !outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_MARKER]
              && outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_INDEX] == gp[0]) begin
            answer_sum = answer_sum + 7'd1;
          end
          if (split_p[gp] && outq_live[OTHER][ik] && !outq_slot_p[OTHER*QUEUE_DEPTH+ik][OUTQ_MARKER]
              && outq_slot_p[OTHER*QUEUE_DEPTH+ik][OUTQ_INDEX] == gp[0]) begin
            answer_sum = answer_sum + 7'd1;
          end
        end
        for (ik = 0; ik < LPP; ik = ik + 1) begin
          // Extractions hold a credit, except those a fix needs
          if (index_extracts[gp*LPP+ik] && (!split_p[gp] || ik % 2 == gp)) begin
            credit_sum = credit_sum + 7'd1;
          end
          if (split_p[gp] && ik % 2 == gp) begin
            answer_sum = answer_sum + {6'd0, index_extracts[gp*LPP+ik]}
                + {6'd0, index_extracts[OTHER*LPP+ik]} + {6'd0, fix_p[OTHER][ik]};
          end
        end
        // The transit from the partner to here
        for (ik = 0; ik < 4; ik = ik + 1) begin
          if (credit_flit_valid[ik] && flit_is_line(credit_flit[ik])
              && !credit_flit[ik][FLIT_AUX+ML_LAST_BIT] && split_p[gp]
              && credit_flit[ik][FLIT_AUX+ML_INDEX_LSB] == gp[0]) begin
            answer_sum = answer_sum + 7'd1;
          end
        end
        // Each index goes from here to the partner once
        for (ii = 0; ii < LPP; ii = ii + 1) begin
          sent_items[ii] = 4'd0;
          sent_open[ii] = 1'b0;
          sent_early[ii] = index_ops[gp*LPP+ii] != 4'd0;
          for (ik = 0; ik < QUEUE_DEPTH; ik = ik + 1) begin
            if (outq_live[gp][ik] && !outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_MARKER]
                && outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_INDEX+:INDEX_W] == ii) begin
              sent_items[ii] = sent_items[ii] + 4'd1;
              sent_open[ii] = 1'b1;
              sent_early[ii] = 1'b1;
            end
          end
          for (ik = 0; ik < 4; ik = ik + 1) begin
            if (transit_valid[ik] && flit_is_line(transit_flit[ik])
                && !transit_flit[ik][FLIT_AUX+ML_LAST_BIT]
                && transit_flit[ik][FLIT_AUX+ML_INDEX_LSB+:INDEX_W] == ii) begin
              sent_items[ii] = sent_items[ii] + 4'd1;
              sent_open[ii] = 1'b1;
              sent_early[ii] = 1'b1;
            end
          end
          for (ik = 0; ik < WINDOW; ik = ik + 1) begin
            if (full_p[OTHER][ik] && !meta_p[OTHER*WINDOW+ik][META_MARKER]
                && meta_p[OTHER*WINDOW+ik][META_INDEX+:INDEX_W] == ii) begin
              sent_items[ii] = sent_items[ii] + 4'd1;
              if (!done_p[OTHER][ik] && !fixed_p[OTHER][ii]) sent_open[ii] = 1'b1;
            end
          end
          sent_bad[ii] = sent_items[ii] + index_ops[gp*LPP+ii] > 4'd1
              || (sent_items[ii] != 4'd0 && !vacated_p[gp*2+0][ii] && step_reg[gp] != STEP_END)
              || (split_p[gp] && ii % 2 == gp && sent_open[ii] && vacated_p[OTHER*2+0][ii])
              || (fixed_p[OTHER][ii] && sent_early[ii])
              || (fixed_p[OTHER][ii] && !vacated_p[gp*2+0][ii] && step_reg[gp] != STEP_END
                  && step_reg[OTHER] != STEP_END)
              || (split_p[gp] && ii % 2 == gp && vacated_p[OTHER*2+0][ii] && !vacated_p[gp*2+0][ii]
                  && step_reg[gp] != STEP_END && step_reg[OTHER] != STEP_END);
        end

        // Nothing follows the marker: partner's window in slot order, the
        // transit, then this bank's outgoing queue
        order_bad[0] = 1'b0;
        after_marker = 1'b0;
        for (ik = 0; ik < WINDOW; ik = ik + 1) begin
          order_slot = free_p[OTHER] + ik[SWAP_SEQ_W-1:0];
          if (ik < occupied[OTHER]) begin
            if (after_marker) order_bad[0] = 1'b1;
            if (meta_p[OTHER*WINDOW+order_slot][META_MARKER]) after_marker = 1'b1;
          end
        end
        for (ik = 0; ik < 4; ik = ik + 1) begin
          if (transit_valid[ik] && flit_is_line(transit_flit[ik])) begin
            if (after_marker) order_bad[0] = 1'b1;
            if (transit_flit[ik][FLIT_AUX+ML_LAST_BIT]) after_marker = 1'b1;
          end
        end
        for (ik = 0; ik < QUEUE_DEPTH; ik = ik + 1) begin
          order_entry = outq_read_p[gp] + ik[QUEUE_PTR_W-1:0];
          if (ik < outq_count_p[gp]) begin
            if (after_marker) order_bad[0] = 1'b1;
            if (outq_slot_p[gp*QUEUE_DEPTH+order_entry][OUTQ_MARKER]) after_marker = 1'b1;
          end
        end
        order_bad[1] = markers_p[gp] != 2'd0 && step_reg[gp] != STEP_END
            && ((!after_marker && (occupied[OTHER] != 0 || transit_lines != 0 || outq_count_p[gp] != 0))
                || extract_pending_p[gp] != 0 || fix_p[gp] != 0
                || vacated_p[gp*2+0] != {LPP{1'b1}} || (install_p[gp] && seq_p[gp] != (split_p[gp] ? LPP / 2 : LPP)));

        credit_bad[3] = credit_sum != WINDOW
            || marker_items + {2'd0, rx_last_p[OTHER]} > 4'd1
            || marker_taken > {2'd0, rx_last_p[OTHER]}
            || (step_reg[gp] != STEP_END && step_reg[OTHER] != STEP_END
                && {2'd0, markers_p[gp]} != marker_items + {2'd0, rx_last_p[OTHER]})
            || ((step_reg[gp] == STEP_END || step_reg[OTHER] == STEP_END) && marker_items != 4'd0);
        credit_bad[4] = {4'd0, own_out_p[gp]} != answer_sum || own_out_p[gp] > HALF;
        credit_bad[5] = (split_p[gp] && install_p[gp] && credits_p[gp] < HALF) || |order_bad
            || |sent_bad
            || (stream_over[OTHER] && (transit_lines != 4'd0 || occupied[OTHER] != 0
                                       || (step_reg[gp] != STEP_END && markers_p[gp] != 2'd1)));

        // Each line index of the frame: whose line it holds, and whether the
        // stream has taken out the own line
        for (ik = 0; ik < LPP; ik = ik + 1) begin
          partner_line = {OTHER[0], ik[INDEX_W-1:0]};
          seq_passed = split_p[gp] ? (ik % 2 != gp || seq_p[gp] > ik / 2) : seq_p[gp] > ik;
          frame_bad[ik] = (here_reg[gp][ik] && page_reg[gp][ik] != gp[0]
                           && !installed_reg[partner_line])
              || (installed_reg[partner_line]
                  && !(here_reg[gp][ik] && page_reg[gp][ik] == OTHER[0]))
              || (installed_reg[partner_line] && !vacated_p[gp*2+0][ik]
                  && !index_exchanged[gp*LPP+ik] && step_reg[gp] != STEP_END)
              || ((vacated_p[gp*2+0][ik] || stream_over[gp] || index_taken[gp*LPP+ik] || empty[gp])
                  && here_reg[gp][ik]
                  && page_reg[gp][ik] == gp[0])
              || (install_p[gp] && !seq_passed
                  && (vacated_p[gp*2+0][ik] || index_ops[gp*LPP+ik] != 4'd0))
              || ((phase_p[gp] == PH_SCAN || phase_p[gp] == PH_RESERVE) && seq_p[gp] <= ik
                  && item_ops[gp*LPP+ik] != 4'd0)
              || (fixed_p[gp][ik] && (!split_p[gp] || ik % 2 == gp))
              || (index_extracts[gp*LPP+ik] && split_p[gp] && ik % 2 != gp
                  && !(fixed_p[gp][ik] && !fix_p[gp][ik]))
              || (fix_p[gp][ik] && (!fixed_p[gp][ik] || index_ops[gp*LPP+ik] != 4'd0
                                    || vacated_p[gp*2+0][ik] || !install_p[gp]))
              || (fixed_p[gp][ik] && !fix_p[gp][ik] && index_ops[gp*LPP+ik] == 4'd0
                  && !vacated_p[gp*2+0][ik] && step_reg[gp] != STEP_END);
        end
        vacated_bad[0] = !stream_started[gp] && (vacated_p[gp*2+0] != 0 || vacated_p[gp*2+1] != 0);
        vacated_bad[1] = stream_over[gp] && step_reg[gp] != STEP_END
            && vacated_p[gp*2+0] != {LPP{1'b1}};
        vacated_bad[2] = step_reg[gp] == STEP_END && (vacated_p[gp*2+0] != 0 || vacated_p[gp*2+1] != 0)
            || (install_p[gp] && seq_p[gp] > (split_p[gp] ? LPP / 2 : LPP))
            || ((phase_p[gp] == PH_SCAN || phase_p[gp] == PH_RESERVE) && seq_p[gp] > LPP);

        // The operation register against its source
        eop_slot = eop_id[gp][SWAP_SEQ_W-1:0];
        eop_meta = meta_p[gp*WINDOW];
        for (ik = 1; ik < WINDOW; ik = ik + 1) begin
          if (eop_slot == ik) eop_meta = meta_p[gp*WINDOW+ik];
        end
        eop_data = window_read_p[gp] ? rdata_p[gp] : line_hold_p[gp];
        eop_bad[0] = eop_valid[gp] && !kind_window(eop_kind[gp])
            && eop_set[gp][INDEX_W-1:0] != eop_id[gp][INDEX_W-1:0];
        eop_bad[1] = eop_valid[gp] && kind_window(eop_kind[gp])
            && (eop_set[gp][INDEX_W-1:0] != eop_meta[META_INDEX+:INDEX_W]
                || eop_line_valid[gp] != eop_meta[META_LINE]
                || (eop_kind[gp] == EOP_EXCHANGE ? eop_install_addr[gp] : eop_addr[gp])
                   != eop_meta[META_ADDR+:LINE_ADDR_W]);
        eop_bad[2] = eop_valid[gp] && eop_kind[gp] == EOP_EXCHANGE
            && eop_addr[gp] != {{(LINE_ADDR_W - INDEX_W - 1) {1'b0}}, gp[0],
                                eop_meta[META_INDEX+:INDEX_W]};
        eop_bad[3] = eop_valid[gp] && kind_window(eop_kind[gp]) && eop_meta[META_LINE]
            && eop_data[TAG_BITS-1:0] != {1'b1, eop_meta[META_ADDR+:INDEX_W+1]};
        eop_bad[4] = window_read_p[gp] && !(eop_valid[gp] && kind_window(eop_kind[gp]));
        eop_bad[5] = eop_valid[gp] && (eop_kind[gp] == EOP_INSTALL || eop_kind[gp] == EOP_EVICT)
            && !vacated_p[gp*2+0][eop_meta[META_INDEX+:INDEX_W]];

        // The second port's install against its slot. The window has one
        // read port, so at most one register takes its read data.
        eop2_slot = eop2_id[gp][SWAP_SEQ_W-1:0];
        eop2_meta = meta_p[gp*WINDOW];
        for (ik = 1; ik < WINDOW; ik = ik + 1) begin
          if (eop2_slot == ik) eop2_meta = meta_p[gp*WINDOW+ik];
        end
        eop2_data = window_read2_p[gp] ? rdata_p[gp] : line_hold2_p[gp];
        eop_bad[6] = eop2_valid[gp]
            && (eop2_set[gp][INDEX_W-1:0] != eop2_meta[META_INDEX+:INDEX_W]
                || eop2_line_valid[gp] != eop2_meta[META_LINE]
                || eop2_addr[gp] != eop2_meta[META_ADDR+:LINE_ADDR_W]);
        eop_bad[7] = eop2_valid[gp] && eop2_meta[META_LINE]
            && eop2_data[TAG_BITS-1:0] != {1'b1, eop2_meta[META_ADDR+:INDEX_W+1]};
        eop_bad[8] = (window_read2_p[gp] && !eop2_valid[gp])
            || (window_read2_p[gp] && window_read_p[gp]);
        eop_bad[9] = eop2_valid[gp] && !vacated_p[gp*2+0][eop2_meta[META_INDEX+:INDEX_W]];

        // Receive window
        window_bad[0] = issue_p[gp] != free_p[gp] + pending_p[gp][SWAP_SEQ_W-1:0]
            || pending_p[gp] > WINDOW;
        window_bad[1] = 1'b0;
        window_bad[2] = 1'b0;
        window_bad[3] = 1'b0;
        for (ik = 0; ik < WINDOW; ik = ik + 1) begin
          slot_bad[ik] = beats_p[gp*WINDOW+ik] != 2'd0
              || (slot_issued[gp][ik] && !full_p[gp][ik])
              || (done_p[gp][ik] && !slot_issued[gp][ik])
              || (consumed[gp][ik] && !slot_issued[gp][ik])
              || (full_p[gp][ik] && (meta_p[gp*WINDOW+ik][META_SIDE] || meta_p[gp*WINDOW+ik][META_QUARANTINE]
                                     || meta_p[gp*WINDOW+ik][META_RECORD]
                                     || (meta_p[gp*WINDOW+ik][META_LINE] && meta_p[gp*WINDOW+ik][META_MARKER])
                                     || (!meta_p[gp*WINDOW+ik][META_MARKER]
                                         && (meta_p[gp*WINDOW+ik][META_ADDR+:INDEX_W+1]
                                             != {OTHER[0], meta_p[gp*WINDOW+ik][META_INDEX+:INDEX_W]}
                                             || meta_p[gp*WINDOW+ik][META_ADDR+INDEX_W+1+:LINE_ADDR_W-INDEX_W-1] != 0))
                                     || (meta_p[gp*WINDOW+ik][META_LINE]
                                         && mem_p[gp*WINDOW+ik][TAG_BITS-1:0]
                                            != {1'b1, meta_p[gp*WINDOW+ik][META_ADDR+:INDEX_W+1]})));
        end

        // Outgoing queue
        for (ik = 0; ik < QUEUE_DEPTH; ik = ik + 1) begin
          outq_bad[ik] = outq_live[gp][ik] && (outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_SIDE]
              && !outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_MARKER]
              || outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_RECORD] || outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_QUARANTINE]
              || (outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_MARKER] && outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_LINE])
              || (outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_LINE]
                  && outq_slot_p[gp*QUEUE_DEPTH+ik][TAG_BITS-1:0]
                     != {1'b1, gp[0], outq_slot_p[gp*QUEUE_DEPTH+ik][OUTQ_INDEX+:INDEX_W]}));
        end

        // Operations handed back
        for (ik = 0; ik < RETRY_ENTRIES; ik = ik + 1) begin
          retry_bad[ik] = retry_live[gp][ik]
              && (!id_legal(retry_slot_p[gp*RETRY_ENTRIES+ik][RETRY_W-1-:EOP_KIND_W],
                            retry_slot_p[gp*RETRY_ENTRIES+ik][EOP_ID_W-1:0])
                  || (kind_window(retry_slot_p[gp*RETRY_ENTRIES+ik][RETRY_W-1-:EOP_KIND_W])
                      && (!full_p[gp][retry_slot_p[gp*RETRY_ENTRIES+ik][SWAP_SEQ_W-1:0]]
                          || consumed[gp][retry_slot_p[gp*RETRY_ENTRIES+ik][SWAP_SEQ_W-1:0]])));
        end

        // Answers waiting in the pipeline
        for (ik = 0; ik < ANSWER_SLOTS; ik = ik + 1) begin
          answer_bad[ik] = slot_full_reg[gp][ik]
              && (!id_legal(slot_kind_reg[gp][ik], slot_id_reg[gp][ik])
                  || (!slot_retry_reg[gp][ik] && slot_ok_reg[gp][ik]
                      != (slot_kind_reg[gp][ik] != EOP_EXTRACT || slot_present_reg[gp][ik]))
                  || (kind_window(slot_kind_reg[gp][ik])
                   && !full_p[gp][slot_id_reg[gp][ik][SWAP_SEQ_W-1:0]])
                  || (slot_kind_reg[gp][ik] == EOP_EXTRACT && slot_present_reg[gp][ik]
                      && slot_line_reg[gp][ik] != {gp[0], slot_id_reg[gp][ik][INDEX_W-1:0]})
                  || (slot_kind_reg[gp][ik] == EOP_EXCHANGE
                      && slot_line_reg[gp][ik]
                         != {slot_present_reg[gp][ik] ? gp[0] : slot_line_reg[gp][ik][INDEX_W],
                             slot_indexes[gp][slot_id_reg[gp][ik][SWAP_SEQ_W-1:0]*INDEX_W+:INDEX_W]})
                  || (slot_kind_reg[gp][ik] == EOP_EXTRACT
                      && slot_line_reg[gp][ik][INDEX_W-1:0] != slot_id_reg[gp][ik][INDEX_W-1:0]));
        end

        // Flits
        flit_bad[0] = out_valid_p[gp] && (!flit_legal(out_flit_p[gp], gp[0])
            || out_flit_p[gp][RING_DATA_W+DH_DST_LSB+:EP_W] != bank_eps[OTHER]);
        flit_bad[1] = lane_full_reg[gp][0] && !flit_legal(lane_flit_reg[gp][0], gp[0]);
        flit_bad[2] = (lane_full_reg[gp][1] && (!lane_full_reg[gp][0]
                                                || !flit_legal(lane_flit_reg[gp][1], gp[0])));
        flit_bad[3] = rx_valid_p[OTHER] && !flit_legal(rx_flit_p[OTHER], gp[0]);
        ends = {2'd0, rx_end_p[OTHER]}
            + {2'd0, out_valid_p[gp] && flit_sub(out_flit_p[gp]) == MIG_XFER_END}
            + {2'd0, lane_full_reg[gp][0] && flit_sub(lane_flit_reg[gp][0]) == MIG_XFER_END}
            + {2'd0, lane_full_reg[gp][1] && flit_sub(lane_flit_reg[gp][1]) == MIG_XFER_END}
            + {2'd0, rx_valid_p[OTHER] && flit_sub(rx_flit_p[OTHER]) == MIG_XFER_END};
        flit_bad[5] = ends > 3'd1 || (ends != 3'd0 && (!unlocking[gp] || step_reg[OTHER] == STEP_END))
            || (end_sent_p[gp] && ends == 3'd0 && step_reg[OTHER] != STEP_END)
            || (end_sent_p[gp] && !(issued_reg[gp] && step_reg[gp] == STEP_UNLOCK))
            || (step_reg[OTHER] == STEP_END && step_reg[gp] != STEP_END && !end_sent_p[gp])
            || (ends != 3'd0 && !end_sent_p[gp] && step_reg[gp] != STEP_END);
        flit_bad[4] = (out_valid_p[gp] && !flit_when(out_flit_p[gp], install_p[gp],
                                                     stream_started[gp], install_p[OTHER],
                                                     unlocking[gp], rx_end_p[OTHER]))
            || (lane_full_reg[gp][0] && !flit_when(lane_flit_reg[gp][0], install_p[gp],
                                                   stream_started[gp], install_p[OTHER],
                                                   unlocking[gp], rx_end_p[OTHER]))
            || (lane_full_reg[gp][1] && !flit_when(lane_flit_reg[gp][1], install_p[gp],
                                                   stream_started[gp], install_p[OTHER],
                                                   unlocking[gp], rx_end_p[OTHER]))
            || (rx_valid_p[OTHER] && !flit_when(rx_flit_p[OTHER], install_p[gp],
                                                stream_started[gp], install_p[OTHER],
                                                unlocking[gp], rx_end_p[OTHER]));
      end

      assign bank_bad[gp] = {|frame_bad || |vacated_bad, |credit_bad, |eop_bad, |slot_op_bad || |index_bad, |step_bad, |phase_bad, |queue_bad, |window_bad || |slot_bad, |outq_bad,
                             |retry_bad, |answer_bad, |flit_bad};
    end
  endgenerate

  wire [11:0] bad_low = bank_bad[0];
  wire [11:0] bad_high = bank_bad[1];

  always @(*) begin
    if (rst_n && !first_reg) begin
      inv_frame : assert (!bad_low[11] && !bad_high[11]);
      inv_credit : assert (!bad_low[10] && !bad_high[10]);
      inv_eop : assert (!bad_low[9] && !bad_high[9]);
      inv_items : assert (!bad_low[8] && !bad_high[8]);
      inv_step : assert (!bad_low[7] && !bad_high[7]);
      inv_phase : assert (!bad_low[6] && !bad_high[6]);
      inv_queue : assert (!bad_low[5] && !bad_high[5]);
      inv_window : assert (!bad_low[4] && !bad_high[4]);
      inv_outq : assert (!bad_low[3] && !bad_high[3]);
      inv_retry : assert (!bad_low[2] && !bad_high[2]);
      inv_answer : assert (!bad_low[1] && !bad_high[1]);
      inv_flit : assert (!bad_low[0] && !bad_high[0]);
    end
  end

  // The mover properties again, on the current state. The clocked
  // assertions check the cycle before, which an induction step leaves free.
  always @(*) begin
    if (rst_n && !first_reg) begin
      inv_properties : assert (two_places == {LINES{1'b0}} && not_in_flight == 2'b00
          && twice == 2'b00 && set_taken == 2'b00 && wrong_data == 2'b00 && wrong_set == 2'b00
          && bad_frame == 2'b00 && ports_together == 2'b00
          && (!swap_done_reg || flight_reg == {LINES{1'b0}})
          && (!swap_done_reg || left_behind == {LINES{1'b0}}));
    end
  end
