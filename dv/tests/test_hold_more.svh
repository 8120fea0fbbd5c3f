// Tests of the hold at ticks that the loops drop and while the sustained loop settles.

  // DROPPED TICKS
  // At 40 cycles the loops drop every second tick. The caps of a run land 3
  // (small) to 10 (large) ticks after its tick there, so the window power
  // per budget unit is cut to 40/425 of the hold tests' by scaling the
  // limits and the leakage instead of the weights. With the hold tests'
  // window power the sustained loop's proportional term alone would be
  // unstable behind that lag. The sustained loop runs alone, because the
  // headroom limit has no stable point at a tick this short, and its margin
  // above C keeps tracking off, so no tick depends on the phase of a cap
  // switch.
  localparam int DROPPED_TICK = 40;
  localparam int DROPPED_MARGIN = 65535;     // above C
  localparam int DROPPED_TEMP_CODE = 300;    // every sensor, below THERM_T0
  localparam int DROPPED_IDLE = 64;
  localparam int DROPPED_STEADY = 20;
  localparam int DROPPED_SETTLE_LIMIT = 600;
  localparam int DROPPED_AFTER = 120;

  bit dropped_taken[$];  // loops took the tick of pwr_log[i]
  longint unsigned dropped_seen = 0;

  function automatic int dropped_scaled(input longint value);
    return int'((value * DROPPED_TICK + PWR_TICK / 2) / PWR_TICK);
  endfunction

  function automatic real dropped_long_error(input int i);
    real limit, e;
    limit = real'(dropped_scaled(PWR_PL_SUSTAINED));
    e = 100.0 * (real'(pwr_log[i].long_avg) - limit) / limit;
    return (e < 0.0) ? -e : e;
  endfunction

  function automatic bit dropped_steady(input int count);
    if (pwr_log.size() < count) return 1'b0;
    for (int i = pwr_log.size() - count; i < pwr_log.size(); i++)
      if (dropped_long_error(i) > HOLD_BOUND) return 1'b0;
    return 1'b1;
  endfunction

  // First model tick after `at`.
  function automatic bit dropped_tick_after(input longint unsigned at, output kpu_power_tick t);
    foreach (pwr_model.ticks[i])
      if (pwr_model.ticks[i].cycle > at) begin
        t = pwr_model.ticks[i];
        return 1'b1;
      end
    return 1'b0;
  endfunction

  // Reads the averages 14 cycles after every tick and CHIP_BUDGET 42 cycles
  // after it. The budget read comes after the next tick, so it is compared
  // with the latest taken tick that has reported.
  task automatic dropped_watch(input int count);
    repeat (count) begin
      longint unsigned t, at;
      pwr_reading r;
      kpu_power_tick k;
      while (pwr_model.last_tick_cycle <= dropped_seen) @(posedge clk);
      void'(dropped_tick_after(dropped_seen, k));
      t = k.cycle;
      dropped_seen = t;
      r.applied = pwr_model.applied_sum;
      while (cycle < t + PWR_AVG_DELAY) @(posedge clk);
      pwr_read_at(REG_PWR_SHORT, r.short_avg, at);
      pwr_compare("PWR_SHORT", r.short_avg, at, 0);
      pwr_read_at(REG_PWR_LONG, r.long_avg, at);
      pwr_compare("PWR_LONG", r.long_avg, at, 1);
      while (cycle < t + PWR_BUDGET_DELAY) @(posedge clk);
      pwr_read_at(REG_CHIP_BUDGET, r.budget, at);
      burst_check_read("CHIP_BUDGET", r.budget, at, 1'b1);
      r.cycle = t;
      r.ratio_sum = k.ratio_sum;
      r.cycles = k.cycles;
      r.leak = k.leak;
      r.headroom = k.headroom;
      if ($test$plusargs("PWR_TRACE"))
        $display("PWR_TRACE tick %0d ran %0d S %0d L %0d B %0d applied %0d H %0d", t, k.ran, r.short_avg,
                 r.long_avg, r.budget, r.applied, k.headroom);
      pwr_log.push_back(r);
      dropped_taken.push_back(k.ran);
    end
  endtask

  // Model record of the tick at `at`, with its hold state filled in.
  function automatic bit dropped_record(input longint unsigned at, output kpu_power_tick t);
    foreach (pwr_model.ticks[i])
      if (pwr_model.ticks[i].cycle == at) begin
        t = pwr_model.ticks[i];
        return 1'b1;
      end
    return 1'b0;
  endfunction

  task automatic dropped_setup();
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_CAP_PROCHOT, HOLD_CAP);
    pwr_base_config(DROPPED_TICK, 1);
    reg_write(REG_SENSOR_STALE, 32'd0);
    reg_write(REG_PWR_WEIGHT, {4{8'(PWR_WEIGHT_EACH)}});
    reg_write(REG_PWR_CTRL, pwr_ctrl(4, PWR_LONG_SHIFT, 1, 1'b1));
    reg_write(REG_PL_SUSTAINED, dropped_scaled(PWR_PL_SUSTAINED));
    reg_write(REG_PL_BURST, dropped_scaled(PWR_PL_BURST));
    reg_write(REG_GAIN_SUSTAINED, pwr_gain(pwr_kp_sustained, pwr_ki_sustained));
    reg_write(REG_GAIN_BURST, pwr_gain(pwr_kp_burst, pwr_ki_burst));
    reg_write(REG_LOOP_MARGIN, DROPPED_MARGIN);
    reg_write(REG_LEAK_GRID, {4'd0, 4'd5, 8'd0, 2'd0, 4'd6, 10'd160});
    for (int v = 0; v < 8; v++)
      for (int t = 0; t < 8; t++)
        reg_write(reg_leak_table(8 * v + t), dropped_scaled(2 * NUM_CORES / NUM_PLANES * (4 + 3 * t + v)));
    pwr_commit();
    dropped_seen = pwr_model.last_tick_cycle;
    u_sensors.send_all(DROPPED_TEMP_CODE);
    pwr_scaled = 1'b1;
    u_workload.set_scaling(1'b1);
  endtask

  // PWR_HOLD_DROPPED
  task automatic pwr_hold_dropped();
    longint unsigned centre, on_at, off_at;
    int count, reference, first, lowest, bad, unheld_lowest, residual_moves;
    kpu_power_tick k;
    real change;

    sb_start();
    dropped_setup();
    pwr_demand(0.0);
    dropped_watch(DROPPED_IDLE);
    pwr_after_tick(DROPPED_TICK / 2);
    pwr_demand(HOLD_DEMAND);

    // Settle
    count = 0;
    while (!dropped_steady(DROPPED_STEADY) && count < DROPPED_SETTLE_LIMIT) begin
      dropped_watch(10);
      count += 10;
    end
    if (!dropped_steady(DROPPED_STEADY)) begin
      tb_fail($sformatf("PWR_LONG %0d not within 2 %% of %0d for %0d ticks after %0d ticks", pwr_log[$].long_avg,
                        dropped_scaled(PWR_PL_SUSTAINED), DROPPED_STEADY, count));
      pwr_closed_loop_stop();
      sb_finish("pwr_hold_dropped");
      return;
    end
    tb_info($sformatf("settled after %0d ticks: PWR_LONG %0d against %0d, budget %0d, C %0d", count,
                      pwr_log[$].long_avg, dropped_scaled(PWR_PL_SUSTAINED), pwr_log[$].budget,
                      pwr_model.ceiling_budget()));

    // Event
    // Three ticks of PROCHOT_N, centred on the second taken tick from here,
    // with both edges in the middle of a window.
    centre = pwr_model.last_run_cycle + 4 * DROPPED_TICK;
    count = int'((centre - pwr_model.last_tick_cycle) / DROPPED_TICK) + 2 + DROPPED_AFTER;
    fork
      dropped_watch(count);
      begin
        while (cycle < centre - 3 * DROPPED_TICK / 2) @(posedge clk);
        u_prochot.other_drive(1'b1);
        @(posedge clk);
        while (prochot_n_i !== 1'b0) @(posedge clk);
        on_at = cycle;
        while (cycle < centre + 3 * DROPPED_TICK / 2) @(posedge clk);
        u_prochot.other_drive(1'b0);
        @(posedge clk);
        while (prochot_n_i !== 1'b1) @(posedge clk);
        off_at = cycle;
      end
    join
    pwr_closed_loop_stop();

    // Reached case
    tb_check(dropped_record(centre, k) && k.ran && k.interval,
             $sformatf("the loops did not take the tick at cycle %0d that the event spans", centre));
    reference = -1;
    first = -1;
    lowest = -1;
    unheld_lowest = NUM_CORES;
    residual_moves = 0;
    foreach (pwr_log[i]) begin
      if (dropped_taken[i] && pwr_log[i].cycle < on_at) reference = i;
      if (dropped_taken[i] && first < 0 && pwr_log[i].cycle > off_at) first = i;
      if (pwr_log[i].cycle > on_at && pwr_log[i].cycle < off_at + DROPPED_TICK &&
          (lowest < 0 || pwr_log[i].applied < lowest))
        lowest = pwr_log[i].applied;
      if (i > 0 && pwr_log[i].cycle > on_at && dropped_record(pwr_log[i].cycle, k)) begin
        kpu_power_tick previous;
        if (k.unheld < unheld_lowest) unheld_lowest = k.unheld;
        if (!k.ran && dropped_record(pwr_log[i-1].cycle, previous) && k.residual != previous.residual)
          residual_moves++;
      end
    end
    if (reference < 0 || first < 0) begin
      tb_fail($sformatf("no taken ticks around the event (asserted at %0d, released at %0d)", on_at, off_at));
      sb_finish("pwr_hold_dropped");
      return;
    end
    tb_info($sformatf("PROCHOT_N from cycle %0d to %0d around the taken tick at cycle %0d, applied sum %0d before and %0d lowest, U %0d lowest",
                      on_at, off_at, centre, pwr_log[reference].applied, lowest, unheld_lowest));
    tb_info($sformatf("%0d ticks dropped by the loops, residual moved at %0d dropped ticks after the assertion",
                      pwr_model.dropped_ticks, residual_moves));
    tb_check(lowest >= 0 && lowest < pwr_log[reference].applied, "the event did not lower the applied sum");
    tb_check(unheld_lowest < NUM_CORES, "no tick of the event saw a held core");
    tb_check(residual_moves > 0, "the residual never moved at a dropped tick");

    // Budget across the event
    change = 100.0 * (pwr_log[first].budget - pwr_log[reference].budget) / pwr_model.ceiling_budget();
    tb_info($sformatf("budget %0d at the taken tick at cycle %0d, %0d at the taken tick at cycle %0d, C %0d",
                      pwr_log[reference].budget, pwr_log[reference].cycle, pwr_log[first].budget,
                      pwr_log[first].cycle, pwr_model.ceiling_budget()));
    pwr_measure_pct("PROCHOT at dropped ticks, budget change across the event in % of C",
                    (change < 0.0) ? -change : change, HOLD_BOUND);

    // PWR_LONG after the release, counted in ticks of the estimate
    first = -1;
    foreach (pwr_log[i]) if (first < 0 && pwr_log[i].cycle > off_at) first = i;
    bad = first - 1;
    for (int i = first; i < pwr_log.size(); i++)
      if (dropped_long_error(i) > HOLD_BOUND) bad = i;
    tb_info($sformatf("PWR_LONG %0d at the first tick after the release, %0.2f %% off the limit",
                      pwr_log[first].long_avg, dropped_long_error(first)));
    tb_check(bad + 1 < pwr_log.size(), $sformatf("PWR_LONG outside 2 %% at the last of %0d ticks after the release",
                                                 pwr_log.size() - first));
    tb_measure("PROCHOT at dropped ticks, sustained settle, intervals after the release", bad + 1 - first,
               HOLD_SETTLE_BOUND, "intervals");
    pwr_watch_report(1'b1);
    sb_finish("pwr_hold_dropped");
  endtask

  // SETTLING
  localparam int SETTLING_LEAD = 10;  // intervals from the step to the window of the assertion
  localparam real SETTLING_DEMAND = 1.0;

  // PWR_HOLD_SETTLING
  // The demand falls from 1.6 to 1.0 times, so the sustained error asks
  // for more while a 3-tick PROCHOT_N pulse holds every core.
  task automatic pwr_hold_settling();
    longint unsigned on_at, off_at;
    int step_at, reference, first, bound, worst_index, unheld;
    real worst;
    string what;

    throttle_begin();
    pwr_after_tick(100);
    pwr_demand(THROTTLE_DEMAND);
    pwr_watch(40);
    throttle_settle("before the step");

    pwr_after_tick(100);
    step_at = pwr_log.size();
    pwr_demand(SETTLING_DEMAND);
    pwr_watch(SETTLING_LEAD - 1);
    fork
      pwr_watch(4 + THROTTLE_SETTLE + 10);
      throttle_pulse(3, PWR_TICK / 2, on_at, off_at);
    join
    pwr_closed_loop_stop();

    what = "3-tick PROCHOT while settling from 1.6 to 1.0";
    throttle_report_event(on_at, off_at, what);
    reference = throttle_before(on_at);
    first = throttle_after(off_at);
    if (reference < 0 || first < 0) begin
      tb_fail($sformatf("%s: no readings around the event", what));
      return;
    end
    unheld = throttle_lowest_unheld(reference + 1);
    tb_info($sformatf("%s: assertion %0d intervals after the step, PWR_LONG %0d (%0.2f %% off), U %0d lowest",
                      what, reference + 1 - step_at, pwr_log[reference].long_avg,
                      throttle_long_error(reference), unheld));
    tb_check(pwr_log[reference].long_avg < PWR_PL_SUSTAINED && throttle_long_error(reference) > THROTTLE_BAND,
             $sformatf("%s: the sustained loop had settled before the assertion", what));
    tb_check(unheld == 0, $sformatf("%s: U fell only to %0d", what, unheld));

    // Budget from the assertion to the first run after the release
    // The error asks for more, so the budget may rise; only a fall is bounded.
    worst = 0.0;
    worst_index = reference;
    for (int i = reference + 1; i <= first; i++) begin
      real fall;
      fall = 100.0 * (pwr_log[reference].budget - pwr_log[i].budget) / pwr_model.ceiling_budget();
      if (fall > worst) begin
        worst = fall;
        worst_index = i;
      end
    end
    tb_info($sformatf("%s: budget %0d before, %0d at the first run after the release, lowest %0d, C %0d",
                      what, pwr_log[reference].budget, pwr_log[first].budget, pwr_log[worst_index].budget,
                      pwr_model.ceiling_budget()));
    pwr_measure_pct($sformatf("%s, budget fall through the event in %% of C", what), worst, THROTTLE_BAND);
    throttle_check_burst(first, what);

    // Settling counted from the step, bounded at 50 intervals after the release
    bound = first - step_at + THROTTLE_SETTLE;
    throttle_check_settle(step_at, $sformatf("%s, from the step", what), bound);
    begin
      int count;
      count = throttle_settle_count(step_at);
      tb_info($sformatf("%s: %0s against the 50 intervals of a step with no event (information)", what,
                        (count < 0) ? "not settled" : $sformatf("settled in %0d intervals", count)));
    end
    pwr_watch_report(1'b1);
  endtask
