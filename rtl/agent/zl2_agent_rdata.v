// Read-data buffers of one cluster and the rdat channel. Every table entry
// owns one line of buffer in each of two RAMs, one RAM per ejection port, so
// two RD_DATA flits can land in one cycle. A flit that arrives while nothing
// is queued goes straight to the output queue and reaches m_rdat in the next
// cycle. Otherwise it is written to its RAM and a descriptor is queued, and
// the descriptors are read back in arrival order per port.
module zl2_agent_rdata #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    allocate_valid,
    allocate_entry,
    flit_valid,
    flit_entry,
    flit_beat,
    flit_state,
    flit_err,
    flit_payload,
    m_rdat_valid,
    m_rdat_ready,
    m_rdat_core,
    m_rdat_id,
    m_rdat_state,
    m_rdat_beat,
    m_rdat_last,
    m_rdat_err,
    m_rdat_data,
    done_valid,
    done_entry,
    beat_unexpected,
    buffer_overflow
);

  `include "zl2_defs.vh"

  localparam CORES = 2;
  localparam ENTRIES = CORES * CORE_OUTSTANDING;
  localparam ENTRY_W = 5;
  localparam ID_W = 4;
  localparam PORTS = 2;
  localparam BEAT_W = 256;
  localparam WIDE = BEATS_PER_LINE == 1;
  localparam ROWS = ENTRIES * BEATS_PER_LINE;
  localparam ROW_W = $clog2(ROWS);
  localparam META_W = ENTRY_W + 1 + STATE_W + 1 + 1;
  localparam OUT_W = META_W + RING_DATA_W;
  localparam OUT_DEPTH = WIDE ? 2 : 3;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_DEPTH;

  input clk;
  input rst_n;

  input allocate_valid;
  input [ENTRY_W-1:0] allocate_entry;

  // RD_DATA flits, one per ejection port
  input [PORTS-1:0] flit_valid;
  input [PORTS*ENTRY_W-1:0] flit_entry;
  input [PORTS-1:0] flit_beat;
  input [PORTS*STATE_W-1:0] flit_state;
  input [PORTS-1:0] flit_err;
  input [PORTS*RING_DATA_W-1:0] flit_payload;

  output m_rdat_valid;
  input m_rdat_ready;
  output m_rdat_core;
  output [ID_W-1:0] m_rdat_id;
  output [STATE_W-1:0] m_rdat_state;
  output m_rdat_beat;
  output m_rdat_last;
  output m_rdat_err;
  output [BEAT_W-1:0] m_rdat_data;

  // Last beat taken by the cluster
  output done_valid;
  output [ENTRY_W-1:0] done_entry;

  // Seen by the bound checker
  output [PORTS-1:0] beat_unexpected;
  output buffer_overflow;


  reg [STATE_W-1:0] line_state_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] line_err_reg;
  reg [ENTRIES-1:0] arrived_reg[0:1];
  reg [ENTRIES-1:0] pushed_reg;

  // Row of a flit in its port RAM
  wire [PORTS*ROW_W-1:0] flit_row;
  wire [ENTRY_W-1:0] read_entry;
  wire read_beat;
  reg [ROW_W-1:0] read_row_reg;

  genvar row_port;
  generate
    if (WIDE) begin : g_wide_rows
      for (row_port = 0; row_port < PORTS; row_port = row_port + 1) begin : g_port
        assign flit_row[row_port*ROW_W+:ROW_W] = flit_entry[row_port*ENTRY_W+:ENTRY_W];
      end
      assign read_entry = read_row_reg;
      assign read_beat  = 1'b0;
    end else begin : g_beat_rows
      for (row_port = 0; row_port < PORTS; row_port = row_port + 1) begin : g_port
        assign flit_row[row_port*ROW_W+:ROW_W] = {
          flit_entry[row_port*ENTRY_W+:ENTRY_W], flit_beat[row_port]
        };
      end
      assign read_entry = read_row_reg[ROW_W-1:1];
      assign read_beat  = read_row_reg[0];
    end
  endgenerate

  // Queue state
  wire [PORTS-1:0] desc_valid;
  wire [PORTS-1:0] desc_ready;
  wire [PORTS*ROW_W-1:0] desc_row;
  wire [PORTS-1:0] desc_pop;
  wire out_ready;
  wire out_valid;
  wire [OUT_W-1:0] out_head;
  wire [OUT_COUNT_W-1:0] out_count;
  wire out_pop;

  reg read_valid_reg;
  reg read_port_reg;
  reg read_turn_reg;

  // Bypass when nothing older can still reach the output queue. When two
  // flits arrive together the second waits one cycle in the side register,
  // which keeps it off the slower RAM path.
  reg side_valid_reg;
  reg [ENTRY_W-1:0] side_entry_reg;
  reg side_beat_reg;
  reg [RING_DATA_W-1:0] side_data_reg;
  wire queues_empty = !(|desc_valid) && !read_valid_reg && !side_valid_reg;
  wire out_room = out_count < OUT_LIMIT;
  wire out_room_two = out_count < OUT_LIMIT - 1;
  wire bypass_port = !flit_valid[0];
  wire bypass = queues_empty && out_room && |flit_valid;
  wire side_take = bypass && &flit_valid && out_room_two;
  wire [PORTS-1:0] flit_store;

  assign flit_store[0] = flit_valid[0] && !(bypass && !bypass_port);
  assign flit_store[1] = flit_valid[1] && !(bypass && bypass_port) && !side_take;

  // Readout of queued descriptors
  wire read_room = out_count + {{(OUT_COUNT_W - 1) {1'b0}}, read_valid_reg} < OUT_LIMIT;
  wire read_port = desc_valid[1] && (!desc_valid[0] || read_turn_reg);
  wire read_start = read_room && |desc_valid;

  assign desc_pop[0] = read_start && !read_port;
  assign desc_pop[1] = read_start && read_port;

  wire [PORTS*RING_DATA_W-1:0] ram_rdata;

  genvar ram_port;
  generate
    for (ram_port = 0; ram_port < PORTS; ram_port = ram_port + 1) begin : g_port
      zl2_ram_1r1w #(
          .WIDTH(RING_DATA_W),
          .DEPTH(ROWS)
      ) u_buffer (
          .clk(clk),
          .re(desc_pop[ram_port]),
          .raddr(desc_row[ram_port*ROW_W+:ROW_W]),
          .rdata(ram_rdata[ram_port*RING_DATA_W+:RING_DATA_W]),
          .we(flit_store[ram_port]),
          .waddr(flit_row[ram_port*ROW_W+:ROW_W]),
          .wdata(flit_payload[ram_port*RING_DATA_W+:RING_DATA_W])
      );

      zl2_fifo #(
          .WIDTH(ROW_W),
          .DEPTH(ROWS)
      ) u_descriptors (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(flit_store[ram_port]),
          .s_ready(desc_ready[ram_port]),
          .s_data(flit_row[ram_port*ROW_W+:ROW_W]),
          .m_valid(desc_valid[ram_port]),
          .m_ready(desc_pop[ram_port]),
          .m_data(desc_row[ram_port*ROW_W+:ROW_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          .count()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_turn_reg  <= 1'b0;
    end else begin
      read_valid_reg <= read_start;
      if (read_start) begin
        read_turn_reg <= !read_port;
      end
    end
  end

  always @(posedge clk) begin
    if (read_start) begin
      read_port_reg <= read_port;
      read_row_reg  <= read_port ? desc_row[ROW_W+:ROW_W] : desc_row[0+:ROW_W];
    end
  end

  // Output queue entry: {entry, beat, state, err, last, data}
  wire [RING_DATA_W-1:0] read_data = read_port_reg ? ram_rdata[RING_DATA_W+:RING_DATA_W] :
      ram_rdata[0+:RING_DATA_W];

  wire [ENTRY_W-1:0] bypass_entry = bypass_port ? flit_entry[ENTRY_W+:ENTRY_W] : flit_entry[0+:ENTRY_W];
  wire bypass_beat = WIDE ? 1'b0 : flit_beat[bypass_port];
  wire [STATE_W-1:0] bypass_state = bypass_port ? flit_state[STATE_W+:STATE_W] :
      flit_state[0+:STATE_W];
  wire bypass_err = flit_err[bypass_port] || line_err_reg[bypass_entry];
  wire [RING_DATA_W-1:0] bypass_data = bypass_port ? flit_payload[RING_DATA_W+:RING_DATA_W] :
      flit_payload[0+:RING_DATA_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= 1'b0;
    end else begin
      side_valid_reg <= side_take;
    end
  end

  always @(posedge clk) begin
    if (side_take) begin
      side_entry_reg <= flit_entry[ENTRY_W+:ENTRY_W];
      side_beat_reg  <= WIDE ? 1'b0 : flit_beat[1];
      side_data_reg  <= flit_payload[RING_DATA_W+:RING_DATA_W];
    end
  end

  // Queued reads, the side register and the bypass never push in one cycle
  wire stored_push = read_valid_reg || side_valid_reg;
  wire [ENTRY_W-1:0] stored_entry = read_valid_reg ? read_entry : side_entry_reg;
  wire push_valid = bypass || stored_push;
  wire [ENTRY_W-1:0] push_entry = stored_push ? stored_entry : bypass_entry;
  wire push_beat = read_valid_reg ? read_beat : (side_valid_reg ? side_beat_reg : bypass_beat);
  wire [STATE_W-1:0] push_state = stored_push ? line_state_reg[stored_entry] : bypass_state;
  wire push_err = stored_push ? line_err_reg[stored_entry] : bypass_err;
  wire push_last = WIDE ? 1'b1 : pushed_reg[push_entry];
  wire [RING_DATA_W-1:0] push_data = read_valid_reg ? read_data :
      (side_valid_reg ? side_data_reg : bypass_data);

  zl2_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(push_valid),
      .s_ready(out_ready),
      .s_data({push_entry, push_beat, push_state, push_err, push_last, push_data}),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data(out_head),
      .count(out_count)
  );

  // Line state and error per entry
  always @(posedge clk) begin : p_line_state
    integer entry;
    integer port;

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (flit_valid[port] && flit_entry[port*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0]) begin
          line_state_reg[entry] <= flit_state[port*STATE_W+:STATE_W];
        end
      end
    end
  end

  reg [ENTRIES-1:0] line_err_next;
  reg [ENTRIES-1:0] pushed_next;
  reg [ENTRIES-1:0] arrived_next[0:1];
  reg [PORTS-1:0] beat_repeat;
  reg [ENTRY_W-1:0] port_entry;
  reg port_beat;

  always @(*) begin : p_entry_flags
    integer port;

    line_err_next = line_err_reg;
    pushed_next = pushed_reg;
    arrived_next[0] = arrived_reg[0];
    arrived_next[1] = arrived_reg[1];
    beat_repeat = {PORTS{1'b0}};
    if (allocate_valid) begin
      line_err_next[allocate_entry] = 1'b0;
      pushed_next[allocate_entry] = 1'b0;
      arrived_next[0][allocate_entry] = 1'b0;
      arrived_next[1][allocate_entry] = 1'b0;
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      port_entry = flit_entry[port*ENTRY_W+:ENTRY_W];
      port_beat  = WIDE ? 1'b0 : flit_beat[port];
      if (flit_valid[port]) begin
        beat_repeat[port] = arrived_next[port_beat][port_entry];
        arrived_next[port_beat][port_entry] = 1'b1;
        if (flit_err[port]) begin
          line_err_next[port_entry] = 1'b1;
        end
      end
    end
    if (push_valid && out_ready && !WIDE) begin
      pushed_next[push_entry] = 1'b1;
    end
  end

  assign beat_unexpected = beat_repeat;
  assign buffer_overflow = |(flit_store & ~desc_ready) || (push_valid && !out_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      line_err_reg <= {ENTRIES{1'b0}};
      pushed_reg <= {ENTRIES{1'b0}};
      arrived_reg[0] <= {ENTRIES{1'b0}};
      arrived_reg[1] <= {ENTRIES{1'b0}};
    end else begin
      line_err_reg <= line_err_next;
      pushed_reg <= pushed_next;
      arrived_reg[0] <= arrived_next[0];
      arrived_reg[1] <= arrived_next[1];
    end
  end

  // rdat channel. A full-width entry holds both beats and is sent low half first.
  reg half_reg;
  wire [ENTRY_W-1:0] head_entry = out_head[OUT_W-1-:ENTRY_W];
  wire head_beat = out_head[OUT_W-1-ENTRY_W];
  wire [STATE_W-1:0] head_state = out_head[RING_DATA_W+2+:STATE_W];
  wire head_err = out_head[RING_DATA_W+1];
  wire head_last = out_head[RING_DATA_W];
  wire rdat_take = out_valid && m_rdat_ready;

  assign out_pop = rdat_take && (!WIDE || half_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      half_reg <= 1'b0;
    end else if (rdat_take && WIDE) begin
      half_reg <= !half_reg;
    end
  end

  assign m_rdat_valid = out_valid;
  assign m_rdat_core = head_entry[ENTRY_W-1];
  assign m_rdat_id = head_entry[ID_W-1:0];
  assign m_rdat_state = head_state;
  assign m_rdat_beat = WIDE ? half_reg : head_beat;
  assign m_rdat_last = WIDE ? half_reg : head_last;
  assign m_rdat_err = head_err;
  wire [BEAT_W-1:0] head_upper;

  generate
    if (WIDE) begin : g_wide
      assign head_upper = out_head[BEAT_W+:BEAT_W];
    end else begin : g_narrow
      assign head_upper = out_head[0+:BEAT_W];
    end
  endgenerate

  assign m_rdat_data = half_reg ? head_upper : out_head[0+:BEAT_W];

  assign done_valid  = rdat_take && m_rdat_last;
  assign done_entry  = head_entry;

endmodule
