// Balanced adder tree over a few unsigned values, without registers.
module kpu_power_tree #(
    parameter integer INPUTS = 16,
    parameter integer IN_W   = 4,
    parameter integer OUT_W  = 8
) (
    input  wire [INPUTS*IN_W-1:0] values,
    output wire [      OUT_W-1:0] total
);

  `include "kpu_defs.vh"

  localparam integer LEAVES = 1 << $clog2(INPUTS);
  localparam integer NODES = 2 * LEAVES;  // heap order, root at 1

  genvar leaf;
  genvar node;

  wire [NODES*OUT_W-1:OUT_W] node_total;

  // LEAVES
  // Unused leaves hold 0.
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      if (leaf >= INPUTS) begin : g_pad
        assign node_total[(LEAVES+leaf)*OUT_W+:OUT_W] = {OUT_W{1'b0}};
      end else if (OUT_W > IN_W) begin : g_widen
        assign node_total[(LEAVES+leaf)*OUT_W+:OUT_W] = {
          {(OUT_W - IN_W) {1'b0}}, values[leaf*IN_W+:IN_W]
        };
      end else begin : g_same
        assign node_total[(LEAVES+leaf)*OUT_W+:OUT_W] = values[leaf*IN_W+:OUT_W];
      end
    end

    // TREE
    for (node = 1; node < LEAVES; node = node + 1) begin : g_node
      assign node_total[node*OUT_W+:OUT_W] =
          node_total[(2*node)*OUT_W+:OUT_W] + node_total[(2*node+1)*OUT_W+:OUT_W];
    end
  endgenerate

  assign total = node_total[OUT_W+:OUT_W];

endmodule
