// Page access counters of one bank and the frame choice for incoming swaps.
// Every operation takes one slot of a three-stage pipeline: read the page
// set's row, decide with the valid, pin and pseudo-LRU bits held in flops,
// then write the row back with one entry changed. Demand accesses own the
// slot and counter commands and frame choices use the cycles without one,
// except that one kept waiting eight cycles takes the slot from an access.
// The last two rows written are forwarded to the decide stage, which lets
// one entry be updated in every cycle.
module zl2_heat #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    cfg_ctrl,
    cfg_thresh,
    acc_valid,
    acc_cpn,
    acc_core,
    acc_hit,
    trig_valid,
    trig_shared,
    trig_frame,
    trig_cluster,
    trig_sharers,
    fc_valid,
    fc_ready,
    fc_rsp_valid,
    fc_rsp_ok,
    fc_rsp_frame,
    hx_rd_valid,
    hx_rd_frame,
    hx_rd_rsp_valid,
    hx_rd_rsp_entry,
    hx_wr_valid,
    hx_wr_frame,
    hx_wr_entry,
    hx_pin_valid,
    hx_pin_frame,
    hx_pin_value,
    pq_valid,
    pq_ready,
    pq_frame,
    pq_frames,
    pq_rsp_valid,
    pq_rsp_pinned,
    load
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  // The registers' other fields and the core within its cluster are not
  // needed here, and hits and misses count alike
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] cfg_ctrl;
  input [31:0] cfg_thresh;
  input acc_valid;
  input [CPN_W-1:0] acc_cpn;
  input [CORE_W-1:0] acc_core;
  input acc_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  output trig_valid;
  output trig_shared;
  output [CPN_W-1:0] trig_frame;
  output [CLUSTER_W-1:0] trig_cluster;
  output [NUM_CLUSTERS-1:0] trig_sharers;
  input fc_valid;
  output fc_ready;
  output fc_rsp_valid;
  output fc_rsp_ok;
  output [CPN_W-1:0] fc_rsp_frame;
  input hx_rd_valid;
  input [CPN_W-1:0] hx_rd_frame;
  output hx_rd_rsp_valid;
  output [HEAT_ENTRY_W-1:0] hx_rd_rsp_entry;
  input hx_wr_valid;
  input [CPN_W-1:0] hx_wr_frame;
  input [HEAT_ENTRY_W-1:0] hx_wr_entry;
  input hx_pin_valid;
  input [CPN_W-1:0] hx_pin_frame;
  input hx_pin_value;
  // Which of a remap set's frames hold a pinned page, for the remap unit's
  // victim choice
  input pq_valid;
  output pq_ready;
  input [CPN_W-1:0] pq_frame;
  input [REMAP_WAYS*CPN_W-1:0] pq_frames;
  output pq_rsp_valid;
  output [REMAP_WAYS-1:0] pq_rsp_pinned;
  output [LOAD_W-1:0] load;

  // Entry fields, valid at bit 0 and parity at the top
  localparam ENTRY_VALID_BIT = 0;
  localparam ENTRY_TAG_LSB = 1;
  localparam ENTRY_PIN_BIT = HEAT_ENTRY_W - 2;

  // Body: what the RAM keeps of an entry, tag at bit 0 and parity on top
  localparam BODY_W = HEAT_ENTRY_W - 2;
  localparam FIELDS_W = BODY_W - 1;
  localparam ROW_W = HEAT_WAYS * BODY_W;
  localparam BODY_MAX_LSB = TAG_W + NUM_CLUSTERS * HEAT_COUNT_W;
  localparam BODY_SECOND_LSB = BODY_MAX_LSB + HEAT_COUNT_W;
  localparam BODY_MAXCL_LSB = BODY_SECOND_LSB + HEAT_COUNT_W;
  localparam BODY_SHARERS_LSB = BODY_MAXCL_LSB + CLUSTER_W;
  localparam BODY_SINCE_LSB = BODY_SHARERS_LSB + NUM_CLUSTERS;

  localparam SET_IDX_W = (PAGE_SET_W > 0) ? PAGE_SET_W : 1;
  localparam HEAT_WAY_W = 4;
  localparam LFSR_W = 16;
  localparam [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam [TAG_W-1:0] PHANTOM_TAG = {1'b1, {(TAG_W - 1) {1'b0}}};
  wire [CLUSTER_W-1:0] own_cluster = bank_cluster(bank_id);
  localparam integer LAST_SET_I = HEAT_SETS - 1;
  localparam [SET_IDX_W-1:0] LAST_SET = LAST_SET_I[SET_IDX_W-1:0];

  // Operations
  localparam OP_W_HEAT = 3;
  localparam [OP_W_HEAT-1:0] HOP_ACCESS = 3'd0;
  localparam [OP_W_HEAT-1:0] HOP_READ = 3'd1;
  localparam [OP_W_HEAT-1:0] HOP_WRITE = 3'd2;
  localparam [OP_W_HEAT-1:0] HOP_PIN = 3'd3;
  localparam [OP_W_HEAT-1:0] HOP_CHOOSE = 3'd4;
  localparam [OP_W_HEAT-1:0] HOP_PINS = 3'd5;

  localparam CMD_W = OP_W_HEAT + CPN_W + HEAT_ENTRY_W + 1;
  localparam CMD_ENTRIES = 4;
  localparam CMD_WAIT_LIMIT = 8;
  localparam CMD_WAIT_W = 4;

  // Frame fields. The bank bits are known, and a single page set has no index bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SET_IDX_W-1:0] frame_set;
    input [CPN_W-1:0] frame;
    begin
      if (PAGE_SET_W > 0) frame_set = frame[BANK_W+:SET_IDX_W];
      else frame_set = {SET_IDX_W{1'b0}};
    end
  endfunction

  function automatic [TAG_W-1:0] frame_tag;
    input [CPN_W-1:0] frame;
    begin
      frame_tag = frame[BANK_W+PAGE_SET_W+:TAG_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [CPN_W-1:0] make_frame;
    input [TAG_W-1:0] tag;
    input [SET_IDX_W-1:0] set;
    input [BANK_W-1:0] bank;
    reg [CPN_W-1:0] wide_tag;
    reg [CPN_W-1:0] wide_set;
    begin
      wide_tag = {{(CPN_W - TAG_W) {1'b0}}, tag};
      wide_set = {{(CPN_W - SET_IDX_W) {1'b0}}, set};
      if (PAGE_SET_W > 0) begin
        make_frame = (wide_tag << (BANK_W + PAGE_SET_W)) | (wide_set << BANK_W)
            | {{(CPN_W - BANK_W) {1'b0}}, bank};
      end else begin
        make_frame = (wide_tag << BANK_W) | {{(CPN_W - BANK_W) {1'b0}}, bank};
      end
    end
  endfunction

  // Counter commands wait in a queue for a cycle without an access
  wire cmd_push = hx_rd_valid || hx_wr_valid || hx_pin_valid;
  reg [CMD_W-1:0] cmd_in;
  wire cmd_valid;
  wire cmd_pop;
  wire [CMD_W-1:0] cmd_out;
  // The swap engine has one command out at a time, so the queue never fills
  // (the checker asserts it)
  /* verilator lint_off UNUSEDSIGNAL */
  wire cmd_in_ready;
  wire [$clog2(CMD_ENTRIES+1)-1:0] cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    if (hx_rd_valid) begin
      cmd_in = {HOP_READ, hx_rd_frame, {HEAT_ENTRY_W{1'b0}}, 1'b0};
    end else if (hx_wr_valid) begin
      cmd_in = {HOP_WRITE, hx_wr_frame, hx_wr_entry, 1'b0};
    end else begin
      cmd_in = {HOP_PIN, hx_pin_frame, {HEAT_ENTRY_W{1'b0}}, hx_pin_value};
    end
  end

  zl2_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_ENTRIES)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(cmd_push),
      .s_ready(cmd_in_ready),
      .s_data(cmd_in),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data(cmd_out),
      .count(cmd_count)
  );

  // Issue stage: access, then queued command, then frame choice
  reg [LFSR_W-1:0] lfsr_reg;
  reg [SET_IDX_W-1:0] mru_set_reg;

  // Access events are registered before they issue. They come late in the
  // tag pipeline's stage C cycle, and one cycle more costs the counters nothing.
  reg access_valid_reg;
  reg [CPN_W-1:0] access_cpn_reg;
  reg [CLUSTER_W-1:0] access_cluster_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_valid_reg <= 1'b0;
    end else begin
      access_valid_reg <= acc_valid;
    end
    access_cpn_reg <= acc_cpn;
    access_cluster_reg <= acc_core[1+:CLUSTER_W];
  end

  // A command or frame choice that has waited CMD_WAIT_LIMIT cycles behind
  // accesses takes the next slot, and that cycle's access goes uncounted.
  // Losing one access costs the counters nothing, and it bounds the wait.
  reg [CMD_WAIT_W-1:0] wait_reg;
  wire force_slot = wait_reg == CMD_WAIT_LIMIT[CMD_WAIT_W-1:0];
  wire access_taken = access_valid_reg && !force_slot;

  assign cmd_pop  = !access_taken && cmd_valid;
  assign fc_ready = !access_taken && !cmd_valid;
  wire fc_take = fc_valid && fc_ready;
  assign pq_ready = !access_taken && !cmd_valid && !fc_valid;
  wire pq_take = pq_valid && pq_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= {CMD_WAIT_W{1'b0}};
    end else if ((cmd_valid || fc_valid || pq_valid) && access_taken) begin
      wait_reg <= wait_reg + 1'b1;
    end else begin
      wait_reg <= {CMD_WAIT_W{1'b0}};
    end
  end

  wire [OP_W_HEAT-1:0] cmd_op = cmd_out[CMD_W-1-:OP_W_HEAT];
  wire [CPN_W-1:0] cmd_frame = cmd_out[1+HEAT_ENTRY_W+:CPN_W];
  wire [HEAT_ENTRY_W-1:0] cmd_entry = cmd_out[1+:HEAT_ENTRY_W];
  wire cmd_pin_value = cmd_out[0];

  // The LFSR picks the frame choice's set, moved on by one from the MRU set
  wire [SET_IDX_W-1:0] lfsr_set = (HEAT_SETS > 1) ? lfsr_reg[SET_IDX_W-1:0] : {SET_IDX_W{1'b0}};
  wire [SET_IDX_W-1:0] choose_set = (HEAT_SETS > 1 && lfsr_set == mru_set_reg)
      ? ((lfsr_set == LAST_SET) ? {SET_IDX_W{1'b0}} : lfsr_set + 1'b1) : lfsr_set;

  reg issue_valid;
  reg [OP_W_HEAT-1:0] issue_op;
  reg [CPN_W-1:0] issue_frame;
  reg [SET_IDX_W-1:0] issue_set;

  always @(*) begin
    issue_valid = access_taken || cmd_valid || fc_take || pq_take;
    issue_op = HOP_ACCESS;
    issue_frame = access_cpn_reg;
    issue_set = frame_set(access_cpn_reg);
    if (!access_taken && cmd_valid) begin
      issue_op = cmd_op;
      issue_frame = cmd_frame;
      issue_set = frame_set(cmd_frame);
    end else if (fc_take) begin
      issue_op = HOP_CHOOSE;
      issue_frame = {CPN_W{1'b0}};
      issue_set = choose_set;
    end else if (pq_take) begin
      issue_op = HOP_PINS;
      issue_frame = pq_frame;
      issue_set = frame_set(pq_frame);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= LFSR_SEED;
      mru_set_reg <= {SET_IDX_W{1'b0}};
    end else begin
      if (fc_take) begin
        lfsr_reg <= {
          lfsr_reg[LFSR_W-2:0], lfsr_reg[15] ^ lfsr_reg[13] ^ lfsr_reg[12] ^ lfsr_reg[10]
        };
      end
      if (access_taken) begin
        mru_set_reg <= issue_set;
      end
    end
  end

  // Decide stage registers
  reg s1_valid_reg;
  reg [OP_W_HEAT-1:0] s1_op_reg;
  reg [CPN_W-1:0] s1_frame_reg;
  reg [SET_IDX_W-1:0] s1_set_reg;
  reg [CLUSTER_W-1:0] s1_cluster_reg;
  reg [HEAT_ENTRY_W-1:0] s1_entry_reg;
  reg s1_pin_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue_valid;
    end
    s1_op_reg <= issue_op;
    s1_frame_reg <= issue_frame;
    s1_set_reg <= issue_set;
    s1_cluster_reg <= access_cluster_reg;
    s1_entry_reg <= cmd_entry;
    s1_pin_value_reg <= cmd_pin_value;
  end

  // Table rows and write stage. The write stage holds the decided row of
  // every operation, written or not, with the parity of the changed entry
  // still to add.
  wire [ROW_W-1:0] ram_row;
  reg w_valid_reg;
  reg w_write_reg;
  reg [SET_IDX_W-1:0] w_set_reg;
  reg [HEAT_WAY_W-1:0] w_way_reg;
  reg [ROW_W-1:0] w_row_reg;
  reg [FIELDS_W-1:0] w_fields_reg;
  reg [ROW_W-1:0] p_row_reg;
  reg [ROW_W-1:0] ram_wdata;

  always @(*) begin
    ram_wdata = w_row_reg;
    if (w_write_reg) begin
      ram_wdata[w_way_reg*BODY_W+FIELDS_W] = ^w_fields_reg;
    end
  end

  zl2_heat_array #(
      .WIDTH(ROW_W),
      .SETS(HEAT_SETS),
      .SET_IDX_W(SET_IDX_W)
  ) u_array (
      .clk(clk),
      .re(issue_valid),
      .raddr(issue_set),
      .waddr(w_set_reg),
      .rdata(ram_row),
      .we(w_write_reg),
      .wdata(ram_wdata)
  );

  // Valid, pin and pseudo-LRU bits
  reg [HEAT_WAYS-1:0] valid_reg[0:HEAT_SETS-1];
  reg [HEAT_WAYS-1:0] pin_reg[0:HEAT_SETS-1];
  reg [HEAT_LRU_W-1:0] lru_reg[0:HEAT_SETS-1];
  reg [LOAD_W-1:0] load_reg;

  // The set's flags are read at issue, from the decide stage's results when
  // it holds the same set
  reg [HEAT_WAYS-1:0] set_valid_reg;
  reg [HEAT_WAYS-1:0] set_pin_reg;
  reg [HEAT_LRU_W-1:0] set_lru_reg;
  reg [HEAT_WAYS-1:0] set_valid_next;
  reg [HEAT_WAYS-1:0] set_pin_next;
  wire [HEAT_LRU_W-1:0] lru_next;
  reg from_write_reg;
  reg from_previous_reg;

  wire same_as_decide = s1_valid_reg && s1_set_reg == issue_set;
  wire same_as_write = w_valid_reg && w_set_reg == issue_set;

  always @(posedge clk) begin
    set_valid_reg <= same_as_decide ? set_valid_next : valid_reg[issue_set];
    set_pin_reg <= same_as_decide ? set_pin_next : pin_reg[issue_set];
    set_lru_reg <= same_as_decide ? lru_next : lru_reg[issue_set];
    from_write_reg <= same_as_decide;
    from_previous_reg <= same_as_write;
  end
  wire [TAG_W-1:0] s1_tag = frame_tag(s1_frame_reg);

  // The row, or one of the two rows written since the read, which the RAM
  // has not returned yet
  wire [ROW_W-1:0] row = from_write_reg ? w_row_reg : from_previous_reg ? p_row_reg : ram_row;

  // Tags are compared in each of the three rows, so the forwarding select
  // drives the hit vector alone and not the 1,664 bits ahead of a compare
  reg [BODY_W-1:0] row_body[0:HEAT_WAYS-1];
  reg [HEAT_WAYS-1:0] ram_hit;
  reg [HEAT_WAYS-1:0] write_hit;
  reg [HEAT_WAYS-1:0] previous_hit;
  reg [HEAT_WAYS-1:0] way_hit;
  reg [HEAT_WAYS-1:0] way_bad;
  integer way;

  always @(*) begin
    for (way = 0; way < HEAT_WAYS; way = way + 1) begin
      row_body[way] = row[way*BODY_W+:BODY_W];
      ram_hit[way] = ram_row[way*BODY_W+:TAG_W] == s1_tag;
      write_hit[way] = w_row_reg[way*BODY_W+:TAG_W] == s1_tag;
      previous_hit[way] = p_row_reg[way*BODY_W+:TAG_W] == s1_tag;
      way_hit[way] = set_valid_reg[way]
          && (from_write_reg ? write_hit[way] : from_previous_reg ? previous_hit[way] : ram_hit[way]);
      way_bad[way] = ^row_body[way]
          && !(from_write_reg && w_write_reg && w_way_reg == way[HEAT_WAY_W-1:0]);
    end
  end

  // Hit, first invalid way and pseudo-LRU victim
  reg hit;
  reg [HEAT_WAY_W-1:0] hit_way;
  reg free;
  reg [HEAT_WAY_W-1:0] free_way;
  integer scan_way;

  always @(*) begin
    hit = 1'b0;
    hit_way = {HEAT_WAY_W{1'b0}};
    free = 1'b0;
    free_way = {HEAT_WAY_W{1'b0}};
    for (scan_way = HEAT_WAYS - 1; scan_way >= 0; scan_way = scan_way - 1) begin
      if (way_hit[scan_way]) begin
        hit = 1'b1;
        hit_way = scan_way[HEAT_WAY_W-1:0];
      end
      if (!set_valid_reg[scan_way]) begin
        free = 1'b1;
        free_way = scan_way[HEAT_WAY_W-1:0];
      end
    end
  end

  wire victim_valid;
  wire [HEAT_WAY_W-1:0] victim_way;
  reg touch;
  reg [HEAT_WAY_W-1:0] touch_way;
  zl2_plru16 u_plru (
      .state(set_lru_reg),
      .touch_valid(touch),
      .touch_way(touch_way),
      .state_next(lru_next),
      .allowed(~set_pin_reg),
      .victim_valid(victim_valid),
      .victim_way(victim_way)
  );

  // A phantom frame's entry only goes into the way its tag names, because
  // the frame choice takes an invalid way to mean its phantom frame is free
  wire s1_phantom = s1_tag[TAG_W-1:HEAT_WAY_W] == PHANTOM_TAG[TAG_W-1:HEAT_WAY_W];
  wire [HEAT_WAY_W-1:0] s1_phantom_way = s1_tag[HEAT_WAY_W-1:0];
  wire alloc_ok = s1_phantom ? !set_pin_reg[s1_phantom_way] : free || victim_valid;
  wire [HEAT_WAY_W-1:0] alloc_way = s1_phantom ? s1_phantom_way : free ? free_way : victim_way;

  wire [HEAT_WAYS-1:0] hit_onehot = way_hit & (~way_hit + 1'b1);
  wire hit_bad = |(hit_onehot & way_bad);
  wire hit_pin = |(hit_onehot & set_pin_reg);
  wire [FIELDS_W-1:0] hit_body = row_body[hit_way][FIELDS_W-1:0];

  // First set with an invalid entry, for a phantom frame
  reg any_free;
  reg [SET_IDX_W-1:0] free_set;
  reg [HEAT_WAYS-1:0] free_set_valid;
  integer set;

  always @(*) begin
    any_free = 1'b0;
    free_set = {SET_IDX_W{1'b0}};
    for (set = HEAT_SETS - 1; set >= 0; set = set - 1) begin
      if (!(&valid_reg[set])) begin
        any_free = 1'b1;
        free_set = set[SET_IDX_W-1:0];
      end
    end
    free_set_valid = valid_reg[free_set];
  end

  reg [HEAT_WAY_W-1:0] free_set_way;
  integer phantom_way;

  always @(*) begin
    free_set_way = {HEAT_WAY_W{1'b0}};
    for (phantom_way = HEAT_WAYS - 1; phantom_way >= 0; phantom_way = phantom_way - 1) begin
      if (!free_set_valid[phantom_way]) begin
        free_set_way = phantom_way[HEAT_WAY_W-1:0];
      end
    end
  end

  // Access update. Every way is updated side by side with the tag compare,
  // and the hit way only selects its result, which keeps the compare and the
  // counter arithmetic off one path.
  wire [FIELDS_W-1:0] way_fields[0:HEAT_WAYS-1];
  wire [FIELDS_W-1:0] fresh_fields;

  genvar update_way;
  generate
    for (update_way = 0; update_way < HEAT_WAYS; update_way = update_way + 1) begin : g_update
      zl2_heat_update #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) u_update (
          .fresh(1'b0),
          .tag(s1_tag),
          .requester(s1_cluster_reg),
          .body(row_body[update_way][FIELDS_W-1:0]),
          .fields_next(way_fields[update_way])
      );
    end
  endgenerate

  zl2_heat_update #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_fresh_update (
      .fresh(1'b1),
      .tag(s1_tag),
      .requester(s1_cluster_reg),
      .body({FIELDS_W{1'b0}}),
      .fields_next(fresh_fields)
  );

  reg [FIELDS_W-1:0] hit_fields;
  integer select_way;

  always @(*) begin
    hit_fields = {FIELDS_W{1'b0}};
    for (select_way = 0; select_way < HEAT_WAYS; select_way = select_way + 1) begin
      hit_fields = hit_fields | (way_fields[select_way] & {FIELDS_W{hit_onehot[select_way]}});
    end
  end

  wire [FIELDS_W-1:0] access_fields = (hit && !hit_bad) ? hit_fields : fresh_fields;

  // Pinned frames among the remap set's candidates. A way with a parity
  // error shows no pin, as a bad forward row shows none in the remap unit.
  reg [REMAP_WAYS-1:0] pq_pinned;
  integer candidate;
  integer pin_way;

  always @(*) begin
    for (candidate = 0; candidate < REMAP_WAYS; candidate = candidate + 1) begin
      pq_pinned[candidate] = 1'b0;
      for (pin_way = 0; pin_way < HEAT_WAYS; pin_way = pin_way + 1) begin
        if (set_valid_reg[pin_way] && set_pin_reg[pin_way] && !way_bad[pin_way]
            && row_body[pin_way][TAG_W-1:0] == frame_tag(pq_frames[candidate*CPN_W+:CPN_W])
            && frame_set(pq_frames[candidate*CPN_W+:CPN_W]) == s1_set_reg) begin
          pq_pinned[candidate] = 1'b1;
        end
      end
    end
  end

  // Entries written by a command take the frame's tag
  wire [FIELDS_W-1:0] command_fields = {s1_entry_reg[ENTRY_PIN_BIT-1:ENTRY_TAG_LSB+TAG_W], s1_tag};
  wire [FIELDS_W-1:0] empty_fields = {{(FIELDS_W - TAG_W) {1'b0}}, s1_tag};

  // Decide
  reg write;
  reg [HEAT_WAY_W-1:0] write_way;
  reg [BODY_W-1:0] write_body;
  reg set_way_valid;
  reg clear_way_valid;
  reg [HEAT_WAY_W-1:0] flag_way;
  reg flag_pin;
  reg check;
  reg read_rsp;
  reg [HEAT_ENTRY_W-1:0] read_entry;
  reg choose_rsp;
  reg choose_ok;
  reg [CPN_W-1:0] choose_frame;

  always @(*) begin
    write = 1'b0;
    write_way = alloc_way;
    write_body = {1'b0, access_fields};
    set_way_valid = 1'b0;
    clear_way_valid = 1'b0;
    flag_way = alloc_way;
    flag_pin = 1'b0;
    check = 1'b0;
    touch = 1'b0;
    touch_way = alloc_way;
    read_rsp = 1'b0;
    read_entry = {HEAT_ENTRY_W{1'b0}};
    choose_rsp = 1'b0;
    choose_ok = 1'b0;
    choose_frame = {CPN_W{1'b0}};

    if (s1_valid_reg) begin
      case (s1_op_reg)
        HOP_ACCESS: begin
          if (hit) begin
            write = 1'b1;
            write_way = hit_way;
            flag_way = hit_way;
            flag_pin = hit_pin;
            set_way_valid = 1'b1;
            check = !hit_pin;
          end else if (alloc_ok) begin
            write = 1'b1;
            set_way_valid = 1'b1;
            check = 1'b1;
          end
          touch = write;
          touch_way = write_way;
        end

        HOP_READ: begin
          read_rsp = 1'b1;
          if (hit) begin
            clear_way_valid = 1'b1;
            flag_way = hit_way;
            if (!hit_bad) begin
              read_entry = {^hit_body[FIELDS_W-1:0], hit_pin, hit_body[FIELDS_W-1:0], 1'b1};
            end
          end
        end

        HOP_WRITE: begin
          write_body = {1'b0, command_fields};
          flag_pin   = s1_entry_reg[ENTRY_PIN_BIT];
          if (!s1_entry_reg[ENTRY_VALID_BIT]) begin
            clear_way_valid = hit;
            flag_way = hit_way;
          end else if (hit || alloc_ok) begin
            write = 1'b1;
            write_way = hit ? hit_way : alloc_way;
            flag_way = write_way;
            set_way_valid = 1'b1;
            touch = 1'b1;
            touch_way = write_way;
          end
        end

        HOP_PIN: begin
          write_body = {1'b0, empty_fields};
          flag_pin   = s1_pin_value_reg;
          if (hit) begin
            flag_way = hit_way;
            set_way_valid = 1'b1;
          end else if (s1_pin_value_reg && alloc_ok) begin
            write = 1'b1;
            set_way_valid = 1'b1;
            touch = 1'b1;
          end
        end

        // Read only, answered from pq_pinned
        HOP_PINS: begin
        end

        default: begin
          choose_rsp = 1'b1;
          if (any_free) begin
            choose_ok = 1'b1;
            choose_frame = make_frame(PHANTOM_TAG | {{(TAG_W - HEAT_WAY_W) {1'b0}}, free_set_way},
                                      free_set, bank_id);
          end else if (victim_valid && !way_bad[victim_way]) begin
            choose_ok = 1'b1;
            choose_frame = make_frame(row_body[victim_way][TAG_W-1:0], s1_set_reg, bank_id);
          end
        end
      endcase
    end
  end

  // The row to write back, with one way replaced. A row taken from the write
  // stage gets the parity that stage adds on its way to the RAM.
  reg [ROW_W-1:0] write_row;

  always @(*) begin
    write_row = row;
    if (from_write_reg && w_write_reg) begin
      write_row[w_way_reg*BODY_W+FIELDS_W] = ^w_fields_reg;
    end
    if (write) begin
      write_row[write_way*BODY_W+:BODY_W] = write_body;
    end
  end

  // Flag and load updates
  wire was_valid = set_valid_reg[flag_way];
  integer index;

  always @(*) begin
    set_valid_next = set_valid_reg;
    set_pin_next   = set_pin_reg;
    if (set_way_valid) begin
      set_valid_next[flag_way] = 1'b1;
      set_pin_next[flag_way]   = flag_pin;
    end else if (clear_way_valid) begin
      set_valid_next[flag_way] = 1'b0;
      set_pin_next[flag_way]   = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < HEAT_SETS; index = index + 1) begin
        valid_reg[index] <= {HEAT_WAYS{1'b0}};
        pin_reg[index]   <= {HEAT_WAYS{1'b0}};
        lru_reg[index]   <= {HEAT_LRU_W{1'b0}};
      end
      load_reg <= {LOAD_W{1'b0}};
    end else begin
      if (s1_valid_reg) begin
        valid_reg[s1_set_reg] <= set_valid_next;
        pin_reg[s1_set_reg]   <= set_pin_next;
        lru_reg[s1_set_reg]   <= lru_next;
      end
      if (set_way_valid && !was_valid) begin
        load_reg <= load_reg + 1'b1;
      end else if (clear_way_valid) begin
        load_reg <= load_reg - 1'b1;
      end
    end
  end

  assign load = load_reg;

  // Write stage and the write before it, both forwarded to the decide stage
  reg w_check_reg;
  reg [CLUSTER_W-1:0] w_cluster_reg;
  reg [CPN_W-1:0] w_frame_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
      w_write_reg <= 1'b0;
      w_check_reg <= 1'b0;
    end else begin
      w_valid_reg <= s1_valid_reg;
      w_write_reg <= write;
      w_check_reg <= write && check;
    end
    w_set_reg <= s1_set_reg;
    w_way_reg <= write_way;
    w_row_reg <= write_row;
    w_fields_reg <= write_body[FIELDS_W-1:0];
    w_cluster_reg <= s1_cluster_reg;
    w_frame_reg <= s1_frame_reg;
    p_row_reg <= ram_wdata;
  end

  // Triggers, checked only away from the requester's own banks
  wire [HEAT_COUNT_W-1:0] t1 = cfg_thresh[5:0];
  wire [HEAT_SINCE_W-1:0] t2 = cfg_thresh[15:8];
  wire [HEAT_COUNT_W-1:0] w_max = w_fields_reg[BODY_MAX_LSB+:HEAT_COUNT_W];
  wire [HEAT_COUNT_W-1:0] w_second = w_fields_reg[BODY_SECOND_LSB+:HEAT_COUNT_W];
  wire [CLUSTER_W-1:0] w_max_cluster = w_fields_reg[BODY_MAXCL_LSB+:CLUSTER_W];
  wire [NUM_CLUSTERS-1:0] w_sharers = w_fields_reg[BODY_SHARERS_LSB+:NUM_CLUSTERS];
  wire [HEAT_SINCE_W-1:0] w_since = w_fields_reg[BODY_SINCE_LSB+:HEAT_SINCE_W];
  wire [HEAT_COUNT_W-1:0] w_gap = w_max - w_second;
  wire w_many = (w_sharers & (w_sharers - 1'b1)) != {NUM_CLUSTERS{1'b0}};
  wire w_remote = w_cluster_reg != own_cluster;

  wire sharer_fire = cfg_ctrl[2] && w_many && w_gap < t1 && w_since > t2;
  wire solo_fire = cfg_ctrl[1] && (!w_many || w_gap >= t1) && w_cluster_reg == w_max_cluster;

  reg trig_valid_reg;
  reg trig_shared_reg;
  reg [CPN_W-1:0] trig_frame_reg;
  reg [CLUSTER_W-1:0] trig_cluster_reg;
  reg [NUM_CLUSTERS-1:0] trig_sharers_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      trig_valid_reg <= 1'b0;
    end else begin
      trig_valid_reg <= w_check_reg && w_remote && (sharer_fire || solo_fire);
    end
    trig_shared_reg  <= sharer_fire;
    trig_frame_reg   <= w_frame_reg;
    trig_cluster_reg <= w_cluster_reg;
    trig_sharers_reg <= w_sharers;
  end

  assign trig_valid   = trig_valid_reg;
  assign trig_shared  = trig_shared_reg;
  assign trig_frame   = trig_frame_reg;
  assign trig_cluster = trig_cluster_reg;
  assign trig_sharers = trig_sharers_reg;

  // Answers
  reg fc_rsp_valid_reg;
  reg fc_rsp_ok_reg;
  reg [CPN_W-1:0] fc_rsp_frame_reg;
  reg hx_rd_rsp_valid_reg;
  reg [HEAT_ENTRY_W-1:0] hx_rd_rsp_entry_reg;
  reg pq_rsp_valid_reg;
  reg [REMAP_WAYS-1:0] pq_rsp_pinned_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fc_rsp_valid_reg <= 1'b0;
      hx_rd_rsp_valid_reg <= 1'b0;
      pq_rsp_valid_reg <= 1'b0;
    end else begin
      fc_rsp_valid_reg <= choose_rsp;
      hx_rd_rsp_valid_reg <= read_rsp;
      pq_rsp_valid_reg <= s1_valid_reg && s1_op_reg == HOP_PINS;
    end
    pq_rsp_pinned_reg <= pq_pinned;
    fc_rsp_ok_reg <= choose_ok;
    fc_rsp_frame_reg <= choose_frame;
    hx_rd_rsp_entry_reg <= read_entry;
  end

  assign fc_rsp_valid = fc_rsp_valid_reg;
  assign fc_rsp_ok = fc_rsp_ok_reg;
  assign fc_rsp_frame = fc_rsp_frame_reg;
  assign hx_rd_rsp_valid = hx_rd_rsp_valid_reg;
  assign hx_rd_rsp_entry = hx_rd_rsp_entry_reg;
  assign pq_rsp_valid = pq_rsp_valid_reg;
  assign pq_rsp_pinned = pq_rsp_pinned_reg;

endmodule
