// Tests of the power group.

  // POWER MODEL HOOK
  kpu_power_model pwr_model = new(NUM_CORES, NUM_PLANES);
  localparam int PWR_ALLOC_CYCLES = (NUM_CORES > 16) ? 187 : 89;
  initial pwr_model.alloc_cycles = PWR_ALLOC_CYCLES;
  bit pwr_scaled = 1'b0;  // workload follows the applied ratios
  bit pwr_forward_caps = 1'b1;

  always @(posedge clk) begin
    kpu_power_sample s;
    int chip;
    s.rst_n = rst_n;
    s.psel = apb.psel;
    s.penable = apb.penable;
    s.pwrite = apb.pwrite;
    s.pready = apb.pready;
    s.pslverr = apb.pslverr;
    s.paddr = apb.paddr;
    s.pwdata = apb.pwdata;
    s.pstrb = apb.pstrb;
    s.activity = '0;
    s.activity[NUM_CORES*16-1:0] = activity;
    s.m_clk_ratio = '0;
    s.m_clk_ratio[NUM_CORES*8-1:0] = m_clk_ratio;
    s.core_clk_en = '0;
    s.core_clk_en[NUM_CORES-1:0] = core_clk_en;
    s.m_vr_vid = '0;
    s.m_vr_vid[NUM_PLANES*8-1:0] = m_vr_vid;
    s.m_vr_req = '0;
    s.m_vr_req[NUM_PLANES-1:0] = m_vr_req;
    s.m_vr_ack = '0;
    s.m_vr_ack[NUM_PLANES-1:0] = m_vr_ack;

    // Zone and chip maxima as the reference model holds them
    chip = -1;
    for (int z = 0; z < KPU_MAX_PLANES; z++) s.zone_max[z] = -1;
    if (sb.model.synced) begin
      for (int z = 0; z < NUM_PLANES; z++) begin
        for (int k = 0; k < NUM_SENSORS / NUM_PLANES; k++) begin
          int i;
          i = z * (NUM_SENSORS / NUM_PLANES) + k;
          if (sb.model.valid[i] && sb.model.value[i] > s.zone_max[z]) s.zone_max[z] = sb.model.value[i];
        end
        if (s.zone_max[z] > chip) chip = s.zone_max[z];
      end
    end
    s.chip_max = chip;

    pwr_model.step(s, cycle);

    // Allocations go to the scoreboard one at a time
    if (pwr_forward_caps && pwr_model.cap_events.size() > 0 && !sb.model.pcap_pending) begin
      kpu_cap_expect ev;
      ev = pwr_model.cap_events.pop_front();
      sb.model.expect_power_caps(ev.caps, longint'(ev.earliest), longint'(ev.latest));
    end
    if (pwr_scaled) u_workload.set_speed(m_clk_ratio, core_clk_en);
  end

  // READBACK CHECKS
  typedef struct {
    longint unsigned cycle;
    int short_avg;
    int long_avg;
    int budget;
    int applied;
    longint ratio_sum;  // E, N and Lk of the window, from the model
    longint cycles;
    longint leak;
    longint headroom;  // H of the tick, from the model
  } pwr_reading;

  pwr_reading pwr_log[$];
  int unsigned pwr_mismatch_count;
  int unsigned pwr_compared;
  bit pwr_lost;  // an uncertain tick was met, so later ticks are not compared
  bit pwr_lost_any;

  // Cycles after a tick before its averages and its budget are read
  localparam int PWR_AVG_DELAY = 14;
  localparam int PWR_BUDGET_DELAY = kpu_power_model::BUDGET_LATENCY + 2;

  task automatic pwr_read_at(input bit [15:0] addr, output int value, output longint unsigned at);
    bit [31:0] data;
    reg_read(addr, data);
    value = int'(data);
    at = apb_drv.last_access_edge;
  endtask

  function automatic void pwr_compare(input string what, input int seen, input longint unsigned at,
                                      input int field);
    kpu_power_tick t;
    int expected;
    if (pwr_lost) return;
    if (!pwr_model.tick_before(at - ((field == 2) ? PWR_BUDGET_DELAY : PWR_AVG_DELAY), t)) return;
    if (pwr_model.last_tick_cycle > t.cycle && pwr_model.last_tick_cycle < at) return;
    if (t.uncertain) begin
      pwr_lost = 1'b1;
      pwr_lost_any = 1'b1;
      tb_info($sformatf("tick at cycle %0d sampled a moving input; later ticks are not compared",
                        t.cycle));
      return;
    end
    expected = (field == 0) ? t.short_avg : (field == 1) ? t.long_avg : t.budget;
    pwr_compared++;
    tb_checks++;
    if (seen != expected) begin
      pwr_mismatch_count++;
      if (pwr_mismatch_count <= 12)
        tb_fail($sformatf("cycle %0d: %s after the tick at cycle %0d expected %0d, seen %0d", at,
                          what, t.cycle, expected, seen));
    end
  endfunction

  // Reads the three readback registers after each of the next `count` ticks.
  task automatic pwr_watch(input int count);
    repeat (count) begin
      longint unsigned t, at;
      pwr_reading r;
      t = pwr_model.last_tick_cycle;
      while (pwr_model.last_tick_cycle == t) @(posedge clk);
      t = pwr_model.last_tick_cycle;
      wait_cycles(PWR_AVG_DELAY);
      pwr_read_at(REG_PWR_SHORT, r.short_avg, at);
      pwr_compare("PWR_SHORT", r.short_avg, at, 0);
      pwr_read_at(REG_PWR_LONG, r.long_avg, at);
      pwr_compare("PWR_LONG", r.long_avg, at, 1);
      while (cycle < t + PWR_BUDGET_DELAY) @(posedge clk);
      pwr_read_at(REG_CHIP_BUDGET, r.budget, at);
      pwr_compare("CHIP_BUDGET", r.budget, at, 2);
      r.cycle = t;
      r.applied = pwr_model.applied_sum;
      begin
        kpu_power_tick k;
        void'(pwr_model.tick_before(t, k));
        r.ratio_sum = k.ratio_sum;
        r.cycles = k.cycles;
        r.leak = k.leak;
        r.headroom = k.headroom;
        if ($test$plusargs("PWR_TRACE")) $display("PWR_TRACE tick %0d P %0d S %0d E %0d N %0d H %0d B %0d seen S %0d B %0d", k.cycle, k.power, k.short_avg, k.ratio_sum, k.cycles, k.headroom, k.budget, r.short_avg, r.budget);
      end
      pwr_log.push_back(r);
    end
  endtask

  task automatic pwr_watch_report(input bit need_all);
    tb_info($sformatf("power readback: %0d compared, %0d mismatches, %0d uncertain ticks",
                      pwr_compared, pwr_mismatch_count, pwr_model.uncertain_ticks));
    tb_check(pwr_compared > 0, "no power readback was compared");
    if (need_all) tb_check(!pwr_lost_any, "a tick sampled a moving temperature, VID or ratio sum");
  endtask

  // Waits for a tick and then `phase` cycles more.
  task automatic pwr_after_tick(input int phase);
    longint unsigned t;
    t = pwr_model.last_tick_cycle;
    while (pwr_model.last_tick_cycle == t) @(posedge clk);
    wait_cycles(phase);
  endtask

  // CONFIGURATION
  localparam int PWR_R0 = 16;  // ratio of V-F point 0

  task automatic pwr_commit();
    reg_commit();
    tb_check(!pwr_model.pending, "the power model still holds a commit that PENDING says is done");
  endtask

  // Every point at the boot VID, so the plane never changes voltage and its
  // ceiling is 255 once the boot handshake is done.
  task automatic pwr_base_config(input int tick_cycles, input int interval_ticks);
    reg_write(REG_TIMEBASE, {6'd0, 10'(interval_ticks), 6'd0, 10'(tick_cycles)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd0, 16'd4});
    for (int i = 0; i < 16; i++)
      reg_write(reg_vf_point(i), {16'd0, 8'(PWR_R0 + (255 - PWR_R0) * i / 15), 8'h40});
  endtask

  function automatic bit [31:0] pwr_ctrl(input int short_shift, input int long_shift,
                                         input int loop_en, input bit alloc_en);
    return {7'd0, alloc_en, 5'd0, 3'(loop_en), 4'd0, 4'(long_shift), 4'd0, 4'(short_shift)};
  endfunction

  function automatic bit [31:0] pwr_gain(input int kp, input int ki);
    return {16'(ki), 16'(kp)};
  endfunction

  // SHORT_SHIFT reads back clamped to 4 to 7 after a write of `written`.
  task automatic pwr_check_short_shift(input int written);
    bit [31:0] data;
    int expected;
    expected = (written < 4) ? 4 : (written > 7) ? 7 : written;
    reg_read(REG_PWR_CTRL, data);
    tb_check(int'(data[3:0]) == expected,
             $sformatf("SHORT_SHIFT written as %0d reads %0d, expected %0d", written, data[3:0],
                       expected));
  endtask

  // Random activity on every core and class in every cycle.
  bit pwr_random_on = 1'b0;

  task automatic pwr_random_activity(input int max_value);
    while (pwr_random_on) begin
      for (int c = 0; c < NUM_CORES; c++)
        for (int k = 0; k < 4; k++) u_workload.set_activity(c, k, $urandom_range(max_value));
      @(posedge clk);
    end
    u_workload.set_all(0);
  endtask

  // PWR_ESTIMATE
  // Weights, leakage grid and table, window lengths and sensor codes are
  // random in each round, with activity that changes in every cycle. Each
  // round starts from reset, so the configuration is committed while every
  // average is still 0.
  task automatic pwr_estimate();
    for (int round = 0; round < 3; round++) begin
      int tick_cycles, short_shift, short_stored;
      do_reset(8);
      @(posedge clk);
      pwr_lost = 1'b0;
      tick_cycles = 48 + 16 * $urandom_range(3);
      short_shift = $urandom_range(15);
      short_stored = int'(short_shift_clamp(4'(short_shift)));
      pwr_base_config(tick_cycles, 1 + $urandom_range(3));
      reg_write(REG_PWR_WEIGHT, $urandom());
      reg_write(REG_PWR_CTRL, pwr_ctrl(short_shift, short_stored + $urandom_range(6), 0, 1'b0));
      reg_write(REG_LEAK_GRID, {4'd0, 4'(2 + $urandom_range(4)), 8'($urandom_range(64)), 2'd0,
                                4'(3 + $urandom_range(4)), 10'($urandom_range(300))});
      for (int i = 0; i < 64; i++) reg_write(reg_leak_table(i), $urandom_range(3000));
      pwr_commit();
      tb_info($sformatf("round %0d: TICK_CYCLES %0d, SHORT_SHIFT %0d written, PWR_CTRL 0x%08h, LEAK_GRID 0x%08h",
                        round, tick_cycles, short_shift, pwr_model.active[REG_PWR_CTRL],
                        pwr_model.active[REG_LEAK_GRID]));
      pwr_check_short_shift(short_shift);

      // Zones without a sample count as 1023 for a few ticks first
      pwr_random_on = 1'b1;
      fork
        pwr_random_activity(15);
      join_none
      pwr_watch(4);
      repeat (6) begin
        pwr_after_tick(tick_cycles / 2 - 8);
        for (int z = 0; z < NUM_PLANES; z++)
          u_sensors.send_zone(z, 100 + $urandom_range(900));
        pwr_watch(5);
      end
      pwr_random_on = 1'b0;
      pwr_watch(4);
    end
    pwr_watch_report(1'b1);
  endtask

  // CLOSED LOOP
  // The tick stays at 425 cycles here: the allocator may take 384 cycles
  // after the budget, so a shorter tick would delay the caps by whole ticks
  // and change the dynamics that these tests measure.
  localparam int PWR_TICK = 425;
  localparam int PWR_WEIGHT_EACH = 16;
  localparam int PWR_PL_SUSTAINED = 250 * NUM_CORES;
  localparam int PWR_PL_BURST = 300 * NUM_CORES;
  localparam int PWR_LONG_SHIFT = 4;
  localparam real PWR_WATTS_PER_UNIT = 0.01;

  // A loop that tracks above the budget comes back at B + LOOP_MARGIN + KI * e,
  // so it only takes over once KI * e outweighs the margin. One ratio step per
  // core lets the sustained loop take over at 0.5 % of its limit.
  localparam int PWR_MARGIN = NUM_CORES;

  // The sustained loop follows a long window of 16 ticks and carries the
  // steady state through KI. The burst loop works in budget units, and this
  // plant draws about 2.1 power units per budget unit (68,000 at C of the
  // large build), so its gains are twice those of the burst tests, which
  // keeps the gain that the loop had here on the power error.
  int pwr_kp_sustained = 600, pwr_ki_sustained = 192;
  int pwr_kp_burst = 480, pwr_ki_burst = 32;
  localparam int PWR_IDLE_TICKS = 16;  // integrators back at the ceiling after reset
  real pwr_quant_scales[] = '{1.0, 1.6, 0.8, 2.0, 1.2};

  // Sets every core's demand to scale times a (8, 6, 4, 2) mix.
  task automatic pwr_demand(input real scale);
    int mix[4] = '{8, 6, 4, 2};
    for (int k = 0; k < 4; k++) u_workload.set_demand_all(k, $rtoi(mix[k] * scale + 0.5));
  endtask

  // Power that the workload reaches in one tick at ratio 255, from the mix.
  function automatic real pwr_full_power(input real scale);
    int mix[4] = '{8, 6, 4, 2};
    real sum;
    sum = 0.0;
    for (int k = 0; k < 4; k++) sum += $rtoi(mix[k] * scale + 0.5);
    return sum * PWR_WEIGHT_EACH * PWR_TICK * NUM_CORES / 256.0;
  endfunction

  // Zone power for the RC model from what the workload put out, once a tick.
  bit pwr_thermal_on = 1'b0;

  task automatic pwr_thermal_feed();
    longint unsigned last[NUM_CORES];
    for (int c = 0; c < NUM_CORES; c++) last[c] = u_workload.emitted_of(c);
    while (pwr_thermal_on) begin
      pwr_after_tick(0);
      for (int z = 0; z < NUM_PLANES; z++) begin
        real units;
        units = 0.0;
        for (int c = z * (NUM_CORES / NUM_PLANES); c < (z + 1) * (NUM_CORES / NUM_PLANES); c++) begin
          units += real'(u_workload.emitted_of(c) - last[c]) * PWR_WEIGHT_EACH / 256.0;
          last[c] = u_workload.emitted_of(c);
        end
        u_sensors.rc_set_power(z, units * PWR_WATTS_PER_UNIT * 8.0 / (NUM_CORES / NUM_PLANES));
      end
    end
  endtask

  task automatic pwr_closed_loop_setup(input int short_shift, input int loop_en);
    pwr_base_config(PWR_TICK, 1);
    reg_write(REG_PWR_WEIGHT, {4{8'(PWR_WEIGHT_EACH)}});
    reg_write(REG_PWR_CTRL, pwr_ctrl(short_shift, PWR_LONG_SHIFT, loop_en, 1'b1));
    reg_write(REG_PL_SUSTAINED, PWR_PL_SUSTAINED);
    reg_write(REG_PL_BURST, PWR_PL_BURST);
    reg_write(REG_GAIN_SUSTAINED, pwr_gain(pwr_kp_sustained, pwr_ki_sustained));
    reg_write(REG_GAIN_BURST, pwr_gain(pwr_kp_burst, pwr_ki_burst));
    reg_write(REG_LOOP_MARGIN, PWR_MARGIN);
    // Leakage rises with temperature along each row
    reg_write(REG_LEAK_GRID, {4'd0, 4'd5, 8'd0, 2'd0, 4'd6, 10'd160});
    for (int v = 0; v < 8; v++)
      for (int t = 0; t < 8; t++) reg_write(reg_leak_table(8 * v + t), 2 * NUM_CORES / NUM_PLANES * (4 + 3 * t + v));
    pwr_commit();

    // Sensors report the RC temperature in the middle of every window
    u_sensors.set_periodic_all(0);
    u_sensors.rc_set_period(PWR_TICK);
    pwr_after_tick(PWR_TICK / 2);
    u_sensors.rc_enable(1'b1);
    pwr_thermal_on = 1'b1;
    fork
      pwr_thermal_feed();
    join_none
    pwr_scaled = 1'b1;
    u_workload.set_scaling(1'b1);
  endtask

  task automatic pwr_closed_loop_stop();
    pwr_thermal_on = 1'b0;
    pwr_scaled = 1'b0;
    u_workload.set_scaling(1'b0);
  endtask

  // Percent figure against its bound.
  function automatic void pwr_measure_pct(input string name, input real value, input real bound);
    tb_checks++;
    $display("MEASURE %s = %0.2f %% (bound %0.2f %%) (make test)", name, value, bound);
    if (value > bound) tb_fail($sformatf("%s is %0.2f %%, bound %0.2f %%", name, value, bound));
  endfunction

  // Worst overshoot of PWR_SHORT over PL_BURST in the log from index `from`.
  function automatic real pwr_worst_overshoot(input int from);
    real worst;
    worst = -100.0;
    for (int i = from; i < pwr_log.size(); i++) begin
      real o;
      o = 100.0 * (real'(pwr_log[i].short_avg) - PWR_PL_BURST) / PWR_PL_BURST;
      if (o > worst) worst = o;
    end
    return worst;
  endfunction

  // PWR_SUSTAINED_SETTLE
  // Every step leaves a demand above the sustained limit, so the limit binds.
  task automatic pwr_sustained_settle();
    real scales[] = '{1.0, 1.6, 0.8, 2.0, 1.2};
    int step_at[$];
    real worst_settle, worst_error;
    pwr_closed_loop_setup(4, 3);
    pwr_demand(0.0);
    pwr_watch(PWR_IDLE_TICKS);
    foreach (scales[i]) begin
      tb_info($sformatf("step to demand %0.1f: %0.0f at ratio 255, limit %0d", scales[i],
                        pwr_full_power(scales[i]), PWR_PL_SUSTAINED));
      pwr_after_tick(100);
      pwr_demand(scales[i]);
      step_at.push_back(pwr_log.size());
      pwr_watch(60);
    end
    pwr_closed_loop_stop();

    worst_settle = 0.0;
    worst_error = 0.0;
    foreach (step_at[i]) begin
      int first, last, bad;
      real final_error;
      first = step_at[i];
      last = (i + 1 < step_at.size()) ? step_at[i+1] : pwr_log.size();
      bad = first - 1;
      for (int n = first; n < last; n++) begin
        real e;
        e = 100.0 * (real'(pwr_log[n].long_avg) - PWR_PL_SUSTAINED) / PWR_PL_SUSTAINED;
        if (e > 2.0 || e < -2.0) bad = n;
      end
      final_error = 100.0 * (real'(pwr_log[last-1].long_avg) - PWR_PL_SUSTAINED) / PWR_PL_SUSTAINED;
      tb_info($sformatf("step %0d: settled after %0d intervals, final error %0.2f %%", i,
                        bad + 1 - first, final_error));
      if (bad + 1 - first > worst_settle) worst_settle = bad + 1 - first;
      if ((final_error < 0 ? -final_error : final_error) > worst_error)
        worst_error = final_error < 0 ? -final_error : final_error;
      tb_check(bad + 1 < last, $sformatf("step %0d never settled within 2 %%", i));
    end
    tb_measure("sustained settle, control intervals after a step", longint'(worst_settle), 50,
               "intervals");
    pwr_measure_pct("sustained final error", worst_error, 2.0);
    pwr_watch_report(1'b1);
  endtask

  // BURST LIMIT
  // The conditions of the burst bound: only the burst loop, KP 240 and KI 16,
  // LONG_SHIFT of SHORT_SHIFT + 3, ALLOC_EN set, LOOP_MARGIN 0, TICK_CYCLES
  // 425, PL_BURST from 8,000 to 30,000 and a flat LEAK_TABLE. Every other
  // register keeps its reset value, except the V-F table that lets the cores
  // reach ratio 255 and the power weights.
  localparam int BURST_KP = 240;
  localparam int BURST_KI = 16;
  localparam real BURST_BOUND = 5.0;
  localparam int BURST_LATE = (NUM_CORES > 16) ? 231 : 133;  // L of the burst limit
  localparam longint BURST_LIMIT_LOW = 8000;
  localparam longint BURST_LIMIT_HIGH = 30000;
  // Equal weights that put about 30,000 on a window of every core at ratio 255
  localparam int BURST_WEIGHT = (NUM_CORES > 16) ? 6 : 47;
  int burst_mix[4] = '{8, 8, 4, 4};  // demand per class at ratio 255; 1.25 times it is whole
  real burst_steps[3] = '{1.25, 1.5, 2.0};
  int burst_weight = BURST_WEIGHT;

  task automatic burst_demand(input real scale);
    for (int k = 0; k < 4; k++) u_workload.set_demand_all(k, $rtoi(burst_mix[k] * scale + 0.5));
  endtask

  // Window power of every core busy at ratio 255 with `scale` times the mix,
  // from the reference model's estimator, with every leakage entry at
  // `leak_entry`. The workload puts out exactly its demand in every cycle at
  // that ratio.
  function automatic longint burst_unconstrained(input real scale, input int leak_entry);
    kpu_power_model m;
    logic [15:0] word;
    int temps[], vids[];
    m = new(NUM_CORES, NUM_PLANES);
    m.reset_state();
    m.set_active(REG_PWR_WEIGHT, {4{8'(burst_weight)}});
    for (int i = 0; i < 64; i++) m.set_active(reg_leak_table(i), leak_entry);
    temps = new[NUM_PLANES];
    vids = new[NUM_PLANES];
    foreach (temps[z]) begin
      temps[z] = -1;
      vids[z] = 'h40;
    end
    m.open_window(temps, vids);
    for (int k = 0; k < 4; k++) word[4*k+:4] = 4'($rtoi(burst_mix[k] * scale + 0.5));
    return m.close_window(longint'(PWR_TICK) * NUM_CORES * m.weighted(word));
  endfunction

  // The specification's predicted overshoot in percent. Pu is the power of
  // the step over PL_BURST, from idle or from the limit.
  function automatic real burst_predicted(input int short_shift, input real pu, input bit from_limit);
    real a, f, first, later;
    a = real'(1 << short_shift);
    f = real'(BURST_LATE) / PWR_TICK;
    if (from_limit) begin
      first = (pu - 1.0) / a;
      later = f * (2.0 - 1.0 / a) * (pu - 1.0) / a;
    end else begin
      first = (pu / a > 1.0) ? pu / a - 1.0 : 0.0;
      later = f * (pu - 1.0) / a;
    end
    return 100.0 * ((first > later) ? first : later);
  endfunction

  function automatic real burst_overshoot(input int from, input int count, input longint limit);
    real worst;
    worst = -100.0;
    for (int i = from; i < from + count && i < pwr_log.size(); i++) begin
      real o;
      o = 100.0 * (real'(pwr_log[i].short_avg) - real'(limit)) / real'(limit);
      if (o > worst) worst = o;
    end
    return worst;
  endfunction

  // The commit comes after the first tick, because the budget that a run
  // started by a commit takes before any loop run is not specified.
  task automatic burst_setup(input int short_shift, input longint limit, input int leak_entry);
    if (pwr_model.ticks.size() == 0) pwr_after_tick(0);
    reg_write(REG_IRQ_EN, 32'h1);
    for (int i = 0; i < 16; i++)
      reg_write(reg_vf_point(i), {16'd0, 8'(PWR_R0 + (255 - PWR_R0) * i / 15), 8'h40});
    reg_write(REG_PWR_WEIGHT, {4{8'(burst_weight)}});
    reg_write(REG_PWR_CTRL, pwr_ctrl(short_shift, short_shift + 3, 2, 1'b1));
    reg_write(REG_PL_BURST, 32'(limit));
    reg_write(REG_GAIN_BURST, pwr_gain(BURST_KP, BURST_KI));
    reg_write(REG_LOOP_MARGIN, 0);
    if (leak_entry != 0) for (int i = 0; i < 64; i++) reg_write(reg_leak_table(i), leak_entry);
    burst_commit();
    pwr_scaled = 1'b1;
    u_workload.set_scaling(1'b1);
  endtask

  // The scoreboard sees a commit only through the COMMIT_DONE interrupt, so
  // the bit is cleared after each one.
  task automatic burst_commit();
    pwr_commit();
    reg_write(REG_STATUS, 32'h1);
  endtask

  // A commit at the next tick, whose averages and budget are read back.
  task automatic burst_commit_watched();
    int commits_before;
    commits_before = pwr_model.commits;
    reg_write(REG_COMMIT, 32'h1);
    pwr_watch(1);
    tb_check(pwr_model.commits == commits_before + 1 && pwr_model.last_commit_cycle == pwr_log[$].cycle,
             $sformatf("the commit did not land at the tick at cycle %0d", pwr_log[$].cycle));
    reg_write(REG_STATUS, 32'h1);
  endtask

  task automatic burst_restart();
    pwr_closed_loop_stop();
    burst_demand(0.0);
    sb.stop();
    do_reset(8);
    @(posedge clk);
    pwr_lost = 1'b0;
    sb_start();
  endtask

  // Parses a comma-separated plusarg into numbers.
  function automatic void burst_list(input string name, input string fallback, output int values[$]);
    string text;
    int start;
    values.delete();
    if (!$value$plusargs({name, "=%s"}, text)) text = fallback;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) values.push_back(text.substr(start, i - 1).atoi());
        start = i + 1;
      end
    end
  endfunction

  // One step condition. Steps 0 to 2 go from a steady idle to burst_steps[],
  // step 3 raises every core's power by 25% at the limit, 16a ticks after a
  // step from idle to 1.5 times it. The chip leakage is leak_share times
  // PL_BURST, and part of the step's power.
  task automatic burst_condition(input int short_shift, input int step, input real leak_share,
                                 output real overshoot, output real predicted, output string label);
    int a, from, leak_entry;
    longint dynamic, full, limit;
    real pu;
    tb_check(short_shift >= 4 && short_shift <= 7,
             $sformatf("SHORT_SHIFT %0d is not accepted by the register file", short_shift));
    a = 1 << short_shift;
    pu = (step < 3) ? burst_steps[step] : 1.5;
    dynamic = burst_unconstrained(1.0, 0);
    limit = longint'(real'(dynamic) / (pu - leak_share) + 0.5);
    leak_entry = $rtoi(leak_share * real'(limit) / NUM_PLANES + 0.5);
    full = burst_unconstrained(1.0, leak_entry);
    tb_check(limit >= BURST_LIMIT_LOW && limit <= BURST_LIMIT_HIGH,
             $sformatf("PL_BURST %0d is outside the stated range", limit));
    burst_setup(short_shift, limit, leak_entry);

    // Steady idle, then the step at the start of a window
    burst_demand(0.0);
    pwr_watch(4 * a);
    pwr_after_tick(0);
    burst_demand(1.0);
    from = pwr_log.size();
    if (step == 3) begin
      pwr_watch(16 * a);
      tb_info($sformatf("SHORT_SHIFT %0d: PWR_SHORT %0d at the limit %0d, budget %0d", short_shift,
                        pwr_log[$].short_avg, limit, pwr_log[$].budget));
      pwr_after_tick(0);
      burst_demand(1.25);
      from = pwr_log.size();
    end
    pwr_watch(32 * a);
    overshoot = burst_overshoot(from, 32 * a, limit);
    if (step == 3) begin
      predicted = burst_predicted(short_shift, 1.25, 1'b1);
      label = "+25% at the limit";
    end else begin
      predicted = burst_predicted(short_shift, real'(full) / real'(limit), 1'b0);
      label = $sformatf("idle to %0.2f x PL_BURST", real'(full) / real'(limit));
    end
    tb_info($sformatf("SHORT_SHIFT %0d, %s: unconstrained %0d, leakage %0d, PL_BURST %0d, overshoot %0.2f %%, predicted %0.1f %%",
                      short_shift, label, full, NUM_PLANES * leak_entry, limit, overshoot,
                      predicted));
  endtask

  // PWR_BURST_OVERSHOOT
  // +BURST_SHIFT and +BURST_STEP take lists. The bound applies at every
  // accepted SHORT_SHIFT, and no other can be set.
  task automatic pwr_burst_overshoot();
    int shifts[$], steps[$];
    burst_list("BURST_SHIFT", "4", shifts);
    burst_list("BURST_STEP", "0,1,2,3", steps);
    tb_check(shifts.size() > 0 && steps.size() > 0, "no SHORT_SHIFT or step selected");
    sb_start();
    foreach (shifts[i]) begin
      foreach (steps[j]) begin
        real overshoot, predicted;
        string label, name;
        if (i + j > 0) burst_restart();
        burst_condition(shifts[i], steps[j], 0.0, overshoot, predicted, label);
        name = $sformatf("burst overshoot, SHORT_SHIFT %0d, %s", shifts[i], label);
        pwr_measure_pct(name, overshoot, BURST_BOUND);
        tb_info($sformatf("%s: predicted %0.1f %%", name, predicted));
      end
    end
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
    sb_finish("pwr_burst_overshoot");
  endtask

  // PWR_BURST_LEAK
  // Chip leakage of half PL_BURST, then a step from idle to 2 times it.
  task automatic pwr_burst_leak();
    real overshoot, predicted;
    string label;
    int shifts[$];
    burst_list("BURST_SHIFT", "4", shifts);
    sb_start();
    burst_condition(shifts[0], 2, 0.5, overshoot, predicted, label);
    pwr_measure_pct($sformatf("burst overshoot with leakage of half PL_BURST, SHORT_SHIFT %0d, %s",
                              shifts[0], label), overshoot, BURST_BOUND);
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
    sb_finish("pwr_burst_leak");
  endtask

  // PWR_BURST_ALONE
  // A constant overload of 1.5 times PL_BURST from idle. From 16 * 2^SHORT_SHIFT
  // ticks after the step, over the next 64 ticks, consecutive budgets differ
  // by at most 2% of C and every budget lies strictly between F and C. A
  // SHORT_SHIFT outside 4 to 7 must read back clamped and settle as the
  // clamped value does.
  task automatic pwr_burst_alone();
    int shifts[$];
    burst_list("BURST_SHIFT", "4", shifts);
    sb_start();
    foreach (shifts[i]) begin
      int a, from, lowest, highest, stored;
      longint limit, f, c;
      real worst_step;
      if (i > 0) burst_restart();
      stored = int'(short_shift_clamp(4'(shifts[i])));
      a = 1 << stored;
      limit = longint'(real'(burst_unconstrained(1.0, 0)) / 1.5 + 0.5);
      burst_setup(shifts[i], limit, 0);
      pwr_check_short_shift(shifts[i]);
      burst_demand(0.0);
      pwr_watch(4);
      pwr_after_tick(0);
      burst_demand(1.0);
      pwr_watch(16 * a);
      from = pwr_log.size();
      pwr_watch(64);
      f = pwr_model.floor_budget();
      c = pwr_model.ceiling_budget();
      worst_step = 0.0;
      lowest = int'(c);
      highest = int'(f);
      for (int n = from; n < pwr_log.size(); n++) begin
        real d;
        d = 100.0 * real'(pwr_log[n].budget - pwr_log[n-1].budget) / real'(c);
        if (d < 0.0) d = -d;
        if (d > worst_step) worst_step = d;
        if (pwr_log[n].budget < lowest) lowest = pwr_log[n].budget;
        if (pwr_log[n].budget > highest) highest = pwr_log[n].budget;
      end
      pwr_measure_pct($sformatf("burst loop alone, SHORT_SHIFT %0d%s, largest budget step in %% of C",
                                stored, (stored != shifts[i]) ? $sformatf(" (written %0d)", shifts[i]) : ""),
                      worst_step, 2.0);
      tb_info($sformatf("SHORT_SHIFT %0d: budgets %0d to %0d, F %0d, C %0d", shifts[i], lowest,
                        highest, f, c));
      tb_check(lowest > f && highest < c,
               $sformatf("SHORT_SHIFT %0d: budgets %0d to %0d leave the open range from F %0d to C %0d",
                         shifts[i], lowest, highest, f, c));
    end
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
    sb_finish("pwr_burst_alone");
  endtask

  // PWR_BURST_QUIET
  // The burst loop settles on a workload of twice PL_BURST, then every
  // core's activity is 0 for exactly one window while the clocks run, so
  // that window has Pd of 0 and E above 0. From the quiet window on, over
  // 16a ticks, every budget must stay strictly between F and C.
  task automatic pwr_burst_quiet();
    int shifts[$];
    burst_list("BURST_SHIFT", "4", shifts);
    sb_start();
    foreach (shifts[i]) begin
      int a, from, lowest, highest, lowest_short;
      longint limit, f, c;
      kpu_power_tick t;
      tb_check(shifts[i] >= 4 && shifts[i] <= 7,
               $sformatf("SHORT_SHIFT %0d is not accepted by the register file", shifts[i]));
      if (i > 0) burst_restart();
      a = 1 << shifts[i];
      limit = longint'(real'(burst_unconstrained(1.0, 0)) / 2.0 + 0.5);
      burst_setup(shifts[i], limit, 0);
      burst_demand(0.0);
      pwr_watch(4);
      pwr_after_tick(0);
      burst_demand(1.0);
      pwr_watch(16 * a);

      // One quiet window. The activity stops a few cycles before the tick
      // that opens it, so that no cycle of the window is busy.
      pwr_after_tick(PWR_TICK - 8);
      burst_demand(0.0);
      fork
        begin
          pwr_after_tick(0);
          pwr_after_tick(0);
          burst_demand(1.0);
        end
      join_none
      pwr_watch(1);
      from = pwr_log.size();
      pwr_watch(16 * a);
      void'(pwr_model.tick_before(pwr_log[from].cycle, t));
      tb_check(t.dynamic == 0 && t.ratio_sum > 0,
               $sformatf("the quiet window had Pd %0d and E %0d", t.dynamic, t.ratio_sum));

      f = pwr_model.floor_budget();
      c = pwr_model.ceiling_budget();
      lowest = int'(c);
      highest = int'(f);
      lowest_short = int'(limit);
      for (int n = from; n < pwr_log.size(); n++) begin
        if (pwr_log[n].budget < lowest) lowest = pwr_log[n].budget;
        if (pwr_log[n].budget > highest) highest = pwr_log[n].budget;
        if (pwr_log[n].short_avg < lowest_short) lowest_short = pwr_log[n].short_avg;
      end
      tb_info($sformatf("SHORT_SHIFT %0d, one quiet window: budgets %0d to %0d (F %0d, C %0d), PWR_SHORT down to %0.1f %% of PL_BURST %0d",
                        shifts[i], lowest, highest, f, c, 100.0 * lowest_short / limit, limit));
      tb_check(lowest > f && highest < c,
               $sformatf("SHORT_SHIFT %0d: after a quiet window the budgets %0d to %0d reach F %0d or C %0d",
                         shifts[i], lowest, highest, f, c));
    end
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
    sb_finish("pwr_burst_quiet");
  endtask

  // PWR_BURST_FIRST_TICK
  // The burst loop is committed at the first tick after reset, so its first
  // run predicts from the reset value of the previous short average. Every
  // readback and every core's outputs are compared from that run on.
  task automatic pwr_burst_first_tick();
    longint limit;
    bit [31:0] data;
    sb_start();
    pwr_scaled = 1'b1;
    u_workload.set_scaling(1'b1);
    burst_demand(1.0);
    limit = burst_unconstrained(1.0, 0) / 4;
    reg_read(REG_CHIP_BUDGET, data);
    tb_check(data == pwr_model.ceiling_budget(),
             $sformatf("CHIP_BUDGET %0d before any loop run, expected C %0d", data,
                       pwr_model.ceiling_budget()));
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_PWR_WEIGHT, {4{8'(burst_weight)}});
    reg_write(REG_PWR_CTRL, pwr_ctrl(4, 7, 2, 1'b1));
    reg_write(REG_PL_BURST, 32'(limit));
    reg_write(REG_GAIN_BURST, pwr_gain(BURST_KP, BURST_KI));
    for (int i = 0; i < 16; i++)
      reg_write(reg_vf_point(i), {16'd0, 8'(PWR_R0 + (255 - PWR_R0) * i / 15), 8'h40});
    tb_check(pwr_model.ticks.size() == 0, "the configuration was not written before the first tick");
    burst_commit_watched();
    tb_check(pwr_model.ticks[0].cycle == pwr_log[$].cycle, "the commit did not land at the first tick");
    tb_check(pwr_model.ticks[0].ran && pwr_model.loop_en[kpu_power_model::LOOP_BURST],
             "the burst loop did not run at the first tick");
    pwr_watch(11);
    burst_demand(0.5);
    pwr_watch(12);
    burst_demand(1.25);
    pwr_watch(12);
    pwr_closed_loop_stop();
    tb_check(pwr_compared >= 3 * 36, $sformatf("only %0d readbacks compared", pwr_compared));
    pwr_watch_report(1'b1);
    sb_finish("pwr_burst_first_tick");
  endtask

  // EVENT LOG
  localparam int PWR_EV_FLOOR = 8'h30;

  task automatic burst_read_log(output bit [31:0] codes[$]);
    bit [31:0] status, word;
    int count;
    codes.delete();
    reg_read(REG_LOG_STATUS, status);
    count = status[8] ? 64 : int'(status[5:0]);
    for (int e = 0; e < count; e++) begin
      reg_read(REG_EVENT_LOG_BASE + 16'(16 * e + 8), word);
      codes.push_back(word);
    end
  endtask

  function automatic int burst_count_code(input bit [31:0] codes[$], input int code);
    int count;
    count = 0;
    foreach (codes[i]) if (codes[i][7:0] == code) count++;
    return count;
  endfunction

  // PWR_BURST_FLOOR
  // Every core's floor ratio is 64, and the workload at ratio 255 draws 2.87
  // times PL_BURST, so the budget holds the limit at about 1.39 F. A 25% step
  // then takes the headroom below F for some ticks while the PI value stays
  // above it, which must raise no floor flag. PL_BURST below the power at the
  // floor budget then must. The floor is raised because in the small build
  // a percent of PL_BURST moves the PI value by about a third of a floor of
  // 256.
  task automatic pwr_burst_floor();
    bit [31:0] status, codes[$];
    int below, flagged;
    longint f, limit;
    // The settled budget must lie between 1.25 F, so that the power at F
    // after the 25% step is under the limit, and about 1.34 F, so that H
    // falls under F with the loop settled up to 1% under the limit.
    limit = longint'(real'(burst_unconstrained(1.0, 0)) / 3.04 + 0.5);
    sb_start();
    for (int n = 0; n < NUM_CORES; n++)
      reg_write(reg_core_alloc(n), {6'd0, 2'd0, 8'd1, 8'd255, 8'd64});
    burst_setup(4, limit, 0);
    burst_demand(0.0);
    pwr_watch(4);
    pwr_after_tick(0);
    burst_demand(1.0);
    pwr_watch(16 * 16);
    f = pwr_model.floor_budget();
    tb_info($sformatf("at the limit: budget %0d, F %0d, unconstrained %0d, PL_BURST %0d",
                      pwr_log[$].budget, f, burst_unconstrained(1.0, 0), limit));
    tb_check(!pwr_model.floor_flag, "the floor is flagged before the step");
    reg_write(REG_STATUS, 32'hFFFF);
    burst_read_log(codes);
    flagged = burst_count_code(codes, PWR_EV_FLOOR);

    // Headroom below F with the PI value above it
    pwr_after_tick(0);
    burst_demand(1.25);
    below = 0;
    repeat (24) begin
      kpu_power_tick t;
      pwr_watch(1);
      void'(pwr_model.tick_before(pwr_log[$].cycle, t));
      if (t.ran && t.headroom_unclamped < f) begin
        below++;
        tb_check(pwr_log[$].budget == f, $sformatf("budget %0d with the headroom %0d below F %0d",
                                                   pwr_log[$].budget, t.headroom_unclamped, f));
      end
      tb_check(!t.floor_hit, $sformatf("the PI value fell below F at the tick at %0d, so the step does not give the case",
                                       t.cycle));
    end
    tb_info($sformatf("%0d ticks with the headroom below F", below));
    tb_check(below > 0, "the headroom never went below F");
    reg_read(REG_STATUS, status);
    tb_check(!status[STS_POWER_FLOOR], "POWER_FLOOR set by a headroom limit below F");
    burst_read_log(codes);
    tb_check(burst_count_code(codes, PWR_EV_FLOOR) == flagged, "a power floor event was logged");

    // PL_BURST below the power of every core at its floor ratio
    reg_write(REG_PL_BURST, 20);
    burst_commit();
    pwr_watch(6);
    reg_read(REG_STATUS, status);
    tb_check(pwr_log[$].budget == f, $sformatf("budget %0d, F %0d", pwr_log[$].budget, f));
    tb_check(pwr_model.floor_flag, "the model does not flag the floor");
    tb_check(status[STS_POWER_FLOOR], "POWER_FLOOR not set with PL_BURST below the floor power");
    burst_read_log(codes);
    tb_check(burst_count_code(codes, PWR_EV_FLOOR) > flagged, "no power floor event in the log");
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
    sb_finish("pwr_burst_floor");
  endtask

  // PWR_BURST_HEADROOM
  // Pd of 0 (no activity after a busy spell), E of 0 (every clock gated by a
  // duty cap of 0, activity held at the port), and commits of SHORT_SHIFT and
  // PL_BURST at ticks, chosen by +HEADROOM=zero|commit.
  task automatic pwr_burst_headroom();
    string corner;
    longint dynamic;
    if (!$value$plusargs("HEADROOM=%s", corner)) corner = "zero";
    dynamic = burst_unconstrained(1.0, 0);
    sb_start();
    case (corner)
      // Without a proportional term the PI output stays near the budget when
      // the power drops to 0, so the headroom of C is what the budget shows.
      "zero": begin
        int zero_power, zero_ratio;
        burst_setup(4, dynamic / 2, 0);
        reg_write(REG_GAIN_BURST, pwr_gain(0, BURST_KI));
        burst_commit();
        burst_demand(1.0);
        pwr_watch(24);
        burst_demand(0.0);
        zero_power = 0;
        repeat (6) begin
          kpu_power_tick t;
          pwr_watch(1);
          void'(pwr_model.tick_before(pwr_log[$].cycle, t));
          if (t.power == 0) begin
            tb_check(t.headroom == pwr_model.ceiling_budget(),
                     "the model's headroom is not C for a window with Pd of 0");
            if (t.budget < pwr_model.ceiling_budget()) zero_power++;
          end
        end
        tb_info($sformatf("%0d ticks with Pd of 0 and the PI output below C", zero_power));
        tb_check(zero_power > 0, "no tick had Pd of 0 with the PI output below C");

        pwr_closed_loop_stop();
        for (int n = 0; n < NUM_CORES; n++) reg_write(reg_sw_cap(n), {18'd0, 6'd0, 8'd255});
        burst_commit();
        u_workload.set_all(15);
        zero_ratio = 0;
        repeat (8) begin
          kpu_power_tick t;
          pwr_watch(1);
          void'(pwr_model.tick_before(pwr_log[$].cycle, t));
          if (t.ratio_sum == 0 && t.power > 0) begin
            tb_check(t.headroom == pwr_model.ceiling_budget(),
                     "the model's headroom is not C for a window with E of 0");
            zero_ratio++;
          end
        end
        tb_info($sformatf("%0d ticks with E of 0 and P above 0, last budget %0d", zero_ratio,
                          pwr_log[$].budget));
        tb_check(zero_ratio > 0, "no tick had E of 0 with P above 0");
        u_workload.set_all(0);
      end

      // SHORT_SHIFT is written below and above its range, and the loops
      // must then run as at 4 and at 7, which the model checks.
      "commit": begin
        burst_setup(6, dynamic * 2 / 3, 0);
        burst_demand(1.0);
        pwr_watch(40);
        reg_write(REG_PWR_CTRL, pwr_ctrl(2, 5, 2, 1'b1));
        pwr_check_short_shift(2);
        burst_commit_watched();
        tb_check(pwr_model.short_shift == 4,
                 $sformatf("the model runs at SHORT_SHIFT %0d after a write of 2", pwr_model.short_shift));
        pwr_watch(12);
        reg_write(REG_PL_BURST, 32'(dynamic / 2));
        burst_commit_watched();
        pwr_watch(12);
        reg_write(REG_PWR_CTRL, pwr_ctrl(12, 8, 2, 1'b1));
        pwr_check_short_shift(12);
        reg_write(REG_PL_BURST, 32'(dynamic * 3 / 4));
        burst_commit_watched();
        tb_check(pwr_model.short_shift == 7,
                 $sformatf("the model runs at SHORT_SHIFT %0d after a write of 12", pwr_model.short_shift));
        pwr_watch(12);
        tb_check(pwr_model.commits == 4, $sformatf("%0d commits, expected 4", pwr_model.commits));
      end
      default: tb_fail($sformatf("unknown +HEADROOM=%s", corner));
    endcase
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
    sb_finish("pwr_burst_headroom");
  endtask

  // PWR_BURST_DROPPED
  // TICK_CYCLES of 30, so the loops take every second tick. The workload
  // steps inside windows that a dropped tick closes, and a duty cap on half
  // the cores changes E at a commit. ALLOC_EN stays clear, because at ticks
  // shorter than an allocator run the runs chain, and the model does not
  // time chained runs. PWR_SHORT and CHIP_BUDGET are read at any time and
  // compared where the read is clear of an update.
  localparam int DROP_TICK = 30;

  function automatic void burst_check_read(input string what, input int seen, input longint unsigned at,
                                           input bit budget_field);
    int expected, latency;
    bit found;
    latency = budget_field ? kpu_power_model::BUDGET_LATENCY : 10;
    found = 1'b0;
    expected = budget_field ? pwr_model.ceiling_budget() : 0;
    foreach (pwr_model.ticks[i]) begin
      longint age;
      age = longint'(at) - longint'(pwr_model.ticks[i].cycle);
      if (budget_field && !pwr_model.ticks[i].ran) continue;
      if (age >= latency - 3 && age <= latency + 1) return;
      if (age >= latency + 2) begin
        expected = budget_field ? pwr_model.ticks[i].budget : pwr_model.ticks[i].short_avg;
        found = 1'b1;
      end
    end
    if (!found) return;
    pwr_compared++;
    tb_checks++;
    if (seen != expected) begin
      pwr_mismatch_count++;
      if (pwr_mismatch_count <= 12)
        tb_fail($sformatf("cycle %0d: %s expected %0d, seen %0d", at, what, expected, seen));
    end
  endfunction

  task automatic burst_read_for(input int cycles);
    longint unsigned read_end;
    read_end = cycle + cycles;
    while (cycle < read_end) begin
      int value;
      longint unsigned at;
      pwr_read_at(REG_PWR_SHORT, value, at);
      burst_check_read("PWR_SHORT", value, at, 1'b0);
      pwr_read_at(REG_CHIP_BUDGET, value, at);
      burst_check_read("CHIP_BUDGET", value, at, 1'b1);
    end
  endtask

  // Waits for a tick that the loops take and then `phase` cycles.
  task automatic burst_after_taken_tick(input int phase);
    do pwr_after_tick(0); while (!pwr_model.ticks[$].ran);
    wait_cycles(phase);
  endtask

  task automatic pwr_burst_dropped();
    longint dynamic;
    dynamic = burst_unconstrained(1.0, 0) * DROP_TICK / PWR_TICK;
    pwr_model.max_ticks_kept = 64;
    sb_start();
    pwr_after_tick(0);
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, {16'd1, 16'(DROP_TICK)});
    for (int i = 0; i < 16; i++)
      reg_write(reg_vf_point(i), {16'd0, 8'(PWR_R0 + (255 - PWR_R0) * i / 15), 8'h40});
    reg_write(REG_PWR_WEIGHT, {4{8'(burst_weight)}});
    reg_write(REG_PWR_CTRL, pwr_ctrl(4, 7, 2, 1'b0));
    reg_write(REG_PL_BURST, 32'(dynamic * 2 / 3));
    reg_write(REG_GAIN_BURST, pwr_gain(BURST_KP, BURST_KI));
    burst_commit();
    pwr_scaled = 1'b1;
    u_workload.set_scaling(1'b1);
    burst_read_for(40 * DROP_TICK);

    // Steps inside windows that a dropped tick closes
    foreach (burst_steps[i]) begin
      burst_after_taken_tick(DROP_TICK / 2);
      burst_demand(burst_steps[i] - 0.25 * i);
      burst_read_for(30 * DROP_TICK);
    end

    // Half the cores at duty 16
    for (int n = 0; n < NUM_CORES; n += 2) reg_write(reg_sw_cap(n), {18'd0, 6'd16, 8'd255});
    burst_commit();
    burst_read_for(30 * DROP_TICK);
    burst_after_taken_tick(DROP_TICK / 2);
    burst_demand(0.5);
    burst_read_for(30 * DROP_TICK);
    pwr_closed_loop_stop();
    tb_info($sformatf("%0d ticks dropped by the loops", pwr_model.dropped_ticks));
    tb_check(pwr_model.dropped_ticks > 20, "the loops dropped too few ticks");
    tb_check(pwr_compared > 200, $sformatf("only %0d reads compared", pwr_compared));
    pwr_watch_report(1'b1);
    sb_finish("pwr_burst_dropped");
  endtask

  // Error of a loop at reading i, from the readback averages.
  function automatic longint pwr_read_error(input int loop_index, input int i);
    longint sp;
    if (loop_index == kpu_power_model::LOOP_SUSTAINED)
      return kpu_power_model::sat16(longint'(PWR_PL_SUSTAINED) - pwr_log[i].long_avg);
    sp = 2 * longint'(pwr_log[i].short_avg) - pwr_log[i-1].short_avg;
    if (sp < 0) sp = 0;
    return kpu_power_model::scale_burst_error(kpu_power_model::sat16(longint'(PWR_PL_BURST) - sp),
                                              pwr_log[i].ratio_sum,
                                              pwr_log[i].short_avg - pwr_log[i].leak,
                                              pwr_log[i].cycles);
  endfunction

  // Lowest output of the enabled loops at reading i with every integrator at
  // C << 8, from the model's values of that tick.
  function automatic longint pwr_unwound_output(input int i);
    longint f, c, lowest;
    f = pwr_model.floor_budget();
    c = pwr_model.ceiling_budget();
    lowest = c;
    foreach (pwr_model.kp[l]) begin
      longint out;
      if (!pwr_model.loop_en[l] || l == kpu_power_model::LOOP_TEMP) continue;
      out = kpu_power_model::clamp(((c <<< 8) + pwr_model.kp[l] * pwr_read_error(l, i)) >>> 8,
                                   f, c);
      if (l == kpu_power_model::LOOP_BURST && pwr_log[i].headroom >= 0 &&
          pwr_log[i].headroom < out)
        out = pwr_log[i].headroom;
      if (out < lowest) lowest = out;
    end
    return lowest;
  endfunction

  // The budget must leave the ceiling at exactly the first reading from
  // `from` at which a loop with its integrator at C << 8 asks for less.
  function automatic void pwr_check_first_cut(input int from, input string what);
    int ceiling, first_cut, expected_cut;
    ceiling = pwr_model.ceiling_budget();
    tb_check(pwr_log[from-1].budget == ceiling,
             $sformatf("%s: budget %0d before the step, expected the ceiling %0d", what,
                       pwr_log[from-1].budget, ceiling));
    first_cut = -1;
    expected_cut = -1;
    for (int i = from; i < pwr_log.size(); i++) begin
      if (expected_cut < 0 && pwr_unwound_output(i) < ceiling) expected_cut = i - from;
      if (first_cut < 0 && pwr_log[i].budget < ceiling) first_cut = i - from;
    end
    tb_check(expected_cut >= 0, $sformatf("%s: no loop asks for less than the ceiling", what));
    tb_measure($sformatf("%s, ticks until the budget leaves the ceiling", what),
               first_cut < 0 ? 99 : first_cut, expected_cut, "ticks");
    tb_check(first_cut == expected_cut,
             $sformatf("%s: budget left the ceiling %0d ticks after the step, expected exactly %0d",
                       what, first_cut, expected_cut));
  endfunction

  // PWR_WINDUP
  // From idle the integrators sit at the ceiling budget, and the budget must
  // leave it at the first run that asks for less from there. While PROCHOT
  // holds every core the loops neither follow the applied sum nor wind up,
  // so the budget does not rise and the release needs no unwinding.
  task automatic pwr_windup();
    int from, ceiling, applied_hot, below_runs, reference, worst_index, lowest;
    real worst;
    pwr_closed_loop_setup(4, 3);
    pwr_demand(0.0);
    pwr_watch(PWR_IDLE_TICKS);
    ceiling = pwr_model.ceiling_budget();
    tb_check(pwr_log[$].budget == ceiling,
             $sformatf("idle budget %0d, expected the ceiling %0d", pwr_log[$].budget, ceiling));

    // Idle to busy
    pwr_after_tick(100);
    from = pwr_log.size();
    pwr_demand(2.0);
    pwr_watch(30);
    pwr_check_first_cut(from, "idle to busy");

    // PROCHOT under load, then its release
    // PWR_LONG can still be above the limit here, and an error that asks
    // for less acts in full during an event, so only a rise is windup.
    reference = pwr_log.size() - 1;
    u_prochot.other_drive(1'b1);
    from = pwr_log.size();
    pwr_watch(20);
    applied_hot = pwr_log[$].applied;
    below_runs = 0;
    worst_index = from;
    lowest = pwr_log[from].budget;
    for (int i = from; i < pwr_log.size(); i++) begin
      if (i > from && pwr_log[i-1].applied + PWR_MARGIN < pwr_log[i-1].budget) below_runs++;
      if (pwr_log[i].budget > pwr_log[worst_index].budget) worst_index = i;
      if (pwr_log[i].budget < lowest) lowest = pwr_log[i].budget;
    end
    worst = 100.0 * (pwr_log[worst_index].budget - pwr_log[reference].budget) / ceiling;
    tb_info($sformatf("under PROCHOT %0d runs had the applied sum %0d below the budget; budget %0d before, highest %0d at the tick at cycle %0d, lowest %0d",
                      below_runs, applied_hot, pwr_log[reference].budget, pwr_log[worst_index].budget,
                      pwr_log[worst_index].cycle, lowest));
    pwr_measure_pct("budget rise under PROCHOT in % of C", worst, 2.0);
    tb_check(below_runs >= 10,
             $sformatf("only %0d runs under PROCHOT had the applied sum below the budget", below_runs));
    pwr_after_tick(100);
    u_prochot.other_drive(1'b0);
    from = pwr_log.size();
    pwr_watch(30);
    pwr_measure_pct("burst overshoot after the PROCHOT release", pwr_worst_overshoot(from), 5.0);

    // Sustained loop alone, idle to busy
    // The headroom limit cuts the first step before the PI outputs do, so
    // this step is the one that shows an integrator wound up above C << 8.
    reg_write(REG_PWR_CTRL, pwr_ctrl(4, PWR_LONG_SHIFT, 1, 1'b1));
    pwr_commit();
    pwr_demand(0.0);
    pwr_watch(PWR_IDLE_TICKS);
    pwr_after_tick(100);
    from = pwr_log.size();
    pwr_demand(2.0);
    pwr_watch(30);
    pwr_check_first_cut(from, "sustained loop alone, idle to busy");
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
  endtask

  // PWR_TRACK_MARGIN
  // The sustained loop holds the budget B while the burst loop tracks above
  // it, with H placed two units over B. The weights are six times those of
  // the other closed-loop tests, so a budget unit draws about 24 power units
  // and a unit of PL_BURST, which moves the allowance by 2^SHORT_SHIFT, moves
  // H by about two thirds of a unit. The sustained limit and gains scale with
  // the weights, which keeps the loop's dynamics in budget units.
  localparam int PWR_TRACK_SCALE = 6;
  localparam int PWR_TRACK_GAP = 2;           // H - B placed
  localparam int PWR_TRACK_SETTLE_MAX = 400;  // ticks after the step

  // Hq of the window that tick t closed, computed with PL_BURST at `limit`.
  function automatic longint pwr_headroom_at(input kpu_power_tick t, input longint limit);
    longint allowance, room;
    allowance = longint'(t.short_avg) + ((limit - longint'(t.short_avg)) <<< pwr_model.short_shift);
    if (allowance < 0) allowance = 0;
    if (allowance > kpu_power_model::ALLOWANCE_MAX) allowance = kpu_power_model::ALLOWANCE_MAX;
    room = (allowance > t.leak) ? allowance - t.leak : 0;
    return (t.ratio_sum * room) / (t.dynamic * t.cycles);
  endfunction

  task automatic pwr_track_margin();
    int margin, sustained, settle_ticks, from, last;
    int near_ticks, tracked_ticks, release_ticks, worst_step;
    longint limit, gap_low, gap_high;
    longint limits[$];
    kpu_power_tick t;
    pwr_closed_loop_setup(4, 3);
    margin = pwr_model.ceiling_budget() / 50;
    sustained = PWR_TRACK_SCALE * PWR_PL_SUSTAINED;
    reg_write(REG_PWR_WEIGHT, {4{8'(PWR_TRACK_SCALE * PWR_WEIGHT_EACH)}});
    reg_write(REG_PL_SUSTAINED, sustained);
    reg_write(REG_GAIN_SUSTAINED, pwr_gain(pwr_kp_sustained / PWR_TRACK_SCALE,
                                           pwr_ki_sustained / PWR_TRACK_SCALE));
    // PL_BURST starts 3.5 % above PL_SUSTAINED, so the burst error stays
    // positive and the sustained loop takes B. A sustained loop that tracks
    // comes back once KI times its error outweighs the margin, at 2.7 %. The
    // placement sets the burst error to 0, and KP - KI times the error it
    // drops pulls the tracked burst output under B from 4.7 % on.
    reg_write(REG_PL_BURST, sustained + sustained * 7 / 200);
    reg_write(REG_LOOP_MARGIN, margin);
    pwr_commit();
    pwr_demand(0.0);
    pwr_watch(PWR_IDLE_TICKS);

    // Settling and placement
    // For each tick of a short window with PWR_SHORT within 2 of
    // PL_SUSTAINED, the lowest PL_BURST at which Hq of that window reaches
    // B + PWR_TRACK_GAP. One unit of PWR_SHORT moves H by about 0.6, and the
    // mean over the window evens out the ticks that differ by one. The next
    // windows repeat these, so their H lands near B + PWR_TRACK_GAP too.
    pwr_demand(2.0);
    settle_ticks = 0;
    while (limits.size() < (1 << pwr_model.short_shift) && settle_ticks < PWR_TRACK_SETTLE_MAX) begin
      pwr_watch(1);
      settle_ticks++;
      void'(pwr_model.tick_before(pwr_log[$].cycle, t));
      if (!t.ran || t.short_avg < sustained - 2 || t.short_avg > sustained + 2 ||
          t.dynamic <= 0 || t.ratio_sum <= 0) begin
        limits.delete();
        continue;
      end
      limit = t.short_avg;
      while (pwr_headroom_at(t, limit) >= t.budget + PWR_TRACK_GAP) limit--;
      while (pwr_headroom_at(t, limit) < t.budget + PWR_TRACK_GAP) limit++;
      limits.push_back(limit);
    end
    if (limits.size() < (1 << pwr_model.short_shift)) begin
      tb_fail($sformatf("PWR_SHORT did not settle within 2 of %0d in %0d ticks", sustained,
                        settle_ticks));
      pwr_closed_loop_stop();
      return;
    end
    limit = (limits.sum() + limits.size() / 2) / limits.size();
    tb_info($sformatf("settled after %0d ticks at B %0d; PL_BURST %0d, H at the last tick %0d",
                      settle_ticks, t.budget, limit, pwr_headroom_at(t, limit)));
    reg_write(REG_PL_BURST, int'(limit));
    pwr_commit();

    // Placed ticks
    from = pwr_log.size();
    tracked_ticks = 0;
    repeat (120) begin
      pwr_watch(1);
      if (pwr_log[$].headroom - pwr_log[$].budget <= 2 &&
          pwr_model.pi_out[kpu_power_model::LOOP_BURST] > pwr_log[$].budget)
        tracked_ticks++;
    end
    last = pwr_log.size();

    // Release
    // About 3 % less demand lifts H and the sustained output over the
    // tracked burst output, so the tracking point sets the next budgets.
    // Tracking to B + LOOP_MARGIN would leave them to the sustained loop.
    pwr_after_tick(100);
    pwr_demand(1.9);
    release_ticks = 0;
    repeat (8) begin
      pwr_watch(1);
      if (pwr_model.pi_out[kpu_power_model::LOOP_BURST] == pwr_log[$].budget &&
          pwr_log[$].headroom > pwr_log[$].budget)
        release_ticks++;
    end
    pwr_closed_loop_stop();

    near_ticks = 0;
    worst_step = 0;
    gap_low = pwr_log[from].headroom - pwr_log[from].budget;
    gap_high = gap_low;
    for (int i = from; i < last; i++) begin
      int step;
      if (pwr_log[i].headroom - pwr_log[i].budget < gap_low) gap_low = pwr_log[i].headroom - pwr_log[i].budget;
      if (pwr_log[i].headroom - pwr_log[i].budget > gap_high) gap_high = pwr_log[i].headroom - pwr_log[i].budget;
      if (pwr_log[i].headroom - pwr_log[i].budget <= 2) near_ticks++;
      step = pwr_log[i].budget - pwr_log[i-1].budget;
      if (step < 0) step = -step;
      if (step > worst_step) worst_step = step;
    end
    tb_info($sformatf("margin %0d, H within 2 of the budget at %0d of %0d ticks (H - B from %0d to %0d), %0d of them with the burst PI output above B, largest step %0d",
                      margin, near_ticks, last - from, gap_low, gap_high, tracked_ticks,
                      worst_step));
    tb_check(near_ticks >= 10, $sformatf("H came within 2 of the budget at only %0d ticks", near_ticks));
    tb_check(tracked_ticks >= 10,
             $sformatf("the burst loop tracked above B at only %0d of the ticks with H within 2 of B",
                       tracked_ticks));
    tb_check(worst_step < margin / 2,
             $sformatf("budget step %0d, against a margin of %0d", worst_step, margin));
    tb_info($sformatf("after the release the tracked burst output set %0d of 8 budgets",
                      release_ticks));
    tb_check(release_ticks >= 4,
             $sformatf("the tracked burst output set only %0d of 8 budgets after the release",
                       release_ticks));
    pwr_watch_report(1'b1);
  endtask

  // PWR_FLOOR
  task automatic pwr_floor();
    bit [31:0] status;
    int floor_budget;
    pwr_closed_loop_setup(4, 1);
    pwr_demand(1.0);
    pwr_watch(6);
    reg_write(REG_STATUS, 32'hFFFF);
    pwr_watch(2);
    reg_read(REG_STATUS, status);
    tb_check(!status[STS_POWER_FLOOR], "POWER_FLOOR set while the sustained limit is reachable");

    // A limit below the power of every core at its floor ratio
    reg_write(REG_PL_SUSTAINED, 10);
    pwr_commit();
    pwr_watch(40);
    pwr_closed_loop_stop();
    floor_budget = pwr_model.floor_budget();
    tb_check(pwr_log[$].budget == floor_budget,
             $sformatf("budget %0d, expected the floor budget %0d", pwr_log[$].budget, floor_budget));
    tb_check(pwr_model.floor_flag, "the model does not see the loop at the floor");
    reg_read(REG_STATUS, status);
    tb_check(status[STS_POWER_FLOOR], "POWER_FLOOR not set with the budget held at the floor");
    pwr_watch_report(1'b1);
  endtask

  // PWR_QUANTIZATION
  // The fixed-point model and its double-precision copy each run in a closed
  // loop on the same plant, tick by tick, through the same steps.
  function automatic void pwr_quant_run(input int loop_en, inout real worst_budget,
                                         inout real worst_long);
    kpu_power_model fixed_loop, real_loop;
    kpu_power_model both[2];
    real scales[] = '{0.2, 1.0, 1.6, 0.8, 2.0, 1.2};
    real per_ratio, applied_real;
    int applied;

    fixed_loop = new(NUM_CORES, NUM_PLANES);
    real_loop = new(NUM_CORES, NUM_PLANES);
    both[0] = fixed_loop;
    both[1] = real_loop;
    foreach (both[b]) begin
      both[b].reset_state();
      for (int i = 0; i < 16; i++)
        both[b].set_active(reg_vf_point(i), {16'd0, 8'(PWR_R0 + (255 - PWR_R0) * i / 15), 8'h40});
      both[b].set_active(REG_PWR_CTRL, pwr_ctrl(4, PWR_LONG_SHIFT, loop_en, 1'b1));
      both[b].set_active(REG_PL_SUSTAINED, PWR_PL_SUSTAINED);
      both[b].set_active(REG_PL_BURST, PWR_PL_BURST);
      both[b].set_active(REG_GAIN_SUSTAINED, pwr_gain(pwr_kp_sustained, pwr_ki_sustained));
      both[b].set_active(REG_GAIN_BURST, pwr_gain(pwr_kp_burst, pwr_ki_burst));
      both[b].set_active(REG_LOOP_MARGIN, PWR_MARGIN);
      both[b].set_active(REG_LEAK_GRID, {4'd0, 4'd5, 8'd0, 2'd0, 4'd6, 10'd160});
      for (int i = 0; i < 64; i++)
        both[b].set_active(reg_leak_table(i), 2 * NUM_CORES / NUM_PLANES * (4 + 3 * (i % 8) + i / 8));
    end

    applied = fixed_loop.ceiling_budget();
    applied_real = real'(applied);
    foreach (scales[s]) begin
      per_ratio = pwr_full_power(scales[s]) / (255.0 * NUM_CORES);
      for (int n = 0; n < 120; n++) begin
        int temps[], vids[];
        int caps[];
        real d;
        temps = new[NUM_PLANES];
        vids = new[NUM_PLANES];
        foreach (temps[z]) begin
          temps[z] = 200 + 3 * n % 97;
          vids[z] = 'h40;
        end

        // Fixed point on its own allocation
        void'(fixed_loop.close_window(longint'(per_ratio * applied * 256.0)));
        fixed_loop.set_window(longint'(applied) * PWR_TICK, PWR_TICK, real'(applied) * PWR_TICK);
        fixed_loop.open_window(temps, vids);
        fixed_loop.run_loops(1'b1, applied, 300);
        fixed_loop.allocate(fixed_loop.budget, caps);
        applied = 0;
        foreach (caps[c]) applied += caps[c];

        // Double precision on its own budget
        void'(real_loop.close_window(longint'(per_ratio * applied_real * 256.0)));
        real_loop.set_window(longint'(applied_real * PWR_TICK), PWR_TICK, applied_real * PWR_TICK);
        real_loop.open_window(temps, vids);
        real_loop.run_loops(1'b1, $rtoi(applied_real), 300);
        applied_real = real_loop.budget_real;

        d = 100.0 * (real'(fixed_loop.budget) - real_loop.budget_real) / real_loop.budget_real;
        if (d < 0) d = -d;
        if (d > worst_budget) worst_budget = d;
        if (real_loop.long_real >= 1.0) begin
          d = 100.0 * (real'(fixed_loop.pwr_long) - real_loop.long_real) / real_loop.long_real;
          if (d < 0) d = -d;
          if (d > worst_long) worst_long = d;
        end
      end
    end
  endfunction

  // PWR_QUANTIZATION
  // The fixed-point model and its double-precision copy each run in a closed
  // loop on the same plant, tick by tick, through the same steps. Each loop
  // runs alone, because with two loops a small difference can hand the
  // budget to the other loop, which is a change of mode, not a rounding.
  task automatic pwr_quantization();
    real worst_budget, worst_long;
    worst_budget = 0.0;
    worst_long = 0.0;
    pwr_quant_run(1, worst_budget, worst_long);
    pwr_quant_run(2, worst_budget, worst_long);
    pwr_measure_pct("closed-loop quantization, chip budget", worst_budget, 1.0);
    pwr_measure_pct("closed-loop quantization, long average", worst_long, 1.0);

    // The same two copies side by side on the design's own inputs
    pwr_closed_loop_setup(4, 3);
    pwr_demand(0.5);
    pwr_watch(4);
    pwr_model.align_real();
    pwr_model.compare_real = 1'b1;
    foreach (pwr_quant_scales[s]) begin
      pwr_demand(pwr_quant_scales[s]);
      pwr_watch(25);
    end
    pwr_closed_loop_stop();
    pwr_model.compare_real = 1'b0;
    tb_info($sformatf("side by side on the design: chip budget %0.3f %%, long average %0.3f %%",
                      pwr_model.worst_budget_diff, pwr_model.worst_long_diff));
    pwr_measure_pct("side-by-side quantization, long average", pwr_model.worst_long_diff, 1.0);
    pwr_watch_report(1'b1);
  endtask

  // ALLOCATOR HELPERS
  // The budget is steered through the tracking rule: with the burst loop
  // enabled at zero gains and every core held at ratio r by its software
  // cap, the budget settles at NUM_CORES * r + LOOP_MARGIN.
  task automatic alloc_setup(input int margin);
    pwr_base_config(PWR_TICK, 1);
    reg_write(REG_PWR_CTRL, pwr_ctrl(4, 8, 2, 1'b1));
    reg_write(REG_GAIN_BURST, 32'd0);
    reg_write(REG_LOOP_MARGIN, margin);
  endtask

  task automatic alloc_sw_caps(input int ratio);
    for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), {18'd0, 6'd32, 8'(ratio)});
  endtask

  // Checks every core's ratio against the model's caps.
  task automatic alloc_check_caps(input string what);
    int wrong, sum;
    wrong = 0;
    sum = 0;
    @(negedge clk);
    for (int c = 0; c < NUM_CORES; c++) begin
      sum += m_clk_ratio[c*8+:8];
      if (m_clk_ratio[c*8+:8] !== 8'(pwr_model.caps[c])) begin
        wrong++;
        if (wrong <= 8)
          tb_fail($sformatf("%s: core %0d ratio %0d, allocation %0d", what, c, m_clk_ratio[c*8+:8],
                            pwr_model.caps[c]));
      end
    end
    tb_check(wrong == 0, $sformatf("%s: %0d cores off their allocation", what, wrong));
    tb_info($sformatf("%s: budget %0d, ratios add up to %0d", what, pwr_model.budget, sum));
  endtask

  // Sets the budget through the software caps and releases them. The
  // integral gain first lifts the budget to the ceiling, because the first
  // ticks after reset see the boot ratios, and is then cleared.
  task automatic alloc_set_budget(input int ratio);
    bit [31:0] status;
    alloc_sw_caps(255);
    reg_write(REG_GAIN_BURST, pwr_gain(0, 256));
    pwr_commit();
    pwr_watch(3);
    alloc_sw_caps(ratio);
    reg_write(REG_GAIN_BURST, 32'd0);
    pwr_commit();
    pwr_watch(4);
    alloc_sw_caps(255);
    reg_write(REG_STATUS, 32'hFFFF);
    pwr_commit();
    pwr_watch(2);
    reg_read(REG_STATUS, status);
    tb_check(!status[STS_ALLOC_OVERRUN] || pwr_model.overrun_seen,
             "ALLOC_OVERRUN set at a constant budget");
  endtask

  // ALLOC_ROUNDING
  task automatic alloc_rounding();
    for (int round = 0; round < 4; round++) begin
      int margin, ratio, sum;
      margin = 1 + $urandom_range(NUM_CORES - 2);
      ratio = 40 + $urandom_range(150);
      alloc_setup(margin);
      alloc_set_budget(ratio);
      tb_check(pwr_model.budget == NUM_CORES * ratio + margin,
               $sformatf("model budget %0d, expected %0d", pwr_model.budget, NUM_CORES * ratio + margin));
      sum = 0;
      foreach (pwr_model.caps[c]) sum += pwr_model.caps[c];
      tb_check(sum == pwr_model.budget,
               $sformatf("model allocation adds up to %0d, budget %0d", sum, pwr_model.budget));
      alloc_check_caps($sformatf("round %0d", round));
      begin
        int total;
        total = 0;
        for (int c = 0; c < NUM_CORES; c++) total += m_clk_ratio[c*8+:8];
        tb_check(total == pwr_log[$].budget,
                 $sformatf("ratios add up to %0d, CHIP_BUDGET %0d", total, pwr_log[$].budget));
      end
    end
    pwr_watch_report(1'b1);
  endtask

  // ALLOC_CLASSES
  task automatic alloc_classes();
    for (int round = 0; round < 4; round++) begin
      int ratio;
      for (int c = 0; c < NUM_CORES; c++) begin
        int lo;
        lo = $urandom_range(60);
        reg_write(reg_core_alloc(c), {6'd0, 2'($urandom_range(3)), 8'($urandom_range(255)),
                                      8'(lo + $urandom_range(255 - lo)), 8'(lo)});
      end
      alloc_setup(1 + $urandom_range(2 * NUM_CORES));
      ratio = 70 + $urandom_range(120);
      alloc_set_budget(ratio);
      alloc_check_caps($sformatf("round %0d budget %0d", round, pwr_model.budget));
    end
    pwr_watch_report(1'b1);
  endtask

  // ALLOC_COMMIT
  // Two cores with different maxima swap them at a constant budget, and the
  // lowered core must take its new cap within one allocator run of the commit.
  task automatic alloc_commit();
    int lowered, raised, latency;
    longint unsigned tick;
    bit [31:0] a_lo, a_hi;
    lowered = 1;
    raised = NUM_CORES - 2;
    reg_write(reg_core_alloc(raised), {6'd0, 2'd1, 8'd16, 8'd90, 8'd0});
    reg_write(reg_core_alloc(lowered), {6'd0, 2'd1, 8'd16, 8'd250, 8'd0});
    alloc_setup(5);
    alloc_set_budget(120);
    alloc_check_caps("before the swap");
    a_lo = pwr_model.shadow[reg_core_alloc(lowered)];
    a_hi = pwr_model.shadow[reg_core_alloc(raised)];
    reg_write(reg_core_alloc(lowered), a_hi);
    reg_write(reg_core_alloc(raised), a_lo);
    fork
      pwr_commit();
      alloc_window_latency(latency, tick);
    join
    tb_check(latency >= 0, "the swap lowered no core's cap");
    tb_measure("commit to the lowered core's new cap", latency, ALLOC_LATE);
    pwr_watch(2);
    alloc_check_caps("after the swap");
    pwr_watch_report(1'b1);
  endtask

  // COMMIT WINDOWS
  // Cycles from a commit's tick to the first cycle in which every core whose
  // power cap falls in that window shows the new cap on m_clk_ratio, or -1
  // when no cap falls. A falling cap passes the resolver at once, so only
  // those are timed.
  localparam int ALLOC_LATE = (NUM_CORES > 16) ? 231 : 133;  // L of the burst limit

  task automatic alloc_window_latency(output int latency, output longint unsigned tick);
    int old_caps[], new_caps[];
    int falling[$];
    int commits_before;
    commits_before = pwr_model.commits;
    latency = -1;
    while (pwr_model.commits == commits_before) @(posedge clk);
    tick = pwr_model.last_commit_cycle;
    old_caps = pwr_model.caps_at_commit;

    // The model takes the allocation at the loops' report
    while (cycle <= tick + kpu_power_model::BUDGET_LATENCY + 1) @(posedge clk);
    new_caps = pwr_model.caps;
    for (int c = 0; c < NUM_CORES; c++) if (new_caps[c] < old_caps[c]) falling.push_back(c);
    if (falling.size() == 0) return;

    forever begin
      bit shown;
      @(negedge clk);
      shown = 1'b1;
      foreach (falling[i]) if (m_clk_ratio[falling[i]*8+:8] !== 8'(new_caps[falling[i]])) shown = 1'b0;
      if (shown) begin
        latency = int'(cycle - tick);
        break;
      end
      if (cycle > tick + 2 * ALLOC_LATE) begin
        tb_fail($sformatf("caps of the commit at cycle %0d not on m_clk_ratio by cycle %0d", tick,
                          cycle));
        latency = int'(cycle - tick);
        break;
      end
    end
  endtask

  // Reads STATUS and compares ALLOC_OVERRUN with the model's runs.
  task automatic alloc_check_overrun(input string what);
    bit [31:0] status;
    reg_read(REG_STATUS, status);
    tb_check(status[STS_ALLOC_OVERRUN] == (pwr_model.overruns > 0),
             $sformatf("%s: ALLOC_OVERRUN %0d, model overruns %0d", what, status[STS_ALLOC_OVERRUN],
                       pwr_model.overruns));
    tb_check(pwr_model.discarded_runs == 0,
             $sformatf("%s: %0d allocator runs met a commit", what, pwr_model.discarded_runs));
  endtask

  // ALLOC_COMMIT_STREAM
  // A commit at every tick while the sustained and burst loops hold the
  // budget under the ceiling. Each commit lowers one core's MAX below its cap,
  // gives the core of the commit before its MAX back, sets two random weights
  // and moves PL_BURST, so the budget of its tick changes too. One pair of
  // commits moves V-F point 0 and back, and one pair clears and sets
  // ALLOC_EN. The scoreboard compares the allocator output at every cycle.
  localparam int ALLOC_STREAM_COMMITS = 64;

  task automatic alloc_commit_stream();
    int latencies[$];
    int worst, probe, last_probe, latency, missing;
    longint unsigned tick, last_tick;
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    pwr_closed_loop_setup(3, 3);
    pwr_demand(1.5);
    pwr_watch(24);
    reg_write(REG_STATUS, 32'hFFFF);
    pwr_model.overruns = 0;

    worst = -1;
    last_probe = -1;
    last_tick = 0;
    missing = 0;
    for (int i = 0; i < ALLOC_STREAM_COMMITS; i++) begin
      probe = (7 * i + 3) % NUM_CORES;
      if (probe == last_probe) probe = (probe + 1) % NUM_CORES;
      if (last_probe >= 0) reg_write(reg_core_alloc(last_probe), {6'd0, 2'd0, 8'd1, 8'd255, 8'd0});
      begin
        int top;
        top = pwr_model.caps[probe] - 4 - (i % 6);
        if (top < PWR_R0 + 2) top = PWR_R0 + 2;
        reg_write(reg_core_alloc(probe), {6'd0, 2'd0, 8'($urandom_range(1, 40)), 8'(top), 8'd0});
      end
      reg_write(reg_core_alloc((probe + NUM_CORES / 2) % NUM_CORES),
                {6'd0, 2'd0, 8'($urandom_range(1, 40)), 8'd255, 8'd0});
      reg_write(REG_PL_BURST, (i % 2) ? PWR_PL_BURST : PWR_PL_BURST * 9 / 10);
      if (i == 20) reg_write(reg_vf_point(0), {16'd0, 8'(PWR_R0 + 8), 8'h40});
      if (i == 21) reg_write(reg_vf_point(0), {16'd0, 8'(PWR_R0), 8'h40});
      if (i == 40) reg_write(REG_PWR_CTRL, pwr_ctrl(3, PWR_LONG_SHIFT, 3, 1'b0));
      if (i == 41) reg_write(REG_PWR_CTRL, pwr_ctrl(3, PWR_LONG_SHIFT, 3, 1'b1));
      reg_write(REG_STATUS, 32'h1);
      reg_write(REG_COMMIT, 32'h1);
      alloc_window_latency(latency, tick);
      if (last_tick != 0 && tick != last_tick + PWR_TICK) missing++;
      last_tick = tick;
      if (latency >= 0) latencies.push_back(latency);
      if (latency > worst) worst = latency;
      last_probe = probe;
    end

    tb_check(missing == 0, $sformatf("%0d commits missed their interval boundary", missing));
    tb_check(latencies.size() >= ALLOC_STREAM_COMMITS - 8,
             $sformatf("only %0d of %0d commit windows lowered a cap", latencies.size(),
                       ALLOC_STREAM_COMMITS));
    tb_info($sformatf("%0d commit windows timed, from %0d to %0d cycles", latencies.size(),
                      latencies.min()[0], latencies.max()[0]));
    tb_measure("commit window to every lowered power cap, commit at every tick", worst, ALLOC_LATE);
    pwr_watch(2);
    alloc_check_overrun("commit at every tick");
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
    sb_finish("alloc_commit_stream");
  endtask

  // ALLOC_COMMIT_DROPPED
  // Ticks of 40 cycles, so the loops take every other tick, and an interval
  // of 11 ticks, so commits come at taken and dropped ticks in turn. At a
  // dropped tick the report of the loops' run falls in the commit cycle.
  // With no loop enabled the budget stays at C, and two cores swap their
  // MAX at each commit, which keeps C.
  task automatic alloc_commit_dropped();
    int worst_taken, worst_dropped, taken, dropped, latency;
    longint unsigned tick;
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    pwr_base_config(40, 11);
    reg_write(REG_PWR_CTRL, pwr_ctrl(3, 8, 0, 1'b1));
    reg_write(reg_core_alloc(0), {6'd0, 2'd0, 8'd1, 8'd100, 8'd0});
    reg_write(reg_core_alloc(NUM_CORES - 1), {6'd0, 2'd0, 8'd1, 8'd200, 8'd0});
    pwr_commit();
    repeat (2 * 440) @(posedge clk);
    reg_write(REG_STATUS, 32'hFFFF);
    pwr_model.overruns = 0;

    worst_taken = -1;
    worst_dropped = -1;
    taken = 0;
    dropped = 0;
    for (int i = 0; i < 12; i++) begin
      kpu_power_tick t;
      bit [31:0] low, high;
      low = pwr_model.shadow[reg_core_alloc(0)];
      high = pwr_model.shadow[reg_core_alloc(NUM_CORES - 1)];
      reg_write(reg_core_alloc(0), high);
      reg_write(reg_core_alloc(NUM_CORES - 1), low);
      reg_write(REG_STATUS, 32'h1);
      reg_write(REG_COMMIT, 32'h1);
      alloc_window_latency(latency, tick);
      tb_check(latency >= 0, $sformatf("the commit at cycle %0d lowered no cap", tick));
      tb_check(pwr_model.tick_before(tick, t) && t.cycle == tick,
               $sformatf("no tick in the model at the commit cycle %0d", tick));
      if (t.ran) begin
        taken++;
        if (latency > worst_taken) worst_taken = latency;
      end else begin
        dropped++;
        if (latency > worst_dropped) worst_dropped = latency;
      end
    end
    tb_check(taken >= 4 && dropped >= 4,
             $sformatf("commits at %0d taken and %0d dropped ticks", taken, dropped));
    tb_measure("commit to the lowered cap, commit at a taken tick, TICK_CYCLES 40", worst_taken,
               ALLOC_LATE);
    tb_measure("commit to the lowered cap, commit at a dropped tick, TICK_CYCLES 40", worst_dropped,
               ALLOC_LATE);

    // ALLOC_EN cleared, then set again, by commits at dropped ticks, whose
    // reports fall in the commit cycle. Commits alternate between taken and
    // dropped ticks, so one more commit may be needed first.
    begin
      kpu_power_tick t;
      void'(pwr_model.tick_before(tick, t));
      if (!t.ran) begin
        reg_write(REG_STATUS, 32'h1);
        reg_write(REG_COMMIT, 32'h1);
        alloc_window_latency(latency, tick);
      end
      for (int step = 0; step < 3; step++) begin
        if (step != 1) reg_write(REG_PWR_CTRL, pwr_ctrl(3, 8, 0, step == 2));
        reg_write(REG_STATUS, 32'h1);
        reg_write(REG_COMMIT, 32'h1);
        alloc_window_latency(latency, tick);
        void'(pwr_model.tick_before(tick, t));
        tb_check(t.cycle == tick && t.ran == (step == 1),
                 $sformatf("the commit at cycle %0d is not at the tick kind planned", tick));
        if (step < 2) begin
          tb_check(latency < 0, "a cap fell while ALLOC_EN was cleared");
          tb_check(m_clk_ratio[7:0] == 8'd255, "core 0 is capped while ALLOC_EN is clear");
        end
      end
      tb_check(latency >= 0, "ALLOC_EN set at a dropped tick lowered no cap");
      tb_measure("commit setting ALLOC_EN at a dropped tick to the lowered caps", latency, ALLOC_LATE);
    end

    repeat (440) @(posedge clk);
    alloc_check_overrun("commits at taken and dropped ticks");
    sb_finish("alloc_commit_dropped");
  endtask

  // ALLOC_OVERRUN
  // Only the sustained loop runs, and its integral term moves the budget at
  // every report, down from C with a limit far below the power and up from
  // F with one far above it. At TICK_CYCLES of a run's busy cycles (186
  // large, 88 small) each report comes in the last cycle of the run before
  // and ALLOC_OVERRUN stays clear. One cycle shorter it must be set, and at
  // 120 or 60 cycles the runs chain. A LOOP_MARGIN above every ceiling
  // budget keeps tracking by the applied sum out.
  task automatic alloc_overrun_phase(input int tick_cycles, input int limit, input string what,
                                     input bit expected);
    int moves;
    reg_write(REG_TIMEBASE, {6'd0, 10'd1, 6'd0, 10'(tick_cycles)});
    reg_write(REG_PL_SUSTAINED, limit);
    reg_write(REG_STATUS, 32'h1);
    pwr_commit();
    pwr_watch(2);
    reg_write(REG_STATUS, 32'hFFFF);
    pwr_model.overruns = 0;
    moves = 0;
    for (int i = 0; i < 40; i++) begin
      int last;
      last = pwr_model.budget;
      pwr_watch(1);
      if (pwr_model.budget != last) moves++;
    end
    repeat (2 * tick_cycles) @(posedge clk);
    tb_info($sformatf("%s: budget moved at %0d of 40 ticks, %0d overruns, budget %0d", what, moves,
                      pwr_model.overruns, pwr_model.budget));
    tb_check(moves >= 6, $sformatf("%s: the budget moved at only %0d ticks", what, moves));
    tb_check((pwr_model.overruns > 0) == expected,
             $sformatf("%s: the model predicts %0d overruns", what, pwr_model.overruns));
    alloc_check_overrun(what);
  endtask

  task automatic alloc_overrun();
    int busy;
    busy = (NUM_CORES > 16) ? 186 : 88;
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    pwr_base_config(busy, 1);
    reg_write(REG_PWR_WEIGHT, {4{8'd64}});
    reg_write(REG_PWR_CTRL, pwr_ctrl(3, 2, 1, 1'b1));
    reg_write(REG_PL_SUSTAINED, 32'hFF_FFFF);
    reg_write(REG_GAIN_SUSTAINED, pwr_gain(0, (NUM_CORES > 16) ? 8 : 4));
    reg_write(REG_LOOP_MARGIN, 32'hFFFF);
    pwr_commit();
    u_workload.set_all(8);
    pwr_watch(8);

    alloc_overrun_phase(busy, 100, $sformatf("TICK_CYCLES %0d, budget falling", busy), 1'b0);
    alloc_overrun_phase(busy - 1, 32'hFF_FFFF,
                        $sformatf("TICK_CYCLES %0d, budget rising", busy - 1), 1'b1);
    alloc_overrun_phase((NUM_CORES > 16) ? 120 : 60, 100, "runs chained, budget falling", 1'b1);
    u_workload.set_all(0);
    pwr_watch_report(1'b1);
    sb_finish("alloc_overrun");
  endtask

  // ALLOC_OVERRUN_CANCEL
  // Only the sustained loop runs, at KP alone and LONG_SHIFT 0, so each
  // report follows the power of the window that its tick closes: C for an
  // idle window and below C for a busy one, the limit being half of the busy
  // power. Ticks of 42 cycles put three reports inside one run. The first
  // case goes idle, busy, idle from a busy start, so the busy report waits
  // and the idle one after it cancels the wait. The second goes busy, idle,
  // idle from an idle start, so the waiting run starts in the last cycle of
  // the busy one's run.
  localparam int CANCEL_TICK = 42;
  localparam int CANCEL_WATCH = 5 * CANCEL_TICK + 2 * PWR_ALLOC_CYCLES + 16;

  // Activity of the next three windows, each set in the cycle after the
  // tick that opens it. Returns the tick that opens the first.
  task automatic alloc_cancel_windows(input int levels[3], output longint unsigned opened);
    foreach (levels[i]) begin
      pwr_after_tick(0);
      if (i == 0) opened = pwr_model.last_tick_cycle;
      u_workload.set_all(levels[i]);
    end
  endtask

`ifndef KPU_NETLIST
  // Counts the model's run starts and the switches of the power caps.
  task automatic alloc_cancel_watch(output longint unsigned starts[$], output int switches);
    longint unsigned last_start;
    bit [NUM_CORES*8-1:0] last_caps;
    last_start = pwr_model.run_start;
    last_caps = dut.power_ratio;
    switches = 0;
    repeat (CANCEL_WATCH) begin
      @(posedge clk);
      if (pwr_model.run_start != last_start) begin
        last_start = pwr_model.run_start;
        starts.push_back(last_start);
      end
      if (dut.power_ratio !== last_caps) begin
        last_caps = dut.power_ratio;
        switches++;
      end
    end
  endtask

  task automatic alloc_cancel_case(input string what, input int levels[3], input bit cancelled);
    kpu_power_tick earlier, window[3];
    longint unsigned opened, report;
    longint unsigned starts[$];
    int ceiling, overruns, switches, wrong;
    bit [31:0] status;

    ceiling = pwr_model.ceiling_budget();
    reg_write(REG_STATUS, 32'hFFFF);
    overruns = pwr_model.overruns;
    fork
      alloc_cancel_windows(levels, opened);
      alloc_cancel_watch(starts, switches);
    join

    // Budgets of the windows
    void'(pwr_model.tick_before(opened, earlier));
    for (int i = 0; i < 3; i++) begin
      bit found;
      found = pwr_model.tick_before(opened + longint'((i + 1) * CANCEL_TICK), window[i]);
      tb_check(found && window[i].cycle == opened + longint'((i + 1) * CANCEL_TICK) && window[i].ran,
               $sformatf("%s: window %0d has no taken tick %0d cycles after cycle %0d", what, i,
                         (i + 1) * CANCEL_TICK, opened));
    end
    tb_info($sformatf("%s: C %0d, budgets %0d before, then %0d, %0d and %0d", what, ceiling,
                      earlier.budget, window[0].budget, window[1].budget, window[2].budget));
    if (cancelled)
      tb_check(earlier.budget < ceiling && window[0].budget == ceiling &&
               window[1].budget < ceiling && window[2].budget == ceiling,
               $sformatf("%s: the windows did not report C, less, C", what));
    else
      tb_check(earlier.budget == ceiling && window[0].budget < ceiling &&
               window[1].budget == ceiling && window[2].budget == ceiling,
               $sformatf("%s: the windows did not report less, C, C", what));
    report = window[0].cycle + kpu_power_model::BUDGET_LATENCY;
    tb_check(window[2].cycle + kpu_power_model::BUDGET_LATENCY < report + PWR_ALLOC_CYCLES - 1,
             $sformatf("%s: the third report is not inside the run", what));

    // Runs of the model
    tb_check(starts.size() == (cancelled ? 1 : 2) && starts[0] == report,
             $sformatf("%s: the model starts %0d runs, the first at cycle %0d, report at %0d", what,
                       starts.size(), (starts.size() > 0) ? starts[0] : 0, report));
    if (!cancelled && starts.size() == 2)
      tb_check(starts[1] == report + PWR_ALLOC_CYCLES - 1,
               $sformatf("%s: the waiting run starts at cycle %0d, the run before it at %0d", what,
                         starts[1], report));
    // Without the cancel every report before the run's last cycle counts.
    tb_check(pwr_model.overruns - overruns ==
             (cancelled ? 1 : (PWR_ALLOC_CYCLES - 2) / CANCEL_TICK),
             $sformatf("%s: the model counts %0d overruns", what, pwr_model.overruns - overruns));

    // Power caps and ALLOC_OVERRUN
    begin
      string cycles;
      cycles = "";
      foreach (starts[i]) cycles = {cycles, $sformatf(" %0d", starts[i])};
      tb_info($sformatf("%s: reports at cycles %0d, %0d and %0d, runs started at%s, %0d overruns",
                        what, report, report + CANCEL_TICK, report + 2 * CANCEL_TICK, cycles,
                        pwr_model.overruns - overruns));
    end
    tb_check(switches == starts.size(),
             $sformatf("%s: power caps switched %0d times for %0d runs", what, switches,
                       starts.size()));
    wrong = 0;
    for (int c = 0; c < NUM_CORES; c++) if (dut.power_ratio[c*8+:8] != 8'(pwr_model.caps[c])) wrong++;
    tb_check(wrong == 0, $sformatf("%s: %0d power caps off the model's allocation", what, wrong));
    reg_read(REG_STATUS, status);
    tb_check(status[STS_ALLOC_OVERRUN] == (pwr_model.overruns > overruns),
             $sformatf("%s: ALLOC_OVERRUN %0d, model overruns %0d", what, status[STS_ALLOC_OVERRUN],
                       pwr_model.overruns - overruns));
    alloc_check_caps(what);
  endtask

  task automatic alloc_overrun_cancel();
    int busy_power;
    busy_power = CANCEL_TICK * NUM_CORES * 8;  // activity 8 at weight 64 in every class
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    pwr_base_config(CANCEL_TICK, 1);
    reg_write(REG_PWR_WEIGHT, {4{8'd64}});
    reg_write(REG_PWR_CTRL, pwr_ctrl(4, 0, 1, 1'b1));
    reg_write(REG_PL_SUSTAINED, busy_power / 2);
    reg_write(REG_GAIN_SUSTAINED, pwr_gain(128, 0));
    reg_write(REG_LOOP_MARGIN, 32'hFFFF);
    pwr_commit();
    u_workload.set_all(8);
    pwr_watch(8);

    alloc_cancel_case("equal report cancels the waiting run", '{0, 8, 0}, 1'b1);
    alloc_cancel_case("waiting run taken", '{8, 0, 0}, 1'b0);
    pwr_watch(2);
    pwr_watch_report(1'b1);
    sb_finish("alloc_overrun_cancel");
  endtask
`else

  // The power caps have no port in a netlist.
  task automatic alloc_overrun_cancel();
    tb_fail("the allocator output has no port in a netlist");
  endtask
`endif

  // ALLOC_COMMIT_RUN
  // Commits that land while an allocator run is in progress. The sustained
  // loop runs alone at zero gains with LOOP_MARGIN above every budget, so
  // the budget stays where tracking left it, below C, and is water-filled
  // over random classes and weights. Every commit lowers the MAX of a core
  // under its cap in force and changes another core's weight, class and MIN.
  // Each case takes TICK_CYCLES equal to the gap between its commits and
  // INTERVAL_TICKS 1, so a commit lands gap - 40 cycles after the start of
  // the run of the commit before it.
  localparam int ALLOC_RUN_BUSY = (NUM_CORES > 16) ? 186 : 88;  // cycles a run is in progress
  localparam int ALLOC_LAND = ALLOC_LATE - 1;  // taken tick to the caps on m_clk_ratio
  localparam int ALLOC_RUN_RATIO = 110;  // budget per core

  longint unsigned alloc_hold_end;   // last cycle in which the caps in force must show
  longint unsigned alloc_last_tick;  // tick of the commit whose caps land
  int alloc_lowered[$];

  function automatic bit alloc_was_lowered(input int core);
    foreach (alloc_lowered[i]) if (alloc_lowered[i] == core) return 1'b1;
    return 1'b0;
  endfunction

  // The core lowered is the one with the highest cap in force that sits at
  // its own cap, so C falls by a few units only.
  task automatic alloc_run_change();
    int lowered, other;
    bit [31:0] word;
    lowered = -1;
    for (int pass = 0; pass < 2 && lowered < 0; pass++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (alloc_was_lowered(c)) continue;
        if (pass == 0 && pwr_model.caps_out[c] != pwr_model.core_cap(c)) continue;
        if (lowered < 0 || pwr_model.caps_out[c] > pwr_model.caps_out[lowered]) lowered = c;
      end
    end
    alloc_lowered.push_back(lowered);
    word = pwr_model.shadow[reg_core_alloc(lowered)];
    word[15:8] = 8'(pwr_model.caps_out[lowered] - 8 - $urandom_range(7));
    reg_write(reg_core_alloc(lowered), word);

    do other = $urandom_range(NUM_CORES - 1); while (other == lowered);
    word = pwr_model.shadow[reg_core_alloc(other)];
    word[7:0] = 8'($urandom_range(20, 60));
    word[23:16] = 8'($urandom_range(1, 255));
    word[25:24] = 2'(word[25:24] + 1 + $urandom_range(2));
    reg_write(reg_core_alloc(other), word);
  endtask

  // Every core's ratio holds its cap in force until alloc_hold_end, and then
  // the cores whose cap falls take the model's new cap. The latency is
  // counted from alloc_last_tick.
  task automatic alloc_run_watch(input int held[], output int wrong, output int latency);
    int fresh[];
    int falling[$];
    wrong = 0;
    latency = -1;
    forever begin
      bit shown;
      @(negedge clk);
      if (cycle <= alloc_hold_end) begin
        int moved;
        moved = -1;
        for (int c = 0; c < NUM_CORES; c++) if (m_clk_ratio[c*8+:8] !== 8'(held[c])) moved = c;
        if (moved >= 0) begin
          wrong++;
          if (wrong <= 4)
            tb_fail($sformatf("cycle %0d: core %0d ratio %0d while its cap in force is %0d", cycle,
                              moved, m_clk_ratio[moved*8+:8], held[moved]));
        end
        continue;
      end

      if (fresh.size() == 0) begin
        fresh = pwr_model.caps;
        for (int c = 0; c < NUM_CORES; c++) if (fresh[c] < held[c]) falling.push_back(c);
        if (falling.size() == 0) break;
      end
      shown = 1'b1;
      foreach (falling[i]) if (m_clk_ratio[falling[i]*8+:8] !== 8'(fresh[falling[i]])) shown = 1'b0;
      if (shown) begin
        latency = int'(cycle - alloc_last_tick);
        break;
      end
      if (cycle > alloc_last_tick + 2 * ALLOC_LATE) begin
        tb_fail($sformatf("caps of the commit at cycle %0d not on m_clk_ratio by cycle %0d",
                          alloc_last_tick, cycle));
        latency = int'(cycle - alloc_last_tick);
        break;
      end
    end
  endtask

  task automatic alloc_run_commit(input longint unsigned planned, input string what);
    int commits;
    commits = pwr_model.commits;
    reg_write(REG_STATUS, 32'h1);
    reg_write(REG_COMMIT, 32'h1);
    while (pwr_model.commits == commits) @(posedge clk);
    if (planned != 0)
      tb_check(pwr_model.last_commit_cycle == planned,
               $sformatf("%s: a commit landed at cycle %0d, planned at %0d", what,
                         pwr_model.last_commit_cycle, planned));
  endtask

  // Commits at `count` ticks, `gap` cycles apart. With `waiting` set there
  // are two, two ticks apart: the first sets KI 1, so the report of the tick
  // between them brings a new budget that waits for the run, and the second
  // sets KI 0 again.
  task automatic alloc_run_case(input string what, input int gap, input int count,
                                input bit waiting, output int latency);
    int held[];
    int wrong, discards, changes, overruns, step;
    longint unsigned first, last;

    alloc_lowered.delete();
    discards = pwr_model.discard_offsets.size();
    changes = pwr_model.discarded_changes;
    overruns = pwr_model.overruns;
    step = waiting ? 2 * gap : gap;
    alloc_hold_end = 64'hFFFF_FFFF_FFFF_FFFF;
    alloc_last_tick = 0;

    reg_write(REG_TIMEBASE, {6'd0, 10'd1, 6'd0, 10'(gap)});
    if (waiting) reg_write(REG_GAIN_SUSTAINED, pwr_gain(0, 1));
    alloc_run_change();
    alloc_run_commit(0, what);
    first = pwr_model.last_commit_cycle;
    last = first;
    held = pwr_model.caps_at_commit;

    fork
      alloc_run_watch(held, wrong, latency);
      begin
        for (int i = 1; i < count; i++) begin
          if (waiting) begin
            while (pwr_model.last_tick_cycle < last + gap) @(posedge clk);
            reg_write(REG_GAIN_SUSTAINED, 32'd0);
          end
          alloc_run_change();
          alloc_run_commit(last + step, what);
          last = pwr_model.last_commit_cycle;
        end
        alloc_last_tick = last;
        alloc_hold_end = last + ALLOC_LAND - 1;
      end
    join

    tb_check(wrong == 0, $sformatf("%s: ratios left the caps in force in %0d cycles before cycle %0d",
                                   what, wrong, alloc_hold_end + 1));
    tb_check(latency >= 0, $sformatf("%s: the last commit lowered no cap", what));
    tb_check(pwr_model.discard_offsets.size() - discards == count - 1,
             $sformatf("%s: %0d runs discarded, planned %0d", what,
                       pwr_model.discard_offsets.size() - discards, count - 1));
    for (int i = discards; i < pwr_model.discard_offsets.size(); i++)
      tb_check(pwr_model.discard_offsets[i] == step - kpu_power_model::BUDGET_LATENCY,
               $sformatf("%s: a commit came %0d cycles after the start of the run it discards, planned %0d",
                         what, pwr_model.discard_offsets[i], step - kpu_power_model::BUDGET_LATENCY));
    tb_check(pwr_model.discarded_changes - changes == count - 1,
             $sformatf("%s: only %0d discarded runs would have changed the caps", what,
                       pwr_model.discarded_changes - changes));
    tb_check(pwr_model.overruns - overruns == int'(waiting),
             $sformatf("%s: %0d budgets waited for a run", what, pwr_model.overruns - overruns));

    // The waiting budget is dropped, and the last commit's run takes the
    // budget of its own tick.
    if (waiting) begin
      kpu_power_tick opening, between, closing;
      void'(pwr_model.tick_before(first, opening));
      void'(pwr_model.tick_before(first + gap, between));
      void'(pwr_model.tick_before(last, closing));
      tb_check(opening.budget != between.budget && between.budget != closing.budget,
               $sformatf("%s: budgets %0d, %0d and %0d at the three ticks", what, opening.budget,
                         between.budget, closing.budget));
      tb_check(pwr_model.run_budget == closing.budget,
               $sformatf("%s: the commit's run took budget %0d, its tick reported %0d", what,
                         pwr_model.run_budget, closing.budget));
    end

    repeat (16) @(posedge clk);
    alloc_check_caps(what);
    tb_info($sformatf("%s: commits at cycles %0d to %0d, caps held until %0d, lowered caps after %0d cycles",
                      what, first, last, alloc_hold_end, latency));
  endtask

  task automatic alloc_commit_run();
    int latency, worst;
    bit [31:0] status;
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);

    // Budget by tracking, with every core at the ratio of point 0
    pwr_base_config(PWR_TICK, 1);
    for (int c = 0; c < NUM_CORES; c++)
      reg_write(reg_core_alloc(c), {6'd0, 2'($urandom_range(3)), 8'($urandom_range(1, 255)),
                                    8'($urandom_range(150, 255)), 8'($urandom_range(40))});
    reg_write(REG_PWR_CTRL, pwr_ctrl(4, 8, 1, 1'b1));
    reg_write(REG_PL_SUSTAINED, 32'hFF_FFFF);
    reg_write(REG_GAIN_SUSTAINED, 32'd0);
    reg_write(REG_LOOP_MARGIN, 32'hFFFF);
    pwr_commit();
    pwr_watch(3);
    alloc_sw_caps(PWR_R0);
    reg_write(REG_LOOP_MARGIN, NUM_CORES * (ALLOC_RUN_RATIO - PWR_R0));
    pwr_commit();
    pwr_watch(4);
    alloc_sw_caps(255);
    reg_write(REG_LOOP_MARGIN, 32'hFFFF);
    pwr_commit();
    pwr_watch(3);
    tb_check(pwr_model.budget == NUM_CORES * ALLOC_RUN_RATIO,
             $sformatf("budget %0d after tracking, expected %0d", pwr_model.budget,
                       NUM_CORES * ALLOC_RUN_RATIO));
    alloc_check_caps("before the commits");
    reg_write(REG_STATUS, 32'hFFFF);
    pwr_model.overruns = 0;

    worst = -1;
    alloc_run_case("commit in the last cycle of a run", ALLOC_RUN_BUSY + 40, 2, 1'b0, latency);
    if (latency > worst) worst = latency;
    alloc_run_case("commit in the middle of a run", ALLOC_RUN_BUSY / 2 + 40, 2, 1'b0, latency);
    if (latency > worst) worst = latency;
    alloc_run_case("commit in the first cycle of a run", 41, 2, 1'b0, latency);
    if (latency > worst) worst = latency;
    alloc_run_case("five commits at ticks of 41 cycles", 41, 5, 1'b0, latency);
    if (latency > worst) worst = latency;
    reg_read(REG_STATUS, status);
    tb_check(!status[STS_ALLOC_OVERRUN], "ALLOC_OVERRUN set at a constant budget");
    alloc_run_case("commit with a budget waiting for the run", 41, 2, 1'b1, latency);
    if (latency > worst) worst = latency;
    reg_read(REG_STATUS, status);
    tb_check(status[STS_ALLOC_OVERRUN], "ALLOC_OVERRUN clear after a budget waited for a run");
    tb_measure("commit after discarded runs to the lowered caps, no commit following", worst,
               ALLOC_LATE);

    tb_check(pwr_model.budget > pwr_model.floor_budget() &&
             pwr_model.budget < pwr_model.ceiling_budget(),
             $sformatf("budget %0d outside the floor %0d and ceiling %0d budgets", pwr_model.budget,
                       pwr_model.floor_budget(), pwr_model.ceiling_budget()));
    reg_write(REG_TIMEBASE, {6'd0, 10'd1, 6'd0, 10'(PWR_TICK)});
    pwr_commit();
    pwr_watch(3);
    alloc_check_caps("after the commits");
    pwr_watch_report(1'b1);
    sb_finish("alloc_commit_run");
  endtask

  // ALLOC_BURST_COMMIT
  // The burst limit's condition with a commit: from a steady idle a step to
  // 2 times PL_BURST, and at the tick that closes the step's window a commit
  // that sets PL_BURST from 1.5 times its value and raises the MAX of the
  // last core from 128 to 255. +BURST_SHIFT takes a list.
  task automatic alloc_burst_commit();
    int shifts[$];
    burst_list("BURST_SHIFT", "4", shifts);
    tb_check(shifts.size() > 0, "no SHORT_SHIFT selected");
    sb_start();
    foreach (shifts[i]) begin
      int a, from, latency;
      longint dynamic, full, limit;
      longint unsigned tick, step_tick;
      real overshoot, predicted;
      string name;
      if (i > 0) burst_restart();
      a = 1 << shifts[i];
      dynamic = burst_unconstrained(1.0, 0);
      limit = longint'(real'(dynamic) / 2.0 + 0.5);
      full = dynamic;
      tb_check(limit >= BURST_LIMIT_LOW && limit <= BURST_LIMIT_HIGH,
               $sformatf("PL_BURST %0d is outside the stated range", limit));
      reg_write(reg_core_alloc(NUM_CORES - 1), {6'd0, 2'd0, 8'd1, 8'd128, 8'd0});
      burst_setup(shifts[i], limit * 3 / 2, 0);
      reg_write(REG_STATUS, 32'hFFFF);
      pwr_model.overruns = 0;

      // Steady idle, the step at the start of a window, the commit at its end
      burst_demand(0.0);
      pwr_watch(4 * a);
      pwr_after_tick(0);
      step_tick = pwr_model.last_tick_cycle;
      burst_demand(1.0);
      reg_write(REG_PL_BURST, 32'(limit));
      reg_write(reg_core_alloc(NUM_CORES - 1), {6'd0, 2'd0, 8'd1, 8'd255, 8'd0});
      reg_write(REG_COMMIT, 32'h1);
      from = pwr_log.size();
      fork
        alloc_window_latency(latency, tick);
        pwr_watch(32 * a);
      join
      tb_check(tick == step_tick + PWR_TICK,
               $sformatf("the commit landed at cycle %0d, not at the tick after the step at %0d",
                         tick, step_tick));
      reg_write(REG_STATUS, 32'h1);
      overshoot = burst_overshoot(from, 32 * a, limit);
      predicted = burst_predicted(shifts[i], real'(full) / real'(limit), 1'b0);
      name = $sformatf("burst overshoot, SHORT_SHIFT %0d, idle to %0.2f x PL_BURST, commit at the first tick after the step",
                       shifts[i], real'(full) / real'(limit));
      tb_info($sformatf("%s: PL_BURST %0d, overshoot %0.2f %%, predicted %0.1f %%, commit window caps after %0d cycles",
                        name, limit, overshoot, predicted, latency));
      if (latency >= 0) tb_measure("commit window at a burst step to the lowered caps", latency, ALLOC_LATE);
      pwr_measure_pct(name, overshoot, BURST_BOUND);
      alloc_check_overrun("commit at a burst step");
    end
    pwr_closed_loop_stop();
    pwr_watch_report(1'b1);
    sb_finish("alloc_burst_commit");
  endtask

  // LOOP_COMMIT_DROPPED
  // Two settings sets take turns, each committed at a tick that the loops
  // drop, while the sustained and burst loops move the budget in closed loop.
  // The narrow set halves every core's MAX and holds the budget near half of
  // the wide set's, so a run that took any of its settings late would report
  // a different budget than the model's.
  typedef struct {
    int min_ratio;
    int max_ratio;
    int short_shift;
    int loop_en;
    int sustained_ratio;  // per-core ratio at which each limit binds
    int burst_ratio;
    int temp_target;
    int kp[3];
    int ki[3];
    int margin;
  } loop_settings;

  localparam int LOOP_TEMP_CODE = 300;  // every sensor, below THERM_T0
  localparam int LOOP_SETTLE_RUNS = 20;
  bit loop_busy = 1'b0;

  function automatic loop_settings loop_set(input bit narrow);
    loop_settings s;
    s.min_ratio = narrow ? 32 : 24;
    s.max_ratio = narrow ? 120 : 240;
    s.short_shift = narrow ? 5 : 4;
    s.loop_en = narrow ? 7 : 3;
    s.sustained_ratio = narrow ? 88 : 176;
    s.burst_ratio = narrow ? 130 : 400;
    s.temp_target = narrow ? LOOP_TEMP_CODE - 4 : LOOP_TEMP_CODE + 60;
    s.kp = narrow ? '{160, 120, 2048} : '{96, 240, 1024};
    s.ki = narrow ? '{32, 32, 1024} : '{24, 16, 256};
    s.margin = narrow ? 40000 : 65535;
    return s;
  endfunction

  // The weights shrink as the tick grows, so a budget unit draws about the
  // same window power at every tick and the loops keep their dynamics.
  function automatic int loop_weight(input int tick_cycles);
    return 255 * 16 / tick_cycles;
  endfunction

  // Window power of every core at `ratio` with the workload at scale 1
  function automatic longint loop_power_at(input int ratio, input int tick_cycles);
    return longint'(NUM_CORES) * tick_cycles * 20 * loop_weight(tick_cycles) * ratio /
           (255 * 256);
  endfunction

  function automatic int loop_floor(input loop_settings s);
    return NUM_CORES * ((s.min_ratio > PWR_R0) ? s.min_ratio : PWR_R0);
  endfunction

  function automatic int loop_ceiling(input loop_settings s);
    return NUM_CORES * ((s.max_ratio > s.min_ratio) ? s.max_ratio : s.min_ratio);
  endfunction

  task automatic loop_write_settings(input loop_settings s, input int tick_cycles);
    reg_write(REG_PWR_CTRL, pwr_ctrl(s.short_shift, 4, s.loop_en, 1'b1));
    reg_write(REG_PL_SUSTAINED, 32'(loop_power_at(s.sustained_ratio, tick_cycles)));
    reg_write(REG_PL_BURST, 32'(loop_power_at(s.burst_ratio, tick_cycles)));
    reg_write(REG_TEMP_TARGET, s.temp_target);
    reg_write(REG_GAIN_SUSTAINED, pwr_gain(s.kp[0], s.ki[0]));
    reg_write(REG_GAIN_BURST, pwr_gain(s.kp[1], s.ki[1]));
    reg_write(REG_GAIN_TEMP, pwr_gain(s.kp[2], s.ki[2]));
    reg_write(REG_LOOP_MARGIN, s.margin);
    for (int c = 0; c < NUM_CORES; c++)
      reg_write(reg_core_alloc(c), {6'd0, 2'd0, 8'd1, 8'(s.max_ratio), 8'(s.min_ratio)});
  endtask

  task automatic loop_workload();
    bit high;
    high = 1'b0;
    while (loop_busy) begin
      pwr_demand(high ? 1.25 : 1.0);
      high = !high;
      wait_cycles(300);
    end
  endtask

  task automatic loop_settle(input int runs);
    repeat (runs) burst_after_taken_tick(0);
  endtask

  // Model record of the tick at `at`, which must be one the model can compare
  function automatic kpu_power_tick loop_tick_at(input longint unsigned at);
    kpu_power_tick t;
    t.cycle = 0;
    foreach (pwr_model.ticks[i]) if (pwr_model.ticks[i].cycle == at) t = pwr_model.ticks[i];
    tb_check(t.cycle == at, $sformatf("no model record of the tick at cycle %0d", at));
    tb_check(!t.uncertain, $sformatf("the tick at cycle %0d sampled a moving input", at));
    return t;
  endfunction

  // Reads CHIP_BUDGET 42 cycles after the taken tick at `at`.
  task automatic loop_check_report(input string what, input longint unsigned at, output int seen);
    kpu_power_tick t;
    longint unsigned read_at;
    while (cycle < at + PWR_BUDGET_DELAY) @(posedge clk);
    pwr_read_at(REG_CHIP_BUDGET, seen, read_at);
    t = loop_tick_at(at);
    tb_check(t.ran, $sformatf("%s: the loops dropped the tick at cycle %0d", what, at));
    tb_check(read_at < at + kpu_power_model::LOOP_GAP + kpu_power_model::BUDGET_LATENCY,
             $sformatf("%s: CHIP_BUDGET read at cycle %0d, after the next report could come", what,
                       read_at));
    tb_check(seen == t.budget,
             $sformatf("%s: CHIP_BUDGET at cycle %0d after the tick at cycle %0d is %0d, expected %0d",
                       what, read_at, at, seen, t.budget));
  endtask

  // Every core's ratio against the allocation of the commit's run, and that
  // allocation against the new floors and caps.
  task automatic loop_check_caps(input string what, input int expected[], input loop_settings s);
    int wrong, lowest, highest, floor_ratio, cap_ratio;
    floor_ratio = loop_floor(s) / NUM_CORES;
    cap_ratio = loop_ceiling(s) / NUM_CORES;
    wrong = 0;
    lowest = 255;
    highest = 0;
    @(negedge clk);
    for (int c = 0; c < NUM_CORES; c++) begin
      int seen;
      seen = m_clk_ratio[c*8+:8];
      if (seen < lowest) lowest = seen;
      if (seen > highest) highest = seen;
      if (seen != expected[c] || seen < floor_ratio || seen > cap_ratio) begin
        wrong++;
        if (wrong <= 4)
          tb_fail($sformatf("%s: core %0d at ratio %0d, allocation %0d, limits %0d to %0d", what, c,
                            seen, expected[c], floor_ratio, cap_ratio));
      end
    end
    tb_check(wrong == 0, $sformatf("%s: %0d cores off the commit's allocation", what, wrong));
    tb_info($sformatf("%s: ratios %0d to %0d, limits %0d to %0d", what, lowest, highest,
                      floor_ratio, cap_ratio));
  endtask

  // One commit of `to` at the tick `offset` cycles after a taken tick.
  task automatic loop_cross(input int tick_cycles, input int offset, input bit narrow);
    loop_settings from, to;
    longint unsigned taken, target, next_taken, report;
    kpu_power_tick crossed, next_run;
    int latency, crossed_seen, next_seen, commits_before;
    int commit_caps[];
    longint unsigned commit_tick;
    string what;
    from = loop_set(!narrow);
    to = loop_set(narrow);
    what = $sformatf("TICK_CYCLES %0d, %s set committed %0d cycles after a taken tick",
                     tick_cycles, narrow ? "narrow" : "wide", offset);

    // Timebase, with the limits of the set in force scaled to it
    if (pwr_model.tick_cycles != tick_cycles) begin
      reg_write(REG_TIMEBASE, {16'd1, 16'(tick_cycles)});
      reg_write(REG_PWR_WEIGHT, {4{8'(loop_weight(tick_cycles))}});
      reg_write(REG_PL_SUSTAINED, 32'(loop_power_at(from.sustained_ratio, tick_cycles)));
      reg_write(REG_PL_BURST, 32'(loop_power_at(from.burst_ratio, tick_cycles)));
      reg_write(REG_STATUS, 32'h1);
      pwr_commit();
      loop_settle(LOOP_SETTLE_RUNS);
    end
    loop_write_settings(to, tick_cycles);
    reg_write(REG_STATUS, 32'h1);

    // The commit request lands between the tick before the target and the target
    burst_after_taken_tick(0);
    taken = pwr_model.ticks[$].cycle;
    target = taken + offset;
    while (cycle + tick_cycles / 2 + 1 < target) @(posedge clk);
    commits_before = pwr_model.commits;
    fork
      alloc_window_latency(latency, commit_tick);
      begin
        reg_write(REG_COMMIT, 32'h1);
        while (pwr_model.commits == commits_before) @(posedge clk);
        tb_check(pwr_model.last_commit_cycle == target,
                 $sformatf("%s: the commit landed at cycle %0d, planned for %0d", what,
                           pwr_model.last_commit_cycle, target));
        begin
          kpu_power_tick t;
          t = loop_tick_at(target);
          tb_check(t.ran == (offset > kpu_power_model::BUDGET_LATENCY),
                   $sformatf("%s: the tick of the commit at cycle %0d was %s", what, target,
                             t.ran ? "taken" : "dropped"));
        end

        // Report of the crossed run
        loop_check_report($sformatf("%s, crossed run", what), taken, crossed_seen);
        crossed = loop_tick_at(taken);
        tb_check(crossed.run_floor == loop_floor(from) && crossed.run_ceiling == loop_ceiling(from),
                 $sformatf("%s: the crossed run has F %0d and C %0d in the model", what,
                           crossed.run_floor, crossed.run_ceiling));
        if (narrow)
          tb_check(crossed.budget > loop_ceiling(to),
                   $sformatf("%s: crossed budget %0d is not above the new C %0d", what,
                             crossed.budget, loop_ceiling(to)));

        // Allocation of the commit's run, from its start at the report
        report = (offset > kpu_power_model::BUDGET_LATENCY) ? target : taken;
        report += kpu_power_model::BUDGET_LATENCY;
        while (cycle < report + 3) @(posedge clk);
        commit_caps = pwr_model.caps;

        // Report of the next run
        next_taken = 0;
        while (next_taken == 0) begin
          foreach (pwr_model.ticks[i])
            if (next_taken == 0 && pwr_model.ticks[i].ran && pwr_model.ticks[i].cycle > taken)
              next_taken = pwr_model.ticks[i].cycle;
          if (next_taken == 0) @(posedge clk);
        end
        loop_check_report($sformatf("%s, next run", what), next_taken, next_seen);
        next_run = loop_tick_at(next_taken);
        tb_check(next_run.run_floor == loop_floor(to) && next_run.run_ceiling == loop_ceiling(to),
                 $sformatf("%s: the next run has F %0d and C %0d in the model", what,
                           next_run.run_floor, next_run.run_ceiling));
        tb_check(next_seen >= loop_floor(to) && next_seen <= loop_ceiling(to),
                 $sformatf("%s: next budget %0d outside %0d to %0d", what, next_seen,
                           loop_floor(to), loop_ceiling(to)));
      end
    join

    // Caps of the commit's run on every core
    while (cycle < target + ALLOC_LATE + 8) @(posedge clk);
    loop_check_caps(what, commit_caps, to);
    if (latency >= 0)
      tb_measure($sformatf("commit %0d cycles after a taken tick to the lowered caps", offset),
                 latency, ALLOC_LATE);
    tb_info($sformatf("%s: taken tick %0d, commit at %0d, crossed budget %0d (C %0d before, %0d after), next run at %0d budget %0d",
                      what, taken, target, crossed_seen, loop_ceiling(from), loop_ceiling(to),
                      next_taken, next_seen));
  endtask

  // TICK_CYCLES and the commit's cycle after the taken tick. The last is a
  // taken tick, at which the run before still writes its integrators.
  // +LOOP_PLACE takes a list of indices.
  int loop_placements[5][2] = '{'{16, 16}, '{20, 20}, '{16, 32}, '{40, 40}, '{41, 41}};

  task automatic loop_commit_dropped();
    int places[$];
    int first_tick;
    bit [31:0] status;
    burst_list("LOOP_PLACE", "0,1,2,3,4", places);
    tb_check(places.size() > 0, "no placement selected");
    first_tick = loop_placements[places[0]][0];
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    pwr_base_config(first_tick, 1);
    reg_write(REG_SENSOR_STALE, 32'd0);
    reg_write(REG_PWR_WEIGHT, {4{8'(loop_weight(first_tick))}});
    loop_write_settings(loop_set(1'b0), first_tick);
    pwr_commit();
    u_sensors.send_all(LOOP_TEMP_CODE);
    pwr_scaled = 1'b1;
    u_workload.set_scaling(1'b1);
    loop_busy = 1'b1;
    fork
      loop_workload();
    join_none
    loop_settle(4 * LOOP_SETTLE_RUNS);
    reg_write(REG_STATUS, 32'hFFFF);
    pwr_model.overruns = 0;

    foreach (places[i]) begin
      int tick_cycles, offset;
      tick_cycles = loop_placements[places[i]][0];
      offset = loop_placements[places[i]][1];
      loop_cross(tick_cycles, offset, 1'b1);
      loop_settle(LOOP_SETTLE_RUNS);
      loop_cross(tick_cycles, offset, 1'b0);
      loop_settle(LOOP_SETTLE_RUNS);
    end

    loop_busy = 1'b0;
    pwr_closed_loop_stop();
    reg_read(REG_STATUS, status);
    tb_check(status[STS_ALLOC_OVERRUN] == (pwr_model.overruns > 0),
             $sformatf("ALLOC_OVERRUN %0d, model overruns %0d", status[STS_ALLOC_OVERRUN],
                       pwr_model.overruns));
    tb_info($sformatf("%0d ticks dropped, %0d allocator runs discarded by a commit, %0d overruns",
                      pwr_model.dropped_ticks, pwr_model.discarded_runs, pwr_model.overruns));
    sb_finish("loop_commit_dropped");
  endtask

  // DISPATCH
  task automatic dispatch_power(input string name, output bit found);
    string gains;
    if ($value$plusargs("PWR_GAINS=%s", gains))
      void'($sscanf(gains, "%d,%d,%d,%d", pwr_kp_sustained, pwr_ki_sustained, pwr_kp_burst,
                    pwr_ki_burst));
    found = 1'b1;
    case (name)
      "pwr_estimate": pwr_estimate();
      "pwr_sustained_settle": pwr_sustained_settle();
      "pwr_burst_overshoot": pwr_burst_overshoot();
      "pwr_burst_alone": pwr_burst_alone();
      "pwr_burst_quiet": pwr_burst_quiet();
      "pwr_burst_first_tick": pwr_burst_first_tick();
      "pwr_burst_headroom": pwr_burst_headroom();
      "pwr_burst_leak": pwr_burst_leak();
      "pwr_burst_floor": pwr_burst_floor();
      "pwr_burst_dropped": pwr_burst_dropped();
      "pwr_windup": pwr_windup();
      "pwr_track_margin": pwr_track_margin();
      "pwr_hold_prochot": pwr_hold_prochot();
      "pwr_hold_vrhot": pwr_hold_vrhot();
      "pwr_hold_thermal": pwr_hold_thermal();
      "pwr_hold_long": pwr_hold_long();
      "pwr_hold_partial": pwr_hold_partial();
      "pwr_hold_phase": pwr_hold_phase();
      "pwr_hold_step": pwr_hold_step();
      "pwr_hold_dropped": pwr_hold_dropped();
      "pwr_hold_short_tick": pwr_hold_short_tick();
      "pwr_hold_settling": pwr_hold_settling();
      "pwr_floor": pwr_floor();
      "pwr_quantization": pwr_quantization();
      "alloc_rounding": alloc_rounding();
      "alloc_classes": alloc_classes();
      "alloc_commit": alloc_commit();
      "alloc_commit_stream": alloc_commit_stream();
      "alloc_commit_dropped": alloc_commit_dropped();
      "alloc_burst_commit": alloc_burst_commit();
      "alloc_overrun": alloc_overrun();
      "alloc_overrun_cancel": alloc_overrun_cancel();
      "alloc_commit_run": alloc_commit_run();
      "loop_commit_dropped": loop_commit_dropped();
      default: found = 1'b0;
    endcase
  endtask
