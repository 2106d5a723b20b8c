// Receive side of the swap engine. MAP_ACKs from the two ejection ports are
// only counted. Every other MIG control flit is queued per port, and the two
// queue heads take turns to hand out one message a cycle. A table change
// waits at its head until the holder is free, and a pin until the pin
// register is.
module zl2_mig_receive #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    s_ring_valid,
    s_ring_flit,
    holder_free,
    pin_free,
    ack_count,
    msg_valid,
    msg_sub,
    msg_txn,
    msg_aux,
    msg_addr,
    msg_cpn,
    msg_pay
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  localparam QUEUE_DEPTH = MIG_CTRL_ENTRIES / 2;
  localparam REC_W = BANK_W + DATA_AUX_W + LINE_ADDR_W + CPN_W + MIG_PAY_W;

  input clk;
  input rst_n;
  input [1:0] s_ring_valid;
  input [2*DF_W-1:0] s_ring_flit;
  input holder_free;
  input pin_free;
  output [1:0] ack_count;
  output msg_valid;
  output [MIG_SUB_W-1:0] msg_sub;
  output [BANK_W-1:0] msg_txn;
  output [DATA_AUX_W-1:0] msg_aux;
  output [LINE_ADDR_W-1:0] msg_addr;
  output [CPN_W-1:0] msg_cpn;
  output [MIG_PAY_W-1:0] msg_pay;

  // Fields of each port's flit
  reg [1:0] ack_in;
  reg [1:0] ctrl_in;
  reg [2*REC_W-1:0] rec_in;
  integer port;

  always @(*) begin
    for (port = 0; port < 2; port = port + 1) begin
      ack_in[port] = s_ring_valid[port]
          && s_ring_flit[port*DF_W+RING_DATA_W+DH_OP_LSB+:OP_W] == OP_MAP_ACK;
      ctrl_in[port] = s_ring_valid[port] && !ack_in[port];
      rec_in[port*REC_W+:REC_W] = {
        s_ring_flit[port*DF_W+RING_DATA_W+DH_TXN_LSB+:BANK_W],
        s_ring_flit[port*DF_W+RING_DATA_W+DH_AUX_LSB+:DATA_AUX_W],
        s_ring_flit[port*DF_W+RING_DATA_W+DH_ADDR_LSB+:LINE_ADDR_W],
        s_ring_flit[port*DF_W+RING_DATA_W+DH_CPN_LSB+:CPN_W],
        s_ring_flit[port*DF_W+:MIG_PAY_W]
      };
    end
  end

  assign ack_count = {1'b0, ack_in[0]} + {1'b0, ack_in[1]};

  // Read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] queue_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] queue_valid;
  wire [2*REC_W-1:0] queue_rec;
  wire [1:0] queue_pop;

  genvar queue;
  generate
    for (queue = 0; queue < 2; queue = queue + 1) begin : g_queue
      // Bounded by one swap per bank and four per chip, so never full
      // verilator lint_off PINCONNECTEMPTY
      zl2_fifo #(
          .WIDTH(REC_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(ctrl_in[queue]),
          .s_ready(queue_ready[queue]),
          .s_data(rec_in[queue*REC_W+:REC_W]),
          .m_valid(queue_valid[queue]),
          .m_ready(queue_pop[queue]),
          .m_data(queue_rec[queue*REC_W+:REC_W]),
          .count()
      );
      // verilator lint_on PINCONNECTEMPTY
    end
  endgenerate

  // Queue heads
  reg [1:0] head_ok;
  integer head;

  always @(*) begin
    for (head = 0; head < 2; head = head + 1) begin : heads
      reg [MIG_SUB_W-1:0] sub;
      sub = queue_rec[head*REC_W+MIG_PAY_W+CPN_W+LINE_ADDR_W+MIG_SUB_LSB+:MIG_SUB_W];
      head_ok[head] = queue_valid[head]
          && (sub == MIG_TBL_RESERVE || sub == MIG_TBL_COMMIT || sub == MIG_TBL_RELEASE
              ? holder_free : sub == MIG_PIN ? pin_free : 1'b1);
    end
  end

  reg  turn_reg;
  wire take_second = head_ok[1] && (!head_ok[0] || turn_reg);
  assign queue_pop = {take_second, head_ok[0] && !take_second};

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
    end else if (|queue_pop) begin
      turn_reg <= !take_second;
    end
  end

  // Message fields
  wire [REC_W-1:0] msg_rec = take_second ? queue_rec[REC_W+:REC_W] : queue_rec[0+:REC_W];

  assign msg_valid = |queue_pop;
  assign msg_pay = msg_rec[0+:MIG_PAY_W];
  assign msg_cpn = msg_rec[MIG_PAY_W+:CPN_W];
  assign msg_addr = msg_rec[MIG_PAY_W+CPN_W+:LINE_ADDR_W];
  assign msg_aux = msg_rec[MIG_PAY_W+CPN_W+LINE_ADDR_W+:DATA_AUX_W];
  assign msg_txn = msg_rec[REC_W-1-:BANK_W];
  assign msg_sub = msg_aux[MIG_SUB_LSB+:MIG_SUB_W];

endmodule
