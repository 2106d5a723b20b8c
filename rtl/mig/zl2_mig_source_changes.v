// Table changes of the initiator's swap. We track which of the four changes
// are reserved at their holders, which commits have gone out and how many
// releases were sent, and count the holders' TBL_DONE answers and the
// clusters' MAP_ACKs against them. The map broadcast's position (cluster and
// which of the two mappings) is kept here too.
module zl2_mig_source_changes #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    clear,
    pin_only,
    page_in_none,
    page_out_none,
    sent,
    reserving,
    committing,
    mapping,
    commit_waiting,
    releasing,
    partner_reserved,
    reserve_granted,
    commit_restart,
    got_tbl_done,
    ack_count,
    change,
    reserve_pending,
    commit_pending,
    release_pending,
    release_last,
    commit_end,
    map_done,
    map_cluster,
    map_second,
    commits_done,
    releases_done
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  localparam MAPS_W = $clog2(2 * NUM_CLUSTERS + 1);
  localparam integer CLUSTER_LAST_I = NUM_CLUSTERS - 1;
  localparam [CLUSTER_W-1:0] CLUSTER_LAST = CLUSTER_LAST_I[CLUSTER_W-1:0];

  input clk;
  input rst_n;
  input clear;
  input pin_only;
  input page_in_none;
  input page_out_none;
  input sent;
  input reserving;
  input committing;
  input mapping;
  input commit_waiting;
  input releasing;
  input partner_reserved;
  input reserve_granted;
  input commit_restart;
  input got_tbl_done;
  input [1:0] ack_count;
  output [1:0] change;
  output reserve_pending;
  output commit_pending;
  output release_pending;
  output release_last;
  output commit_end;
  output map_done;
  output [CLUSTER_W-1:0] map_cluster;
  output map_second;
  output commits_done;
  output releases_done;

  reg [3:0] reserved_reg;
  reg [3:0] commit_sent_reg;
  reg [1:0] change_reg;
  reg [MAPS_W-1:0] acks_reg;
  reg [2:0] tbl_done_reg;
  reg [2:0] releases_reg;
  reg [CLUSTER_W-1:0] map_cluster_reg;
  reg map_second_reg;

  // Changes this swap needs; the partner reserves its own inverse change
  wire [3:0] needed = pin_only ? 4'b0001 : {1'b1, 1'b1, !page_in_none, !page_out_none};
  wire [3:0] reserve_left = needed & ~reserved_reg & 4'b0111;
  wire [3:0] commit_left = reserved_reg & ~commit_sent_reg;

  function automatic [1:0] first_change;
    input [2:0] mask;
    begin
      first_change = mask[0] ? 2'd0 : mask[1] ? 2'd1 : mask[2] ? 2'd2 : 2'd3;
    end
  endfunction

  reg [1:0] change_pick;

  always @(*) begin
    if (reserving) begin
      change_pick = first_change(reserve_left[2:0]);
    end else if (committing) begin
      change_pick = first_change(commit_left[2:0]);
    end else if (releasing) begin
      change_pick = first_change(reserved_reg[2:0]);
    end else begin
      change_pick = change_reg;
    end
  end

  wire [MAPS_W-1:0] maps_expected = page_in_none || page_out_none
      ? NUM_CLUSTERS[MAPS_W-1:0] : 2 * NUM_CLUSTERS[MAPS_W-1:0];
  wire [2:0] commits_expected = {2'b00, reserved_reg[0]} + {2'b00, reserved_reg[1]}
      + {2'b00, reserved_reg[2]} + {2'b00, reserved_reg[3]};

  assign change = change_pick;
  assign reserve_pending = |reserve_left;
  assign commit_pending = |commit_left;
  assign release_pending = |reserved_reg;
  assign release_last = reserved_reg == (4'b0001 << change_pick);
  assign commit_end = committing
      && (!commit_pending || (sent && commit_left == (4'b0001 << change_pick)));
  assign map_done = (map_second_reg || page_in_none) && map_cluster_reg == CLUSTER_LAST;
  assign map_cluster = map_cluster_reg;
  assign map_second = map_second_reg;
  assign commits_done = tbl_done_reg == commits_expected && (pin_only || acks_reg == maps_expected);
  assign releases_done = tbl_done_reg == releases_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= 4'b0000;
      commit_sent_reg <= 4'b0000;
      change_reg <= 2'd0;
      acks_reg <= {MAPS_W{1'b0}};
      tbl_done_reg <= 3'd0;
      releases_reg <= 3'd0;
      map_cluster_reg <= {CLUSTER_W{1'b0}};
      map_second_reg <= 1'b0;
    end else begin
      if (got_tbl_done) begin
        tbl_done_reg <= tbl_done_reg + 1'b1;
      end
      acks_reg <= acks_reg + {{(MAPS_W - 2) {1'b0}}, ack_count};

      if (clear) begin
        reserved_reg <= 4'b0000;
        commit_sent_reg <= 4'b0000;
        tbl_done_reg <= 3'd0;
        releases_reg <= 3'd0;
        acks_reg <= {MAPS_W{1'b0}};
      end

      // Reservations
      if (partner_reserved) begin
        reserved_reg[CHANGE_INV_PARTNER] <= 1'b1;
      end
      if (reserving && reserve_pending && sent) begin
        change_reg <= change_pick;
      end
      if (reserve_granted) begin
        reserved_reg[change_reg] <= 1'b1;
      end

      // Commits and the map broadcast
      if (commit_restart) begin
        commit_sent_reg <= 4'b0000;
      end
      if (committing && sent) begin
        commit_sent_reg[change_pick] <= 1'b1;
      end
      if (commit_end) begin
        map_cluster_reg <= {CLUSTER_W{1'b0}};
        map_second_reg <= page_out_none;
      end
      if (mapping && sent) begin
        if (map_second_reg || page_in_none) begin
          map_second_reg  <= page_out_none;
          map_cluster_reg <= map_cluster_reg + 1'b1;
        end else begin
          map_second_reg <= 1'b1;
        end
      end
      if (commit_waiting && commits_done) begin
        reserved_reg <= 4'b0000;
      end

      // Releases
      if (releasing && sent) begin
        reserved_reg[change_pick] <= 1'b0;
        releases_reg <= releases_reg + 1'b1;
      end
    end
  end

endmodule
