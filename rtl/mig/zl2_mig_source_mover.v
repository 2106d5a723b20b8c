// Line mover commands of the initiator. Each command state sends its command
// once and then waits for the mover's done pulse. We keep the own frame's
// presence vector and record count from the mover's answers, and the
// partner's vector and count from its messages, for the commands that need
// them.
module zl2_mig_source_mover #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    clear,
    scan,
    reserve,
    lock,
    stream,
    unlock,
    abort,
    lock_waiting,
    frame,
    partner_frame,
    partner_ep,
    page_out,
    page_in,
    empty,
    partner_vector_load,
    partner_count_load,
    rsp_vector,
    rsp_count,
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
    xf_done_vector,
    xf_done_count,
    issued,
    finished,
    idle,
    own_vector,
    own_count
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  input clk;
  input rst_n;
  input clear;
  input scan;
  input reserve;
  input lock;
  input stream;
  input unlock;
  input abort;
  input lock_waiting;
  input [CPN_W-1:0] frame;
  input [CPN_W-1:0] partner_frame;
  input [EP_W-1:0] partner_ep;
  input [PAGE_W-1:0] page_out;
  input [PAGE_W-1:0] page_in;
  input [1:0] empty;
  input partner_vector_load;
  input partner_count_load;
  input [LINES_PER_PAGE-1:0] rsp_vector;
  input [MIG_COUNT_W-1:0] rsp_count;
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
  input [LINES_PER_PAGE-1:0] xf_done_vector;
  input [MIG_COUNT_W-1:0] xf_done_count;
  output issued;
  output finished;
  output idle;
  output [LINES_PER_PAGE-1:0] own_vector;
  output [MIG_COUNT_W-1:0] own_count;

  reg xf_sent_reg;
  reg xf_done_reg;
  reg [LINES_PER_PAGE-1:0] own_vector_reg;
  reg [MIG_COUNT_W-1:0] own_count_reg;
  reg [LINES_PER_PAGE-1:0] partner_vector_reg;
  reg [MIG_COUNT_W-1:0] partner_count_reg;

  reg xf_wanted;
  reg [XF_OP_W-1:0] xf_op;

  always @(*) begin
    xf_wanted = 1'b1;
    if (scan) begin
      xf_op = XF_SCAN;
    end else if (reserve) begin
      xf_op = XF_RESERVE;
    end else if (lock) begin
      xf_op = XF_LOCK;
    end else if (stream) begin
      xf_op = XF_STREAM;
    end else if (unlock) begin
      xf_op = XF_UNLOCK;
    end else if (abort) begin
      xf_op = XF_ABORT;
    end else begin
      xf_wanted = 1'b0;
      xf_op = XF_SCAN;
    end
  end

  assign xf_cmd_valid = xf_wanted && !xf_sent_reg;
  assign xf_cmd_op = xf_op;
  assign xf_cmd_frame = frame;
  assign xf_cmd_partner_frame = partner_frame;
  assign xf_cmd_partner_ep = partner_ep;
  assign xf_cmd_page_out = page_out;
  assign xf_cmd_page_in = page_in;
  assign xf_cmd_vector = partner_vector_reg;
  assign xf_cmd_count = partner_count_reg;
  assign xf_cmd_empty = empty;

  assign issued = xf_cmd_valid && xf_cmd_ready;
  assign finished = xf_sent_reg && xf_done_valid;
  assign idle = xf_done_reg || finished;

  always @(posedge clk) begin
    if (!rst_n) begin
      xf_sent_reg <= 1'b0;
      xf_done_reg <= 1'b0;
    end else begin
      // Handshake
      if (issued) begin
        xf_sent_reg <= 1'b1;
        xf_done_reg <= 1'b0;
      end
      if (finished) begin
        xf_sent_reg <= 1'b0;
        xf_done_reg <= 1'b1;
      end
      if (clear) begin
        xf_done_reg <= 1'b0;
      end

      // Vectors and counts
      if (scan && finished) begin
        own_vector_reg <= xf_done_vector;
      end
      if (lock_waiting && finished) begin
        own_count_reg <= xf_done_count;
      end
      if (partner_vector_load) begin
        partner_vector_reg <= rsp_vector;
      end
      if (partner_count_load) begin
        partner_count_reg <= rsp_count;
      end
    end
  end

  assign own_vector = own_vector_reg;
  assign own_count = own_count_reg;

endmodule
