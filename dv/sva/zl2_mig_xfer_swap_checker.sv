// Lines of a swap between the two line movers of the xfer unit bench
module zl2_mig_xfer_swap_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter BANK_A = 0,
    parameter BANK_B = 1,
    parameter SWAP_BOUND = 4000
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] xf_cmd_valid,
    input logic [1:0] xf_cmd_ready,
    input logic [2*XF_OP_W-1:0] xf_cmd_op,
    input logic [2*CPN_W-1:0] xf_cmd_frame,
    input logic [2*CPN_W-1:0] xf_cmd_partner_frame,
    input logic [2*EP_W-1:0] xf_cmd_partner_ep,
    input logic [2*PAGE_W-1:0] xf_cmd_page_out,
    input logic [2*PAGE_W-1:0] xf_cmd_page_in,
    input logic [3:0] xf_cmd_empty,
    input logic [1:0] xf_done_valid,
    input logic [1:0] eop_valid,
    input logic [1:0] eop_ready,
    input logic [2*EOP_KIND_W-1:0] eop_kind,
    input logic [2*EOP_ID_W-1:0] eop_id,
    input logic [2*SET_W-1:0] eop_set,
    input logic [2*CPN_W-1:0] eop_cpn,
    input logic [2*LINE_ADDR_W-1:0] eop_addr,
    input logic [2*LINE_ADDR_W-1:0] eop_install_addr,
    input logic [1:0] eop_line_valid,
    input logic [1:0] eop_rsp_valid,
    input logic [2*EOP_KIND_W-1:0] eop_rsp_kind,
    input logic [2*EOP_ID_W-1:0] eop_rsp_id,
    input logic [1:0] eop_rsp_retry,
    input logic [1:0] eop_rsp_present,
    input logic [1:0] eop2_valid,
    input logic [1:0] eop2_ready,
    input logic [2*EOP_ID_W-1:0] eop2_id,
    input logic [2*SET_W-1:0] eop2_set,
    input logic [2*CPN_W-1:0] eop2_cpn,
    input logic [2*LINE_ADDR_W-1:0] eop2_addr,
    input logic [1:0] eop2_line_valid,
    input logic [1:0] eop2_rsp_valid,
    input logic [2*EOP_ID_W-1:0] eop2_rsp_id,
    input logic [1:0] eop2_rsp_retry
);

  `include "zl2_defs.vh"

  localparam LPP = LINES_PER_PAGE;
  localparam INDEX_W = LINE_IN_PAGE_W;
  localparam LINES = 2 * LPP;
  localparam KEY_W = INDEX_W + 1;

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Set of a line of a frame, as the mover computes it
  function automatic [SET_W-1:0] frame_set;
    input [CPN_W-1:0] frame;
    input [INDEX_W-1:0] index;
    reg [CPN_W-BANK_W+INDEX_W-1:0] wide;
    begin
      wide = {frame[CPN_W-1:BANK_W], index};
      frame_set = wide[SET_W-1:0];
    end
  endfunction

  // The swap's two pages, as mover a names them. A line is numbered
  // {page, index}, with page 1 for the page that arrives at a.
  logic [PAGE_W-1:0] page_out_q;
  logic [PAGE_W-1:0] page_in_q;
  logic [CPN_W-1:0] frame_q[0:1][0:1];
  logic [1:0] local_q;
  logic [1:0] empty_q[0:1];
  logic [XF_OP_W-1:0] op_q[0:1];
  logic [1:0] scan_take;
  logic [EP_W-1:0] own_ep[0:1];

  assign own_ep[0] = bank_ep(BANK_A[STOP_W-1:0]);
  assign own_ep[1] = bank_ep(BANK_B[STOP_W-1:0]);

  function automatic logic page_known(input logic [PAGE_W-1:0] page, input logic [PAGE_W-1:0] out,
                                      input logic [PAGE_W-1:0] in);
    page_known = page == out || page == in;
  endfunction

  // Ghost state of the lines: taken out of a frame and not yet installed or
  // evicted, installed or evicted, and per mover, side and index whether the
  // own line has been taken out in this swap
  logic [LINES-1:0] flight_q;
  logic [LINES-1:0] moved_q;
  logic [LPP-1:0] taken_q[0:1][0:1];

  // Lines carried by window operations and the own line of an exchange, by
  // window slot
  logic [SWAP_WINDOW-1:0] carry_valid_q[0:1];
  logic [KEY_W-1:0] carry_key_q[0:1][0:SWAP_WINDOW-1];
  logic [SWAP_WINDOW-1:0] own_valid_q[0:1];
  logic [KEY_W-1:0] own_key_q[0:1][0:SWAP_WINDOW-1];

  // Events of this cycle
  logic [1:0] take;
  logic [1:0] answer;
  logic [1:0] window_take;
  logic [1:0] carried_take;
  logic [KEY_W-1:0] take_key[0:1];
  logic [1:0] take_key_valid;
  logic [1:0] own_take_valid;
  logic [KEY_W-1:0] own_take_key[0:1];
  logic [1:0] out_answer;
  logic [KEY_W-1:0] out_key[0:1];
  logic [1:0] out_key_valid;
  logic [1:0] out_side;
  logic [INDEX_W-1:0] out_index[0:1];
  logic [1:0] in_answer;
  logic [KEY_W-1:0] in_key[0:1];
  logic [1:0] install_take;
  logic [1:0] install_side;
  logic [1:0] unlock_done;
  logic [1:0] stream_done;
  logic [1:0] wrong_set;
  logic [1:0] foreign_frame;
  // The second port carries installs only, answered on the second channel
  logic [1:0] take2;
  logic [1:0] carried_take2;
  logic [KEY_W-1:0] take2_key[0:1];
  logic [1:0] take2_key_valid;
  logic [1:0] install2_side;
  logic [1:0] in_answer2;
  logic [KEY_W-1:0] in_key2[0:1];
  logic [1:0] wrong_set2;
  logic [1:0] foreign_frame2;
  logic [1:0] window_clash;

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      logic [EOP_KIND_W-1:0] kind;
      logic [EOP_KIND_W-1:0] rsp_kind;
      logic [EOP_ID_W-1:0] rsp_id;
      logic [LINE_ADDR_W-1:0] carry_addr;
      logic [PAGE_W-1:0] side_page;
      logic [SWAP_SEQ_W-1:0] slot;

      kind = eop_kind[m*EOP_KIND_W+:EOP_KIND_W];
      rsp_kind = eop_rsp_kind[m*EOP_KIND_W+:EOP_KIND_W];
      rsp_id = eop_rsp_id[m*EOP_ID_W+:EOP_ID_W];
      slot = rsp_id[SWAP_SEQ_W-1:0];
      take[m] = eop_valid[m] && eop_ready[m];
      answer[m] = eop_rsp_valid[m] && !eop_rsp_retry[m];
      scan_take[m] = xf_cmd_valid[m] && xf_cmd_ready[m]
          && xf_cmd_op[m*XF_OP_W+:XF_OP_W] == XF_SCAN;

      // A line that a window operation carries
      carry_addr = kind == EOP_EXCHANGE ? eop_install_addr[m*LINE_ADDR_W+:LINE_ADDR_W]
          : eop_addr[m*LINE_ADDR_W+:LINE_ADDR_W];
      window_take[m] = take[m] && (kind == EOP_INSTALL || kind == EOP_EVICT
          || kind == EOP_EXCHANGE || kind == EOP_QUARANTINE);
      carried_take[m] = window_take[m] && eop_line_valid[m] && kind != EOP_QUARANTINE;
      take_key_valid[m] = page_known(carry_addr[INDEX_W+:PAGE_W], page_out_q, page_in_q);
      take_key[m] = {carry_addr[INDEX_W+:PAGE_W] == page_in_q, carry_addr[INDEX_W-1:0]};
      own_take_valid[m] = take[m] && kind == EOP_EXCHANGE;
      own_take_key[m] = {eop_addr[m*LINE_ADDR_W+INDEX_W+:PAGE_W] == page_in_q,
                         eop_addr[m*LINE_ADDR_W+:INDEX_W]};

      // Install into the set of the line's own index, of one of the mover's
      // frames
      install_take[m] = take[m] && kind == EOP_INSTALL && eop_line_valid[m];
      install_side[m] = local_q[m]
          && eop_cpn[m*CPN_W+:CPN_W] == frame_q[m][1];
      wrong_set[m] = carried_take[m]
          && eop_set[m*SET_W+:SET_W] != frame_set(eop_cpn[m*CPN_W+:CPN_W], carry_addr[INDEX_W-1:0]);
      foreign_frame[m] = eop_valid[m]
          && (kind == EOP_SCAN || kind == EOP_RESERVE || kind == EOP_EXTRACT
              || kind == EOP_INSTALL || kind == EOP_EVICT || kind == EOP_EXCHANGE
              || kind == EOP_QUARANTINE)
          && eop_cpn[m*CPN_W+:CPN_W] != frame_q[m][0]
          && !(local_q[m] && eop_cpn[m*CPN_W+:CPN_W] == frame_q[m][1]);

      // A line taken out of a frame by an extraction or an exchange
      out_answer[m] = answer[m] && (rsp_kind == EOP_EXTRACT || rsp_kind == EOP_EXCHANGE);
      out_side[m] = rsp_kind == EOP_EXTRACT && rsp_id[INDEX_W];
      out_index[m] = rsp_kind == EOP_EXTRACT ? rsp_id[INDEX_W-1:0]
          : own_key_q[m][slot][INDEX_W-1:0];
      side_page = m == 0 ? (out_side[m] ? page_in_q : page_out_q)
          : (out_side[m] ? page_out_q : page_in_q);
      out_key[m] = {side_page == page_in_q, out_index[m]};
      out_key_valid[m] = out_answer[m] && eop_rsp_present[m]
          && (rsp_kind == EOP_EXTRACT || own_valid_q[m][slot]);

      // A carried line installed or evicted
      in_answer[m] = answer[m] && (rsp_kind == EOP_INSTALL || rsp_kind == EOP_EVICT
          || rsp_kind == EOP_EXCHANGE) && carry_valid_q[m][slot];
      in_key[m] = carry_key_q[m][slot];

      take2[m] = eop2_valid[m] && eop2_ready[m];
      carried_take2[m] = take2[m] && eop2_line_valid[m];
      take2_key_valid[m] = page_known(eop2_addr[m*LINE_ADDR_W+INDEX_W+:PAGE_W], page_out_q,
                                      page_in_q);
      take2_key[m] = {eop2_addr[m*LINE_ADDR_W+INDEX_W+:PAGE_W] == page_in_q,
                      eop2_addr[m*LINE_ADDR_W+:INDEX_W]};
      install2_side[m] = local_q[m] && eop2_cpn[m*CPN_W+:CPN_W] == frame_q[m][1];
      wrong_set2[m] = carried_take2[m] && eop2_set[m*SET_W+:SET_W]
          != frame_set(eop2_cpn[m*CPN_W+:CPN_W], eop2_addr[m*LINE_ADDR_W+:INDEX_W]);
      foreign_frame2[m] = eop2_valid[m] && eop2_cpn[m*CPN_W+:CPN_W] != frame_q[m][0]
          && !(local_q[m] && eop2_cpn[m*CPN_W+:CPN_W] == frame_q[m][1]);
      in_answer2[m] = eop2_rsp_valid[m] && !eop2_rsp_retry[m]
          && carry_valid_q[m][eop2_rsp_id[m*EOP_ID_W+:SWAP_SEQ_W]];
      in_key2[m] = carry_key_q[m][eop2_rsp_id[m*EOP_ID_W+:SWAP_SEQ_W]];
      // The two ports never take one window slot in a cycle
      window_clash[m] = take2[m] && window_take[m]
          && eop_id[m*EOP_ID_W+:SWAP_SEQ_W] == eop2_id[m*EOP_ID_W+:SWAP_SEQ_W];

      unlock_done[m] = xf_done_valid[m] && op_q[m] == XF_UNLOCK;
      stream_done[m] = xf_done_valid[m] && op_q[m] == XF_STREAM;
    end
  end

  // Ghost state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
      moved_q <= '0;
      for (int m = 0; m < 2; m++) begin
        taken_q[m][0] <= '0;
        taken_q[m][1] <= '0;
        carry_valid_q[m] <= '0;
        own_valid_q[m] <= '0;
      end
    end else begin
      logic [LINES-1:0] flight_next;

      flight_next = flight_q;
      for (int m = 0; m < 2; m++) begin
        if (in_answer[m]) begin
          flight_next[in_key[m]] = 1'b0;
          moved_q[in_key[m]] <= 1'b1;
        end
        if (in_answer2[m]) begin
          flight_next[in_key2[m]] = 1'b0;
          moved_q[in_key2[m]] <= 1'b1;
        end
      end
      for (int m = 0; m < 2; m++) begin
        if (out_key_valid[m]) begin
          flight_next[out_key[m]] = 1'b1;
        end
      end
      flight_q <= flight_next;

      for (int m = 0; m < 2; m++) begin
        if (out_answer[m]) begin
          taken_q[m][out_side[m]][out_index[m]] <= 1'b1;
        end
        // A slot is used again for later lines, so every window operation
        // writes its entry
        if (window_take[m]) begin
          carry_valid_q[m][eop_id[m*EOP_ID_W+:SWAP_SEQ_W]] <= carried_take[m] && take_key_valid[m];
          carry_key_q[m][eop_id[m*EOP_ID_W+:SWAP_SEQ_W]] <= take_key[m];
        end
        if (take2[m]) begin
          carry_valid_q[m][eop2_id[m*EOP_ID_W+:SWAP_SEQ_W]] <= carried_take2[m] && take2_key_valid[m];
          carry_key_q[m][eop2_id[m*EOP_ID_W+:SWAP_SEQ_W]] <= take2_key[m];
        end
        if (own_take_valid[m]) begin
          own_valid_q[m][eop_id[m*EOP_ID_W+:SWAP_SEQ_W]] <= 1'b1;
          own_key_q[m][eop_id[m*EOP_ID_W+:SWAP_SEQ_W]] <= own_take_key[m];
        end
      end

      if (scan_take != 2'b00) begin
        flight_q <= '0;
        moved_q <= '0;
        for (int m = 0; m < 2; m++) begin
          taken_q[m][0] <= '0;
          taken_q[m][1] <= '0;
          carry_valid_q[m] <= '0;
          own_valid_q[m] <= '0;
        end
      end
    end
  end

  // Commands: pages, frames and empty flags
  logic [1:0] running_q;
  logic [$clog2(SWAP_BOUND+1)-1:0] cycles_q[0:1];

  always_ff @(posedge clk) begin
    for (int m = 0; m < 2; m++) begin
      if (!rst_n) begin
        running_q[m] <= 1'b0;
        cycles_q[m] <= '0;
      end else begin
        if (xf_cmd_valid[m] && xf_cmd_ready[m]) begin
          op_q[m] <= xf_cmd_op[m*XF_OP_W+:XF_OP_W];
          frame_q[m][0] <= xf_cmd_frame[m*CPN_W+:CPN_W];
          frame_q[m][1] <= xf_cmd_partner_frame[m*CPN_W+:CPN_W];
          local_q[m] <= xf_cmd_partner_ep[m*EP_W+:EP_W] == own_ep[m];
          if (xf_cmd_op[m*XF_OP_W+:XF_OP_W] == XF_STREAM) begin
            empty_q[m] <= xf_cmd_empty[m*2+:2];
          end
          if (m == 0) begin
            page_out_q <= xf_cmd_page_out[0+:PAGE_W];
            page_in_q  <= xf_cmd_page_in[0+:PAGE_W];
          end
        end
        if (scan_take[m]) begin
          running_q[m] <= 1'b1;
          cycles_q[m] <= '0;
        end else if (xf_done_valid[m] && (op_q[m] == XF_UNLOCK || op_q[m] == XF_ABORT)) begin
          running_q[m] <= 1'b0;
        end else if (running_q[m] && cycles_q[m] != SWAP_BOUND) begin
          cycles_q[m] <= cycles_q[m] + 1'b1;
        end
      end
    end
  end

  wire [LPP-1:0] all_taken = {LPP{1'b1}};

  for (genvar m = 0; m < 2; m++) begin : g_mover
    // A line leaves its frame at most once a swap and is then in exactly one
    // place, the window or the partner's frame
    a_one_place :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        out_key_valid[m] |-> !flight_q[out_key[m]] && !moved_q[out_key[m]]
        && !taken_q[m][out_side[m]][out_index[m]]);

    // Only a line in flight is installed or evicted, and only once
    a_install_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        in_answer[m] |-> flight_q[in_key[m]]);

    a_install_once :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        in_answer[m] |-> !moved_q[in_key[m]]);

    a_install2_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        in_answer2[m] |-> flight_q[in_key2[m]] && !moved_q[in_key2[m]]
        && !(in_answer[m] && in_key[m] == in_key2[m]));

    a_one_line_per_set2 :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        carried_take2[m] |-> taken_q[m][install2_side[m]][take2_key[m][INDEX_W-1:0]]
        || empty_q[m][install2_side[m]]);

    a_line_in_own_set2 :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) !wrong_set2[m]);

    a_own_frame2 :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) !foreign_frame2[m]);

    a_one_slot_per_port :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) !window_clash[m]);

    // An arriving line goes into a set only after the own line of its
    // index has left it
    a_one_line_per_set :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        install_take[m] |-> taken_q[m][install_side[m]][take_key[m][INDEX_W-1:0]]
        || empty_q[m][install_side[m]]);

    a_line_in_own_set :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) !wrong_set[m]);

    a_own_frame :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) !foreign_frame[m]);

    // When the stream ends every own line has left, and when the swap
    // unlocks no line is in flight
    a_done_pages_moved :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        stream_done[m] |-> (taken_q[m][0] == all_taken || empty_q[m][0])
        && (!local_q[m] || taken_q[m][1] == all_taken || empty_q[m][1]));

    a_done_nothing_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        unlock_done[m] |-> flight_q == '0);

    a_swap_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        running_q[m] |-> cycles_q[m] < SWAP_BOUND);
  end

endmodule

bind zl2_mig_xfer_tb zl2_mig_xfer_swap_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES),
    .BANK_A(BANK_A),
    .BANK_B(BANK_B)
) u_swap_checker (
    .clk(clk),
    .rst_n(rst_n),
    .xf_cmd_valid({b_xf_cmd_valid, a_xf_cmd_valid}),
    .xf_cmd_ready({b_xf_cmd_ready, a_xf_cmd_ready}),
    .xf_cmd_op({b_xf_cmd_op, a_xf_cmd_op}),
    .xf_cmd_frame({b_xf_cmd_frame, a_xf_cmd_frame}),
    .xf_cmd_partner_frame({b_xf_cmd_partner_frame, a_xf_cmd_partner_frame}),
    .xf_cmd_partner_ep({b_xf_cmd_partner_ep, a_xf_cmd_partner_ep}),
    .xf_cmd_page_out({b_xf_cmd_page_out, a_xf_cmd_page_out}),
    .xf_cmd_page_in({b_xf_cmd_page_in, a_xf_cmd_page_in}),
    .xf_cmd_empty({b_xf_cmd_empty, a_xf_cmd_empty}),
    .xf_done_valid({b_xf_done_valid, a_xf_done_valid}),
    .eop_valid({b_eop_valid, a_eop_valid}),
    .eop_ready({b_eop_ready, a_eop_ready}),
    .eop_kind({b_eop_kind, a_eop_kind}),
    .eop_id({b_eop_id, a_eop_id}),
    .eop_set({b_eop_set, a_eop_set}),
    .eop_cpn({b_eop_cpn, a_eop_cpn}),
    .eop_addr({b_eop_addr, a_eop_addr}),
    .eop_install_addr({b_eop_install_addr, a_eop_install_addr}),
    .eop_line_valid({b_eop_line_valid, a_eop_line_valid}),
    .eop_rsp_valid({b_eop_rsp_valid, a_eop_rsp_valid}),
    .eop_rsp_kind({b_eop_rsp_kind, a_eop_rsp_kind}),
    .eop_rsp_id({b_eop_rsp_id, a_eop_rsp_id}),
    .eop_rsp_retry({b_eop_rsp_retry, a_eop_rsp_retry}),
    .eop_rsp_present({b_eop_rsp_present, a_eop_rsp_present}),
    .eop2_valid({b_eop2_valid, a_eop2_valid}),
    .eop2_ready({b_eop2_ready, a_eop2_ready}),
    .eop2_id({b_eop2_id, a_eop2_id}),
    .eop2_set({b_eop2_set, a_eop2_set}),
    .eop2_cpn({b_eop2_cpn, a_eop2_cpn}),
    .eop2_addr({b_eop2_addr, a_eop2_addr}),
    .eop2_line_valid({b_eop2_line_valid, a_eop2_line_valid}),
    .eop2_rsp_valid({b_eop2_rsp_valid, a_eop2_rsp_valid}),
    .eop2_rsp_id({b_eop2_rsp_id, a_eop2_rsp_id}),
    .eop2_rsp_retry({b_eop2_rsp_retry, a_eop2_rsp_retry})
);
