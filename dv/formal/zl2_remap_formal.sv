// Proof harness of two zl2_remap banks under a model of the swap engine:
// the forward entry of a page and the inverse entry of its frame agree
module zl2_remap_formal #(
    parameter NUM_BANKS = 2,
    parameter BANK_BYTES = 65536,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 16
) (
    input clk,
    input rst_n,
    input swap_start,
    input [1:0] lk_valid,
    input [1:0] lk_fwd,
    input [1:0] lk_page_pick,
    input [1:0] port_busy,
    input check_start,
    input check_inverse,
    input check_pick
);

  `include "zl2_defs.vh"

  // Engine states
  localparam [2:0] EN_IDLE = 3'd0;
  localparam [2:0] EN_RESERVE = 3'd1;
  localparam [2:0] EN_RESERVE_WAIT = 3'd2;
  localparam [2:0] EN_COMMIT = 3'd3;
  localparam [2:0] EN_COMMIT_WAIT = 3'd4;
  localparam [2:0] EN_RELEASE = 3'd5;
  localparam [2:0] EN_RELEASE_WAIT = 3'd6;

  localparam [1:0] TBL_RESERVE = 2'd0;
  localparam [1:0] TBL_COMMIT = 2'd1;
  localparam [1:0] TBL_RELEASE = 2'd2;

  // Checker states
  localparam [2:0] CK_IDLE = 3'd0;
  localparam [2:0] CK_FIRST = 3'd1;
  localparam [2:0] CK_FIRST_WAIT = 3'd2;
  localparam [2:0] CK_SECOND = 3'd3;
  localparam [2:0] CK_SECOND_WAIT = 3'd4;

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Pages 0 and 1 live in frames 0 and 1, whose home banks are 0 and 1. The
  // engine model keeps which page sits in frame 0 of the current map.
  reg swapped_reg;
  reg [2:0] engine_state_reg;
  reg [1:0] step_reg;
  reg [3:0] reserved_reg;

  // Step s changes, in bank s[0], the forward entry (s[1] = 0) of page s[0]
  // or the inverse entry (s[1] = 1) of frame s[0]
  wire step_inverse = step_reg[1];
  wire new_swapped = !swapped_reg;
  wire [CPN_W-1:0] step_key = {{(CPN_W - 1) {1'b0}}, step_reg[0]};
  wire [CPN_W-1:0] step_value = {{(CPN_W - 1) {1'b0}}, step_reg[0] ^ new_swapped};

  reg [1:0] tbl_valid;
  reg [1:0] tbl_op;
  wire [1:0] tbl_ready;
  wire [1:0] tbl_rsp_valid;
  wire [1:0] tbl_rsp_ok;

  always @(*) begin
    tbl_valid = 2'b00;
    tbl_op = TBL_RESERVE;
    if (engine_state_reg == EN_RESERVE) begin
      tbl_valid[step_reg[0]] = 1'b1;
      tbl_op = TBL_RESERVE;
    end else if (engine_state_reg == EN_COMMIT) begin
      tbl_valid[step_reg[0]] = 1'b1;
      tbl_op = TBL_COMMIT;
    end else if (engine_state_reg == EN_RELEASE && reserved_reg[step_reg]) begin
      tbl_valid[step_reg[0]] = 1'b1;
      tbl_op = TBL_RELEASE;
    end
  end

  wire step_taken = tbl_valid[step_reg[0]] && tbl_ready[step_reg[0]];
  wire step_answer = tbl_rsp_valid[step_reg[0]];
  wire step_ok = tbl_rsp_ok[step_reg[0]];

  // Checker port requests, used by the engine to stay out of a check
  reg [2:0] check_state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_state_reg <= EN_IDLE;
      swapped_reg <= 1'b0;
      step_reg <= 2'd0;
      reserved_reg <= 4'd0;
    end else begin
      case (engine_state_reg)
        EN_IDLE: begin
          if (swap_start && check_state_reg == CK_IDLE) begin
            engine_state_reg <= EN_RESERVE;
            step_reg <= 2'd0;
            reserved_reg <= 4'd0;
          end
        end
        EN_RESERVE: begin
          if (step_taken) engine_state_reg <= EN_RESERVE_WAIT;
        end
        EN_RESERVE_WAIT: begin
          if (step_answer) begin
            reserved_reg[step_reg] <= step_ok;
            if (!step_ok) begin
              engine_state_reg <= EN_RELEASE;
              step_reg <= 2'd0;
            end else if (step_reg == 2'd3) begin
              engine_state_reg <= EN_COMMIT;
              step_reg <= 2'd0;
            end else begin
              engine_state_reg <= EN_RESERVE;
              step_reg <= step_reg + 2'd1;
            end
          end
        end
        EN_COMMIT: begin
          if (step_taken) engine_state_reg <= EN_COMMIT_WAIT;
        end
        EN_COMMIT_WAIT: begin
          if (step_answer) begin
            if (step_reg == 2'd3) begin
              engine_state_reg <= EN_IDLE;
              swapped_reg <= new_swapped;
            end else begin
              engine_state_reg <= EN_COMMIT;
              step_reg <= step_reg + 2'd1;
            end
          end
        end
        EN_RELEASE: begin
          if (step_taken) begin
            engine_state_reg <= EN_RELEASE_WAIT;
          end else if (!reserved_reg[step_reg]) begin
            if (step_reg == 2'd3) engine_state_reg <= EN_IDLE;
            else step_reg <= step_reg + 2'd1;
          end
        end
        EN_RELEASE_WAIT: begin
          if (step_answer) begin
            if (step_reg == 2'd3) engine_state_reg <= EN_IDLE;
            else begin
              engine_state_reg <= EN_RELEASE;
              step_reg <= step_reg + 2'd1;
            end
          end
        end
        default: engine_state_reg <= EN_IDLE;
      endcase
    end
  end

  // Checker: reads one table through its port, then the other table in the
  // home bank of the answer, while the engine is idle
  reg check_inverse_reg;
  reg [CPN_W-1:0] check_key_reg;
  reg [PAGE_W-1:0] check_page_reg;
  reg [CPN_W-1:0] check_frame_reg;
  reg check_mismatch_reg;
  reg model_mismatch_reg;

  wire [1:0] fwd_ready;
  wire [1:0] inv_ready;
  wire [1:0] fwd_rsp_valid;
  wire [1:0] inv_rsp_valid;
  wire [CPN_W-1:0] fwd_rsp_cpn[0:1];
  wire [1:0] fwd_rsp_error;
  wire [PAGE_W-1:0] inv_rsp_page[0:1];
  wire [1:0] inv_rsp_no_occupant;
  wire [1:0] inv_rsp_error;

  wire check_bank = check_key_reg[0];
  wire check_fwd_request = (check_state_reg == CK_FIRST && !check_inverse_reg)
      || (check_state_reg == CK_SECOND && check_inverse_reg);
  wire check_inv_request = (check_state_reg == CK_FIRST && check_inverse_reg)
      || (check_state_reg == CK_SECOND && !check_inverse_reg);
  wire check_taken = check_fwd_request ? fwd_ready[check_bank] : inv_ready[check_bank];
  // Other users of the ports read only while no check runs, and a check
  // starts only once their answers are in, so every answer during a check is
  // the check's own whatever the port latency
  reg [1:0] other_fwd_pending_reg;
  reg [1:0] other_inv_pending_reg;
  wire others_quiet = other_fwd_pending_reg == 2'd0 && other_inv_pending_reg == 2'd0
      && port_busy == 2'b00;
  wire check_fwd_answer = fwd_rsp_valid[check_bank];
  wire check_inv_answer = inv_rsp_valid[check_bank];

  reg [1:0] fwd_valid;
  reg [1:0] inv_valid;

  always @(*) begin
    fwd_valid = 2'b00;
    inv_valid = 2'b00;
    if (check_fwd_request) fwd_valid[check_bank] = 1'b1;
    if (check_inv_request) inv_valid[check_bank] = 1'b1;
    // Other port users, forward reads in bank 0 and inverse reads in bank 1
    if (port_busy[0] && check_state_reg == CK_IDLE) fwd_valid[0] = 1'b1;
    if (port_busy[1] && check_state_reg == CK_IDLE) inv_valid[1] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      other_fwd_pending_reg <= 2'd0;
      other_inv_pending_reg <= 2'd0;
    end else begin
      other_fwd_pending_reg <= other_fwd_pending_reg
          + (check_state_reg == CK_IDLE && fwd_valid[0] && fwd_ready[0])
          - (fwd_rsp_valid[0] && other_fwd_pending_reg != 2'd0);
      other_inv_pending_reg <= other_inv_pending_reg
          + (check_state_reg == CK_IDLE && inv_valid[1] && inv_ready[1])
          - (inv_rsp_valid[1] && other_inv_pending_reg != 2'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_state_reg <= CK_IDLE;
      check_mismatch_reg <= 1'b0;
      model_mismatch_reg <= 1'b0;
    end else begin
      check_mismatch_reg <= 1'b0;
      model_mismatch_reg <= 1'b0;
      case (check_state_reg)
        CK_IDLE: begin
          if (check_start && engine_state_reg == EN_IDLE && !swap_start && others_quiet) begin
            check_state_reg <= CK_FIRST;
            check_inverse_reg <= check_inverse;
            check_key_reg <= {{(CPN_W - 1) {1'b0}}, check_pick};
          end
        end
        CK_FIRST: begin
          if (check_taken) check_state_reg <= CK_FIRST_WAIT;
        end
        CK_FIRST_WAIT: begin
          if (!check_inverse_reg && check_fwd_answer) begin
            // Page P maps to frame Q, so Q's inverse entry must name P
            model_mismatch_reg <= !fwd_rsp_error[check_bank] && fwd_rsp_cpn[check_bank]
                != {{(CPN_W - 1) {1'b0}}, check_key_reg[0] ^ swapped_reg};
            check_page_reg <= check_key_reg[PAGE_W-1:0];
            check_frame_reg <= fwd_rsp_cpn[check_bank];
            check_key_reg <= fwd_rsp_cpn[check_bank];
            check_state_reg <= CK_SECOND;
            if (fwd_rsp_error[check_bank]) check_state_reg <= CK_IDLE;
          end
          if (check_inverse_reg && check_inv_answer) begin
            // Frame Q holds page P, so P's forward entry must name Q
            check_page_reg  <= inv_rsp_page[check_bank];
            check_frame_reg <= check_key_reg;
            check_key_reg   <= {1'b0, inv_rsp_page[check_bank]};
            check_state_reg <= CK_SECOND;
            if (inv_rsp_error[check_bank] || inv_rsp_no_occupant[check_bank]) begin
              check_state_reg <= CK_IDLE;
            end
          end
        end
        CK_SECOND: begin
          if (check_taken) check_state_reg <= CK_SECOND_WAIT;
        end
        CK_SECOND_WAIT: begin
          if (check_inverse_reg && check_fwd_answer) begin
            check_state_reg <= CK_IDLE;
            check_mismatch_reg <= fwd_rsp_error[check_bank]
                || fwd_rsp_cpn[check_bank] != check_frame_reg;
          end
          if (!check_inverse_reg && check_inv_answer) begin
            check_state_reg <= CK_IDLE;
            check_mismatch_reg <= inv_rsp_error[check_bank] || inv_rsp_no_occupant[check_bank]
                || inv_rsp_page[check_bank] != check_page_reg;
          end
        end
        default: check_state_reg <= CK_IDLE;
      endcase
    end
  end

  // The two banks
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      zl2_remap #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES),
          .BANK_ID(bank)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .init_done(),
          .lk_valid(lk_valid[bank]),
          .lk_page({{(PAGE_W - 1) {1'b0}}, lk_page_pick[bank]}),
          .lk_cpn({{(CPN_W - 1) {1'b0}}, lk_page_pick[bank]}),
          .lk_fwd(lk_fwd[bank]),
          .lk_rsp_valid(),
          .lk_rsp_occupant(),
          .lk_rsp_no_occupant(),
          .lk_rsp_stale(),
          .lk_rsp_fwd_cpn(),
          .lk_rsp_fwd_pin(),
          .lk_rsp_error(),
          .fwd_valid(fwd_valid[bank]),
          .fwd_ready(fwd_ready[bank]),
          .fwd_page(check_key_reg[PAGE_W-1:0]),
          .fwd_rsp_valid(fwd_rsp_valid[bank]),
          .fwd_rsp_cpn(fwd_rsp_cpn[bank]),
          .fwd_rsp_error(fwd_rsp_error[bank]),
          .inv_valid(inv_valid[bank]),
          .inv_ready(inv_ready[bank]),
          .inv_cpn(check_key_reg),
          .inv_rsp_valid(inv_rsp_valid[bank]),
          .inv_rsp_page(inv_rsp_page[bank]),
          .inv_rsp_no_occupant(inv_rsp_no_occupant[bank]),
          .inv_rsp_error(inv_rsp_error[bank]),
          .tbl_valid(tbl_valid[bank]),
          .tbl_ready(tbl_ready[bank]),
          .tbl_op(tbl_op),
          .tbl_inverse(step_inverse),
          .tbl_key(step_key),
          .tbl_value(step_value),
          .tbl_pin(1'b0),
          .tbl_rsp_valid(tbl_rsp_valid[bank]),
          .tbl_rsp_ok(tbl_rsp_ok[bank]),
          .tbl_rsp_victim_key(),
          .tbl_rsp_victim_value(),
          .tbl_rsp_pin(),
          .m_err_valid(),
          .m_err_cause(),
          .m_err_addr()
      );
    end
  endgenerate

  // Reachability: a check of either kind ends after the first swap and after
  // the swap back
  reg [1:0] swaps_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      swaps_reg <= 2'd0;
    end else if (engine_state_reg == EN_COMMIT_WAIT && step_answer && step_reg == 2'd3
                 && swaps_reg != 2'd3) begin
      swaps_reg <= swaps_reg + 2'd1;
    end
  end

  wire check_ends = check_state_reg == CK_SECOND_WAIT
      && (check_inverse_reg ? check_fwd_answer : check_inv_answer);

  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      check_after_swap : cover (check_ends && swaps_reg == 2'd1 && !check_inverse_reg);
      inverse_check_after_swap : cover (check_ends && swaps_reg == 2'd1 && check_inverse_reg);
      check_after_swap_back : cover (check_ends && swaps_reg == 2'd2);
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      map_symmetric : assert (!check_mismatch_reg);
      fwd_after_commit : assert (!model_mismatch_reg);
      commit_accepted : assert (!(engine_state_reg == EN_COMMIT_WAIT && step_answer && !step_ok));
    end
  end

endmodule
