// Assertions of the control loop unit, bound into kpu_loop.
module kpu_loop_checker #(
    parameter int NUM_CORES = 128
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tick,
    input logic                   interval,
    input logic                   tick_taken,
    input logic                   interval_reg,
    input logic                   run_active,
    input logic [            2:0] run_phase,
    input logic                   pwr_valid,
    input logic [NUM_CORES*8-1:0] m_clk_ratio,
    input logic [  NUM_CORES-1:0] core_clk_en,
    input logic [NUM_CORES*8-1:0] usable_ratio,
    input logic [  NUM_CORES-1:0] core_window,
    input logic [            3:0] cfg_long_shift,
    input logic [           23:0] pwr_long,
    input logic [           23:0] cfg_pl_sustained,
    input logic [            9:0] cfg_temp_target,
    input logic [            9:0] chip_max,
    input logic                   chip_max_valid,
    input logic                   averages_taken,
    input logic                   temp_taken,
    input logic                   sustained_written,
    input logic [       3*16-1:0] error_reg,
    input logic [            7:0] unheld_count,
    input logic [           31:0] residual,
    input logic [           31:0] reference,
    input logic [           23:0] pwr_short,
    input logic [           23:0] pwr_dynamic,
    input logic [           23:0] pwr_leak,
    input logic [           23:0] cfg_pl_burst,
    input logic [            3:0] cfg_short_shift,
    input logic [            2:0] cfg_loop_en,
    input logic [            2:0] loop_en,
    input logic [NUM_CORES*8-1:0] cfg_core_min,
    input logic [NUM_CORES*8-1:0] cfg_core_max,
    input logic [            7:0] floor_ratio,
    input logic [           15:0] floor_sum,
    input logic [           15:0] ceiling_sum,
    input logic [           15:0] applied_reg,
    input logic [       3*24-1:0] integ_bus,
    input logic [       3*16-1:0] output_bus,
    input logic [           15:0] burst_limited,
    input logic                   headroom_start,
    input logic [            4:0] headroom_phase,
    input logic [           49:0] dividend,
    input logic [           33:0] divisor,
    input logic [           14:0] quotient,
    input logic                   saturated,
    input logic                   empty,
    input logic [           15:0] headroom,
    input logic [           15:0] cfg_kp_burst,
    input logic [           15:0] cfg_ki_burst,
    input logic [           15:0] cfg_loop_margin,
    input logic [            4:0] scale_phase,
    input logic [           15:0] burst_error,
    input logic [           15:0] kp_error,
    input logic [           15:0] ki_error,
    input logic [           31:0] kp_product,
    input logic [           15:0] chip_budget,
    input logic                   budget_valid,
    input logic                   evt_power_floor
);

  localparam int BudgetLatency = 40;
  localparam int TickGap = 41;  // a tick this far after the last taken one is taken
  localparam int HeadroomLatency = 35;  // tick to the new H, design notes, Control loops
  localparam int PhaseClamp = 25;  // headroom phase in which H is written
  localparam int PowerBound = 16;
  localparam int SettleCycles = 8;  // longer than any sum pipeline
  localparam int LoopBurst = 1;
  localparam int PhaseTrack = 6;  // the integrators are clamped in the next cycle
  localparam int PhaseSign = 23;  // burst error phase in which eb is written

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  logic [5:0] run;

  always_ff @(posedge clk) begin
    if (!rst_n) run <= '0;
    else if (run != '1) run <= run + 1'b1;
  end

  // BUDGET HANDSHAKE
  a_budget_after_tick :
  assert property (tick_taken |-> ##BudgetLatency budget_valid)
  else $error("no budget %0d cycles after a tick", BudgetLatency);

  a_budget_has_tick :
  assert property (run > BudgetLatency && budget_valid |-> $past(tick_taken, BudgetLatency))
  else $error("budget_valid without a tick %0d cycles earlier", BudgetLatency);

  a_budget_pulse :
  assert property (budget_valid |=> !budget_valid)
  else $error("budget_valid longer than one cycle");

  a_budget_held :
  assert property (run >= 2 && !budget_valid |-> $stable(chip_budget))
  else $error("chip_budget changed without budget_valid");

  a_power_in_time :
  assert property (tick_taken |-> ##[1:PowerBound] pwr_valid)
  else $error("no pwr_valid within %0d cycles of the tick", PowerBound);

  // TICKS TAKEN
  int since_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) since_taken <= TickGap;
    else if (tick_taken) since_taken <= 1;
    else if (since_taken < TickGap) since_taken <= since_taken + 1;
  end

  a_tick_taken :
  assert property (tick && since_taken >= TickGap |-> tick_taken)
  else $error("a tick %0d cycles after the last taken one was dropped", since_taken);

  a_tick_dropped :
  assert property (tick_taken |-> since_taken >= TickGap)
  else $error("a tick %0d cycles after the last taken one was taken", since_taken);

  // SETTINGS OF THE RUN
  // A run uses the configuration of the cycle after its tick. The accepted
  // V-F table takes a commit one cycle after the active copies, so R0 is
  // sampled one cycle later than the rest. Commits are 16 or more cycles
  // apart, so the core limits are the same in both cycles.
  logic taken_next, taken_later;
  logic [2:0] run_loop_en;
  longint run_pl_sustained, run_pl_burst, run_temp_target;
  longint run_kp_burst, run_ki_burst, run_loop_margin;
  int run_short_shift;
  logic [NUM_CORES*8-1:0] run_core_min, run_core_max;
  logic [7:0] run_floor_ratio;
  logic [15:0] run_floor, run_ceiling;

  always_ff @(posedge clk) begin
    taken_next  <= rst_n && tick_taken;
    taken_later <= rst_n && taken_next;
    if (!rst_n) begin
      run_loop_en <= 3'b000;
    end else if (taken_next) begin
      run_loop_en <= cfg_loop_en;
    end
    if (taken_next) begin
      run_pl_sustained <= cfg_pl_sustained;
      run_pl_burst     <= cfg_pl_burst;
      run_short_shift  <= cfg_short_shift;
      run_temp_target  <= cfg_temp_target;
      run_kp_burst     <= cfg_kp_burst;
      run_ki_burst     <= cfg_ki_burst;
      run_loop_margin  <= cfg_loop_margin;
      run_core_min     <= cfg_core_min;
      run_core_max     <= cfg_core_max;
    end
    if (taken_later) run_floor_ratio <= floor_ratio;
  end

  always_comb begin
    int floor_total, ceiling_total;
    floor_total   = 0;
    ceiling_total = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      int low, high, floor_value;
      low = run_core_min[8*core+:8];
      high = run_core_max[8*core+:8];
      floor_value = (low > run_floor_ratio) ? low : run_floor_ratio;
      floor_total += floor_value;
      ceiling_total += (high > floor_value) ? high : floor_value;
    end
    run_floor   = 16'(floor_total);
    run_ceiling = 16'(ceiling_total);
  end

  // The run's F and C come from adder trees a few cycles after the tick.
  // With ticks closer than 16 cycles, outside the specified range, a commit
  // at a dropped tick can reach them before they are taken, so such a run's
  // limits are not judged.
  logic run_limits_moved;
  logic [NUM_CORES*16+7:0] limits, limits_prev;

  assign limits = {cfg_core_min, cfg_core_max, floor_ratio};

  always_ff @(posedge clk) begin
    limits_prev <= limits;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || taken_next) run_limits_moved <= 1'b0;
    else if (since_taken >= 2 && since_taken <= 7 && limits != limits_prev)
      run_limits_moved <= 1'b1;
  end

  a_run_loop_en :
  assert property (run_active |-> loop_en == run_loop_en)
  else $error("run with LOOP_EN %b, %b after its tick", loop_en, run_loop_en);

  // BUDGET LIMITS
  // Outputs kept from an earlier interval may predate a change of the limits,
  // so the range is checked when every enabled loop ran at this tick.
  logic [2:0] loops_due;
  logic all_ran;

  assign loops_due = {interval_reg, 1'b1, interval_reg};
  assign all_ran   = (run_loop_en & ~loops_due) == 3'b000;

  a_budget_in_limits :
  assert property (budget_valid && all_ran && !run_limits_moved
      |-> chip_budget >= run_floor && chip_budget <= run_ceiling)
  else $error("budget %0d outside %0d to %0d", chip_budget, run_floor, run_ceiling);

  // A loop that did not run at this tick keeps the output and the below flag
  // of its last run, which may have been clamped to an earlier F.
  a_floor_with_budget :
  assert property (evt_power_floor
      |-> budget_valid && (!all_ran || run_limits_moved || chip_budget == run_floor))
  else $error("floor event with budget %0d, floor %0d", chip_budget, run_floor);

  a_budget_no_loop :
  assert property (budget_valid && run_loop_en == 3'b000 && !run_limits_moved
      |-> chip_budget == run_ceiling)
  else $error("budget %0d with no loop enabled, C %0d", chip_budget, run_ceiling);

  // REFERENCE SUMS
  // The tracking rule compares B with the usable sum A*, which counts a
  // held core at its own cap. U counts the cores whose window bit is clear.
  int floor_ref, ceiling_ref, applied_ref, usable_ref, unheld_ref, counted_ref;
  int applied_at_tick, usable_at_tick, unheld_at_tick, unheld_last_tick, counted_at_tick;

  always_comb begin
    floor_ref   = 0;
    ceiling_ref = 0;
    applied_ref = 0;
    usable_ref  = 0;
    unheld_ref  = 0;
    counted_ref = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      int low, high, floor_value;
      low = cfg_core_min[8*core+:8];
      high = cfg_core_max[8*core+:8];
      floor_value = (low > floor_ratio) ? low : floor_ratio;
      floor_ref += floor_value;
      ceiling_ref += (high > floor_value) ? high : floor_value;
      applied_ref += m_clk_ratio[8*core+:8];
      usable_ref += usable_ratio[8*core+:8];
      if (!core_window[core]) unheld_ref++;
      counted_ref += core_window[core] ? usable_ratio[8*core+:8] : m_clk_ratio[8*core+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unheld_last_tick <= NUM_CORES;
    end else if (tick) begin
      unheld_last_tick <= unheld_ref;
    end
    if (tick_taken) begin
      applied_at_tick <= applied_ref;
      usable_at_tick  <= usable_ref;
      unheld_at_tick  <= unheld_ref;
      counted_at_tick <= counted_ref;
    end
  end

  // The trees follow the active limits, and are checked once these have
  // been still for longer than the pipeline.
  int   quiet;
  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n || limits != limits_prev) quiet <= 0;
    else if (quiet < SettleCycles) quiet <= quiet + 1;
  end

  assign settled = quiet >= SettleCycles && limits == limits_prev;

  a_floor_sum :
  assert property (settled |-> floor_sum == floor_ref)
  else $error("floor sum %0d, expected %0d", floor_sum, floor_ref);

  a_ceiling_sum :
  assert property (settled |-> ceiling_sum == ceiling_ref)
  else $error("ceiling sum %0d, expected %0d", ceiling_sum, ceiling_ref);

  // A core whose window bit is clear was not held at the tick, so the run
  // counts it at its applied ratio.
  a_applied_sum :
  assert property (run_active && run_phase == 3'd0 |-> applied_reg == counted_at_tick)
  else $error("applied sum %0d, %0d at the tick with the held cores at their own caps",
              applied_reg, counted_at_tick);

  a_usable_sum :
  assert property (run_active && run_phase == 3'd0 |-> applied_reg == usable_at_tick)
  else $error("usable sum %0d, %0d at the tick", applied_reg, usable_at_tick);

  a_unheld_count :
  assert property (run_active && run_phase == 3'd0 |-> unheld_count == unheld_at_tick)
  else $error("U %0d, %0d at the tick", unheld_count, unheld_at_tick);

  a_no_hold_no_change :
  assert property (run_active && run_phase == 3'd0 && unheld_at_tick == NUM_CORES
      |-> unheld_count == NUM_CORES && applied_reg == applied_at_tick)
  else $error("U %0d and A* %0d with no core held, A %0d", unheld_count, applied_reg,
              applied_at_tick);

  // HEADROOM LIMIT
  // E and N are summed here without a pipeline, and H is formed from them
  // and from the inputs the headroom computation took at its start.
  localparam longint AllowMax = (longint'(1) << 25) - 1;

  longint enabled_ref, energy_acc, energy_ref;
  int count_acc, count_ref;

  always_comb begin
    enabled_ref = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (core_clk_en[core]) enabled_ref += m_clk_ratio[8*core+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_acc <= 0;
      count_acc  <= 0;
    end else if (tick) begin
      energy_ref <= energy_acc + enabled_ref;
      count_ref  <= count_acc + 1;
      energy_acc <= 0;
      count_acc  <= 0;
    end else begin
      energy_acc <= energy_acc + enabled_ref;
      count_acc  <= count_acc + 1;
    end
  end

  longint start_energy, start_short, start_dynamic, start_leak, start_limit;
  int start_count, start_shift;

  always_ff @(posedge clk) begin
    if (headroom_start) begin
      start_energy  <= energy_ref;
      start_count   <= count_ref;
      start_short   <= pwr_short;
      start_dynamic <= pwr_dynamic;
      start_leak    <= pwr_leak;
      start_limit   <= run_pl_burst;
      start_shift   <= run_short_shift;
    end
  end

  function automatic longint headroom_ref(input longint floor_budget, input longint ceiling_budget);
    longint allowance, net, quotient_ref;
    allowance = start_short + (start_limit - start_short) * (longint'(1) << start_shift);
    if (allowance < 0) allowance = 0;
    if (allowance > AllowMax) allowance = AllowMax;
    net = allowance - start_leak;
    if (net < 0) net = 0;
    if (start_dynamic == 0 || start_energy == 0) return ceiling_budget;
    quotient_ref = (start_energy * net) / (start_dynamic * start_count);
    if (quotient_ref < floor_budget) quotient_ref = floor_budget;
    if (quotient_ref > ceiling_budget) quotient_ref = ceiling_budget;
    return quotient_ref;
  endfunction

  // H is clamped to the F and C of its own run.
  logic headroom_written;

  always_ff @(posedge clk) begin
    headroom_written <= rst_n && headroom_phase == PhaseClamp;
  end

  // Ticks closer than 16 cycles are outside the power estimate's range, and
  // their averages may restart the computation.
  localparam int MinTickGap = 16;
  int since_tick, since_short_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_tick <= MinTickGap;
      since_short_gap <= 1000;
    end else begin
      since_tick <= tick ? 1 : (since_tick < MinTickGap ? since_tick + 1 : since_tick);
      if (tick && since_tick < MinTickGap) since_short_gap <= 0;
      else if (since_short_gap < 1000) since_short_gap <= since_short_gap + 1;
    end
  end

  a_headroom_in_time :
  assert property (tick_taken |-> ##HeadroomLatency
      (headroom_written || since_short_gap <= HeadroomLatency + MinTickGap))
  else $error("no headroom limit %0d cycles after a tick", HeadroomLatency);

  a_headroom_in_limits :
  assert property (headroom_written && !run_limits_moved
      |-> headroom >= run_floor && headroom <= run_ceiling)
  else $error("headroom %0d outside %0d to %0d", headroom, run_floor, run_ceiling);

  a_headroom_value :
  assert property (headroom_written && since_short_gap > HeadroomLatency + MinTickGap
      |-> longint'(headroom) == headroom_ref(run_floor, run_ceiling))
  else
    $error(
        "headroom %0d, expected %0d (E %0d, N %0d, S %0d, Pd %0d, Lk %0d)",
        headroom,
        headroom_ref(
            run_floor, run_ceiling
        ),
        start_energy,
        start_count,
        start_short,
        start_dynamic,
        start_leak
    );

  // The divider has taken every quotient bit in the clamp phase.
  a_quotient_saturation :
  assert property (headroom_phase == PhaseClamp
      |-> saturated == ((longint'(dividend) >> 15) >= longint'(divisor)))
  else $error("saturation %0d for dividend %0d and divisor %0d", saturated, dividend, divisor);

  a_quotient :
  assert property (headroom_phase == PhaseClamp && !saturated && !empty
      |-> longint'(quotient) == longint'(dividend) / longint'(divisor))
  else $error("quotient %0d of %0d / %0d", quotient, dividend, divisor);

  a_burst_limited :
  assert property (budget_valid && run_loop_en[LoopBurst]
      |-> burst_limited == ((output_bus[16*LoopBurst+:16] < headroom) ?
      output_bus[16*LoopBurst+:16] : headroom))
  else $error("burst output %0d, u %0d, H %0d", burst_limited, output_bus[16+:16], headroom);

  a_budget_under_headroom :
  assert property (budget_valid && run_loop_en[LoopBurst] |-> chip_budget <= headroom)
  else $error("budget %0d above the headroom limit %0d", chip_budget, headroom);

  // BURST ERROR IN BUDGET UNITS
  // The prediction is formed here from the averages as they arrive, and eb
  // from it, the averages and the window that the headroom computation took.
  localparam longint ErrorMax = (longint'(1) << 15) - 1;

  longint short_prev, start_predict;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_prev <= 0;
    end else if (pwr_valid) begin
      short_prev <= pwr_short;
    end
    if (headroom_start) begin
      start_predict <= (2 * longint'(pwr_short) > short_prev) ? 2 * longint'(pwr_short) - short_prev : 0;
    end
  end

  function automatic longint burst_error_ref();
    longint ep, magnitude, d;
    ep = start_limit - start_predict;
    if (ep > ErrorMax) ep = ErrorMax;
    if (ep < -ErrorMax - 1) ep = -ErrorMax - 1;
    if (ep == 0) return 0;
    d = start_short - start_leak;
    if (d <= 0 || start_energy == 0) return (ep > 0) ? ErrorMax : 0;
    magnitude = ((2 * start_energy * ((ep < 0) ? -ep : ep)) / (d * start_count) + 1) / 2;
    if (magnitude > ErrorMax) magnitude = ErrorMax;
    return (ep < 0) ? -magnitude : magnitude;
  endfunction

  // An error that asks for more acts with the unheld share of the cores.
  function automatic longint held_share(input longint error, input longint unheld);
    if (error <= 0) return error;
    return (error * unheld + NUM_CORES / 2) / NUM_CORES;
  endfunction

  function automatic longint burst_scaled_ref();
    return held_share(burst_error_ref(), longint'(unheld_count));
  endfunction

  logic error_written;

  always_ff @(posedge clk) begin
    error_written <= rst_n && scale_phase == PhaseSign;
  end

  // The averages of ticks closer than 16 cycles are outside the power
  // estimate's range, so the error of a run near such ticks is not judged,
  // as its headroom limit is not.
  a_burst_error_value :
  assert property (error_written && since_short_gap > HeadroomLatency + MinTickGap
      |-> longint'($signed(burst_error)) == burst_scaled_ref())
  else $error("burst error %0d, expected %0d (E %0d, N %0d, S %0d, Lk %0d, Sp %0d, PL_BURST %0d, U %0d)",
              $signed(burst_error), burst_scaled_ref(), start_energy, start_count, start_short,
              start_leak, start_predict, start_limit, unheld_count);

  // eb and e' are written two cycles ahead of H, before the run reads them
  a_burst_error_in_time :
  assert property (tick_taken |-> ##[1:HeadroomLatency-1]
      (error_written || since_short_gap <= HeadroomLatency + MinTickGap))
  else $error("no burst error %0d cycles after a tick", HeadroomLatency - 1);

  a_short_shift_range :
  assert property (cfg_short_shift >= 4'd4 && cfg_short_shift <= 4'd7)
  else $error("SHORT_SHIFT %0d outside 4 to 7", cfg_short_shift);

  // RESIDUAL OF THE LONG AVERAGE
  // d and Lr follow every tick of the power estimate, with the U and
  // LONG_SHIFT of that tick. Ticks closer than 16 cycles are outside the
  // range of the power path, so the model restarts from the RTL after one.
  localparam longint FixedMax = (longint'(1) << 32) - 1;

  longint residual_ref, reference_ref, residual_next, reference_next;
  int shift_at_tick;
  logic residual_due, residual_check;

  always_comb begin
    longint long_fixed;
    long_fixed = longint'(pwr_long) <<< 8;
    residual_next = residual_ref;
    reference_next = reference_ref;
    if (unheld_last_tick == NUM_CORES) begin
      residual_next = residual_ref - ((residual_ref + (longint'(1) << shift_at_tick) - 1) >>>
          shift_at_tick);
      reference_next = long_fixed + residual_next;
      if (reference_next > FixedMax) reference_next = FixedMax;
    end else begin
      residual_next = reference_ref - long_fixed;
      if (residual_next < 0) residual_next = 0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      residual_ref  <= 0;
      reference_ref <= 0;
      shift_at_tick <= 0;
      residual_due  <= 1'b0;
      residual_check <= 1'b0;
    end else begin
      if (tick) shift_at_tick <= cfg_long_shift;
      residual_due   <= pwr_valid;
      residual_check <= residual_due && since_short_gap > 2 * MinTickGap;
      if (since_short_gap <= 2 * MinTickGap) begin
        residual_ref  <= residual;
        reference_ref <= reference;
      end else if (pwr_valid) begin
        residual_ref  <= residual_next;
        reference_ref <= reference_next;
      end
    end
  end

  a_residual_value :
  assert property (residual_check
      |-> longint'(residual) == residual_ref && longint'(reference) == reference_ref)
  else $error("residual %0d and reference %0d, expected %0d and %0d", residual, reference,
              residual_ref, reference_ref);

  a_residual_decays :
  assert property (pwr_valid && unheld_last_tick == NUM_CORES |=> residual <= $past(residual))
  else $error("residual rose from %0d to %0d with every core unheld", $past(residual), residual);

  // SCALED ERRORS
  // The sustained error drops the part that the residual explains, and
  // scales the rest of an upward error by U / N while any core was held.
  function automatic longint sustained_ref(input longint error, input longint excess,
                                           input longint unheld);
    longint kept;
    if (error <= 0) return error;
    kept = error - excess;
    if (kept < 0) kept = 0;
    if (unheld == NUM_CORES) return kept;
    return kept + ((error - kept) * unheld + NUM_CORES / 2) / NUM_CORES;
  endfunction

  function automatic longint saturate16(input longint value);
    if (value > ErrorMax) return ErrorMax;
    if (value < -ErrorMax - 1) return -ErrorMax - 1;
    return value;
  endfunction

  longint sustained_expected, temp_at_tick, temp_expected;
  logic sustained_check, sustained_upward, temp_upward;

  always_ff @(posedge clk) begin
    if (averages_taken) begin
      sustained_expected <= sustained_ref(
          saturate16(run_pl_sustained - longint'(pwr_long)),
          residual_next >>> 8, unheld_last_tick);
      sustained_upward <= run_pl_sustained > longint'(pwr_long);
    end
    sustained_check <= rst_n && sustained_written && since_short_gap > 2 * MinTickGap;
    if (tick_taken) temp_at_tick <= chip_max_valid ? chip_max : 10'd1023;
    if (temp_taken) begin
      temp_expected <= held_share(run_temp_target - temp_at_tick,
                                  longint'(unheld_count));
      temp_upward <= run_temp_target > temp_at_tick;
    end
  end

  a_sustained_error_scaled :
  assert property (sustained_check
      |-> longint'($signed(error_reg[15:0])) == sustained_expected)
  else $error("sustained error %0d, expected %0d (U %0d, d %0d)", $signed(error_reg[15:0]),
              sustained_expected, unheld_count, residual);

  a_temp_error_scaled :
  assert property (run_active && run_phase == 3'd0
      |-> longint'($signed(error_reg[32+:16])) == temp_expected)
  else $error("temperature error %0d, expected %0d (U %0d)", $signed(error_reg[32+:16]),
              temp_expected, unheld_count);

  // A chip-wide event holds every core, so no upward error acts.
  a_no_upward_error_all_held :
  assert property (error_written && unheld_count == 8'd0 |-> $signed(burst_error) <= 0)
  else $error("upward burst error %0d with every core held", $signed(burst_error));

  a_no_upward_temp_all_held :
  assert property (run_active && run_phase == 3'd0 && unheld_count == 8'd0
      |-> $signed(error_reg[32+:16]) <= 0)
  else $error("upward temperature error %0d with every core held", $signed(error_reg[32+:16]));

  // MULTIPLIER OPERANDS
  // Each loop's operands are registered in the phase before its issue phase
  // (temperature 0, sustained 1, burst 2). Both terms take e', except that a
  // run with U below N and an upward error keeps the KP term of the loop's
  // last run with U of N.
  localparam int PhaseIssueBurst = 2;

  logic operand_due, operand_held;
  logic [2:0] upward;  // e above 0, per loop
  longint ki_expected;

  always_comb begin
    upward[0] = sustained_upward;
    upward[LoopBurst] = burst_error_ref() > 0;
    upward[2] = temp_upward;
    operand_due = run_active && run_phase <= PhaseIssueBurst &&
        since_short_gap > HeadroomLatency + MinTickGap;
    case (run_phase)
      3'd0: begin
        ki_expected  = temp_expected;
        operand_held = upward[2];
      end
      3'd1: begin
        ki_expected  = longint'($signed(error_reg[15:0]));
        operand_held = upward[0];
      end
      default: begin
        ki_expected  = burst_scaled_ref();
        operand_held = upward[LoopBurst];
      end
    endcase
    operand_held = operand_held && unheld_count < NUM_CORES;
  end

  a_proportional_error :
  assert property (operand_due && !operand_held |-> longint'($signed(kp_error)) == ki_expected)
  else $error("KP operand %0d in run phase %0d, expected e' %0d (U %0d)", $signed(kp_error),
              run_phase, ki_expected, unheld_count);

  a_integral_error :
  assert property (operand_due |-> longint'($signed(ki_error)) == ki_expected)
  else $error("KI operand %0d in run phase %0d, expected e' %0d (U %0d)", $signed(ki_error),
              run_phase, ki_expected, unheld_count);

  // HELD PROPORTIONAL TERM
  // Each loop's KP product is registered in its output phase (temperature 2,
  // sustained 3, burst 4). A run with U of N records it, and a disabled loop
  // holds 0.
  localparam int PhaseOutTemp = 2;
  localparam int PhaseOutBurst = 4;

  logic product_due, product_ran, product_held;
  int product_loop;
  longint held_term[3];

  always_comb begin
    case (run_phase)
      3'd2: product_loop = 2;
      3'd3: product_loop = 0;
      default: product_loop = LoopBurst;
    endcase
    product_due = run_active && run_phase >= PhaseOutTemp && run_phase <= PhaseOutBurst;
    product_ran = product_due && run_loop_en[product_loop] &&
        (product_loop == LoopBurst || interval_reg);
    product_held = product_ran && unheld_count < NUM_CORES && upward[product_loop] &&
        since_short_gap > HeadroomLatency + MinTickGap;
  end

  always_ff @(posedge clk) begin
    for (int loop = 0; loop < 3; loop++) begin
      if (!rst_n || !run_loop_en[loop]) held_term[loop] <= 0;
      else if (product_ran && product_loop == loop && unheld_count == NUM_CORES)
        held_term[loop] <= longint'($signed(kp_product));
    end
  end

  a_proportional_held :
  assert property (product_held |-> longint'($signed(kp_product)) == held_term[product_loop])
  else $error("KP term %0d of loop %0d with U %0d, expected the held term %0d",
              $signed($sampled(kp_product)), $sampled(product_loop), $sampled(unheld_count),
              $sampled(held_term[product_loop]));

  // LOOP STATE AFTER A RUN
  // The integrators are written in the cycle after the run, when the next
  // tick may already have replaced interval_reg, so the run's own copy is
  // kept. The settings of the run are still those of its tick then.
  logic tracked, updated, interval_run;

  always_ff @(posedge clk) begin
    tracked <= rst_n && run_active && run_phase == PhaseTrack;
    updated <= rst_n && tracked;
    if (run_active && run_phase == PhaseTrack) interval_run <= interval_reg;
  end

  // BURST TRACKING
  // Only the first tracking condition, against the usable sum A*, so the
  // burst loop tracks to min(B + LOOP_MARGIN, H). Its p is the held term
  // for an upward eb with U below N, and KP * e' otherwise.
  logic burst_tracked;
  longint burst_tracked_ref;

  function automatic longint burst_tracked_value();
    longint margin, proportional, value;
    margin = run_loop_margin;
    if (longint'(headroom) - chip_budget < margin) margin = longint'(headroom) - chip_budget;
    proportional = (unheld_count < NUM_CORES && upward[LoopBurst]) ? held_term[LoopBurst] :
        run_kp_burst * burst_scaled_ref();
    value = ((longint'(chip_budget) + margin) <<< 8) - proportional +
        run_ki_burst * burst_scaled_ref();
    if (value < (longint'(run_floor) <<< 8)) value = longint'(run_floor) <<< 8;
    if (value > (longint'(run_ceiling) <<< 8)) value = longint'(run_ceiling) <<< 8;
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (run_active && run_phase == PhaseTrack) begin
      burst_tracked <= run_loop_en[LoopBurst] && output_bus[16*LoopBurst+:16] > chip_budget &&
          longint'(usable_at_tick) + run_loop_margin >= chip_budget;
      burst_tracked_ref <= burst_tracked_value();
    end
  end

  a_burst_tracked :
  assert property (updated && burst_tracked && !run_limits_moved
      |-> longint'(integ_bus[24*LoopBurst+:24]) == burst_tracked_ref)
  else $error("burst integrator %0d after tracking, expected %0d", integ_bus[24*LoopBurst+:24],
              burst_tracked_ref);

  // INTEGRATORS AND OUTPUTS
  // One bit per loop, formed at module scope.
  logic [2:0] loops_ran, disabled_held, integ_inside, output_inside;

  always_comb begin
    for (int loop = 0; loop < 3; loop++) begin
      logic [23:0] integ;
      logic [15:0] loop_output;
      integ = integ_bus[24*loop+:24];
      loop_output = output_bus[16*loop+:16];
      loops_ran[loop] = run_loop_en[loop] && (loop == LoopBurst || interval_run);
      disabled_held[loop] = run_loop_en[loop] ||
          (integ == {run_ceiling, 8'h00} && loop_output == run_ceiling);
      integ_inside[loop] = !loops_ran[loop] ||
          (integ >= {run_floor, 8'h00} && integ <= {run_ceiling, 8'h00});
      output_inside[loop] = !loops_ran[loop] ||
          (loop_output >= run_floor && loop_output <= run_ceiling);
    end
  end

  a_disabled_at_ceiling :
  assert property (updated && !run_limits_moved |-> &disabled_held)
  else $error("disabled loops %b do not hold C %0d (I %h, outputs %h)", ~disabled_held,
              run_ceiling, integ_bus, output_bus);

  a_integrator_in_limits :
  assert property (updated && !run_limits_moved |-> &integ_inside)
  else $error("integrators of loops %b outside %0d to %0d (I %h)", ~integ_inside, run_floor,
              run_ceiling, integ_bus);

  a_output_in_limits :
  assert property (updated && !run_limits_moved |-> &output_inside)
  else $error("outputs of loops %b outside %0d to %0d (outputs %h)", ~output_inside, run_floor,
              run_ceiling, output_bus);

endmodule

bind kpu_loop kpu_loop_checker #(
    .NUM_CORES(NUM_CORES)
) u_loop_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tick(tick),
    .interval(interval),
    .tick_taken(tick_taken),
    .interval_reg(interval_reg),
    .run_active(run_active),
    .run_phase(run_phase),
    .pwr_valid(pwr_valid),
    .m_clk_ratio(m_clk_ratio),
    .core_clk_en(core_clk_en),
    .usable_ratio(usable_ratio),
    .core_window(core_window),
    .cfg_long_shift(cfg_long_shift),
    .pwr_long(pwr_long),
    .cfg_pl_sustained(cfg_pl_sustained),
    .cfg_temp_target(cfg_temp_target),
    .chip_max(chip_max),
    .chip_max_valid(chip_max_valid),
    .averages_taken(averages_taken),
    .temp_taken(u_hold.temp_start),
    .sustained_written(u_hold.sustained_written),
    .error_reg(error_reg),
    .unheld_count(8'(u_hold.run_count_reg)),
    .residual(u_hold.residual_reg),
    .reference(u_hold.reference_reg),
    .pwr_short(pwr_short),
    .pwr_dynamic(pwr_dynamic),
    .pwr_leak(pwr_leak),
    .cfg_pl_burst(cfg_pl_burst),
    .cfg_short_shift(cfg_short_shift),
    .cfg_loop_en(cfg_loop_en),
    .loop_en(loop_en_reg),
    .cfg_core_min(cfg_core_min),
    .cfg_core_max(cfg_core_max),
    .floor_ratio(floor_ratio),
    .floor_sum(floor_sum),
    .ceiling_sum(ceiling_sum),
    .applied_reg(applied_reg),
    .integ_bus(u_pi.integ_bus),
    .output_bus({u_pi.g_loop[2].output_reg, u_pi.g_loop[1].output_reg, u_pi.g_loop[0].output_reg}),
    .burst_limited(u_pi.g_loop[1].g_limited.limited_reg),
    .headroom_start(headroom_start),
    .headroom_phase(u_headroom.phase_reg),
    .dividend(u_headroom.dividend_reg),
    .divisor(u_headroom.divisor_reg),
    .quotient(u_headroom.quotient_reg),
    .saturated(u_headroom.saturated_reg),
    .empty(u_headroom.empty_reg),
    .headroom(headroom),
    .cfg_kp_burst(cfg_kp[16+:16]),
    .cfg_ki_burst(cfg_ki[16+:16]),
    .cfg_loop_margin(cfg_loop_margin),
    .scale_phase(u_scale.phase_reg),
    .burst_error(u_scale.burst_error),
    .kp_error(u_pi.kp_error_reg),
    .ki_error(u_pi.ki_error_reg),
    .kp_product(u_pi.kp_product_reg),
    .chip_budget(chip_budget),
    .budget_valid(budget_valid),
    .evt_power_floor(evt_power_floor)
);
