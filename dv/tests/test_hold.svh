// Tests of the loops across a short throttle event.

  // HOLD CONDITIONS
  localparam real HOLD_DEMAND = 1.6;
  localparam int HOLD_CAP = (16 << 8) | PWR_R0;  // duty 16, ratio of point 0
  localparam int HOLD_HALF = 3 * PWR_TICK / 2;   // event edges around the centre tick
  localparam int HOLD_T0 = 380;                  // reset THERM_T0 and its hysteresis
  localparam int HOLD_H0 = 8;
  localparam int HOLD_HOT_CODE = 390;            // warm zone, below THERM_T1
  localparam int HOLD_SENSOR_LEAD = 100;         // ahead of the mid-window samples
  localparam int HOLD_AFTER_FAST = 120;
  localparam int HOLD_AFTER_SLOW = 200;
  localparam int HOLD_DIP_TICKS = 64;            // (15/16)^64 of the event's own dip is left
  localparam int HOLD_SETTLE_BOUND = 50;
  localparam real HOLD_BOUND = 2.0;

  function automatic real hold_long_error(input int i);
    real e;
    e = 100.0 * (real'(pwr_log[i].long_avg) - PWR_PL_SUSTAINED) / PWR_PL_SUSTAINED;
    return (e < 0.0) ? -e : e;
  endfunction

  // PWR_LONG within the band at each of the last `count` readings.
  function automatic bit hold_settled(input int count);
    if (pwr_log.size() < count) return 1'b0;
    for (int i = pwr_log.size() - count; i < pwr_log.size(); i++)
      if (hold_long_error(i) > HOLD_BOUND) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit hold_pin_active(input string kind);
    case (kind)
      "prochot": return prochot_n_i === 1'b0;
      "vrhot": return vrhot_n_i[0] === 1'b0;
      default: return u_sensors.code_of(0) >= HOLD_T0;
    endcase
  endfunction

  // EVENT
  // The thermal event freezes the RC section of zone 0 at a warm temperature
  // and puts it back afterwards, so its samples carry the warm code for
  // three windows. Its pin times are the launches of the first warm and the
  // first cool sample.
  task automatic hold_event(input string kind, input longint unsigned target,
                            output longint unsigned asserted_at, output longint unsigned released_at,
                            output int runs, output int sustained_runs, output int applied_low,
                            output bit centre_run);
    longint unsigned on_at, off_at, seen_tick;
    real saved_temp, saved_r, saved_tau;
    bit asserted;
    int lead;

    lead = (kind == "thermal") ? HOLD_SENSOR_LEAD : 0;
    on_at = target - HOLD_HALF - lead;
    off_at = target + HOLD_HALF - lead;
    asserted = 1'b0;
    asserted_at = 0;
    released_at = 0;
    runs = 0;
    sustained_runs = 0;
    applied_low = -1;
    centre_run = 1'b0;
    seen_tick = pwr_model.last_tick_cycle;
    while (cycle < on_at) @(posedge clk);

    forever begin
      if (cycle == on_at) begin
        case (kind)
          "prochot": u_prochot.other_drive(1'b1);
          "vrhot": u_vr.set_vrhot(0, 1'b1);
          default: begin
            saved_temp = u_sensors.rc_temp_of(0);
            saved_r = u_sensors.rc_r[0];
            saved_tau = u_sensors.rc_tau[0];
            u_sensors.rc_set_params(0, saved_r, 1.0e15);
            u_sensors.rc_set_temp(0, HOLD_HOT_CODE / 4.0);
          end
        endcase
      end
      if (cycle == off_at) begin
        case (kind)
          "prochot": u_prochot.other_drive(1'b0);
          "vrhot": u_vr.set_vrhot(0, 1'b0);
          default: begin
            u_sensors.rc_set_temp(0, saved_temp);
            u_sensors.rc_set_params(0, saved_r, saved_tau);
          end
        endcase
      end

      // Loop runs between the pin edges
      if (!asserted && hold_pin_active(kind)) begin
        asserted = 1'b1;
        asserted_at = cycle;
      end else if (asserted && !hold_pin_active(kind)) begin
        released_at = cycle;
        break;
      end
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
      if (cycle > off_at + 2 * PWR_TICK) begin
        tb_fail($sformatf("%s event still seen at the pin %0d cycles after its release", kind,
                          cycle - off_at));
        released_at = cycle;
        break;
      end
      @(posedge clk);
    end
  endtask

  // PWR_HOLD
  task automatic pwr_hold(input string kind);
    int interval, after_ticks, count, ceiling, last_before, first_after, runs, sustained_runs, applied_low;
    longint unsigned target, asserted_at, released_at;
    bit centre_run;
    real budget_change;

    if (!$value$plusargs("HOLD_INTERVAL=%d", interval) || interval < 1 || interval > 1000) begin
      tb_fail("the hold tests need +HOLD_INTERVAL from 1 to 1000");
      return;
    end
    case (kind)
      "prochot": reg_write(REG_CAP_PROCHOT, HOLD_CAP);
      "vrhot": reg_write(REG_CAP_VRHOT, HOLD_CAP);
      default: reg_write(REG_CAP_THERMAL, HOLD_CAP);
    endcase
    pwr_closed_loop_setup(4, 3);
    pwr_demand(0.0);
    pwr_watch(PWR_IDLE_TICKS);
    pwr_after_tick(100);
    pwr_demand(HOLD_DEMAND);

    // Settle at an interval of 1
    pwr_watch(40);
    count = 0;
    while (!hold_settled(10) && count < 200) begin
      pwr_watch(10);
      count += 10;
    end
    if (!hold_settled(10)) begin
      tb_fail($sformatf("PWR_LONG %0d did not settle within 2 %% of %0d before the event",
                        pwr_log[$].long_avg, PWR_PL_SUSTAINED));
      pwr_closed_loop_stop();
      return;
    end
    tb_info($sformatf("settled after %0d ticks: PWR_LONG %0d, budget %0d, applied sum %0d",
                      pwr_log.size() - PWR_IDLE_TICKS, pwr_log[$].long_avg, pwr_log[$].budget,
                      pwr_log[$].applied));
    if (kind == "thermal") begin
      tb_info($sformatf("zone 0 reads %0d before the event and %0d during it", u_sensors.code_of(0),
                        HOLD_HOT_CODE));
      tb_check(u_sensors.code_of(0) < HOLD_T0 - HOLD_H0,
               $sformatf("zone 0 reads %0d before the event, not below THERM_T0 less H0",
                         u_sensors.code_of(0)));
    end

    // Centre tick
    // The commit of the longer interval lands at a tick, and the first
    // sustained run comes `interval` ticks after it.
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
    count = int'((target - pwr_model.last_tick_cycle) / PWR_TICK) + 2 + after_ticks;
    tb_info($sformatf("%s event centred on the tick at cycle %0d, INTERVAL_TICKS %0d", kind, target,
                      interval));

    fork
      pwr_watch(count);
      hold_event(kind, target, asserted_at, released_at, runs, sustained_runs, applied_low,
                 centre_run);
    join
    pwr_closed_loop_stop();

    // Readings around the event
    last_before = -1;
    first_after = -1;
    foreach (pwr_log[i]) begin
      if (pwr_log[i].cycle < asserted_at) last_before = i;
      if (first_after < 0 && pwr_log[i].cycle > released_at) first_after = i;
    end
    if (last_before < 0 || first_after < 0 || pwr_log.size() < first_after + after_ticks) begin
      tb_fail($sformatf("no readings around the event (asserted at %0d, released at %0d)",
                        asserted_at, released_at));
      return;
    end

    // Reached case
    tb_info($sformatf("event at the pin from cycle %0d to %0d, %0d cycles, spanning %0d loop runs, %0d sustained",
                      asserted_at, released_at, released_at - asserted_at, runs, sustained_runs));
    tb_info($sformatf("applied sum %0d before the event, lowest %0d during it", pwr_log[last_before].applied,
                      applied_low));
    tb_check(centre_run && sustained_runs > 0,
             $sformatf("the %s event spanned no sustained run at the centre tick", kind));
    tb_check(applied_low >= 0 && applied_low < pwr_log[last_before].applied,
             $sformatf("the %s event did not lower the applied sum %0d", kind, pwr_log[last_before].applied));

    // Budget across the event
    ceiling = pwr_model.ceiling_budget();
    budget_change = 100.0 * (pwr_log[first_after].budget - pwr_log[last_before].budget) / ceiling;
    tb_info($sformatf("budget %0d at cycle %0d before, %0d at cycle %0d after, PWR_LONG %0d and %0d, C %0d",
                      pwr_log[last_before].budget, pwr_log[last_before].cycle, pwr_log[first_after].budget,
                      pwr_log[first_after].cycle, pwr_log[last_before].long_avg,
                      pwr_log[first_after].long_avg, ceiling));
    pwr_measure_pct($sformatf("%s hold, budget change across the event in %% of C", kind),
                    (budget_change < 0.0) ? -budget_change : budget_change, HOLD_BOUND);

    // PWR_LONG after the release
    if (interval == 1) begin
      int bad;
      bad = first_after - 1;
      for (int i = first_after; i < pwr_log.size(); i++)
        if (hold_long_error(i) > HOLD_BOUND) bad = i;
      tb_check(bad + 1 < pwr_log.size(),
               $sformatf("PWR_LONG outside 2 %% at the last of %0d intervals after the release",
                         pwr_log.size() - first_after));
      tb_measure($sformatf("%s hold, sustained settle, control intervals after the release", kind),
                 bad + 1 - first_after, HOLD_SETTLE_BOUND, "intervals");
    end else begin
      real worst;
      // The event takes its own power out of the long average, so the band
      // is checked only once that dip has decayed below the 2 %.
      tb_info($sformatf("PWR_LONG %0d at the first tick after the release, %0.2f %% off PL_SUSTAINED",
                        pwr_log[first_after].long_avg, hold_long_error(first_after)));
      worst = 0.0;
      for (int i = first_after + HOLD_DIP_TICKS - 1; i < first_after + after_ticks; i++)
        if (hold_long_error(i) > worst) worst = hold_long_error(i);
      pwr_measure_pct($sformatf("%s hold, worst PWR_LONG error from %0d to %0d ticks after the release",
                                kind, HOLD_DIP_TICKS, after_ticks), worst, HOLD_BOUND);
    end
    pwr_watch_report(1'b1);
  endtask

  task automatic pwr_hold_prochot();
    pwr_hold("prochot");
  endtask

  task automatic pwr_hold_vrhot();
    pwr_hold("vrhot");
  endtask

  task automatic pwr_hold_thermal();
    pwr_hold("thermal");
  endtask
