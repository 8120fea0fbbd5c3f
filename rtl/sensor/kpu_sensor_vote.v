// At-least-two of a vote vector, as a balanced tree.
module kpu_sensor_vote #(
    parameter integer NUM_INPUTS = 64
) (
    votes,
    two_votes
);

  `include "kpu_defs.vh"

  // LEAF COUNT
  // At least two leaves, so that the root always has children.
  function integer leaf_count;
    input integer count;
    begin
      leaf_count = 2;
      while (leaf_count < count) leaf_count = leaf_count * 2;
    end
  endfunction

  localparam integer LEAVES = leaf_count(NUM_INPUTS);
  localparam integer NODES = 2 * LEAVES;  // heap order, root at 1

  input wire [NUM_INPUTS-1:0] votes;
  output wire two_votes;

  genvar leaf;
  genvar node;

  wire [NODES-1:2] node_one;  // the root's own count is never needed
  wire [NODES-1:1] node_two;

  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      if (leaf < NUM_INPUTS) begin : g_input
        assign node_one[LEAVES+leaf] = votes[leaf];
      end else begin : g_pad
        assign node_one[LEAVES+leaf] = 1'b0;
      end
      assign node_two[LEAVES+leaf] = 1'b0;
    end

    // Two votes below a node: two in either half, or one in each.
    for (node = 1; node < LEAVES; node = node + 1) begin : g_node
      if (node > 1) begin : g_one
        assign node_one[node] = node_one[2*node] || node_one[2*node+1];
      end
      assign node_two[node] = node_two[2*node] || node_two[2*node+1] ||
                              (node_one[2*node] && node_one[2*node+1]);
    end
  endgenerate

  assign two_votes = node_two[1];

endmodule
