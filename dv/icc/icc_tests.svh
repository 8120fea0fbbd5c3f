  // TEST SETTINGS
  // Closed-loop conditions, overridden from the test list.
  int cfg_kp = 256;
  int cfg_ki = 64;
  int cfg_shift = 4;
  int cfg_sustained = 400;
  real cfg_k = 2.0;  // codes per ratio unit

  function automatic void read_settings();
    void'($value$plusargs("KP=%d", cfg_kp));
    void'($value$plusargs("KI=%d", cfg_ki));
    void'($value$plusargs("SHIFT=%d", cfg_shift));
    void'($value$plusargs("SUSTAINED=%d", cfg_sustained));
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

  task automatic stop_senders();
    for (int z = 0; z < NUM_PLANES; z++) imon.set_period(z, 0, 0.0);
    wait_cycles(4);
  endtask

  // Closed-loop plant on every plane, with the leakage of each plane apart.
  task automatic start_plant(input real leak, input int noise);
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon.set_plant(z, 1'b1, cfg_k, leak + 4.0 * z);
      imon.set_noise(z, noise);
    end
    resolver_on = 1'b1;
  endtask

  function automatic real plant_current(input int z);
    return cfg_k * real'(plane_ratio_max[z*8+:8]) + imon.plant_leak[z];
  endfunction

  // Runs until every plane's current has stayed within 2% of the target for
  // the rest of the window, and returns the number of runs that took, or
  // the window's length when a plane never settled.
  task automatic measure_settling(input int window, input int target, output int worst);
    int settled_at[NUM_PLANES];
    real band;
    band = 0.02 * real'(target);
    for (int z = 0; z < NUM_PLANES; z++) settled_at[z] = 0;
    for (int run = 1; run <= window; run++) begin
      wait_runs(1);
      for (int z = 0; z < NUM_PLANES; z++) begin
        real level;
        level = plant_current(z);
        if (level > real'(target) + band || level < real'(target) - band) settled_at[z] = run;
      end
    end
    worst = 0;
    for (int z = 0; z < NUM_PLANES; z++) if (settled_at[z] > worst) worst = settled_at[z];
  endtask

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
    tb_measure("icc_peak_latency_set", worst_set, PEAK_EDGE, "edges");
    tb_measure("icc_peak_latency_clear", worst_clear, PEAK_EDGE, "edges");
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

    // No sample since reset: stale once the count from reset reaches STALE
    do_reset(3);
    wait (model.ticks_taken + model.ticks_dropped >= stale_ticks);
    wait_cycles(3);
    for (int z = 0; z < NUM_PLANES; z++) begin
      tb_check(imon_stale[z] === 1'b1, $sformatf("plane %0d not stale %0d ticks after reset",
                                                 z, stale_ticks));
      tb_check(peak_cap_active[z] === 1'b1,
               $sformatf("plane %0d stale without sample but its peak source is idle", z));
    end

    // A sample ends the stale state
    for (int z = 0; z < NUM_PLANES; z++) imon.send(z, 200 + 10 * z);
    wait_cycles(8);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(imon_stale[z] === 1'b0 && imon_valid[z] === 1'b1,
               $sformatf("plane %0d still stale after a sample", z));

    // Loop running on samples, then one plane goes quiet
    start_plant(150.0, 1);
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
    start_plant(200.0, 1);
    start_senders(64, 300);
    // Even at point 0 the plant draws more than LIMIT and the target.
    set_limit(200, 10);
    set_loop('0, 1'b1, cfg_shift, cfg_kp, cfg_ki, 150);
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

  // SETTLING UNDER LOAD STEPS
  task automatic test_settle();
    real leaks[3] = '{140.0, 60.0, 100.0};
    int worst, runs;
    worst = 0;
    icc_stale_ticks <= 16'd0;
    start_plant(100.0, 1);
    start_senders(64, 1024);
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    wait_runs(80);
    for (int step = 0; step < 3; step++) begin
      for (int z = 0; z < NUM_PLANES; z++) imon.set_plant(z, 1'b1, cfg_k, leaks[step] + 4.0 * z);
      measure_settling(80, cfg_sustained, runs);
      tb_info($sformatf("load step %0d: settled after %0d runs", step, runs));
      if (runs > worst) worst = runs;
    end
    tb_measure($sformatf("icc_settle_shift%0d", cfg_shift), worst, 50, "runs");
  endtask

  // QUANTIZATION
  // The double-precision copy runs on its own plant: each sample that the
  // design is sent is given to the copy as the plant's current at the
  // copy's own cap, three cycles late as the resolver has it. A cap at R15
  // is not in force on either copy.
  real real_cap_delay[3][NUM_PLANES];
  bit quant_on = 1'b0;
  real worst_cap_diff = 0.0;
  real worst_avg_diff = 0.0;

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
        model.sample_real[g] = cfg_k * ratio + imon.plant_leak[g];
      end
    end
  end

  task automatic quant_track();
    for (int z = 0; z < NUM_PLANES; z++) begin
      real cap_real, avg_real, d;
      cap_real = model.out_real[z];
      avg_real = model.avg_real[z];
      if (cap_real >= 1.0) begin
        d = 100.0 * ((real'(cap_of(z)) > cap_real) ? real'(cap_of(z)) - cap_real
                                                   : cap_real - real'(cap_of(z))) / cap_real;
        if (d > worst_cap_diff) worst_cap_diff = d;
      end
      if (avg_real >= 1.0) begin
        real avg_int;
        avg_int = real'(model.avg[z]) / 256.0;
        d = 100.0 * ((avg_int > avg_real) ? avg_int - avg_real : avg_real - avg_int) / avg_real;
        if (d > worst_avg_diff) worst_avg_diff = d;
      end
    end
  endtask

  task automatic measure_pct(input string name, input real value, input real bound);
    tb_checks++;
    $display("MEASURE %s = %0.2f %% (bound %0.2f %%)", name, value, bound);
    if (value > bound) tb_fail($sformatf("%s is %0.2f %%, bound %0.2f %%", name, value, bound));
  endtask

  task automatic test_quant();
    real leaks[4] = '{60.0, 140.0, 90.0, 40.0};
    icc_stale_ticks <= 16'd0;
    model.use_real_samples = 1'b1;
    quant_on = 1'b1;
    start_plant(leaks[0], 0);
    start_senders(64, 1024);
    wait_cycles(1100);
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    wait_runs(4);
    for (int step = 0; step < 4; step++) begin
      for (int z = 0; z < NUM_PLANES; z++) imon.set_plant(z, 1'b1, cfg_k, leaks[step] + 4.0 * z);
      repeat (60) begin
        wait_runs(1);
        quant_track();
      end
    end
    measure_pct($sformatf("icc_quantization_cap_shift%0d", cfg_shift), worst_cap_diff, 1.0);
    measure_pct($sformatf("icc_quantization_average_shift%0d", cfg_shift), worst_avg_diff, 1.0);
  endtask

  // FLOOR
  task automatic test_floor();
    int low_current;
    icc_stale_ticks <= 16'd0;
    start_plant(80.0, 1);
    start_senders(64, 400);
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    wait_runs(40);
    tb_check(seen_floor_pulses == 0, "floor flag with a reachable target");

    // Below the current at point 0 on every plane
    low_current = $rtoi(cfg_k * real'(point0_ratio) + 80.0) - 30;
    icc_sustained <= 10'(low_current);
    wait_runs(80);
    tb_check(seen_floor_pulses > 0, "no floor flag with the target below point 0");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) == int'(point0_ratio),
               $sformatf("plane %0d cap %0d at the floor, point 0 is %0d", z, cap_of(z),
                         point0_ratio));
    tb_measure("icc_floor_pulses_missing", (seen_floor_pulses > 0) ? 0 : 1, 0, "");

    // Disabled loops never flag
    icc_loop_en <= 1'b0;
    wait_runs(2);
    seen_floor_pulses = 0;
    wait_runs(20);
    tb_check(seen_floor_pulses == 0, "floor flag with LOOP_EN clear");
  endtask

  // BACK-OFF ON REPEATED PEAK TRIPS
  task automatic test_backoff();
    int trips, runs, trips_before;
    icc_stale_ticks <= 16'd0;
    cap_ratio = 60;
    icc_backoff <= 8'd16;
    start_plant(60.0, 2);
    start_senders(64, 256);
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    set_limit(cfg_sustained + 40, 20);
    wait_runs(60);
    trips_before = 0;
    for (int z = 0; z < NUM_PLANES; z++) trips_before += seen_peak_asserts[z];

    // A load step well above the limit trips every plane
    for (int z = 0; z < NUM_PLANES; z++) imon.set_plant(z, 1'b1, cfg_k, 160.0 + 4.0 * z);
    measure_settling(80, cfg_sustained, runs);
    trips = 0;
    for (int z = 0; z < NUM_PLANES; z++) trips += seen_peak_asserts[z];
    trips -= trips_before;
    tb_info($sformatf("peak trips after the load step: %0d over %0d planes", trips, NUM_PLANES));
    $display("MEASURE icc_backoff_trips = %0d trips", trips);
    tb_check(trips >= NUM_PLANES, "the load step tripped no peak state");
    tb_measure("icc_backoff_settle", runs, 50, "runs");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(model.backoffs[z] > 0, $sformatf("plane %0d never backed off", z));
  endtask

  // HELD AND RAISING
  task automatic test_held();
    int cap_before[NUM_PLANES];
    bit [NUM_PLANES-1:0] hold_mask, raise_mask;
    icc_stale_ticks <= 16'd0;
    start_plant(160.0, 1);
    start_senders(64, 300);
    set_loop('1, 1'b1, cfg_shift, cfg_kp, cfg_ki, cfg_sustained);
    wait_runs(60);

    // Load falls, so every loop asks for more while some planes are held
    hold_mask = NUM_PLANES'($urandom) | NUM_PLANES'(1);
    raise_mask = ~hold_mask;
    @(posedge clk);
    plane_held <= hold_mask;
    plane_raising <= raise_mask;
    wait_runs(1);
    for (int z = 0; z < NUM_PLANES; z++) imon.set_plant(z, 1'b1, cfg_k, 60.0 + 4.0 * z);
    for (int z = 0; z < NUM_PLANES; z++) cap_before[z] = cap_of(z);
    repeat (40) begin
      wait_runs(1);
      for (int z = 0; z < NUM_PLANES; z++) begin
        tb_check(cap_of(z) <= cap_before[z],
                 $sformatf("plane %0d cap rose from %0d to %0d while %s", z, cap_before[z], cap_of(z),
                           hold_mask[z] ? "held" : "raising"));
        cap_before[z] = cap_of(z);
      end
    end

    // Load rises again: a held loop still lowers its cap
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon.set_plant(z, 1'b1, cfg_k, 260.0 + 4.0 * z);
      cap_before[z] = cap_of(z);
    end
    wait_runs(40);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(cap_of(z) < cap_before[z], $sformatf("plane %0d held cap did not fall", z));

    // Released, the loops settle again
    @(posedge clk);
    plane_held <= '0;
    plane_raising <= '0;
    for (int z = 0; z < NUM_PLANES; z++) imon.set_plant(z, 1'b1, cfg_k, 60.0 + 4.0 * z);
    begin
      int runs;
      measure_settling(80, cfg_sustained, runs);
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
    start_plant(100.0, 2);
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
    start_plant(100.0, 1);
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
    start_plant(100.0, 2);
    start_senders(64, 1024);
    for (int step = 0; step < 60; step++) begin
      int what;
      what = $urandom_range(11);
      @(posedge clk);
      case (what)
        0: icc_en <= NUM_PLANES'($urandom);
        1: icc_loop_en <= $urandom_range(3) != 0;
        2: icc_shift <= 4'($urandom_range(4, 2));
        3: begin
          icc_limit <= 10'($urandom_range(700, 150));
          icc_hyst <= 10'($urandom_range(1023) < 100 ? $urandom_range(1023) : $urandom_range(60));
        end
        4: icc_sustained <= 10'($urandom_range(600, 100));
        5: icc_stale_ticks <= 16'($urandom_range(12));
        6: begin
          icc_kp <= 16'($urandom_range(1024));
          icc_ki <= 16'($urandom_range(256));
        end
        7: icc_backoff <= 8'($urandom_range(255));
        8: begin
          plane_held <= NUM_PLANES'($urandom);
          plane_raising <= NUM_PLANES'($urandom);
        end
        9: begin
          point0_ratio <= 8'($urandom_range(60, 8));
          point15_ratio <= 8'($urandom_range(255, 120));
        end
        10: tick_cycles = $urandom_range(3 * RUN_LEN, 1);
        default: begin
          int z;
          z = $urandom_range(NUM_PLANES - 1);
          imon.set_plant(z, 1'b1, cfg_k, real'($urandom_range(300)));
          cap_ratio = $urandom_range(255);
        end
      endcase
      if ($urandom_range(30) == 0) do_reset($urandom_range(6, 1));
      wait_cycles($urandom_range(3000, 20));
    end
    tb_info($sformatf("%0d ticks taken, %0d dropped, %0d floor pulses", model.ticks_taken,
                      model.ticks_dropped, model.floor_hits));
  endtask

  // DISPATCH
  task automatic dispatch(input string name, output bit found);
    read_settings();
    found = 1'b1;
    case (name)
      "icc_peak_hyst": test_peak_hyst();
      "icc_peak_latency": test_peak_latency();
      "icc_stale": test_stale();
      "icc_enable": test_enable();
      "icc_settle": test_settle();
      "icc_quant": test_quant();
      "icc_floor": test_floor();
      "icc_backoff": test_backoff();
      "icc_held": test_held();
      "icc_tick_min": test_tick_min();
      "icc_reset": test_reset();
      "icc_random": test_random();
      default: found = 1'b0;
    endcase
  endtask
