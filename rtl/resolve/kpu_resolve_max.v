// Maximum of up to eight ratio codes as a balanced tree of three levels.
module kpu_resolve_max #(
    parameter integer INPUTS = 8
) (
    input  wire [INPUTS*8-1:0] values,
    output wire [         7:0] maximum
);

  `include "kpu_defs.vh"

  localparam integer LEAVES = 8;

  genvar leaf;

  function [RATIO_W-1:0] max_ratio;
    input [RATIO_W-1:0] left;
    input [RATIO_W-1:0] right;
    begin
      max_ratio = (left > right) ? left : right;
    end
  endfunction

  // LEAVES
  // Unused leaves hold 0, which never wins.
  wire [LEAVES*RATIO_W-1:0] level0;

  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      if (leaf < INPUTS) begin : g_used
        assign level0[leaf*RATIO_W+:RATIO_W] = values[leaf*RATIO_W+:RATIO_W];
      end else begin : g_unused
        assign level0[leaf*RATIO_W+:RATIO_W] = {RATIO_W{1'b0}};
      end
    end
  endgenerate

  // TREE
  wire [4*RATIO_W-1:0] level1;
  wire [2*RATIO_W-1:0] level2;

  generate
    for (leaf = 0; leaf < 4; leaf = leaf + 1) begin : g_level1
      assign level1[leaf*RATIO_W+:RATIO_W] = max_ratio(
          level0[2*leaf*RATIO_W+:RATIO_W], level0[(2*leaf+1)*RATIO_W+:RATIO_W]
      );
    end
    for (leaf = 0; leaf < 2; leaf = leaf + 1) begin : g_level2
      assign level2[leaf*RATIO_W+:RATIO_W] = max_ratio(
          level1[2*leaf*RATIO_W+:RATIO_W], level1[(2*leaf+1)*RATIO_W+:RATIO_W]
      );
    end
  endgenerate

  assign maximum = max_ratio(level2[0+:RATIO_W], level2[RATIO_W+:RATIO_W]);

endmodule
