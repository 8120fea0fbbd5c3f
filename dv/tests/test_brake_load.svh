// Tests of the loops across a power brake and its release ramp.

  // CONDITIONS
  localparam int BRAKE_LOAD_CAP = (16 << 8) | PWR_R0;                // duty 16, ratio of point 0
  localparam int BRAKE_LOAD_RAMP = (8 << 24) | (64 << 16) | 1;       // DUTY_STEP 8, STEP 64, PERIOD 1
  localparam int BRAKE_LOAD_TICKS = 20;
  localparam int BRAKE_LOAD_PHASE = 100;       // cycles after a tick at which the line falls
  localparam int BRAKE_LOAD_RAMP_TICKS = 12;   // watched for the ramp beyond the event
  localparam int BRAKE_LOAD_WATCH = 60;
  localparam int BRAKE_LOAD_TEMP_TARGET = 420; // above the die's steady temperature
  localparam int BRAKE_LOAD_KP_TEMP = 1024;
  localparam int BRAKE_LOAD_KI_TEMP = 256;

  // EVENT
  // The line is held low from `on_at` to `off_at`. The pin times, the end of
  // the ramp in the reference model and the loop runs in between are
  // returned.
  task automatic brake_load_event(input longint unsigned on_at, input longint unsigned off_at,
                                  input longint unsigned target, output longint unsigned asserted_at,
                                  output longint unsigned released_at, output longint unsigned ramp_end_at,
                                  output int runs, output int sustained_runs, output int applied_low,
                                  output bit centre_run, output int steps);
    longint unsigned seen_tick, stop;
    int unsigned ends_then, steps_then;
    bit asserted;

    asserted = 1'b0;
    asserted_at = 0;
    released_at = 0;
    ramp_end_at = 0;
    runs = 0;
    sustained_runs = 0;
    applied_low = -1;
    centre_run = 1'b0;
    ends_then = sb.model.ramp_ends;
    steps_then = sb.model.ramp_steps;
    seen_tick = pwr_model.last_tick_cycle;

    fork
      begin
        while (cycle + 1 < on_at) @(posedge clk);
        u_pwrbrk.hold_low();
        while (cycle + 1 < off_at) @(posedge clk);
        u_pwrbrk.hold_high();
      end
    join_none

    stop = off_at + longint'(BRAKE_LOAD_RAMP_TICKS) * PWR_TICK;
    forever begin
      @(posedge clk);
      if (!asserted && pwrbrk_n_i === 1'b0) begin
        asserted = 1'b1;
        asserted_at = cycle;
      end else if (asserted && released_at == 0 && pwrbrk_n_i === 1'b1) begin
        released_at = cycle;
      end
      if (released_at != 0 && sb.model.ramp_ends != ends_then) begin
        ramp_end_at = cycle;
        break;
      end

      // Loop runs from the assertion to the ramp's end
      if (pwr_model.last_tick_cycle != seen_tick) begin
        kpu_power_tick k;
        seen_tick = pwr_model.last_tick_cycle;
        void'(pwr_model.tick_before(seen_tick, k));
        if (asserted && k.ran) begin
          runs++;
          if (k.interval) sustained_runs++;
          if (k.cycle == target && k.interval) centre_run = 1'b1;
          if (applied_low < 0 || pwr_model.applied_sum < applied_low) applied_low = pwr_model.applied_sum;
        end
      end
      if (cycle > stop) begin
        tb_fail($sformatf("the brake's ramp had not ended %0d ticks after the release",
                          BRAKE_LOAD_RAMP_TICKS));
        ramp_end_at = cycle;
        break;
      end
    end
    steps = int'(sb.model.ramp_steps - steps_then);
    tb_info($sformatf("brake at the pin from cycle %0d to %0d, ramp of %0d steps ended at cycle %0d (%0d ticks after the release)",
                      asserted_at, released_at, steps, ramp_end_at,
                      (ramp_end_at - released_at) / PWR_TICK));
  endtask

  task automatic brake_load_setup(input int loop_en);
    reg_write(REG_BRAKE_CAP, BRAKE_LOAD_CAP);
    reg_write(REG_BRAKE_RAMP, BRAKE_LOAD_RAMP);
    if (loop_en[2]) begin
      reg_write(REG_TEMP_TARGET, BRAKE_LOAD_TEMP_TARGET);
      reg_write(REG_GAIN_TEMP, pwr_gain(BRAKE_LOAD_KP_TEMP, BRAKE_LOAD_KI_TEMP));
    end
    pwr_closed_loop_setup(4, loop_en);
    pwr_demand(0.0);
    pwr_watch(PWR_IDLE_TICKS);
    pwr_after_tick(100);
    pwr_demand(HOLD_DEMAND);
  endtask

  // Readings around the event and the budget across it.
  function automatic void brake_load_budget(input longint unsigned asserted_at, input longint unsigned ramp_end_at,
                                            input string what, output int last_before, output int first_after);
    real change;
    last_before = throttle_before(asserted_at);
    first_after = throttle_after(ramp_end_at);
    if (last_before < 0 || first_after < 0) begin
      tb_fail($sformatf("%s: no readings around the brake (asserted at %0d, ramp ended at %0d)", what,
                        asserted_at, ramp_end_at));
      return;
    end
    change = throttle_budget_pct(first_after, last_before);
    tb_info($sformatf("%s: budget %0d at cycle %0d before, %0d at cycle %0d after the ramp, PWR_LONG %0d and %0d, C %0d",
                      what, pwr_log[last_before].budget, pwr_log[last_before].cycle,
                      pwr_log[first_after].budget, pwr_log[first_after].cycle, pwr_log[last_before].long_avg,
                      pwr_log[first_after].long_avg, pwr_model.ceiling_budget()));
    pwr_measure_pct($sformatf("%s, budget change across the brake and its ramp in %% of C", what), change,
                    HOLD_BOUND);
  endfunction

  function automatic void brake_load_evidence(input string what, input int last_before, input int runs,
                                              input int applied_low, input int steps);
    tb_info($sformatf("%s: %0d loop runs from the assertion to the ramp's end, applied sum %0d before and %0d lowest",
                      what, runs, pwr_log[last_before].applied, applied_low));
    tb_check(runs > 0, $sformatf("%s: no loop run during the brake", what));
    tb_check(applied_low >= 0 && applied_low < pwr_log[last_before].applied,
             $sformatf("%s: the brake did not lower the applied sum %0d", what, pwr_log[last_before].applied));
    tb_check(steps > 0, $sformatf("%s: the model took no ramp step", what));
  endfunction

  // PWR_HOLD_BRAKE
  // Three ticks of brake centred on a tick at which the sustained loop runs,
  // at INTERVAL_TICKS 1 or 1,000 (+HOLD_INTERVAL).
  task automatic pwr_hold_brake();
    string what;
    int interval, after_ticks, count, last_before, first_after, runs, sustained_runs, applied_low, steps;
    longint unsigned target, asserted_at, released_at, ramp_end_at;
    bit centre_run;

    if (!$value$plusargs("HOLD_INTERVAL=%d", interval) || interval < 1 || interval > 1000) begin
      tb_fail("pwr_hold_brake needs +HOLD_INTERVAL from 1 to 1000");
      return;
    end
    what = $sformatf("3-tick brake, INTERVAL_TICKS %0d", interval);
    sb_start();
    brake_load_setup(3);

    // Settle at an interval of 1
    pwr_watch(40);
    count = 0;
    while (!hold_settled(10) && count < 200) begin
      pwr_watch(10);
      count += 10;
    end
    if (!hold_settled(10)) begin
      tb_fail($sformatf("PWR_LONG %0d did not settle within 2 %% of %0d before the brake",
                        pwr_log[$].long_avg, PWR_PL_SUSTAINED));
      pwr_closed_loop_stop();
      return;
    end
    tb_info($sformatf("settled after %0d ticks: PWR_LONG %0d, budget %0d, applied sum %0d",
                      pwr_log.size() - PWR_IDLE_TICKS, pwr_log[$].long_avg, pwr_log[$].budget,
                      pwr_log[$].applied));

    // Centre tick
    if (interval > 1) begin
      reg_write(REG_TIMEBASE, {6'd0, 10'(interval), 6'd0, 10'(PWR_TICK)});
      pwr_commit();
      target = pwr_model.last_tick_cycle + longint'(interval) * PWR_TICK;
      after_ticks = HOLD_AFTER_SLOW;
    end else begin
      pwr_after_tick(1);
      target = pwr_model.last_tick_cycle + 4 * PWR_TICK;
      after_ticks = HOLD_AFTER_FAST;
    end
    count = int'((target - pwr_model.last_tick_cycle) / PWR_TICK) + 2 + BRAKE_LOAD_RAMP_TICKS + after_ticks;
    tb_info($sformatf("brake centred on the tick at cycle %0d, INTERVAL_TICKS %0d", target, interval));

    fork
      pwr_watch(count);
      brake_load_event(target - HOLD_HALF, target + HOLD_HALF, target, asserted_at, released_at, ramp_end_at,
                       runs, sustained_runs, applied_low, centre_run, steps);
    join
    pwr_closed_loop_stop();

    // Reached case
    last_before = throttle_before(asserted_at);
    if (last_before < 0) begin
      tb_fail("no reading before the brake");
      return;
    end
    brake_load_evidence(what, last_before, runs, applied_low, steps);
    tb_check(centre_run && sustained_runs > 0, $sformatf("%s: no sustained run at the centre tick", what));

    // Budget across the event and PWR_LONG after the ramp
    brake_load_budget(asserted_at, ramp_end_at, what, last_before, first_after);
    if (first_after < 0) return;
    if (pwr_log.size() < first_after + after_ticks) begin
      tb_fail($sformatf("%s: only %0d readings after the ramp's end", what, pwr_log.size() - first_after));
      return;
    end
    if (interval == 1) begin
      throttle_check_settle(first_after, what, HOLD_SETTLE_BOUND);
    end else begin
      real worst;
      tb_info($sformatf("%s: PWR_LONG %0d at the first tick after the ramp, %0.2f %% off PL_SUSTAINED", what,
                        pwr_log[first_after].long_avg, hold_long_error(first_after)));
      worst = 0.0;
      for (int i = first_after + HOLD_DIP_TICKS - 1; i < first_after + after_ticks; i++)
        if (hold_long_error(i) > worst) worst = hold_long_error(i);
      pwr_measure_pct($sformatf("%s, worst PWR_LONG error from %0d to %0d ticks after the ramp", what,
                                HOLD_DIP_TICKS, after_ticks), worst, HOLD_BOUND);
    end
    pwr_watch_report(1'b1);
    sb_finish("pwr_hold_brake");
  endtask

  // PWR_BRAKE_LOAD
  // Every loop and the allocator, and a brake of 20 ticks.
  task automatic pwr_brake_load();
    string what;
    int last_before, first_after, runs, sustained_runs, applied_low, steps;
    longint unsigned on_at, asserted_at, released_at, ramp_end_at;
    bit centre_run;

    what = "20-tick brake with every loop";
    sb_start();
    brake_load_setup(7);
    pwr_watch(40);
    throttle_settle("before the brake");

    pwr_after_tick(0);
    on_at = pwr_model.last_tick_cycle + PWR_TICK + BRAKE_LOAD_PHASE;
    fork
      pwr_watch(2 + BRAKE_LOAD_TICKS + BRAKE_LOAD_RAMP_TICKS + BRAKE_LOAD_WATCH);
      brake_load_event(on_at, on_at + longint'(BRAKE_LOAD_TICKS) * PWR_TICK, 0, asserted_at, released_at,
                       ramp_end_at, runs, sustained_runs, applied_low, centre_run, steps);
    join
    pwr_closed_loop_stop();

    last_before = throttle_before(asserted_at);
    if (last_before < 0) begin
      tb_fail("no reading before the brake");
      return;
    end
    brake_load_evidence(what, last_before, runs, applied_low, steps);
    brake_load_budget(asserted_at, ramp_end_at, what, last_before, first_after);
    if (first_after < 0) return;
    if (pwr_log.size() < first_after + BRAKE_LOAD_WATCH) begin
      tb_fail($sformatf("%s: only %0d readings after the ramp's end", what, pwr_log.size() - first_after));
      return;
    end
    throttle_check_settle(first_after, what, HOLD_SETTLE_BOUND);
    pwr_measure_pct($sformatf("%s, worst PWR_SHORT over PL_BURST in the %0d ticks after the ramp", what,
                              BRAKE_LOAD_WATCH), pwr_worst_overshoot(first_after), THROTTLE_BURST);
    pwr_watch_report(1'b1);
    sb_finish("pwr_brake_load");
  endtask

  // PWR_BRAKE_BURST
  // The burst limit's conditions with the loop settled at the limit, then a
  // brake of 20 ticks.
  localparam int BRAKE_BURST_SHIFT = 4;
  localparam real BRAKE_BURST_STEP = 1.5;  // unconstrained power over PL_BURST
  localparam real BRAKE_BURST_REACH = 2.0; // % under PL_BURST that PWR_SHORT must reach

  task automatic pwr_brake_burst();
    string what;
    int a, last_before, from, first_after, runs, sustained_runs, applied_low, steps;
    longint limit;
    longint unsigned on_at, asserted_at, released_at, ramp_end_at;
    bit centre_run;
    real settled, worst;

    a = 1 << BRAKE_BURST_SHIFT;
    limit = longint'(real'(burst_unconstrained(1.0, 0)) / BRAKE_BURST_STEP + 0.5);
    tb_check(limit >= BURST_LIMIT_LOW && limit <= BURST_LIMIT_HIGH,
             $sformatf("PL_BURST %0d is outside the stated range", limit));
    what = "20-tick brake at the burst limit";
    sb_start();
    reg_write(REG_BRAKE_CAP, BRAKE_LOAD_CAP);
    reg_write(REG_BRAKE_RAMP, BRAKE_LOAD_RAMP);
    burst_setup(BRAKE_BURST_SHIFT, limit, 0);

    // Idle, then settle at the limit
    burst_demand(0.0);
    pwr_watch(4 * a);
    pwr_after_tick(0);
    burst_demand(1.0);
    pwr_watch(16 * a);
    settled = 100.0 * (real'(pwr_log[$].short_avg) - real'(limit)) / real'(limit);
    tb_info($sformatf("settled: PWR_SHORT %0d against PL_BURST %0d (%0.2f %%), budget %0d, C %0d",
                      pwr_log[$].short_avg, limit, settled, pwr_log[$].budget, pwr_model.ceiling_budget()));
    tb_check(settled <= BRAKE_BURST_REACH && settled >= -BRAKE_BURST_REACH,
             $sformatf("PWR_SHORT is %0.2f %% off PL_BURST before the brake", settled));

    // Brake and ramp
    pwr_after_tick(0);
    on_at = pwr_model.last_tick_cycle + PWR_TICK + BRAKE_LOAD_PHASE;
    fork
      pwr_watch(4 + BRAKE_LOAD_TICKS + BRAKE_LOAD_RAMP_TICKS + 32 * a);
      brake_load_event(on_at, on_at + longint'(BRAKE_LOAD_TICKS) * PWR_TICK, 0, asserted_at, released_at,
                       ramp_end_at, runs, sustained_runs, applied_low, centre_run, steps);
    join
    pwr_closed_loop_stop();

    last_before = throttle_before(asserted_at);
    if (last_before < 0) begin
      tb_fail("no reading before the brake");
      return;
    end
    brake_load_evidence(what, last_before, runs, applied_low, steps);

    // Overshoot from the release
    from = throttle_after(released_at);
    first_after = throttle_after(ramp_end_at);
    if (from < 0 || first_after < 0 || pwr_log.size() < first_after + 32 * a) begin
      tb_fail($sformatf("%s: fewer than %0d readings after the ramp's end", what, 32 * a));
      return;
    end
    tb_info($sformatf("%s: PWR_SHORT %0d at the first tick after the release, %0d after the ramp's end, budget %0d and %0d",
                      what, pwr_log[from].short_avg, pwr_log[first_after].short_avg, pwr_log[from].budget,
                      pwr_log[first_after].budget));
    worst = burst_overshoot(from, first_after + 32 * a - from, limit);
    pwr_measure_pct($sformatf("%s, SHORT_SHIFT %0d, worst PWR_SHORT over PL_BURST to %0d ticks after the ramp",
                              what, BRAKE_BURST_SHIFT, 32 * a), worst, BURST_BOUND);
    tb_check(worst >= -BRAKE_BURST_REACH,
             $sformatf("%s: PWR_SHORT peaked %0.2f %% under PL_BURST, so the burst limit never bound", what,
                       -worst));
    tb_info($sformatf("%s: PWR_SHORT %0d and budget %0d at the window's end", what,
                      pwr_log[first_after + 32 * a - 1].short_avg, pwr_log[first_after + 32 * a - 1].budget));
    pwr_watch_report(1'b1);
    sb_finish("pwr_brake_burst");
  endtask

  // DISPATCH
  task automatic dispatch_brake_load(input string name, output bit found);
    found = 1'b1;
    case (name)
      "pwr_hold_brake": pwr_hold_brake();
      "pwr_brake_load": pwr_brake_load();
      "pwr_brake_burst": pwr_brake_burst();
      default: found = 1'b0;
    endcase
  endtask
