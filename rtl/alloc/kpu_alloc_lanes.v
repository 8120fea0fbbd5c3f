// Allocator lanes that evaluate one group of cores per cycle in four stages.
module kpu_alloc_lanes #(
    parameter integer NUM_CORES = 128,
    parameter integer LANES     = 16
) (
    input wire clk,
    input wire rst_n,

    // group issue
    input wire                       flush,
    input wire                       issue_valid,
    input wire                       issue_first,
    input wire [NUM_CORES/LANES-1:0] issue_group,  // one-hot

    // pass settings
    input wire        sums_pass,
    input wire [11:0] level,
    input wire        fill_valid,
    input wire [ 1:0] fill_class,
    input wire [ 3:0] full_mask,
    input wire [ 7:0] floor_ratio,
    input wire [ 7:0] point15_ratio,

    // active configuration and the run's current caps
    input wire [NUM_CORES*8-1:0] cfg_core_min,
    input wire [NUM_CORES*8-1:0] cfg_core_max,
    input wire [NUM_CORES*8-1:0] cfg_core_weight,
    input wire [NUM_CORES*2-1:0] cfg_core_class,
    input wire [NUM_CORES*8-1:0] cfg_sw_ratio,
    input wire [NUM_CORES*8-1:0] core_current_cap,

    // stage 4 results
    output reg                            sum_valid,
    output reg                            sum_first,
    output reg  [    NUM_CORES/LANES-1:0] sum_group,
    output wire [       (LANES/4)*10-1:0] value_partial,
    output wire [     4*(LANES/4)*10-1:0] head_partial,
    output wire [            LANES*8-1:0] lane_base,
    output wire [LANES*$clog2(LANES)-1:0] lane_prefix,
    output wire [              LANES-1:0] lane_eligible,
    output reg  [    $clog2(LANES+1)-1:0] eligible_count
);

  `include "kpu_defs.vh"

  localparam integer GROUPS = NUM_CORES / LANES;
  localparam integer QUADS = LANES / 4;
  localparam integer CLASSES = 4;
  localparam integer LEVEL_W = 12;
  localparam integer PRODUCT_W = LEVEL_W + WEIGHT_W;
  localparam integer SHARE_SHIFT = 4;
  localparam integer PARTIAL_W = RATIO_W + 2;
  localparam integer PREFIX_W = $clog2(LANES);
  localparam integer COUNT_W = $clog2(LANES + 1);

  genvar lane;
  genvar quad;
  genvar class_index;

  // CONTROL
  reg              stage1_valid;
  reg              stage2_valid;
  reg              stage3_valid;
  reg              stage1_first;
  reg              stage2_first;
  reg              stage3_first;
  reg [GROUPS-1:0] stage1_group;
  reg [GROUPS-1:0] stage2_group;
  reg [GROUPS-1:0] stage3_group;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
      sum_valid    <= 1'b0;
    end else begin
      stage1_valid <= issue_valid;
      stage2_valid <= stage1_valid;
      stage3_valid <= stage2_valid;
      sum_valid    <= stage3_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_first <= 1'b0;
      stage2_first <= 1'b0;
      stage3_first <= 1'b0;
      sum_first    <= 1'b0;
      stage1_group <= {GROUPS{1'b0}};
      stage2_group <= {GROUPS{1'b0}};
      stage3_group <= {GROUPS{1'b0}};
      sum_group    <= {GROUPS{1'b0}};
    end else begin
      stage1_first <= issue_first;
      stage2_first <= stage1_first;
      stage3_first <= stage2_first;
      sum_first    <= stage3_first;
      stage1_group <= issue_group;
      stage2_group <= stage1_group;
      stage3_group <= stage2_group;
      sum_group    <= stage3_group;
    end
  end

  // STAGE 1: GROUP SELECT
  // The active configuration only changes at a commit, which discards the
  // run, and the run's current caps are held from its second cycle, so an
  // AND-OR select of the issued group is enough.
  reg [LANES*RATIO_W-1:0] select_min;
  reg [LANES*RATIO_W-1:0] select_max;
  reg [LANES*RATIO_W-1:0] select_sw;
  reg [LANES*RATIO_W-1:0] select_current;
  reg [LANES*WEIGHT_W-1:0] select_weight;
  reg [LANES*CLASS_W-1:0] select_class;
  integer group;

  always @* begin
    select_min     = {LANES * RATIO_W{1'b0}};
    select_max     = {LANES * RATIO_W{1'b0}};
    select_sw      = {LANES * RATIO_W{1'b0}};
    select_current = {LANES * RATIO_W{1'b0}};
    select_weight  = {LANES * WEIGHT_W{1'b0}};
    select_class   = {LANES * CLASS_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      select_min = select_min |
          (cfg_core_min[group*LANES*RATIO_W+:LANES*RATIO_W] & {LANES * RATIO_W{issue_group[group]}});
      select_max = select_max |
          (cfg_core_max[group*LANES*RATIO_W+:LANES*RATIO_W] & {LANES * RATIO_W{issue_group[group]}});
      select_sw = select_sw |
          (cfg_sw_ratio[group*LANES*RATIO_W+:LANES*RATIO_W] & {LANES * RATIO_W{issue_group[group]}});
      select_current = select_current |
          (core_current_cap[group*LANES*RATIO_W+:LANES*RATIO_W] &
           {LANES * RATIO_W{issue_group[group]}});
      select_weight = select_weight |
          (cfg_core_weight[group*LANES*WEIGHT_W+:LANES*WEIGHT_W] &
           {LANES * WEIGHT_W{issue_group[group]}});
      select_class = select_class |
          (cfg_core_class[group*LANES*CLASS_W+:LANES*CLASS_W] & {LANES * CLASS_W{issue_group[group]}});
    end
  end

  // STAGE 1: UPPER LIMIT
  // The lower of MAX, the software cap, point 15 and the current cap is
  // taken here, where the select leaves slack, so that stage 2 keeps its
  // single compare for the cap.
  wire [LANES*RATIO_W-1:0] select_limit;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_limit
      wire [RATIO_W-1:0] core_max = select_max[lane*RATIO_W+:RATIO_W];
      wire [RATIO_W-1:0] sw_ratio = select_sw[lane*RATIO_W+:RATIO_W];
      wire [RATIO_W-1:0] current_cap = select_current[lane*RATIO_W+:RATIO_W];
      wire [RATIO_W-1:0] core_limit = (core_max < sw_ratio) ? core_max : sw_ratio;
      wire [RATIO_W-1:0] plane_limit = (point15_ratio < current_cap) ? point15_ratio : current_cap;

      assign select_limit[lane*RATIO_W+:RATIO_W] = (core_limit < plane_limit) ? core_limit :
          plane_limit;
    end
  endgenerate

  reg [ LANES*RATIO_W-1:0] stage1_min;
  reg [ LANES*RATIO_W-1:0] stage1_limit;
  reg [LANES*WEIGHT_W-1:0] stage1_weight;
  reg [ LANES*CLASS_W-1:0] stage1_class;

  always @(posedge clk) begin
    stage1_min    <= select_min;
    stage1_limit  <= select_limit;
    stage1_weight <= select_weight;
    stage1_class  <= select_class;
  end

  // PER-LANE STAGES 2 AND 3
  wire [LANES*RATIO_W-1:0] stage3_value;
  wire [LANES*RATIO_W-1:0] stage3_head;
  wire [LANES*CLASS_W-1:0] stage3_class;
  wire [LANES*RATIO_W-1:0] stage3_base;
  wire [LANES-1:0] stage3_eligible;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [  RATIO_W-1:0] core_min = stage1_min[lane*RATIO_W+:RATIO_W];
      wire [  RATIO_W-1:0] core_limit = stage1_limit[lane*RATIO_W+:RATIO_W];
      wire [ WEIGHT_W-1:0] weight = stage1_weight[lane*WEIGHT_W+:WEIGHT_W];

      // stage 2: floor, cap, head and scaled level
      wire [  RATIO_W-1:0] floor_value = (core_min > floor_ratio) ? core_min : floor_ratio;
      wire [  RATIO_W-1:0] cap_value = (core_limit > floor_value) ? core_limit : floor_value;
      // The low bits of the product are the fraction that the share drops.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PRODUCT_W-1:0] product = level * weight;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                 product_high = |product[PRODUCT_W-1:RATIO_W+SHARE_SHIFT];

      reg  [  RATIO_W-1:0] floor_reg;
      reg  [  RATIO_W-1:0] cap_reg;
      reg  [  RATIO_W-1:0] head_reg;
      reg  [  RATIO_W-1:0] scaled_reg;  // (level * weight) >> 4, held at 255
      reg  [  CLASS_W-1:0] class_reg;

      always @(posedge clk) begin
        floor_reg  <= floor_value;
        cap_reg    <= cap_value;
        head_reg   <= cap_value - floor_value;
        scaled_reg <= product_high ? RATIO_MAX : product[SHARE_SHIFT+:RATIO_W];
        class_reg  <= stage1_class[lane*CLASS_W+:CLASS_W];
      end

      // stage 3: share, lane value and base ratio
      wire [RATIO_W-1:0] share = (scaled_reg < head_reg) ? scaled_reg : head_reg;
      wire               in_fill = fill_valid && (class_reg == fill_class);
      wire               in_full = full_mask[class_reg];

      reg  [RATIO_W-1:0] value_reg;
      reg  [RATIO_W-1:0] head_out_reg;
      reg  [RATIO_W-1:0] base_reg;
      reg  [CLASS_W-1:0] class_out_reg;
      reg                eligible_reg;

      always @(posedge clk) begin
        if (sums_pass) begin
          value_reg <= floor_reg;
        end else if (in_fill) begin
          value_reg <= share;
        end else begin
          value_reg <= {RATIO_W{1'b0}};
        end

        if (in_full) begin
          base_reg <= cap_reg;
        end else if (in_fill) begin
          base_reg <= floor_reg + share;
        end else begin
          base_reg <= floor_reg;
        end

        head_out_reg  <= head_reg;
        class_out_reg <= class_reg;
        eligible_reg  <= in_fill && (share < head_reg);
      end

      assign stage3_value[lane*RATIO_W+:RATIO_W] = value_reg;
      assign stage3_head[lane*RATIO_W+:RATIO_W]  = head_out_reg;
      assign stage3_class[lane*CLASS_W+:CLASS_W] = class_out_reg;
      assign stage3_base[lane*RATIO_W+:RATIO_W]  = base_reg;
      assign stage3_eligible[lane]               = eligible_reg;
    end
  endgenerate

  // STAGE 4: PARTIAL SUMS OF FOUR LANES
  generate
    for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
      reg [PARTIAL_W-1:0] value_reg;
      reg [PARTIAL_W-1:0] value_wide[0:3];
      integer value_member;

      always @* begin
        for (value_member = 0; value_member < 4; value_member = value_member + 1) begin
          value_wide[value_member] = {
            {(PARTIAL_W - RATIO_W) {1'b0}}, stage3_value[(4*quad+value_member)*RATIO_W+:RATIO_W]
          };
        end
      end

      always @(posedge clk) begin
        value_reg <= value_wide[0] + value_wide[1] + value_wide[2] + value_wide[3];
      end

      assign value_partial[quad*PARTIAL_W+:PARTIAL_W] = value_reg;

      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
        localparam [CLASS_W-1:0] CLASS_CODE = class_index;

        reg [PARTIAL_W-1:0] head_reg;
        reg [PARTIAL_W-1:0] head_masked[0:3];
        integer member;

        always @* begin
          for (member = 0; member < 4; member = member + 1) begin
            head_masked[member] =
                (stage3_class[(4*quad+member)*CLASS_W+:CLASS_W] == CLASS_CODE) ?
                {{(PARTIAL_W - RATIO_W) {1'b0}}, stage3_head[(4*quad+member)*RATIO_W+:RATIO_W]} :
                {PARTIAL_W{1'b0}};
          end
        end

        always @(posedge clk) begin
          head_reg <= head_masked[0] + head_masked[1] + head_masked[2] + head_masked[3];
        end

        assign head_partial[(class_index*QUADS+quad)*PARTIAL_W+:PARTIAL_W] = head_reg;
      end
    end
  endgenerate

  // STAGE 4: PREFIX COUNT OF ELIGIBLE LANES
  // Each lane gets the number of eligible lanes below it, by a log-depth
  // scan, so the leftover units go out in core order.
  reg [COUNT_W-1:0] scan[0:LANES-1];
  reg [COUNT_W-1:0] scan_next[0:LANES-1];
  integer step;
  integer index;
  integer lane_index;

  always @* begin
    for (index = 0; index < LANES; index = index + 1) begin
      scan[index] = {{(COUNT_W - 1) {1'b0}}, stage3_eligible[index]};
    end
    for (step = 1; step < LANES; step = step * 2) begin
      for (index = 0; index < LANES; index = index + 1) begin
        scan_next[index] = (index >= step) ? scan[index] + scan[index-step] : scan[index];
      end
      for (index = 0; index < LANES; index = index + 1) begin
        scan[index] = scan_next[index];
      end
    end
  end

  reg [LANES*RATIO_W-1:0] base_out_reg;
  reg [LANES*PREFIX_W-1:0] prefix_reg;
  reg [LANES-1:0] eligible_out_reg;

  always @(posedge clk) begin
    prefix_reg[PREFIX_W-1:0] <= {PREFIX_W{1'b0}};
    for (lane_index = 1; lane_index < LANES; lane_index = lane_index + 1) begin
      prefix_reg[lane_index*PREFIX_W+:PREFIX_W] <= scan[lane_index-1][PREFIX_W-1:0];
    end
    base_out_reg     <= stage3_base;
    eligible_out_reg <= stage3_eligible;
    eligible_count   <= scan[LANES-1];
  end

  assign lane_prefix   = prefix_reg;
  assign lane_eligible = eligible_out_reg;
  assign lane_base     = base_out_reg;

endmodule
