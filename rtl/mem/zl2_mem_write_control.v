// Slot control of the AXI4 memory bridge's write side.
// Each bank owns two line slots in a pair of RAMs, one RAM per ejection port
// so that two data flits can land in one cycle. A complete line is
// acknowledged once the bank's other slot is empty, or for a maintenance write
// (aux[0]) once its B response is in. Lines leave on AW and W in the order a
// round-robin arbiter picks them, and each line address stays on record until
// its B response so that reads of the line can be held.
module zl2_mem_write_control #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    active,
    s_write_arrive,
    s_arrive_bank,
    s_data_header,
    m_buffer_write_addr,
    m_buffer_read,
    m_buffer_read_addr,
    s_buffer_read_data,
    s_read_line,
    m_read_hold,
    s_read_busy,
    s_read_addr,
    m_ack_ready,
    m_ack_txn,
    m_ack_core,
    m_ack_addr,
    m_ack_error,
    s_ack_taken,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_write_error,
    m_write_error_addr
);

  `include "zl2_defs.vh"

  localparam AXI_IDS = 1 << AXI_ID_W;
  localparam AXI_DATA_W = 256;
  localparam AXI_RESP_W = 2;
  localparam [AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam MEM_WR_ANSWERED_BIT = 0;

  // Two slots per bank: one line waiting for its acknowledge, one draining
  localparam WB_SLOTS = 2 * NUM_BANKS;
  localparam SLOT_W = BANK_W + 1;
  localparam WB_DEPTH = WB_SLOTS * BEATS_PER_LINE;
  localparam WB_ADDR_W = $clog2(WB_DEPTH);
  localparam W_QUEUE_DEPTH = 4;
  localparam W_QUEUE_COUNT_W = $clog2(W_QUEUE_DEPTH + 1);
  localparam W_ENTRY_W = AXI_DATA_W + 1;

  input clk;
  input rst_n;
  input active;

  // Data flits ejected in this cycle, with the bank that sent each
  input [1:0] s_write_arrive;
  input [2*BANK_W-1:0] s_arrive_bank;
  input [2*DH_W-1:0] s_data_header;

  // Write buffer RAMs, one per ejection port
  output [2*WB_ADDR_W-1:0] m_buffer_write_addr;
  output m_buffer_read;
  output [WB_ADDR_W-1:0] m_buffer_read_addr;
  input [2*RING_DATA_W-1:0] s_buffer_read_data;

  // Read-after-write hold for one line address
  input [LINE_ADDR_W-1:0] s_read_line;
  output m_read_hold;

  // Reads on AXI, for the write-after-read hold
  input [AXI_IDS-1:0] s_read_busy;
  input [AXI_IDS*LINE_ADDR_W-1:0] s_read_addr;

  // WR_ACK per bank
  output [NUM_BANKS-1:0] m_ack_ready;
  output [NUM_BANKS*TXN_W-1:0] m_ack_txn;
  output [NUM_BANKS*CORE_W-1:0] m_ack_core;
  output [NUM_BANKS*LINE_ADDR_W-1:0] m_ack_addr;
  output [NUM_BANKS-1:0] m_ack_error;
  input [NUM_BANKS-1:0] s_ack_taken;

  // AXI4 write channels; the fixed fields are driven by the parent
  output [AXI_ID_W-1:0] m_axi_awid;
  output [PA_W-1:0] m_axi_awaddr;
  output m_axi_awvalid;
  input m_axi_awready;
  output [AXI_DATA_W-1:0] m_axi_wdata;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [AXI_ID_W-1:0] m_axi_bid;
  input [AXI_RESP_W-1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;

  // Write response error, in the cycle of B
  output m_write_error;
  output [LINE_ADDR_W-1:0] m_write_error_addr;

  wire [DH_W-1:0] data_header[0:1];

  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_eject
      assign data_header[port] = s_data_header[port*DH_W+:DH_W];
    end
  endgenerate

  // Slots and outstanding writes

  reg [WB_SLOTS-1:0] slot_valid_reg;
  reg [WB_SLOTS-1:0] slot_issued_reg;
  reg [BEATS_PER_LINE-1:0] slot_beats_reg[0:WB_SLOTS-1];
  reg [BEATS_PER_LINE-1:0] slot_port_reg[0:WB_SLOTS-1];
  reg [LINE_ADDR_W-1:0] slot_addr_reg[0:WB_SLOTS-1];
  reg [WB_SLOTS-1:0] slot_answered_reg;

  // Slot half taking each bank's next line
  reg [NUM_BANKS-1:0] fill_half_reg;

  reg [AXI_IDS-1:0] write_busy_reg;
  reg [LINE_ADDR_W-1:0] write_addr_reg[0:AXI_IDS-1];
  reg [AXI_IDS-1:0] write_answered_reg;
  reg [BANK_W-1:0] write_bank_reg[0:AXI_IDS-1];

  wire [WB_SLOTS-1:0] slot_full;
  wire [WB_SLOTS-1:0] slot_ready;
  wire [BANK_W-1:0] arrive_bank[0:1];
  wire [SLOT_W-1:0] arrive_slot[0:1];
  wire [BEATS_PER_LINE-1:0] arrive_beat_mask[0:1];
  wire [WB_ADDR_W-1:0] arrive_ram_addr[0:1];

  genvar slot;
  generate
    for (slot = 0; slot < WB_SLOTS; slot = slot + 1) begin : g_slot_state
      assign slot_full[slot] = &slot_beats_reg[slot];
    end
  endgenerate

  assign slot_ready = slot_full & ~slot_issued_reg;

  generate
    for (port = 0; port < 2; port = port + 1) begin : g_write_arrive
      assign arrive_bank[port] = s_arrive_bank[port*BANK_W+:BANK_W];
      assign arrive_slot[port] = {arrive_bank[port], fill_half_reg[arrive_bank[port]]};
      if (BEATS_PER_LINE == 1) begin : g_one_beat
        assign arrive_beat_mask[port] = 1'b1;
        assign arrive_ram_addr[port]  = arrive_slot[port];
      end else begin : g_two_beats
        assign arrive_beat_mask[port] = data_header[port][DH_BEAT_LSB] ? 2'b10 : 2'b01;
        assign arrive_ram_addr[port]  = {arrive_slot[port], data_header[port][DH_BEAT_LSB]};
      end
    end
  endgenerate


  // Read-after-write hold for the read at the queue head
  reg hold;

  always @(*) begin : raw_compare
    integer index;

    hold = 1'b0;
    for (index = 0; index < WB_SLOTS; index = index + 1) begin
      if (slot_valid_reg[index] && slot_addr_reg[index] == s_read_line) begin
        hold = 1'b1;
      end
    end
    for (index = 0; index < AXI_IDS; index = index + 1) begin
      if (write_busy_reg[index] && write_addr_reg[index] == s_read_line) begin
        hold = 1'b1;
      end
    end
  end

  // Write buffer ports

  wire [RING_DATA_W-1:0] wb_rdata[0:1];
  reg wb_read;
  reg [WB_ADDR_W-1:0] wb_read_addr;

  generate
    for (port = 0; port < 2; port = port + 1) begin : g_buffer_port
      assign m_buffer_write_addr[port*WB_ADDR_W+:WB_ADDR_W] = arrive_ram_addr[port];
      assign wb_rdata[port] = s_buffer_read_data[port*RING_DATA_W+:RING_DATA_W];
    end
  endgenerate

  assign m_buffer_read = wb_read;
  assign m_buffer_read_addr = wb_read_addr;

  // The W drain frees a slot in the cycle of its last RAM read
  reg drain_done;
  reg [SLOT_W-1:0] drain_slot;
  wire aw_issue;
  wire aw_pick;
  wire [WB_SLOTS-1:0] aw_grant;

  always @(posedge clk) begin : slot_state
    integer index;

    if (!rst_n) begin
      slot_valid_reg  <= {WB_SLOTS{1'b0}};
      slot_issued_reg <= {WB_SLOTS{1'b0}};
      for (index = 0; index < WB_SLOTS; index = index + 1) begin
        slot_beats_reg[index] <= {BEATS_PER_LINE{1'b0}};
      end
    end else begin
      for (index = 0; index < WB_SLOTS; index = index + 1) begin
        if (drain_done && drain_slot == index[SLOT_W-1:0]) begin
          slot_valid_reg[index]  <= 1'b0;
          slot_issued_reg[index] <= 1'b0;
          slot_beats_reg[index]  <= {BEATS_PER_LINE{1'b0}};
        end else begin
          if (aw_pick && aw_grant[index]) begin
            slot_issued_reg[index] <= 1'b1;
          end
          if (s_write_arrive[0] && arrive_slot[0] == index[SLOT_W-1:0]) begin
            slot_valid_reg[index] <= 1'b1;
            slot_beats_reg[index] <= slot_beats_reg[index] | arrive_beat_mask[0]
                | ((s_write_arrive[1] && arrive_slot[1] == index[SLOT_W-1:0]) ? arrive_beat_mask[1]
                                                                 : {BEATS_PER_LINE{1'b0}});
          end else if (s_write_arrive[1] && arrive_slot[1] == index[SLOT_W-1:0]) begin
            slot_valid_reg[index] <= 1'b1;
            slot_beats_reg[index] <= slot_beats_reg[index] | arrive_beat_mask[1];
          end
        end
      end
    end
  end

  always @(posedge clk) begin : slot_fields
    integer index;

    for (index = 0; index < WB_SLOTS; index = index + 1) begin
      if (s_write_arrive[0] && arrive_slot[0] == index[SLOT_W-1:0]) begin
        slot_addr_reg[index] <= data_header[0][DH_ADDR_LSB+:LINE_ADDR_W];
        slot_answered_reg[index] <= data_header[0][DH_AUX_LSB+MEM_WR_ANSWERED_BIT];
      end else if (s_write_arrive[1] && arrive_slot[1] == index[SLOT_W-1:0]) begin
        slot_addr_reg[index] <= data_header[1][DH_ADDR_LSB+:LINE_ADDR_W];
        slot_answered_reg[index] <= data_header[1][DH_AUX_LSB+MEM_WR_ANSWERED_BIT];
      end
    end
  end

  // Ejection port that carried each beat, so the drain reads the right RAM
  always @(posedge clk) begin : slot_ports
    integer index;

    for (index = 0; index < WB_SLOTS; index = index + 1) begin
      if (s_write_arrive[0] && arrive_slot[0] == index[SLOT_W-1:0]) begin
        slot_port_reg[index] <= (slot_port_reg[index] & ~arrive_beat_mask[0])
            | ((s_write_arrive[1] && arrive_slot[1] == index[SLOT_W-1:0]) ? arrive_beat_mask[1]
                                                             : {BEATS_PER_LINE{1'b0}});
      end else if (s_write_arrive[1] && arrive_slot[1] == index[SLOT_W-1:0]) begin
        slot_port_reg[index] <= slot_port_reg[index] | arrive_beat_mask[1];
      end
    end
  end

  // Line completion per bank. The two ejection ports never carry two lines
  // of one bank at once, because a bank holds a single writeback credit.
  wire [NUM_BANKS-1:0] line_done;
  wire [NUM_BANKS*TXN_W-1:0] line_txn;
  wire [NUM_BANKS*CORE_W-1:0] line_core;
  wire [NUM_BANKS*LINE_ADDR_W-1:0] line_addr;
  wire [NUM_BANKS-1:0] line_answered;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_line_done
      wire from_port0 = s_write_arrive[0] && arrive_bank[0] == bank;
      wire from_port1 = s_write_arrive[1] && arrive_bank[1] == bank;
      wire [BEATS_PER_LINE-1:0] incoming =
          (from_port0 ? arrive_beat_mask[0] : {BEATS_PER_LINE{1'b0}})
          | (from_port1 ? arrive_beat_mask[1] : {BEATS_PER_LINE{1'b0}});
      wire [BEATS_PER_LINE-1:0] filling = slot_beats_reg[2*bank+fill_half_reg[bank]];

      assign line_done[bank] = |incoming && &(filling | incoming);

      /* verilator lint_off UNUSEDSIGNAL */
      wire [DH_W-1:0] header = from_port0 ? data_header[0] : data_header[1];
      /* verilator lint_on UNUSEDSIGNAL */

      assign line_txn[bank*TXN_W+:TXN_W] = header[DH_TXN_LSB+:TXN_W];
      assign line_core[bank*CORE_W+:CORE_W] = header[DH_CORE_LSB+:CORE_W];
      assign line_addr[bank*LINE_ADDR_W+:LINE_ADDR_W] = header[DH_ADDR_LSB+:LINE_ADDR_W];
      assign line_answered[bank] = header[DH_AUX_LSB+MEM_WR_ANSWERED_BIT];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_half_reg <= {NUM_BANKS{1'b0}};
    end else begin
      fill_half_reg <= fill_half_reg ^ line_done;
    end
  end

  // AW issue. The arbiter picks the next line into a candidate register, so
  // its 32-way pick and address mux end at a flop and the issue only checks
  // the candidate. A new candidate is picked in the cycle the last one issues.

  reg aw_valid_reg;
  reg [AXI_ID_W-1:0] aw_id_reg;
  reg [LINE_ADDR_W-1:0] aw_addr_reg;
  reg write_id_found;
  reg [AXI_ID_W-1:0] write_id_free;
  reg [SLOT_W-1:0] aw_slot;
  reg candidate_valid_reg;
  reg [SLOT_W-1:0] candidate_slot_reg;
  reg [LINE_ADDR_W-1:0] candidate_addr_reg;
  reg candidate_answered_reg;

  always @(*) begin : write_id_pick
    integer index;

    write_id_found = 1'b0;
    write_id_free  = {AXI_ID_W{1'b0}};
    for (index = AXI_IDS - 1; index >= 0; index = index - 1) begin
      if (!write_busy_reg[index]) begin
        write_id_found = 1'b1;
        write_id_free  = index[AXI_ID_W-1:0];
      end
    end
  end

  always @(*) begin : aw_slot_pick
    integer index;

    aw_slot = {SLOT_W{1'b0}};
    for (index = 0; index < WB_SLOTS; index = index + 1) begin
      if (aw_grant[index]) begin
        aw_slot = index[SLOT_W-1:0];
      end
    end
  end

  // A write waits for reads of its line already sent to AXI, because the two
  // bursts are on different IDs and a read could return a torn line
  reg war_hold;

  always @(*) begin : war_compare
    integer index;

    war_hold = 1'b0;
    for (index = 0; index < AXI_IDS; index = index + 1) begin
      if (s_read_busy[index]
          && s_read_addr[index*LINE_ADDR_W+:LINE_ADDR_W] == candidate_addr_reg) begin
        war_hold = 1'b1;
      end
    end
  end

  wire aw_slot_free = !aw_valid_reg || m_axi_awready;
  assign aw_issue = active && candidate_valid_reg && write_id_found && aw_slot_free && !war_hold;
  assign aw_pick  = active && |slot_ready && (!candidate_valid_reg || aw_issue);

  zl2_rr_arb #(
      .N(WB_SLOTS)
  ) u_aw_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(slot_ready),
      .accept(aw_pick),
      .grant(aw_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid_reg <= 1'b0;
    end else if (aw_pick) begin
      candidate_valid_reg <= 1'b1;
    end else if (aw_issue) begin
      candidate_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_pick) begin
      candidate_slot_reg <= aw_slot;
      candidate_addr_reg <= slot_addr_reg[aw_slot];
      candidate_answered_reg <= slot_answered_reg[aw_slot];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_issue) begin
      aw_valid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_issue) begin
      aw_id_reg   <= write_id_free;
      aw_addr_reg <= candidate_addr_reg;
    end
  end

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awid = aw_id_reg;
  assign m_axi_awaddr = {aw_addr_reg, {LINE_OFFSET_W{1'b0}}};

  // Outstanding writes, held until B for the read-after-write hold
  wire b_fire = m_axi_bvalid && m_axi_bready;
  assign m_axi_bready = active;

  always @(posedge clk) begin : write_id_table
    integer index;

    if (!rst_n) begin
      write_busy_reg <= {AXI_IDS{1'b0}};
    end else begin
      for (index = 0; index < AXI_IDS; index = index + 1) begin
        if (aw_issue && write_id_free == index[AXI_ID_W-1:0]) begin
          write_busy_reg[index] <= 1'b1;
        end else if (b_fire && m_axi_bid == index[AXI_ID_W-1:0]) begin
          write_busy_reg[index] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (aw_issue) begin
      write_addr_reg[write_id_free] <= candidate_addr_reg;
      write_answered_reg[write_id_free] <= candidate_answered_reg;
      write_bank_reg[write_id_free] <= candidate_slot_reg[SLOT_W-1:1];
    end
  end

  // B of a maintenance write, for its bank's acknowledge
  wire b_answered = b_fire && write_answered_reg[m_axi_bid];
  wire [BANK_W-1:0] b_bank = write_bank_reg[m_axi_bid];
  wire b_error = m_axi_bresp != RESP_OKAY;

  // W drain

  // Slots in AW order, so W follows the address order
  wire drain_valid;
  wire [SLOT_W-1:0] drain_head;

  zl2_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(WB_SLOTS)
  ) u_drain_order (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(aw_issue),
      .s_ready(),
      .s_data(candidate_slot_reg),
      .m_valid(drain_valid),
      .m_ready(drain_done),
      .m_data(drain_head),
      .count()
  );

  reg drain_beat_reg;
  reg read_pending_reg;
  reg read_pending_beat_reg;
  reg read_pending_port_reg;
  wire [W_QUEUE_COUNT_W-1:0] w_queue_count;
  wire w_queue_push = read_pending_reg;
  wire [AXI_DATA_W-1:0] w_queue_data;

  // One RAM read per W beat, issued only while the queue behind it has room
  // for every read in flight
  wire w_room = {1'b0, w_queue_count} + read_pending_reg + 1'b1 <= W_QUEUE_DEPTH;
  wire drain_read = drain_valid && w_room;
  wire drain_ram_beat = (BEATS_PER_LINE == 1) ? 1'b0 : drain_beat_reg;

  always @(*) begin
    wb_read = drain_read;
    drain_done = drain_read && drain_beat_reg;
    drain_slot = drain_head;
  end

  generate
    if (BEATS_PER_LINE == 1) begin : g_read_line
      always @(*) wb_read_addr = drain_head;
    end else begin : g_read_beat
      always @(*) wb_read_addr = {drain_head, drain_beat_reg};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_beat_reg   <= 1'b0;
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= drain_read;
      if (drain_read) begin
        drain_beat_reg <= !drain_beat_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (drain_read) begin
      read_pending_beat_reg <= drain_beat_reg;
      read_pending_port_reg <= slot_port_reg[drain_head][drain_ram_beat];
    end
  end

  wire [RING_DATA_W-1:0] read_word = wb_rdata[read_pending_port_reg];
  generate
    if (BEATS_PER_LINE == 1) begin : g_w_line
      assign w_queue_data = read_pending_beat_reg ? read_word[AXI_DATA_W+:AXI_DATA_W]
                                                  : read_word[AXI_DATA_W-1:0];
    end else begin : g_w_beat
      assign w_queue_data = read_word;
    end
  endgenerate

  wire [W_ENTRY_W-1:0] w_head;

  zl2_fifo #(
      .WIDTH(W_ENTRY_W),
      .DEPTH(W_QUEUE_DEPTH)
  ) u_w_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(w_queue_push),
      .s_ready(),
      .s_data({read_pending_beat_reg, w_queue_data}),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data(w_head),
      .count(w_queue_count)
  );

  assign m_axi_wdata = w_head[AXI_DATA_W-1:0];
  assign m_axi_wlast = w_head[AXI_DATA_W];

  // Acknowledges. A complete line is acknowledged once the bank's other slot
  // is empty, so the bank's next line always finds a free slot. A bank sends
  // its next line only after the acknowledge, so the B of a maintenance write
  // always finds that write's line as the bank's owed acknowledge.
  reg [NUM_BANKS-1:0] ack_owed_reg;
  reg [NUM_BANKS-1:0] ack_half_reg;
  reg [NUM_BANKS-1:0] ack_answered_reg;
  reg [NUM_BANKS-1:0] ack_written_reg;
  reg [NUM_BANKS-1:0] ack_error_reg;
  reg [TXN_W-1:0] ack_txn_reg[0:NUM_BANKS-1];
  reg [CORE_W-1:0] ack_core_reg[0:NUM_BANKS-1];
  reg [LINE_ADDR_W-1:0] ack_addr_reg[0:NUM_BANKS-1];

  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_ack
      assign m_ack_ready[bank] = ack_owed_reg[bank]
          && !(ack_half_reg[bank] ? slot_valid_reg[2*bank] : slot_valid_reg[2*bank+1])
          && (!ack_answered_reg[bank] || ack_written_reg[bank]);
      assign m_ack_error[bank] = ack_answered_reg[bank] && ack_error_reg[bank];
      assign m_ack_txn[bank*TXN_W+:TXN_W] = ack_txn_reg[bank];
      assign m_ack_core[bank*CORE_W+:CORE_W] = ack_core_reg[bank];
      assign m_ack_addr[bank*LINE_ADDR_W+:LINE_ADDR_W] = ack_addr_reg[bank];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_owed_reg <= {NUM_BANKS{1'b0}};
    end else begin
      ack_owed_reg <= line_done | (ack_owed_reg & ~s_ack_taken);
    end
  end

  always @(posedge clk) begin : ack_written
    integer index;

    if (!rst_n) begin
      ack_written_reg <= {NUM_BANKS{1'b0}};
    end else begin
      for (index = 0; index < NUM_BANKS; index = index + 1) begin
        if (line_done[index]) begin
          ack_written_reg[index] <= 1'b0;
        end else if (b_answered && b_bank == index[BANK_W-1:0]) begin
          ack_written_reg[index] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : ack_fields
    integer index;

    for (index = 0; index < NUM_BANKS; index = index + 1) begin
      if (line_done[index]) begin
        ack_half_reg[index] <= fill_half_reg[index];
        ack_txn_reg[index] <= line_txn[index*TXN_W+:TXN_W];
        ack_core_reg[index] <= line_core[index*CORE_W+:CORE_W];
        ack_addr_reg[index] <= line_addr[index*LINE_ADDR_W+:LINE_ADDR_W];
        ack_answered_reg[index] <= line_answered[index];
      end
      if (b_answered && b_bank == index[BANK_W-1:0]) begin
        ack_error_reg[index] <= b_error;
      end
    end
  end

  assign m_read_hold = hold;
  assign m_write_error = b_fire && b_error;
  assign m_write_error_addr = write_addr_reg[m_axi_bid];

endmodule
