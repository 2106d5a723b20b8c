// APB register block of the L2. We decode every access here and keep the
// global configuration registers, and the submodules hold the rest: the
// pclk/clk crossing with the side-band star to the banks (zl2_csr_cross), the
// pin, query and maintenance commands (zl2_csr_command), and the error log
// with the interrupt (zl2_csr_error).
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

  // MAINT_ADDR fields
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
  // Every event of a source in that cycle, the first one included
  input [ERR_SOURCES*ERR_CAUSES-1:0] s_err_causes;
  input [ERR_SOURCES*ERR_COUNT_W-1:0] s_err_count;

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

  // APB side decode

  // Byte address bits [1:0] are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] apb_byte = s_apb_paddr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] apb_word = s_apb_paddr[APB_ADDR_W-1:2];
  wire apb_local = apb_word == WORD_ID || apb_word == WORD_VERSION;
  wire [APB_DATA_W-1:0] apb_local_data = (apb_word == WORD_ID) ? ID_VALUE : VERSION_VALUE;
  wire apb_remote = is_global_word(apb_word) || is_bank_word(apb_word);

  // clk side decode

  wire request_write;
  wire [WORD_W-1:0] request_word;
  wire [APB_DATA_W-1:0] request_wdata;
  wire serve;
  wire query_wait;
  wire alive;

  wire [BANK_INDEX_W-1:0] request_window = request_word[WORD_W-1:BANK_WINDOW_W];
  // Only the low bits name a bank, the window check has covered the rest
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANK_INDEX_W-1:0] request_bank_index = request_window - BANK_WINDOW_BASE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_W-1:0] request_bank = request_bank_index[BANK_W-1:0];
  wire request_is_bank = is_bank_word(request_word);
  wire request_is_global = is_global_word(request_word);

  // Register writes
  wire global_write = serve && request_is_global && request_write;
  wire command_write = serve && request_write;
  wire query_start = command_write && request_word == WORD_MAP_QUERY;
  wire pin_command_write = command_write && request_word == WORD_PIN_CMD;
  wire maint_command_write = command_write && request_word == WORD_MAINT_CMD;
  wire pin_page_write = global_write && request_word == WORD_PIN_PAGE;
  wire maint_addr_lo_write = global_write && request_word == WORD_MAINT_ADDR_LO;
  wire maint_addr_hi_write = global_write && request_word == WORD_MAINT_ADDR_HI;
  wire irq_status_write = global_write && request_word == WORD_IRQ_STATUS;
  wire irq_enable_write = global_write && request_word == WORD_IRQ_ENABLE;
  wire err_clear = global_write && request_word == WORD_ERR_ADDR_HI;

  // Global registers
  reg [3:0] ctrl_reg;
  reg [5:0] t1_reg;
  reg [7:0] t2_reg;
  reg [RATE_CAP_W-1:0] rate_cap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= CTRL_RESET;
      t1_reg <= T1_RESET;
      t2_reg <= T2_RESET;
      rate_cap_reg <= RATE_CAP_RESET;
    end else begin
      if (global_write && request_word == WORD_CTRL) begin
        ctrl_reg <= request_wdata[3:0];
      end
      if (global_write && request_word == WORD_THRESH) begin
        t1_reg <= request_wdata[5:0];
        t2_reg <= request_wdata[15:8];
      end
      if (global_write && request_word == WORD_RATE_CAP) begin
        rate_cap_reg <= request_wdata[RATE_CAP_W-1:0];
      end
    end
  end

  // Command and error register contents
  wire pin_refused;
  wire pin_fail_event;
  wire query_answer;
  wire maint_refused;
  wire maint_finished;
  wire running;
  wire [PAGE_W-1:0] pin_page;
  wire pin_busy;
  wire pin_done;
  wire pin_failed;
  wire [PIN_CAUSE_W-1:0] pin_cause;
  wire map_done;
  wire [PAGE_W-1:0] map_page;
  wire [CPN_W-1:0] map_cpn;
  wire map_pin;
  wire map_err;
  wire [LINE_ADDR_W-1:0] maint_line;
  wire maint_busy;
  wire maint_done;
  wire maint_error;
  wire [MAINT_FLAGS_W-1:0] maint_flags;
  wire [MAINT_CAUSE_W-1:0] maint_cause;
  wire [IRQ_BITS-1:0] irq_status;
  wire [IRQ_BITS-1:0] irq_enable;
  wire err_info_valid;
  wire err_multiple;
  wire [ERR_TOTAL_W-1:0] err_total;
  wire [ERR_SOURCE_W-1:0] err_source;
  wire [ERR_CAUSE_W-1:0] err_cause;
  wire [LINE_ADDR_W-1:0] err_line;

  // Read value of the global registers
  reg [APB_DATA_W-1:0] global_value;

  always @(*) begin
    global_value = {APB_DATA_W{1'b0}};
    case (request_word)
      WORD_CONFIG: global_value = CONFIG_VALUE;
      WORD_STATUS: global_value[1:0] = {running, alive};
      WORD_CTRL: global_value[3:0] = ctrl_reg;
      WORD_THRESH: global_value = {16'd0, t2_reg, 2'd0, t1_reg};
      WORD_RATE_CAP: global_value[RATE_CAP_W-1:0] = rate_cap_reg;
      WORD_IRQ_STATUS: global_value[IRQ_BITS-1:0] = irq_status;
      WORD_IRQ_ENABLE: global_value[IRQ_BITS-1:0] = irq_enable;
      WORD_ERR_INFO: begin
        global_value[31] = err_info_valid;
        global_value[30] = err_multiple;
        global_value[20:16] = err_source;
        global_value[15:8] = err_total;
        global_value[3:0] = err_cause;
      end
      WORD_ERR_ADDR_LO: global_value = {err_line[25:0], {LINE_OFFSET_W{1'b0}}};
      WORD_ERR_ADDR_HI: global_value[11:0] = err_line[LINE_ADDR_W-1:26];
      WORD_PIN_PAGE: global_value = pin_page;
      WORD_PIN_STATUS: begin
        global_value[0]   = pin_busy;
        global_value[1]   = pin_done;
        global_value[2]   = pin_failed;
        global_value[7:4] = pin_cause;
      end
      WORD_MAP_RESULT: begin
        global_value[0]  = map_done;
        global_value[1]  = map_done && map_cpn != {1'b0, map_page};
        global_value[2]  = map_pin;
        global_value[3]  = map_err;
        global_value[16] = map_cpn[CPN_W-1];
      end
      WORD_MAP_FRAME: global_value = map_cpn[PAGE_W-1:0];
      WORD_MAINT_ADDR_LO: global_value = {maint_line[MAINT_ADDR_LO_W-1:0], {LINE_OFFSET_W{1'b0}}};
      WORD_MAINT_ADDR_HI:
      global_value[MAINT_ADDR_HI_W-1:0] = maint_line[LINE_ADDR_W-1:MAINT_ADDR_LO_W];
      WORD_MAINT_STATUS: begin
        global_value[0] = maint_busy;
        global_value[1] = maint_done;
        global_value[2] = maint_error;
        global_value[5:3] = maint_flags;
        global_value[11:8] = maint_cause;
      end
      default: global_value = {APB_DATA_W{1'b0}};
    endcase
  end

  // Crossing and side-band star
  zl2_csr_cross #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_cross (
      .pclk(pclk),
      .presetn(presetn),
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .apb_word(apb_word),
      .apb_local(apb_local),
      .apb_local_data(apb_local_data),
      .apb_remote(apb_remote),
      .init_done(init_done),
      .request_write(request_write),
      .request_word(request_word),
      .request_wdata(request_wdata),
      .request_is_bank(request_is_bank),
      .request_is_global(request_is_global),
      .request_bank(request_bank),
      .global_value(global_value),
      .pin_refused(pin_refused),
      .maint_refused(maint_refused),
      .query_start(query_start),
      .query_answer(query_answer),
      .serve(serve),
      .query_wait(query_wait),
      .alive(alive),
      .m_sb_valid(m_sb_valid),
      .m_sb_write(m_sb_write),
      .m_sb_addr(m_sb_addr),
      .m_sb_wdata(m_sb_wdata),
      .s_sb_valid(s_sb_valid),
      .s_sb_rdata(s_sb_rdata)
  );

  // Pins, page queries and maintenance
  zl2_csr_command #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_command (
      .clk(clk),
      .rst_n(rst_n),
      .request_wdata(request_wdata),
      .pin_page_write(pin_page_write),
      .pin_command_write(pin_command_write),
      .query_start(query_start),
      .query_wait(query_wait),
      .maint_addr_lo_write(maint_addr_lo_write),
      .maint_addr_hi_write(maint_addr_hi_write),
      .maint_command_write(maint_command_write),
      .pin_refused(pin_refused),
      .pin_fail_event(pin_fail_event),
      .query_answer(query_answer),
      .maint_refused(maint_refused),
      .maint_finished(maint_finished),
      .running(running),
      .pin_page(pin_page),
      .pin_busy(pin_busy),
      .pin_done(pin_done),
      .pin_failed(pin_failed),
      .pin_cause(pin_cause),
      .map_done(map_done),
      .map_page(map_page),
      .map_cpn(map_cpn),
      .map_pin(map_pin),
      .map_err(map_err),
      .maint_line(maint_line),
      .maint_busy(maint_busy),
      .maint_done(maint_done),
      .maint_error(maint_error),
      .maint_flags(maint_flags),
      .maint_cause(maint_cause),
      .m_pin_valid(m_pin_valid),
      .m_pin_unpin(m_pin_unpin),
      .m_pin_page(m_pin_page),
      .m_pin_bank(m_pin_bank),
      .s_pin_done_valid(s_pin_done_valid),
      .s_pin_done_ok(s_pin_done_ok),
      .s_pin_done_cause(s_pin_done_cause),
      .m_query_valid(m_query_valid),
      .m_query_page(m_query_page),
      .s_query_valid(s_query_valid),
      .s_query_cpn(s_query_cpn),
      .s_query_pin(s_query_pin),
      .s_query_err(s_query_err),
      .mig_running(mig_running),
      .m_maint_valid(m_maint_valid),
      .m_maint_op(m_maint_op),
      .m_maint_setway(m_maint_setway),
      .m_maint_addr(m_maint_addr),
      .m_maint_set(m_maint_set),
      .m_maint_way(m_maint_way),
      .s_maint_done_valid(s_maint_done_valid),
      .s_maint_done_flags(s_maint_done_flags),
      .s_maint_done_cause(s_maint_done_cause)
  );

  // Error log and interrupt
  zl2_csr_error #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_error (
      .clk(clk),
      .rst_n(rst_n),
      .s_err_valid(s_err_valid),
      .s_err_cause(s_err_cause),
      .s_err_addr(s_err_addr),
      .s_err_causes(s_err_causes),
      .s_err_count(s_err_count),
      .pin_fail_event(pin_fail_event),
      .maint_finished(maint_finished),
      .irq_status_write(irq_status_write),
      .irq_enable_write(irq_enable_write),
      .irq_write_data(request_wdata[IRQ_BITS-1:0]),
      .err_clear(err_clear),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .err_info_valid(err_info_valid),
      .err_multiple(err_multiple),
      .err_total(err_total),
      .err_source(err_source),
      .err_cause(err_cause),
      .err_line(err_line),
      .irq(irq)
  );

  assign cfg_ctrl = {28'd0, ctrl_reg};
  assign cfg_thresh = {16'd0, t2_reg, 2'd0, t1_reg};
  assign cfg_rate_cap = rate_cap_reg;

endmodule
