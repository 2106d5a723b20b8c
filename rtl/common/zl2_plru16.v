// Tree pseudo-LRU for 16 ways. Node n has children 2n+1 and 2n+2, and way w
// is leaf node 15+w. A state bit of 1 sends the victim walk to the right
// child. The walk takes the other child when the preferred subtree holds no
// allowed way, and a touch points every node on its path away from the way.
module zl2_plru16 (
    input [14:0] state,
    input touch_valid,
    input [3:0] touch_way,
    output [14:0] state_next,
    input [15:0] allowed,
    output victim_valid,
    output [3:0] victim_way
);

  localparam LEVELS = 4;
  localparam INNER_NODES = 15;
  localparam NODES = 31;

  reg [NODES-1:0] subtree_allowed;

  reg [14:0] state_updated;
  reg [3:0] victim_node;
  reg [4:0] left_child;
  reg go_right;
  reg [3:0] victim_path;
  reg [3:0] touch_node;

  integer walk_level;
  integer touch_level;
  integer node;

  // Allowed ways below each node. This is one block from the leaves up
  // because a vector of assigns feeding its own bits simulates as a loop.
  always @(*) begin
    subtree_allowed[NODES-1:INNER_NODES] = allowed;
    for (node = INNER_NODES - 1; node >= 0; node = node - 1) begin
      subtree_allowed[node] = subtree_allowed[2*node+1] | subtree_allowed[2*node+2];
    end
  end

  // Victim walk
  always @(*) begin
    victim_node = 4'd0;
    for (walk_level = 0; walk_level < LEVELS; walk_level = walk_level + 1) begin
      left_child = {victim_node, 1'b1};
      if (state[victim_node]) begin
        go_right = subtree_allowed[left_child+5'd1];
      end else begin
        go_right = !subtree_allowed[left_child];
      end
      victim_path[LEVELS-1-walk_level] = go_right;
      victim_node = {victim_node[2:0], 1'b1} + {3'd0, go_right};
    end
  end

  assign victim_valid = subtree_allowed[0];
  assign victim_way   = victim_path;

  // Touch update
  always @(*) begin
    state_updated = state;
    touch_node = 4'd0;
    for (touch_level = 0; touch_level < LEVELS; touch_level = touch_level + 1) begin
      state_updated[touch_node] = !touch_way[LEVELS-1-touch_level];
      touch_node = {touch_node[2:0], 1'b1} + {3'd0, touch_way[LEVELS-1-touch_level]};
    end
  end

  assign state_next = touch_valid ? state_updated : state;

endmodule
