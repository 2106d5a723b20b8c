// Forward and inverse remap tables of one bank.
// Each table is 8-way set associative with one set per row of a 1R1W RAM,
// and an absent entry means identity. Every read goes through one stage that
// compares tags and checks parity, shared in turn by the pipeline lookup, the
// fwd and inv ports and the table-change unit. A parity error quarantines the
// set until rst_n, and every later answer for that set carries the error flag.
module zl2_remap #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    init_done,
    lk_valid,
    lk_page,
    lk_cpn,
    lk_fwd,
    lk_rsp_valid,
    lk_rsp_occupant,
    lk_rsp_no_occupant,
    lk_rsp_stale,
    lk_rsp_fwd_cpn,
    lk_rsp_fwd_pin,
    lk_rsp_error,
    lk_hold,
    fwd_valid,
    fwd_ready,
    fwd_page,
    fwd_rsp_valid,
    fwd_rsp_cpn,
    fwd_rsp_error,
    inv_valid,
    inv_ready,
    inv_cpn,
    inv_rsp_valid,
    inv_rsp_page,
    inv_rsp_no_occupant,
    inv_rsp_error,
    tbl_valid,
    tbl_ready,
    tbl_op,
    tbl_inverse,
    tbl_key,
    tbl_value,
    tbl_pin,
    tbl_rsp_valid,
    tbl_rsp_ok,
    tbl_rsp_victim_key,
    tbl_rsp_victim_value,
    tbl_rsp_pin,
    pq_valid,
    pq_ready,
    pq_frame,
    pq_frames,
    pq_rsp_valid,
    pq_rsp_pinned,
    m_err_valid,
    m_err_cause,
    m_err_addr
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  output init_done;
  input lk_valid;
  input [PAGE_W-1:0] lk_page;
  input [CPN_W-1:0] lk_cpn;
  input lk_fwd;
  output lk_rsp_valid;
  output [PAGE_W-1:0] lk_rsp_occupant;
  output lk_rsp_no_occupant;
  output lk_rsp_stale;
  output [CPN_W-1:0] lk_rsp_fwd_cpn;
  output lk_rsp_fwd_pin;
  output lk_rsp_error;
  output lk_hold;
  input fwd_valid;
  output fwd_ready;
  input [PAGE_W-1:0] fwd_page;
  output fwd_rsp_valid;
  output [CPN_W-1:0] fwd_rsp_cpn;
  output fwd_rsp_error;
  input inv_valid;
  output inv_ready;
  input [CPN_W-1:0] inv_cpn;
  output inv_rsp_valid;
  output [PAGE_W-1:0] inv_rsp_page;
  output inv_rsp_no_occupant;
  output inv_rsp_error;
  input tbl_valid;
  output tbl_ready;
  input [1:0] tbl_op;
  input tbl_inverse;
  input [CPN_W-1:0] tbl_key;
  input [CPN_W-1:0] tbl_value;
  input tbl_pin;
  output tbl_rsp_valid;
  output tbl_rsp_ok;
  output [CPN_W-1:0] tbl_rsp_victim_key;
  output [CPN_W-1:0] tbl_rsp_victim_value;
  output tbl_rsp_pin;
  output pq_valid;
  input pq_ready;
  output [CPN_W-1:0] pq_frame;
  output [REMAP_WAYS*CPN_W-1:0] pq_frames;
  input pq_rsp_valid;
  input [REMAP_WAYS-1:0] pq_rsp_pinned;
  output m_err_valid;
  output [3:0] m_err_cause;
  output [LINE_ADDR_W-1:0] m_err_addr;

  localparam FWD_ROW_W = REMAP_WAYS * FWD_ENTRY_W;
  localparam INV_ROW_W = REMAP_WAYS * INV_ENTRY_W;
  localparam REMAP_WAY_W = 3;
  localparam INDEX_LSB = BANK_W;
  localparam TAG_LSB = BANK_W + REMAP_SET_W;
  localparam RESERVE_ENTRIES = 4;
  localparam RESERVE_W = 2;
  localparam [3:0] CAUSE_REMAP_PARITY = 4'd2;
  localparam integer LAST_SET_I = REMAP_SETS - 1;
  localparam [REMAP_SET_W-1:0] LAST_SET = LAST_SET_I[REMAP_SET_W-1:0];
  localparam [CPN_W-1:0] NO_OCCUPANT = {1'b1, {PAGE_W{1'b0}}};
  localparam integer TBL_WAIT_LIMIT = 8;
  localparam TBL_WAIT_W = 3;
  localparam integer TBL_WAIT_LAST_I = TBL_WAIT_LIMIT - 1;
  localparam [TBL_WAIT_W-1:0] TBL_WAIT_LAST = TBL_WAIT_LAST_I[TBL_WAIT_W-1:0];

  // Entry fields, valid at bit 0 and parity at the top
  localparam FWD_TAG_LSB = 1;
  localparam FWD_CPN_LSB = FWD_TAG_LSB + FWD_TAG_W;
  localparam FWD_PIN_BIT = FWD_CPN_LSB + CPN_W;
  localparam INV_TAG_LSB = 1;
  localparam INV_PAGE_LSB = INV_TAG_LSB + INV_TAG_W;

  // Read sources
  localparam [1:0] SRC_NONE = 2'd0;
  localparam [1:0] SRC_LOOKUP = 2'd1;
  localparam [1:0] SRC_PORT = 2'd2;
  localparam [1:0] SRC_TABLE = 2'd3;

  // Table operations and states
  localparam [1:0] TBL_RESERVE = 2'd0;
  localparam [1:0] TBL_COMMIT = 2'd1;
  localparam [1:0] TBL_RELEASE = 2'd2;
  localparam [1:0] TBL_LOOKUP = 2'd3;

  localparam [2:0] TS_IDLE = 3'd0;
  localparam [2:0] TS_READ = 3'd1;
  localparam [2:0] TS_WAIT = 3'd2;
  localparam [2:0] TS_DECIDE = 3'd3;
  localparam [2:0] TS_WRITE = 3'd4;
  localparam [2:0] TS_RESPOND = 3'd5;

  // Init sweep
  reg init_done_reg;
  reg [REMAP_SET_W-1:0] init_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg  <= 1'b0;
      init_index_reg <= {REMAP_SET_W{1'b0}};
    end else if (!init_done_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_SET) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // Table-change unit registers used by the read arbitration
  reg [2:0] tbl_state_reg;
  reg [1:0] tbl_op_reg;
  reg tbl_inverse_reg;
  reg [CPN_W-1:0] tbl_key_reg;
  reg [CPN_W-1:0] tbl_value_reg;
  reg tbl_pin_reg;

  wire tbl_read_request = tbl_state_reg == TS_READ;

  // A table change that has waited TBL_WAIT_LIMIT cycles for the RAMs holds
  // the tag pipeline's pick and the fwd and inv ports for one cycle, because
  // lookups alone can otherwise keep the read port busy for as long as
  // requests arrive.
  reg tbl_hold_reg;

  // Read arbitration, pipeline lookup first
  wire lookup_uses_fwd = lk_valid && lk_fwd;
  wire lookup_uses_inv = lk_valid;

  // An inverse reservation also reads the forward row of the same index,
  // which holds the pin bits of the frames' own pages. The fwd port waits
  // while it does, so that both reads can go in one cycle. The forward read
  // checks no parity, because the row only steers the victim choice.
  wire tbl_needs_pins = tbl_inverse_reg && tbl_op_reg == TBL_RESERVE;
  wire tbl_pins_wait = tbl_read_request && tbl_needs_pins;

  assign fwd_ready = init_done_reg && !lookup_uses_fwd && !tbl_pins_wait && !tbl_hold_reg;
  assign inv_ready = init_done_reg && !lookup_uses_inv && !tbl_hold_reg;

  wire fwd_port_read = fwd_valid && fwd_ready;
  wire inv_port_read = inv_valid && inv_ready;
  wire tbl_fwd_read = tbl_read_request && !tbl_inverse_reg && !lookup_uses_fwd && !fwd_port_read;
  wire tbl_inv_read = tbl_read_request && tbl_inverse_reg && !lookup_uses_inv && !inv_port_read;
  wire tbl_read_granted = tbl_fwd_read || tbl_inv_read;

  // The lookup is selected last and the other keys are chosen without it,
  // so lk_valid and the lookup key pass one multiplexer on their way to the
  // RAM address, which drives every macro of the table
  wire fwd_port_wants = fwd_valid && init_done_reg && !tbl_pins_wait && !tbl_hold_reg;
  wire inv_port_wants = inv_valid && init_done_reg && !tbl_hold_reg;
  wire [PAGE_W-1:0] fwd_other_key = fwd_port_wants ? fwd_page : tbl_key_reg[PAGE_W-1:0];
  wire [CPN_W-1:0] inv_other_key = inv_port_wants ? inv_cpn : tbl_key_reg;
  wire [REMAP_SET_W-1:0] fwd_read_index = lookup_uses_fwd ? lk_page[INDEX_LSB+:REMAP_SET_W]
      : fwd_other_key[INDEX_LSB+:REMAP_SET_W];
  wire [REMAP_SET_W-1:0] inv_read_index = lookup_uses_inv ? lk_cpn[INDEX_LSB+:REMAP_SET_W]
      : inv_other_key[INDEX_LSB+:REMAP_SET_W];

  // The RAMs may read in a cycle that needs no answer, which keeps the
  // port and table grants off the read enables
  wire fwd_read_enable = lookup_uses_fwd || fwd_port_wants || tbl_read_request;
  wire inv_read_enable = lookup_uses_inv || inv_port_wants || tbl_read_request;
  wire [1:0] fwd_source = lookup_uses_fwd ? SRC_LOOKUP
      : fwd_port_read ? SRC_PORT : tbl_fwd_read ? SRC_TABLE : SRC_NONE;
  wire [1:0] inv_source = lookup_uses_inv ? SRC_LOOKUP
      : inv_port_read ? SRC_PORT : tbl_inv_read ? SRC_TABLE : SRC_NONE;

  // Table RAMs
  wire [FWD_ROW_W-1:0] fwd_row;
  wire [INV_ROW_W-1:0] inv_row;
  reg fwd_write;
  reg inv_write;
  reg [REMAP_SET_W-1:0] write_index;
  reg [FWD_ROW_W-1:0] fwd_write_row;
  reg [INV_ROW_W-1:0] inv_write_row;

  reg [REMAP_SET_W-1:0] tbl_index_reg;
  reg [FWD_ROW_W-1:0] tbl_fwd_row_next;
  reg [INV_ROW_W-1:0] tbl_inv_row_next;
  reg [FWD_ROW_W-1:0] tbl_fwd_row_reg;
  reg [INV_ROW_W-1:0] tbl_inv_row_reg;

  always @(*) begin
    fwd_write = !init_done_reg || (tbl_state_reg == TS_WRITE && !tbl_inverse_reg);
    inv_write = !init_done_reg || (tbl_state_reg == TS_WRITE && tbl_inverse_reg);
    write_index = init_done_reg ? tbl_index_reg : init_index_reg;
    fwd_write_row = init_done_reg ? tbl_fwd_row_reg : {FWD_ROW_W{1'b0}};
    inv_write_row = init_done_reg ? tbl_inv_row_reg : {INV_ROW_W{1'b0}};
  end

  zl2_ram_1r1w #(
      .WIDTH(FWD_ROW_W),
      .DEPTH(REMAP_SETS)
  ) u_fwd_ram (
      .clk  (clk),
      .re   (fwd_read_enable),
      .raddr(fwd_read_index),
      .rdata(fwd_row),
      .we   (fwd_write),
      .waddr(write_index),
      .wdata(fwd_write_row)
  );

  zl2_ram_1r1w #(
      .WIDTH(INV_ROW_W),
      .DEPTH(REMAP_SETS)
  ) u_inv_ram (
      .clk  (clk),
      .re   (inv_read_enable),
      .raddr(inv_read_index),
      .rdata(inv_row),
      .we   (inv_write),
      .waddr(write_index),
      .wdata(inv_write_row)
  );

  // Compare stage registers. The lookup key and the other key are registered
  // apart and chosen again here, so the RAM address net drives the macros
  // alone.
  reg [1:0] fwd_stage_source_reg;
  reg [1:0] inv_stage_source_reg;
  reg [PAGE_W-1:0] fwd_stage_other_reg;
  reg [CPN_W-1:0] inv_stage_other_reg;
  reg [PAGE_W-1:0] lk_stage_page_reg;
  reg [CPN_W-1:0] lk_stage_cpn_reg;
  reg lk_stage_valid_reg;
  reg lk_stage_fwd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_stage_source_reg <= SRC_NONE;
      inv_stage_source_reg <= SRC_NONE;
      lk_stage_valid_reg   <= 1'b0;
    end else begin
      fwd_stage_source_reg <= fwd_source;
      inv_stage_source_reg <= inv_source;
      lk_stage_valid_reg   <= lk_valid;
    end
    fwd_stage_other_reg <= fwd_other_key;
    inv_stage_other_reg <= inv_other_key;
    lk_stage_page_reg <= lk_page;
    lk_stage_cpn_reg <= lk_cpn;
    lk_stage_fwd_reg <= lk_fwd;
  end

  wire [PAGE_W-1:0] fwd_stage_key = fwd_stage_source_reg == SRC_LOOKUP ? lk_stage_page_reg
      : fwd_stage_other_reg;
  wire [CPN_W-1:0] inv_stage_key = inv_stage_source_reg == SRC_LOOKUP ? lk_stage_cpn_reg
      : inv_stage_other_reg;
  wire [REMAP_SET_W-1:0] fwd_stage_index = fwd_stage_key[INDEX_LSB+:REMAP_SET_W];
  wire [REMAP_SET_W-1:0] inv_stage_index = inv_stage_key[INDEX_LSB+:REMAP_SET_W];
  wire [FWD_TAG_W-1:0] fwd_stage_tag = fwd_stage_key[TAG_LSB+:FWD_TAG_W];
  wire [INV_TAG_W-1:0] inv_stage_tag = inv_stage_key[TAG_LSB+:INV_TAG_W];

  // Tag compare and parity
  reg [REMAP_SETS-1:0] fwd_quarantine_reg;
  reg [REMAP_SETS-1:0] inv_quarantine_reg;

  reg [REMAP_WAYS-1:0] fwd_way_valid;
  reg [REMAP_WAYS-1:0] fwd_way_hit;
  reg [REMAP_WAYS-1:0] fwd_way_pin;
  reg [REMAP_WAYS-1:0] fwd_way_bad;
  reg [REMAP_WAYS-1:0] inv_way_valid;
  reg [REMAP_WAYS-1:0] inv_way_hit;
  reg [REMAP_WAYS-1:0] inv_way_bad;
  reg [REMAP_WAYS-1:0] inv_way_own;
  reg [CPN_W-1:0] fwd_hit_cpn;
  reg fwd_hit_pin;
  reg [PAGE_W-1:0] inv_hit_page;
  integer way;

  always @(*) begin
    fwd_hit_cpn  = {CPN_W{1'b0}};
    fwd_hit_pin  = 1'b0;
    inv_hit_page = {PAGE_W{1'b0}};
    for (way = 0; way < REMAP_WAYS; way = way + 1) begin
      fwd_way_valid[way] = fwd_row[way*FWD_ENTRY_W];
      fwd_way_pin[way] = fwd_row[way*FWD_ENTRY_W+FWD_PIN_BIT];
      fwd_way_hit[way] = fwd_way_valid[way]
          && fwd_row[way*FWD_ENTRY_W+FWD_TAG_LSB+:FWD_TAG_W] == fwd_stage_tag;
      fwd_way_bad[way] = ^fwd_row[way*FWD_ENTRY_W+:FWD_ENTRY_W];
      if (fwd_way_hit[way]) begin
        fwd_hit_cpn = fwd_row[way*FWD_ENTRY_W+FWD_CPN_LSB+:CPN_W];
        fwd_hit_pin = fwd_way_pin[way];
      end

      inv_way_valid[way] = inv_row[way*INV_ENTRY_W];
      inv_way_hit[way] = inv_way_valid[way]
          && inv_row[way*INV_ENTRY_W+INV_TAG_LSB+:INV_TAG_W] == inv_stage_tag;
      inv_way_bad[way] = ^inv_row[way*INV_ENTRY_W+:INV_ENTRY_W];
      inv_way_own[way] = inv_row[way*INV_ENTRY_W+INV_PAGE_LSB+:PAGE_W] == inv_stage_key[PAGE_W-1:0];
      if (inv_way_hit[way]) begin
        inv_hit_page = inv_row[way*INV_ENTRY_W+INV_PAGE_LSB+:PAGE_W];
      end
    end
  end

  wire fwd_stage_read = fwd_stage_source_reg != SRC_NONE;
  wire inv_stage_read = inv_stage_source_reg != SRC_NONE;
  wire fwd_parity_error = fwd_stage_read && |fwd_way_bad;
  wire inv_parity_error = inv_stage_read && |inv_way_bad;
  wire fwd_error = fwd_parity_error || fwd_quarantine_reg[fwd_stage_index];
  wire inv_error = inv_parity_error || inv_quarantine_reg[inv_stage_index];
  wire fwd_hit = |fwd_way_hit;
  wire inv_hit = |inv_way_hit;

  // Answers of the compare stage
  wire [CPN_W-1:0] fwd_answer_cpn = fwd_error ? {CPN_W{1'b0}}
      : fwd_hit ? fwd_hit_cpn : {1'b0, fwd_stage_key};
  // An entry naming a non-phantom frame's own page marks the frame empty
  wire inv_phantom = inv_stage_key[CPN_W-1];
  wire inv_empty = !inv_phantom && |(inv_way_hit & inv_way_own);
  wire inv_answer_none = !inv_error && (inv_phantom ? !inv_hit : inv_empty);
  wire [PAGE_W-1:0] inv_answer_page = inv_error ? {PAGE_W{1'b0}}
      : inv_hit ? inv_hit_page : inv_stage_key[PAGE_W-1:0];

  // Quarantine, reset only by rst_n
  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_quarantine_reg <= {REMAP_SETS{1'b0}};
      inv_quarantine_reg <= {REMAP_SETS{1'b0}};
    end else begin
      if (fwd_parity_error) begin
        fwd_quarantine_reg[fwd_stage_index] <= 1'b1;
      end
      if (inv_parity_error) begin
        inv_quarantine_reg[inv_stage_index] <= 1'b1;
      end
    end
  end

  // Pipeline lookup response
  reg lk_rsp_valid_reg;
  reg [PAGE_W-1:0] lk_rsp_occupant_reg;
  reg lk_rsp_no_occupant_reg;
  reg lk_rsp_stale_reg;
  reg [CPN_W-1:0] lk_rsp_fwd_cpn_reg;
  reg lk_rsp_fwd_pin_reg;
  reg lk_rsp_error_reg;

  wire lk_error = inv_error || (lk_stage_fwd_reg && fwd_error);

  always @(posedge clk) begin
    if (!rst_n) begin
      lk_rsp_valid_reg <= 1'b0;
    end else begin
      lk_rsp_valid_reg <= lk_stage_valid_reg;
    end
    lk_rsp_occupant_reg <= inv_answer_page;
    lk_rsp_no_occupant_reg <= inv_answer_none && !lk_error;
    lk_rsp_stale_reg <= lk_error || inv_answer_none || inv_answer_page != lk_stage_page_reg;
    lk_rsp_fwd_cpn_reg <= lk_stage_fwd_reg ? fwd_answer_cpn : {CPN_W{1'b0}};
    lk_rsp_fwd_pin_reg <= lk_stage_fwd_reg && !fwd_error && fwd_hit && fwd_hit_pin;
    lk_rsp_error_reg <= lk_error;
  end

  assign lk_rsp_valid = lk_rsp_valid_reg;
  assign lk_rsp_occupant = lk_rsp_occupant_reg;
  assign lk_rsp_no_occupant = lk_rsp_no_occupant_reg;
  assign lk_rsp_stale = lk_rsp_stale_reg;
  assign lk_rsp_fwd_cpn = lk_rsp_fwd_cpn_reg;
  assign lk_rsp_fwd_pin = lk_rsp_fwd_pin_reg;
  assign lk_rsp_error = lk_rsp_error_reg;

  // fwd and inv port responses
  reg fwd_rsp_valid_reg;
  reg [CPN_W-1:0] fwd_rsp_cpn_reg;
  reg fwd_rsp_error_reg;
  reg inv_rsp_valid_reg;
  reg [PAGE_W-1:0] inv_rsp_page_reg;
  reg inv_rsp_no_occupant_reg;
  reg inv_rsp_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_rsp_valid_reg <= 1'b0;
      inv_rsp_valid_reg <= 1'b0;
    end else begin
      fwd_rsp_valid_reg <= fwd_stage_source_reg == SRC_PORT;
      inv_rsp_valid_reg <= inv_stage_source_reg == SRC_PORT;
    end
    fwd_rsp_cpn_reg <= fwd_answer_cpn;
    fwd_rsp_error_reg <= fwd_error;
    inv_rsp_page_reg <= inv_answer_page;
    inv_rsp_no_occupant_reg <= inv_answer_none;
    inv_rsp_error_reg <= inv_error;
  end

  assign fwd_rsp_valid = fwd_rsp_valid_reg;
  assign fwd_rsp_cpn = fwd_rsp_cpn_reg;
  assign fwd_rsp_error = fwd_rsp_error_reg;
  assign inv_rsp_valid = inv_rsp_valid_reg;
  assign inv_rsp_page = inv_rsp_page_reg;
  assign inv_rsp_no_occupant = inv_rsp_no_occupant_reg;
  assign inv_rsp_error = inv_rsp_error_reg;

  // Parity error events, one out per cycle with the forward table first. An
  // inverse event that finds its slot still held is dropped, which is safe
  // because the first event has already raised the interrupt.
  wire fwd_new_error = fwd_parity_error && !fwd_quarantine_reg[fwd_stage_index];
  wire inv_new_error = inv_parity_error && !inv_quarantine_reg[inv_stage_index];
  wire [PAGE_W-1:0] inv_error_page = inv_stage_source_reg == SRC_LOOKUP ? lk_stage_page_reg
      : inv_stage_key[PAGE_W-1:0];

  reg fwd_event_reg;
  reg inv_event_reg;
  reg [PAGE_W-1:0] fwd_event_page_reg;
  reg [PAGE_W-1:0] inv_event_page_reg;
  reg err_valid_reg;
  reg [PAGE_W-1:0] err_page_reg;

  wire inv_event_held = inv_event_reg && fwd_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_event_reg <= 1'b0;
      inv_event_reg <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      fwd_event_reg <= fwd_new_error;
      inv_event_reg <= inv_event_held || inv_new_error;
      err_valid_reg <= fwd_event_reg || inv_event_reg;
    end
    if (fwd_new_error) begin
      fwd_event_page_reg <= fwd_stage_key;
    end
    if (inv_new_error && !inv_event_held) begin
      inv_event_page_reg <= inv_error_page;
    end
    err_page_reg <= fwd_event_reg ? fwd_event_page_reg : inv_event_page_reg;
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_cause = CAUSE_REMAP_PARITY;
  assign m_err_addr  = {err_page_reg, {LINE_IN_PAGE_W{1'b0}}};

  // Reservations, at most RESERVE_ENTRIES held at once
  reg [RESERVE_ENTRIES-1:0] res_valid_reg;
  reg [RESERVE_ENTRIES-1:0] res_inverse_reg;
  reg [RESERVE_ENTRIES-1:0] res_write_reg;
  reg [RESERVE_ENTRIES-1:0] res_remove_reg;
  reg [RESERVE_ENTRIES-1:0] res_pin_reg;
  reg [CPN_W-1:0] res_key_reg[0:RESERVE_ENTRIES-1];
  reg [CPN_W-1:0] res_value_reg[0:RESERVE_ENTRIES-1];
  reg [REMAP_WAY_W-1:0] res_way_reg[0:RESERVE_ENTRIES-1];

  reg [RESERVE_ENTRIES-1:0] res_match;
  reg [REMAP_WAYS-1:0] set_reserved;
  reg res_found;
  reg [RESERVE_W-1:0] res_found_index;
  reg res_free_found;
  reg [RESERVE_W-1:0] res_free_index;
  integer entry;

  always @(*) begin
    set_reserved = {REMAP_WAYS{1'b0}};
    res_found = 1'b0;
    res_found_index = {RESERVE_W{1'b0}};
    res_free_found = 1'b0;
    res_free_index = {RESERVE_W{1'b0}};
    for (entry = RESERVE_ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      res_match[entry] = res_valid_reg[entry] && res_inverse_reg[entry] == tbl_inverse_reg
          && res_key_reg[entry] == tbl_key_reg;
      if (res_match[entry]) begin
        res_found = 1'b1;
        res_found_index = entry[RESERVE_W-1:0];
      end
      if (!res_valid_reg[entry]) begin
        res_free_found = 1'b1;
        res_free_index = entry[RESERVE_W-1:0];
      end
      if (res_valid_reg[entry] && res_write_reg[entry] && res_inverse_reg[entry] == tbl_inverse_reg
          && res_key_reg[entry][INDEX_LSB+:REMAP_SET_W] == tbl_index_reg) begin
        set_reserved[res_way_reg[entry]] = 1'b1;
      end
    end
  end

  // Reserve decision on the captured row
  reg [REMAP_WAYS-1:0] row_valid;
  reg [REMAP_WAYS-1:0] row_pin;
  reg [REMAP_WAYS-1:0] row_hit;
  reg [REMAP_WAYS-1:0] row_bad;
  reg [INV_TAG_W-1:0] row_tag[0:REMAP_WAYS-1];
  reg [CPN_W-1:0] row_value[0:REMAP_WAYS-1];
  reg [REMAP_WAYS-1:0] row_empty;
  reg [REMAP_WAYS*INV_TAG_W-1:0] row_tags;

  integer row_way;

  always @(*) begin
    for (row_way = 0; row_way < REMAP_WAYS; row_way = row_way + 1) begin
      if (tbl_inverse_reg) begin
        row_valid[row_way] = tbl_inv_row_reg[row_way*INV_ENTRY_W];
        row_pin[row_way] = 1'b0;
        row_tag[row_way] = tbl_inv_row_reg[row_way*INV_ENTRY_W+INV_TAG_LSB+:INV_TAG_W];
        row_value[row_way] = {1'b0, tbl_inv_row_reg[row_way*INV_ENTRY_W+INV_PAGE_LSB+:PAGE_W]};
        row_bad[row_way] = ^tbl_inv_row_reg[row_way*INV_ENTRY_W+:INV_ENTRY_W];
        row_hit[row_way] = row_valid[row_way] && row_tag[row_way] == tbl_key_reg[TAG_LSB+:INV_TAG_W];
        row_empty[row_way] = !row_tag[row_way][INV_TAG_W-1]
            && row_value[row_way][PAGE_W-1:0]
            == {row_tag[row_way][INV_TAG_W-2:0], tbl_index_reg, tbl_key_reg[BANK_W-1:0]};
      end else begin
        row_valid[row_way] = tbl_fwd_row_reg[row_way*FWD_ENTRY_W];
        row_pin[row_way] = tbl_fwd_row_reg[row_way*FWD_ENTRY_W+FWD_PIN_BIT];
        row_tag[row_way] = {
          {(INV_TAG_W - FWD_TAG_W) {1'b0}},
          tbl_fwd_row_reg[row_way*FWD_ENTRY_W+FWD_TAG_LSB+:FWD_TAG_W]
        };
        row_value[row_way] = tbl_fwd_row_reg[row_way*FWD_ENTRY_W+FWD_CPN_LSB+:CPN_W];
        row_bad[row_way] = ^tbl_fwd_row_reg[row_way*FWD_ENTRY_W+:FWD_ENTRY_W];
        row_hit[row_way] = row_valid[row_way]
            && row_tag[row_way][FWD_TAG_W-1:0] == tbl_key_reg[TAG_LSB+:FWD_TAG_W];
        row_empty[row_way] = 1'b0;
      end
      row_tags[row_way*INV_TAG_W+:INV_TAG_W] = row_tag[row_way];
    end
  end

  reg tbl_quarantined_reg;
  reg tbl_pins_quarantined_reg;

  wire [REMAP_WAYS-1:0] row_barred;
  wire pins_known;

  // Victims and free ways are taken lowest way first.
  reg row_hit_found;
  reg [REMAP_WAY_W-1:0] row_hit_way;
  integer pick;
  reg free_found;
  reg [REMAP_WAY_W-1:0] free_way;
  reg victim_found;
  reg [REMAP_WAY_W-1:0] victim_way;

  always @(*) begin
    row_hit_found = 1'b0;
    row_hit_way = {REMAP_WAY_W{1'b0}};
    free_found = 1'b0;
    free_way = {REMAP_WAY_W{1'b0}};
    victim_found = 1'b0;
    victim_way = {REMAP_WAY_W{1'b0}};
    for (pick = REMAP_WAYS - 1; pick >= 0; pick = pick - 1) begin
      if (row_hit[pick]) begin
        row_hit_found = 1'b1;
        row_hit_way   = pick[REMAP_WAY_W-1:0];
      end
      if (!row_valid[pick] && !set_reserved[pick]) begin
        free_found = 1'b1;
        free_way   = pick[REMAP_WAY_W-1:0];
      end
      if (row_valid[pick] && !set_reserved[pick] && !row_pin[pick] && !row_barred[pick]) begin
        victim_found = 1'b1;
        victim_way   = pick[REMAP_WAY_W-1:0];
      end
    end
  end

  // A forward change to the page's own frame removes the entry, unless it
  // pins the page there. An inverse change to no occupant (top value bit
  // set) removes the entry of a phantom frame but gives any other frame the
  // empty entry, which names the frame's own page, so it needs a way like an
  // insertion. An inverse change naming a non-phantom frame's own page
  // removes the entry.
  wire tbl_key_phantom = tbl_key_reg[CPN_W-1];
  wire tbl_value_none = tbl_value_reg[CPN_W-1];
  wire tbl_removal = tbl_inverse_reg
      ? (tbl_key_phantom ? tbl_value_none
         : !tbl_value_none && tbl_value_reg[PAGE_W-1:0] == tbl_key_reg[PAGE_W-1:0])
      : tbl_value_reg == {1'b0, tbl_key_reg[PAGE_W-1:0]} && !tbl_pin_reg;
  wire [CPN_W-1:0] tbl_store_value = tbl_inverse_reg && !tbl_key_phantom && tbl_value_none
      ? {1'b0, tbl_key_reg[PAGE_W-1:0]} : tbl_value_reg;

  wire tbl_row_error = tbl_quarantined_reg || |row_bad;
  // A pinned entry keeps its value unless the change pins too, but its pin
  // bit alone may be cleared
  wire hit_pinned = row_hit_found && row_pin[row_hit_way] && !tbl_pin_reg
      && row_value[row_hit_way] != tbl_value_reg;
  wire hit_reserved = row_hit_found && set_reserved[row_hit_way];

  reg reserve_ok;
  reg reserve_write;
  reg [REMAP_WAY_W-1:0] reserve_way;

  always @(*) begin
    reserve_ok = 1'b0;
    reserve_write = 1'b0;
    reserve_way = row_hit_way;
    if (!tbl_row_error && !res_found && res_free_found) begin
      if (row_hit_found) begin
        reserve_ok = !hit_pinned && !hit_reserved;
        reserve_write = 1'b1;
      end else if (tbl_removal) begin
        reserve_ok = 1'b1;
      end else if (free_found) begin
        reserve_ok = 1'b1;
        reserve_write = 1'b1;
        reserve_way = free_way;
      end
    end
  end

  // A refusal names no victim by returning the key itself.
  wire needs_victim = !tbl_row_error && !res_found && res_free_found && !row_hit_found
      && !tbl_removal && !free_found;
  wire name_victim = needs_victim && victim_found;
  wire [CPN_W-1:0] victim_key = tbl_inverse_reg
      ? {row_tag[victim_way], tbl_index_reg, tbl_key_reg[BANK_W-1:0]}
      : {1'b0, row_tag[victim_way][FWD_TAG_W-1:0], tbl_index_reg, tbl_key_reg[BANK_W-1:0]};

  // The decision waits in TS_DECIDE for the counter table's answer
  wire victim_wanted = tbl_op_reg == TBL_RESERVE && needs_victim;
  wire pins_needed = victim_wanted && !pins_known;

  zl2_remap_pins #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_pins (
      .clk(clk),
      .rst_n(rst_n),
      .inverse(tbl_inverse_reg),
      .key(tbl_key_reg),
      .index(tbl_index_reg),
      .fwd_row(tbl_fwd_row_reg),
      .row_tags(row_tags),
      .fwd_row_quarantined(tbl_pins_quarantined_reg),
      .idle(tbl_state_reg == TS_IDLE),
      .deciding(tbl_state_reg == TS_DECIDE),
      .wanted(victim_wanted),
      .known(pins_known),
      .barred(row_barred),
      .pq_valid(pq_valid),
      .pq_ready(pq_ready),
      .pq_frame(pq_frame),
      .pq_frames(pq_frames),
      .pq_rsp_valid(pq_rsp_valid),
      .pq_rsp_pinned(pq_rsp_pinned)
  );

  // Commit row
  wire [RESERVE_W-1:0] commit_entry = res_found_index;
  wire [REMAP_WAY_W-1:0] commit_way = res_way_reg[commit_entry];
  wire commit_remove = res_remove_reg[commit_entry];
  wire [CPN_W-1:0] commit_value = res_value_reg[commit_entry];
  wire commit_pin = res_pin_reg[commit_entry];

  wire [FWD_ENTRY_W-2:0] fwd_new_body = {
    commit_pin, commit_value, tbl_key_reg[TAG_LSB+:FWD_TAG_W], 1'b1
  };
  wire [INV_ENTRY_W-2:0] inv_new_body = {
    commit_value[PAGE_W-1:0], tbl_key_reg[TAG_LSB+:INV_TAG_W], 1'b1
  };
  wire [FWD_ENTRY_W-1:0] fwd_new_entry = commit_remove ? {FWD_ENTRY_W{1'b0}}
      : {^fwd_new_body, fwd_new_body};
  wire [INV_ENTRY_W-1:0] inv_new_entry = commit_remove ? {INV_ENTRY_W{1'b0}}
      : {^inv_new_body, inv_new_body};

  always @(*) begin
    tbl_fwd_row_next = tbl_fwd_row_reg;
    tbl_inv_row_next = tbl_inv_row_reg;
    if (tbl_state_reg == TS_WAIT) begin
      tbl_fwd_row_next = fwd_row;
      tbl_inv_row_next = inv_row;
    end else if (tbl_state_reg == TS_DECIDE && tbl_op_reg == TBL_COMMIT) begin
      tbl_fwd_row_next[commit_way*FWD_ENTRY_W+:FWD_ENTRY_W] = fwd_new_entry;
      tbl_inv_row_next[commit_way*INV_ENTRY_W+:INV_ENTRY_W] = inv_new_entry;
    end
  end

  // Table-change sequencer. Changes come from the swap engine at a low rate,
  // so one is handled at a time.
  reg tbl_rsp_valid_reg;
  reg tbl_rsp_ok_reg;
  reg [CPN_W-1:0] tbl_rsp_victim_key_reg;
  reg [CPN_W-1:0] tbl_rsp_victim_value_reg;
  reg tbl_rsp_pin_reg;

  // A lookup answers the entry's value, or identity, or no occupant for an
  // empty frame of either kind
  wire [CPN_W-1:0] lookup_value = row_hit_found
      ? (row_empty[row_hit_way] ? NO_OCCUPANT : row_value[row_hit_way])
      : tbl_inverse_reg && tbl_key_phantom ? NO_OCCUPANT
      : {1'b0, tbl_key_reg[PAGE_W-1:0]};

  assign tbl_ready = init_done_reg && tbl_state_reg == TS_IDLE;

  // A commit that writes needs the row, a release or an empty commit does not
  wire commit_writes = tbl_op_reg == TBL_COMMIT && res_found && res_write_reg[res_found_index];
  wire drop_found = (tbl_op_reg == TBL_COMMIT || tbl_op_reg == TBL_RELEASE) && res_found;

  // Table read wait
  wire tbl_needs_read = tbl_read_request
      && (tbl_op_reg == TBL_RESERVE || tbl_op_reg == TBL_LOOKUP || commit_writes);
  wire tbl_read_waits = tbl_needs_read && !tbl_read_granted;
  reg [TBL_WAIT_W-1:0] tbl_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_wait_reg <= {TBL_WAIT_W{1'b0}};
      tbl_hold_reg <= 1'b0;
    end else begin
      tbl_wait_reg <= tbl_read_waits ? tbl_wait_reg + 1'b1 : {TBL_WAIT_W{1'b0}};
      tbl_hold_reg <= tbl_read_waits && (tbl_hold_reg || tbl_wait_reg == TBL_WAIT_LAST);
    end
  end

  assign lk_hold = tbl_hold_reg;


  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_state_reg <= TS_IDLE;
      tbl_rsp_valid_reg <= 1'b0;
      res_valid_reg <= {RESERVE_ENTRIES{1'b0}};
    end else begin
      tbl_rsp_valid_reg <= 1'b0;
      case (tbl_state_reg)
        TS_IDLE: begin
          if (tbl_valid && tbl_ready) begin
            tbl_state_reg <= TS_READ;
          end
        end

        TS_READ: begin
          if (tbl_op_reg == TBL_RESERVE || tbl_op_reg == TBL_LOOKUP || commit_writes) begin
            if (tbl_read_granted) begin
              tbl_state_reg <= TS_WAIT;
            end
          end else begin
            tbl_state_reg  <= TS_RESPOND;
            tbl_rsp_ok_reg <= drop_found;
            if (drop_found) begin
              res_valid_reg[res_found_index] <= 1'b0;
            end
          end
        end

        TS_WAIT: begin
          tbl_state_reg <= TS_DECIDE;
        end

        TS_DECIDE: begin
          if (tbl_op_reg == TBL_LOOKUP) begin
            tbl_state_reg  <= TS_RESPOND;
            tbl_rsp_ok_reg <= !tbl_row_error;
          end else if (tbl_op_reg == TBL_RESERVE) begin
            if (!pins_needed) begin
              tbl_state_reg  <= TS_RESPOND;
              tbl_rsp_ok_reg <= reserve_ok;
            end
            if (reserve_ok) begin
              res_valid_reg[res_free_index] <= 1'b1;
              res_inverse_reg[res_free_index] <= tbl_inverse_reg;
              res_write_reg[res_free_index] <= reserve_write;
              res_remove_reg[res_free_index] <= tbl_removal;
              res_pin_reg[res_free_index] <= tbl_pin_reg;
              res_key_reg[res_free_index] <= tbl_key_reg;
              res_value_reg[res_free_index] <= tbl_store_value;
              res_way_reg[res_free_index] <= reserve_way;
            end
          end else begin
            res_valid_reg[res_found_index] <= 1'b0;
            tbl_rsp_ok_reg <= !tbl_row_error;
            tbl_state_reg <= tbl_row_error ? TS_RESPOND : TS_WRITE;
          end
        end

        TS_WRITE: begin
          tbl_state_reg <= TS_RESPOND;
        end

        TS_RESPOND: begin
          tbl_state_reg <= TS_IDLE;
          tbl_rsp_valid_reg <= 1'b1;
        end

        default: begin
          tbl_state_reg <= TS_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    tbl_fwd_row_reg <= tbl_fwd_row_next;
    tbl_inv_row_reg <= tbl_inv_row_next;
    if (tbl_state_reg == TS_IDLE) begin
      tbl_op_reg <= tbl_op;
      tbl_inverse_reg <= tbl_inverse;
      tbl_key_reg <= tbl_key;
      tbl_value_reg <= tbl_value;
      tbl_pin_reg <= tbl_pin;
      tbl_index_reg <= tbl_key[INDEX_LSB+:REMAP_SET_W];
    end
    if (tbl_state_reg == TS_WAIT) begin
      tbl_quarantined_reg <= tbl_inverse_reg ? inv_error : fwd_error;
      tbl_pins_quarantined_reg <= fwd_quarantine_reg[tbl_index_reg];
    end
    if (tbl_state_reg == TS_DECIDE) begin
      tbl_rsp_victim_key_reg <= name_victim ? victim_key : tbl_key_reg;
      tbl_rsp_victim_value_reg <= tbl_op_reg == TBL_LOOKUP ? lookup_value
          : !name_victim ? {CPN_W{1'b0}}
      : row_empty[victim_way] ? NO_OCCUPANT : row_value[victim_way];
      tbl_rsp_pin_reg <= row_hit_found && row_pin[row_hit_way];
    end else if (tbl_state_reg == TS_READ) begin
      tbl_rsp_victim_key_reg <= tbl_key_reg;
      tbl_rsp_victim_value_reg <= {CPN_W{1'b0}};
      tbl_rsp_pin_reg <= 1'b0;
    end
  end

  assign tbl_rsp_valid = tbl_rsp_valid_reg;
  assign tbl_rsp_ok = tbl_rsp_ok_reg;
  assign tbl_rsp_victim_key = tbl_rsp_victim_key_reg;
  assign tbl_rsp_victim_value = tbl_rsp_victim_value_reg;
  assign tbl_rsp_pin = tbl_rsp_pin_reg;

endmodule
