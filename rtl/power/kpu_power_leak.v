// Leakage of every plane interpolated from the leakage table, one plane per cycle after each tick.
module kpu_power_leak #(
    parameter integer NUM_PLANES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire tick,

    // zone temperatures and acknowledged VIDs
    input wire [NUM_PLANES*10-1:0] zone_max,
    input wire [   NUM_PLANES-1:0] zone_max_valid,
    input wire [ NUM_PLANES*8-1:0] plane_vid,

    // active configuration
    input wire [   9:0] cfg_leak_temp_base,
    input wire [   3:0] cfg_leak_temp_shift,
    input wire [   7:0] cfg_leak_vid_base,
    input wire [   3:0] cfg_leak_vid_shift,
    input wire [1023:0] cfg_leak_table,

    output wire [16+$clog2(NUM_PLANES)-1:0] leak_total  // sum over planes of the last pass
);

  `include "kpu_defs.vh"

  localparam integer PLANE_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam integer SUM_W = LEAK_W + $clog2(NUM_PLANES);
  localparam integer GRID_W = 3;  // 8 by 8 grid
  localparam integer CODE_W = TEMP_W;  // VIDs are widened to temperature codes
  localparam integer DIFF_W = LEAK_W + 1;
  localparam integer PRODUCT_W = DIFF_W + CODE_W + 1;
  localparam integer PART_LOW_W = 4;  // fraction bits of the low partial product
  localparam integer PART_MID_W = 3;
  localparam integer PART_MID_LSB = PART_LOW_W;
  localparam integer PART_HIGH_LSB = PART_LOW_W + PART_MID_W;
  localparam integer PART_HIGH_W = CODE_W - PART_HIGH_LSB;
  localparam integer PARTIAL_W = DIFF_W + PART_LOW_W + 1;
  localparam integer ROW_BITS = 8 * LEAK_W;
  localparam integer STAGES = 9;  // issue to the registered leakage of one plane
  localparam integer LAST_PLANE_INDEX = NUM_PLANES - 1;
  localparam [PLANE_W-1:0] LAST_PLANE = LAST_PLANE_INDEX[PLANE_W-1:0];
  localparam [TEMP_W-1:0] TEMP_FULL_SCALE = {TEMP_W{1'b1}};
  localparam [GRID_W-1:0] GRID_LAST = {GRID_W{1'b1}};

  genvar plane;

  // Cell, next cell and fraction of one grid axis, packed as
  // {next, cell, fraction}.
  function [2*GRID_W+CODE_W-1:0] grid_position;
    input [CODE_W-1:0] code;
    input [CODE_W-1:0] base;
    input [3:0] shift;
    reg [CODE_W-1:0] excess;
    reg [CODE_W-1:0] grid_cell;
    reg [CODE_W-1:0] fraction;
    reg at_edge;
    begin
      excess = (code > base) ? code - base : {CODE_W{1'b0}};
      grid_cell = excess >> shift;
      fraction = excess & ~({CODE_W{1'b1}} << shift);
      at_edge = grid_cell >= {{(CODE_W - GRID_W) {1'b0}}, GRID_LAST};
      if (at_edge) begin
        grid_position = {GRID_LAST, GRID_LAST, {CODE_W{1'b0}}};
      end else begin
        grid_position = {grid_cell[GRID_W-1:0] + 1'b1, grid_cell[GRID_W-1:0], fraction};
      end
    end
  endfunction

  // Products of a step with the low, middle and high parts of a fraction,
  // packed as {high, middle, low}.
  function [3*PARTIAL_W-1:0] partial_products;
    input signed [DIFF_W-1:0] step;
    input [CODE_W-1:0] fraction;
    reg signed [PARTIAL_W-1:0] partial_low;
    reg signed [PARTIAL_W-1:0] partial_mid;
    reg signed [PARTIAL_W-1:0] partial_high;
    begin
      partial_low = step * $signed({1'b0, fraction[PART_LOW_W-1:0]});
      partial_mid = step * $signed({1'b0, fraction[PART_MID_LSB+:PART_MID_W]});
      partial_high = step * $signed({1'b0, fraction[PART_HIGH_LSB+:PART_HIGH_W]});
      partial_products = {partial_high, partial_mid, partial_low};
    end
  endfunction

  // Full product from its three partial products.
  function signed [PRODUCT_W-1:0] merge_partials;
    input [3*PARTIAL_W-1:0] partials;
    reg signed [PRODUCT_W-1:0] product_low;
    reg signed [PRODUCT_W-1:0] product_mid;
    reg signed [PRODUCT_W-1:0] product_high;
    begin
      product_low = {{(PRODUCT_W - PARTIAL_W) {partials[PARTIAL_W-1]}}, partials[0+:PARTIAL_W]};
      product_mid = {
        {(PRODUCT_W - PARTIAL_W) {partials[2*PARTIAL_W-1]}}, partials[PARTIAL_W+:PARTIAL_W]
      };
      product_high = {
        {(PRODUCT_W - PARTIAL_W) {partials[3*PARTIAL_W-1]}}, partials[2*PARTIAL_W+:PARTIAL_W]
      };
      merge_partials = product_low + (product_mid <<< PART_MID_LSB)
          + (product_high <<< PART_HIGH_LSB);
    end
  endfunction

  // PASS SEQUENCER
  // A pass reads the samples of its own tick, so a tick that comes while
  // planes are still being issued is not sampled.
  reg issue_reg;
  reg [PLANE_W-1:0] plane_reg;

  wire issue_last = issue_reg && (plane_reg == LAST_PLANE);
  wire pass_start = tick && (!issue_reg || issue_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg <= 1'b0;
      plane_reg <= {PLANE_W{1'b0}};
    end else if (pass_start) begin
      issue_reg <= 1'b1;
      plane_reg <= {PLANE_W{1'b0}};
    end else if (issue_last) begin
      issue_reg <= 1'b0;
    end else if (issue_reg) begin
      plane_reg <= plane_reg + 1'b1;
    end
  end

  // SAMPLES AT THE TICK
  reg [NUM_PLANES*TEMP_W-1:0] temp_sample_reg;
  reg [ NUM_PLANES*VID_W-1:0] vid_sample_reg;

  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_sample
      always @(posedge clk) begin
        if (pass_start) begin
          temp_sample_reg[plane*TEMP_W+:TEMP_W] <=
              zone_max_valid[plane] ? zone_max[plane*TEMP_W+:TEMP_W] : TEMP_FULL_SCALE;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (pass_start) begin
      vid_sample_reg <= plane_vid;
    end
  end

  // STAGE CONTROL
  reg [STAGES-1:0] stage_valid_reg;
  reg [STAGES-1:0] stage_first_reg;
  reg [STAGES-1:0] stage_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
      stage_first_reg <= {STAGES{1'b0}};
      stage_last_reg  <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], issue_reg};
      stage_first_reg <= {stage_first_reg[STAGES-2:0], issue_reg && (plane_reg == {PLANE_W{1'b0}})};
      stage_last_reg <= {stage_last_reg[STAGES-2:0], issue_last};
    end
  end

  // STAGE 1: GRID POSITION
  // The shifts travel with the plane, so each fraction is scaled back by the
  // shift that cut it even when a commit lands during a pass.
  wire [TEMP_W-1:0] issue_temp = temp_sample_reg[plane_reg*TEMP_W+:TEMP_W];
  wire [VID_W-1:0] issue_vid = vid_sample_reg[plane_reg*VID_W+:VID_W];
  wire [2*GRID_W+CODE_W-1:0] temp_position = grid_position(
      issue_temp, cfg_leak_temp_base, cfg_leak_temp_shift
  );
  wire [2*GRID_W+CODE_W-1:0] vid_position = grid_position(
      {
        {(CODE_W - VID_W) {1'b0}}, issue_vid
      },
      {
        {(CODE_W - VID_W) {1'b0}}, cfg_leak_vid_base
      },
      cfg_leak_vid_shift
  );

  reg [GRID_W-1:0] temp_cell_reg;
  reg [GRID_W-1:0] temp_next_reg;
  reg [GRID_W-1:0] vid_cell_reg;
  reg [GRID_W-1:0] vid_next_reg;
  reg [CODE_W-1:0] temp_fraction_s1_reg;
  reg [CODE_W-1:0] vid_fraction_s1_reg;
  reg [3:0] temp_shift_s1_reg;
  reg [3:0] vid_shift_s1_reg;

  always @(posedge clk) begin
    {temp_next_reg, temp_cell_reg, temp_fraction_s1_reg} <= temp_position;
    {vid_next_reg, vid_cell_reg, vid_fraction_s1_reg} <= vid_position;
    temp_shift_s1_reg <= cfg_leak_temp_shift;
    vid_shift_s1_reg <= cfg_leak_vid_shift;
  end

  // STAGE 2: TABLE READ
  // Rows v and v+1 are selected first, then the two columns within each.
  wire [ROW_BITS-1:0] row_low = cfg_leak_table[{vid_cell_reg, 7'd0}+:ROW_BITS];
  wire [ROW_BITS-1:0] row_high = cfg_leak_table[{vid_next_reg, 7'd0}+:ROW_BITS];
  wire [LEAK_W-1:0] entry_a = row_low[{temp_cell_reg, 4'd0}+:LEAK_W];
  wire [LEAK_W-1:0] entry_b = row_low[{temp_next_reg, 4'd0}+:LEAK_W];
  wire [LEAK_W-1:0] entry_c = row_high[{temp_cell_reg, 4'd0}+:LEAK_W];
  wire [LEAK_W-1:0] entry_d = row_high[{temp_next_reg, 4'd0}+:LEAK_W];

  reg [LEAK_W-1:0] entry_a_s2_reg;
  reg [LEAK_W-1:0] entry_c_s2_reg;
  reg signed [DIFF_W-1:0] step_low_reg;
  reg signed [DIFF_W-1:0] step_high_reg;
  reg [CODE_W-1:0] temp_fraction_s2_reg;
  reg [CODE_W-1:0] vid_fraction_s2_reg;
  reg [3:0] temp_shift_s2_reg;
  reg [3:0] vid_shift_s2_reg;

  always @(posedge clk) begin
    temp_shift_s2_reg <= temp_shift_s1_reg;
    vid_shift_s2_reg <= vid_shift_s1_reg;
    entry_a_s2_reg <= entry_a;
    entry_c_s2_reg <= entry_c;
    step_low_reg <= $signed({1'b0, entry_b}) - $signed({1'b0, entry_a});
    step_high_reg <= $signed({1'b0, entry_d}) - $signed({1'b0, entry_c});
    temp_fraction_s2_reg <= temp_fraction_s1_reg;
    vid_fraction_s2_reg <= vid_fraction_s1_reg;
  end

  // STAGE 3: TEMPERATURE PARTIAL PRODUCTS
  // Each multiply is split into three narrow ones that the next stage sums,
  // to keep a single adder chain per stage.
  reg [LEAK_W-1:0] entry_a_s3_reg;
  reg [LEAK_W-1:0] entry_c_s3_reg;
  reg [3*PARTIAL_W-1:0] temp_partials_low_reg;
  reg [3*PARTIAL_W-1:0] temp_partials_high_reg;
  reg [CODE_W-1:0] vid_fraction_s3_reg;
  reg [3:0] temp_shift_s3_reg;
  reg [3:0] vid_shift_s3_reg;

  always @(posedge clk) begin
    temp_shift_s3_reg <= temp_shift_s2_reg;
    vid_shift_s3_reg <= vid_shift_s2_reg;
    entry_a_s3_reg <= entry_a_s2_reg;
    entry_c_s3_reg <= entry_c_s2_reg;
    temp_partials_low_reg <= partial_products(step_low_reg, temp_fraction_s2_reg);
    temp_partials_high_reg <= partial_products(step_high_reg, temp_fraction_s2_reg);
    vid_fraction_s3_reg <= vid_fraction_s2_reg;
  end

  // STAGE 4: TEMPERATURE PRODUCTS
  reg [LEAK_W-1:0] entry_a_s4_reg;
  reg [LEAK_W-1:0] entry_c_s4_reg;
  reg signed [PRODUCT_W-1:0] temp_product_low_reg;
  reg signed [PRODUCT_W-1:0] temp_product_high_reg;
  reg [CODE_W-1:0] vid_fraction_s4_reg;
  reg [3:0] temp_shift_s4_reg;
  reg [3:0] vid_shift_s4_reg;

  always @(posedge clk) begin
    temp_shift_s4_reg <= temp_shift_s3_reg;
    vid_shift_s4_reg <= vid_shift_s3_reg;
    entry_a_s4_reg <= entry_a_s3_reg;
    entry_c_s4_reg <= entry_c_s3_reg;
    temp_product_low_reg <= merge_partials(temp_partials_low_reg);
    temp_product_high_reg <= merge_partials(temp_partials_high_reg);
    vid_fraction_s4_reg <= vid_fraction_s3_reg;
  end

  // STAGE 5: ROW VALUES R0 AND R1
  // Between two entries the result stays within them, so the upper bits of
  // the sums are always 0 and only the low LEAK_W bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] row_low_value = $signed(
      {{(PRODUCT_W - LEAK_W) {1'b0}}, entry_a_s4_reg}
  ) + (temp_product_low_reg >>> temp_shift_s4_reg);
  wire signed [PRODUCT_W-1:0] row_high_value = $signed(
      {{(PRODUCT_W - LEAK_W) {1'b0}}, entry_c_s4_reg}
  ) + (temp_product_high_reg >>> temp_shift_s4_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LEAK_W-1:0] row_low_s5_reg;
  reg [LEAK_W-1:0] row_high_s5_reg;
  reg [CODE_W-1:0] vid_fraction_s5_reg;
  reg [3:0] vid_shift_s5_reg;

  always @(posedge clk) begin
    vid_shift_s5_reg <= vid_shift_s4_reg;
    row_low_s5_reg <= row_low_value[LEAK_W-1:0];
    row_high_s5_reg <= row_high_value[LEAK_W-1:0];
    vid_fraction_s5_reg <= vid_fraction_s4_reg;
  end

  // STAGE 6: VID STEP
  reg [LEAK_W-1:0] row_low_s6_reg;
  reg signed [DIFF_W-1:0] vid_step_reg;
  reg [CODE_W-1:0] vid_fraction_s6_reg;
  reg [3:0] vid_shift_s6_reg;

  always @(posedge clk) begin
    vid_shift_s6_reg <= vid_shift_s5_reg;
    row_low_s6_reg <= row_low_s5_reg;
    vid_step_reg <= $signed({1'b0, row_high_s5_reg}) - $signed({1'b0, row_low_s5_reg});
    vid_fraction_s6_reg <= vid_fraction_s5_reg;
  end

  // STAGE 7: VID PARTIAL PRODUCTS
  reg [LEAK_W-1:0] row_low_s7_reg;
  reg [3*PARTIAL_W-1:0] vid_partials_reg;
  reg [3:0] vid_shift_s7_reg;

  always @(posedge clk) begin
    vid_shift_s7_reg <= vid_shift_s6_reg;
    row_low_s7_reg   <= row_low_s6_reg;
    vid_partials_reg <= partial_products(vid_step_reg, vid_fraction_s6_reg);
  end

  // STAGE 8: VID PRODUCT
  reg [LEAK_W-1:0] row_low_s8_reg;
  reg signed [PRODUCT_W-1:0] vid_product_reg;
  reg [3:0] vid_shift_s8_reg;

  always @(posedge clk) begin
    vid_shift_s8_reg <= vid_shift_s7_reg;
    row_low_s8_reg   <= row_low_s7_reg;
    vid_product_reg  <= merge_partials(vid_partials_reg);
  end

  // STAGE 9: PLANE LEAKAGE
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] plane_value = $signed(
      {{(PRODUCT_W - LEAK_W) {1'b0}}, row_low_s8_reg}
  ) + (vid_product_reg >>> vid_shift_s8_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LEAK_W-1:0] plane_leak_reg;

  always @(posedge clk) begin
    plane_leak_reg <= plane_value[LEAK_W-1:0];
  end

  // SUM OVER PLANES
  reg [SUM_W-1:0] leak_sum_reg;
  reg [SUM_W-1:0] leak_total_reg;

  wire plane_valid = stage_valid_reg[STAGES-1];
  wire [SUM_W-1:0] leak_running = (stage_first_reg[STAGES-1] ? {SUM_W{1'b0}} : leak_sum_reg)
      + {{(SUM_W - LEAK_W) {1'b0}}, plane_leak_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      leak_sum_reg   <= {SUM_W{1'b0}};
      leak_total_reg <= {SUM_W{1'b0}};
    end else if (plane_valid) begin
      leak_sum_reg <= leak_running;
      if (stage_last_reg[STAGES-1]) begin
        leak_total_reg <= leak_running;
      end
    end
  end

  assign leak_total = leak_total_reg;

endmodule
