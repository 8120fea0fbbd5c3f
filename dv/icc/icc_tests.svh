  // TEST SETTINGS
  // Gains per SHIFT from the specification's table of the sustained loop.
  int cfg_shift = 3;
  int cfg_kp = 160;
  int cfg_ki = 32;
  int cfg_sustained = 400;
  localparam int TABLE_R0 = 20;
  localparam int TABLE_R15 = 240;

  function automatic void read_settings();
    void'($value$plusargs("SHIFT=%d", cfg_shift));
    case (cfg_shift)
      2: begin
        cfg_kp = 96;
        cfg_ki = 28;
      end
      3: begin
        cfg_kp = 160;
        cfg_ki = 32;
      end
      default: begin
        cfg_shift = 4;
        cfg_kp = 288;
        cfg_ki = 48;
      end
    endcase
  endfunction

  // COMMON STEPS
  task automatic set_limit(input int limit, input int hyst);
    @(posedge clk);
    icc_limit <= 10'(limit);
    icc_hyst <= 10'(hyst);
  endtask

  task automatic set_loop(input bit [NUM_PLANES-1:0] en, input bit loop_en, input int shift,
                          input int kp, input int ki, input int sustained);
    @(posedge clk);
    icc_en <= en;
    icc_loop_en <= loop_en;
    icc_shift <= 4'(shift);
    icc_kp <= 16'(kp);
    icc_ki <= 16'(ki);
    icc_sustained <= 10'(sustained);
  endtask

  // Sends one code and waits until the capture has certainly taken it.
  task automatic send_wait(input int z, input int code);
    imon.send(z, code);
    wait_cycles(6);
  endtask

  task automatic start_senders(input int low, input int high);
    for (int z = 0; z < NUM_PLANES; z++)
      imon.set_period(z, $urandom_range(high, low), real'($urandom_range(999)) / 1000.0);
  endtask

  // CLOSED-LOOP PLANT
  // Every plane gets its own g and leakage, chosen so that its loop settles
  // at a ratio of 150 to 180 at ICC_SUSTAINED. A step of g by 1.5 then
  // leaves the settled ratio at 100 or more, and g stays within 2 to 6.
  real plant_g[NUM_PLANES];
  real plant_leak[NUM_PLANES];

  task automatic start_plant(input int sustained, input int noise);
    for (int z = 0; z < NUM_PLANES; z++) begin
      real ratio, leak, g;
      do begin
        ratio = real'($urandom_range(180, 150));
        leak = real'($urandom_range(100));
        g = (real'(sustained) - leak) / ratio;
      end while (g < 2.0 || g > 4.0);
      plant_g[z] = g;
      plant_leak[z] = leak;
      imon.set_plant(z, 1'b1, g, leak);
      imon.set_noise(z, noise);
    end
    resolver_on = 1'b1;
  endtask

  task automatic scale_plant(input real factor);
    for (int z = 0; z < NUM_PLANES; z++) begin
      plant_g[z] *= factor;
      imon.set_plant(z, 1'b1, plant_g[z], plant_leak[z]);
    end
  endtask

  // The specification's conditions of the settling target. ICC_SUSTAINED
  // stays at 660 or below, so that the step by 1.5 keeps the current
  // below LIMIT.
  task automatic settle_conditions();
    tick_cycles = 425;
    dwell = 425;
    cfg_sustained = $urandom_range(660, 400);
    cap_ratio = 60;
    cap_duty = 16;
    @(posedge clk);
    icc_stale_ticks <= 16'd8;
    icc_limit <= 10'd1023;
    icc_hyst <= 10'd16;
    icc_backoff <= 8'd8;
    point0_ratio <= 8'(TABLE_R0);
    point15_ratio <= 8'(TABLE_R15);
    start_plant(cfg_sustained, 2);
    start_senders(64, 1024);
  endtask

  function automatic real average_of(input int z);
    return real'(model.avg[z]) / 256.0;
  endfunction

  // Runs a window of runs after a step and returns the runs to settle of
  // the slowest plane: the last run whose average lies outside 2% of the
  // target. From run 50 on, it also keeps the largest difference of the
  // fixed-point and double-precision averages, in percent of the target.
  real worst_quant = 0.0;

  task automatic measure_window(input int window, input int target, output int worst);
    int settled_at[NUM_PLANES];
    real band;
    band = 0.02 * real'(target);
    for (int z = 0; z < NUM_PLANES; z++) settled_at[z] = 0;
    for (int run = 1; run <= window; run++) begin
      wait_runs(1);
      for (int z = 0; z < NUM_PLANES; z++) begin
        real level, diff;
        level = average_of(z);
        if (level > real'(target) + band || level < real'(target) - band) settled_at[z] = run;
        if (run >= 50) begin
          diff = 100.0 * (level - model.avg_real[z]) / real'(target);
          if (diff < 0.0) diff = -diff;
          if (diff > worst_quant) worst_quant = diff;
        end
      end
    end
    worst = 0;
    for (int z = 0; z < NUM_PLANES; z++) if (settled_at[z] > worst) worst = settled_at[z];
  endtask

  task automatic measure_pct(input string name, input real value, input real bound);
    tb_checks++;
    $display("MEASURE %s = %0.2f %% (bound %0.2f %%)", name, value, bound);
    if (value > bound) tb_fail($sformatf("%s is %0.2f %%, bound %0.2f %%", name, value, bound));
  endtask

  // DOUBLE-PRECISION COPY'S PLANT
  // Each sample that the design is sent is given to the copy as the same
  // plant's current, with the same noise, at the copy's own cap three cycles
  // late as the stand-in has it. A cap at R15 is not in force on either copy.
  real real_cap_delay[3][NUM_PLANES];
  bit quant_on = 1'b0;

  always @(posedge clk) begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      real_cap_delay[2][z] <= real_cap_delay[1][z];
      real_cap_delay[1][z] <= real_cap_delay[0][z];
      real_cap_delay[0][z] <= (model == null) ? 0.0 : model.out_real[z];
    end
  end

  for (genvar g = 0; g < NUM_PLANES; g++) begin : g_quant
    always @(vr_imon_toggle[g]) begin
      if (quant_on) begin
        real ratio;
        ratio = real'(demand[g]);
        if (real_cap_delay[2][g] < real'(point15_ratio) && real_cap_delay[2][g] < ratio)
          ratio = real_cap_delay[2][g];
        model.sample_real[g] = imon.plant_k[g] * ratio * imon.duty[g] + imon.plant_leak[g] +
                               real'(imon.noise_last[g]);
      end
    end
  end

  // PEAK HYSTERESIS
  task automatic expect_peak(input int z, input bit expected, input string what);
    tb_check(peak_state[z] === expected,
             $sformatf("plane %0d %s: peak state %0b, expected %0b", z, what, peak_state[z], expected));
  endtask

  task automatic test_peak_hyst();
    int limit, hyst, code;
    icc_stale_ticks <= 16'd0;
    icc_en <= '1;
    for (int z = 0; z < NUM_PLANES; z++) begin
      limit = $urandom_range(900, 100);
      hyst = $urandom_range(60, 2);
      set_limit(limit, hyst);
      send_wait(z, limit - 1);
      expect_peak(z, 1'b0, "at LIMIT - 1");
      send_wait(z, limit);
      expect_peak(z, 1'b1, "at LIMIT");
      send_wait(z, limit - hyst);
      expect_peak(z, 1'b1, "at LIMIT - HYST");
      send_wait(z, limit - hyst - 1);
      expect_peak(z, 1'b0, "one below LIMIT - HYST");
      send_wait(z, limit - hyst);
      expect_peak(z, 1'b0, "back at LIMIT - HYST");
      send_wait(z, limit + 1);
      expect_peak(z, 1'b1, "above LIMIT");

      // HYST above LIMIT saturates the release level at 0
      set_limit(limit, limit + 5);
      send_wait(z, 0);
      expect_peak(z, 1'b1, "code 0 with HYST above LIMIT");
      set_limit(limit, hyst);
      wait_cycles(COMMIT_EDGE);
      expect_peak(z, 1'b0, "code 0 once HYST is back");

      // A lowered LIMIT sets the state on the held sample, a raised one
      // clears it, each at the second edge.
      code = limit - 1;
      send_wait(z, code);
      expect_peak(z, 1'b0, "below LIMIT");
      set_limit(code - 10, hyst);
      wait_cycles(COMMIT_EDGE - 1);
      expect_peak(z, 1'b0, "one edge after a lower LIMIT");
      wait_cycles(1);
      expect_peak(z, 1'b1, "two edges after a lower LIMIT");
      set_limit(code + hyst + 1, hyst);
      wait_cycles(COMMIT_EDGE);
      expect_peak(z, 1'b0, "after a raised LIMIT");
    end
  endtask

  // PEAK LATENCY
  // Counts rising edges from a toggle change to peak_cap_active, and from
  // there to the release, with the toggle at a random point of the cycle.
  task automatic test_peak_latency();
    int worst_set, worst_clear;
    worst_set = 0;
    worst_clear = 0;
    icc_stale_ticks <= 16'd0;
    icc_en <= '1;
    set_limit(500, 20);
    for (int z = 0; z < NUM_PLANES; z++) begin
      for (int rep = 0; rep < 3; rep++) begin
        for (int dir = 0; dir < 2; dir++) begin
          int edges;
          @(posedge clk);
          #(real'($urandom_range(1900)) / 1000.0);
          imon.send(z, dir == 0 ? 520 : 300);
          edges = 0;
          while (peak_cap_active[z] !== (dir == 0)) begin
            @(posedge clk);
            edges++;
            @(negedge clk);
            if (edges > 20) break;
          end
          tb_check(edges == PEAK_EDGE,
                   $sformatf("plane %0d: peak_cap_active %s at edge %0d, expected %0d", z,
                             dir == 0 ? "set" : "cleared", edges, PEAK_EDGE));
          if (dir == 0 && edges > worst_set) worst_set = edges;
          if (dir == 1 && edges > worst_clear) worst_clear = edges;
          wait_cycles(8);
        end
      end
    end
    tb_measure("icc_unit_peak_latency_set", worst_set, PEAK_EDGE, "edges");
    tb_measure("icc_unit_peak_latency_clear", worst_clear, PEAK_EDGE, "edges");
  endtask

  // STALE
  task automatic test_stale();
    int stale_ticks, quiet;
    stale_ticks = $urandom_range(8, 6);
    tick_cycles = 40;
    @(posedge clk);
    icc_stale_ticks <= 16'(stale_ticks);
    icc_en <= '1;
    icc_sustained <= 10'(cfg_sustained);
    icc_kp <= 16'(cfg_kp);
    icc_ki <= 16'(cfg_ki);
    icc_shift <= 4'(cfg_shift);

    // No sample since reset: the count reaches STALE at the end of the
    // STALE-th tick cycle after reset, and the flag follows one edge later.
    do_reset(3);
    begin
      int ticks_seen;
      ticks_seen = 0;
      while (ticks_seen < stale_ticks) begin
        @(posedge clk);
        if (tick) ticks_seen++;
      end
      @(negedge clk);
      for (int z = 0; z < NUM_PLANES; z++)
        tb_check(imon_stale[z] === 1'b0, $sformatf("plane %0d stale at the %0d-th tick", z,
                                                   stale_ticks));
      @(negedge clk);
      for (int z = 0; z < NUM_PLANES; z++) begin
        tb_check(imon_stale[z] === 1'b1 && event_stale[z] === 1'b1,
                 $sformatf("plane %0d not stale, or no event, the cycle after the %0d-th tick",
                           z, stale_ticks));
        tb_check(peak_cap_active[z] === 1'b1,
                 $sformatf("plane %0d stale without sample but its peak source is idle", z));
      end
      tb_check(status_stale_set === 1'b1, "no stale status pulse");
    end

    // A sample ends the stale state
    for (int z = 0; z < NUM_PLANES; z++) imon.send(z, 200 + 10 * z);
    wait_cycles(8);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(imon_stale[z] === 1'b0 && imon_valid[z] === 1'b1,
               $sformatf("plane %0d still stale after a sample", z));

    // Loop running on samples, then one plane goes quiet
    start_plant(400, 1);
    start_senders(64, 200);
    icc_loop_en <= 1'b1;
    wait_runs(20);
    quiet = $urandom_range(NUM_PLANES - 1);
    imon.set_period(quiet, 0, 0.0);
    wait (imon_stale[quiet] === 1'b1);
    begin
      int average, cap, sample;
      // A run that latched the plane before it went stale still moves it.
      wait_cycles(RUN_LEN + 2);
      wait_runs(1);
      average = int'(imon_average[quiet*10+:10]);
      cap = cap_of(quiet);
      sample = int'(imon_sample[quiet*10+:10]);
      wait_runs(12);
      tb_check(int'(imon_average[quiet*10+:10]) == average,
               $sformatf("plane %0d average moved while stale", quiet));
      tb_check(cap_of(quiet) == cap, $sformatf("plane %0d cap moved while stale", quiet));
      tb_check(int'(imon_sample[quiet*10+:10]) == sample,
               $sformatf("plane %0d sample moved while stale", quiet));
    end
    begin
      int unsigned sent;
      sent = imon.count_of(quiet);
      imon.set_period(quiet, 64, 0.37);
      wait (imon.count_of(quiet) != sent);
      wait_cycles(6);
    end
    tb_check(imon_stale[quiet] === 1'b0, $sformatf("plane %0d stale after a new sample", quiet));
    wait_runs(8);

    // STALE of 0 turns the check off
    icc_stale_ticks <= 16'd0;
    imon.set_period(quiet, 0, 0.0);
    wait_runs(stale_ticks + 4);
    tb_check(imon_stale[quiet] === 1'b0, $sformatf("plane %0d stale with STALE 0", quiet));
  endtask

  // ENABLE
  task automatic test_enable();
    tick_cycles = 64;
    icc_stale_ticks <= 16'd8;
    // A fixed current above LIMIT and the target, with no plane held
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon.set_current(z, real'($urandom_range(500, 300)));
      imon.set_noise(z, 2);
    end
    start_senders(64, 300);
    set_limit(200, 10);
    set_loop('0, 1'b1, cfg_shift, cfg_kp, cfg_ki, 100);
    wait_runs(30);
    tb_check(peak_cap_active === '0, "peak source active with every plane disabled");
    tb_check(current_cap_active === '0, "current source active with every plane disabled");
    tb_check(peak_state !== '0, "no plane in its peak state");

    // Each plane alone
    for (int z = 0; z < NUM_PLANES; z++) begin
      icc_en <= NUM_PLANES'(1) << z;
      wait_runs(20);
      for (int other = 0; other < NUM_PLANES; other++) begin
        tb_check(peak_cap_active[other] === (other == z),
                 $sformatf("plane %0d alone: peak source of plane %0d is %0b", z, other,
                           peak_cap_active[other]));
        tb_check(current_cap_active[other] === (other == z),
                 $sformatf("plane %0d alone: current source of plane %0d is %0b", z, other,
                           current_cap_active[other]));
      end
    end

    // Loop off with every plane enabled
    icc_en <= '1;
    icc_loop_en <= 1'b0;
    wait_runs(3);
    tb_check(current_cap_active === '0, "current source active with LOOP_EN clear");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) == int'(point15_ratio),
               $sformatf("plane %0d cap %0d with LOOP_EN clear", z, cap_of(z)));
  endtask

  // SETTLING UNDER LOAD STEPS, AND QUANTIZATION
  task automatic test_settle();
    real factors[4] = '{1.25, 0.8, 1.5, 0.67};
    int worst, runs;
    worst = 0;
    model.use_real_samples = 1'b1;
    quant_on = 1'b1;
    settle_conditions();
    wait_cycles(1100);
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    wait_runs(150);
    foreach (factors[i]) begin
      scale_plant(factors[i]);
      measure_window(110, cfg_sustained, runs);
      tb_info($sformatf("ICC_SUSTAINED %0d, g by %0.2f: settled after %0d runs", cfg_sustained,
                        factors[i], runs));
      if (runs > worst) worst = runs;
    end
    tb_measure($sformatf("icc_settle_shift%0d", cfg_shift), worst, 50, "runs");
    measure_pct($sformatf("icc_quantization_shift%0d", cfg_shift), worst_quant, 1.0);
  endtask

  // FLOOR
  task automatic test_floor();
    int low_current;
    settle_conditions();
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    wait_runs(60);
    tb_check(seen_floor_pulses == 0, "floor flag with a reachable target");

    // Below every plane's current at point 0
    low_current = 1023;
    for (int z = 0; z < NUM_PLANES; z++) begin
      int at_floor;
      at_floor = $rtoi(plant_g[z] * real'(TABLE_R0) + plant_leak[z]);
      if (at_floor < low_current) low_current = at_floor;
    end
    low_current = (low_current > 40) ? low_current - 30 : 10;
    icc_sustained <= 10'(low_current);
    wait_runs(80);
    tb_check(seen_floor_pulses > 0, "no floor flag with the target below point 0");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) == TABLE_R0,
               $sformatf("plane %0d cap %0d at the floor, point 0 is %0d", z, cap_of(z), TABLE_R0));
    tb_info($sformatf("%0d floor pulses", seen_floor_pulses));

    // Disabled loops never flag
    icc_loop_en <= 1'b0;
    wait_runs(2);
    seen_floor_pulses = 0;
    wait_runs(20);
    tb_check(seen_floor_pulses == 0, "floor flag with LOOP_EN clear");
  endtask

  // BACK-OFF ON REPEATED PEAK TRIPS
  // Under the settling conditions with SHIFT 3, load steps take each plane's
  // current at its applied ratio to 1.25 and 1.5 times LIMIT.
  task automatic test_backoff();
    real over[2] = '{1.25, 1.5};
    real base_g[NUM_PLANES];
    int limit, worst;
    worst = 0;
    // ICC_SUSTAINED of 400 to 480 keeps g within 6 at 1.5 times LIMIT.
    settle_conditions();
    cfg_sustained = $urandom_range(480, 400);
    start_plant(cfg_sustained, 2);
    limit = (cfg_sustained * 5) / 4;
    cap_ratio = 60;
    cap_duty = 16;
    // The loop settles before LIMIT comes down, as a plane that already
    // trips when its loop is enabled can stay held at every run.
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    wait_runs(150);
    @(posedge clk);
    icc_backoff <= 8'd8;
    icc_hyst <= 10'd16;
    icc_limit <= 10'(limit);
    wait_runs(10);
    for (int z = 0; z < NUM_PLANES; z++) base_g[z] = plant_g[z];
    foreach (over[i]) begin
      int trips, runs;
      trips = 0;
      for (int z = 0; z < NUM_PLANES; z++) begin
        trips -= seen_peak_asserts[z];
        plant_g[z] = (over[i] * real'(limit) - plant_leak[z]) /
                     real'(plane_ratio_max[z*8+:8]);
        imon.set_plant(z, 1'b1, plant_g[z], plant_leak[z]);
      end
      measure_window(110, cfg_sustained, runs);
      for (int z = 0; z < NUM_PLANES; z++) trips += seen_peak_asserts[z];
      $display("MEASURE icc_backoff_trips_%0d = %0d trips over %0d planes (reported, no bound)",
               $rtoi(over[i] * 100.0), trips, NUM_PLANES);
      tb_check(trips >= NUM_PLANES, $sformatf("the step to %0.2f times LIMIT tripped %0d times",
                                              over[i], trips));
      if (runs > worst) worst = runs;

      // back to the settled load
      for (int z = 0; z < NUM_PLANES; z++) begin
        plant_g[z] = base_g[z];
        imon.set_plant(z, 1'b1, plant_g[z], plant_leak[z]);
      end
      wait_runs(120);
    end
    tb_measure("icc_backoff_settle", worst, 50, "runs");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(model.backoffs[z] > 0, $sformatf("plane %0d never backed off", z));
  endtask

  // BACK-OFF AGAINST THE RUN'S INTEGRATOR WRITE
  // KP 0 leaves the cap at the integrator. A peak rise on every plane is
  // placed at each cycle of a run in turn, so the back-off falls before,
  // inside and after each plane's read-to-write window.
  task automatic test_backoff_window();
    tick_cycles = 200;
    icc_stale_ticks <= 16'd0;
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon.set_current(z, 300.0);
      ratio_drive[z] = 200;
    end
    start_senders(64, 100);
    set_limit(1023, 16);
    icc_backoff <= 8'd8;
    point0_ratio <= 8'(TABLE_R0);
    point15_ratio <= 8'(TABLE_R15);
    set_loop('1, 1'b1, 3, 0, 256, 310);
    wait_runs(12);
    backoff_check_on = 1'b1;
    for (int offset = 0; offset <= RUN_LEN + 2; offset++) begin
      @(posedge clk iff tick);
      wait_cycles(offset);
      icc_limit <= 10'd250;
      wait_runs(2);
      tb_check(peak_state === '1, $sformatf("offset %0d: no peak state", offset));
      icc_limit <= 10'd1023;
      wait_runs(8);
    end
    tb_check(model.backoffs[0] >= RUN_LEN + 3, "a peak rise without its back-off");

    // A rise while the plane is stale leaves the integrator alone
    icc_kp <= 16'd0;
    for (int z = 0; z < NUM_PLANES; z++) imon.set_period(z, 0, 0.0);
    icc_stale_ticks <= 16'd2;
    wait (imon_stale === '1);
    wait_runs(2);
    icc_limit <= 10'd250;
    wait_runs(2);
    for (int z = 0; z < NUM_PLANES; z++) imon.send(z, 300);
    icc_limit <= 10'd1023;
    wait_runs(3);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) == TABLE_R15, $sformatf("plane %0d backed off while stale", z));
  endtask

  // HELD AND RAISING
  // A held run leaves the integrator and the cap as they are, and a sample
  // captured while held does not enter the average.
  task automatic test_held();
    int cap_before[NUM_PLANES];
    int avg_before[NUM_PLANES];
    bit [NUM_PLANES-1:0] hold_mask;
    settle_conditions();
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    wait_runs(150);

    // Load falls and rises while each plane is held or raising
    hold_mask = NUM_PLANES'($urandom) | NUM_PLANES'(1);
    @(posedge clk);
    held_force <= hold_mask;
    plane_raising <= ~hold_mask;
    wait_runs(1);
    for (int z = 0; z < NUM_PLANES; z++) begin
      cap_before[z] = cap_of(z);
      avg_before[z] = int'(imon_average[z*10+:10]);
    end
    scale_plant(0.8);
    wait_runs(20);
    scale_plant(1.5);
    wait_runs(20);
    for (int z = 0; z < NUM_PLANES; z++) begin
      tb_check(cap_of(z) == cap_before[z],
               $sformatf("plane %0d cap moved from %0d to %0d while %s", z, cap_before[z],
                         cap_of(z), hold_mask[z] ? "held" : "raising"));
      tb_check(int'(imon_average[z*10+:10]) == avg_before[z],
               $sformatf("plane %0d average moved from %0d to %0d while %s", z, avg_before[z],
                         int'(imon_average[z*10+:10]), hold_mask[z] ? "held" : "raising"));
    end

    // Released, the loops settle again
    @(posedge clk);
    held_force <= '0;
    plane_raising <= '0;
    begin
      int runs;
      measure_window(110, cfg_sustained, runs);
      tb_measure("icc_held_release_settle", runs, 50, "runs");
    end
  endtask

  // SHORTEST TICK
  // The taken ticks are counted here from the tick line alone: a tick is
  // taken when more than the run length has passed since the last one.
  longint last_taken = -1000;
  int unsigned expect_taken = 0;
  int unsigned expect_dropped = 0;

  always @(posedge clk) begin
    if (!rst_n) last_taken = -1000;
    else if (tick) begin
      if (longint'(cycle) - last_taken > RUN_LEN) begin
        expect_taken++;
        last_taken = longint'(cycle);
      end else begin
        expect_dropped++;
      end
    end
  end

  task automatic test_tick_min();
    int periods[5];
    periods = '{1, 2, RUN_LEN, RUN_LEN + 1, $urandom_range(3 * RUN_LEN, 2)};
    icc_stale_ticks <= 16'd0;
    start_plant(400, 2);
    start_senders(64, 128);
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    foreach (periods[i]) begin
      int unsigned taken0, dropped0, runs0, model_taken0, model_dropped0;
      @(posedge clk);
      tick_cycles = periods[i];
      wait_cycles(RUN_LEN + 4);
      taken0 = expect_taken;
      dropped0 = expect_dropped;
      runs0 = seen_runs;
      model_taken0 = model.ticks_taken;
      model_dropped0 = model.ticks_dropped;
      wait_cycles(3000);
      tb_check(model.ticks_taken - model_taken0 == expect_taken - taken0,
               $sformatf("TICK_CYCLES %0d: model took %0d ticks, expected %0d", periods[i],
                         model.ticks_taken - model_taken0, expect_taken - taken0));
      tb_check(model.ticks_dropped - model_dropped0 == expect_dropped - dropped0,
               $sformatf("TICK_CYCLES %0d: model dropped %0d ticks, expected %0d", periods[i],
                         model.ticks_dropped - model_dropped0, expect_dropped - dropped0));
      tb_check(seen_runs - runs0 == expect_taken - taken0 ||
                   seen_runs - runs0 + 1 == expect_taken - taken0 ||
                   seen_runs - runs0 == expect_taken - taken0 + 1,
               $sformatf("TICK_CYCLES %0d: design ran %0d times, %0d ticks taken", periods[i],
                         seen_runs - runs0, expect_taken - taken0));
      tb_info($sformatf("TICK_CYCLES %0d: %0d ticks taken, %0d dropped", periods[i],
                        expect_taken - taken0, expect_dropped - dropped0));
    end
  endtask

  // RESET IN MID-PEAK AND MID-RUN
  task automatic test_reset();
    tick_cycles = 50;
    icc_stale_ticks <= 16'd6;
    start_plant(400, 1);
    start_senders(64, 90);
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    set_limit(300, 10);
    for (int rep = 0; rep < 6; rep++) begin
      wait_runs($urandom_range(6, 2));
      case (rep % 3)
        0: begin
          // mid-peak
          wait (peak_state !== '0);
          wait_cycles($urandom_range(5));
        end
        1: begin
          // mid-run
          wait (run_busy === 1'b1);
          wait_cycles($urandom_range(RUN_LEN - 1));
        end
        default: wait_cycles($urandom_range(200));
      endcase
      do_reset($urandom_range(12, 1));
      tb_check(peak_state === '0 && imon_valid === '0, "state left after reset");
    end

    // Toggles through reset with fast senders
    for (int z = 0; z < NUM_PLANES; z++) imon.set_period(z, 64, real'(z) / 8.0);
    repeat (4) begin
      wait_cycles($urandom_range(200, 20));
      do_reset($urandom_range(130, 1));
    end
    wait_runs(20);
  endtask

  // RANDOM MIX
  task automatic test_random();
    start_plant(400, 2);
    start_senders(64, 1024);
    for (int step = 0; step < 200; step++) begin
      int what;
      what = $urandom_range(12);
      @(posedge clk);
      case (what)
        0: icc_en <= NUM_PLANES'($urandom);
        1: icc_loop_en <= $urandom_range(3) != 0;
        2: icc_shift <= 4'($urandom_range(4, 2));
        3: begin
          icc_limit <= 10'($urandom_range(700, 150));
          icc_hyst <= 10'($urandom_range(9) == 0 ? $urandom_range(1023) : $urandom_range(60));
        end
        4: icc_sustained <= 10'($urandom_range(600, 100));
        5: icc_stale_ticks <= 16'($urandom_range(12));
        6: begin
          icc_kp <= 16'($urandom_range(9) == 0 ? $urandom : $urandom_range(1024));
          icc_ki <= 16'($urandom_range(9) == 0 ? $urandom : $urandom_range(256));
        end
        7: icc_backoff <= 8'($urandom_range(255));
        8: begin
          bit capped;
          capped = $urandom_range(1);
          held_force <= NUM_PLANES'($urandom) & NUM_PLANES'($urandom);
          plane_raising <= NUM_PLANES'($urandom) & NUM_PLANES'($urandom);
          present_force <= capped ? $urandom_range(254) : 255;
          caught_up_force <= capped ? NUM_PLANES'($urandom) : '0;
        end
        9: begin
          point0_ratio <= 8'($urandom_range(60, 8));
          point15_ratio <= 8'($urandom_range(255, 120));
        end
        10: tick_cycles = $urandom_range(3) == 0 ? $urandom_range(RUN_LEN + 2, 1)
                                                 : $urandom_range(500, 20);
        11: dwell = $urandom_range(500, 1);
        default: begin
          int z;
          z = $urandom_range(NUM_PLANES - 1);
          imon.set_plant(z, 1'b1, 2.0 + real'($urandom_range(400)) / 100.0,
                         real'($urandom_range(100)));
          imon.set_period(z, $urandom_range(1024, 64), real'($urandom_range(999)) / 1000.0);
          cap_ratio = $urandom_range(255);
          cap_duty = $urandom_range(32);
        end
      endcase
      if ($urandom_range(60) == 0) do_reset($urandom_range(6, 1));
      wait_cycles($urandom_range(1500, 1));
    end
    tb_info($sformatf("%0d ticks taken, %0d dropped, %0d floor pulses, %0d peak rises on plane 0",
                      model.ticks_taken, model.ticks_dropped, model.floor_hits,
                      model.peak_rises[0]));
  endtask

  // BACK-OFF AT ONCE
  // With the check on, a rise of the peak state on a plane whose loop is
  // enabled and that is neither stale nor held must show the plane's cap,
  // from the next cycle, at most BACKOFF below the Amax input, both as
  // they were in the cycle before the rise's first cycle, or at point 0.
  bit backoff_check_on = 1'b0;
  int unsigned backoffs_seen[NUM_PLANES];
  int backoff_bound[NUM_PLANES];
  bit [NUM_PLANES-1:0] backoff_due = '0;
  logic [NUM_PLANES-1:0] peak_state_q = '0;
  logic [NUM_PLANES*8-1:0] ratio_max_q = '0;
  logic [7:0] backoff_in_q = '0;

  initial for (int z = 0; z < NUM_PLANES; z++) backoffs_seen[z] = 0;

  always @(negedge clk) begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      if (backoff_due[z])
        tb_check(cap_of(z) <= backoff_bound[z],
                 $sformatf("plane %0d cap %0d in the cycle after its back-off, bound %0d", z,
                           cap_of(z), backoff_bound[z]));
      backoff_due[z] = 1'b0;
      if (backoff_check_on && rst_n && peak_state[z] === 1'b1 && peak_state_q[z] === 1'b0 &&
          icc_en[z] && icc_loop_en && imon_stale[z] === 1'b0 && !backoff_barred(z)) begin
        int amax;
        amax = int'(ratio_max_q[z*8+:8]);
        backoff_bound[z] = amax - int'(backoff_in_q);
        if (backoff_bound[z] < int'(point0_ratio)) backoff_bound[z] = int'(point0_ratio);
        backoff_due[z] = 1'b1;
        backoffs_seen[z]++;
      end
    end
    peak_state_q = peak_state;
    ratio_max_q = plane_ratio_max;
    backoff_in_q = icc_backoff;
  end

  // BACK-OFF WALK
  // Under the back-off settling conditions, one step to 1.5 times LIMIT.
  // Every trip lowers the cap at once, the trips are counted, and the
  // average settles within 2% of ICC_SUSTAINED inside 50 runs.
  task automatic test_backoff_walk();
    int limit, runs, trips;
    settle_conditions();
    cfg_sustained = $urandom_range(480, 400);
    start_plant(cfg_sustained, 2);
    limit = (cfg_sustained * 5) / 4;
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    wait_runs(150);
    @(posedge clk);
    icc_hyst <= 10'd16;
    icc_limit <= 10'(limit);
    wait_runs(10);
    backoff_check_on = 1'b1;
    trips = 0;
    for (int z = 0; z < NUM_PLANES; z++) begin
      trips -= seen_peak_asserts[z];
      plant_g[z] = (1.5 * real'(limit) - plant_leak[z]) / real'(plane_ratio_max[z*8+:8]);
      imon.set_plant(z, 1'b1, plant_g[z], plant_leak[z]);
    end
    measure_window(110, cfg_sustained, runs);
    for (int z = 0; z < NUM_PLANES; z++) trips += seen_peak_asserts[z];
    $display("MEASURE icc_backoff_walk_trips = %0d trips over %0d planes (reported, no bound)",
             trips, NUM_PLANES);
    tb_check(trips >= NUM_PLANES, $sformatf("the step tripped %0d times", trips));
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(backoffs_seen[z] > 0, $sformatf("plane %0d never backed off", z));
    tb_measure("icc_backoff_walk_settle", runs, 50, "runs");
  endtask

  // Fixed currents at a driven ratio of 200, KP and KI of 0 so that u
  // follows the integrator, and a loop started from R15.
  task automatic fixed_loop(input int current, input int r15);
    tick_cycles = 100;
    icc_stale_ticks <= 16'd0;
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon.set_current(z, real'(current));
      ratio_drive[z] = 200;
    end
    start_senders(64, 80);
    set_limit(1023, 16);
    icc_backoff <= 8'd8;
    point0_ratio <= 8'(TABLE_R0);
    point15_ratio <= 8'(r15);
    set_loop('1, 1'b1, 3, 0, 0, 400);
    wait_runs(4);
  endtask

  task automatic expect_caps(input int cap, input bit active, input string what);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) == cap && current_cap_active[z] === active,
               $sformatf("plane %0d %s: cap %0d active %0b, expected %0d and %0b", z, what,
                         cap_of(z), current_cap_active[z], cap, active));
  endtask

  // BACK-OFF ON A HELD PLANE
  // A rise while the plane is held, or while a raise is in flight, gives
  // no back-off. The same rise on a free plane lowers the cap at once.
  task automatic test_backoff_held();
    fixed_loop(300, TABLE_R15);
    backoff_check_on = 1'b1;
    expect_caps(TABLE_R15, 1'b0, "before any trip");
    for (int how = 0; how < 2; how++) begin
      @(posedge clk);
      if (how == 0) held_force <= '1;
      else plane_raising <= '1;
      wait_cycles(3);
      icc_limit <= 10'd250;
      wait_cycles(6);
      expect_caps(TABLE_R15, 1'b0, how == 0 ? "after a held rise" : "after a rise while raising");
      wait_runs(2);
      expect_caps(TABLE_R15, 1'b0, how == 0 ? "held, two runs on" : "raising, two runs on");
      icc_limit <= 10'd1023;
      wait_cycles(6);
      held_force <= '0;
      plane_raising <= '0;
      wait_runs(2);
    end
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(model.backoffs[z] == 0, $sformatf("plane %0d backed off while held", z));

    // Free plane: the cap drops to 200 - 8 in the cycle after the rise
    icc_limit <= 10'd250;
    wait_cycles(6);
    expect_caps(192, 1'b1, "after a free rise");
    wait_runs(2);
    expect_caps(192, 1'b1, "two runs after a free rise");
  endtask

  // BACK-OFF UNDER THE BRAKE
  // A plane with its held flag set backs off when it has caught up under
  // the brake in the rise's cycle c and no raise is in flight. The senders
  // are stopped and every plane gets two samples, 300 and then 600, the
  // second of which is held at the rise. The catch-up flag is never forced
  // (none), forced from c - 1 to c + 1 only (around), or from before the
  // first sample to c + 1 (whole). The held flag is set throughout, so
  // neither sample is eligible and the average holds in every case.
  localparam int FLAG_NONE = 0;
  localparam int FLAG_AROUND = 1;
  localparam int FLAG_WHOLE = 2;

  task automatic brake_rise(input int flag, input bit raise, input int cap, input string what);
    int unsigned rises_before[NUM_PLANES];
    int level[NUM_PLANES];
    for (int z = 0; z < NUM_PLANES; z++) rises_before[z] = model.peak_rises[z];

    // two samples
    @(posedge clk);
    if (flag == FLAG_WHOLE) caught_up_force <= '1;
    wait_cycles(4);
    for (int z = 0; z < NUM_PLANES; z++) imon.send(z, 300);
    wait_cycles(32);
    for (int z = 0; z < NUM_PLANES; z++) level[z] = int'(imon_average[z*10+:10]);
    for (int z = 0; z < NUM_PLANES; z++) imon.send(z, 600);
    wait_cycles(16);
    tb_check(eligible_bit == '0,
             $sformatf("eligibility %b of the held samples %s", eligible_bit, what));

    // The stand-in passes the forced flag on one edge later, and the peak
    // state sets at the second edge after the write of LIMIT.
    @(posedge clk);
    if (flag != FLAG_NONE) caught_up_force <= '1;
    @(posedge clk);
    icc_limit <= 10'd250;
    @(posedge clk);
    if (raise) plane_raising <= '1;
    @(posedge clk);
    caught_up_force <= '0;
    plane_raising <= '0;
    @(posedge clk);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(model.peak_rises[z] == rises_before[z] + 1,
               $sformatf("plane %0d: %0d peak rises %s, expected 1", z,
                         model.peak_rises[z] - rises_before[z], what));
    wait_cycles(4);
    expect_caps(cap, cap < TABLE_R15, what);
    wait_runs(2);
    expect_caps(cap, cap < TABLE_R15, {what, ", two runs on"});
    expect_average_hold(level, {"under the held flag ", what});
    icc_limit <= 10'd1023;
    wait_cycles(6);
  endtask

  task automatic brake_setup();
    fixed_loop(300, TABLE_R15);
    for (int z = 0; z < NUM_PLANES; z++) imon.set_period(z, 0, 0.0);
    backoff_check_on = 1'b1;
    @(posedge clk);
    held_force <= '1;
    present_force <= 200;
    wait_cycles(100);
    expect_caps(TABLE_R15, 1'b0, "before any trip");
  endtask

  task automatic expect_backoffs(input int unsigned count, input string what);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(model.backoffs[z] == count && backoffs_seen[z] == count,
               $sformatf("plane %0d: %0d back-offs in the model, %0d seen, expected %0d %s", z,
                         model.backoffs[z], backoffs_seen[z], count, what));
  endtask

  task automatic test_backoff_brake();
    brake_setup();
    brake_rise(FLAG_NONE, 1'b0, TABLE_R15, "with the flag clear");
    brake_rise(FLAG_AROUND, 1'b1, TABLE_R15, "with the flag around c and a raise");
    expect_backoffs(0, "without the flag or with a raise");

    // Flag over the held sample's interval: 200 - 8 at once
    brake_rise(FLAG_WHOLE, 1'b0, 192, "with the flag over the sample's interval");
    expect_backoffs(1, "under the brake");
    @(posedge clk);
    held_force <= '0;
    present_force <= 255;
  endtask

  // BACK-OFF CAUGHT UP IN THE RISE'S CYCLE
  // The held sample was taken while the plane was held, and the plane has
  // caught up under the brake only from c - 1 to c + 1. It is not held in
  // c, so the cap drops to 200 - 8 at once. The held flag then clears, as
  // it does once the cores sit at their own cap below P of 200. Runs with
  // KP 64, KI 32 and a positive error leave the cap at 192 while the
  // back-off flag is set. The first sample after the held flag cleared
  // spans the held cycles and is not eligible, so the flag clears at the
  // second. The runs after it must raise the cap to P - 1 and no further
  // until the brake is at its top again, after which they raise it above
  // P - 1.
  task automatic test_backoff_caught_up();
    brake_setup();
    brake_rise(FLAG_AROUND, 1'b0, 192, "with the flag from c - 1 to c + 1 only");
    expect_backoffs(1, "caught up in the rise's cycle");
    @(posedge clk);
    held_force <= '0;
    set_loop('1, 1'b1, 3, 64, 32, 400);
    wait_runs(3);
    expect_caps(192, 1'b1, "three runs after the back-off with the back-off flag set");

    send_all(300);
    tb_check(eligible_bit == '0 && backed_flag == '1,
             $sformatf("eligibility %b and back-off flags %b after the first sample",
                       eligible_bit, backed_flag));
    send_all(300);
    tb_check(eligible_bit == '1 && backed_flag == '0,
             $sformatf("eligibility %b and back-off flags %b after the second sample",
                       eligible_bit, backed_flag));
    wait_runs(3);
    expect_caps(199, 1'b1, "three runs after the eligible sample under the brake");

    @(posedge clk);
    present_force <= 255;
    wait_runs(2);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) > 199, $sformatf("plane %0d cap %0d after the brake", z, cap_of(z)));
  endtask

  // ELIGIBILITY OVER THE INTERVAL
  // The senders are stopped and KP and KI are 0. A sample of 800 whose
  // interval holds five cycles with the held flag set, all before its
  // capture, must leave the average where it is at every run. The plane
  // has caught up under the brake in those cycles, so it is not held, and
  // the held flag alone takes the sample out. The same code sent again with
  // a free interval must raise the average.
  task automatic expect_average_hold(input int level[NUM_PLANES], input string what);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(int'(imon_average[z*10+:10]) == level[z],
               $sformatf("plane %0d average %0d %s, expected %0d", z,
                         int'(imon_average[z*10+:10]), what, level[z]));
  endtask

  task automatic send_all(input int code);
    for (int z = 0; z < NUM_PLANES; z++) imon.send(z, code);
    wait_cycles(8);
  endtask

  task automatic test_eligible_interval();
    int level[NUM_PLANES];
    fixed_loop(300, TABLE_R15);
    for (int z = 0; z < NUM_PLANES; z++) imon.set_period(z, 0, 0.0);
    wait_runs(2);

    // held flag inside the interval only
    @(posedge clk);
    held_force <= '1;
    caught_up_force <= '1;
    present_force <= 200;
    wait_cycles(3);
    tb_check(plane_held == '1 && plane_brake_caught_up == '1,
             $sformatf("held %b, caught up %b inside the interval", plane_held,
                       plane_brake_caught_up));
    wait_cycles(2);
    held_force <= '0;
    caught_up_force <= '0;
    present_force <= 255;
    wait_cycles(12);
    send_all(800);
    tb_check(eligible_bit == '0 && plane_held == '0,
             $sformatf("eligibility %b, held %b at the first sample", eligible_bit, plane_held));
    wait_runs(1);
    for (int z = 0; z < NUM_PLANES; z++) level[z] = int'(imon_average[z*10+:10]);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(level[z] < 400, $sformatf("plane %0d average %0d took the sample of 800", z,
                                         level[z]));
    wait_runs(3);
    expect_average_hold(level, "three runs after a sample with a held cycle");

    // free interval
    send_all(800);
    tb_check(eligible_bit == '1, $sformatf("eligibility %b at the second sample", eligible_bit));
    wait_runs(2);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(int'(imon_average[z*10+:10]) > level[z],
               $sformatf("plane %0d average %0d did not rise from %0d on a free sample", z,
                         int'(imon_average[z*10+:10]), level[z]));
  endtask

  // FIRST SAMPLE AFTER RESET
  // The interval of the first sample starts in the first cycle after reset.
  // The held flag in that cycle alone makes it not eligible, also on a
  // plane caught up under the brake, so the average stays at 0. The flag in
  // the last reset cycle does not count, and the average rises.
  task automatic reset_with_hold(input bit first_cycle);
    @(posedge clk);
    held_force <= '1;
    caught_up_force <= '1;
    present_force <= 200;
    rst_n <= 1'b0;
    wait_cycles(4);
    if (!first_cycle) begin
      held_force <= '0;
      caught_up_force <= '0;
      present_force <= 255;
    end
    @(posedge clk);
    held_force <= '0;
    caught_up_force <= '0;
    present_force <= 255;
    rst_n <= 1'b1;
    @(posedge clk);
    tb_check(plane_held == (first_cycle ? all_planes() : '0) &&
             plane_brake_caught_up == plane_held,
             $sformatf("held %b, caught up %b in the first cycle after reset", plane_held,
                       plane_brake_caught_up));
  endtask

  task automatic test_eligible_reset();
    int level[NUM_PLANES];
    fixed_loop(300, TABLE_R15);
    for (int z = 0; z < NUM_PLANES; z++) imon.set_period(z, 0, 0.0);
    wait_runs(1);

    reset_with_hold(1'b1);
    wait_cycles(20);
    send_all(300);
    tb_check(eligible_bit == '0, $sformatf("eligibility %b, hold in the first cycle",
                                           eligible_bit));
    wait_runs(2);
    for (int z = 0; z < NUM_PLANES; z++) level[z] = 0;
    expect_average_hold(level, "after a first sample with a hold after reset");

    reset_with_hold(1'b0);
    wait_cycles(20);
    send_all(300);
    tb_check(eligible_bit == '1, $sformatf("eligibility %b, hold in reset only", eligible_bit));
    wait_runs(2);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(int'(imon_average[z*10+:10]) > 0,
               $sformatf("plane %0d average 0 after a first sample with no hold", z));
  endtask

  // Integrator of plane z as the loop holds it
  function automatic int integ_of(input int z);
    int width;
    width = $bits(dut.u_loop.integ_bus) / NUM_PLANES;
    return int'((dut.u_loop.integ_bus >> (z * width)) & ((64'd1 << width) - 1));
  endfunction

  // RUN CAUGHT UP UNDER THE BRAKE
  // A back-off leaves I at 192 << 8, and free runs with KP 64 and KI 0 lift
  // u above 192. With the held flag and the catch-up flag both set and the
  // brake below its top, the plane is still held, so its runs leave I and u
  // as they are with KI 32, first with a positive error and then with a
  // negative one. The held flag then clears with the brake still below its
  // top, and the negative error lowers I and u run after run.
  task automatic test_run_caught_up();
    int free_cap[NUM_PLANES];
    int free_integ[NUM_PLANES];
    int lowered[NUM_PLANES];
    fixed_loop(300, TABLE_R15);
    icc_limit <= 10'd250;
    wait_cycles(8);
    icc_limit <= 10'd1023;
    wait_cycles(8);
    expect_caps(192, 1'b1, "after the back-off");
    set_loop('1, 1'b1, 3, 64, 0, 400);
    wait_runs(2);
    for (int z = 0; z < NUM_PLANES; z++) begin
      free_cap[z] = cap_of(z);
      free_integ[z] = integ_of(z);
      tb_check(free_cap[z] > 192, $sformatf("plane %0d cap %0d after free runs with a positive error",
                                            z, free_cap[z]));
    end

    // positive error
    @(posedge clk);
    held_force <= '1;
    caught_up_force <= '1;
    present_force <= 200;
    set_loop('1, 1'b1, 3, 64, 32, 400);
    wait_runs(3);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) == free_cap[z] && integ_of(z) == free_integ[z],
               $sformatf("plane %0d caught up, positive error: cap %0d I %0d, expected %0d and %0d",
                         z, cap_of(z), integ_of(z), free_cap[z], free_integ[z]));

    // negative error
    set_loop('1, 1'b1, 3, 64, 32, 100);
    wait_runs(3);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) == free_cap[z] && integ_of(z) == free_integ[z],
               $sformatf("plane %0d caught up, negative error: cap %0d I %0d, expected %0d and %0d",
                         z, cap_of(z), integ_of(z), free_cap[z], free_integ[z]));

    // held flag clear under the brake
    @(posedge clk);
    held_force <= '0;
    caught_up_force <= '0;
    wait_runs(1);
    for (int z = 0; z < NUM_PLANES; z++) begin
      lowered[z] = cap_of(z);
      tb_check(lowered[z] < free_cap[z] && integ_of(z) < free_integ[z],
               $sformatf("plane %0d cap %0d I %0d after a negative error with the held flag clear",
                         z, lowered[z], integ_of(z)));
    end
    wait_runs(1);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) < lowered[z],
               $sformatf("plane %0d cap %0d not below %0d, the integrator did not fall", z,
                         cap_of(z), lowered[z]));
    @(posedge clk);
    present_force <= 255;
  endtask

  // RUN UNDER THE BRAKE WITH THE HELD FLAG CLEAR
  // The brake is below its top and the held flag stays clear, as on cores
  // held below P by their own cap. The senders are stopped, KP is 64 and
  // KI 32. Each run is checked against the formulas worked out here from
  // I, u and the average around it, bounded by max(P - 1, u) and
  // max((P - 1) << 8, I) from before the run. With P of 200 a negative
  // error lowers both as the formulas give, and a positive error then
  // raises them to 199 and 199 << 8 and no further. With P of 150 the cap
  // at 199 is not raised, and with P at 255 it is.
  task automatic expect_bounded_runs(input int runs, input int sustained, input int present,
                                     input string what);
    int u_before[NUM_PLANES];
    longint integ_before[NUM_PLANES];
    longint error, integ_next, raw, u_next, limit;
    set_loop('1, 1'b1, 3, 64, 32, sustained);
    @(posedge clk);
    present_force <= present;
    wait_cycles(2);
    for (int n = 0; n < runs; n++) begin
      for (int z = 0; z < NUM_PLANES; z++) begin
        u_before[z] = cap_of(z);
        integ_before[z] = integ_of(z);
      end
      wait_runs(1);
      limit = longint'(present) - 1;
      for (int z = 0; z < NUM_PLANES; z++) begin
        error = longint'(sustained) - longint'(imon_average[z*10+:10]);
        raw = (integ_before[z] + 64 * error) >>> 8;
        u_next = (raw < TABLE_R0) ? TABLE_R0 : (raw > TABLE_R15) ? TABLE_R15 : raw;
        integ_next = integ_before[z] + 32 * error;
        if (integ_next < (TABLE_R0 << 8)) integ_next = TABLE_R0 << 8;
        if (integ_next > (TABLE_R15 << 8)) integ_next = TABLE_R15 << 8;
        if (present < 255) begin
          if (u_next > limit && u_next > u_before[z])
            u_next = (limit > u_before[z]) ? limit : u_before[z];
          if (integ_next > (limit << 8) && integ_next > integ_before[z])
            integ_next = ((limit << 8) > integ_before[z]) ? (limit << 8) : integ_before[z];
        end
        tb_check(cap_of(z) == u_next && integ_of(z) == integ_next,
                 $sformatf("plane %0d run %0d %s: cap %0d I %0d, expected %0d and %0d", z, n,
                           what, cap_of(z), integ_of(z), u_next, integ_next));
      end
    end
  endtask

  task automatic test_run_capped();
    fixed_loop(300, TABLE_R15);
    for (int z = 0; z < NUM_PLANES; z++) imon.set_period(z, 0, 0.0);
    wait_runs(2);

    expect_bounded_runs(3, 0, 200, "negative error, P 200");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) < 180 && integ_of(z) < (180 << 8),
               $sformatf("plane %0d cap %0d I %0d after a negative error", z, cap_of(z),
                         integ_of(z)));

    expect_bounded_runs(4, 400, 200, "positive error, P 200");
    expect_caps(199, 1'b1, "after a positive error below P of 200");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(integ_of(z) == (199 << 8),
               $sformatf("plane %0d I %0d after a positive error below P of 200", z,
                         integ_of(z)));

    expect_bounded_runs(2, 400, 150, "positive error, P 150");
    expect_caps(199, 1'b1, "with the cap above P of 150");

    expect_bounded_runs(1, 400, 255, "positive error, P 255");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) > 199,
               $sformatf("plane %0d cap %0d not above 199 after the brake", z, cap_of(z)));
  endtask

  // BACK-OFF FLAG
  // The senders are stopped with every held sample at 300, and KP 64 and
  // KI 32 with ICC_SUSTAINED 400 give a positive error. A trip backs the
  // cap off to 192, and the runs before the next eligible sample take e as
  // min(e, 0), so they leave u at 192 and I at 192 << 8. A sample of 300
  // clears the flag, and the next runs raise both by the formulas. A
  // second trip sets the flag again, and with ICC_SUSTAINED 100 the
  // negative error lowers u and I by the formulas as usual. Each run is
  // checked against the formulas worked out here from u, I and the average
  // around it, with the tracked flag as it stood before the run.
  task automatic expect_flag_runs(input int runs, input int sustained, input bit backed,
                                  input string what);
    int u_before[NUM_PLANES];
    longint integ_before[NUM_PLANES];
    longint error, integ_next, raw, u_next;
    set_loop('1, 1'b1, 3, 64, 32, sustained);
    wait_cycles(2);
    for (int n = 0; n < runs; n++) begin
      @(negedge clk);
      while (run_busy !== 1'b0) @(negedge clk);
      for (int z = 0; z < NUM_PLANES; z++) begin
        u_before[z] = cap_of(z);
        integ_before[z] = integ_of(z);
        tb_check(backed_flag[z] == backed,
                 $sformatf("plane %0d run %0d %s: back-off flag %0b, expected %0b", z, n, what,
                           backed_flag[z], backed));
      end
      wait_runs(1);
      for (int z = 0; z < NUM_PLANES; z++) begin
        error = longint'(sustained) - longint'(imon_average[z*10+:10]);
        if (backed && error > 0) error = 0;
        raw = (integ_before[z] + 64 * error) >>> 8;
        u_next = (raw < TABLE_R0) ? TABLE_R0 : (raw > TABLE_R15) ? TABLE_R15 : raw;
        integ_next = integ_before[z] + 32 * error;
        if (integ_next < (TABLE_R0 << 8)) integ_next = TABLE_R0 << 8;
        if (integ_next > (TABLE_R15 << 8)) integ_next = TABLE_R15 << 8;
        tb_check(cap_of(z) == u_next && integ_of(z) == integ_next,
                 $sformatf("plane %0d run %0d %s: cap %0d I %0d, expected %0d and %0d", z, n,
                           what, cap_of(z), integ_of(z), u_next, integ_next));
      end
    end
  endtask

  task automatic flag_trip();
    @(posedge clk);
    icc_limit <= 10'd250;
    wait_cycles(8);
    icc_limit <= 10'd1023;
    wait_cycles(8);
  endtask

  task automatic test_backoff_flag();
    fixed_loop(300, TABLE_R15);
    for (int z = 0; z < NUM_PLANES; z++) imon.set_period(z, 0, 0.0);
    wait_runs(2);
    tb_check(backed_flag == '0, $sformatf("back-off flags %b before the trip", backed_flag));

    // positive error with the flag set
    flag_trip();
    expect_caps(192, 1'b1, "after the back-off");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(int'(imon_average[z*10+:10]) < 400,
               $sformatf("plane %0d average %0d not below ICC_SUSTAINED", z,
                         int'(imon_average[z*10+:10])));
    expect_flag_runs(3, 400, 1'b1, "positive error, flag set");
    expect_caps(192, 1'b1, "after runs with the flag set");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(integ_of(z) == (192 << 8),
               $sformatf("plane %0d I %0d after runs with the flag set", z, integ_of(z)));

    // eligible sample
    send_all(300);
    tb_check(eligible_bit == '1 && backed_flag == '0,
             $sformatf("eligibility %b and back-off flags %b after the sample", eligible_bit,
                       backed_flag));
    expect_flag_runs(2, 400, 1'b0, "positive error, flag clear");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) > 192 && integ_of(z) > (192 << 8),
               $sformatf("plane %0d cap %0d I %0d not raised after the eligible sample", z,
                         cap_of(z), integ_of(z)));

    // negative error with the flag set
    flag_trip();
    expect_caps(192, 1'b1, "after the second back-off");
    expect_flag_runs(3, 100, 1'b1, "negative error, flag set");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) < 192 && integ_of(z) < (192 << 8),
               $sformatf("plane %0d cap %0d I %0d not lowered with the flag set", z, cap_of(z),
                         integ_of(z)));
  endtask

  // STALE SAMPLE
  // KP and KI are 0 and the senders are stopped. The plane goes stale, and
  // the first sample after that, of 800, has stale cycles in its interval,
  // so it is not eligible and the average holds. The flag clears one cycle
  // after that capture, in the next sample's interval, so the second sample
  // of 800 is not eligible either. The third raises the average.
  task automatic test_eligible_stale();
    int level[NUM_PLANES];
    fixed_loop(300, TABLE_R15);
    for (int z = 0; z < NUM_PLANES; z++) imon.set_period(z, 0, 0.0);
    wait_runs(2);
    icc_stale_ticks <= 16'd2;
    while (imon_stale !== '1) @(posedge clk);
    wait_runs(1);
    for (int z = 0; z < NUM_PLANES; z++) level[z] = int'(imon_average[z*10+:10]);

    send_all(800);
    icc_stale_ticks <= 16'd0;
    tb_check(eligible_bit == '0 && imon_stale == '0,
             $sformatf("eligibility %b, stale %b after the first sample", eligible_bit,
                       imon_stale));
    wait_runs(2);
    expect_average_hold(level, "after the first sample since the plane went stale");

    send_all(800);
    tb_check(eligible_bit == '0, $sformatf("eligibility %b at the second sample", eligible_bit));
    wait_runs(2);
    expect_average_hold(level, "after the second sample since the plane went stale");

    send_all(800);
    tb_check(eligible_bit == '1, $sformatf("eligibility %b at the third sample", eligible_bit));
    wait_runs(1);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(int'(imon_average[z*10+:10]) > level[z],
               $sformatf("plane %0d average %0d did not rise from %0d on the third sample", z,
                         int'(imon_average[z*10+:10]), level[z]));
  endtask

  // STALE PEAK
  // A stale plane whose held sample keeps its peak state set stays capped,
  // but its peak source is an own limit and no event. A sample that ends
  // the stale flag with the peak state still set makes it an event again.
  task automatic test_stale_peak();
    int stale_cycles[NUM_PLANES];
    int ticks_stale;
    tick_cycles = 40;
    @(posedge clk);
    icc_stale_ticks <= 16'd6;
    icc_en <= '1;
    set_limit(250, 16);
    for (int z = 0; z < NUM_PLANES; z++) begin
      stale_cycles[z] = 0;
      send_wait(z, 300 + 10 * z);
    end
    wait_cycles(2);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(peak_state[z] === 1'b1 && peak_event[z] === 1'b1 && imon_stale[z] === 1'b0,
               $sformatf("plane %0d after its sample: peak %0b event %0b stale %0b", z,
                         peak_state[z], peak_event[z], imon_stale[z]));

    // No more samples: every plane goes stale and stays so for 20 ticks
    ticks_stale = 0;
    while (ticks_stale < 20) begin
      @(negedge clk);
      for (int z = 0; z < NUM_PLANES; z++) begin
        tb_check(peak_state[z] === 1'b1 && peak_cap_active[z] === 1'b1,
                 $sformatf("plane %0d cycle %0d: peak %0b in force %0b", z, cycle,
                           peak_state[z], peak_cap_active[z]));
        tb_check(peak_event[z] === !imon_stale[z],
                 $sformatf("plane %0d cycle %0d: peak event %0b with stale %0b", z, cycle,
                           peak_event[z], imon_stale[z]));
        if (imon_stale[z] === 1'b1) stale_cycles[z]++;
      end
      if (imon_stale === all_planes() && tick === 1'b1) ticks_stale++;
    end
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(stale_cycles[z] >= 19 * tick_cycles,
               $sformatf("plane %0d stale for %0d cycles only", z, stale_cycles[z]));

    // A sample at the peak ends the stale flag and the event returns
    for (int z = 0; z < NUM_PLANES; z++) send_wait(z, 300);
    wait_cycles(2);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(peak_state[z] === 1'b1 && peak_event[z] === 1'b1 && imon_stale[z] === 1'b0 &&
               peak_cap_active[z] === 1'b1,
               $sformatf("plane %0d after the stale flag: peak %0b event %0b stale %0b", z,
                         peak_state[z], peak_event[z], imon_stale[z]));
  endtask

  // BACK-OFF INPUTS OF THE CYCLE BEFORE
  // Amax and BACKOFF change together in the first cycle of the rise. The
  // back-off must take 200 - 8 from the cycle before, not 170 - 24.
  task automatic test_backoff_inputs();
    int unsigned earlier;
    fixed_loop(300, TABLE_R15);
    backoff_check_on = 1'b1;
    earlier = model.backoffs[0];
    expect_caps(TABLE_R15, 1'b0, "before the trip");

    @(posedge clk);
    icc_limit <= 10'd250;
    @(negedge clk);
    for (int z = 0; z < NUM_PLANES; z++) ratio_drive[z] = 170;
    @(posedge clk);
    icc_backoff <= 8'd24;
    wait_cycles(2);
    tb_check(peak_state === '1, "no peak state after the lower LIMIT");
    expect_caps(192, 1'b1, "after a rise with new Amax and BACKOFF");
    wait_runs(2);
    expect_caps(192, 1'b1, "two runs after the rise");

    // A later rise takes the new values
    icc_limit <= 10'd1023;
    wait_cycles(6);
    @(posedge clk);
    icc_limit <= 10'd250;
    wait_cycles(6);
    expect_caps(146, 1'b1, "after a rise at Amax 170 and BACKOFF 24");
    tb_check(model.backoffs[0] - earlier == 2,
             $sformatf("%0d back-offs on plane 0, expected 2", model.backoffs[0] - earlier));
  endtask

  // ENABLE WITH A TABLE COMMIT
  // From reset, with the reset table's R15 of 8, the loop is enabled and a
  // table with R15 240 loaded at the same taken tick. The run must start
  // from 240, not from 8. The same holds after a run with the loop off,
  // on free and held planes alike.
  task automatic test_enable_commit();
    bit [NUM_PLANES-1:0] hold_mask;
    tick_cycles = 100;
    icc_stale_ticks <= 16'd0;
    point0_ratio <= 8'd8;
    point15_ratio <= 8'd8;
    icc_kp <= '0;
    icc_ki <= '0;
    icc_en <= '0;
    icc_loop_en <= 1'b0;
    do_reset(3);
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon.set_current(z, 300.0);
      ratio_drive[z] = 200;
    end
    start_senders(64, 80);
    wait_cycles(200);

    // first run since reset
    @(posedge clk iff tick);
    icc_en <= '1;
    icc_loop_en <= 1'b1;
    point0_ratio <= 8'(TABLE_R0);
    point15_ratio <= 8'(TABLE_R15);
    wait_cycles(RUN_LEN + 2);
    expect_caps(TABLE_R15, 1'b0, "after the first run with the loop on");
    wait_runs(3);
    expect_caps(TABLE_R15, 1'b0, "three runs on");

    // after a run with the loop off, on free and held planes
    hold_mask = NUM_PLANES'($urandom) | NUM_PLANES'(1);
    for (int r15 = 200; r15 >= 160; r15 -= 40) begin
      @(posedge clk iff tick);
      icc_loop_en <= 1'b0;
      wait_cycles(RUN_LEN + 2);
      expect_caps(TABLE_R15, 1'b0, "with the loop off");
      held_force <= (r15 == 200) ? '0 : hold_mask;
      @(posedge clk iff tick);
      icc_loop_en <= 1'b1;
      point15_ratio <= 8'(r15);
      wait_cycles(RUN_LEN + 2);
      expect_caps(r15, 1'b0, $sformatf("on with a new R15 of %0d", r15));
      wait_runs(2);
      expect_caps(r15, 1'b0, $sformatf("two runs after a new R15 of %0d", r15));
      point15_ratio <= 8'(TABLE_R15);
      held_force <= '0;
      wait_runs(2);
    end
  endtask

  // HELD AND FROZEN RUNS AT A TABLE COMMIT
  // A loop at R15 100 is not in force. A held run, and a frozen one on a
  // stale plane, that take a table with R15 240 leave u at 100 and judge
  // it again, so the source comes into force, and out of it at 100 again.
  task automatic test_held_commit();
    int quiet;
    fixed_loop(300, 100);
    expect_caps(100, 1'b0, "at R15 100");
    quiet = $urandom_range(NUM_PLANES - 1);
    imon.set_period(quiet, 0, 0.0);
    icc_stale_ticks <= 16'd2;
    wait (imon_stale[quiet] === 1'b1);
    @(posedge clk);
    held_force <= '1;
    wait_cycles(4);
    for (int r15 = 240; r15 >= 100; r15 -= 140) begin
      @(posedge clk iff tick);
      point15_ratio <= 8'(r15);
      wait_cycles(RUN_LEN + 2);
      expect_caps(100, r15 > 100, $sformatf("held or frozen run at R15 %0d", r15));
      wait_runs(2);
      expect_caps(100, r15 > 100, $sformatf("two runs on at R15 %0d", r15));
    end
  endtask

  // DISPATCH
  task automatic dispatch(input string name, output bit found);
    read_settings();
    found = 1'b1;
    case (name)
      "icc_peak_hyst": test_peak_hyst();
      "icc_unit_peak_latency": test_peak_latency();
      "icc_unit_stale": test_stale();
      "icc_enable": test_enable();
      "icc_settle": test_settle();
      "icc_floor": test_floor();
      "icc_backoff": test_backoff();
      "icc_backoff_window": test_backoff_window();
      "icc_backoff_walk": test_backoff_walk();
      "icc_backoff_held": test_backoff_held();
      "icc_backoff_brake": test_backoff_brake();
      "icc_backoff_caught_up": test_backoff_caught_up();
      "icc_eligible_interval": test_eligible_interval();
      "icc_eligible_reset": test_eligible_reset();
      "icc_run_caught_up": test_run_caught_up();
      "icc_run_capped": test_run_capped();
      "icc_eligible_stale": test_eligible_stale();
      "icc_backoff_flag": test_backoff_flag();
      "icc_stale_peak": test_stale_peak();
      "icc_backoff_inputs": test_backoff_inputs();
      "icc_enable_commit": test_enable_commit();
      "icc_held_commit": test_held_commit();
      "icc_held": test_held();
      "icc_unit_tick_min": test_tick_min();
      "icc_unit_reset": test_reset();
      "icc_random": test_random();
      default: found = 1'b0;
    endcase
  endtask
