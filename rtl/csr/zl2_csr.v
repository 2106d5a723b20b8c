// APB register block and its crossing into the clk domain.
// ID, VERSION and unmapped addresses are answered on pclk alone. Every other
// access raises a request level that is synchronized into clk, served there
// (global registers at once, bank registers over the side-band star) and
// answered with an acknowledge level, in a four-phase handshake. The clk side
// also reports whether it is alive (out of reset and past the init sweep), so
// the APB side can fail accesses at once while it is not.
module zl2_csr #(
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
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_pready,
    s_apb_prdata,
    s_apb_pslverr,
    m_sb_valid,
    m_sb_write,
    m_sb_addr,
    m_sb_wdata,
    s_sb_valid,
    s_sb_rdata,
    cfg_ctrl,
    cfg_thresh,
    cfg_rate_cap,
    s_err_valid,
    s_err_cause,
    s_err_addr,
    s_err_causes,
    s_err_count,
    m_pin_valid,
    m_pin_unpin,
    m_pin_page,
    m_pin_bank,
    s_pin_done_valid,
    s_pin_done_ok,
    s_pin_done_cause,
    m_query_valid,
    m_query_page,
    s_query_valid,
    s_query_cpn,
    s_query_pin,
    s_query_err,
    m_maint_valid,
    m_maint_op,
    m_maint_setway,
    m_maint_addr,
    m_maint_set,
    m_maint_way,
    s_maint_done_valid,
    s_maint_done_flags,
    s_maint_done_cause,
    mig_running,
    init_done,
    irq
);

  `include "zl2_defs.vh"

  localparam APB_ADDR_W = 16;
  localparam APB_DATA_W = 32;
  localparam APB_STRB_W = 4;
  localparam APB_PROT_W = 3;
  localparam WORD_W = APB_ADDR_W - 2;
  localparam SB_ADDR_W = 6;
  localparam SB_DATA_W = 32;
  localparam RATE_CAP_W = 16;
  localparam ERR_CAUSE_W = 4;
  localparam ERR_SOURCES = NUM_BANKS + NUM_BRIDGES;
  localparam ERR_SOURCE_W = 5;
  localparam IRQ_BITS = 8;
  localparam integer BRIDGE_SOURCE_BASE = 16;
  localparam ERR_TOTAL_W = 8;

  // Register words (byte offset / 4)
  localparam [WORD_W-1:0] WORD_ID = 14'h000;
  localparam [WORD_W-1:0] WORD_VERSION = 14'h001;
  localparam [WORD_W-1:0] WORD_CONFIG = 14'h002;
  localparam [WORD_W-1:0] WORD_STATUS = 14'h003;
  localparam [WORD_W-1:0] WORD_CTRL = 14'h004;
  localparam [WORD_W-1:0] WORD_THRESH = 14'h005;
  localparam [WORD_W-1:0] WORD_RATE_CAP = 14'h006;
  localparam [WORD_W-1:0] WORD_IRQ_STATUS = 14'h008;
  localparam [WORD_W-1:0] WORD_IRQ_ENABLE = 14'h009;
  localparam [WORD_W-1:0] WORD_ERR_INFO = 14'h00A;
  localparam [WORD_W-1:0] WORD_ERR_ADDR_LO = 14'h00B;
  localparam [WORD_W-1:0] WORD_ERR_ADDR_HI = 14'h00C;
  localparam [WORD_W-1:0] WORD_PIN_PAGE = 14'h010;
  localparam [WORD_W-1:0] WORD_PIN_CMD = 14'h011;
  localparam [WORD_W-1:0] WORD_PIN_STATUS = 14'h012;
  localparam [WORD_W-1:0] WORD_MAP_QUERY = 14'h013;
  localparam [WORD_W-1:0] WORD_MAP_RESULT = 14'h014;
  localparam [WORD_W-1:0] WORD_MAP_FRAME = 14'h015;
  localparam [WORD_W-1:0] WORD_MAINT_ADDR_LO = 14'h018;
  localparam [WORD_W-1:0] WORD_MAINT_ADDR_HI = 14'h019;
  localparam [WORD_W-1:0] WORD_MAINT_CMD = 14'h01A;
  localparam [WORD_W-1:0] WORD_MAINT_STATUS = 14'h01B;
  localparam PIN_UNPIN_BIT = 8;
  localparam IRQ_PIN_FAILED = 6;
  localparam IRQ_MAINT_DONE = 7;

  // MAINT_CMD fields
  localparam MAINT_SETWAY_BIT = 2;
  localparam MAINT_WAY_LSB = 4;
  localparam MAINT_BANK_LSB = 8;
  localparam MAINT_SET_LSB = 16;
  localparam MAINT_ADDR_LO_W = 32 - LINE_OFFSET_W;
  localparam MAINT_ADDR_HI_W = LINE_ADDR_W - MAINT_ADDR_LO_W;

  // Bank windows: 0x100 + 0x40 * bank, nine words each
  localparam BANK_WINDOW_W = 4;
  localparam BANK_INDEX_W = WORD_W - BANK_WINDOW_W;
  localparam [BANK_INDEX_W-1:0] BANK_WINDOW_BASE = 10'd4;
  localparam integer BANK_COUNT_I = NUM_BANKS;
  localparam [BANK_INDEX_W-1:0] BANK_COUNT = BANK_COUNT_I[BANK_INDEX_W-1:0];
  localparam [BANK_WINDOW_W-1:0] BANK_LAST_WORD = 4'd8;

  localparam [APB_DATA_W-1:0] ID_VALUE = 32'h5A4C3200;
  localparam [APB_DATA_W-1:0] VERSION_VALUE = 32'h00010000;

  // Reset values
  localparam [3:0] CTRL_RESET = 4'hE;
  localparam [5:0] T1_RESET = 6'd8;
  localparam [7:0] T2_RESET = 8'd32;
  localparam [RATE_CAP_W-1:0] RATE_CAP_RESET = 16'd256;

  // CONFIG fields
  localparam integer LOG2_BANKS_I = $clog2(NUM_BANKS);
  localparam integer LOG2_BANK_BYTES_I = $clog2(BANK_BYTES);
  localparam integer REMAP_EIGHTHS_I = REMAP_ENTRIES / 8;
  localparam [APB_DATA_W-1:0] CONFIG_VALUE = (LOG2_BANKS_I & 32'h1F)
      | ((LOG2_BANK_BYTES_I & 32'h1F) << 8)
      | ((RING_DATA_W == 512) ? 32'h0001_0000 : 32'h0)
      | ((REMAP_EIGHTHS_I & 32'hFF) << 20);

  input pclk;
  input presetn;
  input clk;
  input rst_n;

  // APB
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [APB_ADDR_W-1:0] s_apb_paddr;
  input [APB_DATA_W-1:0] s_apb_pwdata;
  // Writes are taken whole and protection is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input [APB_STRB_W-1:0] s_apb_pstrb;
  input [APB_PROT_W-1:0] s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output s_apb_pready;
  output [APB_DATA_W-1:0] s_apb_prdata;
  output s_apb_pslverr;

  // Side-band star
  output [NUM_BANKS-1:0] m_sb_valid;
  output [NUM_BANKS-1:0] m_sb_write;
  output [NUM_BANKS*SB_ADDR_W-1:0] m_sb_addr;
  output [NUM_BANKS*SB_DATA_W-1:0] m_sb_wdata;
  input [NUM_BANKS-1:0] s_sb_valid;
  input [NUM_BANKS*SB_DATA_W-1:0] s_sb_rdata;

  // Configuration copies
  output [31:0] cfg_ctrl;
  output [31:0] cfg_thresh;
  output [RATE_CAP_W-1:0] cfg_rate_cap;

  // Error events, banks first, then bridges 0 and 1
  input [ERR_SOURCES-1:0] s_err_valid;
  input [ERR_SOURCES*ERR_CAUSE_W-1:0] s_err_cause;
  input [ERR_SOURCES*LINE_ADDR_W-1:0] s_err_addr;
  // Every event of a bank in that cycle, the first one included
  input [NUM_BANKS*ERR_CAUSES-1:0] s_err_causes;
  input [NUM_BANKS*ERR_COUNT_W-1:0] s_err_count;

  // Pins and page queries, to the page's OS home bank
  output [NUM_BANKS-1:0] m_pin_valid;
  output m_pin_unpin;
  output [PAGE_W-1:0] m_pin_page;
  output [BANK_W-1:0] m_pin_bank;
  input [NUM_BANKS-1:0] s_pin_done_valid;
  input [NUM_BANKS-1:0] s_pin_done_ok;
  input [NUM_BANKS*PIN_CAUSE_W-1:0] s_pin_done_cause;
  output [NUM_BANKS-1:0] m_query_valid;
  output [PAGE_W-1:0] m_query_page;
  input [NUM_BANKS-1:0] s_query_valid;
  input [NUM_BANKS*CPN_W-1:0] s_query_cpn;
  input [NUM_BANKS-1:0] s_query_pin;
  input [NUM_BANKS-1:0] s_query_err;
  input mig_running;

  // Maintenance commands, by address to the line's OS home bank or by set
  // and way to the named bank
  output [NUM_BANKS-1:0] m_maint_valid;
  output [MAINT_OP_W-1:0] m_maint_op;
  output m_maint_setway;
  output [LINE_ADDR_W-1:0] m_maint_addr;
  output [SET_W-1:0] m_maint_set;
  output [WAY_W-1:0] m_maint_way;
  input [NUM_BANKS-1:0] s_maint_done_valid;
  input [NUM_BANKS*MAINT_FLAGS_W-1:0] s_maint_done_flags;
  input [NUM_BANKS*MAINT_CAUSE_W-1:0] s_maint_done_cause;

  input init_done;
  output irq;

  // Address decode shared by both sides
  function automatic is_bank_word;
    input [WORD_W-1:0] word;
    reg [BANK_INDEX_W-1:0] window;
    begin
      window = word[WORD_W-1:BANK_WINDOW_W];
      is_bank_word = window >= BANK_WINDOW_BASE && window - BANK_WINDOW_BASE < BANK_COUNT
          && word[BANK_WINDOW_W-1:0] <= BANK_LAST_WORD;
    end
  endfunction

  function automatic is_global_word;
    input [WORD_W-1:0] word;
    begin
      case (word)
        WORD_CONFIG, WORD_STATUS, WORD_CTRL, WORD_THRESH, WORD_RATE_CAP, WORD_IRQ_STATUS,
            WORD_IRQ_ENABLE, WORD_ERR_INFO, WORD_ERR_ADDR_LO, WORD_ERR_ADDR_HI, WORD_PIN_PAGE,
            WORD_PIN_CMD, WORD_PIN_STATUS, WORD_MAP_QUERY, WORD_MAP_RESULT, WORD_MAP_FRAME,
            WORD_MAINT_ADDR_LO, WORD_MAINT_ADDR_HI, WORD_MAINT_CMD, WORD_MAINT_STATUS:
        is_global_word = 1'b1;
        default: is_global_word = 1'b0;
      endcase
    end
  endfunction

  // pclk side

  localparam [1:0] P_IDLE = 2'd0;
  localparam [1:0] P_REQUEST = 2'd1;
  localparam [1:0] P_WAIT = 2'd2;
  localparam [1:0] P_RECOVER = 2'd3;

  reg [1:0] p_state_reg;
  reg request_reg;
  reg request_write_reg;
  reg [WORD_W-1:0] request_word_reg;
  reg [APB_DATA_W-1:0] request_wdata_reg;
  reg pready_reg;
  reg [APB_DATA_W-1:0] prdata_reg;
  reg pslverr_reg;

  // Status from the clk side: {pong, alive, ready, ack}
  reg alive_reg;
  reg ready_reg;
  reg ack_reg;
  reg [APB_DATA_W-1:0] answer_data_reg;
  reg answer_error_reg;
  reg ping_reg;
  reg pong_reg;
  wire [3:0] status_sync;
  wire pong_sync = status_sync[3];
  wire alive_sync = status_sync[2];
  wire ready_sync = status_sync[1];
  wire ack_sync = status_sync[0];

  zl2_sync #(
      .WIDTH (4),
      .STAGES(2)
  ) u_status_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d({pong_reg, alive_reg, ready_reg, ack_reg}),
      .q(status_sync)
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

  // After presetn the clk side may still hold an access from before the
  // reset, and a short reset may not even have been seen there. We drop ping,
  // wait until clk echoes it low (so it has seen our request low as well),
  // and only then wait for the handshake to go idle.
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

  // Byte address bits [1:0] are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] apb_byte = s_apb_paddr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] apb_word = s_apb_paddr[APB_ADDR_W-1:2];
  wire apb_access = s_apb_psel && s_apb_penable && !pready_reg;
  wire apb_local = apb_word == WORD_ID || apb_word == WORD_VERSION;
  wire apb_remote = is_global_word(apb_word) || is_bank_word(apb_word);

  always @(posedge pclk) begin
    if (!presetn) begin
      p_state_reg <= P_RECOVER;
      request_reg <= 1'b0;
      ping_reg <= 1'b0;
      pready_reg <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg <= {APB_DATA_W{1'b0}};
    end else begin
      pready_reg <= 1'b0;

      case (p_state_reg)
        P_REQUEST: begin
          if (ack_sync) begin
            request_reg <= 1'b0;
            pready_reg  <= 1'b1;
            pslverr_reg <= answer_error_reg;
            prdata_reg  <= answer_error_reg ? {APB_DATA_W{1'b0}} : answer_data_reg;
            p_state_reg <= P_WAIT;
          end else if (!alive_sync) begin
            request_reg <= 1'b0;
            pready_reg  <= 1'b1;
            pslverr_reg <= 1'b1;
            prdata_reg  <= {APB_DATA_W{1'b0}};
            p_state_reg <= P_WAIT;
          end
        end

        default: begin
          if (p_state_reg == P_RECOVER && pong_low_count_reg == 2'd2) begin
            ping_reg <= 1'b1;
            p_state_reg <= P_WAIT;
          end
          if (p_state_reg == P_WAIT && ready_sync && !ack_sync) begin
            p_state_reg <= P_IDLE;
          end

          if (apb_access) begin
            if (apb_local) begin
              pready_reg  <= 1'b1;
              pslverr_reg <= 1'b0;
              prdata_reg  <= (apb_word == WORD_ID) ? ID_VALUE : VERSION_VALUE;
            end else if (!apb_remote || (status_valid && !alive_sync)) begin
              pready_reg  <= 1'b1;
              pslverr_reg <= 1'b1;
              prdata_reg  <= {APB_DATA_W{1'b0}};
            end else if (p_state_reg == P_IDLE) begin
              request_reg <= 1'b1;
              p_state_reg <= P_REQUEST;
            end
          end
        end
      endcase
    end
  end

  // Request payload, stable while the request level is up
  always @(posedge pclk) begin
    if (p_state_reg == P_IDLE && apb_access) begin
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

  // Global registers
  reg [3:0] ctrl_reg;
  reg [5:0] t1_reg;
  reg [7:0] t2_reg;
  reg [RATE_CAP_W-1:0] rate_cap_reg;
  reg [IRQ_BITS-1:0] irq_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg err_info_valid_reg;
  reg err_multiple_reg;
  reg [ERR_TOTAL_W-1:0] err_total_reg;
  reg [ERR_SOURCE_W-1:0] err_source_reg;
  reg [ERR_CAUSE_W-1:0] err_cause_reg;
  reg [LINE_ADDR_W-1:0] err_line_reg;

  // Side-band registers at both ends
  reg [NUM_BANKS-1:0] sb_valid_reg;
  reg [NUM_BANKS-1:0] sb_write_reg;
  reg [SB_ADDR_W-1:0] sb_addr_reg[0:NUM_BANKS-1];
  reg [SB_DATA_W-1:0] sb_wdata_reg[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] sb_answer_valid_reg;
  reg [SB_DATA_W-1:0] sb_answer_rdata_reg[0:NUM_BANKS-1];

  wire [BANK_INDEX_W-1:0] request_window = request_word_reg[WORD_W-1:BANK_WINDOW_W];
  // Only the low bits name a bank, the window check has covered the rest
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANK_INDEX_W-1:0] request_bank_index = request_window - BANK_WINDOW_BASE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_W-1:0] request_bank = request_bank_index[BANK_W-1:0];
  wire request_is_bank = is_bank_word(request_word_reg);
  wire request_is_global = is_global_word(request_word_reg);

  wire accept = c_state_reg == C_IDLE && request_sync;
  wire serve = accept && armed_reg && alive_reg;
  wire global_write = serve && request_is_global && request_write_reg;
  wire bank_start = serve && request_is_bank;
  wire bank_answer = c_state_reg == C_BANK && sb_answer_valid_reg[target_bank_reg];

  // A page query holds its APB write until the answer is in, so a read of
  // MAP_RESULT right after it sees DONE. A pin command completes at once and
  // is refused while one is running.
  reg pin_busy_reg;
  wire pin_fail_event;
  reg [PAGE_W-1:0] pin_page_reg;
  reg pin_done_reg;
  reg pin_failed_reg;
  reg [PIN_CAUSE_W-1:0] pin_cause_reg;
  reg map_done_reg;
  reg [PAGE_W-1:0] map_page_reg;
  reg [CPN_W-1:0] map_cpn_reg;
  reg map_pin_reg;
  reg map_err_reg;
  reg running_reg;
  wire query_start = serve && request_write_reg && request_word_reg == WORD_MAP_QUERY;
  wire pin_start = serve && request_write_reg && request_word_reg == WORD_PIN_CMD && !pin_busy_reg;
  wire pin_refused = serve && request_write_reg && request_word_reg == WORD_PIN_CMD && pin_busy_reg;
  reg query_answer_reg;
  wire query_answer = c_state_reg == C_QUERY && query_answer_reg;

  // A MAINT_CMD write completes at once, as a PIN_CMD write does, and is
  // refused while a command runs or for operation 0
  reg maint_busy_reg;
  reg maint_done_reg;
  reg maint_error_reg;
  reg [MAINT_FLAGS_W-1:0] maint_flags_reg;
  reg [MAINT_CAUSE_W-1:0] maint_cause_reg;
  reg [LINE_ADDR_W-1:0] maint_line_reg;
  wire maint_finished;
  wire maint_write = serve && request_write_reg && request_word_reg == WORD_MAINT_CMD;
  wire maint_op_valid = request_wdata_reg[MAINT_OP_W-1:0] != {MAINT_OP_W{1'b0}};
  wire maint_start = maint_write && !maint_busy_reg && maint_op_valid;
  wire maint_refused = maint_write && (maint_busy_reg || !maint_op_valid);

  // Read value of the global registers
  reg [APB_DATA_W-1:0] global_value;

  always @(*) begin
    global_value = {APB_DATA_W{1'b0}};
    case (request_word_reg)
      WORD_CONFIG: global_value = CONFIG_VALUE;
      WORD_STATUS: global_value[1:0] = {running_reg, alive_reg};
      WORD_CTRL: global_value[3:0] = ctrl_reg;
      WORD_THRESH: global_value = {16'd0, t2_reg, 2'd0, t1_reg};
      WORD_RATE_CAP: global_value[RATE_CAP_W-1:0] = rate_cap_reg;
      WORD_IRQ_STATUS: global_value[IRQ_BITS-1:0] = irq_status_reg;
      WORD_IRQ_ENABLE: global_value[IRQ_BITS-1:0] = irq_enable_reg;
      WORD_ERR_INFO: begin
        global_value[31] = err_info_valid_reg;
        global_value[30] = err_multiple_reg;
        global_value[20:16] = err_source_reg;
        global_value[15:8] = err_total_reg;
        global_value[3:0] = err_cause_reg;
      end
      WORD_ERR_ADDR_LO: global_value = {err_line_reg[25:0], {LINE_OFFSET_W{1'b0}}};
      WORD_ERR_ADDR_HI: global_value[11:0] = err_line_reg[LINE_ADDR_W-1:26];
      WORD_PIN_PAGE: global_value = pin_page_reg;
      WORD_PIN_STATUS: begin
        global_value[0]   = pin_busy_reg;
        global_value[1]   = pin_done_reg;
        global_value[2]   = pin_failed_reg;
        global_value[7:4] = pin_cause_reg;
      end
      WORD_MAP_RESULT: begin
        global_value[0]  = map_done_reg;
        global_value[1]  = map_done_reg && map_cpn_reg != {1'b0, map_page_reg};
        global_value[2]  = map_pin_reg;
        global_value[3]  = map_err_reg;
        global_value[16] = map_cpn_reg[CPN_W-1];
      end
      WORD_MAP_FRAME: global_value = map_cpn_reg[PAGE_W-1:0];
      WORD_MAINT_ADDR_LO:
      global_value = {maint_line_reg[MAINT_ADDR_LO_W-1:0], {LINE_OFFSET_W{1'b0}}};
      WORD_MAINT_ADDR_HI:
      global_value[MAINT_ADDR_HI_W-1:0] = maint_line_reg[LINE_ADDR_W-1:MAINT_ADDR_LO_W];
      WORD_MAINT_STATUS: begin
        global_value[0] = maint_busy_reg;
        global_value[1] = maint_done_reg;
        global_value[2] = maint_error_reg;
        global_value[5:3] = maint_flags_reg;
        global_value[11:8] = maint_cause_reg;
      end
      default: global_value = {APB_DATA_W{1'b0}};
    endcase
  end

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
  // reset, so it is answered with an error rather than served. The request
  // synchronizer restarts at zero, so we arm only once it has refilled.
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
      pong_reg <= 1'b0;
      alive_reg <= 1'b0;
      ready_reg <= 1'b0;
      ack_reg <= 1'b0;
      answer_error_reg <= 1'b0;
      answer_data_reg <= {APB_DATA_W{1'b0}};
    end else begin
      c_state_reg <= c_state_next;
      alive_reg <= init_done;
      pong_reg <= ping_sync;
      if (c_state_reg == C_IDLE && request_valid && !request_sync) begin
        armed_reg <= 1'b1;
      end
      ready_reg <= c_state_next == C_IDLE && !request_sync;
      ack_reg   <= c_state_next == C_ACK;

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

  // Error events, registered on arrival
  reg [ERR_SOURCES-1:0] err_valid_in_reg;
  reg [ERR_SOURCES*ERR_CAUSE_W-1:0] err_cause_in_reg;
  reg [ERR_SOURCES*LINE_ADDR_W-1:0] err_addr_in_reg;
  reg [NUM_BANKS*ERR_CAUSES-1:0] err_causes_in_reg;
  reg [NUM_BANKS*ERR_COUNT_W-1:0] err_count_in_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_in_reg <= {ERR_SOURCES{1'b0}};
    end else begin
      err_valid_in_reg <= s_err_valid;
    end
  end

  always @(posedge clk) begin
    err_cause_in_reg  <= s_err_cause;
    err_addr_in_reg   <= s_err_addr;
    err_causes_in_reg <= s_err_causes;
    err_count_in_reg  <= s_err_count;
  end

  // IRQ_STATUS bits set this cycle, the number of events, and the lowest
  // source for the log. A bank gives every cause and the count of its events,
  // a bridge has one event at a time.
  reg [IRQ_BITS-1:0] irq_set;
  reg [ERR_TOTAL_W-1:0] err_events;
  reg first_found;
  reg [ERR_SOURCE_W-1:0] first_source;
  reg [ERR_CAUSE_W-1:0] first_cause;
  reg [LINE_ADDR_W-1:0] first_line;

  always @(*) begin : error_pick
    integer source;
    /* verilator lint_off UNUSEDSIGNAL */
    integer number;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [ERR_CAUSE_W-1:0] cause;

    irq_set = {IRQ_BITS{1'b0}};
    err_events = {ERR_TOTAL_W{1'b0}};
    number = 0;
    first_found = 1'b0;
    first_source = {ERR_SOURCE_W{1'b0}};
    first_cause = {ERR_CAUSE_W{1'b0}};
    first_line = {LINE_ADDR_W{1'b0}};
    for (source = ERR_SOURCES - 1; source >= 0; source = source - 1) begin
      cause = err_cause_in_reg[source*ERR_CAUSE_W+:ERR_CAUSE_W];
      if (err_valid_in_reg[source]) begin
        if (source < NUM_BANKS) begin
          irq_set = irq_set | err_causes_in_reg[source*ERR_CAUSES+:ERR_CAUSES];
          err_events = err_events
              + {{(ERR_TOTAL_W - ERR_COUNT_W) {1'b0}}, err_count_in_reg[source*ERR_COUNT_W+:ERR_COUNT_W]};
        end else begin
          if (cause < IRQ_BITS) begin
            irq_set = irq_set | ({{(IRQ_BITS - 1) {1'b0}}, 1'b1} << cause);
          end
          err_events = err_events + {{(ERR_TOTAL_W - 1) {1'b0}}, 1'b1};
        end
        first_found = 1'b1;
        number = (source < NUM_BANKS) ? source : BRIDGE_SOURCE_BASE + source - NUM_BANKS;
        first_source = number[ERR_SOURCE_W-1:0];
        first_cause = cause;
        first_line = err_addr_in_reg[source*LINE_ADDR_W+:LINE_ADDR_W];
      end
    end
  end

  // Events since the log was cleared, saturating
  wire [ERR_TOTAL_W:0] err_total_sum = {1'b0, err_total_reg} + {1'b0, err_events};
  wire [ERR_TOTAL_W-1:0] err_total_next = err_total_sum[ERR_TOTAL_W] ? {ERR_TOTAL_W{1'b1}}
      : err_total_sum[ERR_TOTAL_W-1:0];

  // Global register updates
  wire write_irq_status = global_write && request_word_reg == WORD_IRQ_STATUS;
  wire clear_err_info = global_write && request_word_reg == WORD_ERR_ADDR_HI;
  wire err_info_kept = err_info_valid_reg && !clear_err_info;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= CTRL_RESET;
      t1_reg <= T1_RESET;
      t2_reg <= T2_RESET;
      rate_cap_reg <= RATE_CAP_RESET;
      irq_status_reg <= {IRQ_BITS{1'b0}};
      irq_enable_reg <= {IRQ_BITS{1'b0}};
      err_info_valid_reg <= 1'b0;
      err_multiple_reg <= 1'b0;
      err_total_reg <= {ERR_TOTAL_W{1'b0}};
      err_source_reg <= {ERR_SOURCE_W{1'b0}};
      err_cause_reg <= {ERR_CAUSE_W{1'b0}};
      err_line_reg <= {LINE_ADDR_W{1'b0}};
    end else begin
      if (global_write && request_word_reg == WORD_CTRL) begin
        ctrl_reg <= request_wdata_reg[3:0];
      end
      if (global_write && request_word_reg == WORD_THRESH) begin
        t1_reg <= request_wdata_reg[5:0];
        t2_reg <= request_wdata_reg[15:8];
      end
      if (global_write && request_word_reg == WORD_RATE_CAP) begin
        rate_cap_reg <= request_wdata_reg[RATE_CAP_W-1:0];
      end
      if (global_write && request_word_reg == WORD_IRQ_ENABLE) begin
        irq_enable_reg <= request_wdata_reg[IRQ_BITS-1:0];
      end

      // An event in the cycle of a clear wins over the clear
      irq_status_reg <= (write_irq_status ? irq_status_reg & ~request_wdata_reg[IRQ_BITS-1:0]
                                          : irq_status_reg) | irq_set
          | ({{(IRQ_BITS - 1) {1'b0}}, pin_fail_event} << IRQ_PIN_FAILED)
          | ({{(IRQ_BITS - 1) {1'b0}}, maint_finished} << IRQ_MAINT_DONE);

      if (!err_info_kept && first_found) begin
        err_info_valid_reg <= 1'b1;
        err_multiple_reg <= err_events > {{(ERR_TOTAL_W - 1) {1'b0}}, 1'b1};
        err_total_reg <= err_events;
        err_source_reg <= first_source;
        err_cause_reg <= first_cause;
        err_line_reg <= first_line;
      end else if (err_info_kept && first_found) begin
        err_multiple_reg <= 1'b1;
        err_total_reg <= err_total_next;
      end else if (clear_err_info) begin
        err_info_valid_reg <= 1'b0;
        err_multiple_reg <= 1'b0;
        err_total_reg <= {ERR_TOTAL_W{1'b0}};
        err_source_reg <= {ERR_SOURCE_W{1'b0}};
        err_cause_reg <= {ERR_CAUSE_W{1'b0}};
        err_line_reg <= {LINE_ADDR_W{1'b0}};
      end
    end
  end

  // Pin and page-query registers, and their side-band to the page's home

  reg [NUM_BANKS-1:0] pin_valid_reg;
  reg pin_unpin_reg;
  reg [BANK_W-1:0] pin_bank_reg;
  reg [NUM_BANKS-1:0] query_valid_reg;
  reg [NUM_BANKS-1:0] pin_answer_valid_reg;
  reg [NUM_BANKS-1:0] pin_answer_ok_reg;
  reg [NUM_BANKS*PIN_CAUSE_W-1:0] pin_answer_cause_reg;
  reg [NUM_BANKS-1:0] query_answer_valid_reg;
  reg [NUM_BANKS*CPN_W-1:0] query_answer_cpn_reg;
  reg [NUM_BANKS-1:0] query_answer_pin_reg;
  reg [NUM_BANKS-1:0] query_answer_err_reg;

  wire [BANK_W-1:0] pin_home = pin_page_reg[BANK_W-1:0];
  wire [BANK_W-1:0] query_home = request_wdata_reg[BANK_W-1:0];

  // Only one pin and one query run at a time, so at most one answer is up
  reg pin_answer_ok;
  reg [PIN_CAUSE_W-1:0] pin_answer_cause;
  reg [CPN_W-1:0] query_answer_cpn;
  reg query_answer_pin;
  reg query_answer_err;

  always @(*) begin : answers
    integer answer;
    pin_answer_ok = 1'b0;
    pin_answer_cause = PIN_CAUSE_NONE;
    query_answer_cpn = {CPN_W{1'b0}};
    query_answer_pin = 1'b0;
    query_answer_err = 1'b0;
    for (answer = 0; answer < NUM_BANKS; answer = answer + 1) begin
      if (pin_answer_valid_reg[answer]) begin
        pin_answer_ok = pin_answer_ok_reg[answer];
        pin_answer_cause = pin_answer_cause_reg[answer*PIN_CAUSE_W+:PIN_CAUSE_W];
      end
      if (query_answer_valid_reg[answer]) begin
        query_answer_cpn = query_answer_cpn_reg[answer*CPN_W+:CPN_W];
        query_answer_pin = query_answer_pin_reg[answer];
        query_answer_err = query_answer_err_reg[answer];
      end
    end
  end

  wire pin_finished = pin_busy_reg && |pin_answer_valid_reg;
  assign pin_fail_event = pin_finished && !pin_answer_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_page_reg <= {PAGE_W{1'b0}};
      pin_busy_reg <= 1'b0;
      pin_done_reg <= 1'b0;
      pin_failed_reg <= 1'b0;
      pin_cause_reg <= PIN_CAUSE_NONE;
      map_done_reg <= 1'b0;
      map_page_reg <= {PAGE_W{1'b0}};
      map_cpn_reg <= {CPN_W{1'b0}};
      map_pin_reg <= 1'b0;
      map_err_reg <= 1'b0;
      query_answer_reg <= 1'b0;
      running_reg <= 1'b0;
      pin_valid_reg <= {NUM_BANKS{1'b0}};
      query_valid_reg <= {NUM_BANKS{1'b0}};
      pin_answer_valid_reg <= {NUM_BANKS{1'b0}};
      query_answer_valid_reg <= {NUM_BANKS{1'b0}};
    end else begin
      running_reg <= mig_running;
      pin_answer_valid_reg <= s_pin_done_valid;
      query_answer_valid_reg <= s_query_valid;
      pin_valid_reg <= pin_start ? {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << pin_home : {NUM_BANKS{1'b0}};
      query_valid_reg <= query_start ? {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << query_home
                                     : {NUM_BANKS{1'b0}};

      if (global_write && request_word_reg == WORD_PIN_PAGE) begin
        pin_page_reg <= request_wdata_reg;
      end
      if (pin_start) begin
        pin_busy_reg   <= 1'b1;
        pin_done_reg   <= 1'b0;
        pin_failed_reg <= 1'b0;
        pin_cause_reg  <= PIN_CAUSE_NONE;
      end else if (pin_finished) begin
        pin_busy_reg   <= 1'b0;
        pin_done_reg   <= pin_answer_ok;
        pin_failed_reg <= !pin_answer_ok;
        pin_cause_reg  <= pin_answer_ok ? PIN_CAUSE_NONE : pin_answer_cause;
      end

      if (query_start) begin
        map_done_reg <= 1'b0;
        map_page_reg <= request_wdata_reg;
      end
      if (c_state_reg == C_QUERY && |query_answer_valid_reg) begin
        query_answer_reg <= 1'b1;
        map_done_reg <= 1'b1;
        map_cpn_reg <= query_answer_cpn;
        map_pin_reg <= query_answer_pin;
        map_err_reg <= query_answer_err;
      end else if (c_state_reg != C_QUERY) begin
        query_answer_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pin_start) begin
      pin_unpin_reg <= request_wdata_reg[PIN_UNPIN_BIT];
      pin_bank_reg  <= request_wdata_reg[BANK_W-1:0];
    end
    pin_answer_ok_reg <= s_pin_done_ok;
    pin_answer_cause_reg <= s_pin_done_cause;
    query_answer_cpn_reg <= s_query_cpn;
    query_answer_pin_reg <= s_query_pin;
    query_answer_err_reg <= s_query_err;
  end

  // Maintenance registers and their side-band

  reg [NUM_BANKS-1:0] maint_valid_reg;
  reg [MAINT_OP_W-1:0] maint_op_reg;
  reg maint_setway_reg;
  reg [SET_W-1:0] maint_set_reg;
  reg [WAY_W-1:0] maint_way_reg;
  reg [NUM_BANKS-1:0] maint_answer_valid_reg;
  reg [NUM_BANKS*MAINT_FLAGS_W-1:0] maint_answer_flags_reg;
  reg [NUM_BANKS*MAINT_CAUSE_W-1:0] maint_answer_cause_reg;

  wire maint_setway = request_wdata_reg[MAINT_SETWAY_BIT];
  wire [BANK_W-1:0] maint_line_home = maint_line_reg[LINE_IN_PAGE_W+:BANK_W];
  wire [BANK_W-1:0] maint_named_bank = request_wdata_reg[MAINT_BANK_LSB+:BANK_W];
  wire [BANK_W-1:0] maint_bank = maint_setway ? maint_named_bank : maint_line_home;

  reg [MAINT_FLAGS_W-1:0] maint_answer_flags;
  reg [MAINT_CAUSE_W-1:0] maint_answer_cause;

  always @(*) begin : maint_answers
    integer answer;
    maint_answer_flags = {MAINT_FLAGS_W{1'b0}};
    maint_answer_cause = MAINT_CAUSE_NONE;
    for (answer = 0; answer < NUM_BANKS; answer = answer + 1) begin
      if (maint_answer_valid_reg[answer]) begin
        maint_answer_flags = maint_answer_flags_reg[answer*MAINT_FLAGS_W+:MAINT_FLAGS_W];
        maint_answer_cause = maint_answer_cause_reg[answer*MAINT_CAUSE_W+:MAINT_CAUSE_W];
      end
    end
  end

  assign maint_finished = maint_busy_reg && |maint_answer_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_line_reg <= {LINE_ADDR_W{1'b0}};
      maint_busy_reg <= 1'b0;
      maint_done_reg <= 1'b0;
      maint_error_reg <= 1'b0;
      maint_flags_reg <= {MAINT_FLAGS_W{1'b0}};
      maint_cause_reg <= MAINT_CAUSE_NONE;
      maint_valid_reg <= {NUM_BANKS{1'b0}};
      maint_answer_valid_reg <= {NUM_BANKS{1'b0}};
    end else begin
      maint_answer_valid_reg <= s_maint_done_valid;
      maint_valid_reg <= maint_start ? {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << maint_bank
                                     : {NUM_BANKS{1'b0}};

      if (global_write && request_word_reg == WORD_MAINT_ADDR_LO) begin
        maint_line_reg[MAINT_ADDR_LO_W-1:0] <= request_wdata_reg[APB_DATA_W-1:LINE_OFFSET_W];
      end
      if (global_write && request_word_reg == WORD_MAINT_ADDR_HI) begin
        maint_line_reg[LINE_ADDR_W-1:MAINT_ADDR_LO_W] <= request_wdata_reg[MAINT_ADDR_HI_W-1:0];
      end

      if (maint_start) begin
        maint_busy_reg  <= 1'b1;
        maint_done_reg  <= 1'b0;
        maint_error_reg <= 1'b0;
        maint_flags_reg <= {MAINT_FLAGS_W{1'b0}};
        maint_cause_reg <= MAINT_CAUSE_NONE;
      end else if (maint_finished) begin
        maint_busy_reg  <= 1'b0;
        maint_done_reg  <= maint_answer_cause == MAINT_CAUSE_NONE;
        maint_error_reg <= maint_answer_cause != MAINT_CAUSE_NONE;
        maint_flags_reg <= maint_answer_flags;
        maint_cause_reg <= maint_answer_cause;
      end
    end
  end

  always @(posedge clk) begin
    if (maint_start) begin
      maint_op_reg <= request_wdata_reg[MAINT_OP_W-1:0];
      maint_setway_reg <= maint_setway;
      maint_set_reg <= request_wdata_reg[MAINT_SET_LSB+:SET_W];
      maint_way_reg <= request_wdata_reg[MAINT_WAY_LSB+:WAY_W];
    end
    maint_answer_flags_reg <= s_maint_done_flags;
    maint_answer_cause_reg <= s_maint_done_cause;
  end

  assign m_maint_valid = maint_valid_reg;
  assign m_maint_op = maint_op_reg;
  assign m_maint_setway = maint_setway_reg;
  assign m_maint_addr = maint_line_reg;
  assign m_maint_set = maint_set_reg;
  assign m_maint_way = maint_way_reg;

  assign m_pin_valid = pin_valid_reg;
  assign m_pin_unpin = pin_unpin_reg;
  assign m_pin_page = pin_page_reg;
  assign m_pin_bank = pin_bank_reg;
  assign m_query_valid = query_valid_reg;
  assign m_query_page = map_page_reg;

  assign cfg_ctrl = {28'd0, ctrl_reg};
  assign cfg_thresh = {16'd0, t2_reg, 2'd0, t1_reg};
  assign cfg_rate_cap = rate_cap_reg;
  assign irq = |(irq_status_reg & irq_enable_reg);

endmodule
