// Partner side of a swap: the bank that gives up a frame for the arriving
// page. It picks the frame (or takes the fixed frame of a homing swap), reads
// its occupant, reserves its own inverse change and answers. It then follows
// the initiator's messages through scan, lock, stream and unlock. In a
// one-bank swap the initiator drives the line mover for both frames, so this
// side only exchanges the counter entry.
module zl2_mig_dest #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    msg_valid,
    msg_sub,
    msg_txn,
    msg_aux,
    msg_addr,
    msg_cpn,
    msg_pay,
    tx_valid,
    tx_ready,
    tx_dst,
    tx_aux,
    tx_cpn,
    tx_pay,
    tbl_valid,
    tbl_ready,
    tbl_op,
    tbl_key,
    tbl_value,
    tbl_rsp_valid,
    tbl_rsp_ok,
    tbl_rsp_value,
    tbl_rsp_victim_key,
    tbl_rsp_pin,
    fc_valid,
    fc_ready,
    fc_rsp_valid,
    fc_rsp_ok,
    fc_rsp_frame,
    xf_cmd_valid,
    xf_cmd_ready,
    xf_cmd_op,
    xf_cmd_frame,
    xf_cmd_partner_frame,
    xf_cmd_partner_ep,
    xf_cmd_page_out,
    xf_cmd_page_in,
    xf_cmd_vector,
    xf_cmd_count,
    xf_cmd_empty,
    xf_done_valid,
    xf_done_ok,
    xf_done_vector,
    xf_done_count,
    xf_drained,
    hx_rd_valid,
    hx_rd_ready,
    hx_rd_frame,
    hx_rd_rsp_valid,
    hx_rd_rsp_entry,
    hx_wr_valid,
    hx_wr_ready,
    hx_wr_frame,
    hx_wr_entry,
    hx_pin_valid,
    hx_pin_ready,
    hx_pin_frame,
    victim_valid,
    event_migration
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  input msg_valid;
  input [MIG_SUB_W-1:0] msg_sub;
  input [BANK_W-1:0] msg_txn;
  input [DATA_AUX_W-1:0] msg_aux;
  // Only the page of the line address is read
  // verilator lint_off UNUSEDSIGNAL
  input [LINE_ADDR_W-1:0] msg_addr;
  // verilator lint_on UNUSEDSIGNAL
  input [CPN_W-1:0] msg_cpn;
  input [MIG_PAY_W-1:0] msg_pay;
  output tx_valid;
  input tx_ready;
  output [EP_W-1:0] tx_dst;
  output [DATA_AUX_W-1:0] tx_aux;
  output [CPN_W-1:0] tx_cpn;
  output [MIG_PAY_W-1:0] tx_pay;
  output tbl_valid;
  input tbl_ready;
  output [1:0] tbl_op;
  output [CPN_W-1:0] tbl_key;
  output [CPN_W-1:0] tbl_value;
  input tbl_rsp_valid;
  input tbl_rsp_ok;
  input [CPN_W-1:0] tbl_rsp_value;
  input [CPN_W-1:0] tbl_rsp_victim_key;
  input tbl_rsp_pin;
  output fc_valid;
  input fc_ready;
  input fc_rsp_valid;
  input fc_rsp_ok;
  input [CPN_W-1:0] fc_rsp_frame;
  output xf_cmd_valid;
  input xf_cmd_ready;
  output [XF_OP_W-1:0] xf_cmd_op;
  output [CPN_W-1:0] xf_cmd_frame;
  output [CPN_W-1:0] xf_cmd_partner_frame;
  output [EP_W-1:0] xf_cmd_partner_ep;
  output [PAGE_W-1:0] xf_cmd_page_out;
  output [PAGE_W-1:0] xf_cmd_page_in;
  output [LINES_PER_PAGE-1:0] xf_cmd_vector;
  output [MIG_COUNT_W-1:0] xf_cmd_count;
  output [1:0] xf_cmd_empty;
  input xf_done_valid;
  input xf_done_ok;
  input [LINES_PER_PAGE-1:0] xf_done_vector;
  input [MIG_COUNT_W-1:0] xf_done_count;
  input xf_drained;
  output hx_rd_valid;
  input hx_rd_ready;
  output [CPN_W-1:0] hx_rd_frame;
  input hx_rd_rsp_valid;
  input [HEAT_ENTRY_W-1:0] hx_rd_rsp_entry;
  output hx_wr_valid;
  input hx_wr_ready;
  output [CPN_W-1:0] hx_wr_frame;
  output [HEAT_ENTRY_W-1:0] hx_wr_entry;
  output hx_pin_valid;
  input hx_pin_ready;
  output [CPN_W-1:0] hx_pin_frame;
  output victim_valid;
  output event_migration;

  localparam FSM_W = 5;
  localparam [FSM_W-1:0] D_IDLE = 5'd0;
  localparam [FSM_W-1:0] D_CHOOSE = 5'd1;
  localparam [FSM_W-1:0] D_CHOOSE_WAIT = 5'd2;
  localparam [FSM_W-1:0] D_OCCUPANT = 5'd3;
  localparam [FSM_W-1:0] D_RESERVE = 5'd4;
  localparam [FSM_W-1:0] D_ANSWER = 5'd5;
  localparam [FSM_W-1:0] D_PRESENCE_WAIT = 5'd6;
  localparam [FSM_W-1:0] D_SCAN = 5'd7;
  localparam [FSM_W-1:0] D_XRESERVE = 5'd8;
  localparam [FSM_W-1:0] D_PRESENCE = 5'd9;
  localparam [FSM_W-1:0] D_LOCK_WAIT = 5'd10;
  localparam [FSM_W-1:0] D_LOCK = 5'd11;
  localparam [FSM_W-1:0] D_LOCKED = 5'd12;
  localparam [FSM_W-1:0] D_STREAM_WAIT = 5'd13;
  localparam [FSM_W-1:0] D_STREAM = 5'd14;
  localparam [FSM_W-1:0] D_HEAT_READ = 5'd15;
  localparam [FSM_W-1:0] D_HEAT_SEND = 5'd16;
  localparam [FSM_W-1:0] D_HEAT_WRITE = 5'd17;
  localparam [FSM_W-1:0] D_UNLOCK_WAIT = 5'd18;
  localparam [FSM_W-1:0] D_UNLOCK = 5'd19;
  localparam [FSM_W-1:0] D_FINISH = 5'd20;
  localparam [FSM_W-1:0] D_ABORT = 5'd21;
  localparam [FSM_W-1:0] D_REFUSE = 5'd22;
  localparam [FSM_W-1:0] D_CANCELLED = 5'd23;

  reg [FSM_W-1:0] state_reg;

  // Swap description
  reg [BANK_W-1:0] source_reg;
  reg [CPN_W-1:0] source_frame_reg;
  reg [PAGE_W-1:0] page_in_reg;
  reg page_in_none_reg;
  reg pin_reg;
  reg fixed_reg;
  reg [CPN_W-1:0] frame_reg;
  reg [CPN_W-1:0] occupant_reg;
  reg [PIN_CAUSE_W-1:0] cause_reg;
  reg scanned_reg;
  reg presence_ok_reg;
  reg pin_done_reg;
  reg [PAGE_W-1:0] fixed_page_reg;

  // Line mover and counter handshakes
  reg xf_sent_reg;
  reg xf_done_reg;
  reg [LINES_PER_PAGE-1:0] own_vector_reg;
  reg [LINES_PER_PAGE-1:0] partner_vector_reg;
  reg [MIG_COUNT_W-1:0] own_count_reg;
  reg [MIG_COUNT_W-1:0] partner_count_reg;
  reg fc_sent_reg;
  reg tbl_sent_reg;
  reg heat_asked_reg;
  reg [HEAT_ENTRY_W-1:0] own_entry_reg;
  reg [HEAT_ENTRY_W-1:0] partner_entry_reg;

  // Mailbox of the initiator's messages
  reg presence_reg;
  reg lock_reg;
  reg stream_reg;
  reg heat_reg;
  reg unlock_reg;
  reg cancel_reg;

  wire [EP_W-1:0] source_ep = bank_ep({{(STOP_W - BANK_W) {1'b0}}, source_reg});
  wire one_bank = source_reg == bank_id;

  wire msg_to_dest = msg_valid && !msg_aux[MIG_TO_SOURCE_BIT];
  wire xf_finished = xf_sent_reg && xf_done_valid;
  wire xf_complete = one_bank || xf_done_reg || xf_finished;
  wire got_frame_req = msg_to_dest && msg_sub == MIG_FRAME_REQ;

  always @(posedge clk) begin
    if (!rst_n) begin
      presence_reg <= 1'b0;
      lock_reg <= 1'b0;
      stream_reg <= 1'b0;
      heat_reg <= 1'b0;
      unlock_reg <= 1'b0;
      cancel_reg <= 1'b0;
    end else if (got_frame_req) begin
      presence_reg <= 1'b0;
      lock_reg <= 1'b0;
      stream_reg <= 1'b0;
      heat_reg <= 1'b0;
      unlock_reg <= 1'b0;
      cancel_reg <= 1'b0;
    end else begin
      if (msg_to_dest && msg_sub == MIG_PRESENCE) presence_reg <= 1'b1;
      if (msg_to_dest && msg_sub == MIG_LOCK) lock_reg <= 1'b1;
      if (msg_to_dest && msg_sub == MIG_STREAM) stream_reg <= 1'b1;
      if (msg_to_dest && msg_sub == MIG_HEAT) heat_reg <= 1'b1;
      if (msg_to_dest && msg_sub == MIG_UNLOCK) unlock_reg <= 1'b1;
      if (msg_to_dest && msg_sub == MIG_CANCEL) cancel_reg <= 1'b1;
      if (state_reg == D_PRESENCE_WAIT && presence_reg) presence_reg <= 1'b0;
      if (state_reg == D_LOCK_WAIT && lock_reg) lock_reg <= 1'b0;
      if (state_reg == D_STREAM_WAIT && stream_reg) stream_reg <= 1'b0;
      // The initiator's unlock can come while our stream still runs, so it
      // is kept until the stream is done and the state moves on
      if (state_reg == D_UNLOCK_WAIT && unlock_reg && xf_complete) unlock_reg <= 1'b0;
      if (state_reg == D_IDLE) cancel_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (msg_to_dest && msg_sub == MIG_PRESENCE) begin
      partner_vector_reg <= msg_pay[0+:LINES_PER_PAGE];
    end
    if (msg_to_dest && msg_sub == MIG_STREAM) begin
      partner_count_reg <= msg_aux[MIG_COUNT_LSB+:MIG_COUNT_W];
    end
    if (msg_to_dest && msg_sub == MIG_HEAT) begin
      partner_entry_reg <= msg_pay[0+:HEAT_ENTRY_W];
    end
  end

  // Messages to the initiator
  reg tx_valid_r;
  reg [DATA_AUX_W-1:0] tx_aux_r;
  reg [CPN_W-1:0] tx_cpn_r;
  reg [MIG_PAY_W-1:0] tx_pay_r;

  always @(*) begin
    tx_valid_r = 1'b1;
    tx_aux_r = {DATA_AUX_W{1'b0}};
    tx_aux_r[MIG_TO_SOURCE_BIT] = 1'b1;
    tx_cpn_r = frame_reg;
    tx_pay_r = {MIG_PAY_W{1'b0}};
    case (state_reg)
      D_ANSWER, D_REFUSE: begin
        tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_FRAME_RSP;
        tx_aux_r[MIG_OK_BIT] = state_reg == D_ANSWER;
        tx_aux_r[MIG_CAUSE_LSB+:PIN_CAUSE_W] = cause_reg;
        tx_pay_r[0+:CPN_W] = occupant_reg;
      end
      D_PRESENCE: begin
        tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_PRESENCE;
        tx_aux_r[MIG_OK_BIT] = presence_ok_reg;
        tx_pay_r[0+:LINES_PER_PAGE] = own_vector_reg;
      end
      D_LOCKED: begin
        tx_valid_r = one_bank || xf_drained;
        tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_LOCKED;
        tx_aux_r[MIG_COUNT_LSB+:MIG_COUNT_W] = own_count_reg;
      end
      D_HEAT_SEND: begin
        tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_HEAT;
        tx_pay_r[0+:HEAT_ENTRY_W] = own_entry_reg;
      end
      D_FINISH, D_CANCELLED: begin
        tx_aux_r[MIG_SUB_LSB+:MIG_SUB_W] = MIG_FINISH;
      end
      default: begin
        tx_valid_r = 1'b0;
      end
    endcase
  end

  wire sent = tx_valid_r && tx_ready;

  assign tx_valid = tx_valid_r;
  assign tx_dst = source_ep;
  assign tx_aux = tx_aux_r;
  assign tx_cpn = tx_cpn_r;
  assign tx_pay = tx_pay_r;

  // Frame choice and the occupant and inverse change of the frame
  assign fc_valid = state_reg == D_CHOOSE && !fc_sent_reg;
  assign tbl_valid = (state_reg == D_OCCUPANT || state_reg == D_RESERVE) && !tbl_sent_reg;
  assign tbl_op = state_reg == D_OCCUPANT ? TBL_OP_LOOKUP : TBL_OP_RESERVE;
  assign tbl_key = frame_reg;
  assign tbl_value = {page_in_none_reg, page_in_reg};

  // A refused reservation that names another mapping leaves it to be homed
  assign victim_valid = state_reg == D_RESERVE && tbl_rsp_valid && !tbl_rsp_ok
      && tbl_rsp_victim_key != frame_reg;

  // Line mover, for a two-bank swap only
  reg xf_wanted;
  reg [XF_OP_W-1:0] xf_op;

  always @(*) begin
    xf_wanted = !one_bank;
    case (state_reg)
      D_SCAN: xf_op = XF_SCAN;
      D_XRESERVE: xf_op = XF_RESERVE;
      D_LOCK: xf_op = XF_LOCK;
      D_STREAM: xf_op = XF_STREAM;
      D_UNLOCK: xf_op = XF_UNLOCK;
      D_ABORT: xf_op = XF_ABORT;
      default: begin
        xf_wanted = 1'b0;
        xf_op = XF_SCAN;
      end
    endcase
  end

  assign xf_cmd_valid = xf_wanted && !xf_sent_reg && !xf_done_reg;
  assign xf_cmd_op = xf_op;
  assign xf_cmd_frame = frame_reg;
  assign xf_cmd_partner_frame = source_frame_reg;
  assign xf_cmd_partner_ep = source_ep;
  // The line mover sorts parked requests by page, so an empty frame's
  // page_out is set apart from page_in. No request for it can park.
  assign xf_cmd_page_out = occupant_reg[CPN_W-1] ? ~page_in_reg : occupant_reg[PAGE_W-1:0];
  assign xf_cmd_page_in = page_in_reg;
  assign xf_cmd_vector = partner_vector_reg;
  assign xf_cmd_count = partner_count_reg;
  assign xf_cmd_empty = {page_in_none_reg, occupant_reg[CPN_W-1]};

  wire xf_issued = xf_cmd_valid && xf_cmd_ready;

  // Counter entries
  assign hx_rd_valid  = state_reg == D_HEAT_READ && !heat_asked_reg;
  assign hx_rd_frame  = frame_reg;
  assign hx_wr_valid  = state_reg == D_HEAT_WRITE && heat_reg;
  assign hx_wr_frame  = frame_reg;
  assign hx_wr_entry  = partner_entry_reg;
  assign hx_pin_valid = state_reg == D_FINISH && pin_reg && !pin_done_reg;
  assign hx_pin_frame = frame_reg;

  reg event_migration_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= D_IDLE;
      xf_sent_reg <= 1'b0;
      xf_done_reg <= 1'b0;
      fc_sent_reg <= 1'b0;
      tbl_sent_reg <= 1'b0;
      heat_asked_reg <= 1'b0;
      pin_done_reg <= 1'b0;
      scanned_reg <= 1'b0;
      presence_ok_reg <= 1'b0;
      cause_reg <= PIN_CAUSE_NONE;
      event_migration_reg <= 1'b0;
    end else begin
      event_migration_reg <= 1'b0;

      if (xf_issued) xf_sent_reg <= 1'b1;
      if (xf_finished) begin
        xf_sent_reg <= 1'b0;
        xf_done_reg <= 1'b1;
      end
      if (fc_valid && fc_ready) fc_sent_reg <= 1'b1;
      if (tbl_valid && tbl_ready) tbl_sent_reg <= 1'b1;
      if (hx_rd_valid && hx_rd_ready) heat_asked_reg <= 1'b1;
      if (hx_pin_valid && hx_pin_ready) pin_done_reg <= 1'b1;

      case (state_reg)
        D_IDLE: begin
          if (got_frame_req) begin
            source_reg <= msg_txn;
            source_frame_reg <= msg_cpn;
            page_in_reg <= msg_addr[LINE_IN_PAGE_W+:PAGE_W];
            page_in_none_reg <= msg_aux[MIG_EMPTY_BIT];
            pin_reg <= msg_aux[MIG_PIN_BIT];
            fixed_reg <= msg_aux[MIG_FIXED_BIT];
            frame_reg <= msg_pay[0+:CPN_W];
            scanned_reg <= 1'b0;
            fc_sent_reg <= 1'b0;
            tbl_sent_reg <= 1'b0;
            heat_asked_reg <= 1'b0;
            pin_done_reg <= 1'b0;
            xf_done_reg <= 1'b0;
            cause_reg <= PIN_CAUSE_NONE;
            state_reg <= msg_aux[MIG_FIXED_BIT] ? D_OCCUPANT : D_CHOOSE;
          end
        end

        D_CHOOSE, D_CHOOSE_WAIT: begin
          if (fc_rsp_valid) begin
            frame_reg <= fc_rsp_frame;
            // A one-bank swap cannot take the frame that is leaving
            if (fc_rsp_ok && fc_rsp_frame != source_frame_reg) begin
              state_reg <= D_OCCUPANT;
            end else begin
              cause_reg <= PIN_CAUSE_NO_FRAME;
              state_reg <= D_REFUSE;
            end
          end
        end

        D_OCCUPANT: begin
          if (tbl_rsp_valid) begin
            tbl_sent_reg <= 1'b0;
            occupant_reg <= tbl_rsp_value;
            // A homing swap finds the page it expects, or nothing is moved
            if (!tbl_rsp_ok || (fixed_reg && tbl_rsp_value != {1'b0, fixed_page_reg})) begin
              cause_reg <= PIN_CAUSE_ERROR;
              state_reg <= D_REFUSE;
            end else begin
              state_reg <= D_RESERVE;
            end
          end
        end

        D_RESERVE: begin
          if (tbl_rsp_valid) begin
            tbl_sent_reg <= 1'b0;
            if (tbl_rsp_ok) begin
              state_reg <= D_ANSWER;
            end else begin
              cause_reg <= tbl_rsp_pin ? PIN_CAUSE_PINNED : PIN_CAUSE_TABLE_FULL;
              state_reg <= D_REFUSE;
            end
          end
        end

        D_ANSWER: begin
          if (sent) begin
            state_reg <= D_PRESENCE_WAIT;
          end
        end

        D_REFUSE: begin
          if (sent) begin
            state_reg <= D_IDLE;
          end
        end

        D_PRESENCE_WAIT: begin
          if (cancel_reg) begin
            state_reg <= D_CANCELLED;
          end else if (presence_reg) begin
            xf_done_reg <= 1'b0;
            presence_ok_reg <= 1'b1;
            own_vector_reg <= {LINES_PER_PAGE{1'b0}};
            state_reg <= one_bank ? D_PRESENCE : D_SCAN;
          end
        end

        D_SCAN: begin
          if (xf_finished) begin
            scanned_reg <= 1'b1;
            own_vector_reg <= xf_done_vector;
            xf_done_reg <= 1'b0;
            presence_ok_reg <= xf_done_ok;
            state_reg <= xf_done_ok ? D_XRESERVE : D_PRESENCE;
          end
        end

        D_XRESERVE: begin
          if (xf_finished) begin
            xf_done_reg <= 1'b0;
            presence_ok_reg <= xf_done_ok;
            state_reg <= D_PRESENCE;
          end
        end

        D_PRESENCE: begin
          if (sent) begin
            state_reg <= D_LOCK_WAIT;
          end
        end

        D_LOCK_WAIT: begin
          if (cancel_reg) begin
            xf_done_reg <= 1'b0;
            state_reg   <= scanned_reg && !one_bank ? D_ABORT : D_CANCELLED;
          end else if (lock_reg) begin
            xf_done_reg <= 1'b0;
            own_count_reg <= {MIG_COUNT_W{1'b0}};
            state_reg <= D_LOCK;
          end
        end

        // The stream starts as soon as our own lock has settled. The
        // initiator's MIG_STREAM follows once both frames have drained.
        D_LOCK: begin
          if (xf_finished) begin
            own_count_reg <= xf_done_count;
          end
          if (xf_complete) begin
            xf_done_reg <= 1'b0;
            state_reg   <= D_STREAM;
          end
        end

        D_LOCKED: begin
          if (sent) begin
            state_reg <= D_STREAM_WAIT;
          end
        end

        D_STREAM_WAIT: begin
          if (stream_reg) begin
            state_reg <= D_HEAT_READ;
          end
        end

        D_STREAM: begin
          if (one_bank || xf_issued) begin
            state_reg <= D_LOCKED;
          end
        end

        D_HEAT_READ: begin
          if (heat_asked_reg && hx_rd_rsp_valid) begin
            own_entry_reg <= hx_rd_rsp_entry;
            state_reg <= D_HEAT_SEND;
          end
        end

        D_HEAT_SEND: begin
          if (sent) begin
            state_reg <= D_HEAT_WRITE;
          end
        end

        D_HEAT_WRITE: begin
          if (hx_wr_valid && hx_wr_ready) begin
            state_reg <= D_UNLOCK_WAIT;
          end
        end

        D_UNLOCK_WAIT: begin
          if (unlock_reg && xf_complete) begin
            xf_done_reg <= 1'b0;
            state_reg   <= D_UNLOCK;
          end
        end

        D_UNLOCK: begin
          if (xf_complete && (one_bank || !xf_sent_reg)) begin
            state_reg <= D_FINISH;
          end
        end

        D_FINISH: begin
          if (sent && (!pin_reg || pin_done_reg || (hx_pin_valid && hx_pin_ready))) begin
            event_migration_reg <= !one_bank;
            state_reg <= D_IDLE;
          end
        end

        D_ABORT: begin
          if (xf_finished) begin
            state_reg <= D_CANCELLED;
          end
        end

        D_CANCELLED: begin
          if (sent) begin
            state_reg <= D_IDLE;
          end
        end

        default: begin
          state_reg <= D_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == D_IDLE && got_frame_req) begin
      fixed_page_reg <= msg_pay[CPN_W+:PAGE_W];
    end
  end

  assign event_migration = event_migration_reg;

endmodule
