// Initiator side of a swap: the bank whose frame holds the page that leaves.
// It takes a pin, a homing victim or a placement request, gets the permit and
// a partner frame, reserves the table changes, has both frames scanned and
// locked, starts the stream once both are locked and commits the changes and
// broadcasts the two mappings while the lines move, then unlocks and releases
// the permit. A refusal before the
// lock releases everything reserved so far and counts as a cancellation.
module zl2_mig_source #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    start_valid,
    start_ready,
    start_kind,
    start_frame,
    start_page,
    start_bank,
    start_pinned,
    pin_waiting,
    msg_valid,
    msg_sub,
    msg_aux,
    msg_cpn,
    msg_pay,
    ack_count,
    tx_valid,
    tx_ready,
    tx_dst,
    tx_op,
    tx_aux,
    tx_addr,
    tx_cpn,
    tx_pay,
    tbl_valid,
    tbl_ready,
    tbl_inverse,
    tbl_key,
    tbl_rsp_valid,
    tbl_rsp_ok,
    tbl_rsp_value,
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
    hx_pin_value,
    arb_req_valid,
    arb_req_partner,
    arb_req_forced,
    arb_rsp_valid,
    arb_rsp_ok,
    arb_release,
    arb_claim,
    done_valid,
    done_pin,
    done_ok,
    done_cause,
    event_migration,
    event_cancel
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  // Start kinds
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_MOVE = 3'd0;
  localparam [KIND_W-1:0] KIND_PIN = 3'd1;
  localparam [KIND_W-1:0] KIND_UNPIN = 3'd2;
  localparam [KIND_W-1:0] KIND_HOME_FWD = 3'd3;
  localparam [KIND_W-1:0] KIND_HOME_INV = 3'd4;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  input start_valid;
  output start_ready;
  input [KIND_W-1:0] start_kind;
  input [CPN_W-1:0] start_frame;
  input [PAGE_W-1:0] start_page;
  input [BANK_W-1:0] start_bank;
  input start_pinned;
  input pin_waiting;
  input msg_valid;
  input [MIG_SUB_W-1:0] msg_sub;
  input [DATA_AUX_W-1:0] msg_aux;
  input [CPN_W-1:0] msg_cpn;
  input [MIG_PAY_W-1:0] msg_pay;
  input [1:0] ack_count;
  output tx_valid;
  input tx_ready;
  output [EP_W-1:0] tx_dst;
  output [OP_W-1:0] tx_op;
  output [DATA_AUX_W-1:0] tx_aux;
  output [LINE_ADDR_W-1:0] tx_addr;
  output [CPN_W-1:0] tx_cpn;
  output [MIG_PAY_W-1:0] tx_pay;
  output tbl_valid;
  input tbl_ready;
  output tbl_inverse;
  output [CPN_W-1:0] tbl_key;
  input tbl_rsp_valid;
  input tbl_rsp_ok;
  input [CPN_W-1:0] tbl_rsp_value;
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
  output hx_pin_value;
  output arb_req_valid;
  output [BANK_W-1:0] arb_req_partner;
  output arb_req_forced;
  input arb_rsp_valid;
  input arb_rsp_ok;
  output arb_release;
  output arb_claim;
  output done_valid;
  output done_pin;
  output done_ok;
  output [PIN_CAUSE_W-1:0] done_cause;
  output event_migration;
  output event_cancel;

  // States
  localparam FSM_W = 5;
  localparam [FSM_W-1:0] S_IDLE = 5'd0;
  localparam [FSM_W-1:0] S_HOME_LOOKUP = 5'd1;
  localparam [FSM_W-1:0] S_OCCUPANT = 5'd2;
  localparam [FSM_W-1:0] S_PERMIT = 5'd3;
  localparam [FSM_W-1:0] S_FRAME = 5'd4;
  localparam [FSM_W-1:0] S_FRAME_WAIT = 5'd5;
  localparam [FSM_W-1:0] S_RESERVE = 5'd6;
  localparam [FSM_W-1:0] S_RESERVE_WAIT = 5'd7;
  localparam [FSM_W-1:0] S_SCAN = 5'd8;
  localparam [FSM_W-1:0] S_PRESENCE = 5'd9;
  localparam [FSM_W-1:0] S_PRESENCE_WAIT = 5'd10;
  localparam [FSM_W-1:0] S_XRESERVE = 5'd11;
  localparam [FSM_W-1:0] S_LOCK = 5'd12;
  localparam [FSM_W-1:0] S_LOCK_MSG = 5'd13;
  localparam [FSM_W-1:0] S_LOCK_WAIT = 5'd14;
  localparam [FSM_W-1:0] S_COMMIT = 5'd15;
  localparam [FSM_W-1:0] S_MAP = 5'd16;
  localparam [FSM_W-1:0] S_COMMIT_WAIT = 5'd17;
  localparam [FSM_W-1:0] S_STREAM = 5'd18;
  localparam [FSM_W-1:0] S_STREAM_MSG = 5'd19;
  localparam [FSM_W-1:0] S_HEAT_READ = 5'd20;
  localparam [FSM_W-1:0] S_HEAT_SEND = 5'd21;
  localparam [FSM_W-1:0] S_STREAM_WAIT = 5'd22;
  localparam [FSM_W-1:0] S_UNLOCK = 5'd23;
  localparam [FSM_W-1:0] S_UNLOCK_MSG = 5'd24;
  localparam [FSM_W-1:0] S_UNLOCK_WAIT = 5'd25;
  localparam [FSM_W-1:0] S_PIN_HEAT = 5'd26;
  localparam [FSM_W-1:0] S_RELEASE = 5'd27;
  localparam [FSM_W-1:0] S_CANCEL = 5'd28;
  localparam [FSM_W-1:0] S_ABORT = 5'd29;
  localparam [FSM_W-1:0] S_END = 5'd30;
  localparam [FSM_W-1:0] S_CANCEL_WAIT = 5'd31;

  reg [FSM_W-1:0] state_reg;

  // Swap description
  reg [KIND_W-1:0] kind_reg;
  reg [CPN_W-1:0] own_frame_reg;
  reg [PAGE_W-1:0] page_out_reg;
  reg [BANK_W-1:0] partner_reg;
  reg fixed_reg;
  reg [CPN_W-1:0] partner_frame_reg;
  reg [PAGE_W-1:0] page_in_reg;
  reg page_in_none_reg;
  reg page_out_none_reg;

  // Progress
  reg attempted_reg;
  reg permit_reg;
  reg frame_reg;
  reg scanned_reg;
  reg ok_reg;
  reg [PIN_CAUSE_W-1:0] cause_reg;
  reg cancel_sent_reg;
  reg lookup_sent_reg;
  reg heat_asked_reg;
  reg heat_written_reg;
  reg [HEAT_ENTRY_W-1:0] own_entry_reg;

  wire [EP_W-1:0] partner_ep = bank_ep({{(STOP_W - BANK_W) {1'b0}}, partner_reg});
  wire pin_only = kind_reg == KIND_UNPIN || (kind_reg == KIND_PIN && partner_reg == bank_id);

  // Line mover
  wire xf_issued;
  wire xf_finished;
  wire xf_idle;
  wire [LINES_PER_PAGE-1:0] own_vector;
  wire [MIG_COUNT_W-1:0] own_count;

  // Table changes
  wire [1:0] change;
  wire reserve_pending;
  wire commit_pending;
  wire release_pending;
  wire release_last;
  wire commit_end;
  wire map_done;
  wire [CLUSTER_W-1:0] map_cluster;
  wire map_second;
  wire commits_done;
  wire releases_done;

  // Mailbox of the partner's and the holders' answers
  wire got_tbl_done;
  wire frame_rsp;
  wire tbl_rsp;
  wire presence;
  wire locked;
  wire heat;
  wire finish;
  wire [DATA_AUX_W-1:0] rsp_aux;
  wire [CPN_W-1:0] rsp_cpn;
  wire [MIG_PAY_W-1:0] rsp_pay;
  wire [HEAT_ENTRY_W-1:0] partner_entry;

  // Message sends
  reg tx_valid_r;
  reg tx_map;
  reg [MIG_SUB_W-1:0] tx_sub;

  always @(*) begin
    tx_valid_r = 1'b1;
    tx_map = 1'b0;
    case (state_reg)
      S_FRAME: tx_sub = MIG_FRAME_REQ;
      S_RESERVE: begin
        tx_valid_r = reserve_pending;
        tx_sub = MIG_TBL_RESERVE;
      end
      S_COMMIT: begin
        tx_valid_r = commit_pending;
        tx_sub = MIG_TBL_COMMIT;
      end
      S_RELEASE: begin
        tx_valid_r = release_pending;
        tx_sub = MIG_TBL_RELEASE;
      end
      S_PRESENCE: tx_sub = MIG_PRESENCE;
      S_LOCK_MSG: tx_sub = MIG_LOCK;
      S_MAP: begin
        tx_map = 1'b1;
        tx_sub = MIG_LINE;
      end
      S_STREAM_MSG: begin
        tx_valid_r = locked && xf_drained;
        tx_sub = MIG_STREAM;
      end
      S_HEAT_SEND: tx_sub = MIG_HEAT;
      S_UNLOCK_MSG: tx_sub = MIG_UNLOCK;
      S_CANCEL: tx_sub = MIG_CANCEL;
      default: begin
        // MIG_LINE is never the initiator's, so it builds an empty message
        tx_valid_r = 1'b0;
        tx_sub = MIG_LINE;
      end
    endcase
  end

  zl2_mig_source_msg #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_msg (
      .bank_id(bank_id),
      .sub(tx_sub),
      .map(tx_map),
      .change(change),
      .pin(kind_reg == KIND_PIN),
      .pin_only(pin_only),
      .fixed(fixed_reg),
      .own_frame(own_frame_reg),
      .partner_frame(partner_frame_reg),
      .partner(partner_reg),
      .page_out(page_out_reg),
      .page_in(page_in_reg),
      .page_out_none(page_out_none_reg),
      .page_in_none(page_in_none_reg),
      .own_vector(own_vector),
      .own_count(own_count),
      .own_entry(own_entry_reg),
      .map_cluster(map_cluster),
      .map_second(map_second),
      .tx_dst(tx_dst),
      .tx_op(tx_op),
      .tx_aux(tx_aux),
      .tx_addr(tx_addr),
      .tx_cpn(tx_cpn),
      .tx_pay(tx_pay)
  );

  wire sent = tx_valid_r && tx_ready;

  assign tx_valid = tx_valid_r;

  // Own table lookups: where a homing page lives, then a frame's occupant
  wire lookup_state = state_reg == S_HOME_LOOKUP || state_reg == S_OCCUPANT;

  assign tbl_valid = lookup_state && !lookup_sent_reg;
  assign tbl_inverse = state_reg == S_OCCUPANT;
  assign tbl_key = state_reg == S_OCCUPANT ? own_frame_reg : {1'b0, page_out_reg};

  wire start_take = state_reg == S_IDLE && start_valid;

  // Line mover commands
  zl2_mig_source_mover #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_mover (
      .clk(clk),
      .rst_n(rst_n),
      .clear(start_take),
      .scan(state_reg == S_SCAN),
      .reserve(state_reg == S_XRESERVE),
      .lock(state_reg == S_LOCK),
      .stream(state_reg == S_STREAM),
      .unlock(state_reg == S_UNLOCK),
      .abort(state_reg == S_ABORT),
      .lock_waiting(state_reg == S_LOCK_WAIT),
      .frame(own_frame_reg),
      .partner_frame(partner_frame_reg),
      .partner_ep(partner_ep),
      .page_out(page_out_reg),
      .page_in(page_in_reg),
      .empty({page_in_none_reg, page_out_none_reg}),
      .partner_vector_load(state_reg == S_PRESENCE_WAIT && presence),
      .partner_count_load(state_reg == S_STREAM_MSG && sent),
      .rsp_vector(rsp_pay[0+:LINES_PER_PAGE]),
      .rsp_count(rsp_aux[MIG_COUNT_LSB+:MIG_COUNT_W]),
      .xf_cmd_valid(xf_cmd_valid),
      .xf_cmd_ready(xf_cmd_ready),
      .xf_cmd_op(xf_cmd_op),
      .xf_cmd_frame(xf_cmd_frame),
      .xf_cmd_partner_frame(xf_cmd_partner_frame),
      .xf_cmd_partner_ep(xf_cmd_partner_ep),
      .xf_cmd_page_out(xf_cmd_page_out),
      .xf_cmd_page_in(xf_cmd_page_in),
      .xf_cmd_vector(xf_cmd_vector),
      .xf_cmd_count(xf_cmd_count),
      .xf_cmd_empty(xf_cmd_empty),
      .xf_done_valid(xf_done_valid),
      .xf_done_vector(xf_done_vector),
      .xf_done_count(xf_done_count),
      .issued(xf_issued),
      .finished(xf_finished),
      .idle(xf_idle),
      .own_vector(own_vector),
      .own_count(own_count)
  );

  // Counter entries
  assign hx_rd_valid = state_reg == S_HEAT_READ && !heat_asked_reg;
  assign hx_rd_frame = own_frame_reg;
  assign hx_wr_valid = state_reg == S_STREAM_WAIT && heat && !heat_written_reg;
  assign hx_wr_frame = own_frame_reg;
  assign hx_wr_entry = partner_entry;
  assign hx_pin_valid = state_reg == S_PIN_HEAT;
  assign hx_pin_frame = own_frame_reg;
  assign hx_pin_value = kind_reg == KIND_PIN;

  // Permit
  assign arb_req_valid = state_reg == S_PERMIT;
  assign arb_req_partner = partner_reg;
  assign arb_req_forced = kind_reg != KIND_MOVE;
  assign arb_release = state_reg == S_END && permit_reg;

  // A pin or unpin claims the bank from its arrival until its permit answer,
  // so that no other swap takes the bank while the command waits
  assign arb_claim = pin_waiting
      || (state_reg == S_PERMIT && (kind_reg == KIND_PIN || kind_reg == KIND_UNPIN));

  assign start_ready = state_reg == S_IDLE;

  // Table changes and mailbox
  wire stream_end = (heat_written_reg || (hx_wr_valid && hx_wr_ready)) && xf_idle;
  wire cancel_end = releases_done && (!cancel_sent_reg || finish);
  wire finish_take = (state_reg == S_UNLOCK_WAIT && finish && xf_idle)
      || (state_reg == S_CANCEL_WAIT && cancel_end);

  zl2_mig_source_changes #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_changes (
      .clk(clk),
      .rst_n(rst_n),
      .clear(start_take),
      .pin_only(pin_only),
      .page_in_none(page_in_none_reg),
      .page_out_none(page_out_none_reg),
      .sent(sent),
      .reserving(state_reg == S_RESERVE),
      .committing(state_reg == S_COMMIT),
      .mapping(state_reg == S_MAP),
      .commit_waiting(state_reg == S_COMMIT_WAIT),
      .releasing(state_reg == S_RELEASE),
      .partner_reserved(state_reg == S_FRAME_WAIT && frame_rsp && rsp_aux[MIG_OK_BIT]),
      .reserve_granted(state_reg == S_RESERVE_WAIT && tbl_rsp && rsp_aux[MIG_OK_BIT]),
      .commit_restart(state_reg == S_LOCK_WAIT && xf_idle),
      .got_tbl_done(got_tbl_done),
      .ack_count(ack_count),
      .change(change),
      .reserve_pending(reserve_pending),
      .commit_pending(commit_pending),
      .release_pending(release_pending),
      .release_last(release_last),
      .commit_end(commit_end),
      .map_done(map_done),
      .map_cluster(map_cluster),
      .map_second(map_second),
      .commits_done(commits_done),
      .releases_done(releases_done)
  );

  zl2_mig_source_mailbox #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_mailbox (
      .clk(clk),
      .rst_n(rst_n),
      .msg_valid(msg_valid),
      .msg_sub(msg_sub),
      .msg_aux(msg_aux),
      .msg_cpn(msg_cpn),
      .msg_pay(msg_pay),
      .clear(start_take),
      .frame_rsp_take(state_reg == S_FRAME_WAIT && frame_rsp),
      .tbl_rsp_take(state_reg == S_RESERVE_WAIT && tbl_rsp),
      .presence_take(state_reg == S_PRESENCE_WAIT && presence),
      .locked_take(state_reg == S_STREAM_MSG && sent),
      .heat_take(state_reg == S_STREAM_WAIT && stream_end),
      .finish_take(finish_take),
      .got_tbl_done(got_tbl_done),
      .frame_rsp(frame_rsp),
      .tbl_rsp(tbl_rsp),
      .presence(presence),
      .locked(locked),
      .heat(heat),
      .finish(finish),
      .rsp_aux(rsp_aux),
      .rsp_cpn(rsp_cpn),
      .rsp_pay(rsp_pay),
      .partner_entry(partner_entry)
  );

  // Outcome
  reg done_valid_reg;
  reg done_pin_reg;
  reg done_ok_reg;
  reg [PIN_CAUSE_W-1:0] done_cause_reg;
  reg event_migration_reg;
  reg event_cancel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      attempted_reg <= 1'b0;
      permit_reg <= 1'b0;
      frame_reg <= 1'b0;
      scanned_reg <= 1'b0;
      ok_reg <= 1'b0;
      cause_reg <= PIN_CAUSE_NONE;
      cancel_sent_reg <= 1'b0;
      lookup_sent_reg <= 1'b0;
      heat_asked_reg <= 1'b0;
      heat_written_reg <= 1'b0;
      done_valid_reg <= 1'b0;
      done_pin_reg <= 1'b0;
      done_ok_reg <= 1'b0;
      done_cause_reg <= PIN_CAUSE_NONE;
      event_migration_reg <= 1'b0;
      event_cancel_reg <= 1'b0;
    end else begin
      done_valid_reg <= 1'b0;
      event_migration_reg <= 1'b0;
      event_cancel_reg <= 1'b0;

      if (tbl_valid && tbl_ready) lookup_sent_reg <= 1'b1;
      if (hx_rd_valid && hx_rd_ready) heat_asked_reg <= 1'b1;
      if (hx_wr_valid && hx_wr_ready) heat_written_reg <= 1'b1;

      case (state_reg)
        S_IDLE: begin
          if (start_valid) begin
            kind_reg <= start_kind;
            own_frame_reg <= start_frame;
            page_out_reg <= start_page;
            partner_reg <= start_bank;
            fixed_reg <= 1'b0;
            page_in_reg <= start_page;
            page_in_none_reg <= 1'b0;
            page_out_none_reg <= 1'b0;
            attempted_reg <= 1'b0;
            permit_reg <= 1'b0;
            frame_reg <= 1'b0;
            scanned_reg <= 1'b0;
            ok_reg <= 1'b0;
            cause_reg <= PIN_CAUSE_NONE;
            cancel_sent_reg <= 1'b0;
            lookup_sent_reg <= 1'b0;
            case (start_kind)
              KIND_PIN: begin
                // A page pinned to another bank stays where it is
                if (start_pinned && start_bank != bank_id) begin
                  cause_reg <= PIN_CAUSE_PINNED;
                  state_reg <= S_END;
                end else begin
                  attempted_reg <= 1'b1;
                  state_reg <= S_PERMIT;
                end
              end
              KIND_UNPIN: begin
                partner_reg <= bank_id;
                attempted_reg <= 1'b1;
                state_reg <= S_PERMIT;
              end
              KIND_HOME_FWD: begin
                // Page start_page lives in frame start_frame and goes back
                // to its own frame, which is in this bank
                fixed_reg <= 1'b1;
                partner_frame_reg <= start_frame;
                partner_reg <= start_frame[BANK_W-1:0];
                own_frame_reg <= {1'b0, start_page};
                attempted_reg <= 1'b1;
                state_reg <= S_PERMIT;
              end
              KIND_HOME_INV: begin
                // Frame start_frame of this bank gets its own page back
                fixed_reg <= 1'b1;
                page_out_reg <= start_frame[PAGE_W-1:0];
                page_in_reg <= start_frame[PAGE_W-1:0];
                state_reg <= S_HOME_LOOKUP;
              end
              default: begin
                attempted_reg <= 1'b1;
                state_reg <= S_PERMIT;
              end
            endcase
          end
        end

        S_HOME_LOOKUP: begin
          if (tbl_rsp_valid) begin
            lookup_sent_reg <= 1'b0;
            partner_frame_reg <= tbl_rsp_value;
            partner_reg <= tbl_rsp_value[BANK_W-1:0];
            if (!tbl_rsp_ok || tbl_rsp_value == own_frame_reg) begin
              cause_reg <= PIN_CAUSE_ERROR;
              state_reg <= S_END;
            end else begin
              attempted_reg <= 1'b1;
              state_reg <= S_PERMIT;
            end
          end
        end

        // The occupant is read under the permit, when no other swap can
        // change this bank's frames. A pinned page that has moved since its
        // home looked it up is left alone, also when it left the frame empty,
        // and the pin fails as busy. Only a homing swap takes an empty
        // frame, and no page leaves it then. Its page_out is set apart from
        // page_in, because the line movers sort parked requests by page and no
        // request for an empty frame can park.
        S_OCCUPANT: begin
          if (tbl_rsp_valid) begin
            lookup_sent_reg <= 1'b0;
            page_out_reg <= tbl_rsp_value[PAGE_W-1:0];
            if (tbl_rsp_ok && tbl_rsp_value[CPN_W-1]
                && (kind_reg == KIND_HOME_FWD || kind_reg == KIND_HOME_INV)) begin
              page_out_none_reg <= 1'b1;
              page_out_reg <= ~page_in_reg;
              state_reg <= S_FRAME;
            end else if (!tbl_rsp_ok) begin
              cause_reg <= PIN_CAUSE_ERROR;
              state_reg <= S_END;
            end else if (kind_reg == KIND_UNPIN
                         && (tbl_rsp_value[CPN_W-1] || tbl_rsp_value[PAGE_W-1:0] != page_out_reg)) begin
              // Only the pin command moves a pinned page, so a page that
              // moved while its unpin waited was never pinned
              ok_reg <= 1'b1;
              state_reg <= S_END;
            end else if (kind_reg == KIND_PIN
                         && (tbl_rsp_value[CPN_W-1] || tbl_rsp_value[PAGE_W-1:0] != page_out_reg)) begin
              cause_reg <= PIN_CAUSE_BUSY_BANK;
              state_reg <= S_END;
            end else if (tbl_rsp_value[CPN_W-1]) begin
              cause_reg <= PIN_CAUSE_ERROR;
              state_reg <= S_END;
            end else if (kind_reg == KIND_HOME_FWD && tbl_rsp_value == {1'b0, page_in_reg}) begin
              // The page came home while the homing swap waited
              cause_reg <= PIN_CAUSE_ERROR;
              state_reg <= S_END;
            end else begin
              state_reg <= pin_only ? S_RESERVE : S_FRAME;
            end
          end
        end

        S_PERMIT: begin
          if (arb_rsp_valid) begin
            if (arb_rsp_ok) begin
              permit_reg <= 1'b1;
              state_reg  <= S_OCCUPANT;
            end else if (kind_reg == KIND_UNPIN) begin
              // An unpin asks again until the swap that holds its bank ends
              state_reg <= S_PERMIT;
            end else begin
              cause_reg <= PIN_CAUSE_BUSY_BANK;
              state_reg <= S_END;
            end
          end
        end

        S_FRAME: begin
          if (sent) begin
            state_reg <= S_FRAME_WAIT;
          end
        end

        S_FRAME_WAIT: begin
          if (frame_rsp) begin
            if (rsp_aux[MIG_OK_BIT]) begin
              frame_reg <= 1'b1;
              partner_frame_reg <= rsp_cpn;
              // An empty partner frame sends no page, and page_in is then
              // set apart from page_out for the line mover
              page_in_reg <= rsp_pay[CPN_W-1] ? ~page_out_reg : rsp_pay[PAGE_W-1:0];
              page_in_none_reg <= rsp_pay[CPN_W-1];
              state_reg <= S_RESERVE;
            end else begin
              cause_reg <= rsp_aux[MIG_CAUSE_LSB+:PIN_CAUSE_W];
              state_reg <= S_END;
            end
          end
        end

        S_RESERVE: begin
          if (!reserve_pending) begin
            state_reg <= pin_only ? S_COMMIT : S_SCAN;
          end else if (sent) begin
            state_reg <= S_RESERVE_WAIT;
          end
        end

        S_RESERVE_WAIT: begin
          if (tbl_rsp) begin
            if (rsp_aux[MIG_OK_BIT]) begin
              state_reg <= S_RESERVE;
            end else begin
              cause_reg <= rsp_aux[MIG_PINNED_BIT] ? PIN_CAUSE_PINNED : PIN_CAUSE_TABLE_FULL;
              state_reg <= S_RELEASE;
            end
          end
        end

        S_SCAN: begin
          if (xf_finished) begin
            scanned_reg <= 1'b1;
            if (xf_done_ok) begin
              state_reg <= S_PRESENCE;
            end else begin
              cause_reg <= PIN_CAUSE_QUARANTINE;
              state_reg <= S_RELEASE;
            end
          end
        end

        S_PRESENCE: begin
          if (sent) begin
            state_reg <= S_PRESENCE_WAIT;
          end
        end

        S_PRESENCE_WAIT: begin
          if (presence) begin
            if (rsp_aux[MIG_OK_BIT]) begin
              state_reg <= S_XRESERVE;
            end else begin
              cause_reg <= PIN_CAUSE_QUARANTINE;
              state_reg <= S_RELEASE;
            end
          end
        end

        S_XRESERVE: begin
          if (xf_finished) begin
            if (xf_done_ok) begin
              state_reg <= S_LOCK;
            end else begin
              cause_reg <= PIN_CAUSE_QUARANTINE;
              state_reg <= S_RELEASE;
            end
          end
        end

        S_LOCK: begin
          if (xf_issued) begin
            state_reg <= S_LOCK_MSG;
          end
        end

        S_LOCK_MSG: begin
          if (sent) begin
            state_reg <= S_LOCK_WAIT;
          end
        end

        // Our stream starts once our own lock has settled, whether or not
        // the partner has locked yet. Lines that reach the partner early wait
        // in its window.
        S_LOCK_WAIT: begin
          if (xf_idle) begin
            state_reg <= S_STREAM;
          end
        end

        // The commits go out only once both frames have drained. The lines
        // already move then, because nothing in the stream reads the tables.
        S_COMMIT: begin
          if (commit_end) begin
            state_reg <= pin_only ? S_COMMIT_WAIT : S_MAP;
          end
        end

        S_MAP: begin
          if (sent && map_done) begin
            state_reg <= S_COMMIT_WAIT;
          end
        end

        S_COMMIT_WAIT: begin
          if (commits_done) begin
            heat_asked_reg <= 1'b0;
            heat_written_reg <= 1'b0;
            state_reg <= pin_only ? S_PIN_HEAT : S_HEAT_READ;
          end
        end

        S_STREAM: begin
          if (xf_issued) begin
            state_reg <= S_STREAM_MSG;
          end
        end

        S_STREAM_MSG: begin
          if (sent) begin
            state_reg <= S_COMMIT;
          end
        end

        S_HEAT_READ: begin
          if (heat_asked_reg && hx_rd_rsp_valid) begin
            own_entry_reg <= hx_rd_rsp_entry;
            state_reg <= S_HEAT_SEND;
          end
        end

        S_HEAT_SEND: begin
          if (sent) begin
            state_reg <= S_STREAM_WAIT;
          end
        end

        S_STREAM_WAIT: begin
          if (stream_end) begin
            state_reg <= S_UNLOCK;
          end
        end

        S_UNLOCK: begin
          if (xf_issued) begin
            state_reg <= S_UNLOCK_MSG;
          end
        end

        S_UNLOCK_MSG: begin
          if (sent) begin
            state_reg <= S_UNLOCK_WAIT;
          end
        end

        S_UNLOCK_WAIT: begin
          if (finish && xf_idle) begin
            ok_reg <= 1'b1;
            event_migration_reg <= 1'b1;
            state_reg <= S_END;
          end
        end

        S_PIN_HEAT: begin
          if (hx_pin_ready) begin
            ok_reg <= 1'b1;
            state_reg <= S_END;
          end
        end

        // Cancellation: drop the reservations, then the partner frame and the
        // line mover's scan and way reservations. The permit is kept until
        // every holder and the partner have answered, because a later swap
        // could otherwise meet a release or cancel still in flight.
        S_RELEASE: begin
          if (!release_pending || (sent && release_last)) begin
            state_reg <= frame_reg ? S_CANCEL : scanned_reg ? S_ABORT : S_CANCEL_WAIT;
          end
        end

        S_CANCEL: begin
          if (sent) begin
            cancel_sent_reg <= 1'b1;
            state_reg <= scanned_reg ? S_ABORT : S_CANCEL_WAIT;
          end
        end

        S_ABORT: begin
          if (xf_finished) begin
            scanned_reg <= 1'b0;
            state_reg   <= S_CANCEL_WAIT;
          end
        end

        S_CANCEL_WAIT: begin
          if (cancel_end) begin
            state_reg <= S_END;
          end
        end

        S_END: begin
          done_valid_reg <= 1'b1;
          done_pin_reg <= kind_reg == KIND_PIN || kind_reg == KIND_UNPIN;
          done_ok_reg <= ok_reg;
          done_cause_reg <= ok_reg ? PIN_CAUSE_NONE : cause_reg;
          event_cancel_reg <= attempted_reg && !ok_reg;
          permit_reg <= 1'b0;
          state_reg <= S_IDLE;
        end

        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  assign done_valid = done_valid_reg;
  assign done_pin = done_pin_reg;
  assign done_ok = done_ok_reg;
  assign done_cause = done_cause_reg;
  assign event_migration = event_migration_reg;
  assign event_cancel = event_cancel_reg;

endmodule
