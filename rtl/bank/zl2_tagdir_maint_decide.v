// Maintenance decision of tag stage C. A command either finishes here with
// its outcome, leaves its line to the eviction buffer, snoops an owner down
// and runs again from the local slot, or waits in its slot. Whatever waits
// commits nothing, and every output is idle unless valid is set.
module zl2_tagdir_maint_decide #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SET_WORD_W = 736
) (
    valid,
    c_aux_reg,
    c_word,
    line_entry,
    stale,
    lk_rsp_error,
    lock_hit,
    park_ready,
    fwd_push_ready,
    set_bad,
    hit,
    trk_look_match,
    trk_look_index,
    trk_free_valid,
    ev_look_match,
    ev_look_index,
    ev_free_valid,
    maint,
    maint_code,
    maint_found,
    maint_poisoned,
    maint_cause,
    maint_copy,
    maint_drop,
    maint_way_valid,
    maint_way_tag,
    maint_fwd,
    maint_fwd_aux,
    maint_park,
    maint_action,
    maint_wait,
    maint_trk,
    maint_trk_state,
    maint_snoop_mask,
    maint_snoop_down,
    maint_grant,
    maint_entry_write,
    maint_entry,
    maint_victim,
    maint_data_read,
    maint_victim_nodata,
    maint_ev_full
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;
  localparam EV_W = 3;

  // Slot outcomes
  localparam [2:0] A_FREE = 3'd0;
  localparam [2:0] A_READY = 3'd1;
  localparam [2:0] A_WAIT_LINE = 3'd2;
  localparam [2:0] A_WAIT_ANY = 3'd3;
  localparam [2:0] A_WAIT_EVICT = 3'd4;

  // Tracker states written here
  localparam [TRK_STATE_W-1:0] T_FREE = 4'd0;
  localparam [TRK_STATE_W-1:0] T_SNOOP = 4'd2;
  localparam [TRK_STATE_W-1:0] T_MAINT = 4'd10;

  // Maintenance flits carry the operation in aux[1:0], and a probe of a
  // command by set and way marks itself in the bits above
  localparam MAINT_AUX_PROBE = 3;
  localparam MAINT_AUX_WAY_LSB = 4;

  // Maintenance outcomes
  localparam [1:0] MC_DONE = 2'd0;
  localparam [1:0] MC_EVICT = 2'd1;
  localparam [1:0] MC_PROBE = 2'd2;
  localparam [1:0] MC_REPASS = 2'd3;

  // A maintenance request at stage C
  input valid;
  input [CTRL_AUX_W-1:0] c_aux_reg;
  input [SET_WORD_W-1:0] c_word;
  input [TAG_ENTRY_W-1:0] line_entry;
  // Remap answer, lock and queue space
  input stale;
  input lk_rsp_error;
  input lock_hit;
  input park_ready;
  input fwd_push_ready;
  // Tag word, tracker and eviction buffer lookups
  input set_bad;
  input hit;
  input trk_look_match;
  input [TRK_W-1:0] trk_look_index;
  input trk_free_valid;
  input ev_look_match;
  input [EV_W-1:0] ev_look_index;
  input ev_free_valid;
  // Outcome, registered by the pipeline
  output maint;
  output [1:0] maint_code;
  output maint_found;
  output maint_poisoned;
  output [MAINT_CAUSE_W-1:0] maint_cause;
  output maint_copy;
  output maint_drop;
  output maint_way_valid;
  output [TAG_W-1:0] maint_way_tag;
  // Slot action and the pipeline's part of the command
  output maint_fwd;
  output [CTRL_AUX_W-1:0] maint_fwd_aux;
  output maint_park;
  output [2:0] maint_action;
  output [TRK_W-1:0] maint_wait;
  output maint_trk;
  output [TRK_STATE_W-1:0] maint_trk_state;
  output [NUM_CORES-1:0] maint_snoop_mask;
  output maint_snoop_down;
  output [STATE_W-1:0] maint_grant;
  output maint_entry_write;
  output [TAG_ENTRY_W-1:0] maint_entry;
  output maint_victim;
  output maint_data_read;
  output maint_victim_nodata;
  output maint_ev_full;

  // Command fields
  wire [MAINT_OP_W-1:0] maint_op = c_aux_reg[MAINT_OP_W-1:0];
  wire maint_probe = c_aux_reg[MAINT_AUX_PROBE];
  wire [WAY_W-1:0] maint_way = c_aux_reg[MAINT_AUX_WAY_LSB+:WAY_W];

  // A command by set and way whose page a swap took away after the probes
  // follows the line as a command by address
  assign maint_fwd_aux   = {{(CTRL_AUX_W - MAINT_OP_W) {1'b0}}, maint_op};
  assign maint_way_valid = c_word[maint_way*TAG_ENTRY_W+E_VALID];
  assign maint_way_tag   = c_word[maint_way*TAG_ENTRY_W+E_TAG_LSB+:TAG_W];

  // Line entry
  wire [NUM_CORES-1:0] line_sharers = line_entry[E_SHARERS_LSB+:NUM_CORES];
  wire line_owner = line_entry[E_OWNER];
  wire line_dirty = line_entry[E_DIRTY];
  wire line_poison = line_entry[E_POISON];

  reg maint;
  reg [1:0] maint_code;
  reg maint_found;
  reg maint_poisoned;
  reg [MAINT_CAUSE_W-1:0] maint_cause;
  reg maint_copy;
  reg maint_drop;
  reg maint_fwd;
  reg maint_park;
  reg [2:0] maint_action;
  reg [TRK_W-1:0] maint_wait;
  reg maint_trk;
  reg [TRK_STATE_W-1:0] maint_trk_state;
  reg [NUM_CORES-1:0] maint_snoop_mask;
  reg maint_snoop_down;
  reg [STATE_W-1:0] maint_grant;
  reg maint_entry_write;
  reg [TAG_ENTRY_W-1:0] maint_entry;
  reg maint_victim;
  reg maint_data_read;
  reg maint_victim_nodata;
  reg maint_ev_full;

  always @(*) begin
    maint = 1'b0;
    maint_code = MC_DONE;
    maint_found = 1'b0;
    maint_poisoned = 1'b0;
    maint_cause = MAINT_CAUSE_NONE;
    maint_copy = 1'b0;
    maint_drop = 1'b0;
    maint_fwd = 1'b0;
    maint_park = 1'b0;
    maint_action = A_FREE;
    maint_wait = {TRK_W{1'b0}};
    maint_trk = 1'b0;
    maint_trk_state = T_FREE;
    maint_snoop_mask = {NUM_CORES{1'b0}};
    maint_snoop_down = 1'b0;
    maint_grant = STATE_I;
    maint_entry_write = 1'b0;
    maint_entry = line_entry;
    maint_victim = 1'b0;
    maint_data_read = 1'b0;
    maint_victim_nodata = 1'b0;
    maint_ev_full = 1'b0;

    if (valid) begin
      maint = 1'b1;
      if (maint_probe) begin
        maint_code = MC_PROBE;
        maint_cause = set_bad ? MAINT_CAUSE_TAG_PARITY
            : lk_rsp_error ? MAINT_CAUSE_REMAP_PARITY : MAINT_CAUSE_NONE;
      end else if (lk_rsp_error) begin
        maint_cause = MAINT_CAUSE_REMAP_PARITY;
      end else if (stale) begin
        maint = 1'b0;
        if (fwd_push_ready) begin
          maint_fwd = 1'b1;
        end else begin
          maint_action = A_READY;
        end
      end else if (lock_hit) begin
        maint = 1'b0;
        if (park_ready) begin
          maint_park = 1'b1;
        end else begin
          maint_action = A_READY;
        end
      end else if (set_bad) begin
        maint_cause = MAINT_CAUSE_TAG_PARITY;
      end else if (trk_look_match) begin
        maint = 1'b0;
        maint_action = A_WAIT_LINE;
        maint_wait = trk_look_index;
      end else if (ev_look_match) begin
        maint = 1'b0;
        maint_action = A_WAIT_EVICT;
        maint_wait = {{(TRK_W - EV_W) {1'b0}}, ev_look_index};
      end else if (hit) begin
        maint_found = 1'b1;
        maint_poisoned = line_poison;
        if (maint_op == MAINT_CLEAN) begin
          if (line_poison || (!line_owner && !line_dirty)) begin
            maint_code = MC_DONE;
          end else if (!trk_free_valid) begin
            maint = 1'b0;
            maint_action = A_WAIT_ANY;
          end else if (line_owner) begin
            maint_code = MC_REPASS;
            maint_trk = 1'b1;
            maint_trk_state = T_SNOOP;
            maint_snoop_mask = line_sharers;
            maint_snoop_down = 1'b1;
            maint_grant = STATE_S;
            maint_entry_write = 1'b1;
            maint_entry[E_OWNER] = 1'b0;
          end else if (!ev_free_valid) begin
            maint = 1'b0;
            maint_action = A_READY;
            maint_ev_full = 1'b1;
          end else begin
            // The line stays dirty under a tracker entry until its write is
            // acknowledged, so a bad read can still poison it
            maint_code = MC_EVICT;
            maint_copy = 1'b1;
            maint_victim = 1'b1;
            maint_data_read = 1'b1;
            maint_trk = 1'b1;
            maint_trk_state = T_MAINT;
            maint_grant = STATE_I;
          end
        end else if (!ev_free_valid) begin
          maint = 1'b0;
          maint_action = A_READY;
          maint_ev_full = 1'b1;
        end else begin
          // An invalidate needs no data, so it reads none
          maint_code = MC_EVICT;
          maint_drop = maint_op == MAINT_INVALIDATE;
          maint_victim = 1'b1;
          maint_victim_nodata = maint_op == MAINT_INVALIDATE;
          maint_data_read = maint_op != MAINT_INVALIDATE;
          maint_entry_write = 1'b1;
          maint_entry = {TAG_ENTRY_W{1'b0}};
        end
      end
    end
  end

endmodule
