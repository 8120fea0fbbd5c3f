// Power and temperature control loops that turn the averages into the chip budget.
module kpu_loop #(
    parameter integer NUM_CORES = 128
) (
    clk,
    rst_n,
    tick,
    interval,
    pwr_valid,
    pwr_short,
    pwr_long,
    pwr_dynamic,
    pwr_leak,
    chip_max,
    chip_max_valid,
    m_clk_ratio,
    core_clk_en,
    usable_ratio,
    core_window,
    cfg_loop_en,
    cfg_pl_sustained,
    cfg_pl_burst,
    cfg_short_shift,
    cfg_long_shift,
    cfg_temp_target,
    cfg_kp,
    cfg_ki,
    cfg_loop_margin,
    cfg_core_min,
    cfg_core_max,
    floor_ratio,
    chip_budget,
    budget_valid,
    evt_power_floor
);

  `include "kpu_defs.vh"

  localparam integer LOOPS = 3;
  localparam integer LOOP_SUSTAINED = 0;
  localparam integer LOOP_BURST = 1;
  localparam integer LOOP_TEMP = 2;

  localparam integer ERROR_W = 16;
  localparam integer BUDGET_W = 16;
  localparam integer PREDICT_W = POWER_W + 1;  // 2 * PWR_SHORT - previous, at least 0
  localparam integer PHASE_W = 3;

  // SEQUENCE
  // A run starts 34 cycles after its tick, once the headroom limit of the
  // window is ready, and ends after seven phases. A tick that comes while a
  // run is under way is not taken.
  localparam integer STEP_W = 6;
  localparam [STEP_W-1:0] STEP_RUN = 6'd34;
  localparam [STEP_W-1:0] STEP_SETUP = STEP_RUN - 1'b1;  // A plus the margin, temperature e'
  localparam [STEP_W-1:0] STEP_LAST = STEP_RUN + 6'd6;
  localparam [PHASE_W-1:0] PHASE_BURST_ERROR = 3'd1;  // burst error taken from kpu_loop_scale

  localparam [TEMP_W-1:0] TEMP_NO_SENSOR = {TEMP_W{1'b1}};
  localparam integer DIFF_W = POWER_W + 3;
  localparam signed [DIFF_W-1:0] ERROR_MAX = 27'sd32767;
  localparam signed [DIFF_W-1:0] ERROR_MIN = -27'sd32768;

  // pipeline stages of kpu_loop_sum, eight inputs per stage
  function [STEP_W-1:0] sum_stages;
    input integer count;
    integer left;
    begin
      sum_stages = {STEP_W{1'b0}};
      left = count;
      while (left > 1 || sum_stages == {STEP_W{1'b0}}) begin
        left = (left + 7) / 8;
        sum_stages = sum_stages + 1'b1;
      end
    end
  endfunction

  localparam [STEP_W-1:0] STEP_APPLIED = sum_stages(NUM_CORES);
  localparam integer COUNT_W = $clog2(NUM_CORES) + 1;
  localparam [STEP_W-1:0] STEP_TEMP = STEP_SETUP - 6'd3;  // temperature error taken
  localparam [STEP_W-1:0] STEP_SETTINGS = 6'd1;  // configuration of the cycle after the tick

  // F and C are taken once the sums show R0 of a commit at the tick, which
  // enters the trees three cycles after the commit, behind the table check
  // and the R0 register. The limits of a commit at the next tick, 16 cycles
  // on at the earliest, leave the trees only after this step.
  localparam [STEP_W-1:0] STEP_LIMITS = STEP_APPLIED + 6'd3;

  input wire clk;
  input wire rst_n;
  input wire tick;
  input wire interval;

  // power estimate
  input wire pwr_valid;
  input wire [POWER_W-1:0] pwr_short;
  input wire [POWER_W-1:0] pwr_long;
  input wire [POWER_W-1:0] pwr_dynamic;  // Pd of the window
  input wire [POWER_W-1:0] pwr_leak;  // Lk of the window

  // chip temperature
  input wire [TEMP_W-1:0] chip_max;
  input wire chip_max_valid;

  // applied ratios and clock enables
  input wire [NUM_CORES*RATIO_W-1:0] m_clk_ratio;
  input wire [NUM_CORES-1:0] core_clk_en;

  // event hold from the resolver
  input wire [NUM_CORES*RATIO_W-1:0] usable_ratio;
  input wire [NUM_CORES-1:0] core_window;

  // active configuration
  input wire [LOOPS-1:0] cfg_loop_en;
  input wire [POWER_W-1:0] cfg_pl_sustained;
  input wire [POWER_W-1:0] cfg_pl_burst;
  input wire [3:0] cfg_short_shift;
  input wire [3:0] cfg_long_shift;
  input wire [TEMP_W-1:0] cfg_temp_target;
  input wire [LOOPS*GAIN_W-1:0] cfg_kp;
  input wire [LOOPS*GAIN_W-1:0] cfg_ki;
  input wire [GAIN_W-1:0] cfg_loop_margin;
  input wire [NUM_CORES*RATIO_W-1:0] cfg_core_min;
  input wire [NUM_CORES*RATIO_W-1:0] cfg_core_max;
  input wire [RATIO_W-1:0] floor_ratio;

  output wire [BUDGET_W-1:0] chip_budget;
  output wire budget_valid;
  output wire evt_power_floor;

  genvar core;

  function [ERROR_W-1:0] saturate_error;
    input signed [DIFF_W-1:0] difference;
    begin
      if (difference > ERROR_MAX) saturate_error = ERROR_MAX[ERROR_W-1:0];
      else if (difference < ERROR_MIN) saturate_error = ERROR_MIN[ERROR_W-1:0];
      else saturate_error = difference[ERROR_W-1:0];
    end
  endfunction

  // PER-CORE FLOORS AND CEILINGS
  // R0 is registered here first because it fans out to every core.
  reg [RATIO_W-1:0] floor_ratio_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      floor_ratio_reg <= BOOT_RATIO;
    end else begin
      floor_ratio_reg <= floor_ratio;
    end
  end

  wire [NUM_CORES*RATIO_W-1:0] core_floor;
  wire [NUM_CORES*RATIO_W-1:0] core_ceiling;

  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      wire [RATIO_W-1:0] core_min = cfg_core_min[core*RATIO_W+:RATIO_W];
      wire [RATIO_W-1:0] core_max = cfg_core_max[core*RATIO_W+:RATIO_W];
      wire [RATIO_W-1:0] floor_value = (core_min > floor_ratio_reg) ? core_min : floor_ratio_reg;

      assign core_floor[core*RATIO_W+:RATIO_W] = floor_value;
      assign core_ceiling[core*RATIO_W+:RATIO_W] = (core_max > floor_value) ? core_max : floor_value;
    end
  endgenerate

  // BUDGET SUMS
  wire [BUDGET_W-1:0] floor_sum;
  wire [BUDGET_W-1:0] ceiling_sum;
  wire [BUDGET_W-1:0] ratio_sum;

  kpu_loop_sum #(
      .NUM_INPUTS(NUM_CORES),
      .INPUT_W   (RATIO_W),
      .SUM_W     (BUDGET_W)
  ) u_floor_sum (
      .clk   (clk),
      .values(core_floor),
      .sum   (floor_sum)
  );

  kpu_loop_sum #(
      .NUM_INPUTS(NUM_CORES),
      .INPUT_W   (RATIO_W),
      .SUM_W     (BUDGET_W)
  ) u_ceiling_sum (
      .clk   (clk),
      .values(core_ceiling),
      .sum   (ceiling_sum)
  );

  kpu_loop_sum #(
      .NUM_INPUTS(NUM_CORES),
      .INPUT_W   (RATIO_W),
      .SUM_W     (BUDGET_W)
  ) u_ratio_sum (
      .clk   (clk),
      .values(usable_ratio),
      .sum   (ratio_sum)
  );

  // RUN SEQUENCE
  reg [STEP_W-1:0] step_reg;
  wire tick_taken = tick && (step_reg == {STEP_W{1'b0}});
  wire run_active = (step_reg >= STEP_RUN);
  wire [PHASE_W-1:0] run_phase = step_reg[PHASE_W-1:0] - STEP_RUN[PHASE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= {STEP_W{1'b0}};
    end else if (tick_taken) begin
      step_reg <= 6'd1;
    end else if (step_reg == STEP_LAST) begin
      step_reg <= {STEP_W{1'b0}};
    end else if (step_reg != {STEP_W{1'b0}}) begin
      step_reg <= step_reg + 1'b1;
    end
  end

  // SETTINGS OF THE RUN
  // Every setting is taken once per taken tick and held until the next one,
  // so a commit at a dropped tick leaves the run in progress alone.
  reg [LOOPS-1:0] loop_en_reg;
  reg [POWER_W-1:0] pl_sustained_reg;
  reg [POWER_W-1:0] pl_burst_reg;
  reg [3:0] short_shift_reg;
  reg [TEMP_W-1:0] temp_target_reg;
  reg [LOOPS*GAIN_W-1:0] kp_reg;
  reg [LOOPS*GAIN_W-1:0] ki_reg;
  reg [GAIN_W-1:0] loop_margin_reg;
  reg [BUDGET_W-1:0] floor_budget_reg;  // F
  reg [BUDGET_W-1:0] ceiling_budget_reg;  // C

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_en_reg <= {LOOPS{1'b0}};
    end else if (step_reg == STEP_SETTINGS) begin
      loop_en_reg <= cfg_loop_en;
    end
  end

  always @(posedge clk) begin
    if (step_reg == STEP_SETTINGS) begin
      pl_sustained_reg <= cfg_pl_sustained;
      pl_burst_reg     <= cfg_pl_burst;
      short_shift_reg  <= cfg_short_shift;
      temp_target_reg  <= cfg_temp_target;
      kp_reg           <= cfg_kp;
      ki_reg           <= cfg_ki;
      loop_margin_reg  <= cfg_loop_margin;
    end
    if (step_reg == STEP_LIMITS) begin
      floor_budget_reg   <= floor_sum;
      ceiling_budget_reg <= ceiling_sum;
    end
  end

  // TICK SAMPLES
  reg interval_reg;
  reg [TEMP_W-1:0] temp_reg;
  reg [BUDGET_W-1:0] applied_reg;
  reg [BUDGET_W:0] applied_margin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_reg <= 1'b0;
      temp_reg     <= TEMP_NO_SENSOR;
    end else if (tick_taken) begin
      interval_reg <= interval;
      temp_reg     <= chip_max_valid ? chip_max : TEMP_NO_SENSOR;
    end
  end

  // The usable sum of the tick's cycle leaves its pipeline in this step.
  always @(posedge clk) begin
    if (step_reg == STEP_APPLIED) begin
      applied_reg <= ratio_sum;
    end
    if (step_reg == STEP_SETUP) begin
      applied_margin_reg <= {1'b0, applied_reg} + {1'b0, loop_margin_reg};
    end
  end

  // ERRORS
  // The sustained error and the predicted short average are formed as the
  // averages arrive, so they are ready for the run even when pwr_valid comes
  // in its first cycle. The previous short average is the one of the window
  // before. The multiplier operand is loaded from the next value of each
  // error, so an error written in a phase is used in the next.
  reg [POWER_W-1:0] short_prev_reg;
  reg [PREDICT_W-1:0] predict_reg;
  reg [LOOPS*ERROR_W-1:0] error_reg;
  wire [LOOPS*ERROR_W-1:0] error_next;

  wire signed [DIFF_W-1:0] short_double = {2'b00, pwr_short, 1'b0};
  wire signed [DIFF_W-1:0] predict_diff = short_double - {3'b000, short_prev_reg};
  wire signed [DIFF_W-1:0] sustained_diff = {3'b000, pl_sustained_reg} - {3'b000, pwr_long};
  wire signed [DIFF_W-1:0] temp_diff = {{(DIFF_W - TEMP_W) {1'b0}}, temp_target_reg} -
                                        {{(DIFF_W - TEMP_W) {1'b0}}, temp_reg};

  wire [ERROR_W-1:0] sustained_error = saturate_error(sustained_diff);
  wire [ERROR_W-1:0] burst_error;  // e' in budget units, from kpu_loop_scale
  wire [ERROR_W-1:0] temp_error = saturate_error(temp_diff);
  wire burst_due = run_active && run_phase == PHASE_BURST_ERROR;

  // The averages of a dropped tick can arrive before or during a run, so
  // only those that come by STEP_AVERAGES_LAST, from the run's own tick, set
  // its errors and start its headroom limit. The previous short average
  // still follows every tick of the estimate.
  localparam [STEP_W-1:0] STEP_AVERAGES_LAST = 6'd11;

  wire averages_taken = pwr_valid && (step_reg != {STEP_W{1'b0}}) &&
      (step_reg <= STEP_AVERAGES_LAST);

  // EVENT HOLD
  // Every tick is delayed beside the sum pipelines, so the count of unheld
  // cores is sampled from the tick's own cycle for the residual, and held
  // for the run when the loops took the tick.
  reg [STEP_APPLIED-1:0] tick_delay_reg;
  wire [STEP_APPLIED-1:0] tick_delay_next;
  wire tick_sampled = tick_delay_reg[STEP_APPLIED-1];
  wire [COUNT_W-1:0] unheld_count;
  wire sustained_written;
  wire [ERROR_W-1:0] sustained_scaled;
  wire [ERROR_W-1:0] temp_scaled;
  wire [LOOPS-1:0] proportional_held;  // the run keeps the loop's held KP term

  generate
    if (STEP_APPLIED == 6'd1) begin : g_delay_one
      assign tick_delay_next = tick;
    end else begin : g_delay_line
      assign tick_delay_next = {tick_delay_reg[STEP_APPLIED-2:0], tick};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_delay_reg <= {STEP_APPLIED{1'b0}};
    end else begin
      tick_delay_reg <= tick_delay_next;
    end
  end

  kpu_loop_hold #(
      .NUM_CORES(NUM_CORES)
  ) u_hold (
      .clk              (clk),
      .rst_n            (rst_n),
      .tick             (tick),
      .tick_sampled     (tick_sampled),
      .run_sampled      (step_reg == STEP_APPLIED),
      .core_window      (core_window),
      .cfg_long_shift   (cfg_long_shift),
      .pwr_valid        (pwr_valid),
      .pwr_long         (pwr_long),
      .sustained_start  (averages_taken),
      .sustained_error  (sustained_error),
      .temp_start       (step_reg == STEP_TEMP),
      .temp_error       (temp_error),
      .unheld_count     (unheld_count),
      .sustained_written(sustained_written),
      .sustained_scaled (sustained_scaled),
      .sustained_held   (proportional_held[LOOP_SUSTAINED]),
      .temp_scaled      (temp_scaled),
      .temp_held        (proportional_held[LOOP_TEMP])
  );

  // The error registers hold e', which the KP and KI terms take.
  assign error_next[LOOP_SUSTAINED*ERROR_W+:ERROR_W] =
      sustained_written ? sustained_scaled : error_reg[LOOP_SUSTAINED*ERROR_W+:ERROR_W];
  assign error_next[LOOP_BURST*ERROR_W+:ERROR_W] =
      burst_due ? burst_error : error_reg[LOOP_BURST*ERROR_W+:ERROR_W];
  assign error_next[LOOP_TEMP*ERROR_W+:ERROR_W] =
      (step_reg == STEP_SETUP) ? temp_scaled : error_reg[LOOP_TEMP*ERROR_W+:ERROR_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      short_prev_reg <= {POWER_W{1'b0}};
    end else if (pwr_valid) begin
      short_prev_reg <= pwr_short;
    end
  end

  always @(posedge clk) begin
    error_reg <= error_next;
    if (averages_taken) begin
      predict_reg <= predict_diff[DIFF_W-1] ? {PREDICT_W{1'b0}} : predict_diff[PREDICT_W-1:0];
    end
  end

  // LOOPS THAT RUN
  wire [LOOPS-1:0] loop_due;

  assign loop_due[LOOP_SUSTAINED] = interval_reg;
  assign loop_due[LOOP_BURST] = 1'b1;
  assign loop_due[LOOP_TEMP] = interval_reg;

  // HEADROOM LIMIT
  // The computation takes 26 cycles, so averages after STEP_AVERAGES_LAST
  // could not finish it before the burst output of the run.
  localparam integer ENERGY_W = 25;

  wire headroom_start = averages_taken;
  wire [BUDGET_W-1:0] headroom;
  wire [ENERGY_W-1:0] window_energy;
  wire [TICK_W-1:0] window_count;

  kpu_loop_headroom #(
      .NUM_CORES(NUM_CORES)
  ) u_headroom (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .m_clk_ratio    (m_clk_ratio),
      .core_clk_en    (core_clk_en),
      .start          (headroom_start),
      .pwr_short      (pwr_short),
      .pwr_dynamic    (pwr_dynamic),
      .pwr_leak       (pwr_leak),
      .pl_burst       (pl_burst_reg),
      .short_shift    (short_shift_reg),
      .floor_sum      (floor_budget_reg),
      .ceiling_sum    (ceiling_budget_reg),
      .window_energy  (window_energy),
      .window_count   (window_count),
      .headroom       (headroom)
  );

  // BURST ERROR IN BUDGET UNITS
  // Started with the headroom limit, eb is ready by step 34 and read in
  // PHASE_BURST_ERROR.
  kpu_loop_scale #(
      .NUM_CORES(NUM_CORES)
  ) u_scale (
      .clk         (clk),
      .rst_n       (rst_n),
      .unheld_count(unheld_count),
      .start       (headroom_start),
      .pwr_short   (pwr_short),
      .pwr_leak    (pwr_leak),
      .predict     (predict_reg),
      .pl_burst    (pl_burst_reg),
      .energy      (window_energy),
      .count       (window_count),
      .burst_error (burst_error),
      .burst_held  (proportional_held[LOOP_BURST])
  );

  // PI DATAPATH
  kpu_loop_pi #(
      .NUM_CORES(NUM_CORES)
  ) u_pi (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_active       (run_active),
      .run_phase        (run_phase),
      .loop_en          (loop_en_reg),
      .loop_ran         (loop_en_reg & loop_due),
      .error_next       (error_next),
      .proportional_held(proportional_held),
      .unheld_full      (unheld_count[COUNT_W-1]),
      .kp               (kp_reg),
      .ki               (ki_reg),
      .loop_margin      (loop_margin_reg),
      .floor_sum        (floor_budget_reg),
      .ceiling_sum      (ceiling_budget_reg),
      .applied          (applied_reg),
      .applied_margin   (applied_margin_reg),
      .headroom         (headroom),
      .chip_budget      (chip_budget),
      .budget_valid     (budget_valid),
      .evt_power_floor  (evt_power_floor)
  );

endmodule
