// Remap lookups raised by TLB-fill hints. A hint that misses its core's remap
// cache, and matches no lookup already open, takes a free slot and sends
// REMAP_LOOKUP to the page's OS home. The REMAP_FILL answer is installed in
// the core's cache, unless a map update for the page arrived meanwhile, in
// which case the answer may be stale and is dropped. Hints that find every
// slot busy are dropped.
module zl2_agent_lookup #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter LOOKUP_SLOTS = 4
) (
    clk,
    rst_n,
    hint_valid,
    hint_core,
    hint_page,
    hint_hit,
    pending,
    pending_page,
    pending_core,
    issued,
    fill_valid,
    fill_slot,
    fill_cpn,
    fill_page,
    refuse_valid,
    refuse_slot,
    update_valid,
    update_page,
    install_hold,
    install_pending,
    install_valid,
    install_core,
    install_page,
    install_cpn,
    fill_unexpected
);

  `include "zl2_defs.vh"

  localparam PORTS = 2;
  localparam SLOT_W = $clog2(LOOKUP_SLOTS);

  // Slot states
  localparam LS_W = 2;
  localparam [LS_W-1:0] LS_FREE = 2'd0;
  localparam [LS_W-1:0] LS_ISSUE = 2'd1;
  localparam [LS_W-1:0] LS_SENT = 2'd2;
  localparam [LS_W-1:0] LS_FILLED = 2'd3;

  input clk;
  input rst_n;

  // Accepted hint and its remap cache result
  input hint_valid;
  input hint_core;
  input [PAGE_W-1:0] hint_page;
  input hint_hit;

  // Lookups waiting for the REQ lane
  output [LOOKUP_SLOTS-1:0] pending;
  output [LOOKUP_SLOTS*PAGE_W-1:0] pending_page;
  output [LOOKUP_SLOTS-1:0] pending_core;
  input [LOOKUP_SLOTS-1:0] issued;

  // Answers, one per ejection port
  input [PORTS-1:0] fill_valid;
  input [PORTS*SLOT_W-1:0] fill_slot;
  input [PORTS*CPN_W-1:0] fill_cpn;
  input [PORTS*PAGE_W-1:0] fill_page;
  input [PORTS-1:0] refuse_valid;
  input [PORTS*SLOT_W-1:0] refuse_slot;

  // Map update being applied
  input update_valid;
  input [PAGE_W-1:0] update_page;

  // Install into a remap cache, held while another user has the probe port
  input install_hold;
  output install_pending;
  output install_valid;
  output install_core;
  output [PAGE_W-1:0] install_page;
  output [CPN_W-1:0] install_cpn;

  // Seen by the bound checker
  output [PORTS-1:0] fill_unexpected;


  reg [LS_W-1:0] state_reg[0:LOOKUP_SLOTS-1];
  reg [LS_W-1:0] state_next[0:LOOKUP_SLOTS-1];
  reg [LOOKUP_SLOTS-1:0] stale_reg;
  reg [LOOKUP_SLOTS-1:0] stale_next;
  reg [LOOKUP_SLOTS-1:0] core_reg;
  reg [PAGE_W-1:0] page_reg[0:LOOKUP_SLOTS-1];
  reg [CPN_W-1:0] cpn_reg[0:LOOKUP_SLOTS-1];

  // Hint filter
  reg duplicate;
  reg slot_free;
  reg [SLOT_W-1:0] slot_free_index;

  always @(*) begin : p_hint_filter
    integer slot;

    duplicate = 1'b0;
    slot_free = 1'b0;
    slot_free_index = {SLOT_W{1'b0}};
    for (slot = LOOKUP_SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (state_reg[slot] != LS_FREE && core_reg[slot] == hint_core && page_reg[slot] == hint_page) begin
        duplicate = 1'b1;
      end
      if (state_reg[slot] == LS_FREE) begin
        slot_free = 1'b1;
        slot_free_index = slot[SLOT_W-1:0];
      end
    end
  end

  wire open_lookup = hint_valid && !hint_hit && !duplicate && slot_free;

  // Install one filled slot per cycle, never beside a map update
  reg install_found;
  reg [SLOT_W-1:0] install_slot;

  always @(*) begin : p_install_pick
    integer slot;

    install_found = 1'b0;
    install_slot  = {SLOT_W{1'b0}};
    for (slot = LOOKUP_SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (state_reg[slot] == LS_FILLED && !stale_reg[slot]) begin
        install_found = 1'b1;
        install_slot  = slot[SLOT_W-1:0];
      end
    end
  end

  assign install_pending = install_found;
  assign install_valid = install_found && !install_hold;
  assign install_core = core_reg[install_slot];
  assign install_page = page_reg[install_slot];
  assign install_cpn = cpn_reg[install_slot];

  // Slot states
  reg [ PORTS-1:0] fill_bad;
  reg [SLOT_W-1:0] check_slot;

  always @(*) begin : p_slot_next
    integer port;
    integer slot;

    fill_bad = {PORTS{1'b0}};
    for (slot = 0; slot < LOOKUP_SLOTS; slot = slot + 1) begin
      state_next[slot] = state_reg[slot];
      stale_next[slot] = stale_reg[slot];
      case (state_reg[slot])
        LS_FREE: begin
          if (open_lookup && slot_free_index == slot[SLOT_W-1:0]) begin
            state_next[slot] = LS_ISSUE;
            stale_next[slot] = 1'b0;
          end
        end
        LS_ISSUE: begin
          if (stale_reg[slot]) begin
            state_next[slot] = LS_FREE;
          end else if (issued[slot]) begin
            state_next[slot] = LS_SENT;
          end
        end
        LS_SENT: begin
          for (port = 0; port < PORTS; port = port + 1) begin
            if (fill_valid[port] && fill_slot[port*SLOT_W+:SLOT_W] == slot[SLOT_W-1:0]) begin
              state_next[slot] = LS_FILLED;
            end
            if (refuse_valid[port] && refuse_slot[port*SLOT_W+:SLOT_W] == slot[SLOT_W-1:0]) begin
              state_next[slot] = LS_FREE;
            end
          end
        end
        default: begin
          if (stale_reg[slot] || (install_valid && install_slot == slot[SLOT_W-1:0])) begin
            state_next[slot] = LS_FREE;
          end
        end
      endcase

      // A map update for the page makes any answer still to come stale
      if (update_valid && state_reg[slot] != LS_FREE && page_reg[slot] == update_page) begin
        stale_next[slot] = 1'b1;
      end
    end

    for (port = 0; port < PORTS; port = port + 1) begin
      check_slot = fill_slot[port*SLOT_W+:SLOT_W];
      if (fill_valid[port] && (state_reg[check_slot] != LS_SENT ||
          page_reg[check_slot] != fill_page[port*PAGE_W+:PAGE_W])) begin
        fill_bad[port] = 1'b1;
      end
      check_slot = refuse_slot[port*SLOT_W+:SLOT_W];
      if (refuse_valid[port] && state_reg[check_slot] != LS_SENT) begin
        fill_bad[port] = 1'b1;
      end
    end
  end

  assign fill_unexpected = fill_bad;

  always @(posedge clk) begin : p_slot_state
    integer slot;

    if (!rst_n) begin
      stale_reg <= {LOOKUP_SLOTS{1'b0}};
      for (slot = 0; slot < LOOKUP_SLOTS; slot = slot + 1) begin
        state_reg[slot] <= LS_FREE;
      end
    end else begin
      stale_reg <= stale_next;
      for (slot = 0; slot < LOOKUP_SLOTS; slot = slot + 1) begin
        state_reg[slot] <= state_next[slot];
      end
    end
  end

  always @(posedge clk) begin : p_slot_payload
    integer port;

    if (open_lookup) begin
      core_reg[slot_free_index] <= hint_core;
      page_reg[slot_free_index] <= hint_page;
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      if (fill_valid[port]) begin
        cpn_reg[fill_slot[port*SLOT_W+:SLOT_W]] <= fill_cpn[port*CPN_W+:CPN_W];
      end
    end
  end

  genvar pending_slot;
  generate
    for (
        pending_slot = 0; pending_slot < LOOKUP_SLOTS; pending_slot = pending_slot + 1
    ) begin : g_pending
      assign pending[pending_slot] = state_reg[pending_slot] == LS_ISSUE && !stale_reg[pending_slot];
      assign pending_page[pending_slot*PAGE_W+:PAGE_W] = page_reg[pending_slot];
      assign pending_core[pending_slot] = core_reg[pending_slot];
    end
  endgenerate

endmodule
