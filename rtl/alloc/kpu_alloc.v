// Budget allocator that water-fills the chip budget over the cores' priority classes.
module kpu_alloc #(
    parameter integer NUM_CORES  = 128,
    parameter integer NUM_PLANES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire commit,

    // chip budget
    input wire        budget_valid,
    input wire [15:0] chip_budget,

    // active configuration
    input wire                   cfg_alloc_en,
    input wire [NUM_CORES*8-1:0] cfg_core_min,
    input wire [NUM_CORES*8-1:0] cfg_core_max,
    input wire [NUM_CORES*8-1:0] cfg_core_weight,
    input wire [NUM_CORES*2-1:0] cfg_core_class,
    input wire [NUM_CORES*8-1:0] cfg_sw_ratio,
    input wire [            7:0] floor_ratio,
    input wire [            7:0] point15_ratio,

    // sustained current caps, per plane
    input wire [NUM_PLANES*8-1:0] current_cap,
    input wire [  NUM_PLANES-1:0] current_cap_active,

    // power caps
    output wire [NUM_CORES*8-1:0] power_ratio,
    output reg                    evt_alloc_overrun
);

  `include "kpu_defs.vh"

  localparam integer LANES = 16;
  localparam integer CORES_PER_PLANE = NUM_CORES / NUM_PLANES;
  localparam [31:0] GROUPS = NUM_CORES / LANES;
  localparam integer QUADS = LANES / 4;
  localparam integer CLASSES = 4;
  localparam integer LEVEL_W = 12;
  localparam integer BUDGET_W = 16;
  localparam integer SUM_W = 16;
  localparam integer REST_W = BUDGET_W + 1;  // signed remainder
  localparam integer PARTIAL_W = RATIO_W + 2;
  localparam integer PREFIX_W = $clog2(LANES);
  localparam integer COUNT_W = $clog2(LANES + 1);
  localparam [31:0] PASS_LAST = GROUPS + 4;  // the last group's sums are ready in this cycle
  localparam [31:0] LANES_WORD = LANES;
  localparam integer PASS_W = $clog2(PASS_LAST + 1);
  localparam [PASS_W-1:0] PASS_END = PASS_LAST[PASS_W-1:0];
  localparam [PASS_W-1:0] WALK_END = 3;
  localparam [PASS_W-1:0] ISSUE_END = GROUPS[PASS_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_TOP = 12'h800;
  localparam [COUNT_W-1:0] LANE_COUNT = LANES_WORD[COUNT_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SUMS = 3'd1;  // floor and per-class headroom sums
  localparam [2:0] ST_CLASS = 3'd2;  // class walk, one class per cycle
  localparam [2:0] ST_STEP = 3'd3;  // one successive approximation step of L
  localparam [2:0] ST_FINAL = 3'd4;  // shares, leftover and staging

  genvar group;
  genvar lane;
  genvar plane;
  genvar core;

  // RUN CONTROL
  reg [2:0] state_reg;
  reg [PASS_W-1:0] count_reg;
  reg commit_wait_reg;  // a commit came since the last report
  reg late_report_reg;  // a report came in the commit cycle
  reg pending_reg;
  reg [BUDGET_W-1:0] run_budget_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg [LEVEL_W-1:0] level_bit_reg;  // one-hot bit under trial, 0 in the final pass
  reg fill_valid_reg;
  reg [CLASS_W-1:0] fill_class_reg;
  reg [CLASSES-1:0] full_mask_reg;

  wire busy = state_reg != ST_IDLE;
  wire pass_end = count_reg == PASS_END;
  wire finish = (state_reg == ST_FINAL) && pass_end;
  wire budget_new = budget_valid && (chip_budget != run_budget_reg);
  wire cap_new;

  // A commit starts no run. The loops report within 40 cycles of every
  // tick, and that report starts the commit's run with the new budget. A
  // report in the commit cycle starts it one cycle later, when the enable
  // and configuration that the commit loads are active.
  wire stop = commit || !cfg_alloc_en;
  wire report_start = budget_valid && (commit_wait_reg || ((!busy || finish) && budget_new));
  wire cap_start = (!busy || finish) && cap_new;
  wire start = !stop && (report_start || cap_start || late_report_reg || (finish && pending_reg));
  wire flush = stop || start;
  wire update = !stop && finish;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      state_reg <= ST_IDLE;
      count_reg <= {PASS_W{1'b0}};
    end else if (start) begin
      state_reg <= ST_SUMS;
      count_reg <= {PASS_W{1'b0}};
    end else begin
      case (state_reg)
        ST_SUMS: begin
          if (pass_end) begin
            state_reg <= ST_CLASS;
            count_reg <= {PASS_W{1'b0}};
          end else begin
            count_reg <= count_reg + 1'b1;
          end
        end
        ST_CLASS: begin
          if (count_reg == WALK_END) begin
            state_reg <= ST_STEP;
            count_reg <= {PASS_W{1'b0}};
          end else begin
            count_reg <= count_reg + 1'b1;
          end
        end
        ST_STEP: begin
          if (pass_end) begin
            if (level_bit_reg[0]) begin
              state_reg <= ST_FINAL;
            end
            count_reg <= {PASS_W{1'b0}};
          end else begin
            count_reg <= count_reg + 1'b1;
          end
        end
        ST_FINAL: begin
          if (pass_end) begin
            state_reg <= ST_IDLE;
            count_reg <= {PASS_W{1'b0}};
          end else begin
            count_reg <= count_reg + 1'b1;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
          count_reg <= {PASS_W{1'b0}};
        end
      endcase
    end
  end

  // BUDGET TRACKING
  // A new budget during a run waits for the run's end. A later budget equal
  // to the running one cancels the wait, so the last run always matches the
  // latest budget.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_wait_reg   <= 1'b0;
      late_report_reg   <= 1'b0;
      pending_reg       <= 1'b0;
      run_budget_reg    <= {BUDGET_W{1'b0}};
      evt_alloc_overrun <= 1'b0;
    end else begin
      late_report_reg   <= commit && budget_valid;
      evt_alloc_overrun <= !stop && busy && !finish && (budget_new || cap_new);

      if (commit) begin
        commit_wait_reg <= 1'b1;
      end else if (budget_valid || late_report_reg) begin
        commit_wait_reg <= 1'b0;
      end

      if (flush) begin
        pending_reg <= 1'b0;
      end else if (busy && budget_valid) begin
        pending_reg <= budget_new || cap_new;
      end

      if (start) begin
        run_budget_reg <= chip_budget;
      end
    end
  end

  // CURRENT CAPS OF THE RUN
  // A run reads the caps in its first pass cycle and holds them to its end.
  // The report compare takes the live caps in that cycle, so a report
  // there finds them equal to what the run reads.
  wire run_reads = (state_reg == ST_SUMS) && (count_reg == {PASS_W{1'b0}});
  reg [NUM_PLANES*RATIO_W-1:0] read_cap_reg;  // caps of the last run
  wire [NUM_PLANES*RATIO_W-1:0] plane_cap;
  wire [NUM_PLANES*RATIO_W-1:0] run_cap = run_reads ? plane_cap : read_cap_reg;
  wire [NUM_CORES*RATIO_W-1:0] core_current_cap;

  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_plane_cap
      assign plane_cap[plane*RATIO_W+:RATIO_W] = current_cap_active[plane] ?
          current_cap[plane*RATIO_W+:RATIO_W] : RATIO_MAX;
    end

    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core_cap
      assign core_current_cap[core*RATIO_W+:RATIO_W] =
          run_cap[(core/CORES_PER_PLANE)*RATIO_W+:RATIO_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      read_cap_reg <= {NUM_PLANES{RATIO_MAX}};
    end else if (run_reads) begin
      read_cap_reg <= plane_cap;
    end
  end

  assign cap_new = budget_valid && (plane_cap != run_cap);

  // LANES
  wire                             issue_valid = (state_reg == ST_SUMS || state_reg == ST_STEP ||
      state_reg == ST_FINAL) && (count_reg < ISSUE_END) && !flush;
  wire issue_first = count_reg == {PASS_W{1'b0}};
  wire [GROUPS-1:0] issue_group;

  wire sum_valid;
  wire sum_first;
  wire [GROUPS-1:0] sum_group;
  wire [QUADS*PARTIAL_W-1:0] value_partial;
  wire [CLASSES*QUADS*PARTIAL_W-1:0] head_partial;
  wire [LANES*RATIO_W-1:0] lane_base;
  wire [LANES*PREFIX_W-1:0] lane_prefix;
  wire [LANES-1:0] lane_eligible;
  wire [COUNT_W-1:0] eligible_count;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_issue
      localparam [PASS_W-1:0] GROUP_COUNT = group;
      assign issue_group[group] = count_reg == GROUP_COUNT;
    end
  endgenerate

  kpu_alloc_lanes #(
      .NUM_CORES(NUM_CORES),
      .LANES    (LANES)
  ) u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .issue_valid     (issue_valid),
      .issue_first     (issue_first),
      .issue_group     (issue_group),
      .sums_pass       (state_reg == ST_SUMS),
      .level           (level_reg | level_bit_reg),
      .fill_valid      (fill_valid_reg),
      .fill_class      (fill_class_reg),
      .full_mask       (full_mask_reg),
      .floor_ratio     (floor_ratio),
      .point15_ratio   (point15_ratio),
      .cfg_core_min    (cfg_core_min),
      .cfg_core_max    (cfg_core_max),
      .cfg_core_weight (cfg_core_weight),
      .cfg_core_class  (cfg_core_class),
      .cfg_sw_ratio    (cfg_sw_ratio),
      .core_current_cap(core_current_cap),
      .sum_valid       (sum_valid),
      .sum_first       (sum_first),
      .sum_group       (sum_group),
      .value_partial   (value_partial),
      .head_partial    (head_partial),
      .lane_base       (lane_base),
      .lane_prefix     (lane_prefix),
      .lane_eligible   (lane_eligible),
      .eligible_count  (eligible_count)
  );

  // GROUP SUMS
  reg     [        SUM_W-1:0] value_group;
  reg     [CLASSES*SUM_W-1:0] head_group;
  integer                     quad;
  integer                     class_index;

  always @* begin
    value_group = {SUM_W{1'b0}};
    head_group  = {CLASSES * SUM_W{1'b0}};
    for (quad = 0; quad < QUADS; quad = quad + 1) begin
      value_group = value_group +
          {{(SUM_W - PARTIAL_W) {1'b0}}, value_partial[quad*PARTIAL_W+:PARTIAL_W]};
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        head_group[class_index*SUM_W+:SUM_W] = head_group[class_index*SUM_W+:SUM_W] +
            {{(SUM_W - PARTIAL_W) {1'b0}},
             head_partial[(class_index*QUADS+quad)*PARTIAL_W+:PARTIAL_W]};
      end
    end
  end

  // ACCUMULATORS
  // The first group of each pass loads them, so their reset value is never used.
  reg     [        SUM_W-1:0] value_sum_reg;
  reg     [CLASSES*SUM_W-1:0] head_sum_reg;
  integer                     sum_class;

  always @(posedge clk) begin
    if (sum_valid) begin
      value_sum_reg <= (sum_first ? {SUM_W{1'b0}} : value_sum_reg) + value_group;
      if (state_reg == ST_SUMS) begin
        for (sum_class = 0; sum_class < CLASSES; sum_class = sum_class + 1) begin
          head_sum_reg[sum_class*SUM_W+:SUM_W] <=
              (sum_first ? {SUM_W{1'b0}} : head_sum_reg[sum_class*SUM_W+:SUM_W]) +
              head_group[sum_class*SUM_W+:SUM_W];
        end
      end
    end
  end

  // CLASS WALK AND LEVEL SEARCH
  reg signed [REST_W-1:0] rest_reg;  // units still to hand out
  reg decided_reg;
  reg [SUM_W-1:0] best_reg;  // share sum at the accepted level

  wire [CLASS_W-1:0] walk_class = ~count_reg[CLASS_W-1:0];  // classes 3 down to 0
  wire [SUM_W-1:0] walk_head = head_sum_reg[walk_class*SUM_W+:SUM_W];
  wire signed [REST_W-1:0] walk_rest = rest_reg - $signed({1'b0, walk_head});
  wire signed [REST_W-1:0] first_rest = $signed(
      {1'b0, run_budget_reg}
  ) - $signed(
      {1'b0, value_sum_reg}
  );
  wire step_fits = $signed({1'b0, value_sum_reg}) <= rest_reg;
  wire final_group = sum_valid && (state_reg == ST_FINAL);

  wire [COUNT_W-1:0] rest_lanes = rest_reg[REST_W-1] ? {COUNT_W{1'b0}} : (rest_reg >= $signed(
      {{(REST_W - COUNT_W) {1'b0}}, LANE_COUNT}
  )) ? LANE_COUNT : rest_reg[COUNT_W-1:0];
  wire [REST_W-1:0] count_wide = {{(REST_W - COUNT_W) {1'b0}}, eligible_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      rest_reg       <= {REST_W{1'b0}};
      decided_reg    <= 1'b0;
      fill_valid_reg <= 1'b0;
      fill_class_reg <= {CLASS_W{1'b0}};
      full_mask_reg  <= {CLASSES{1'b0}};
      level_reg      <= {LEVEL_W{1'b0}};
      level_bit_reg  <= {LEVEL_W{1'b0}};
      best_reg       <= {SUM_W{1'b0}};
    end else begin
      case (state_reg)
        ST_SUMS: begin
          if (pass_end) begin
            rest_reg       <= first_rest;
            decided_reg    <= first_rest[REST_W-1];
            fill_valid_reg <= 1'b0;
            fill_class_reg <= {CLASS_W{1'b0}};
            full_mask_reg  <= {CLASSES{1'b0}};
          end
        end
        ST_CLASS: begin
          if (!decided_reg) begin
            if (!walk_rest[REST_W-1]) begin
              full_mask_reg[walk_class] <= 1'b1;
              rest_reg                  <= walk_rest;
            end else begin
              decided_reg    <= 1'b1;
              fill_valid_reg <= 1'b1;
              fill_class_reg <= walk_class;
            end
          end
          level_reg     <= {LEVEL_W{1'b0}};
          level_bit_reg <= LEVEL_TOP;
          best_reg      <= {SUM_W{1'b0}};
        end
        ST_STEP: begin
          if (pass_end) begin
            if (step_fits) begin
              level_reg <= level_reg | level_bit_reg;
              best_reg  <= value_sum_reg;
            end
            level_bit_reg <= level_bit_reg >> 1;
          end
        end
        ST_FINAL: begin
          if (count_reg == {PASS_W{1'b0}}) begin
            rest_reg <= rest_reg - $signed({1'b0, best_reg});
          end else if (final_group) begin
            rest_reg <= (rest_reg >= $signed(count_wide)) ?
                rest_reg - $signed(count_wide) : {REST_W{1'b0}};
          end
        end
        default: begin
        end
      endcase
    end
  end

  // LEFTOVER AND STAGING
  // Every group of the final pass lands in the staging registers, and all
  // cores take their new ratio together at the end of the run.
  reg [NUM_CORES*RATIO_W-1:0] staging_reg;
  reg [NUM_CORES*RATIO_W-1:0] ratio_reg;
  wire [LANES*RATIO_W-1:0] group_ratio;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_extra
      wire [COUNT_W-1:0] below = {
        {(COUNT_W - PREFIX_W) {1'b0}}, lane_prefix[lane*PREFIX_W+:PREFIX_W]
      };
      wire extra = lane_eligible[lane] && (below < rest_lanes);

      assign group_ratio[lane*RATIO_W+:RATIO_W] = lane_base[lane*RATIO_W+:RATIO_W] +
          {{(RATIO_W - 1) {1'b0}}, extra};
    end

    for (group = 0; group < GROUPS; group = group + 1) begin : g_staging
      always @(posedge clk) begin
        if (final_group && sum_group[group]) begin
          staging_reg[group*LANES*RATIO_W+:LANES*RATIO_W] <= group_ratio;
        end
      end
    end
  endgenerate

  // POWER CAPS
  always @(posedge clk) begin
    if (!rst_n || !cfg_alloc_en) begin
      ratio_reg <= {NUM_CORES{RATIO_MAX}};
    end else if (update) begin
      ratio_reg <= staging_reg;
    end
  end

  // The enable is a register of the register unit, so the caps read 255 from
  // the first cycle in which the cleared enable is active.
  assign power_ratio = ratio_reg | {NUM_CORES * RATIO_W{~cfg_alloc_en}};

endmodule
