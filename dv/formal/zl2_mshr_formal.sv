// Proof harness of zl2_mshr: one memory read per OS line in flight
module zl2_mshr_formal #(
    parameter NUM_BANKS = 4,
    parameter BANK_BYTES = 65536,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 128,
    parameter ENTRIES = 2
) (
    input clk,
    input rst_n,
    input s_miss_valid,
    input miss_merge,
    input [1:0] s_mem_valid,
    input [1:0] s_rsp_valid,
    input [1:0] rsp_kind_0,
    input [1:0] rsp_kind_1,
    input rsp_bridge_0,
    input rsp_bridge_1,
    input m_req_ready,
    input m_rsp_ready,
    input m_dat_ready,
    input fwd_ready,
    input fwd_rsp_valid,
    input fwd_rsp_error,
    input [1:0] fwd_rsp_bank
);

  `include "zl2_defs.vh"

  localparam MSHR_W = 4;
  localparam COUNT_W = 5;

  // Free fields of the arriving flits
  (* anyseq *) reg [1:0] miss_free;
  (* anyseq *) reg [CF_W-1:0] miss_rest;
  (* anyseq *) reg [MSHR_W-1:0] mem_index_0;
  (* anyseq *) reg [MSHR_W-1:0] mem_index_1;
  (* anyseq *) reg [1:0] mem_error;
  (* anyseq *) reg [MSHR_W-1:0] rsp_index_0;
  (* anyseq *) reg [MSHR_W-1:0] rsp_index_1;

  // The MSHR compares line addresses and reads the bridge bit (PA[12]), so
  // lines that differ in bit 0 and the bridge bit stand for all lines. The
  // other bits are tied to zero so that the tools drop them.
  function automatic [LINE_ADDR_W-1:0] free_line;
    input [1:0] free;
    begin
      free_line = {LINE_ADDR_W{1'b0}};
      free_line[0] = free[0];
      free_line[LINE_IN_PAGE_W] = free[1];
    end
  endfunction

  // Watched line, fixed for the whole trace
  (* anyconst *) reg [1:0] watch_free;

  wire [LINE_ADDR_W-1:0] miss_line = free_line(miss_free);
  wire [LINE_ADDR_W-1:0] watch_line = free_line(watch_free);

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg)
      assume (!rst_n);
      else assume (rst_n);
  end

  // MISS or MERGE, held with its payload until taken
  reg [CF_W-1:0] s_miss_flit;

  always @(*) begin
    s_miss_flit = miss_rest;
    s_miss_flit[CF_OP_LSB+:OP_W] = miss_merge ? OP_MERGE : OP_MISS;
    s_miss_flit[CF_ADDR_LSB+:LINE_ADDR_W] = miss_line;
  end

  wire s_miss_ready;
  reg miss_wait_reg;
  reg [CF_W-1:0] miss_flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      miss_wait_reg <= 1'b0;
    end else begin
      miss_wait_reg <= s_miss_valid && !s_miss_ready;
    end
    miss_flit_reg <= s_miss_flit;
  end

  always @(*) begin
    if (miss_wait_reg) assume (s_miss_valid && s_miss_flit == miss_flit_reg);
  end

  // Memory data, fill answers and credits
  reg [DF_W-1:0] mem_flit[0:1];
  reg [CF_W-1:0] rsp_flit[0:1];
  wire [1:0] rsp_kind[0:1];
  wire [1:0] rsp_bridge = {rsp_bridge_1, rsp_bridge_0};
  wire [MSHR_W-1:0] mem_index[0:1];
  wire [MSHR_W-1:0] rsp_index[0:1];

  assign rsp_kind[0]  = rsp_kind_0;
  assign rsp_kind[1]  = rsp_kind_1;
  assign mem_index[0] = mem_index_0;
  assign mem_index[1] = mem_index_1;
  assign rsp_index[0] = rsp_index_0;
  assign rsp_index[1] = rsp_index_1;

  integer flit_port;
  integer answer_port;
  integer assume_port;

  localparam [1:0] RSP_ACK = 2'd0;
  localparam [1:0] RSP_NACK = 2'd1;
  localparam [1:0] RSP_CREDIT = 2'd2;


  always @(*) begin
    for (flit_port = 0; flit_port < 2; flit_port = flit_port + 1) begin
      mem_flit[flit_port] = {DF_W{1'b0}};
      mem_flit[flit_port][RING_DATA_W+DH_OP_LSB+:OP_W] = OP_MEM_DATA;
      mem_flit[flit_port][RING_DATA_W+DH_TXN_LSB+:TXN_W] = {4'd0, mem_index[flit_port]};
      mem_flit[flit_port][RING_DATA_W+DH_AUX_LSB] = mem_error[flit_port];
      rsp_flit[flit_port] = {CF_W{1'b0}};
      rsp_flit[flit_port][CF_OP_LSB+:OP_W] = rsp_kind[flit_port] == RSP_ACK ? OP_FILL_ACK
          : rsp_kind[flit_port] == RSP_NACK ? OP_FILL_NACK : OP_CREDIT;
      rsp_flit[flit_port][CF_TXN_LSB+:TXN_W] = {4'd0, rsp_index[flit_port]};
      rsp_flit[flit_port][CF_SRC_LSB+:EP_W] = bridge_ep(rsp_bridge[flit_port]);
      rsp_flit[flit_port][CF_AUX_LSB+AUX_CREDIT_LSB+:CREDIT_CLASS_W] = CREDIT_MEM_RD;
    end
  end

  wire [CPN_W-1:0] fwd_rsp_cpn = {{(CPN_W - 2) {1'b0}}, fwd_rsp_bank};

  wire m_req_valid;
  wire [CF_W-1:0] m_req_flit;
  wire m_rsp_valid;
  wire [CF_W-1:0] m_rsp_flit;
  wire m_dat_valid;
  wire [DF_W-1:0] m_dat_flit;
  wire fwd_valid;
  wire [PAGE_W-1:0] fwd_page;

  zl2_mshr #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .ENTRIES(ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id({BANK_W{1'b0}}),
      .s_miss_valid(s_miss_valid),
      .s_miss_ready(s_miss_ready),
      .s_miss_flit(s_miss_flit),
      .s_mem_valid(s_mem_valid),
      .s_mem_flit({mem_flit[1], mem_flit[0]}),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_flit({rsp_flit[1], rsp_flit[0]}),
      .m_req_valid(m_req_valid),
      .m_req_ready(m_req_ready),
      .m_req_flit(m_req_flit),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_flit(m_rsp_flit),
      .m_dat_valid(m_dat_valid),
      .m_dat_ready(m_dat_ready),
      .m_dat_flit(m_dat_flit),
      .fwd_valid(fwd_valid),
      .fwd_ready(fwd_ready),
      .fwd_page(fwd_page),
      .fwd_rsp_valid(fwd_rsp_valid),
      .fwd_rsp_cpn(fwd_rsp_cpn),
      .fwd_rsp_error(fwd_rsp_error)
  );

  wire req_fire = m_req_valid && m_req_ready;
  wire dat_fire = m_dat_valid && m_dat_ready;
  wire [LINE_ADDR_W-1:0] req_line = m_req_flit[CF_ADDR_LSB+:LINE_ADDR_W];
  wire [MSHR_W-1:0] req_index = m_req_flit[CF_TXN_LSB+:MSHR_W];
  wire req_bridge = m_req_flit[CF_DST_LSB+:EP_W] == bridge_ep(1'b1);
  wire [DH_W-1:0] dat_header = m_dat_flit[RING_DATA_W+:DH_W];
  wire [MSHR_W-1:0] dat_index = dat_header[DH_AUX_LSB+FILL_MSHR_LSB+:MSHR_W];

  // Reads, fills and lookups the environment owes an answer
  reg [ENTRIES-1:0] read_owed_reg;
  reg [ENTRIES-1:0] fill_owed_reg;
  reg [2:0] credit_owed_reg[0:1];
  reg [COUNT_W-1:0] lookup_owed_reg;
  reg [ENTRIES-1:0] mem_arrive;
  reg [ENTRIES-1:0] fill_answer;
  reg [ENTRIES-1:0] fill_ack;
  reg [2:0] credit_back[0:1];

  always @(*) begin
    mem_arrive = {ENTRIES{1'b0}};
    fill_answer = {ENTRIES{1'b0}};
    fill_ack = {ENTRIES{1'b0}};
    credit_back[0] = 3'd0;
    credit_back[1] = 3'd0;
    for (answer_port = 0; answer_port < 2; answer_port = answer_port + 1) begin
      if (s_mem_valid[answer_port]) mem_arrive[mem_index[answer_port]] = 1'b1;
      if (s_rsp_valid[answer_port] && rsp_kind[answer_port] != RSP_CREDIT)
        fill_answer[rsp_index[answer_port]] = 1'b1;
      if (s_rsp_valid[answer_port] && rsp_kind[answer_port] == RSP_ACK)
        fill_ack[rsp_index[answer_port]] = 1'b1;
      if (s_rsp_valid[answer_port] && rsp_kind[answer_port] == RSP_CREDIT) begin
        credit_back[rsp_bridge[answer_port]] = credit_back[rsp_bridge[answer_port]] + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_owed_reg <= {ENTRIES{1'b0}};
      fill_owed_reg <= {ENTRIES{1'b0}};
      credit_owed_reg[0] <= 3'd0;
      credit_owed_reg[1] <= 3'd0;
      lookup_owed_reg <= {COUNT_W{1'b0}};
    end else begin
      read_owed_reg <= (read_owed_reg & ~mem_arrive)
          | (req_fire ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << req_index) : {ENTRIES{1'b0}});
      fill_owed_reg <= (fill_owed_reg & ~fill_answer)
          | (dat_fire ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << dat_index) : {ENTRIES{1'b0}});
      credit_owed_reg[0] <= credit_owed_reg[0] + (req_fire && !req_bridge) - credit_back[0];
      credit_owed_reg[1] <= credit_owed_reg[1] + (req_fire && req_bridge) - credit_back[1];
      lookup_owed_reg <= lookup_owed_reg + (fwd_valid && fwd_ready) - fwd_rsp_valid;
    end
  end

  // Answers only to what was asked, once
  always @(*) begin
    for (assume_port = 0; assume_port < 2; assume_port = assume_port + 1) begin
      if (s_mem_valid[assume_port]) assume (read_owed_reg[mem_index[assume_port]]);
      if (s_rsp_valid[assume_port] && rsp_kind[assume_port] != RSP_CREDIT) begin
        assume (rsp_kind[assume_port] != 2'd3);
        assume (fill_owed_reg[rsp_index[assume_port]]);
      end
    end
    if (s_mem_valid == 2'b11) assume (mem_index_0 != mem_index_1);
    if (s_rsp_valid == 2'b11 && rsp_kind_0 != RSP_CREDIT && rsp_kind_1 != RSP_CREDIT) begin
      assume (rsp_index_0 != rsp_index_1);
    end
    assume (credit_back[0] <= credit_owed_reg[0]);
    assume (credit_back[1] <= credit_owed_reg[1]);
    if (fwd_rsp_valid) assume (lookup_owed_reg != {COUNT_W{1'b0}});
    assume (fwd_rsp_bank < NUM_BANKS);
  end

  // Memory read of the watched line in flight, from its MEM_RD to the ack of
  // the entry's fill
  reg watch_open_reg;
  reg [MSHR_W-1:0] watch_index_reg;
  reg watch_acked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_acked_reg <= 1'b0;
    end else if (watch_open_reg && fill_ack[watch_index_reg]) begin
      watch_acked_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_open_reg <= 1'b0;
    end else if (req_fire && req_line == watch_line) begin
      watch_open_reg  <= 1'b1;
      watch_index_reg <= req_index;
    end else if (watch_open_reg && fill_ack[watch_index_reg]) begin
      watch_open_reg <= 1'b0;
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      one_read_per_line : assert (!(req_fire && req_line == watch_line && watch_open_reg));
      fill_of_watched_line :
      assert (!(dat_fire && watch_open_reg && dat_index == watch_index_reg
                && dat_header[DH_ADDR_LSB+:LINE_ADDR_W] != watch_line));
    end
  end

  // Reachability: the watched line is read again after its fill was acked,
  // and a MISS of it waits behind its open entry
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      fill_sent : cover (dat_fire && watch_open_reg && dat_index == watch_index_reg);
      fill_acked : cover (watch_open_reg && fill_ack[watch_index_reg]);
      read_again : cover (req_fire && req_line == watch_line && watch_acked_reg);
      miss_waits :
      cover (s_miss_valid && !miss_merge && !s_miss_ready && miss_line == watch_line
                          && watch_open_reg);
    end
  end

endmodule
