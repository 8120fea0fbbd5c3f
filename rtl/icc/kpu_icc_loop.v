// Current averages and sustained PI loops of every plane on one shared, pipelined datapath.
module kpu_icc_loop #(
    parameter integer NUM_PLANES = 8
) (
    clk,
    rst_n,
    tick,
    plane_en,
    loop_en,
    cfg_shift,
    cfg_sustained,
    cfg_kp,
    cfg_ki,
    point0_ratio,
    point15_ratio,
    plane_hold,
    present_ratio,
    sample,
    valid,
    eligible,
    backoff,
    backoff_ceiling,
    backoff_flag,
    average,
    cap,
    cap_active,
    floor_set,
    run_busy
);

  `include "kpu_defs.vh"

  localparam integer FRAC_W = 8;
  localparam integer DIFF_W = ICC_AVERAGE_W + 1;  // signed sample less average
  localparam integer HALF_W = 8;  // gain bits of one partial product
  localparam integer PART_W = ICC_ERROR_W + HALF_W + 1;
  localparam integer INTEG_W = RATIO_W + FRAC_W;
  localparam integer SUM_W = 28;  // integrator plus product, signed
  localparam integer WHOLE_W = SUM_W - FRAC_W;
  localparam integer PLANE_INDEX_W = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;

  // RUN SCHEDULE
  // Settings are copied in cycle 1, and R0 and R15 in cycle 2, because the
  // accepted table takes a commit one cycle after the active registers.
  // Plane z enters the datapath in cycle 1 + 2z, plane 0 straight from the
  // held samples, and its average is written in cycle 2 + 2z. Its KI and
  // KP products follow each other through the multiplier, the integrator
  // is read in cycle 6 + 2z and written in cycle 8 + 2z, and every cap is
  // written in the last plane's cycle 8 + 2z. A back-off also lowers a cap
  // at once, outside the run.
  localparam integer LAST_ISSUE = 2 * NUM_PLANES - 1;
  localparam integer RUN_LENGTH = LAST_ISSUE + 7;
  localparam integer CYCLE_W = $clog2(RUN_LENGTH + 1);
  localparam [CYCLE_W-1:0] CYCLE_COPY = 1;
  localparam [CYCLE_W-1:0] CYCLE_TABLE = 2;
  localparam [CYCLE_W-1:0] CYCLE_LAST_ISSUE = LAST_ISSUE[CYCLE_W-1:0];
  localparam [CYCLE_W-1:0] CYCLE_LAST = RUN_LENGTH[CYCLE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire tick;

  // active settings
  input wire [NUM_PLANES-1:0] plane_en;
  input wire loop_en;
  input wire [ICC_SHIFT_W-1:0] cfg_shift;
  input wire [IMON_W-1:0] cfg_sustained;
  input wire [GAIN_W-1:0] cfg_kp;
  input wire [GAIN_W-1:0] cfg_ki;
  input wire [RATIO_W-1:0] point0_ratio;
  input wire [RATIO_W-1:0] point15_ratio;

  // planes
  input wire [NUM_PLANES-1:0] plane_hold;  // Held plane
  input wire [RATIO_W-1:0] present_ratio;  // P
  input wire [NUM_PLANES*IMON_W-1:0] sample;
  input wire [NUM_PLANES-1:0] valid;
  input wire [NUM_PLANES-1:0] eligible;
  input wire [NUM_PLANES-1:0] backoff;
  input wire [NUM_PLANES*RATIO_W-1:0] backoff_ceiling;
  input wire [NUM_PLANES-1:0] backoff_flag;

  output wire [NUM_PLANES*IMON_W-1:0] average;
  output wire [NUM_PLANES*RATIO_W-1:0] cap;
  output wire [NUM_PLANES-1:0] cap_active;
  output wire floor_set;
  output wire run_busy;

  genvar plane;

  // RUN SEQUENCE
  // A tick that comes while a run is under way is not taken, for the
  // averages as well as the loops.
  reg [CYCLE_W-1:0] run_cycle_reg;
  wire run_start;
  wire run_last;

  assign run_start = tick && (run_cycle_reg == {CYCLE_W{1'b0}});
  assign run_last  = (run_cycle_reg == CYCLE_LAST);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_cycle_reg <= {CYCLE_W{1'b0}};
    end else if (run_start) begin
      run_cycle_reg <= CYCLE_COPY;
    end else if (run_last) begin
      run_cycle_reg <= {CYCLE_W{1'b0}};
    end else if (run_cycle_reg != {CYCLE_W{1'b0}}) begin
      run_cycle_reg <= run_cycle_reg + 1'b1;
    end
  end

  // SETTINGS OF THE RUN
  reg [NUM_PLANES-1:0] run_en_reg;
  reg run_loop_en_reg;
  reg [NUM_PLANES-1:0] run_held_reg;
  reg [NUM_PLANES-1:0] run_backed_reg;  // back-off flag
  reg [RATIO_W-1:0] run_present_reg;  // P
  reg [NUM_PLANES-1:0] run_valid_reg;
  reg [NUM_PLANES-1:0] run_eligible_reg;
  reg [NUM_PLANES*IMON_W-1:0] run_sample_reg;
  reg [ICC_SHIFT_W-1:0] run_shift_reg;
  reg [IMON_W-1:0] run_sustained_reg;
  reg [GAIN_W-1:0] run_kp_reg;
  reg [GAIN_W-1:0] run_ki_reg;
  reg [RATIO_W-1:0] run_floor_reg;  // R0
  reg [RATIO_W-1:0] run_ceiling_reg;  // R15

  always @(posedge clk) begin
    if (!rst_n) begin
      run_en_reg <= {NUM_PLANES{1'b0}};
      run_loop_en_reg <= 1'b0;
      run_held_reg <= {NUM_PLANES{1'b0}};
      run_backed_reg <= {NUM_PLANES{1'b0}};
      run_present_reg <= {RATIO_W{1'b1}};
      run_valid_reg <= {NUM_PLANES{1'b0}};
      run_eligible_reg <= {NUM_PLANES{1'b0}};
    end else if (run_cycle_reg == CYCLE_COPY) begin
      run_en_reg <= plane_en;
      run_loop_en_reg <= loop_en;
      run_held_reg <= plane_hold;
      run_backed_reg <= backoff_flag;
      run_present_reg <= present_ratio;
      run_valid_reg <= valid;
      run_eligible_reg <= eligible;
    end
  end

  always @(posedge clk) begin
    if (run_cycle_reg == CYCLE_COPY) begin
      run_sample_reg <= sample;
      run_shift_reg <= cfg_shift;
      run_sustained_reg <= cfg_sustained;
      run_kp_reg <= cfg_kp;
      run_ki_reg <= cfg_ki;
    end
  end

  // The back-off takes R0 of the latest run, and the reset table's R0 and
  // R15 stand until the first run.
  always @(posedge clk) begin
    if (!rst_n) begin
      run_floor_reg   <= BOOT_RATIO;
      run_ceiling_reg <= BOOT_RATIO;
    end else if (run_cycle_reg == CYCLE_TABLE) begin
      run_floor_reg   <= point0_ratio;
      run_ceiling_reg <= point15_ratio;
    end
  end

  // A plane's average takes an eligible sample when the plane is enabled
  // and valid. Its loop runs when the loop is enabled as well and the plane
  // is not held, and a disabled loop is returned to R15. Any other plane
  // keeps its integrator and output.
  // A loop that the previous run found disabled, or that has had no run
  // since reset, starts from R15 << 8 and R15 of this run, so when it does
  // not run it is returned to R15 as a disabled loop is.
  reg  [NUM_PLANES-1:0] loop_ran_reg;
  wire [NUM_PLANES-1:0] run_average;
  wire [NUM_PLANES-1:0] run_loop;
  wire [NUM_PLANES-1:0] run_disabled;
  wire [NUM_PLANES-1:0] run_fresh;
  wire [NUM_PLANES-1:0] run_reset;

  assign run_average = run_en_reg & run_valid_reg & run_eligible_reg;
  assign run_loop = run_en_reg & {NUM_PLANES{run_loop_en_reg}} & run_valid_reg & ~run_held_reg;
  assign run_disabled = ~(run_en_reg &{NUM_PLANES{run_loop_en_reg}});
  assign run_fresh = ~loop_ran_reg;
  assign run_reset = run_disabled | (run_fresh & ~run_loop);

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_ran_reg <= {NUM_PLANES{1'b0}};
    end else if (run_last) begin
      loop_ran_reg <= ~run_disabled;
    end
  end

  // PLANE STATE BUSES
  wire [NUM_PLANES*ICC_AVERAGE_W-1:0] average_bus;
  wire [NUM_PLANES*INTEG_W-1:0] integ_bus;
  wire [NUM_PLANES*RATIO_W-1:0] output_bus;  // output that a run starts from

  // STAGE A: SAMPLE LESS AVERAGE
  wire issue_valid;
  wire [PLANE_INDEX_W-1:0] issue_plane;
  wire [NUM_PLANES*IMON_W-1:0] issue_samples;
  wire [ICC_AVERAGE_W-1:0] issue_average;
  wire [IMON_W-1:0] issue_sample;

  assign issue_valid   = run_cycle_reg[0] && (run_cycle_reg <= CYCLE_LAST_ISSUE);
  assign issue_plane   = run_cycle_reg[PLANE_INDEX_W:1];
  assign issue_samples = (run_cycle_reg == CYCLE_COPY) ? sample : run_sample_reg;
  assign issue_average = average_bus[issue_plane*ICC_AVERAGE_W+:ICC_AVERAGE_W];
  assign issue_sample  = issue_samples[issue_plane*IMON_W+:IMON_W];

  reg step_valid_reg;
  reg [PLANE_INDEX_W-1:0] step_plane_reg;
  reg [ICC_AVERAGE_W-1:0] step_average_reg;
  reg signed [DIFF_W-1:0] step_diff_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_valid_reg <= 1'b0;
      step_plane_reg <= {PLANE_INDEX_W{1'b0}};
    end else begin
      step_valid_reg <= issue_valid;
      step_plane_reg <= issue_plane;
    end
  end

  always @(posedge clk) begin
    step_average_reg <= issue_average;
    step_diff_reg <= {1'b0, issue_sample, {FRAC_W{1'b0}}} - {1'b0, issue_average};
  end

  // STAGE B: AVERAGE STEP
  // The step moves the average towards the sample, so the sum always fits
  // the average's own width and the sign bit of the step is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] step_shifted = step_diff_reg >>> run_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire step_update = step_valid_reg && run_average[step_plane_reg];
  wire [ICC_AVERAGE_W-1:0] step_next = step_update ? step_average_reg + step_shifted[ICC_AVERAGE_W-1:0] :
      step_average_reg;

  reg error_valid_reg;
  reg [PLANE_INDEX_W-1:0] error_plane_reg;
  reg [IMON_W-1:0] error_average_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_valid_reg <= 1'b0;
      error_plane_reg <= {PLANE_INDEX_W{1'b0}};
    end else begin
      error_valid_reg <= step_valid_reg;
      error_plane_reg <= step_plane_reg;
    end
  end

  always @(posedge clk) begin
    error_average_reg <= step_next[FRAC_W+:IMON_W];
  end

  // STAGE C: ERROR
  wire signed [ICC_ERROR_W-1:0] error = {1'b0, run_sustained_reg} - {1'b0, error_average_reg};

  reg operand_valid_reg;
  reg [PLANE_INDEX_W-1:0] operand_plane_reg;
  reg signed [ICC_ERROR_W-1:0] operand_error_reg;
  reg operand_backed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      operand_valid_reg <= 1'b0;
      operand_plane_reg <= {PLANE_INDEX_W{1'b0}};
    end else begin
      operand_valid_reg <= error_valid_reg;
      operand_plane_reg <= error_plane_reg;
    end
  end

  always @(posedge clk) begin
    operand_error_reg <= error;
    operand_backed_reg <= run_backed_reg[error_plane_reg];
  end

  // STAGE D: MULTIPLIER OPERANDS
  // The KI slot of a plane is loaded here and its KP slot in the next
  // cycle. Planes come every second cycle, so the two never meet. A plane
  // whose back-off flag the run took has its error limited to min(e, 0)
  // for both slots.
  reg mult_valid_reg;
  reg mult_kp_reg;  // slot holds the KP product
  reg [PLANE_INDEX_W-1:0] mult_plane_reg;
  reg [GAIN_W-1:0] mult_gain_reg;
  reg signed [ICC_ERROR_W-1:0] mult_error_reg;
  wire kp_issue = mult_valid_reg && !mult_kp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mult_valid_reg <= 1'b0;
      mult_kp_reg <= 1'b0;
      mult_plane_reg <= {PLANE_INDEX_W{1'b0}};
    end else begin
      mult_valid_reg <= operand_valid_reg || kp_issue;
      mult_kp_reg <= kp_issue;
      if (operand_valid_reg) begin
        mult_plane_reg <= operand_plane_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (operand_valid_reg) begin
      mult_gain_reg <= run_ki_reg;
    end else if (kp_issue) begin
      mult_gain_reg <= run_kp_reg;
    end
    if (operand_valid_reg) begin
      mult_error_reg <= (operand_backed_reg && !operand_error_reg[ICC_ERROR_W-1]) ?
          {ICC_ERROR_W{1'b0}} : operand_error_reg;
    end
  end

  // MULTIPLIER: PARTIAL PRODUCTS
  wire signed [HALF_W:0] gain_low = {1'b0, mult_gain_reg[0+:HALF_W]};
  wire signed [HALF_W:0] gain_high = {1'b0, mult_gain_reg[HALF_W+:HALF_W]};

  reg sum_valid_reg;
  reg sum_kp_reg;
  reg [PLANE_INDEX_W-1:0] sum_plane_reg;
  reg signed [PART_W-1:0] part_low_reg;
  reg signed [PART_W-1:0] part_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
      sum_kp_reg <= 1'b0;
      sum_plane_reg <= {PLANE_INDEX_W{1'b0}};
    end else begin
      sum_valid_reg <= mult_valid_reg;
      sum_kp_reg <= mult_kp_reg;
      sum_plane_reg <= mult_plane_reg;
    end
  end

  always @(posedge clk) begin
    part_low_reg  <= mult_error_reg * gain_low;
    part_high_reg <= mult_error_reg * gain_high;
  end

  // INTEGRATOR PLUS PRODUCT
  // The integrator and both partial products are added in carry-save form,
  // so the stage holds a single carry chain.
  // The KP slot adds the integrator that the KI slot read in the cycle
  // before, so both formulas start from the same integrator.
  reg  [INTEG_W-1:0] read_integ_reg;
  wire [INTEG_W-1:0] plane_integ = integ_bus[sum_plane_reg*INTEG_W+:INTEG_W];
  wire [INTEG_W-1:0] sum_integ = sum_kp_reg ? read_integ_reg : plane_integ;

  always @(posedge clk) begin
    read_integ_reg <= plane_integ;
  end

  // BOUND BELOW P
  // While P is below 255 a run's integrator and output are bounded by the
  // larger of P - 1 and their values at the integrator read. The bounds are
  // taken at the read, and the output's is set against R0 and R15 in the
  // cycle after, so that the clamp compares each candidate with them. A P
  // of 0 gives a limit of 0, which leaves the values before as the bound.
  wire run_bounded = ~&run_present_reg;
  wire [RATIO_W-1:0] run_limit = run_present_reg - {{(RATIO_W - 1) {1'b0}}, |run_present_reg};
  wire integ_read_valid = sum_valid_reg && !sum_kp_reg;
  wire [RATIO_W-1:0] plane_output = output_bus[sum_plane_reg*RATIO_W+:RATIO_W];

  reg [INTEG_W-1:0] bound_integ_reg;
  reg [RATIO_W-1:0] bound_output_reg;
  reg [RATIO_W-1:0] bound_floor_reg;  // min(R0, bound)
  reg [RATIO_W-1:0] bound_ceiling_reg;  // min(R15, bound)
  reg bound_under_reg;  // bound below R15

  always @(posedge clk) begin
    if (integ_read_valid) begin
      bound_integ_reg <= !run_bounded ? {INTEG_W{1'b1}} :
          (plane_integ[FRAC_W+:RATIO_W] < run_limit) ? {run_limit, {FRAC_W{1'b0}}} : plane_integ;
      bound_output_reg <= !run_bounded ? {RATIO_W{1'b1}} :
          (plane_output < run_limit) ? run_limit : plane_output;
    end
  end

  always @(posedge clk) begin
    bound_floor_reg <= (bound_output_reg < run_floor_reg) ? bound_output_reg : run_floor_reg;
    bound_ceiling_reg <= (bound_output_reg < run_ceiling_reg) ? bound_output_reg : run_ceiling_reg;
    bound_under_reg <= bound_output_reg < run_ceiling_reg;
  end

  wire [SUM_W-1:0] addend_integ = {{(SUM_W - INTEG_W) {1'b0}}, sum_integ};
  wire [SUM_W-1:0] addend_low = {{(SUM_W - PART_W) {part_low_reg[PART_W-1]}}, part_low_reg};
  wire [SUM_W-1:0] addend_high = {part_high_reg, {HALF_W{1'b0}}};
  wire [SUM_W-1:0] save_sum = addend_integ ^ addend_low ^ addend_high;
  wire [SUM_W-2:0] save_carry = (addend_integ[SUM_W-2:0] & addend_low[SUM_W-2:0]) |
      (addend_integ[SUM_W-2:0] & addend_high[SUM_W-2:0]) |
      (addend_low[SUM_W-2:0] & addend_high[SUM_W-2:0]);

  reg clamp_valid_reg;
  reg clamp_kp_reg;
  reg [PLANE_INDEX_W-1:0] clamp_plane_reg;
  reg signed [SUM_W-1:0] clamp_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clamp_valid_reg <= 1'b0;
      clamp_kp_reg <= 1'b0;
      clamp_plane_reg <= {PLANE_INDEX_W{1'b0}};
    end else begin
      clamp_valid_reg <= sum_valid_reg;
      clamp_kp_reg <= sum_kp_reg;
      clamp_plane_reg <= sum_plane_reg;
    end
  end

  always @(posedge clk) begin
    clamp_sum_reg <= save_sum + {save_carry, 1'b0};
  end

  // CLAMP
  // The KI slot gives the integrator, clamped to R0 << 8 and R15 << 8, and
  // the KP slot the output (I + p) >>> 8, clamped to R0 and R15.
  wire signed [SUM_W-1:0] floor_fixed = {{(SUM_W - INTEG_W) {1'b0}}, run_floor_reg, {FRAC_W{1'b0}}};
  wire signed [SUM_W-1:0] ceiling_fixed = {
    {(SUM_W - INTEG_W) {1'b0}}, run_ceiling_reg, {FRAC_W{1'b0}}
  };
  wire signed [WHOLE_W-1:0] ceiling_whole = {{(WHOLE_W - RATIO_W) {1'b0}}, run_ceiling_reg};
  wire signed [WHOLE_W-1:0] clamp_whole = clamp_sum_reg[SUM_W-1:FRAC_W];
  wire clamp_below = clamp_sum_reg < floor_fixed;
  wire integ_above = clamp_sum_reg > ceiling_fixed;
  wire output_above = clamp_whole > ceiling_whole;

  // Bound
  // Each candidate of the clamp is set against the bound beside the
  // clamp's own compares.
  wire signed [SUM_W-1:0] bound_fixed = {{(SUM_W - INTEG_W) {1'b0}}, bound_integ_reg};
  wire floor_over_bound = floor_fixed > bound_fixed;
  wire ceiling_over_bound = ceiling_fixed > bound_fixed;
  wire sum_over_bound = clamp_sum_reg > bound_fixed;
  wire [INTEG_W-1:0] integ_floor = floor_over_bound ? bound_integ_reg : floor_fixed[INTEG_W-1:0];
  wire [INTEG_W-1:0] integ_ceiling = ceiling_over_bound ? bound_integ_reg :
      ceiling_fixed[INTEG_W-1:0];
  wire [INTEG_W-1:0] integ_sum = sum_over_bound ? bound_integ_reg : clamp_sum_reg[INTEG_W-1:0];
  wire [INTEG_W-1:0] integ_clamped = clamp_below ? integ_floor :
      integ_above ? integ_ceiling : integ_sum;

  wire [RATIO_W-1:0] whole_clamped = clamp_sum_reg[FRAC_W+:RATIO_W];
  wire [RATIO_W-1:0] whole_bounded = (whole_clamped < bound_output_reg) ? whole_clamped :
      bound_output_reg;
  wire [RATIO_W-1:0] output_clamped = clamp_below ? bound_floor_reg :
      output_above ? bound_ceiling_reg : whole_bounded;

  // The output is below R15 when it lies under the ceiling, and the floor is
  // compared with R15 beside the clamp, so the flag needs no compare after
  // the select.
  wire floor_under_ceiling = run_floor_reg < run_ceiling_reg;
  wire output_under = bound_under_reg ||
      (clamp_below ? floor_under_ceiling : (clamp_whole < ceiling_whole));

  wire output_valid = clamp_valid_reg && clamp_kp_reg;
  wire output_floor = output_valid && run_loop[clamp_plane_reg] && clamp_below;

  reg write_valid_reg;
  reg [PLANE_INDEX_W-1:0] write_plane_reg;
  reg [INTEG_W-1:0] write_integ_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
      write_plane_reg <= {PLANE_INDEX_W{1'b0}};
    end else begin
      write_valid_reg <= clamp_valid_reg && !clamp_kp_reg;
      write_plane_reg <= clamp_plane_reg;
    end
  end

  always @(posedge clk) begin
    write_integ_reg <= run_reset[clamp_plane_reg] ? ceiling_fixed[INTEG_W-1:0] : integ_clamped;
  end

  // FLOOR FLAG
  reg floor_seen_reg;
  reg floor_set_reg;

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      floor_seen_reg <= 1'b0;
    end else if (output_floor) begin
      floor_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      floor_set_reg <= 1'b0;
    end else begin
      floor_set_reg <= run_last && (floor_seen_reg || output_floor);
    end
  end

  // PLANE STATE
  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_plane
      reg [ICC_AVERAGE_W-1:0] average_reg;
      reg [INTEG_W-1:0] integ_reg;
      reg integ_backed_reg;  // back-off since the integrator read
      reg output_backed_reg;  // back-off since the integrator read
      reg [RATIO_W-1:0] pending_reg;
      reg pending_active_reg;
      reg [RATIO_W-1:0] cap_reg;
      reg cap_active_reg;

      wire step_write = step_update && (step_plane_reg == plane);
      wire integ_read = sum_valid_reg && !sum_kp_reg && (sum_plane_reg == plane);
      wire run_writes = run_loop[plane] || run_reset[plane];
      wire integ_write = write_valid_reg && (write_plane_reg == plane) && run_writes;
      wire output_write = output_valid && (clamp_plane_reg == plane) && run_writes;

      // Average
      always @(posedge clk) begin
        if (!rst_n) begin
          average_reg <= {ICC_AVERAGE_W{1'b0}};
        end else if (step_write) begin
          average_reg <= step_next;
        end
      end

      // Back-off target
      // max(R0 << 8, min(I, ceiling << 8)), with R0 of the latest run
      wire [RATIO_W-1:0] ceiling = backoff_ceiling[plane*RATIO_W+:RATIO_W];
      wire [INTEG_W-1:0] ceiling_fixed_plane = {ceiling, {FRAC_W{1'b0}}};
      wire [INTEG_W-1:0] floor_fixed_plane = {run_floor_reg, {FRAC_W{1'b0}}};
      wire [RATIO_W-1:0] integ_whole = integ_reg[FRAC_W+:RATIO_W];
      wire ceiling_low = ceiling < run_floor_reg;
      wire integ_over = integ_whole >= ceiling;
      wire integ_low = integ_whole < run_floor_reg;
      wire [INTEG_W-1:0] backoff_integ = ceiling_low ? floor_fixed_plane :
          integ_over ? ceiling_fixed_plane : integ_low ? floor_fixed_plane : integ_reg;

      // Back-off window
      // Both flags are cleared by the integrator read, which has seen every
      // earlier back-off, and by the write that takes the back-off in.
      always @(posedge clk) begin
        if (!rst_n) begin
          integ_backed_reg  <= 1'b0;
          output_backed_reg <= 1'b0;
        end else begin
          if (integ_write) begin
            integ_backed_reg <= 1'b0;
          end else if (backoff[plane]) begin
            integ_backed_reg <= 1'b1;
          end else if (integ_read) begin
            integ_backed_reg <= 1'b0;
          end
          if (run_last) begin
            output_backed_reg <= 1'b0;
          end else if (backoff[plane]) begin
            output_backed_reg <= 1'b1;
          end else if (integ_read) begin
            output_backed_reg <= 1'b0;
          end
        end
      end

      wire output_backed = output_backed_reg || backoff[plane];

      // Integrator
      // A back-off that meets the run's write, or comes between the run's
      // read and write, keeps the lower of the two results. The run's result
      // is compared with each candidate of the back-off beside its select,
      // so no wide compare follows the ceiling's subtract.
      wire write_below_floor = write_integ_reg[FRAC_W+:RATIO_W] < run_floor_reg;
      wire write_below_ceiling = write_integ_reg[FRAC_W+:RATIO_W] < ceiling;
      wire write_below_integ = write_integ_reg < integ_reg;
      wire [INTEG_W-1:0] lower_floor = write_below_floor ? write_integ_reg : floor_fixed_plane;
      wire [INTEG_W-1:0] lower_ceiling = write_below_ceiling ? write_integ_reg :
          ceiling_fixed_plane;
      wire [INTEG_W-1:0] lower_integ = write_below_integ ? write_integ_reg : integ_reg;
      wire [INTEG_W-1:0] lower_backoff = ceiling_low ? lower_floor : integ_over ? lower_ceiling :
          integ_low ? lower_floor : lower_integ;
      wire [INTEG_W-1:0] run_integ = backoff[plane] ? lower_backoff :
          integ_backed_reg ? lower_integ : write_integ_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          integ_reg <= {BOOT_RATIO, {FRAC_W{1'b0}}};
        end else if (integ_write) begin
          integ_reg <= run_integ;
        end else if (backoff[plane]) begin
          integ_reg <= backoff_integ;
        end
      end

      // Backed-off output
      // min(u, lowered I >>> 8), with u compared with each candidate of the
      // lowered integrator beside its select
      wire cap_below_floor = cap_reg < run_floor_reg;
      wire cap_below_ceiling = cap_reg < ceiling;
      wire cap_below_integ = cap_reg < integ_whole;
      wire [RATIO_W-1:0] cap_floor = cap_below_floor ? cap_reg : run_floor_reg;
      wire [RATIO_W-1:0] cap_ceiling = cap_below_ceiling ? cap_reg : ceiling;
      wire [RATIO_W-1:0] cap_integ = cap_below_integ ? cap_reg : integ_whole;
      wire [RATIO_W-1:0] cap_lowered = ceiling_low ? cap_floor : integ_over ? cap_ceiling :
          integ_low ? cap_floor : cap_integ;
      wire [RATIO_W-1:0] cap_backed = backoff[plane] ? cap_lowered : cap_reg;
      wire lowered_active = cap_lowered < run_ceiling_reg;

      // Run output
      // Outputs wait in the pending registers until the last plane's is
      // ready, so that every cap changes in the run's last cycle. After a
      // back-off in the window the run keeps the lower of its bounded output
      // and the backed-off one. The last plane's output is compared with the
      // backed-off output for each candidate of the clamp, so the minimum
      // does not follow the clamp's wide compares.
      wire [RATIO_W-1:0] output_next = run_reset[plane] ? run_ceiling_reg : output_clamped;
      wire output_active = !run_reset[plane] && output_under;

      always @(posedge clk) begin
        if (!rst_n) begin
          pending_reg <= BOOT_RATIO;
          pending_active_reg <= 1'b0;
        end else if (output_write) begin
          pending_reg <= output_next;
          pending_active_reg <= output_active;
        end
      end

      wire backed_below_floor = cap_backed < bound_floor_reg;
      wire backed_below_ceiling = cap_backed < run_ceiling_reg;
      wire backed_below_bound = cap_backed < bound_ceiling_reg;
      wire backed_below_whole = cap_backed < whole_bounded;
      wire backed_below_pending = cap_backed < pending_reg;
      wire [RATIO_W-1:0] backed_floor = backed_below_floor ? cap_backed : bound_floor_reg;
      wire [RATIO_W-1:0] backed_ceiling = backed_below_ceiling ? cap_backed : run_ceiling_reg;
      wire [RATIO_W-1:0] backed_bound = backed_below_bound ? cap_backed : bound_ceiling_reg;
      wire [RATIO_W-1:0] backed_whole = backed_below_whole ? cap_backed : whole_bounded;
      wire [RATIO_W-1:0] backed_pending = backed_below_pending ? cap_backed : pending_reg;
      wire [RATIO_W-1:0] backed_output = run_reset[plane] ? backed_ceiling :
          clamp_below ? backed_floor : output_above ? backed_bound : backed_whole;

      wire [RATIO_W-1:0] run_output = output_write ? (output_backed ? backed_output : output_next) :
          output_backed ? backed_pending : pending_reg;
      wire run_active = (output_write ? output_active : pending_active_reg) ||
          (output_backed && backed_below_ceiling);

      // Cap
      // A plane that the run leaves alone keeps its output, and its flag is
      // judged again against the run's R15.
      wire [RATIO_W-1:0] cap_next = run_writes ? run_output : cap_backed;
      wire active_next = run_writes ? run_active : backed_below_ceiling;

      always @(posedge clk) begin
        if (!rst_n) begin
          cap_reg <= BOOT_RATIO;
          cap_active_reg <= 1'b0;
        end else if (run_last) begin
          cap_reg <= cap_next;
          cap_active_reg <= active_next;
        end else if (backoff[plane]) begin
          cap_reg <= cap_lowered;
          cap_active_reg <= lowered_active;
        end
      end

      assign average_bus[plane*ICC_AVERAGE_W+:ICC_AVERAGE_W] = average_reg;
      assign integ_bus[plane*INTEG_W+:INTEG_W] = run_fresh[plane] ?
          {run_ceiling_reg, {FRAC_W{1'b0}}} : integ_reg;
      assign output_bus[plane*RATIO_W+:RATIO_W] = run_fresh[plane] ? run_ceiling_reg : cap_reg;
      assign average[plane*IMON_W+:IMON_W] = average_reg[FRAC_W+:IMON_W];
      assign cap[plane*RATIO_W+:RATIO_W] = cap_reg;
      assign cap_active[plane] = cap_active_reg;
    end
  endgenerate

  assign floor_set = floor_set_reg;
  assign run_busy  = (run_cycle_reg != {CYCLE_W{1'b0}});

endmodule
