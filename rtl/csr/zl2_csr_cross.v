// APB slave on pclk and the request and acknowledge handshake that carries
// each access into clk. ID, VERSION and unmapped addresses are answered on
// pclk alone, and every other access raises a request level that the clk side
// serves (global registers at once, bank registers over the side-band star)
// and answers with an acknowledge level. An access taken on pclk is carried
// out on clk even if presetn cuts it, and the clk side reports whether it is
// alive, so the APB side can fail accesses at once while it is not. After
// either reset the two sides pick the handshake up again by a ping round trip.
module zl2_csr_cross #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    pclk,
    presetn,
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_pwdata,
    s_apb_pready,
    s_apb_prdata,
    s_apb_pslverr,
    apb_word,
    apb_local,
    apb_local_data,
    apb_remote,
    init_done,
    request_write,
    request_word,
    request_wdata,
    request_is_bank,
    request_is_global,
    request_bank,
    global_value,
    pin_refused,
    maint_refused,
    query_start,
    query_answer,
    serve,
    query_wait,
    alive,
    m_sb_valid,
    m_sb_write,
    m_sb_addr,
    m_sb_wdata,
    s_sb_valid,
    s_sb_rdata
);

  `include "zl2_defs.vh"

  localparam APB_ADDR_W = 16;
  localparam APB_DATA_W = 32;
  localparam WORD_W = APB_ADDR_W - 2;
  localparam SB_ADDR_W = 6;
  localparam SB_DATA_W = 32;
  localparam BANK_WINDOW_W = 4;

  input pclk;
  input presetn;
  input clk;
  input rst_n;

  // APB
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [APB_DATA_W-1:0] s_apb_pwdata;
  output s_apb_pready;
  output [APB_DATA_W-1:0] s_apb_prdata;
  output s_apb_pslverr;

  // Decode of the APB address
  input [WORD_W-1:0] apb_word;
  input apb_local;
  input [APB_DATA_W-1:0] apb_local_data;
  input apb_remote;

  // clk side
  input init_done;
  output request_write;
  output [WORD_W-1:0] request_word;
  output [APB_DATA_W-1:0] request_wdata;
  input request_is_bank;
  input request_is_global;
  input [BANK_W-1:0] request_bank;
  input [APB_DATA_W-1:0] global_value;
  input pin_refused;
  input maint_refused;
  input query_start;
  input query_answer;
  output serve;
  output query_wait;
  output alive;

  // Side-band star
  output [NUM_BANKS-1:0] m_sb_valid;
  output [NUM_BANKS-1:0] m_sb_write;
  output [NUM_BANKS*SB_ADDR_W-1:0] m_sb_addr;
  output [NUM_BANKS*SB_DATA_W-1:0] m_sb_wdata;
  input [NUM_BANKS-1:0] s_sb_valid;
  input [NUM_BANKS*SB_DATA_W-1:0] s_sb_rdata;

  // pclk side

  localparam [1:0] P_IDLE = 2'd0;
  localparam [1:0] P_REQUEST = 2'd1;
  localparam [1:0] P_WAIT = 2'd2;
  localparam [1:0] P_RECOVER = 2'd3;

  reg [1:0] p_state_reg;
  reg request_reg;
  reg queued_reg;
  reg owed_reg;
  reg request_write_reg;
  reg [WORD_W-1:0] request_word_reg;
  reg [APB_DATA_W-1:0] request_wdata_reg;
  reg pready_reg;
  reg [APB_DATA_W-1:0] prdata_reg;
  reg pslverr_reg;

  // Status from the clk side: {notice, pong, alive, ready, ack}
  reg notice_reg;
  reg alive_reg;
  reg ready_reg;
  reg ack_reg;
  reg [APB_DATA_W-1:0] answer_data_reg;
  reg answer_error_reg;
  reg ping_reg;
  reg pong_reg;
  wire [4:0] status_sync;
  wire notice_sync = status_sync[4];
  wire pong_sync = status_sync[3];
  wire alive_sync = status_sync[2];
  wire ready_sync = status_sync[1];
  wire ack_sync = status_sync[0];

  zl2_sync #(
      .WIDTH (5),
      .STAGES(2)
  ) u_status_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d({notice_reg, pong_reg, alive_reg, ready_reg, ack_reg}),
      .q(status_sync)
  );

  // This copy of alive is not reset, so it is still valid while presetn is
  // low. It decides whether a taken access survives the pclk reset.
  wire alive_steady_sync;

  zl2_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_alive_sync (
      .clk(pclk),
      .rst_n(1'b1),
      .d(alive_reg),
      .q(alive_steady_sync)
  );

  // The synchronizer flops come out of presetn at zero, which would read as
  // clk being in reset, so the status is trusted only once they have refilled
  localparam SETTLE_W = 2;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 2'd3;

  reg [SETTLE_W-1:0] settle_count_reg;
  wire status_valid = settle_count_reg == SETTLE_CYCLES;

  always @(posedge pclk) begin
    if (!presetn) begin
      settle_count_reg <= {SETTLE_W{1'b0}};
    end else if (!status_valid) begin
      settle_count_reg <= settle_count_reg + 1'b1;
    end
  end

  // After presetn the handshake may be anywhere, and a short reset may not
  // even have been seen on clk. We drop ping, wait until clk echoes it low,
  // and only then pick the handshake up again from the request we kept. A
  // clk reset raises notice, and we answer it the same way, after dropping
  // whatever we hold, because clk serves nothing until it has seen ping fall
  // and rise again. A request raised before we saw the notice can then never
  // reach clk after it has started serving.
  reg [1:0] pong_low_count_reg;

  always @(posedge pclk) begin
    if (!presetn) begin
      pong_low_count_reg <= 2'd0;
    end else if (!status_valid || pong_sync) begin
      pong_low_count_reg <= 2'd0;
    end else if (pong_low_count_reg != 2'd2) begin
      pong_low_count_reg <= pong_low_count_reg + 1'b1;
    end
  end

  wire apb_access = s_apb_psel && s_apb_penable && !pready_reg;
  // notice is part of dead as well, so a synchronizer that resolves notice a
  // cycle before alive cannot let an access be taken as the recovery starts
  wire clk_dead = status_valid && (!alive_sync || notice_sync);
  wire apb_refused = !apb_remote || clk_dead;

  // A queued access is dropped while the clk side is not alive, because a
  // clk reset holds ready low and the handshake would keep it waiting for the
  // whole reset. An owed access gets PSLVERR at once, as a new one would.
  wire queued_drop = queued_reg && clk_dead;
  wire clk_reset_seen = status_valid && notice_sync && ping_reg;
  wire take = apb_access && !owed_reg && !apb_local && !apb_refused && !request_reg && !queued_reg;

  // An access is taken on its first access cycle, even while the previous
  // handshake is still returning to idle, because presetn can cut it on the
  // next edge. A taken access waits in queued_reg until the handshake is free.
  // owed_reg marks that its master is still waiting for pready.
  always @(posedge pclk) begin
    if (!presetn) begin
      p_state_reg <= P_RECOVER;
      owed_reg <= 1'b0;
      ping_reg <= 1'b0;
      pready_reg <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg <= {APB_DATA_W{1'b0}};

      // A pclk reset keeps the taken access, so a cut MAP_QUERY write still
      // does its lookup. Only a clk side that is not alive drops it, which is
      // also what defines these flops at power-on.
      if (!alive_steady_sync) begin
        request_reg <= 1'b0;
        queued_reg  <= 1'b0;
      end
    end else begin
      pready_reg <= 1'b0;

      case (p_state_reg)
        P_REQUEST: begin
          if (ack_sync || !alive_sync) begin
            request_reg <= 1'b0;
            owed_reg <= 1'b0;
            p_state_reg <= P_WAIT;
            if (owed_reg) begin
              pready_reg  <= 1'b1;
              pslverr_reg <= !ack_sync || answer_error_reg;
              prdata_reg  <= (ack_sync && !answer_error_reg) ? answer_data_reg : {APB_DATA_W{1'b0}};
            end
          end
        end

        P_RECOVER: begin
          if (pong_low_count_reg == 2'd2) begin
            ping_reg <= 1'b1;
            p_state_reg <= request_reg ? P_REQUEST : P_WAIT;
          end
        end

        P_WAIT: begin
          if (ready_sync && !ack_sync) begin
            p_state_reg <= P_IDLE;
          end
        end

        default: begin
          if (queued_reg && !queued_drop) begin
            queued_reg  <= 1'b0;
            request_reg <= 1'b1;
            p_state_reg <= P_REQUEST;
          end
        end
      endcase

      if (queued_drop || clk_reset_seen) begin
        queued_reg <= 1'b0;
        if (owed_reg) begin
          owed_reg <= 1'b0;
          pready_reg <= 1'b1;
          pslverr_reg <= 1'b1;
          prdata_reg <= {APB_DATA_W{1'b0}};
        end
      end

      if (clk_reset_seen) begin
        request_reg <= 1'b0;
        ping_reg <= 1'b0;
        p_state_reg <= P_RECOVER;
      end

      // New accesses
      if (apb_access && !owed_reg) begin
        if (apb_local) begin
          pready_reg  <= 1'b1;
          pslverr_reg <= 1'b0;
          prdata_reg  <= apb_local_data;
        end else if (apb_refused) begin
          pready_reg  <= 1'b1;
          pslverr_reg <= 1'b1;
          prdata_reg  <= {APB_DATA_W{1'b0}};
        end else if (take) begin
          owed_reg <= 1'b1;
          if (p_state_reg == P_IDLE) begin
            request_reg <= 1'b1;
            p_state_reg <= P_REQUEST;
          end else begin
            queued_reg <= 1'b1;
          end
        end
      end
    end
  end

  // Request payload, loaded when the access is taken and stable until the
  // request level falls
  always @(posedge pclk) begin
    if (presetn && take) begin
      request_write_reg <= s_apb_pwrite;
      request_word_reg  <= apb_word;
      request_wdata_reg <= s_apb_pwdata;
    end
  end

  assign s_apb_pready  = pready_reg;
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;

  // clk side

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_BANK = 3'd1;
  localparam [2:0] C_ACK = 3'd2;
  localparam [2:0] C_DROP = 3'd3;
  localparam [2:0] C_QUERY = 3'd4;

  wire ping_sync;
  wire request_sync;

  zl2_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_request_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d({ping_reg, request_reg}),
      .q({ping_sync, request_sync})
  );

  reg [2:0] c_state_reg;
  reg [2:0] c_state_next;
  reg armed_reg;
  reg [BANK_W-1:0] target_bank_reg;

  // Side-band registers at both ends
  reg [NUM_BANKS-1:0] sb_valid_reg;
  reg [NUM_BANKS-1:0] sb_write_reg;
  reg [SB_ADDR_W-1:0] sb_addr_reg[0:NUM_BANKS-1];
  reg [SB_DATA_W-1:0] sb_wdata_reg[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] sb_answer_valid_reg;
  reg [SB_DATA_W-1:0] sb_answer_rdata_reg[0:NUM_BANKS-1];

  wire accept = c_state_reg == C_IDLE && request_sync && armed_reg;
  assign serve = accept && alive_reg;
  wire bank_start = serve && request_is_bank;
  wire bank_answer = c_state_reg == C_BANK && sb_answer_valid_reg[target_bank_reg];

  // Handshake
  always @(*) begin
    c_state_next = c_state_reg;
    case (c_state_reg)
      C_IDLE: begin
        if (bank_start) begin
          c_state_next = C_BANK;
        end else if (query_start) begin
          c_state_next = C_QUERY;
        end else if (accept) begin
          c_state_next = C_ACK;
        end
      end
      C_QUERY: begin
        if (query_answer) begin
          c_state_next = C_ACK;
        end
      end
      C_BANK: begin
        if (bank_answer) begin
          c_state_next = C_ACK;
        end
      end
      C_ACK: begin
        if (!request_sync) begin
          c_state_next = C_DROP;
        end
      end
      default: c_state_next = C_IDLE;
    endcase
  end

  // A request still up when we come out of reset was raised before the
  // reset, and one may still be on its way. We take none until the APB side
  // has answered our notice by a ping that falls and rises, with no request
  // up, and only then report ready and alive. The synchronizers restart at
  // zero, so nothing is read from them until they have refilled.
  reg [SETTLE_W-1:0] c_settle_count_reg;
  wire request_valid = c_settle_count_reg == SETTLE_CYCLES;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_settle_count_reg <= {SETTLE_W{1'b0}};
    end else if (!request_valid) begin
      c_settle_count_reg <= c_settle_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c_state_reg <= C_IDLE;
      armed_reg <= 1'b0;
      notice_reg <= 1'b1;
      pong_reg <= 1'b1;
      alive_reg <= 1'b0;
      ready_reg <= 1'b0;
      ack_reg <= 1'b0;
    end else begin
      c_state_reg <= c_state_next;
      alive_reg <= init_done && armed_reg;
      if (request_valid) begin
        pong_reg <= ping_sync;
        if (!ping_sync) begin
          notice_reg <= 1'b0;
        end
        if (!notice_reg && ping_sync && c_state_reg == C_IDLE && !request_sync) begin
          armed_reg <= 1'b1;
        end
      end
      ready_reg <= c_state_next == C_IDLE && !request_sync && request_valid && armed_reg;
      ack_reg   <= c_state_next == C_ACK;
    end
  end

  // The answer has no reset, because the APB side may still read it after a
  // clk reset that came just behind its acknowledge. It is loaded before ack
  // rises and held while clk is in reset.
  always @(posedge clk) begin
    if (rst_n) begin
      if (query_answer) begin
        answer_error_reg <= 1'b0;
        answer_data_reg  <= {APB_DATA_W{1'b0}};
      end else if (accept && !bank_start && !query_start) begin
        answer_error_reg <= !serve || !request_is_global || pin_refused || maint_refused;
        answer_data_reg <= (serve && request_is_global && !request_write_reg) ? global_value
                                                                              : {APB_DATA_W{1'b0}};
      end else if (bank_answer) begin
        answer_error_reg <= 1'b0;
        answer_data_reg <= request_write_reg ? {APB_DATA_W{1'b0}}
                                             : sb_answer_rdata_reg[target_bank_reg];
      end
    end
  end

  always @(posedge clk) begin
    if (bank_start) begin
      target_bank_reg <= request_bank;
    end
  end

  // Side-band star
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_sideband
      always @(posedge clk) begin
        if (!rst_n) begin
          sb_valid_reg[bank] <= 1'b0;
          sb_answer_valid_reg[bank] <= 1'b0;
        end else begin
          sb_valid_reg[bank] <= bank_start && request_bank == bank;
          sb_answer_valid_reg[bank] <= s_sb_valid[bank];
        end
      end

      always @(posedge clk) begin
        if (bank_start && request_bank == bank) begin
          sb_write_reg[bank] <= request_write_reg;
          sb_addr_reg[bank] <= {
            {(SB_ADDR_W - BANK_WINDOW_W) {1'b0}}, request_word_reg[BANK_WINDOW_W-1:0]
          };
          sb_wdata_reg[bank] <= request_wdata_reg;
        end
        if (s_sb_valid[bank]) begin
          sb_answer_rdata_reg[bank] <= s_sb_rdata[bank*SB_DATA_W+:SB_DATA_W];
        end
      end

      assign m_sb_valid[bank] = sb_valid_reg[bank];
      assign m_sb_write[bank] = sb_write_reg[bank];
      assign m_sb_addr[bank*SB_ADDR_W+:SB_ADDR_W] = sb_addr_reg[bank];
      assign m_sb_wdata[bank*SB_DATA_W+:SB_DATA_W] = sb_wdata_reg[bank];
    end
  endgenerate

  assign request_write = request_write_reg;
  assign request_word = request_word_reg;
  assign request_wdata = request_wdata_reg;
  assign query_wait = c_state_reg == C_QUERY;
  assign alive = alive_reg;

endmodule
