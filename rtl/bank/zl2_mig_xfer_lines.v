// Line state of the line mover's two frames. For every index of each side we
// keep whether the scan found a line there, whether that line has left, whether
// its set is quarantined and which way is reserved for the arriving line. The
// tag pipeline asks here which ways of a set are reserved, zl2_maint asks
// whether a way was reserved before the lock, and the own lines that must be
// extracted on their own wait in the fix set.
module zl2_mig_xfer_lines #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    scan_start,
    swap_end,
    rsp_side,
    rsp_index,
    rsp_present,
    rsp_reserved,
    rsp_empty,
    rsp_way,
    out_valid,
    out_side,
    out_index,
    out_quarantine,
    skip_valid,
    skip_index,
    empty,
    done_side,
    done_index,
    done_install,
    done2_side,
    done2_index,
    done2_install,
    done_exchange,
    done_quarantine,
    fix_set,
    fix_clear,
    head_side,
    head_index,
    head_vacated,
    head_reserved,
    head_quarantined,
    head_way,
    head_own_reserved,
    head_own_present,
    head_fixed,
    retry_side,
    retry_index,
    retry_reserved,
    retry_quarantined,
    retry_way,
    retry_own_reserved,
    retry_own_present,
    retry_fixed,
    present,
    vacated_all,
    fix_pending,
    fix_index,
    frames,
    rsv_set,
    rsv_ways,
    probe_set,
    probe_way,
    probe_reserved
);

  `include "zl2_defs.vh"

  localparam LPP = LINES_PER_PAGE;
  localparam INDEX_W = LINE_IN_PAGE_W;

  input clk;
  input rst_n;
  input scan_start;
  input swap_end;
  input rsp_side;
  input [INDEX_W-1:0] rsp_index;
  input rsp_present;
  input rsp_reserved;
  input rsp_empty;
  input [WAY_W-1:0] rsp_way;
  input out_valid;
  input out_side;
  input [INDEX_W-1:0] out_index;
  input out_quarantine;
  input skip_valid;
  input [INDEX_W-1:0] skip_index;
  input [1:0] empty;
  input done_side;
  input [INDEX_W-1:0] done_index;
  input done_install;
  input done2_side;
  input [INDEX_W-1:0] done2_index;
  input done2_install;
  input done_exchange;
  input done_quarantine;
  input fix_set;
  input fix_clear;
  input head_side;
  input [INDEX_W-1:0] head_index;
  output head_vacated;
  output head_reserved;
  output head_quarantined;
  output [WAY_W-1:0] head_way;
  output head_own_reserved;
  output head_own_present;
  output head_fixed;
  input retry_side;
  input [INDEX_W-1:0] retry_index;
  output retry_reserved;
  output retry_quarantined;
  output [WAY_W-1:0] retry_way;
  output retry_own_reserved;
  output retry_own_present;
  output retry_fixed;
  output [2*LPP-1:0] present;
  output [1:0] vacated_all;
  output fix_pending;
  output [INDEX_W-1:0] fix_index;
  input [2*CPN_W-1:0] frames;
  input [SET_W-1:0] rsv_set;
  output [WAYS-1:0] rsv_ways;
  input [SET_W-1:0] probe_set;
  input [WAY_W-1:0] probe_way;
  output probe_reserved;

  // Set of a line of a frame, from the whole CPN
  // verilator lint_off UNUSEDSIGNAL
  function automatic [SET_W-1:0] frame_set;
    input [CPN_W-1:0] frame;
    input [INDEX_W-1:0] index;
    reg [CPN_W-BANK_W+INDEX_W-1:0] wide;
    begin
      wide = {frame[CPN_W-1:BANK_W], index};
      frame_set = wide[SET_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  reg [LPP-1:0] present_reg[0:1];
  reg [LPP-1:0] vacated_reg[0:1];
  reg [LPP-1:0] quarantine_reg[0:1];
  reg [LPP-1:0] rsv_valid_reg[0:1];
  reg [LPP-1:0] rsv_empty_reg[0:1];
  reg [WAY_W-1:0] rsv_way_reg[0:1][0:LPP-1];

  // Own lines that the partner line of their index cannot be exchanged for,
  // because that line is quarantined, or because the scan found no own line
  // and no way is reserved for it. They are extracted on their own, and the
  // partner line is then installed or evicted as without an exchange.
  reg [LPP-1:0] fix_reg;
  reg [LPP-1:0] fixed_reg;
  reg [INDEX_W-1:0] fix_first;

  always @(*) begin : fix_pick
    integer i;
    fix_first = {INDEX_W{1'b0}};
    for (i = LPP - 1; i >= 0; i = i - 1) begin
      if (fix_reg[i]) begin
        fix_first = i[INDEX_W-1:0];
      end
    end
  end

  // Both sides
  always @(posedge clk) begin : line_state
    integer s;
    for (s = 0; s < 2; s = s + 1) begin
      if (!rst_n || scan_start) begin
        present_reg[s] <= {LPP{1'b0}};
      end else if (rsp_present && rsp_side == s[0]) begin
        present_reg[s][rsp_index] <= 1'b1;
      end

      if (!rst_n || swap_end) begin
        vacated_reg[s] <= {LPP{1'b0}};
        quarantine_reg[s] <= {LPP{1'b0}};
        rsv_valid_reg[s] <= {LPP{1'b0}};
        rsv_empty_reg[s] <= {LPP{1'b0}};
      end else begin
        if (out_valid && out_side == s[0]) begin
          vacated_reg[s][out_index] <= 1'b1;
        end
        if (skip_valid && empty[s]) begin
          vacated_reg[s][skip_index] <= 1'b1;
        end
        if (rsp_reserved && rsp_side == s[0]) begin
          rsv_valid_reg[s][rsp_index] <= 1'b1;
          rsv_empty_reg[s][rsp_index] <= rsp_empty;
        end
        if (done_install && done_side == s[0]) begin
          rsv_valid_reg[s][done_index] <= 1'b0;
        end
        if (done2_install && done2_side == s[0]) begin
          rsv_valid_reg[s][done2_index] <= 1'b0;
        end
        // The carried line of an exchange took a way, or was evicted
        if (done_exchange && done_side == s[0]) begin
          rsv_valid_reg[s][done_index] <= 1'b0;
        end
        if (out_quarantine && out_side == s[0]) begin
          quarantine_reg[s][out_index] <= 1'b1;
        end
        if (done_quarantine && done_side == s[0]) begin
          quarantine_reg[s][done_index] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : way_state
    integer s;
    for (s = 0; s < 2; s = s + 1) begin
      if (rsp_reserved && rsp_side == s[0]) begin
        rsv_way_reg[s][rsp_index] <= rsp_way;
      end
    end
  end

  // Fix set
  always @(posedge clk) begin
    if (!rst_n || swap_end) begin
      fix_reg <= {LPP{1'b0}};
      fixed_reg <= {LPP{1'b0}};
    end else begin
      if (fix_set) begin
        fix_reg[head_index]   <= 1'b1;
        fixed_reg[head_index] <= 1'b1;
      end
      if (fix_clear) begin
        fix_reg[fix_first] <= 1'b0;
      end
    end
  end

  assign fix_pending = fix_reg != {LPP{1'b0}};
  assign fix_index = fix_first;

  // Head of the window
  assign head_vacated = vacated_reg[head_side][head_index];
  assign head_reserved = rsv_valid_reg[head_side][head_index];
  assign head_quarantined = quarantine_reg[head_side][head_index];
  assign head_way = rsv_way_reg[head_side][head_index];
  assign head_own_reserved = rsv_valid_reg[0][head_index];
  assign head_own_present = present_reg[0][head_index];
  assign head_fixed = fixed_reg[head_index];

  // Window slot of a retried operation
  assign retry_reserved = rsv_valid_reg[retry_side][retry_index];
  assign retry_quarantined = quarantine_reg[retry_side][retry_index];
  assign retry_way = rsv_way_reg[retry_side][retry_index];
  assign retry_own_reserved = rsv_valid_reg[0][retry_index];
  assign retry_own_present = present_reg[0][retry_index];
  assign retry_fixed = fixed_reg[retry_index];

  assign present = {present_reg[1], present_reg[0]};
  assign vacated_all = {&vacated_reg[1], &vacated_reg[0]};

  // Ways reserved in a set, for the demand side
  reg [WAYS-1:0] rsv_ways_mux;

  always @(*) begin : reserved_ways
    integer s;
    rsv_ways_mux = {WAYS{1'b0}};
    for (s = 0; s < 2; s = s + 1) begin
      if (frame_set(
              frames[s*CPN_W+:CPN_W], rsv_set[INDEX_W-1:0]
          ) == rsv_set && rsv_valid_reg[s][rsv_set[INDEX_W-1:0]]) begin
        rsv_ways_mux[rsv_way_reg[s][rsv_set[INDEX_W-1:0]]] = 1'b1;
      end
    end
  end

  assign rsv_ways = rsv_ways_mux;

  // A way taken by EOP_RESERVE was empty at the lock. Its mark stays after
  // the arriving line is placed there, so that zl2_maint can tell it from a
  // way that an extraction emptied.
  wire [INDEX_W-1:0] probe_index = probe_set[INDEX_W-1:0];
  reg probe_match;

  always @(*) begin : reserved_probe
    integer s;
    probe_match = 1'b0;
    for (s = 0; s < 2; s = s + 1) begin
      if (frame_set(frames[s*CPN_W+:CPN_W], probe_index) == probe_set
          && rsv_empty_reg[s][probe_index] && rsv_way_reg[s][probe_index] == probe_way) begin
        probe_match = 1'b1;
      end
    end
  end

  assign probe_reserved = probe_match;

endmodule
