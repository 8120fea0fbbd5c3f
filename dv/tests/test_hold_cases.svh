// Tests of the loops across the throttle events of the design review's cases.

  // CONDITIONS
  localparam int THROTTLE_CAP = (16 << 8) | PWR_R0;  // duty 16, ratio of point 0
  localparam real THROTTLE_DEMAND = 1.6;
  localparam real THROTTLE_BAND = 2.0;
  localparam real THROTTLE_BURST = 5.0;
  localparam int THROTTLE_SETTLE = 50;
  localparam int THROTTLE_WATCH = 60;
  localparam int THROTTLE_STEADY = 20;      // intervals in the band before an event
  localparam int THROTTLE_SETTLE_LIMIT = 300;
  localparam int THROTTLE_VID_STEP = 12;
  localparam int THROTTLE_RAISE_SLEW = 12;  // cycles a VID step, so a raise spans a tick
  localparam int THROTTLE_DROOP_PHASE = 150;
  localparam int THROTTLE_CHATTER_ON = 300;

  // READINGS
  function automatic real throttle_long_error(input int i);
    real e;
    e = 100.0 * (real'(pwr_log[i].long_avg) - PWR_PL_SUSTAINED) / PWR_PL_SUSTAINED;
    return (e < 0.0) ? -e : e;
  endfunction

  function automatic bit throttle_steady(input int count);
    if (pwr_log.size() < count) return 1'b0;
    for (int i = pwr_log.size() - count; i < pwr_log.size(); i++)
      if (throttle_long_error(i) > THROTTLE_BAND) return 1'b0;
    return 1'b1;
  endfunction

  // Last reading whose tick came before `at`, or -1.
  function automatic int throttle_before(input longint unsigned at);
    int found;
    found = -1;
    foreach (pwr_log[i]) if (pwr_log[i].cycle < at) found = i;
    return found;
  endfunction

  // First reading whose tick came after `at`, or -1.
  function automatic int throttle_after(input longint unsigned at);
    foreach (pwr_log[i]) if (pwr_log[i].cycle > at) return i;
    return -1;
  endfunction

  function automatic real throttle_budget_pct(input int i, input int reference);
    real change;
    change = 100.0 * (pwr_log[i].budget - pwr_log[reference].budget) / pwr_model.ceiling_budget();
    return (change < 0.0) ? -change : change;
  endfunction

  // Watches until PWR_LONG has stayed in the band for THROTTLE_STEADY intervals.
  task automatic throttle_settle(input string why);
    int count;
    count = 0;
    while (!throttle_steady(THROTTLE_STEADY) && count < THROTTLE_SETTLE_LIMIT) begin
      pwr_watch(10);
      count += 10;
    end
    tb_check(throttle_steady(THROTTLE_STEADY),
             $sformatf("%s: PWR_LONG %0d not within 2 %% of %0d for %0d intervals", why,
                       pwr_log[$].long_avg, PWR_PL_SUSTAINED, THROTTLE_STEADY));
    tb_info($sformatf("%s: PWR_LONG %0d, budget %0d, applied sum %0d", why, pwr_log[$].long_avg,
                      pwr_log[$].budget, pwr_log[$].applied));
  endtask

  // Intervals from `first` until PWR_LONG stays in the band, or -1 when it
  // is outside at the last reading.
  function automatic int throttle_settle_count(input int first);
    int bad;
    bad = first - 1;
    for (int i = first; i < pwr_log.size(); i++)
      if (throttle_long_error(i) > THROTTLE_BAND) bad = i;
    return (bad + 1 < pwr_log.size()) ? bad + 1 - first : -1;
  endfunction

  function automatic void throttle_check_settle(input int first, input string what,
                                                input int bound = THROTTLE_SETTLE);
    int count;
    if (first < 0 || first >= pwr_log.size()) begin
      tb_fail($sformatf("%s: no readings after the release or step", what));
      return;
    end
    count = throttle_settle_count(first);
    tb_check(count >= 0, $sformatf("%s: PWR_LONG %0d outside 2 %% at the last of %0d intervals", what,
                                   pwr_log[$].long_avg, pwr_log.size() - first));
    tb_measure($sformatf("%s, intervals until PWR_LONG stays within 2 %%", what),
               (count < 0) ? pwr_log.size() - first : count, bound, "intervals");
  endfunction

  // Settling printed without a bound.
  function automatic void throttle_report_settle(input int first, input string what);
    int count;
    if (first < 0 || first >= pwr_log.size()) begin
      tb_fail($sformatf("%s: no readings after the release", what));
      return;
    end
    count = throttle_settle_count(first);
    if (count < 0)
      tb_info($sformatf("%s: PWR_LONG %0d still outside 2 %% at the last of %0d intervals (information)",
                        what, pwr_log[$].long_avg, pwr_log.size() - first));
    else
      tb_info($sformatf("%s: PWR_LONG stays within 2 %% from %0d intervals after the release (information)",
                        what, count));
  endfunction

  // Lowest U of the model's ticks behind the readings from `first`, or -1
  // when a reading has no tick.
  function automatic int throttle_lowest_unheld(input int first);
    int lowest;
    lowest = pwr_model.num_cores;
    for (int i = first; i < pwr_log.size(); i++) begin
      kpu_power_tick k;
      if (!pwr_model.tick_before(pwr_log[i].cycle, k) || k.cycle != pwr_log[i].cycle) return -1;
      if (k.unheld < lowest) lowest = k.unheld;
    end
    return lowest;
  endfunction

  function automatic void throttle_check_burst(input int first, input string what);
    if (first < 0) begin
      tb_fail($sformatf("%s: no readings after the release", what));
      return;
    end
    pwr_measure_pct($sformatf("%s, burst overshoot after the release", what),
                    pwr_worst_overshoot(first), THROTTLE_BURST);
  endfunction

  // Runs between two cycles and their lowest applied sum.
  // A chatter that avoids the ticks never shows at a tick, so its caller
  // passes the lowest sum seen at the ports in any cycle of the event.
  function automatic void throttle_report_event(input longint unsigned from, input longint unsigned to,
                                                input string what, input int cycle_lowest = -1);
    int runs, lowest, prior;
    runs = 0;
    lowest = -1;
    foreach (pwr_log[i]) begin
      if (pwr_log[i].cycle < from || pwr_log[i].cycle > to) continue;
      runs++;
      if (lowest < 0 || pwr_log[i].applied < lowest) lowest = pwr_log[i].applied;
    end
    if (cycle_lowest >= 0) lowest = cycle_lowest;
    prior = throttle_before(from);
    tb_info($sformatf("%s: asserted at cycle %0d, released at %0d, %0d loop runs, applied sum %0d before and %0d lowest",
                      what, from, to, runs, (prior < 0) ? -1 : pwr_log[prior].applied, lowest));
    tb_check(runs > 0, $sformatf("%s: the event spans no loop run", what));
    tb_check(prior >= 0 && lowest >= 0 && lowest < pwr_log[prior].applied,
             $sformatf("%s: the event did not lower the applied sum", what));
  endfunction

  // SETUP
  task automatic throttle_begin();
    reg_write(REG_CAP_PROCHOT, THROTTLE_CAP);
    reg_write(REG_CAP_VRHOT, THROTTLE_CAP);
    pwr_closed_loop_setup(4, 3);
    pwr_demand(0.0);
    pwr_watch(PWR_IDLE_TICKS);
  endtask

  // Point i at VID 0x40 + 12i, so the plane's VID follows the need.
  task automatic throttle_vid_table();
    for (int i = 0; i < 16; i++)
      reg_write(reg_vf_point(i), {16'd0, 8'(PWR_R0 + (255 - PWR_R0) * i / 15),
                                  8'(8'h40 + THROTTLE_VID_STEP * i)});
  endtask

  // PROCHOT_N from `phase` cycles after a tick to `phase` cycles after the
  // tick `ticks` later. Returns the pin's edges.
  task automatic throttle_pulse(input int ticks, input int phase, output longint unsigned on_at,
                                output longint unsigned off_at);
    pwr_after_tick(phase);
    u_prochot.other_drive(1'b1);
    @(posedge clk);
    while (prochot_n_i !== 1'b0) @(posedge clk);
    on_at = cycle;
    repeat (ticks) pwr_after_tick(phase);
    u_prochot.other_drive(1'b0);
    @(posedge clk);
    while (prochot_n_i !== 1'b1) @(posedge clk);
    off_at = cycle;
  endtask

  // Heavy droop on core 1 in the middle of every window.
  bit throttle_droop_on = 1'b0;
  int unsigned throttle_droops = 0;

  task automatic throttle_droop();
    while (throttle_droop_on) begin
      pwr_after_tick(THROTTLE_DROOP_PHASE);
      if (!throttle_droop_on) break;
      u_droop.set_margin(1, 5);
      wait_cycles(3);
      u_droop.set_margin(1, 63);
      throttle_droops++;
    end
  endtask

  // PWR_HOLD_LONG
  // The planes lower during the event, and the raise after the release is
  // slowed so that at least one loop run falls inside it.
  task automatic pwr_hold_long();
    longint unsigned on_at, off_at, raise_end;
    int reference, first, runs_in_raise, lowered, worst_index;
    int vid_at_on[NUM_PLANES], vid_low[NUM_PLANES];
    longint unsigned raise_ticks[$];
    real worst;

    throttle_begin();
    throttle_vid_table();
    reg_write(REG_DVFS_HOLD, 1);
    pwr_commit();
    pwr_after_tick(100);
    pwr_demand(THROTTLE_DEMAND);
    pwr_watch(40);
    throttle_settle("before PROCHOT");

    fork
      pwr_watch(5 + 8 + THROTTLE_WATCH);
      begin
        bit raising[NUM_PLANES];
        longint unsigned seen_tick, stop;
        pwr_after_tick(100);
        for (int z = 0; z < NUM_PLANES; z++) begin
          vid_at_on[z] = u_vr.vid_of(z);
          vid_low[z] = vid_at_on[z];
        end
        u_prochot.other_drive(1'b1);
        @(posedge clk);
        while (prochot_n_i !== 1'b0) @(posedge clk);
        on_at = cycle;

        // Lowering under PROCHOT
        stop = pwr_model.last_tick_cycle + 5 * PWR_TICK + 100;
        while (cycle < stop) begin
          @(posedge clk);
          for (int z = 0; z < NUM_PLANES; z++)
            if (u_vr.vid_of(z) < vid_low[z]) vid_low[z] = u_vr.vid_of(z);
        end
        u_vr.set_slew(THROTTLE_RAISE_SLEW);
        u_prochot.other_drive(1'b0);
        @(posedge clk);
        while (prochot_n_i !== 1'b1) @(posedge clk);
        off_at = cycle;

        // Raise after the release, seen at the regulator pins
        foreach (raising[z]) raising[z] = 1'b0;
        seen_tick = pwr_model.last_tick_cycle;
        raise_end = off_at;
        stop = off_at + 8 * PWR_TICK;
        while (cycle < stop) begin
          bit any;
          @(posedge clk);
          any = 1'b0;
          for (int z = 0; z < NUM_PLANES; z++) begin
            if (!raising[z] && m_vr_req[z] === 1'b1 && m_vr_ack[z] === 1'b0 &&
                int'(m_vr_vid[z*8+:8]) > u_vr.vid_of(z))
              raising[z] = 1'b1;
            if (raising[z] && m_vr_ack[z] === 1'b1) begin
              raising[z] = 1'b0;
              raise_end = cycle;
            end
            any |= raising[z];
          end
          if (pwr_model.last_tick_cycle != seen_tick) begin
            seen_tick = pwr_model.last_tick_cycle;
            if (any) raise_ticks.push_back(seen_tick);
          end
        end
        u_vr.set_slew(2);
      end
    join
    pwr_closed_loop_stop();

    // Event evidence
    throttle_report_event(on_at, off_at, "PROCHOT_N for 5 ticks");
    lowered = 0;
    for (int z = 0; z < NUM_PLANES; z++) begin
      tb_info($sformatf("plane %0d: VID 0x%02h at the assertion, lowest 0x%02h under PROCHOT", z,
                        vid_at_on[z], vid_low[z]));
      if (vid_low[z] < vid_at_on[z]) lowered++;
    end
    tb_check(lowered == NUM_PLANES,
             $sformatf("only %0d of %0d planes lowered their voltage under PROCHOT", lowered, NUM_PLANES));
    runs_in_raise = 0;
    foreach (pwr_log[i])
      foreach (raise_ticks[j])
        if (pwr_log[i].cycle == raise_ticks[j]) runs_in_raise++;
    tb_info($sformatf("%0d loop runs inside the raise after the release, which ended at cycle %0d",
                      runs_in_raise, raise_end));
    tb_check(runs_in_raise > 0, "no loop run fell inside the DVFS raise after the release");

    // Budget from the assertion to the end of the raise
    reference = throttle_before(on_at);
    first = throttle_after(off_at);
    if (reference < 0 || first < 0) begin
      tb_fail("no readings around the PROCHOT event");
      return;
    end
    worst = 0.0;
    worst_index = reference;
    if (raise_end < pwr_log[first].cycle) raise_end = pwr_log[first].cycle;
    for (int i = reference + 1; i < pwr_log.size() && pwr_log[i].cycle <= raise_end; i++)
      if (throttle_budget_pct(i, reference) > worst) begin
        worst = throttle_budget_pct(i, reference);
        worst_index = i;
      end
    tb_info($sformatf("budget %0d before PROCHOT, furthest %0d at the tick at cycle %0d, C %0d",
                      pwr_log[reference].budget, pwr_log[worst_index].budget,
                      pwr_log[worst_index].cycle, pwr_model.ceiling_budget()));
    pwr_measure_pct("long PROCHOT, budget change through the event and the raise in % of C", worst,
                    THROTTLE_BAND);
    throttle_check_burst(first, "long PROCHOT");
    throttle_check_settle(first, "long PROCHOT");
    pwr_watch_report(1'b1);
  endtask

  // Watches a step taken while cores are held and checks its settling.
  // An upward error integrates with the unheld share U/N of its gain, so
  // the bound is 50 N / U intervals, and the watch runs 10 intervals past it.
  task automatic throttle_partial_step(input int first, input string what);
    int unheld, bound, count;

    pwr_watch(THROTTLE_WATCH);
    unheld = throttle_lowest_unheld(first);
    if (unheld > 0) begin
      bound = (THROTTLE_SETTLE * pwr_model.num_cores + unheld - 1) / unheld;
      if (bound > THROTTLE_SETTLE) pwr_watch(bound - THROTTLE_SETTLE);
      unheld = throttle_lowest_unheld(first);
    end
    if (unheld <= 0) begin
      tb_fail($sformatf("%s: no unheld core in the model during the step (U %0d)", what, unheld));
      return;
    end
    bound = (THROTTLE_SETTLE * pwr_model.num_cores + unheld - 1) / unheld;
    tb_info($sformatf("%s: U %0d of %0d cores, settling bound %0d intervals", what, unheld,
                      pwr_model.num_cores, bound));
    throttle_check_settle(first, what, bound);
    count = throttle_settle_count(first);
    tb_info($sformatf("%s: %0s against the 50 intervals of steps with no event (information)", what,
                      (count < 0) ? "not settled" : $sformatf("settled in %0d intervals", count)));
  endtask

  // PWR_HOLD_PARTIAL
  // +HOLD_CASE=vrhot, droop or gain.
  task automatic pwr_hold_partial();
    string kind;
    real scales[$];
    int step_at[$];

    if (!$value$plusargs("HOLD_CASE=%s", kind) || (kind != "vrhot" && kind != "droop" && kind != "gain")) begin
      tb_fail("pwr_hold_partial needs +HOLD_CASE=vrhot, droop or gain");
      return;
    end
    if (kind == "gain") begin
      pwr_kp_sustained = 256;
      pwr_ki_sustained = 256;
      scales = '{1.0};
    end else begin
      scales = '{1.0, THROTTLE_DEMAND};
    end

    u_vr.set_vrhot(0, 1'b1);
    throttle_begin();
    if (kind != "vrhot") begin
      reg_write(REG_DROOP_CTRL, {16'd4, 2'd0, 6'd10, 2'd0, 6'd20});
      pwr_commit();
    end
    pwr_after_tick(100);
    step_at.push_back(pwr_log.size());
    pwr_demand(THROTTLE_DEMAND);
    if (kind == "vrhot") throttle_partial_step(step_at[0], "VRHOT on plane 0, step to 1.6");
    else pwr_watch(THROTTLE_WATCH);
    throttle_settle("VRHOT on plane 0 at 1.6");

    if (kind != "vrhot") begin
      throttle_droop_on = 1'b1;
      fork
        throttle_droop();
      join_none
    end
    foreach (scales[i]) begin
      string what;
      what = $sformatf("VRHOT on plane 0%s, step to %0.1f",
                       (kind == "vrhot") ? "" : (kind == "droop") ? " and droop on core 1" :
                       " and droop on core 1 at gains 1.0", scales[i]);
      pwr_after_tick(100);
      step_at.push_back(pwr_log.size());
      pwr_demand(scales[i]);
      throttle_partial_step(step_at[$], what);
    end
    throttle_droop_on = 1'b0;
    pwr_watch(2);
    pwr_closed_loop_stop();

    // Evidence
    begin
      int held_top, other_top;
      held_top = 0;
      other_top = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (c < NUM_CORES / NUM_PLANES && int'(m_clk_ratio[c*8+:8]) > held_top)
          held_top = int'(m_clk_ratio[c*8+:8]);
        if (c >= NUM_CORES / NUM_PLANES && int'(m_clk_ratio[c*8+:8]) > other_top)
          other_top = int'(m_clk_ratio[c*8+:8]);
      end
      tb_info($sformatf("plane 0 cores at most ratio %0d under VRHOT, other cores up to %0d",
                        held_top, other_top));
      tb_check(vrhot_n_i[0] === 1'b0 && held_top <= PWR_R0,
               "VRHOT_N did not hold plane 0 at the ratio of point 0");
    end
    if (kind != "vrhot") begin
      tb_info($sformatf("%0d heavy droops on core 1", throttle_droops));
      tb_check(throttle_droops >= scales.size() * THROTTLE_WATCH,
               $sformatf("only %0d heavy droops on core 1", throttle_droops));
    end
    u_vr.set_vrhot(0, 1'b0);
    pwr_watch_report(1'b1);
  endtask

  // PWR_HOLD_PHASE
  // +HOLD_CASE=phase, chatter or shift.
  task automatic pwr_hold_phase();
    string kind;
    longint unsigned on_at, off_at, first_on;
    int reference, first;
    int chatter_lowest;
    bit chatter_on, chatter_done;

    if (!$value$plusargs("HOLD_CASE=%s", kind) || (kind != "phase" && kind != "chatter" && kind != "shift")) begin
      tb_fail("pwr_hold_phase needs +HOLD_CASE=phase, chatter or shift");
      return;
    end
    throttle_begin();
    pwr_after_tick(100);
    pwr_demand(THROTTLE_DEMAND);
    pwr_watch(40);

    case (kind)
      "phase": begin
        int phases[] = '{0, 100, 200, 300, PWR_TICK - 1};
        foreach (phases[p]) begin
          string what;
          what = $sformatf("3-tick PROCHOT released %0d cycles after a tick", phases[p]);
          throttle_settle(what);
          fork
            pwr_watch(5 + THROTTLE_WATCH);
            throttle_pulse(3, phases[p], on_at, off_at);
          join
          throttle_report_event(on_at, off_at, what);
          reference = throttle_before(on_at);
          first = throttle_after(off_at);
          if (reference < 0 || first < 0) begin
            tb_fail($sformatf("%s: no readings around the event", what));
            continue;
          end
          pwr_measure_pct($sformatf("%s, budget change in %% of C", what),
                          throttle_budget_pct(first, reference), THROTTLE_BAND);
          throttle_check_settle(first, what);
        end
      end

      "chatter": begin
        string what;
        what = "PROCHOT chatter, 300 of every 1,275 cycles";
        throttle_settle(what);
        chatter_lowest = -1;
        chatter_on = 1'b0;
        chatter_done = 1'b0;
        fork
          pwr_watch(22 + THROTTLE_WATCH);
          while (!chatter_done) begin
            int sum;
            @(posedge clk);
            sum = 0;
            for (int c = 0; c < NUM_CORES; c++) sum += m_clk_ratio[c*8+:8];
            if (chatter_on && (chatter_lowest < 0 || sum < chatter_lowest)) chatter_lowest = sum;
          end
          for (int n = 0; n < 7; n++) begin
            pwr_after_tick(60);
            u_prochot.other_drive(1'b1);
            @(posedge clk);
            while (prochot_n_i !== 1'b0) @(posedge clk);
            if (n == 0) first_on = cycle;
            chatter_on = 1'b1;
            wait_cycles(THROTTLE_CHATTER_ON);
            u_prochot.other_drive(1'b0);
            @(posedge clk);
            while (prochot_n_i !== 1'b1) @(posedge clk);
            off_at = cycle;
            if (n == 6) begin
              chatter_on = 1'b0;
              chatter_done = 1'b1;
            end
            repeat (2) pwr_after_tick(0);
          end
        join
        throttle_report_event(first_on, off_at, what, chatter_lowest);
        begin
          int unheld_lowest;
          unheld_lowest = NUM_CORES;
          foreach (pwr_log[i]) begin
            kpu_power_tick k;
            if (pwr_log[i].cycle < first_on || pwr_log[i].cycle > off_at) continue;
            if (pwr_model.tick_before(pwr_log[i].cycle, k) && k.cycle == pwr_log[i].cycle &&
                k.unheld < unheld_lowest)
              unheld_lowest = k.unheld;
          end
          tb_info($sformatf("%s: lowest U of the model's ticks from the first assertion %0d of %0d",
                            what, unheld_lowest, NUM_CORES));
          tb_check(unheld_lowest < NUM_CORES,
                   $sformatf("%s: no tick saw a held window", what));
        end
        reference = throttle_before(first_on);
        first = throttle_after(off_at);
        if (reference < 0 || first < 0) begin
          tb_fail($sformatf("%s: no readings around the event", what));
        end else begin
          pwr_measure_pct($sformatf("%s, budget change in %% of C", what),
                          throttle_budget_pct(first, reference), THROTTLE_BAND);
          throttle_check_settle(first, what);
        end
      end

      // A 64-tick average takes over 50 intervals to settle after any
      // disturbance, so settling is printed and only continuity is a rule.
      default: begin
        int shifts[] = '{6, 4};
        foreach (shifts[s]) begin
          string what;
          int commits_before, commit_run;
          what = $sformatf("3-tick PROCHOT with LONG_SHIFT %0d to %0d", 10 - shifts[s], shifts[s]);
          throttle_settle(what);
          reg_write(REG_PWR_CTRL, pwr_ctrl(4, shifts[s], 3, 1'b1));
          commits_before = pwr_model.commits;
          fork
            pwr_watch(5 + THROTTLE_WATCH);
            begin
              throttle_pulse(3, 100, on_at, off_at);
              reg_write(REG_COMMIT, 32'h1);
            end
          join
          throttle_report_event(on_at, off_at, what);
          reference = throttle_before(on_at);
          first = throttle_after(off_at);
          if (reference < 0 || first < 0) begin
            tb_fail($sformatf("%s: no readings around the event", what));
            continue;
          end
          tb_check(pwr_model.commits == commits_before + 1 &&
                   pwr_model.last_commit_cycle == pwr_log[first].cycle,
                   $sformatf("%s: the commit did not land at the tick at cycle %0d", what,
                             pwr_log[first].cycle));

          // Continuity at the first run after the commit and after the release
          commit_run = (pwr_model.commits == commits_before + 1) ?
                       throttle_after(pwr_model.last_commit_cycle - 1) : -1;
          if (commit_run < 0) begin
            tb_fail($sformatf("%s: no reading at or after the commit", what));
          end else if (commit_run != first) begin
            pwr_measure_pct($sformatf("%s, budget change at the first run after the commit in %% of C", what),
                            throttle_budget_pct(commit_run, reference), THROTTLE_BAND);
          end
          pwr_measure_pct($sformatf("%s, budget change at the first run after the release%s in %% of C",
                                    what, (commit_run == first) ? " and the commit" : ""),
                          throttle_budget_pct(first, reference), THROTTLE_BAND);
          throttle_report_settle(first, what);
        end
      end
    endcase
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
  endtask

  // PWR_HOLD_STEP
  task automatic pwr_hold_step();
    longint unsigned on_at, off_at;
    int first;

    throttle_begin();
    fork
      pwr_watch(21 + THROTTLE_WATCH);
      begin
        pwr_after_tick(100);
        u_prochot.other_drive(1'b1);
        @(posedge clk);
        while (prochot_n_i !== 1'b0) @(posedge clk);
        on_at = cycle;
        repeat (5) pwr_after_tick(100);
        pwr_demand(THROTTLE_DEMAND);
        repeat (15) pwr_after_tick(100);
        u_prochot.other_drive(1'b0);
        @(posedge clk);
        while (prochot_n_i !== 1'b1) @(posedge clk);
        off_at = cycle;
      end
    join
    pwr_closed_loop_stop();

    begin
      int idle_index, busy_index;
      idle_index = throttle_before(on_at);
      busy_index = throttle_before(off_at);
      tb_info($sformatf("PWR_LONG %0d before the assertion and %0d at the release",
                        (idle_index < 0) ? -1 : pwr_log[idle_index].long_avg,
                        (busy_index < 0) ? -1 : pwr_log[busy_index].long_avg));
    end
    throttle_report_event(on_at, off_at, "idle-to-busy step under PROCHOT for 20 ticks");
    first = throttle_after(off_at);
    throttle_check_burst(first, "step under PROCHOT");
    throttle_check_settle(first, "step under PROCHOT");
    pwr_watch_report(1'b1);
  endtask

  // SHORT TICKS
  // At TICK_CYCLES 16 the loops take every third tick, so the residual
  // moves at two dropped ticks between runs. The sustained loop runs alone
  // with ALLOC_EN clear and every core held at SHORT_RATIO by its software
  // cap, so it tracks to the usable sum and its budget is A* + LOOP_MARGIN
  // + ((KI * e') >> 8), which moves with the d of its run. The limit lies
  // above the long average by more than the event's dip, so e1 stays above
  // 0. The design's d and Lr are taken in the cycle before the next tick,
  // after this tick's update and before the next one's.
  localparam int SHORT_TICK = 16;
  localparam int SHORT_RATIO = 128;
  localparam int SHORT_LIMIT = 16 * NUM_CORES;  // about 1.6 times the long average
  localparam int SHORT_KI = 1024;
  localparam int SHORT_SETTLE_RUNS = 30;
  localparam int SHORT_EVENT_RUNS = 2;
  localparam int SHORT_AFTER_RUNS = 24;
  localparam int SHORT_COMMIT_RUN = 4;  // taken ticks after the release
  localparam int SHORT_SHIFT_AFTER = 6;
  localparam int SHORT_TEMP_CODE = 300;  // every sensor, below THERM_T0

  typedef struct {
    longint unsigned cycle;
    bit     ran;
    int     unheld;
    int     long_avg;
    int     budget;
    longint residual, reference;            // model
    longint seen_residual, seen_reference;  // design
  } short_record;

  short_record short_log[$];
  int short_budget_seen[longint unsigned];
  bit short_on;

  task automatic short_sample();
    longint unsigned seen;
    seen = pwr_model.last_tick_cycle;
    while (short_on) begin
      short_record r;
      kpu_power_tick k;
      while (pwr_model.last_tick_cycle == seen) @(posedge clk);
      seen = pwr_model.last_tick_cycle;
      while (cycle < seen + SHORT_TICK - 1) @(posedge clk);
      k = pwr_model.ticks[$];
      r.cycle = k.cycle;
      r.ran = k.ran;
      r.unheld = k.unheld;
      r.long_avg = k.long_avg;
      r.budget = k.budget;
      r.residual = k.residual;
      r.reference = k.residual_ref;
`ifdef KPU_NETLIST
      r.seen_residual = -1;
      r.seen_reference = -1;
`else
      r.seen_residual = longint'(dut.u_loop.u_hold.residual_reg);
      r.seen_reference = longint'(dut.u_loop.u_hold.reference_reg);
`endif
      short_log.push_back(r);
    end
  endtask

  // Reads CHIP_BUDGET after each of the next `runs` taken ticks. A commit
  // written two cycles after taken tick `commit_run` lands on the dropped
  // tick that follows it.
  task automatic short_runs(input int runs, input int commit_run = -1);
    for (int i = 0; i < runs; i++) begin
      longint unsigned t, at;
      int value;
      t = pwr_model.last_run_cycle;
      while (pwr_model.last_run_cycle == t) @(posedge clk);
      t = pwr_model.last_run_cycle;
      if (i == commit_run) begin
        while (cycle < t + 2) @(posedge clk);
        reg_write(REG_PWR_CTRL, pwr_ctrl(4, SHORT_SHIFT_AFTER, 1, 1'b0));
        pwr_commit();
      end
      while (cycle < t + PWR_BUDGET_DELAY) @(posedge clk);
      pwr_read_at(REG_CHIP_BUDGET, value, at);
      short_budget_seen[t] = value;
    end
  endtask

  // PWR_HOLD_SHORT_TICK
  task automatic pwr_hold_short_tick();
    longint unsigned on_at, off_at, commit_at;
    int bad_residual, bad_budget, budgets, held_moves, free_moves, held_runs, acting_runs, commit_ran;

`ifdef KPU_NETLIST
    tb_fail("the hold's residual has no port in a netlist");
    return;
`endif
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_CAP_PROCHOT, HOLD_CAP);
    pwr_base_config(SHORT_TICK, 1);
    reg_write(REG_SENSOR_STALE, 32'd0);
    reg_write(REG_PWR_WEIGHT, {4{8'(PWR_WEIGHT_EACH)}});
    reg_write(REG_PWR_CTRL, pwr_ctrl(4, PWR_LONG_SHIFT, 1, 1'b0));
    reg_write(REG_PL_SUSTAINED, SHORT_LIMIT);
    reg_write(REG_GAIN_SUSTAINED, pwr_gain(0, SHORT_KI));
    reg_write(REG_LOOP_MARGIN, PWR_MARGIN);
    for (int i = 0; i < 64; i++) reg_write(reg_leak_table(i), 32'd0);
    for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), {18'd0, 6'd32, 8'(SHORT_RATIO)});
    pwr_commit();
    u_sensors.send_all(SHORT_TEMP_CODE);
    pwr_scaled = 1'b1;
    u_workload.set_scaling(1'b1);
    pwr_demand(1.0);

    short_on = 1'b1;
    fork
      short_sample();
    join_none
    short_runs(SHORT_SETTLE_RUNS);

    // PROCHOT_N over two runs, then the release and a LONG_SHIFT commit
    u_prochot.other_drive(1'b1);
    @(posedge clk);
    while (prochot_n_i !== 1'b0) @(posedge clk);
    on_at = cycle;
    short_runs(SHORT_EVENT_RUNS);
    u_prochot.other_drive(1'b0);
    @(posedge clk);
    while (prochot_n_i !== 1'b1) @(posedge clk);
    off_at = cycle;
    short_runs(SHORT_AFTER_RUNS, SHORT_COMMIT_RUN);
    commit_at = pwr_model.last_commit_cycle;
    short_on = 1'b0;
    wait_cycles(2 * SHORT_TICK);

    // d and Lr at every tick, budgets at taken ticks
    bad_residual = 0;
    bad_budget = 0;
    budgets = 0;
    held_moves = 0;
    free_moves = 0;
    held_runs = 0;
    acting_runs = 0;
    commit_ran = -1;
    foreach (short_log[i]) begin
      short_record r;
      r = short_log[i];
      if (r.seen_residual != r.residual || r.seen_reference != r.reference) begin
        bad_residual++;
        if (bad_residual <= 8)
          tb_fail($sformatf("tick at cycle %0d (%0s, U %0d): d %0d and Lr %0d, model %0d and %0d", r.cycle,
                            r.ran ? "taken" : "dropped", r.unheld, r.seen_residual, r.seen_reference, r.residual,
                            r.reference));
      end
      if (r.cycle == commit_at) commit_ran = r.ran;
      if (r.cycle <= on_at) continue;
      if (!r.ran && i > 0 && r.residual != short_log[i-1].residual) begin
        if (r.unheld < NUM_CORES) held_moves++;
        else free_moves++;
      end
      if (r.ran && r.unheld < NUM_CORES) held_runs++;
      if (r.ran && r.cycle > off_at && r.residual >= 256 && SHORT_LIMIT - r.long_avg > (r.residual >>> 8))
        acting_runs++;
      if (r.ran && short_budget_seen.exists(r.cycle)) begin
        budgets++;
        tb_checks++;
        if (short_budget_seen[r.cycle] != r.budget) begin
          bad_budget++;
          if (bad_budget <= 8)
            tb_fail($sformatf("CHIP_BUDGET %0d after the taken tick at cycle %0d, model %0d (d %0d, U %0d)",
                              short_budget_seen[r.cycle], r.cycle, r.budget, r.residual, r.unheld));
        end
      end
    end
    tb_checks += short_log.size();
    tb_info($sformatf("PROCHOT_N from cycle %0d to %0d, LONG_SHIFT commit at cycle %0d, %0d ticks sampled, %0d budgets compared",
                      on_at, off_at, commit_at, short_log.size(), budgets));
    tb_info($sformatf("residual moved at %0d dropped ticks with a held core and %0d with none, %0d runs with a held core, %0d runs with d acting after the release",
                      held_moves, free_moves, held_runs, acting_runs));

    // Reached case
    tb_check(pwr_model.dropped_ticks >= 2 * (SHORT_SETTLE_RUNS + SHORT_EVENT_RUNS + SHORT_AFTER_RUNS) - 4,
             $sformatf("only %0d dropped ticks", pwr_model.dropped_ticks));
    tb_check(budgets >= SHORT_EVENT_RUNS + SHORT_AFTER_RUNS, $sformatf("only %0d budgets compared", budgets));
    tb_check(held_runs > 0 && held_moves >= 2, "the event held no run or moved d at no dropped tick");
    tb_check(free_moves >= 8 && acting_runs >= 8, "d did not decay through the runs after the release");
    tb_check(commit_ran == 0, $sformatf("the LONG_SHIFT commit at cycle %0d is not at a dropped tick", commit_at));
    tb_check(bad_residual == 0, $sformatf("d or Lr differed from the model at %0d ticks", bad_residual));
    tb_check(bad_budget == 0, $sformatf("CHIP_BUDGET differed from the model after %0d runs", bad_budget));
    sb_finish("pwr_hold_short_tick");
  endtask
