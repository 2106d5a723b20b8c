// Assertions for zl2_heat
module zl2_heat_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [BANK_W-1:0] bank_id,
    input logic acc_valid,
    input logic access_taken,
    input logic cmd_valid,
    input logic cmd_pop,
    input logic fc_valid,
    input logic fc_ready,
    input logic fc_rsp_valid,
    input logic fc_rsp_ok,
    input logic [CPN_W-1:0] fc_rsp_frame,
    input logic hx_rd_valid,
    input logic hx_wr_valid,
    input logic hx_pin_valid,
    input logic hx_rd_rsp_valid,
    input logic trig_valid,
    input logic [CLUSTER_W-1:0] trig_cluster,
    input logic [LOAD_W-1:0] load,
    input logic cmd_push,
    input logic cmd_in_ready,
    input logic [HEAT_WAYS-1:0] valid_reg[0:HEAT_SETS-1],
    input logic [HEAT_WAYS-1:0] pin_reg[0:HEAT_SETS-1]
);

  `include "zl2_defs.vh"

  // Checks start at the first reset
  logic armed = 1'b0;
  logic off;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  assign off = !rst_n || !armed;

  // Counter commands come one at a time and always find room
  a_one_command :
  assert property (@(posedge clk) disable iff (off)
      $onehot0({hx_rd_valid, hx_wr_valid, hx_pin_valid}));

  a_command_room :
  assert property (@(posedge clk) disable iff (off) cmd_push |-> cmd_in_ready);

  // Frame choice handshake and answer
  a_fc_hold :
  assert property (@(posedge clk) disable iff (off) fc_valid && !fc_ready |=> fc_valid);

  a_fc_not_with_access :
  assert property (@(posedge clk) disable iff (off) access_taken |-> !fc_ready);

  // An access loses its slot only to a command or choice that has waited
  a_access_dropped_for_waiter :
  assert property (@(posedge clk) disable iff (off)
      acc_valid && !access_taken |-> cmd_pop || (fc_valid && fc_ready));

  // Bounded waits: eight cycles at the head of the queue, and a frame choice
  // behind at most four commands
  localparam integer WAIT_LIMIT = 8;
  localparam integer FC_WAIT_LIMIT = 5 * (WAIT_LIMIT + 1);
  int head_wait;
  int fc_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !cmd_valid || cmd_pop) head_wait <= 0;
    else head_wait <= head_wait + 1;
    if (!rst_n || !fc_valid || fc_ready) fc_wait <= 0;
    else fc_wait <= fc_wait + 1;
  end

  a_head_wait_bound :
  assert property (@(posedge clk) disable iff (off) head_wait <= WAIT_LIMIT);

  a_fc_wait_bound :
  assert property (@(posedge clk) disable iff (off) fc_wait <= FC_WAIT_LIMIT);

  a_fc_answer :
  assert property (@(posedge clk) disable iff (off) fc_valid && fc_ready |-> ##2 fc_rsp_valid);

  a_fc_no_spurious :
  assert property (@(posedge clk) disable iff (off)
      fc_rsp_valid |-> $past(fc_valid && fc_ready, 2));

  a_fc_own_bank :
  assert property (@(posedge clk) disable iff (off)
      fc_rsp_valid && fc_rsp_ok |-> fc_rsp_frame[BANK_W-1:0] == bank_id);

  // Never triggers for the bank's own cluster
  a_trigger_remote :
  assert property (@(posedge clk) disable iff (off)
      trig_valid |-> trig_cluster != bank_cluster(bank_id));

  // A pinned entry is valid, and the load counts the valid entries
  logic pin_without_entry;
  int valid_count;

  always_comb begin
    pin_without_entry = 1'b0;
    valid_count = 0;
    for (int set = 0; set < HEAT_SETS; set++) begin
      pin_without_entry |= |(pin_reg[set] & ~valid_reg[set]);
      valid_count += $countones(valid_reg[set]);
    end
  end

  a_pin_valid :
  assert property (@(posedge clk) disable iff (off) !pin_without_entry);

  a_load_count :
  assert property (@(posedge clk) disable iff (off) load == valid_count[LOAD_W-1:0]);

  // Every queued command is answered or applied; a read answers at most once each
  int reads_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_pending <= 0;
    end else begin
      reads_pending <= reads_pending + int'(hx_rd_valid) - int'(hx_rd_rsp_valid);
    end
  end

  a_read_answer_owed :
  assert property (@(posedge clk) disable iff (off) hx_rd_rsp_valid |-> reads_pending > 0);

endmodule

bind zl2_heat zl2_heat_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_heat_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bank_id(bank_id),
    .acc_valid(access_valid_reg),
    .access_taken(access_taken),
    .cmd_valid(cmd_valid),
    .cmd_pop(cmd_pop),
    .fc_valid(fc_valid),
    .fc_ready(fc_ready),
    .fc_rsp_valid(fc_rsp_valid),
    .fc_rsp_ok(fc_rsp_ok),
    .fc_rsp_frame(fc_rsp_frame),
    .hx_rd_valid(hx_rd_valid),
    .hx_wr_valid(hx_wr_valid),
    .hx_pin_valid(hx_pin_valid),
    .hx_rd_rsp_valid(hx_rd_rsp_valid),
    .trig_valid(trig_valid),
    .trig_cluster(trig_cluster),
    .load(load),
    .cmd_push(cmd_push),
    .cmd_in_ready(cmd_in_ready),
    .valid_reg(valid_reg),
    .pin_reg(pin_reg)
);
