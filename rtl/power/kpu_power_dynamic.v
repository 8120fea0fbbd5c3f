// Activity of every core weighted per class and summed over each tick window.
module kpu_power_dynamic #(
    parameter integer NUM_CORES = 128
) (
    input wire clk,
    input wire rst_n,
    input wire tick,

    input wire [NUM_CORES*16-1:0] activity,
    input wire [            31:0] cfg_pwr_weight,

    output wire [31:0] window_total,  // D of the window that the tick closed
    output wire        window_valid
);

  `include "kpu_defs.vh"

  localparam integer GROUP_CORES = (NUM_CORES < 16) ? NUM_CORES : 16;
  localparam integer NUM_GROUPS = NUM_CORES / GROUP_CORES;
  localparam integer GROUP_SUM_W = ACT_W + $clog2(GROUP_CORES);
  localparam integer CLASS_SUM_W = ACT_W + $clog2(NUM_CORES);
  localparam integer PRODUCT_W = CLASS_SUM_W + WEIGHT_W;
  localparam integer CYCLE_W = PRODUCT_W + 2;
  localparam integer TOTAL_W = 32;
  localparam integer WEIGHTS_W = ACT_CLASSES * WEIGHT_W;
  localparam integer STAGES = 5;  // port register to the sum of one cycle

  genvar group;
  genvar act_class;
  genvar member;

  // STAGE CONTROL
  // A cycle's tick travels with its activity, so the window closes on the
  // sum of the tick cycle itself. Stages fill after reset before they count.
  reg [STAGES-1:0] stage_valid_reg;
  reg [STAGES-1:0] stage_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
      stage_last_reg  <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], 1'b1};
      stage_last_reg  <= {stage_last_reg[STAGES-2:0], tick};
    end
  end

  // PORT STAGE
  // The weights follow the activity, so every cycle is weighted with the
  // active copy of its own cycle.
  reg [NUM_CORES*CORE_ACT_W-1:0] activity_reg;
  reg [WEIGHTS_W-1:0] weight_s1_reg;
  reg [WEIGHTS_W-1:0] weight_s2_reg;
  reg [WEIGHTS_W-1:0] weight_s3_reg;

  always @(posedge clk) begin
    activity_reg  <= activity;
    weight_s1_reg <= cfg_pwr_weight;
    weight_s2_reg <= weight_s1_reg;
    weight_s3_reg <= weight_s2_reg;
  end

  // GROUP SUMS
  wire [NUM_GROUPS*ACT_CLASSES*GROUP_SUM_W-1:0] group_sum;
  reg  [NUM_GROUPS*ACT_CLASSES*GROUP_SUM_W-1:0] group_sum_reg;

  generate
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_group
      for (act_class = 0; act_class < ACT_CLASSES; act_class = act_class + 1) begin : g_class
        wire [GROUP_CORES*ACT_W-1:0] member_activity;

        for (member = 0; member < GROUP_CORES; member = member + 1) begin : g_member
          assign member_activity[member*ACT_W+:ACT_W] =
              activity_reg[(group*GROUP_CORES+member)*CORE_ACT_W+act_class*ACT_W+:ACT_W];
        end

        kpu_power_tree #(
            .INPUTS(GROUP_CORES),
            .IN_W  (ACT_W),
            .OUT_W (GROUP_SUM_W)
        ) u_tree (
            .values(member_activity),
            .total (group_sum[(group*ACT_CLASSES+act_class)*GROUP_SUM_W+:GROUP_SUM_W])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    group_sum_reg <= group_sum;
  end

  // CLASS SUMS
  wire [ACT_CLASSES*CLASS_SUM_W-1:0] class_sum;
  reg  [ACT_CLASSES*CLASS_SUM_W-1:0] class_sum_reg;

  generate
    for (act_class = 0; act_class < ACT_CLASSES; act_class = act_class + 1) begin : g_class_sum
      wire [NUM_GROUPS*GROUP_SUM_W-1:0] group_values;

      for (group = 0; group < NUM_GROUPS; group = group + 1) begin : g_member
        assign group_values[group*GROUP_SUM_W+:GROUP_SUM_W] =
            group_sum_reg[(group*ACT_CLASSES+act_class)*GROUP_SUM_W+:GROUP_SUM_W];
      end

      kpu_power_tree #(
          .INPUTS(NUM_GROUPS),
          .IN_W  (GROUP_SUM_W),
          .OUT_W (CLASS_SUM_W)
      ) u_tree (
          .values(group_values),
          .total (class_sum[act_class*CLASS_SUM_W+:CLASS_SUM_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    class_sum_reg <= class_sum;
  end

  // WEIGHTING
  wire [ACT_CLASSES*PRODUCT_W-1:0] product;
  reg  [ACT_CLASSES*PRODUCT_W-1:0] product_reg;

  generate
    for (act_class = 0; act_class < ACT_CLASSES; act_class = act_class + 1) begin : g_weight
      assign product[act_class*PRODUCT_W+:PRODUCT_W] =
          class_sum_reg[act_class*CLASS_SUM_W+:CLASS_SUM_W] * weight_s3_reg[act_class*WEIGHT_W+:WEIGHT_W];
    end
  endgenerate

  always @(posedge clk) begin
    product_reg <= product;
  end

  // SUM OF ONE CYCLE
  wire [CYCLE_W-1:0] cycle_sum;
  reg  [CYCLE_W-1:0] cycle_sum_reg;

  kpu_power_tree #(
      .INPUTS(ACT_CLASSES),
      .IN_W  (PRODUCT_W),
      .OUT_W (CYCLE_W)
  ) u_cycle_tree (
      .values(product_reg),
      .total (cycle_sum)
  );

  always @(posedge clk) begin
    cycle_sum_reg <= cycle_sum;
  end

  // WINDOW ACCUMULATOR
  reg [TOTAL_W-1:0] accumulator_reg;
  reg [TOTAL_W-1:0] window_total_reg;
  reg window_valid_reg;

  wire cycle_valid = stage_valid_reg[STAGES-1];
  wire cycle_last = stage_last_reg[STAGES-1];
  wire [TOTAL_W-1:0] running_total = accumulator_reg + {{(TOTAL_W - CYCLE_W) {1'b0}}, cycle_sum_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      accumulator_reg  <= {TOTAL_W{1'b0}};
      window_valid_reg <= 1'b0;
    end else begin
      window_valid_reg <= cycle_valid && cycle_last;
      if (cycle_valid) begin
        accumulator_reg <= cycle_last ? {TOTAL_W{1'b0}} : running_total;
      end
    end
  end

  always @(posedge clk) begin
    if (cycle_valid && cycle_last) begin
      window_total_reg <= running_total;
    end
  end

  assign window_total = window_total_reg;
  assign window_valid = window_valid_reg;

endmodule
