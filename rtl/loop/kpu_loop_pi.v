// Three PI loops on a pair of pipelined multipliers, chip budget and tracking anti-windup.
module kpu_loop_pi #(
    parameter integer NUM_CORES = 128
) (
    clk,
    rst_n,
    run_active,
    run_phase,
    loop_en,
    loop_ran,
    error_next,
    proportional_held,
    unheld_full,
    kp,
    ki,
    loop_margin,
    floor_sum,
    ceiling_sum,
    applied,
    applied_margin,
    headroom,
    chip_budget,
    budget_valid,
    evt_power_floor
);

  `include "kpu_defs.vh"

  localparam integer LOOPS = 3;
  localparam integer LOOP_INDEX_W = 2;
  localparam [LOOP_INDEX_W-1:0] LOOP_SUSTAINED = 2'd0;
  localparam [LOOP_INDEX_W-1:0] LOOP_BURST = 2'd1;
  localparam [LOOP_INDEX_W-1:0] LOOP_TEMP = 2'd2;

  localparam integer ERROR_W = 16;
  localparam integer BUDGET_W = 16;
  localparam integer FRAC_W = 8;
  localparam integer INTEG_W = BUDGET_W + FRAC_W;  // never negative once clamped
  localparam integer PROD_W = 32;
  localparam integer WIDE_W = 33;  // signed sums of integrator, product and limits
  localparam integer UPDATE_W = WIDE_W + 1;  // integrator update before its clamp
  localparam integer HALF_W = 8;  // gain bits of one partial product
  localparam integer PART_W = ERROR_W + HALF_W;
  localparam integer PHASE_W = 3;

  // Every loop is disabled after reset, so the loops start at the ceiling
  // budget of the reset configuration, where every core's MAX is 255.
  localparam integer RESET_CEILING_SUM = NUM_CORES * RATIO_MAX;
  localparam [BUDGET_W-1:0] RESET_CEILING = RESET_CEILING_SUM[BUDGET_W-1:0];

  // RUN PHASES
  // Each loop enters both multipliers in its own phase, and its products
  // leave the second multiplier stage two phases later. The output is formed
  // in that phase, the budget once the last output is registered, and the
  // tracking decision in the phase after the budget. The integrators are
  // clamped and written in the cycle after the run, which the next tick may
  // already start.
  localparam [PHASE_W-1:0] PH_ISSUE_TEMP = 3'd0;
  localparam [PHASE_W-1:0] PH_ISSUE_SUSTAINED = 3'd1;
  localparam [PHASE_W-1:0] PH_ISSUE_BURST = 3'd2;
  localparam [PHASE_W-1:0] PH_OUT_TEMP = 3'd2;
  localparam [PHASE_W-1:0] PH_OUT_SUSTAINED = 3'd3;
  localparam [PHASE_W-1:0] PH_OUT_BURST = 3'd4;
  localparam [PHASE_W-1:0] PH_BUDGET = 3'd5;
  localparam [PHASE_W-1:0] PH_TRACK = 3'd6;

  input wire clk;
  input wire rst_n;

  // sequencer
  input wire run_active;
  input wire [PHASE_W-1:0] run_phase;
  input wire [LOOPS-1:0] loop_en;
  input wire [LOOPS-1:0] loop_ran;  // enabled and due at this tick

  // errors as written this cycle, and gains, loop l at [16l+:16]
  input wire [LOOPS*ERROR_W-1:0] error_next;  // e'
  input wire [LOOPS-1:0] proportional_held;  // upward error with U below N
  input wire unheld_full;  // U of the run is N
  input wire [LOOPS*GAIN_W-1:0] kp;
  input wire [LOOPS*GAIN_W-1:0] ki;
  input wire [GAIN_W-1:0] loop_margin;

  // budgets
  input wire [BUDGET_W-1:0] floor_sum;
  input wire [BUDGET_W-1:0] ceiling_sum;
  input wire [BUDGET_W-1:0] applied;  // applied sum at the tick
  input wire [BUDGET_W:0] applied_margin;  // applied sum plus LOOP_MARGIN
  input wire [BUDGET_W-1:0] headroom;  // H, between F and C

  output wire [BUDGET_W-1:0] chip_budget;
  output wire budget_valid;
  output wire evt_power_floor;

  genvar loop;
  genvar other;

  // LOOP STATE BUSES
  // A loop's output register holds its PI output u, which tracking compares
  // with the budget. The limited output forms the budget, and differs from u
  // only in the burst loop, where it is min(u, H).
  wire [LOOPS*INTEG_W-1:0] integ_bus;
  wire [LOOPS*BUDGET_W-1:0] limited_bus;
  wire [LOOPS-1:0] below_bus;  // unclamped output under the floor budget

  reg [BUDGET_W-1:0] budget_reg;
  reg budget_valid_reg;
  reg floor_event_reg;

  // FIXED-POINT LIMITS
  wire signed [WIDE_W-1:0] floor_fixed = {{(WIDE_W - INTEG_W) {1'b0}}, floor_sum, {FRAC_W{1'b0}}};
  wire signed [WIDE_W-1:0] ceiling_fixed = {
    {(WIDE_W - INTEG_W) {1'b0}}, ceiling_sum, {FRAC_W{1'b0}}
  };
  wire signed [WIDE_W-1:0] margin_fixed = {
    {(WIDE_W - INTEG_W) {1'b0}}, loop_margin, {FRAC_W{1'b0}}
  };
  wire signed [UPDATE_W-1:0] floor_update = {floor_fixed[WIDE_W-1], floor_fixed};
  wire signed [UPDATE_W-1:0] ceiling_update = {ceiling_fixed[WIDE_W-1], ceiling_fixed};

  // MULTIPLIER OPERANDS
  // The gains and the errors are registered one phase ahead, so the
  // multipliers start from flops. Each error comes from the next value of
  // its error register, so one written in the phase before is already
  // taken. While no run is under way the operands of the first phase of the
  // next run are held. The KP and KI errors have a register each, because a
  // held KP term replaces only the KP operands.
  reg [LOOPS-1:0] next_select;
  reg [GAIN_W-1:0] kp_gain_reg;
  reg [GAIN_W-1:0] ki_gain_reg;
  reg [ERROR_W-1:0] kp_error_reg;
  reg [ERROR_W-1:0] ki_error_reg;
  wire [PHASE_W-1:0] next_phase = run_active ? run_phase + 1'b1 : PH_ISSUE_TEMP;

  always @(*) begin
    next_select = {LOOPS{1'b0}};
    case (next_phase)
      PH_ISSUE_SUSTAINED: next_select[LOOP_SUSTAINED] = 1'b1;
      PH_ISSUE_BURST: next_select[LOOP_BURST] = 1'b1;
      default: next_select[LOOP_TEMP] = 1'b1;
    endcase
  end

  // HELD PROPORTIONAL TERMS
  // Each loop keeps the KP operands of its latest run with U of N, and a
  // run with U below N and an upward error issues them in place of the
  // fresh ones. The held product then reaches the output sum, the floor
  // compare and the tracking offset through the multiplier like any other,
  // so no select follows the products. The choice is a register, written
  // with each loop's error.
  reg  [ LOOPS*GAIN_W-1:0] held_gain_reg;
  reg  [LOOPS*ERROR_W-1:0] held_error_reg;
  wire [ LOOPS*GAIN_W-1:0] kp_source;
  wire [LOOPS*ERROR_W-1:0] kp_error_source;

  generate
    for (loop = 0; loop < LOOPS; loop = loop + 1) begin : g_held
      localparam [PHASE_W-1:0] ISSUE = (loop == LOOP_SUSTAINED) ? PH_ISSUE_SUSTAINED :
                                      (loop == LOOP_BURST) ? PH_ISSUE_BURST : PH_ISSUE_TEMP;

      assign kp_source[loop*GAIN_W+:GAIN_W] = proportional_held[loop] ?
          held_gain_reg[loop*GAIN_W+:GAIN_W] : kp[loop*GAIN_W+:GAIN_W];
      assign kp_error_source[loop*ERROR_W+:ERROR_W] = proportional_held[loop] ?
          held_error_reg[loop*ERROR_W+:ERROR_W] : error_next[loop*ERROR_W+:ERROR_W];

      always @(posedge clk) begin
        if (!rst_n || !loop_en[loop]) begin
          held_gain_reg[loop*GAIN_W+:GAIN_W]    <= {GAIN_W{1'b0}};
          held_error_reg[loop*ERROR_W+:ERROR_W] <= {ERROR_W{1'b0}};
        end else if (run_active && run_phase == ISSUE && unheld_full && loop_ran[loop]) begin
          held_gain_reg[loop*GAIN_W+:GAIN_W]    <= kp_gain_reg;
          held_error_reg[loop*ERROR_W+:ERROR_W] <= kp_error_reg;
        end
      end
    end
  endgenerate

  wire [GAIN_W-1:0] next_kp =
      ({GAIN_W{next_select[LOOP_SUSTAINED]}} & kp_source[LOOP_SUSTAINED*GAIN_W+:GAIN_W]) |
      ({GAIN_W{next_select[LOOP_BURST]}} & kp_source[LOOP_BURST*GAIN_W+:GAIN_W]) |
      ({GAIN_W{next_select[LOOP_TEMP]}} & kp_source[LOOP_TEMP*GAIN_W+:GAIN_W]);
  wire [GAIN_W-1:0] next_ki =
      ({GAIN_W{next_select[LOOP_SUSTAINED]}} & ki[LOOP_SUSTAINED*GAIN_W+:GAIN_W]) |
      ({GAIN_W{next_select[LOOP_BURST]}} & ki[LOOP_BURST*GAIN_W+:GAIN_W]) |
      ({GAIN_W{next_select[LOOP_TEMP]}} & ki[LOOP_TEMP*GAIN_W+:GAIN_W]);
  wire [ERROR_W-1:0] next_kp_error =
      ({ERROR_W{next_select[LOOP_SUSTAINED]}} & kp_error_source[LOOP_SUSTAINED*ERROR_W+:ERROR_W]) |
      ({ERROR_W{next_select[LOOP_BURST]}} & kp_error_source[LOOP_BURST*ERROR_W+:ERROR_W]) |
      ({ERROR_W{next_select[LOOP_TEMP]}} & kp_error_source[LOOP_TEMP*ERROR_W+:ERROR_W]);
  wire [ERROR_W-1:0] next_ki_error =
      ({ERROR_W{next_select[LOOP_SUSTAINED]}} & error_next[LOOP_SUSTAINED*ERROR_W+:ERROR_W]) |
      ({ERROR_W{next_select[LOOP_BURST]}} & error_next[LOOP_BURST*ERROR_W+:ERROR_W]) |
      ({ERROR_W{next_select[LOOP_TEMP]}} & error_next[LOOP_TEMP*ERROR_W+:ERROR_W]);

  always @(posedge clk) begin
    kp_gain_reg  <= next_kp;
    ki_gain_reg  <= next_ki;
    kp_error_reg <= next_kp_error;
    ki_error_reg <= next_ki_error;
  end

  // MULTIPLIER STAGE 1: PARTIAL PRODUCTS
  // Each gain is split into bytes. A 16-bit signed error times an unsigned
  // byte always fits in 24 signed bits, so the top bit of each result is
  // dropped.
  wire signed [ERROR_W-1:0] kp_error = kp_error_reg;
  wire signed [ERROR_W-1:0] ki_error = ki_error_reg;
  wire signed [HALF_W:0] kp_gain_low = {1'b0, kp_gain_reg[0+:HALF_W]};
  wire signed [HALF_W:0] kp_gain_high = {1'b0, kp_gain_reg[HALF_W+:HALF_W]};
  wire signed [HALF_W:0] ki_gain_low = {1'b0, ki_gain_reg[0+:HALF_W]};
  wire signed [HALF_W:0] ki_gain_high = {1'b0, ki_gain_reg[HALF_W+:HALF_W]};

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PART_W:0] kp_low = kp_error * kp_gain_low;
  wire signed [PART_W:0] kp_high = kp_error * kp_gain_high;
  wire signed [PART_W:0] ki_low = ki_error * ki_gain_low;
  wire signed [PART_W:0] ki_high = ki_error * ki_gain_high;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PART_W-1:0] kp_low_reg;
  reg [PART_W-1:0] kp_high_reg;
  reg [PART_W-1:0] ki_low_reg;
  reg [PART_W-1:0] ki_high_reg;

  always @(posedge clk) begin
    kp_low_reg  <= kp_low[PART_W-1:0];
    kp_high_reg <= kp_high[PART_W-1:0];
    ki_low_reg  <= ki_low[PART_W-1:0];
    ki_high_reg <= ki_high[PART_W-1:0];
  end

  // MULTIPLIER STAGE 2: PRODUCTS
  // The whole product fits in 32 signed bits, so the sum is exact there.
  // The margin less p of the tracking value is formed beside it.
  wire signed [WIDE_W-1:0] kp_low_wide = {{(WIDE_W - PART_W) {kp_low_reg[PART_W-1]}}, kp_low_reg};
  wire signed [WIDE_W-1:0] kp_high_wide = {kp_high_reg[PART_W-1], kp_high_reg, {HALF_W{1'b0}}};

  reg [PROD_W-1:0] kp_product_reg;
  reg [PROD_W-1:0] ki_product_reg;
  reg signed [WIDE_W-1:0] margin_less_p_reg;  // (LOOP_MARGIN << 8) - p
  reg signed [WIDE_W-1:0] minus_p_reg;

  always @(posedge clk) begin
    kp_product_reg <= {{(PROD_W - PART_W) {kp_low_reg[PART_W-1]}}, kp_low_reg} +
        {kp_high_reg, {HALF_W{1'b0}}};
    ki_product_reg <= {{(PROD_W - PART_W) {ki_low_reg[PART_W-1]}}, ki_low_reg} +
        {ki_high_reg, {HALF_W{1'b0}}};
    margin_less_p_reg <= margin_fixed - kp_low_wide - kp_high_wide;
    minus_p_reg       <= -kp_low_wide - kp_high_wide;
  end

  wire signed [WIDE_W-1:0] kp_wide = {
    {(WIDE_W - PROD_W) {kp_product_reg[PROD_W-1]}}, kp_product_reg
  };
  wire signed [WIDE_W-1:0] ki_wide = {
    {(WIDE_W - PROD_W) {ki_product_reg[PROD_W-1]}}, ki_product_reg
  };

  // OUTPUT STAGE OPERANDS
  // The integrator of the next output and its distances to the limits are
  // registered one phase ahead. The integrators and limits hold still
  // through a run.
  reg [LOOP_INDEX_W-1:0] next_out_loop;

  always @(*) begin
    case (next_phase)
      PH_OUT_SUSTAINED: next_out_loop = LOOP_SUSTAINED;
      PH_OUT_BURST: next_out_loop = LOOP_BURST;
      default: next_out_loop = LOOP_TEMP;
    endcase
  end

  wire [INTEG_W-1:0] next_integ = integ_bus[next_out_loop*INTEG_W+:INTEG_W];
  wire signed [WIDE_W-1:0] next_integ_wide = {{(WIDE_W - INTEG_W) {1'b0}}, next_integ};

  reg [INTEG_W-1:0] out_integ_reg;
  reg signed [WIDE_W-1:0] integ_less_floor_reg;
  reg signed [WIDE_W-1:0] integ_less_ceiling_reg;
  reg signed [WIDE_W-1:0] integ_less_headroom_reg;  // burst integrator less H << 8

  wire signed [WIDE_W-1:0] burst_integ_wide = {
    {(WIDE_W - INTEG_W) {1'b0}}, integ_bus[LOOP_BURST*INTEG_W+:INTEG_W]
  };
  wire signed [WIDE_W-1:0] headroom_fixed = {{(WIDE_W - INTEG_W) {1'b0}}, headroom, {FRAC_W{1'b0}}};

  // The upper limits are taken one budget unit higher, so that a sum at or
  // above a limit plus one unit shows as a clear sign bit, with no reduction
  // of the whole budget bits after the add.
  localparam signed [WIDE_W-1:0] ONE_UNIT = {{(WIDE_W - FRAC_W - 1) {1'b0}}, 1'b1, {FRAC_W{1'b0}}};

  always @(posedge clk) begin
    out_integ_reg           <= next_integ;
    integ_less_floor_reg    <= next_integ_wide - floor_fixed;
    integ_less_ceiling_reg  <= next_integ_wide - ceiling_fixed - ONE_UNIT;
    integ_less_headroom_reg <= burst_integ_wide - headroom_fixed - ONE_UNIT;
  end

  // OUTPUT STAGE
  // One loop per cycle, in the phase its products arrive.
  reg [LOOP_INDEX_W-1:0] out_loop;
  reg out_active;

  always @(*) begin
    out_active = run_active;
    case (run_phase)
      PH_OUT_TEMP: out_loop = LOOP_TEMP;
      PH_OUT_SUSTAINED: out_loop = LOOP_SUSTAINED;
      PH_OUT_BURST: out_loop = LOOP_BURST;
      default: begin
        out_loop   = LOOP_TEMP;
        out_active = 1'b0;
      end
    endcase
  end

  wire signed [WIDE_W-1:0] out_integ_wide = {{(WIDE_W - INTEG_W) {1'b0}}, out_integ_reg};
  // Only the whole budget units of the sum are used, and only when it lies
  // between the limits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INTEG_W-1:0] out_sum = out_integ_reg + kp_product_reg[INTEG_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] out_to_floor = integ_less_floor_reg + kp_wide;
  wire signed [WIDE_W-1:0] out_to_ceiling = integ_less_ceiling_reg + kp_wide;
  wire out_below = out_to_floor[WIDE_W-1];
  wire out_above = !out_to_ceiling[WIDE_W-1];
  wire [BUDGET_W-1:0] out_value = out_below ? floor_sum :
                                  out_above ? ceiling_sum :
                                  out_sum[FRAC_W+:BUDGET_W];

  // H lies between F and C, so min(u, H) is (I + p) >>> 8 clamped to F and
  // H, and the compare with H runs beside those with the limits.
  wire signed [WIDE_W-1:0] out_to_headroom = integ_less_headroom_reg + kp_wide;
  wire out_over_headroom = !out_to_headroom[WIDE_W-1];
  wire [BUDGET_W-1:0] out_limited = out_below ? floor_sum :
                                    out_over_headroom ? headroom :
                                    out_sum[FRAC_W+:BUDGET_W];

  // The plain integrator update is prepared here, before the budget is
  // known.
  wire signed [WIDE_W-1:0] out_integ_sum = out_integ_wide + ki_wide;

  // CHIP BUDGET
  // The lowest output of the enabled loops, or C when none is enabled.
  wire [LOOPS*BUDGET_W-1:0] candidate;
  wire [BUDGET_W-1:0] lowest_first = (candidate[BUDGET_W+:BUDGET_W] < candidate[0+:BUDGET_W]) ?
      candidate[BUDGET_W+:BUDGET_W] : candidate[0+:BUDGET_W];
  wire [BUDGET_W-1:0] lowest = (candidate[2*BUDGET_W+:BUDGET_W] < lowest_first) ?
      candidate[2*BUDGET_W+:BUDGET_W] : lowest_first;
  wire [BUDGET_W-1:0] budget_next = (|loop_en) ? lowest : ceiling_sum;
  wire [LOOPS-1:0] selected_below;
  wire [LOOPS-1:0] at_budget;  // output at or below every candidate

  // A loop is at the budget when its output is at or below every
  // candidate. The compares start from the outputs, beside the tree.
  generate
    for (loop = 0; loop < LOOPS; loop = loop + 1) begin : g_candidate
      wire [LOOPS-1:0] at_or_below;

      assign candidate[loop*BUDGET_W+:BUDGET_W] =
          loop_en[loop] ? limited_bus[loop*BUDGET_W+:BUDGET_W] : {BUDGET_W{1'b1}};

      for (other = 0; other < LOOPS; other = other + 1) begin : g_other
        assign at_or_below[other] =
            limited_bus[loop*BUDGET_W+:BUDGET_W] <= candidate[other*BUDGET_W+:BUDGET_W];
      end

      assign at_budget[loop] = &at_or_below;
      assign selected_below[loop] = loop_en[loop] && below_bus[loop] && at_budget[loop];
    end
  endgenerate

  // TRACKING POINT
  // X is chosen with the budget. A plus the margin below B also means A is
  // below B, so the tracking value follows A whenever the applied sum falls
  // short, with or without the first condition. A plus the margin is
  // compared with each output beside the minimum tree, not behind it.
  wire [LOOPS-1:0] applied_below;

  generate
    for (loop = 0; loop < LOOPS; loop = loop + 1) begin : g_applied
      assign applied_below[loop] = !loop_en[loop] ||
          (applied_margin < {1'b0, limited_bus[loop*BUDGET_W+:BUDGET_W]});
    end
  endgenerate

  wire applied_short_next = (|loop_en) ? (&applied_below) : (applied_margin < {1'b0, ceiling_sum});

  // BURST TRACKING POINT
  // The burst loop tracks to min(B + LOOP_MARGIN, H). H less the margin
  // below B is found by comparing it with every output beside the minimum
  // tree, so no subtract follows the budget. H is written by cycle 35 and
  // the margin two cycles after the tick, so the difference is registered
  // at every cycle.
  reg [BUDGET_W:0] headroom_less_margin_reg;  // H - LOOP_MARGIN, top bit the borrow

  always @(posedge clk) begin
    headroom_less_margin_reg <= {1'b0, headroom} - {1'b0, loop_margin};
  end

  wire [LOOPS-1:0] headroom_near;

  generate
    for (loop = 0; loop < LOOPS; loop = loop + 1) begin : g_headroom_near
      assign headroom_near[loop] = !loop_en[loop] || headroom_less_margin_reg[BUDGET_W] ||
          (headroom_less_margin_reg[BUDGET_W-1:0] < limited_bus[loop*BUDGET_W+:BUDGET_W]);
    end
  endgenerate

  wire burst_to_headroom_next = (&headroom_near) && !applied_short_next;

  reg applied_short_reg;
  reg [BUDGET_W-1:0] track_point_reg;  // X
  reg [BUDGET_W-1:0] burst_point_reg;  // X, or H when H is under B plus the margin

  always @(posedge clk) begin
    if (run_active && run_phase == PH_BUDGET) begin
      applied_short_reg <= applied_short_next;
      track_point_reg   <= applied_short_next ? applied : budget_next;
      burst_point_reg   <= applied_short_next ? applied :
                           burst_to_headroom_next ? headroom : budget_next;
    end
  end

  wire signed [UPDATE_W-1:0] track_point = {
    {(UPDATE_W - BUDGET_W - FRAC_W) {1'b0}}, track_point_reg, {FRAC_W{1'b0}}
  };
  wire signed [UPDATE_W-1:0] burst_point = {
    {(UPDATE_W - BUDGET_W - FRAC_W) {1'b0}}, burst_point_reg, {FRAC_W{1'b0}}
  };

  // CLAMP STAGE ENABLE
  reg clamp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clamp_reg <= 1'b0;
    end else begin
      clamp_reg <= run_active && run_phase == PH_TRACK;
    end
  end

  generate
    for (loop = 0; loop < LOOPS; loop = loop + 1) begin : g_loop
      reg [INTEG_W-1:0] integ_reg;
      reg [BUDGET_W-1:0] output_reg;
      reg below_reg;
      reg signed [WIDE_W-1:0] integ_sum_reg;  // I + KI * e
      reg signed [WIDE_W-1:0] ki_reg;
      reg signed [WIDE_W-1:0] offset_reg;  // (LOOP_MARGIN << 8) - p, or -p at H
      reg signed [WIDE_W-1:0] minus_p_loop_reg;
      reg signed [UPDATE_W-1:0] update_reg;  // integrator before its clamp
      reg update_en_reg;  // the loop ran
      reg disabled_reg;

      // CANDIDATES
      always @(posedge clk) begin
        if (run_active && out_active && out_loop == loop) begin
          integ_sum_reg    <= out_integ_sum;
          ki_reg           <= ki_wide;
          offset_reg       <= margin_less_p_reg;
          minus_p_loop_reg <= minus_p_reg;
        end else if (run_active && run_phase == PH_BUDGET && loop == LOOP_BURST &&
                     burst_to_headroom_next) begin
          offset_reg <= minus_p_loop_reg;
        end
      end

      // TRACKING
      // The tracking value still integrates this run's error, so a loop held
      // at the operating point takes over once its error asks for less.
      wire track = (output_reg > budget_reg) || applied_short_reg;
      wire signed [UPDATE_W-1:0] loop_point = (loop == LOOP_BURST) ? burst_point : track_point;
      wire signed [UPDATE_W-1:0] track_sum = loop_point + {ki_reg[WIDE_W-1], ki_reg} +
          {offset_reg[WIDE_W-1], offset_reg};

      always @(posedge clk) begin
        if (run_active && run_phase == PH_TRACK) begin
          update_reg    <= track ? track_sum : {integ_sum_reg[WIDE_W-1], integ_sum_reg};
          update_en_reg <= loop_ran[loop];
          disabled_reg  <= !loop_en[loop];
        end
      end

      // CLAMP
      wire update_below = update_reg < floor_update;
      wire update_above = update_reg > ceiling_update;
      wire [INTEG_W-1:0] integ_next = update_below ? floor_fixed[INTEG_W-1:0] :
                                      update_above ? ceiling_fixed[INTEG_W-1:0] :
                                      update_reg[INTEG_W-1:0];

      // LOOP STATE
      always @(posedge clk) begin
        if (!rst_n) begin
          integ_reg  <= {RESET_CEILING, {FRAC_W{1'b0}}};
          output_reg <= RESET_CEILING;
          below_reg  <= 1'b0;
        end else if (clamp_reg) begin
          if (disabled_reg) begin
            integ_reg  <= ceiling_fixed[INTEG_W-1:0];
            output_reg <= ceiling_sum;
            below_reg  <= 1'b0;
          end else if (update_en_reg) begin
            integ_reg <= integ_next;
          end
        end else if (run_active && out_active && out_loop == loop && loop_ran[loop]) begin
          output_reg <= out_value;
          below_reg  <= out_below;
        end
      end

      // LIMITED OUTPUT
      if (loop == LOOP_BURST) begin : g_limited
        reg [BUDGET_W-1:0] limited_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            limited_reg <= RESET_CEILING;
          end else if (clamp_reg && disabled_reg) begin
            limited_reg <= ceiling_sum;
          end else if (run_active && out_active && out_loop == loop && loop_ran[loop]) begin
            limited_reg <= out_limited;
          end
        end

        assign limited_bus[loop*BUDGET_W+:BUDGET_W] = limited_reg;
      end else begin : g_unlimited
        assign limited_bus[loop*BUDGET_W+:BUDGET_W] = output_reg;
      end

      assign integ_bus[loop*INTEG_W+:INTEG_W] = integ_reg;
      assign below_bus[loop] = below_reg;
    end
  endgenerate

  // BUDGET OUTPUT
  always @(posedge clk) begin
    if (!rst_n) begin
      budget_reg       <= RESET_CEILING;
      budget_valid_reg <= 1'b0;
      floor_event_reg  <= 1'b0;
    end else begin
      budget_valid_reg <= run_active && run_phase == PH_BUDGET;
      floor_event_reg  <= run_active && run_phase == PH_BUDGET && (|selected_below);
      if (run_active && run_phase == PH_BUDGET) begin
        budget_reg <= budget_next;
      end
    end
  end

  assign chip_budget = budget_reg;
  assign budget_valid = budget_valid_reg;
  assign evt_power_floor = floor_event_reg;

endmodule
