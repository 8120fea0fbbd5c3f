// Pipelined sum of many small unsigned values, eight inputs per stage.
module kpu_loop_sum #(
    parameter integer NUM_INPUTS = 128,
    parameter integer INPUT_W    = 8,
    parameter integer SUM_W      = 16
) (
    clk,
    values,
    sum
);

  `include "kpu_defs.vh"

  localparam integer GROUP = 8;
  localparam integer GROUP_LOG2 = 3;

  // values left after s stages of eight-input groups
  function integer count_after;
    input integer count;
    input integer stages;
    integer done;
    begin
      count_after = count;
      for (done = 0; done < stages; done = done + 1) begin
        count_after = (count_after + GROUP - 1) / GROUP;
      end
    end
  endfunction

  function integer stage_total;
    input integer count;
    begin
      stage_total = 1;
      while (count_after(count, stage_total) > 1) stage_total = stage_total + 1;
    end
  endfunction

  // width of the partial sums after s stages
  function integer width_after;
    input integer stages;
    begin
      width_after = INPUT_W + GROUP_LOG2 * stages;
      if (width_after > SUM_W) width_after = SUM_W;
    end
  endfunction

  localparam integer STAGES = stage_total(NUM_INPUTS);

  input wire clk;
  input wire [NUM_INPUTS*INPUT_W-1:0] values;
  output wire [SUM_W-1:0] sum;

  genvar stage;
  genvar group;
  genvar leaf;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam integer IN_COUNT = count_after(NUM_INPUTS, stage);
      localparam integer OUT_COUNT = count_after(NUM_INPUTS, stage + 1);
      localparam integer IN_W = width_after(stage);
      localparam integer OUT_W = width_after(stage + 1);

      wire [  IN_COUNT*IN_W-1:0] stage_in;
      reg  [OUT_COUNT*OUT_W-1:0] stage_sum_reg;

      if (stage == 0) begin : g_first
        assign stage_in = values;
      end else begin : g_next
        assign stage_in = g_stage[stage-1].stage_sum_reg;
      end

      for (group = 0; group < OUT_COUNT; group = group + 1) begin : g_group
        wire [GROUP*OUT_W-1:0] leaves;
        wire [OUT_W-1:0] pair_sum[0:3];
        wire [OUT_W-1:0] quad_sum[0:1];

        // LEAVES
        // Missing inputs of the last group are zero.
        for (leaf = 0; leaf < GROUP; leaf = leaf + 1) begin : g_leaf
          if (group * GROUP + leaf < IN_COUNT && OUT_W > IN_W) begin : g_widen
            assign leaves[leaf*OUT_W+:OUT_W] = {
              {(OUT_W - IN_W) {1'b0}}, stage_in[(group*GROUP+leaf)*IN_W+:IN_W]
            };
          end else if (group * GROUP + leaf < IN_COUNT) begin : g_used
            assign leaves[leaf*OUT_W+:OUT_W] = stage_in[(group*GROUP+leaf)*IN_W+:IN_W];
          end else begin : g_unused
            assign leaves[leaf*OUT_W+:OUT_W] = {OUT_W{1'b0}};
          end
        end

        // BALANCED TREE
        for (leaf = 0; leaf < 4; leaf = leaf + 1) begin : g_pair
          assign pair_sum[leaf] = leaves[(2*leaf)*OUT_W+:OUT_W] + leaves[(2*leaf+1)*OUT_W+:OUT_W];
        end
        assign quad_sum[0] = pair_sum[0] + pair_sum[1];
        assign quad_sum[1] = pair_sum[2] + pair_sum[3];

        always @(posedge clk) begin
          stage_sum_reg[group*OUT_W+:OUT_W] <= quad_sum[0] + quad_sum[1];
        end
      end
    end
  endgenerate

  generate
    if (SUM_W > width_after(STAGES)) begin : g_sum_widen
      assign sum = {{(SUM_W - width_after(STAGES)) {1'b0}}, g_stage[STAGES-1].stage_sum_reg};
    end else begin : g_sum_full
      assign sum = g_stage[STAGES-1].stage_sum_reg;
    end
  endgenerate

endmodule
