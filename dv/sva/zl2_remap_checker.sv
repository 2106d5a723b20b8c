// Assertions for zl2_remap
module zl2_remap_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic lk_valid,
    input logic lk_rsp_valid,
    input logic lk_rsp_error,
    input logic lk_rsp_stale,
    input logic lk_rsp_no_occupant,
    input logic lk_hold,
    input logic fwd_valid,
    input logic fwd_ready,
    input logic [PAGE_W-1:0] fwd_page,
    input logic fwd_rsp_valid,
    input logic inv_valid,
    input logic inv_ready,
    input logic [CPN_W-1:0] inv_cpn,
    input logic inv_rsp_valid,
    input logic tbl_valid,
    input logic tbl_ready,
    input logic [1:0] tbl_op,
    input logic tbl_inverse,
    input logic [CPN_W-1:0] tbl_key,
    input logic [CPN_W-1:0] tbl_value,
    input logic tbl_pin,
    input logic tbl_rsp_valid,
    input logic tbl_rsp_ok,
    input logic pq_valid,
    input logic pq_ready,
    input logic pq_rsp_valid,
    input logic [CPN_W-1:0] fwd_rsp_cpn,
    input logic fwd_rsp_error,
    input logic [PAGE_W-1:0] inv_rsp_page,
    input logic inv_rsp_no_occupant,
    input logic inv_rsp_error,
    input logic [3:0] res_valid_reg,
    input logic [3:0] res_inverse_reg,
    input logic [CPN_W-1:0] res_key_reg[0:3]
);

  `include "zl2_defs.vh"

  // Pipeline lookup
  a_lookup_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> init_done);

  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> ##2 lk_rsp_valid);

  a_lookup_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) lk_rsp_valid |-> $past(lk_valid, 2));

  // Waiting table changes. The pipeline leaves out its lookup in a hold
  // cycle, and the ports are refused, so a change is answered within 14
  // cycles unless it asks the counter table for pins first.
  a_hold_keeps_lookups_out :
  assert property (@(posedge clk) disable iff (!rst_n) lk_hold |-> !lk_valid);

  a_hold_refuses_ports :
  assert property (@(posedge clk) disable iff (!rst_n) lk_hold |-> !fwd_ready && !inv_ready);

  a_table_change_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_valid && tbl_ready |-> ##[1:14] tbl_rsp_valid || pq_valid);

  a_answer_after_pins :
  assert property (@(posedge clk) disable iff (!rst_n) pq_rsp_valid |-> ##[1:3] tbl_rsp_valid);

  a_error_is_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_rsp_valid && lk_rsp_error |-> lk_rsp_stale && !lk_rsp_no_occupant);

  a_empty_is_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_rsp_valid && lk_rsp_no_occupant |-> lk_rsp_stale);

  // Requests hold until taken
  a_fwd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid && !fwd_ready |=> fwd_valid && $stable(fwd_page));

  a_inv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid && !inv_ready |=> inv_valid && $stable(inv_cpn));

  a_tbl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_valid && !tbl_ready |=> tbl_valid && $stable(tbl_op) && $stable(tbl_key));

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fwd_ready || inv_ready || tbl_ready) |-> init_done);

  // Port answers
  a_fwd_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid && fwd_ready |-> ##2 fwd_rsp_valid);

  a_inv_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid && inv_ready |-> ##2 inv_rsp_valid);

  // One table change at a time, each answered once
  logic tbl_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_busy <= 1'b0;
    end else if (tbl_valid && tbl_ready) begin
      tbl_busy <= 1'b1;
    end else if (tbl_rsp_valid) begin
      tbl_busy <= 1'b0;
    end
  end

  a_tbl_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid |-> tbl_busy);

  a_tbl_not_ready_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_busy && !tbl_rsp_valid |-> !tbl_ready);

  // Reservations are unique per table and key
  for (genvar i = 0; i < 4; i++) begin : g_res_a
    for (genvar j = i + 1; j < 4; j++) begin : g_res_b
      a_reservation_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(res_valid_reg[i] && res_valid_reg[j] && res_inverse_reg[i] == res_inverse_reg[j]
            && res_key_reg[i] == res_key_reg[j]));
    end
  end

  // A forward lookup through the port answers the last committed change of
  // its page, also proved in dv/formal/zl2_remap_formal.sv. One page is
  // watched at a time, the page of the latest committed forward change, and
  // only lookups taken while no change is under way are checked.
  logic [1:0] change_op_reg;
  logic change_inverse_reg;
  logic [CPN_W-1:0] change_key_reg;
  logic [CPN_W-1:0] change_value_reg;
  logic [3:0] shadow_valid_reg;
  logic [3:0] shadow_inverse_reg;
  logic [CPN_W-1:0] shadow_key_reg[4];
  logic [CPN_W-1:0] shadow_value_reg[4];
  logic watch_valid_reg;
  logic [PAGE_W-1:0] watch_page_reg;
  logic [CPN_W-1:0] watch_value_reg;
  logic [1:0] expect_reg;
  logic [CPN_W-1:0] expect_value_reg[2];
  logic shadow_found;
  logic [1:0] shadow_index;
  logic shadow_free_found;
  logic [1:0] shadow_free;

  always_comb begin
    shadow_found = 1'b0;
    shadow_index = '0;
    shadow_free_found = 1'b0;
    shadow_free = '0;
    for (int entry = 3; entry >= 0; entry--) begin
      if (shadow_valid_reg[entry] && shadow_inverse_reg[entry] == change_inverse_reg
          && shadow_key_reg[entry] == change_key_reg) begin
        shadow_found = 1'b1;
        shadow_index = entry[1:0];
      end
      if (!shadow_valid_reg[entry]) begin
        shadow_free_found = 1'b1;
        shadow_free = entry[1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_reg <= '0;
      watch_valid_reg <= 1'b0;
      expect_reg <= '0;
    end else begin
      if (tbl_rsp_valid && tbl_rsp_ok) begin
        if (change_op_reg == 2'd0 && shadow_free_found) begin
          shadow_valid_reg[shadow_free] <= 1'b1;
          shadow_inverse_reg[shadow_free] <= change_inverse_reg;
          shadow_key_reg[shadow_free] <= change_key_reg;
          shadow_value_reg[shadow_free] <= change_value_reg;
        end
        if ((change_op_reg == 2'd1 || change_op_reg == 2'd2) && shadow_found) begin
          shadow_valid_reg[shadow_index] <= 1'b0;
        end
        if (change_op_reg == 2'd1 && shadow_found && !change_inverse_reg) begin
          watch_valid_reg <= 1'b1;
          watch_page_reg <= change_key_reg[PAGE_W-1:0];
          watch_value_reg <= shadow_value_reg[shadow_index];
        end
      end
      expect_reg <= {
        expect_reg[0],
        fwd_valid && fwd_ready && tbl_ready && !tbl_rsp_valid && watch_valid_reg
            && fwd_page == watch_page_reg
      };
    end
    if (tbl_valid && tbl_ready) begin
      change_op_reg <= tbl_op;
      change_inverse_reg <= tbl_inverse;
      change_key_reg <= tbl_key;
      change_value_reg <= tbl_value;
    end
    expect_value_reg[0] <= watch_value_reg;
    expect_value_reg[1] <= expect_value_reg[0];
  end

  a_fwd_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_rsp_valid && expect_reg[1] && !fwd_rsp_error |-> fwd_rsp_cpn == expect_value_reg[1]);

  // Symmetric mapping within this bank, proved for two banks in
  // dv/formal/zl2_remap_formal.sv. It holds only when every table change
  // belongs to a swap, so a bench that drives swaps sets swaps_only. Port
  // answers taken while no change is reserved or under way are kept until
  // the next table answer, and each answer is compared with the latest one
  // of the other table.
  logic swaps_only = 1'b0;
  wire quiet = tbl_ready && !tbl_rsp_valid && res_valid_reg == 4'd0;
  logic [1:0] fwd_taken_reg;
  logic [1:0] inv_taken_reg;
  logic [PAGE_W-1:0] fwd_key_reg[2];
  logic [CPN_W-1:0] inv_key_reg[2];
  logic fwd_seen_reg;
  logic [PAGE_W-1:0] fwd_seen_page_reg;
  logic [CPN_W-1:0] fwd_seen_cpn_reg;
  logic inv_seen_reg;
  logic [CPN_W-1:0] inv_seen_cpn_reg;
  logic inv_seen_none_reg;
  logic [PAGE_W-1:0] inv_seen_page_reg;

  wire fwd_answer = fwd_rsp_valid && fwd_taken_reg[1] && !fwd_rsp_error;
  wire inv_answer = inv_rsp_valid && inv_taken_reg[1] && !inv_rsp_error;
  wire [PAGE_W-1:0] fwd_answer_page = fwd_key_reg[1];
  wire [CPN_W-1:0] inv_answer_cpn = inv_key_reg[1];

  // Latest answer of the other table, this cycle's first
  wire inv_view = inv_answer || inv_seen_reg;
  wire [CPN_W-1:0] inv_view_cpn = inv_answer ? inv_answer_cpn : inv_seen_cpn_reg;
  wire inv_view_none = inv_answer ? inv_rsp_no_occupant : inv_seen_none_reg;
  wire [PAGE_W-1:0] inv_view_page = inv_answer ? inv_rsp_page : inv_seen_page_reg;
  wire fwd_view = fwd_answer || fwd_seen_reg;
  wire [PAGE_W-1:0] fwd_view_page = fwd_answer ? fwd_answer_page : fwd_seen_page_reg;
  wire [CPN_W-1:0] fwd_view_cpn = fwd_answer ? fwd_rsp_cpn : fwd_seen_cpn_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_taken_reg <= '0;
      inv_taken_reg <= '0;
      fwd_seen_reg <= 1'b0;
      inv_seen_reg <= 1'b0;
    end else begin
      fwd_taken_reg <= {fwd_taken_reg[0], fwd_valid && fwd_ready && quiet};
      inv_taken_reg <= {inv_taken_reg[0], inv_valid && inv_ready && quiet};
      if (fwd_answer) fwd_seen_reg <= 1'b1;
      if (inv_answer) inv_seen_reg <= 1'b1;
      if (tbl_rsp_valid) begin
        fwd_seen_reg <= 1'b0;
        inv_seen_reg <= 1'b0;
      end
    end
    fwd_key_reg[0] <= fwd_page;
    fwd_key_reg[1] <= fwd_key_reg[0];
    inv_key_reg[0] <= inv_cpn;
    inv_key_reg[1] <= inv_key_reg[0];
    if (fwd_answer) begin
      fwd_seen_page_reg <= fwd_answer_page;
      fwd_seen_cpn_reg  <= fwd_rsp_cpn;
    end
    if (inv_answer) begin
      inv_seen_cpn_reg  <= inv_answer_cpn;
      inv_seen_none_reg <= inv_rsp_no_occupant;
      inv_seen_page_reg <= inv_rsp_page;
    end
  end

  a_forward_has_inverse :
  assert property (@(posedge clk) disable iff (!rst_n || !swaps_only)
      (fwd_answer || inv_answer) && fwd_view && inv_view && fwd_view_cpn == inv_view_cpn
      |-> !inv_view_none && inv_view_page == fwd_view_page);

  a_inverse_has_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !swaps_only)
      (fwd_answer || inv_answer) && fwd_view && inv_view && !inv_view_none
      && inv_view_page == fwd_view_page |-> fwd_view_cpn == inv_view_cpn);

  // A commit of held reservations is never refused. Parity errors can refuse
  // one, so this too is checked only where swaps_only is set.
  logic tbl_commit_reg;

  always_ff @(posedge clk) begin
    if (tbl_valid && tbl_ready) tbl_commit_reg <= tbl_op == 2'd1;
  end

  a_commit_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || !swaps_only)
      tbl_rsp_valid && tbl_commit_reg |-> tbl_rsp_ok);

endmodule

bind zl2_remap zl2_remap_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_remap_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .lk_valid(lk_valid),
    .lk_rsp_valid(lk_rsp_valid),
    .lk_rsp_error(lk_rsp_error),
    .lk_rsp_stale(lk_rsp_stale),
    .lk_rsp_no_occupant(lk_rsp_no_occupant),
    .lk_hold(lk_hold),
    .fwd_valid(fwd_valid),
    .fwd_ready(fwd_ready),
    .fwd_page(fwd_page),
    .fwd_rsp_valid(fwd_rsp_valid),
    .inv_valid(inv_valid),
    .inv_ready(inv_ready),
    .inv_cpn(inv_cpn),
    .inv_rsp_valid(inv_rsp_valid),
    .tbl_valid(tbl_valid),
    .tbl_ready(tbl_ready),
    .tbl_op(tbl_op),
    .tbl_inverse(tbl_inverse),
    .tbl_key(tbl_key),
    .tbl_value(tbl_value),
    .tbl_pin(tbl_pin),
    .tbl_rsp_valid(tbl_rsp_valid),
    .tbl_rsp_ok(tbl_rsp_ok),
    .pq_valid(pq_valid),
    .pq_ready(pq_ready),
    .pq_rsp_valid(pq_rsp_valid),
    .fwd_rsp_cpn(fwd_rsp_cpn),
    .fwd_rsp_error(fwd_rsp_error),
    .inv_rsp_page(inv_rsp_page),
    .inv_rsp_no_occupant(inv_rsp_no_occupant),
    .inv_rsp_error(inv_rsp_error),
    .res_valid_reg(res_valid_reg),
    .res_inverse_reg(res_inverse_reg),
    .res_key_reg(res_key_reg)
);
