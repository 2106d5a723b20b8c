// Write side of the AXI4 memory bridge: the slot control and its two write
// buffer RAMs, one per ejection port.
module zl2_mem_write #(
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
    s_data_flit,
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
  localparam WB_SLOTS = 2 * NUM_BANKS;
  localparam WB_DEPTH = WB_SLOTS * BEATS_PER_LINE;
  localparam WB_ADDR_W = $clog2(WB_DEPTH);

  input clk;
  input rst_n;
  input active;

  // Data flits ejected in this cycle, with the bank that sent each
  input [1:0] s_write_arrive;
  input [2*BANK_W-1:0] s_arrive_bank;
  input [2*DF_W-1:0] s_data_flit;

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

  wire [2*DH_W-1:0] flit_header;
  wire [2*WB_ADDR_W-1:0] buffer_write_addr;
  wire buffer_read;
  wire [WB_ADDR_W-1:0] buffer_read_addr;
  wire [2*RING_DATA_W-1:0] buffer_read_data;

  zl2_mem_write_control #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .AXI_ID_W(AXI_ID_W)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .s_write_arrive(s_write_arrive),
      .s_arrive_bank(s_arrive_bank),
      .s_data_header(flit_header),
      .m_buffer_write_addr(buffer_write_addr),
      .m_buffer_read(buffer_read),
      .m_buffer_read_addr(buffer_read_addr),
      .s_buffer_read_data(buffer_read_data),
      .s_read_line(s_read_line),
      .m_read_hold(m_read_hold),
      .s_read_busy(s_read_busy),
      .s_read_addr(s_read_addr),
      .m_ack_ready(m_ack_ready),
      .m_ack_txn(m_ack_txn),
      .m_ack_core(m_ack_core),
      .m_ack_addr(m_ack_addr),
      .m_ack_error(m_ack_error),
      .s_ack_taken(s_ack_taken),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_write_error(m_write_error),
      .m_write_error_addr(m_write_error_addr)
  );

  // Write buffer RAMs
  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_write_ram
      wire [DF_W-1:0] data_flit = s_data_flit[port*DF_W+:DF_W];

      assign flit_header[port*DH_W+:DH_W] = data_flit[RING_DATA_W+:DH_W];

      zl2_ram_1r1w #(
          .WIDTH(RING_DATA_W),
          .DEPTH(WB_DEPTH)
      ) u_ram (
          .clk(clk),
          .re(buffer_read),
          .raddr(buffer_read_addr),
          .rdata(buffer_read_data[port*RING_DATA_W+:RING_DATA_W]),
          .we(s_write_arrive[port]),
          .waddr(buffer_write_addr[port*WB_ADDR_W+:WB_ADDR_W]),
          .wdata(data_flit[RING_DATA_W-1:0])
      );
    end
  endgenerate

endmodule
