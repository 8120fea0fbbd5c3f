  // CURRENT LOOP AT THE TOP
  localparam int LOOP_TICK = 425;
  localparam int LOOP_DWELL = 425;
  localparam int LOOP_R0 = 20;
  localparam int LOOP_R15 = 240;
  localparam int LOOP_CAP_RATIO = 60;
  localparam int LOOP_CAP_DUTY = 16;
  localparam int LOOP_BACKOFF = 8;
  localparam int LOOP_HYST = 16;
  localparam int LOOP_NOISE = 2;
  localparam int LOOP_SETTLE_TARGET = 50;  // runs
  localparam int LOOP_STEP_RUNS = 100;     // runs from a step to the next
  localparam int LOOP_START_RUNS = 60;     // descent from R15, not measured
  localparam int LOOP_BASE_ACTIVITY = 24;  // nibble sum of a core, out of 60
  localparam int LOOP_RUN_LEN = 2 * NUM_PLANES + 6;
  localparam int LOOP_HIST = 16;

  int loop_shift = 3;
  int loop_kp = 160;
  int loop_ki = 32;
  int loop_sustained = 400;
  int loop_limit = 1023;
  int loop_stale = 4;
  real loop_g[NUM_PLANES];     // codes per ratio unit at full duty
  real loop_leak[NUM_PLANES];  // codes
  int loop_activity = LOOP_BASE_ACTIVITY;

  // Gains of the specification's table for each accepted SHIFT
  task automatic loop_gains(input int shift);
    loop_shift = shift;
    case (shift)
      2: begin
        loop_kp = 96;
        loop_ki = 28;
      end
      3: begin
        loop_kp = 160;
        loop_ki = 32;
      end
      default: begin
        loop_shift = 4;
        loop_kp = 288;
        loop_ki = 48;
      end
    endcase
  endtask

  function automatic bit [31:0] loop_ctrl(input bit [7:0] en, input int shift, input bit loop_en);
    return {15'd0, loop_en, 4'd0, 4'(shift), en};
  endfunction

  function automatic bit [7:0] loop_all_planes();
    return 8'((1 << NUM_PLANES) - 1);
  endfunction

  // Points from R0 20 to R15 240. Every point of ratio 80 or more has the
  // boot VID, so a settled ratio never moves the plane's voltage.
  function automatic int loop_point_ratio(input int i);
    return LOOP_R0 + (LOOP_R15 - LOOP_R0) * i / 15;
  endfunction

  task automatic loop_vf_table();
    for (int i = 0; i < 16; i++) begin
      int ratio;
      ratio = loop_point_ratio(i);
      reg_write(reg_vf_point(i), {16'd0, 8'(ratio), 8'((ratio >= 80) ? BOOT_VID : 'h38 + i)});
    end
  endtask

  // Activity nibbles of every core, summing to `total` out of 60.
  task automatic loop_set_activity(input int total);
    loop_activity = total;
    for (int c = 0; c < NUM_CORES; c++)
      for (int k = 0; k < 4; k++) u_workload.set_activity(c, k, total / 4 + ((k < total % 4) ? 1 : 0));
  endtask

  // PLANT
  // Every plane gets its own g and leakage, so that its loop settles at a
  // ratio of `low` to `high` at ICC_SUSTAINED with g from 2 to `g_high`.
  // The testbench's plant scale is g over the activity share.
  task automatic loop_plant(input int low, input int high, input real g_high);
    int period_max;
    period_max = 0;
    for (int z = 0; z < NUM_PLANES; z++) begin
      real ratio, leak, g;
      int period;
      do begin
        ratio = real'($urandom_range(high, low));
        leak = real'($urandom_range(100));
        g = (real'(loop_sustained) - leak) / ratio;
      end while (g < 2.0 || g > g_high);
      loop_g[z] = g;
      loop_leak[z] = leak;
      imon_set_plant(z, g * 60.0 / real'(loop_activity), leak);
      imon_set_noise(z, LOOP_NOISE);
      period = $urandom_range(1024, 64);
      if (period > period_max) period_max = period;
      imon_set_period(z, period, real'($urandom_range(999)) / 1000.0);
    end
    // Stale limit by the rule of the regulator telemetry, with two cycles
    // for the phase and the launch guard
    loop_stale = (period_max + 2 + LOOP_TICK - 1) / LOOP_TICK + 1;
  endtask

  task automatic loop_scale_plane(input int z, input real g);
    loop_g[z] = g;
    imon_set_plant(z, g * 60.0 / real'(loop_activity), loop_leak[z]);
  endtask

  // Settling conditions of the sustained loop, committed with every plane's
  // loop on.
  task automatic loop_settle_config(input bit [31:0] irq_en);
    reg_write(REG_IRQ_EN, irq_en);
    reg_write(REG_TIMEBASE, {16'd1, 16'(LOOP_TICK)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'(LOOP_DWELL)});
    loop_vf_table();
    reg_write(REG_CAP_CURRENT, {18'd0, 6'(LOOP_CAP_DUTY), 8'(LOOP_CAP_RATIO)});
    reg_write(REG_ICC_PEAK, {6'd0, 10'(LOOP_HYST), 6'd0, 10'(loop_limit)});
    reg_write(REG_ICC_LOOP, LOOP_BACKOFF);
    reg_write(REG_ICC_STALE, loop_stale);
    reg_write(REG_GAIN_CURRENT, {16'(loop_ki), 16'(loop_kp)});
    reg_write(REG_ICC_SUSTAINED, loop_sustained);
    reg_write(REG_ICC_CTRL, loop_ctrl(loop_all_planes(), loop_shift, 1'b1));
    reg_commit();
    reg_write(REG_STATUS, 32'hFFFF_FFFF);
  endtask

  // RUNS
  task automatic loop_wait_runs(input int count);
    repeat (count) begin
      int unsigned done;
      done = sb.model.icc.runs_done;
      while (sb.model.icc.runs_done == done) @(posedge clk);
    end
  endtask

  function automatic real loop_average(input int z);
    return real'(sb.model.icc.avg[z]) / 256.0;
  endfunction

  function automatic real loop_abs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // MODEL READBACK HISTORY
  // ICC_STATE and the limiter's status bits as the model gives them in each
  // cycle, so that a read is compared with the model around its own edge.
  bit [31:0] loop_word_hist[LOOP_HIST][NUM_PLANES];
  bit [2:0] loop_sts_hist[LOOP_HIST];
  longint unsigned loop_hist_cycle[LOOP_HIST];

  always @(negedge clk) begin
    int slot;
    slot = int'(cycle % LOOP_HIST);
    for (int z = 0; z < NUM_PLANES; z++) loop_word_hist[slot][z] = sb.model.icc_state_word(z);
    loop_sts_hist[slot] = sb.model.icc_status();
    loop_hist_cycle[slot] = cycle;
  end

  function automatic bit loop_word_near(input int z, input longint unsigned at, input bit [31:0] seen);
    for (int i = 0; i < LOOP_HIST; i++)
      if (loop_hist_cycle[i] + 4 >= at && loop_hist_cycle[i] <= at + 3 && loop_word_hist[i][z] == seen)
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit loop_sts_near(input longint unsigned at, input bit [2:0] seen);
    for (int i = 0; i < LOOP_HIST; i++)
      if (loop_hist_cycle[i] + 4 >= at && loop_hist_cycle[i] <= at + 3 && loop_sts_hist[i] == seen)
        return 1'b1;
    return 1'b0;
  endfunction

  int loop_state_reads = 0;

  // ICC_STATE of plane z against the model within a few cycles of the read.
  task automatic loop_check_state(input int z, input string why, output bit [31:0] seen);
    longint unsigned at;
    reg_read(reg_icc_state(z), seen);
    at = apb_drv.last_access_edge;
    wait_cycles(5);
    loop_state_reads++;
    tb_check(loop_word_near(z, at, seen),
             $sformatf("%s: ICC_STATE[%0d] 0x%08h at edge %0d, model 0x%08h", why, z, seen, at,
                       sb.model.icc_state_word(z)));
  endtask

  task automatic loop_check_status(input string why);
    bit [31:0] data;
    longint unsigned at;
    reg_read(REG_STATUS, data);
    at = apb_drv.last_access_edge;
    wait_cycles(5);
    tb_check(loop_sts_near(at, data[19:17]),
             $sformatf("%s: STATUS bits 19 to 17 %03b at edge %0d, model %03b", why, data[19:17], at,
                       sb.model.icc_status()));
  endtask

  function automatic int loop_cap_of(input int z);
    return int'(sb.model.icc_state_word(z) >> 24);
  endfunction

  function automatic bit loop_plane_at(input int z, input int ratio);
    for (int c = z * CORES_PER_PLANE; c < (z + 1) * CORES_PER_PLANE; c++)
      if (m_clk_ratio[c*8+:8] !== 8'(ratio)) return 1'b0;
    return 1'b1;
  endfunction

  // DOUBLE-PRECISION COPY'S PLANT
  // The copy's loop is closed on the testbench's plant with its own cap: the
  // same leakage, g, activity, voltage and noise draw, at the copy's real
  // output, averaged over the cycles of each report as the plant does.
  bit loop_quant_on = 1'b0;
  real loop_copy_sum[NUM_PLANES];
  int loop_copy_cycles[NUM_PLANES];
  int loop_copy_seen[NUM_PLANES];

  task automatic loop_quant_start();
    for (int z = 0; z < NUM_PLANES; z++) begin
      loop_copy_sum[z] = 0.0;
      loop_copy_cycles[z] = 0;
      loop_copy_seen[z] = u_imon.launches_of(z);
    end
    sb.model.icc.use_real_samples = 1'b1;
    loop_quant_on = 1'b1;
  endtask

  always @(posedge clk) begin
    if (loop_quant_on) begin
      for (int z = 0; z < NUM_PLANES; z++) begin
        real ratio, activity_sum;
        if (u_imon.launches_of(z) != loop_copy_seen[z]) begin
          loop_copy_seen[z] = u_imon.launches_of(z);
          if (loop_copy_cycles[z] > 0)
            sb.model.icc.sample_real[z] = imon_leak[z] + imon_scale[z] * loop_copy_sum[z] /
                                          real'(loop_copy_cycles[z]) + real'(u_imon.noise_last[z]);
          loop_copy_sum[z] = 0.0;
          loop_copy_cycles[z] = 0;
        end
        ratio = sb.model.icc.out_real[z];
        if (ratio > real'(LOOP_R15)) ratio = real'(LOOP_R15);
        activity_sum = 0.0;
        for (int c = z * CORES_PER_PLANE; c < (z + 1) * CORES_PER_PLANE; c++)
          activity_sum += imon_activity[c];
        loop_copy_sum[z] += ratio * activity_sum / real'(CORES_PER_PLANE) *
                            real'(u_vr.vid_of(z)) / real'(BOOT_VID);
        loop_copy_cycles[z]++;
      end
    end
  end

  // SETTLING WINDOW
  // Runs `runs` limiter runs after a step and gives the runs to settle of
  // the slowest plane (the last run outside 2% of ICC_SUSTAINED, counted
  // from the first run after the step), and from run 50 on the largest
  // difference of the fixed-point and double-precision averages in percent
  // of ICC_SUSTAINED. One plane's ICC_STATE is compared at every run.
  task automatic loop_window(input int runs, output int settle, inout real quant);
    int last_out[NUM_PLANES];
    real band;
    bit [31:0] seen;
    band = 0.02 * real'(loop_sustained);
    for (int z = 0; z < NUM_PLANES; z++) last_out[z] = 0;
    for (int run = 1; run <= runs; run++) begin
      loop_wait_runs(1);
      for (int z = 0; z < NUM_PLANES; z++) begin
        real level;
        level = loop_average(z);
        if (loop_abs(level - real'(loop_sustained)) > band) last_out[z] = run;
        if (run >= LOOP_SETTLE_TARGET && loop_quant_on) begin
          real diff;
          diff = 100.0 * loop_abs(level - sb.model.icc.avg_real[z]) / real'(loop_sustained);
          if (diff > quant) quant = diff;
        end
      end
      wait_cycles(4);
      loop_check_state(run % NUM_PLANES, $sformatf("run %0d", run), seen);
    end
    settle = 0;
    for (int z = 0; z < NUM_PLANES; z++) if (last_out[z] > settle) settle = last_out[z];
  endtask

  // ICC_LOOP_SETTLE
  // Load steps of g by 1.25, 0.8, 1.5 and 0.67 through the workload's
  // activity, at the gains of the specification's table for the SHIFT under
  // test. +ICC_STEP picks the steps (0 to 3) of this run, each from the
  // activity that the step before it leaves.
  task automatic icc_loop_settle();
    int from_sum[4] = '{24, 30, 24, 36};
    int to_sum[4] = '{30, 24, 36, 24};
    string names[4] = '{"1.25", "0.8", "1.5", "0.67"};
    int steps[$];
    int shift, worst;
    real quant;
    string list;

    shift = 4;
    void'($value$plusargs("ICC_SHIFT=%d", shift));
    loop_gains(shift);
    if ($value$plusargs("ICC_STEP=%s", list)) begin
      for (int i = 0; i < list.len(); i++)
        if (list[i] >= "0" && list[i] <= "3") steps.push_back(int'(list[i] - "0"));
    end else begin
      steps = '{0, 1, 2, 3};
    end
    loop_sustained = $urandom_range(660, 400);
    loop_limit = 1023;

    sb_start();
    loop_set_activity(from_sum[steps[0]]);
    loop_activity = LOOP_BASE_ACTIVITY;
    loop_plant(150, 180, 4.0);
    loop_settle_config(32'h0);
    loop_quant_start();
    tb_info($sformatf("SHIFT %0d, KP %0d, KI %0d, ICC_SUSTAINED %0d, ICC_STALE %0d", loop_shift,
                      loop_kp, loop_ki, loop_sustained, loop_stale));
    for (int z = 0; z < NUM_PLANES; z++)
      tb_info($sformatf("plane %0d: g %0.2f at activity %0d, leakage %0.0f", z, loop_g[z],
                        LOOP_BASE_ACTIVITY, loop_leak[z]));
    loop_wait_runs(LOOP_START_RUNS);

    worst = 0;
    quant = 0.0;
    foreach (steps[i]) begin
      int settle;
      loop_set_activity(to_sum[steps[i]]);
      loop_window(LOOP_STEP_RUNS, settle, quant);
      $display("MEASURE icc loop SHIFT %0d, step of g by %s, runs to settle within 2%% = %0d runs (bound %0d)",
               loop_shift, names[steps[i]], settle, LOOP_SETTLE_TARGET);
      tb_check(settle <= LOOP_SETTLE_TARGET,
               $sformatf("SHIFT %0d step by %s settled after %0d runs, target %0d", loop_shift,
                         names[steps[i]], settle, LOOP_SETTLE_TARGET));
      if (settle > worst) worst = settle;
    end
    $display("MEASURE icc loop SHIFT %0d, fixed point against double precision = %0.2f %% (bound 1.00 %%)",
             loop_shift, quant);
    tb_check(quant <= 1.0, $sformatf("SHIFT %0d quantization %0.2f %%, target 1 %%", loop_shift, quant));
    loop_quant_on = 1'b0;
    sb.model.icc.use_real_samples = 1'b0;
    tb_info($sformatf("worst runs to settle %0d, %0d ICC_STATE reads compared", worst,
                      loop_state_reads));
    sb_finish("icc_loop_settle");
  endtask

  // ICC_FLOOR_FLAG
  // ICC_SUSTAINED below the leakage alone, and so below the current at
  // point 0, walks every loop to R0 and sets STATUS.ICC_FLOOR at every run
  // from then on, with its interrupt.
  task automatic icc_floor_flag();
    bit [31:0] data, seen;
    int waited;

    loop_gains(3);
    loop_sustained = 500;
    loop_limit = 1023;
    sb_start();
    loop_set_activity(LOOP_BASE_ACTIVITY);
    loop_plant(150, 180, 4.0);
    for (int z = 0; z < NUM_PLANES; z++) begin
      loop_leak[z] = real'($urandom_range(100, 60));
      loop_scale_plane(z, loop_g[z]);
    end
    loop_settle_config(32'h1 << STS_ICC_FLOOR);
    loop_wait_runs(30);
    loop_check_status("loop above its floor");
    reg_read(REG_STATUS, data);
    tb_check(!data[STS_ICC_FLOOR], "ICC_FLOOR set while every loop is above R0");
    tb_check(irq === 1'b0, "irq high while every loop is above R0");

    // ICC_SUSTAINED below the current at point 0
    reg_write(REG_ICC_SUSTAINED, 30);
    reg_commit();
    waited = 0;
    do begin
      loop_wait_runs(1);
      waited++;
      reg_read(REG_STATUS, data);
    end while (!data[STS_ICC_FLOOR] && waited < 80);
    tb_check(data[STS_ICC_FLOOR], $sformatf("ICC_FLOOR still clear %0d runs after the limit", waited));
    tb_info($sformatf("ICC_FLOOR set in run %0d after the commit", waited));
    wait_cycles(2);
    tb_check(irq === 1'b1, "irq low with ICC_FLOOR set and enabled");
    loop_wait_runs(20);
    for (int z = 0; z < NUM_PLANES; z++) begin
      loop_check_state(z, "at the floor", seen);
      tb_check(seen[31:24] == LOOP_R0, $sformatf("plane %0d cap %0d at the floor, R0 %0d", z,
                                                  seen[31:24], LOOP_R0));
      tb_check(loop_plane_at(z, LOOP_R0), $sformatf("plane %0d not at R0 at the floor", z));
    end
    loop_check_status("at the floor");

    // Cleared, the flag sets again at the next run
    wait_cycles(40);
    reg_write(REG_STATUS, 32'h1 << STS_ICC_FLOOR);
    reg_read(REG_STATUS, data);
    tb_check(!data[STS_ICC_FLOOR], "ICC_FLOOR did not clear on a write of 1");
    wait_cycles(2);
    tb_check(irq === 1'b0, "irq high after ICC_FLOOR was cleared");
    loop_wait_runs(1);
    wait_cycles(3);
    reg_read(REG_STATUS, data);
    tb_check(data[STS_ICC_FLOOR], "ICC_FLOOR not set again by the next run at the floor");
    loop_check_status("floor set again");

    // Limit back above the current
    reg_write(REG_ICC_SUSTAINED, 1000);
    reg_commit();
    loop_wait_runs(2);
    reg_write(REG_STATUS, 32'h1 << STS_ICC_FLOOR);
    loop_wait_runs(10);
    reg_read(REG_STATUS, data);
    tb_check(!data[STS_ICC_FLOOR], "ICC_FLOOR set again with the limit above the current");
    loop_check_status("after the floor");
    sb_finish("icc_floor_flag");
  endtask

  // ICC_ALLOC_CAPS
  // The sustained power loop binds with the allocator on, while plane 0 is
  // held by its current loop and the cores of plane 1 (half of them in the
  // small build, which has no third plane) by SW_CAP. Every other core takes
  // the share that these cannot use, and PWR_LONG settles on PL_SUSTAINED.
  localparam int ALLOC_ICC_SW_RATIO = 70;
  localparam int ALLOC_ICC_PL = 380 * NUM_CORES;
  localparam int ALLOC_ICC_SW_CORES = (NUM_PLANES > 2) ? CORES_PER_PLANE : CORES_PER_PLANE / 2;

  task automatic icc_alloc_caps();
    int settle, intervals, first, last_bad;
    bit [31:0] data, seen;
    real free_sum, budget_share;
    int free_count;

    sb_start();
    pwr_closed_loop_setup(4, 1);
    reg_write(REG_PL_SUSTAINED, ALLOC_ICC_PL);
    reg_write(REG_PL_BURST, 32'h00FF_FFFF);
    for (int c = CORES_PER_PLANE; c < CORES_PER_PLANE + ALLOC_ICC_SW_CORES; c++)
      reg_write(reg_sw_cap(c), {18'd0, 6'd32, 8'(ALLOC_ICC_SW_RATIO)});

    // Plane 0's regulator draws about 3.7 codes per ratio unit at the demand
    // of the step, so its loop settles near ratio 70.
    loop_gains(3);
    loop_sustained = 300;
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon_set_plant(z, (z == 0) ? 7.0 : 0.5, 30.0);
      imon_set_noise(z, LOOP_NOISE);
      imon_set_period(z, 200 + 37 * z, real'($urandom_range(999)) / 1000.0);
    end
    reg_write(REG_CAP_CURRENT, {18'd0, 6'(LOOP_CAP_DUTY), 8'(LOOP_CAP_RATIO)});
    reg_write(REG_ICC_STALE, 4);
    reg_write(REG_GAIN_CURRENT, {16'(loop_ki), 16'(loop_kp)});
    reg_write(REG_ICC_SUSTAINED, loop_sustained);
    reg_write(REG_ICC_CTRL, loop_ctrl(8'h01, loop_shift, 1'b1));
    pwr_commit();
    pwr_demand(0.0);
    pwr_watch(PWR_IDLE_TICKS);

    pwr_after_tick(100);
    pwr_demand(1.6);
    first = pwr_log.size();
    pwr_watch(70);
    pwr_closed_loop_stop();

    last_bad = first - 1;
    for (int n = first; n < pwr_log.size(); n++) begin
      real e;
      e = 100.0 * (real'(pwr_log[n].long_avg) - ALLOC_ICC_PL) / ALLOC_ICC_PL;
      if (e > 2.0 || e < -2.0) last_bad = n;
    end
    settle = last_bad + 1 - first;
    tb_check(last_bad + 1 < pwr_log.size(), "PWR_LONG never settled within 2% of PL_SUSTAINED");
    tb_measure("allocator with own caps, intervals for PWR_LONG to settle within 2%", settle,
               50, "intervals");

    // Own caps bind, and the free cores take more than the mean share
    loop_check_state(0, "current-capped plane", seen);
    tb_check(seen[31:24] < 255, $sformatf("plane 0 current cap %0d is not in force", seen[31:24]));
    free_sum = 0.0;
    free_count = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      int ratio;
      ratio = int'(m_clk_ratio[c*8+:8]);
      if (c < CORES_PER_PLANE)
        tb_check(ratio <= seen[31:24], $sformatf("core %0d at %0d above its current cap %0d", c,
                                                 ratio, seen[31:24]));
      else if (c < CORES_PER_PLANE + ALLOC_ICC_SW_CORES)
        tb_check(ratio <= ALLOC_ICC_SW_RATIO, $sformatf("core %0d at %0d above SW_CAP", c, ratio));
      else begin
        free_sum += real'(ratio);
        free_count++;
      end
    end
    reg_read(REG_CHIP_BUDGET, data);
    budget_share = real'(data) / real'(NUM_CORES);
    tb_info($sformatf("budget %0d, %0.1f a core; plane 0 cap %0d; free cores at %0.1f", data,
                      budget_share, seen[31:24], free_sum / free_count));
    tb_check(free_sum / free_count > budget_share,
             $sformatf("free cores at %0.1f, not above the mean share %0.1f", free_sum / free_count,
                       budget_share));
    tb_check(real'(seen[31:24]) < budget_share,
             $sformatf("current cap %0d does not bind below the mean share %0.1f", seen[31:24],
                       budget_share));
    pwr_watch_report(1'b1);
    sb_finish("icc_alloc_caps");
  endtask

  // ICC_LOOP_DVFS_RAISE
  // A PROCHOT_N assertion longer than DVFS_HOLD lowers every plane to the
  // VID of point 0. At its release the regulator slews slowly, so the raise
  // spans many runs with the planes below their loops' caps. The caps must
  // stay where the bound loops left them, and with LIMIT at 1.25 times
  // ICC_SUSTAINED a cap wound up to R15 would trip the peak limit after the
  // raise.
  localparam int RAISE_LOW_VID = 'h38;
  localparam int RAISE_SLEW = 2000;  // cycles a VID step

  task automatic icc_loop_dvfs_raise();
    int caps[NUM_PLANES];
    bit [31:0] data, seen;
    int runs_in_raise, waited;
    int unsigned rises_before[NUM_PLANES];
    bit done[NUM_PLANES];
    bit raising;

    loop_gains(3);
    loop_sustained = $urandom_range(480, 400);
    loop_limit = (loop_sustained * 5 + 2) / 4;
    sb_start();
    loop_set_activity(LOOP_BASE_ACTIVITY);
    loop_plant(150, 165, 4.0);
    reg_write(REG_DVFS_HOLD, 2);
    loop_settle_config(32'h0);
    loop_wait_runs(LOOP_START_RUNS);
    for (int z = 0; z < NUM_PLANES; z++) begin
      loop_check_state(z, "bound loop", seen);
      caps[z] = seen[31:24];
      tb_check(caps[z] < LOOP_R15, $sformatf("plane %0d loop not bound, cap %0d", z, caps[z]));
      tb_check(loop_plant_trips(z),
               $sformatf("plane %0d: R15 would not reach LIMIT, the test cannot fail", z));
    end

    // PROCHOT_N until every plane has lowered
    u_prochot.other_drive(1'b1);
    waited = 0;
    do begin
      wait_cycles(200);
      waited++;
      data = 0;
      for (int z = 0; z < NUM_PLANES; z++) begin
        bit [31:0] state;
        reg_read(reg_plane_state(z), state);
        if (state[7:0] == RAISE_LOW_VID && state[27:24] == 2) data++;
      end
    end while (data != NUM_PLANES && waited < 200);
    tb_check(data == NUM_PLANES, "the planes did not lower their voltage under PROCHOT_N");
    for (int z = 0; z < NUM_PLANES; z++) begin
      loop_check_state(z, "during PROCHOT_N", seen);
      tb_check(seen[31:24] == caps[z], $sformatf("plane %0d cap %0d during PROCHOT_N, was %0d", z,
                                                  seen[31:24], caps[z]));
      rises_before[z] = sb.model.icc.peak_rises[z];
    end
    reg_write(REG_STATUS, 32'h1 << STS_ICC_PEAK);

    // Slow raise
    u_vr.set_slew(RAISE_SLEW);
    u_prochot.other_drive(1'b0);
    runs_in_raise = 0;
    waited = 0;
    foreach (done[z]) done[z] = 1'b0;
    do begin
      loop_wait_runs(1);
      waited++;
      raising = 1'b0;
      for (int z = 0; z < NUM_PLANES; z++) begin
        bit [31:0] state;
        if (done[z]) continue;
        reg_read(reg_plane_state(z), state);
        if (state[27:24] == 3 || state[23:16] < LOOP_R15) raising = 1'b1;
        else done[z] = 1'b1;
        loop_check_state(z, "during the raise", seen);
        tb_check(seen[31:24] == caps[z], $sformatf("plane %0d cap %0d in run %0d of the raise, was %0d",
                                                    z, seen[31:24], waited, caps[z]));
      end
      if (raising) runs_in_raise++;
    end while (raising && waited < 200);
    tb_check(!raising, "the raise did not end");
    tb_check(runs_in_raise >= 10, $sformatf("the raise spanned only %0d runs", runs_in_raise));
    tb_info($sformatf("the raise spanned %0d runs", runs_in_raise));
    u_vr.set_slew(2);

    // No trip once the cores are back
    loop_wait_runs(40);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(sb.model.icc.peak_rises[z] == rises_before[z],
               $sformatf("plane %0d tripped the peak limit %0d times after the raise", z,
                         sb.model.icc.peak_rises[z] - rises_before[z]));
    reg_read(REG_STATUS, data);
    tb_check(!data[STS_ICC_PEAK], "STATUS.ICC_PEAK set after the raise");
    reg_read(REG_HW_STATE, data);
    tb_check(data[31:24] == 0, $sformatf("HW_STATE.ICC_PEAK 0x%02h after the raise", data[31:24]));
    loop_check_status("after the raise");
    sb_finish("icc_loop_dvfs_raise");
  endtask

  // Current of plane z at R15 against LIMIT, from the plant's settings
  function automatic bit loop_plant_trips(input int z);
    return loop_leak[z] + loop_g[z] * real'(LOOP_R15) >= real'(loop_limit) + LOOP_NOISE;
  endfunction

  // ICC_BACKOFF_SETTLE
  // Back-off settling conditions: SHIFT 3, ICC_SUSTAINED 400 to 480, LIMIT at
  // 1.25 times it. From a settled loop each plane's g steps so that its
  // current at the applied ratio is 1.25 (+ICC_TRIP=125) or 1.5 (150) times
  // LIMIT, and the plant returns to its g between steps. +ICC_RAMP=1 and 2
  // make the step of 1.5 with a 20-tick brake, in its release ramp or while
  // it is in force, and the ramp must end before the loop settles.
  localparam int TRIP_RAMP_LIMIT = 300;   // runs from the step to the ramp's end
  localparam int TRIP_BRAKE_TICKS = 20;
  localparam int TRIP_BRAKE_RATIO = 136;  // BRAKE_CAP of the brake in force
  localparam int TRIP_SETTLED_RUNS = 16;  // runs inside 2% that count as settled

  task automatic icc_backoff_settle();
    string list;
    int factors[$];
    int ramp;
    real base_g[NUM_PLANES];
    int settle, worst;
    real quant;

    if ($value$plusargs("ICC_TRIP=%s", list)) begin
      if (list.len() >= 3 && list.substr(0, 2) == "125") factors.push_back(125);
      for (int i = 0; i + 2 < list.len(); i++)
        if (list.substr(i, i + 2) == "150") factors.push_back(150);
    end
    if (factors.size() == 0) factors = '{125, 150};
    ramp = 0;
    void'($value$plusargs("ICC_RAMP=%d", ramp));

    loop_gains(3);
    // The brake in force sets g for the current at its ratio of 136. Up to
    // an ICC_SUSTAINED of 435 that g stays within 6.
    if (ramp == 2) loop_sustained = $urandom_range(435, 400);
    else loop_sustained = $urandom_range(480, 400);
    loop_limit = (loop_sustained * 5 + 2) / 4;
    sb_start();
    loop_set_activity(LOOP_BASE_ACTIVITY);
    // At a ratio of 150 or more, g stays within 6 after the step to 1.5
    // times LIMIT, which is at most 900 codes.
    loop_plant(150, 180, 4.0);
    if (ramp == 2) begin
      reg_write(REG_BRAKE_CAP, {18'd0, 6'd32, 8'(TRIP_BRAKE_RATIO)});
      reg_write(REG_BRAKE_RAMP, {2'd0, 6'd2, 8'd8, 6'd0, 10'd10});
    end else begin
      reg_write(REG_BRAKE_RAMP, {2'd0, 6'd4, 8'd32, 6'd0, 10'd4});
    end
    tb_info($sformatf("ICC_SUSTAINED %0d, LIMIT %0d", loop_sustained, loop_limit));
    foreach (base_g[z]) base_g[z] = loop_g[z];

    if (ramp != 0) begin
      icc_trip_in_ramp(ramp);
    end else begin
      loop_settle_config(32'h0);
      loop_wait_runs(LOOP_START_RUNS);
      worst = 0;
      quant = 0.0;
      foreach (factors[i]) begin
        int unsigned trips[NUM_PLANES];
        int ratios[NUM_PLANES];
        int most;
        loop_applied(ratios);
        loop_trip_step(factors[i], ratios, trips);
        loop_window(LOOP_STEP_RUNS, settle, quant);
        most = 0;
        for (int z = 0; z < NUM_PLANES; z++) begin
          trips[z] = sb.model.icc.peak_rises[z] - trips[z];
          if (trips[z] > most) most = trips[z];
          tb_check(trips[z] > 0, $sformatf("plane %0d did not trip at %0d%% of LIMIT", z, factors[i]));
        end
        $display("MEASURE icc back-off, step to %0d%% of LIMIT, most trips of a plane = %0d (not a target)",
                 factors[i], most);
        $display("MEASURE icc back-off, step to %0d%% of LIMIT, runs to settle within 2%% = %0d runs (bound %0d)",
                 factors[i], settle, LOOP_SETTLE_TARGET);
        tb_check(settle <= LOOP_SETTLE_TARGET,
                 $sformatf("step to %0d%% of LIMIT settled after %0d runs, target %0d", factors[i],
                           settle, LOOP_SETTLE_TARGET));
        if (i + 1 < factors.size()) begin
          for (int z = 0; z < NUM_PLANES; z++) loop_scale_plane(z, base_g[z]);
          loop_wait_runs(LOOP_STEP_RUNS);
        end
      end
    end
    sb_finish("icc_backoff_settle");
  endtask

  function automatic void loop_applied(output int ratios[NUM_PLANES]);
    for (int z = 0; z < NUM_PLANES; z++) ratios[z] = int'(m_clk_ratio[z*CORES_PER_PLANE*8+:8]);
  endfunction

  // Steps every plane's g so that its current at the applied ratio that it
  // settled at is `percent` of LIMIT, and returns the peak rises counted before the step.
  task automatic loop_trip_step(input int percent, input int ratios[NUM_PLANES],
                                output int unsigned rises[NUM_PLANES]);
    for (int z = 0; z < NUM_PLANES; z++) begin
      real ratio, g;
      ratio = real'(ratios[z]);
      g = (real'(loop_limit) * percent / 100.0 - loop_leak[z]) / ratio;
      tb_info($sformatf("plane %0d at ratio %0.0f: g %0.2f to %0.2f", z, ratio, loop_g[z], g));
      rises[z] = sb.model.icc.peak_rises[z];
      loop_scale_plane(z, g);
    end
  endtask

  // Runs until every plane's average has stayed within 2% of ICC_SUSTAINED
  // for TRIP_SETTLED_RUNS runs, or `most` runs have passed.
  task automatic loop_wait_settled(input int most, output bit settled);
    int in_band, waited;
    in_band = 0;
    waited = 0;
    while (in_band < TRIP_SETTLED_RUNS && waited < most) begin
      bit all_in;
      loop_wait_runs(1);
      waited++;
      all_in = 1'b1;
      for (int z = 0; z < NUM_PLANES; z++)
        if (loop_abs(loop_average(z) - real'(loop_sustained)) > 0.02 * real'(loop_sustained))
          all_in = 1'b0;
      in_band = all_in ? in_band + 1 : 0;
    end
    settled = in_band >= TRIP_SETTLED_RUNS;
    tb_info($sformatf("loop settled for %0d runs after %0d", in_band, waited));
  endtask

  function automatic bit loop_ramp_on(input bit [31:0] hw_state);
    return hw_state[6];
  endfunction

  // Case 1 steps the load two runs after BRAKE_RAMP is first read set, with
  // the reset BRAKE_CAP, PERIOD 4, STEP 32 and DUTY_STEP 4. Case 2 steps it
  // in the middle of the brake so that the current at P is 1.5 times LIMIT,
  // with BRAKE_CAP 136 and 32, PERIOD 10, STEP 8 and DUTY_STEP 2. The loop
  // comes down from R15 at LIMIT 1023, where nothing trips, and LIMIT is
  // lowered once it has settled.
  task automatic icc_trip_in_ramp(input int ramp);
    int unsigned trips[NUM_PLANES];
    int unsigned step_runs, ramp_runs;
    int ratios[NUM_PLANES];
    bit [31:0] data;
    bit settled, ended;
    int polls, to_end, length, settle, most;
    real quant;

    loop_limit = 1023;
    loop_settle_config(32'h0);
    loop_wait_settled(LOOP_START_RUNS, settled);
    tb_check(settled, "the loop did not settle before the brake");
    loop_limit = (loop_sustained * 5 + 2) / 4;
    reg_write(REG_ICC_PEAK, {6'd0, 10'(LOOP_HYST), 6'd0, 10'(loop_limit)});
    reg_commit();
    loop_wait_runs(2);

    // Brake, with the step inside it (case 2) or after its release (case 1)
    loop_applied(ratios);
    u_pwrbrk.hold_low();
    if (ramp == 2) begin
      wait_cycles(TRIP_BRAKE_TICKS / 2 * LOOP_TICK);
      for (int z = 0; z < NUM_PLANES; z++) begin
        tb_check(loop_plane_at(z, TRIP_BRAKE_RATIO),
                 $sformatf("plane %0d not at the brake's ratio %0d before the step", z, TRIP_BRAKE_RATIO));
        ratios[z] = TRIP_BRAKE_RATIO;
      end
      loop_trip_step(150, ratios, trips);
      step_runs = sb.model.icc.runs_done;
      wait_cycles(TRIP_BRAKE_TICKS / 2 * LOOP_TICK);
    end else begin
      wait_cycles(TRIP_BRAKE_TICKS * LOOP_TICK);
    end
    u_pwrbrk.hold_high();
    polls = 0;
    do begin
      wait_cycles(20);
      polls++;
      reg_read(REG_HW_STATE, data);
    end while (!loop_ramp_on(data) && polls < 500);
    tb_check(loop_ramp_on(data), "the brake's ramp did not begin");
    ramp_runs = sb.model.icc.runs_done;
    if (ramp != 2) begin
      loop_wait_runs(2);
      loop_trip_step(150, ratios, trips);
      step_runs = sb.model.icc.runs_done;
    end

    // Ramp's end
    do begin
      loop_wait_runs(1);
      reg_read(REG_HW_STATE, data);
    end while (loop_ramp_on(data) && sb.model.icc.runs_done - step_runs < TRIP_RAMP_LIMIT);
    ended = !loop_ramp_on(data);
    to_end = sb.model.icc.runs_done - step_runs;
    length = sb.model.icc.runs_done - ramp_runs;
    most = 0;
    for (int z = 0; z < NUM_PLANES; z++) begin
      trips[z] = sb.model.icc.peak_rises[z] - trips[z];
      if (trips[z] > most) most = trips[z];
      tb_check(trips[z] > 0, $sformatf("plane %0d did not trip the peak limit under the brake", z));
    end
    $display("MEASURE icc back-off with a brake (case %0d), runs from the step to the ramp's end = %0d runs (bound %0d)",
             ramp, to_end, TRIP_RAMP_LIMIT);
    $display("MEASURE icc back-off with a brake (case %0d), ramp length = %0d runs (not a target)", ramp,
             length);
    $display("MEASURE icc back-off with a brake (case %0d), most trips of a plane to the ramp's end = %0d (not a target)",
             ramp, most);
    tb_check(ended, $sformatf("the brake's ramp did not end within %0d runs of the step", TRIP_RAMP_LIMIT));
    if (!ended) return;

    // Settling after the ramp
    quant = 0.0;
    loop_window(LOOP_STEP_RUNS, settle, quant);
    $display("MEASURE icc back-off with a brake (case %0d), runs to settle within 2%% after the ramp's end = %0d runs (bound %0d)",
             ramp, settle, LOOP_SETTLE_TARGET);
    tb_check(settle <= LOOP_SETTLE_TARGET,
             $sformatf("case %0d settled %0d runs after the ramp's end, target %0d", ramp, settle,
                       LOOP_SETTLE_TARGET));
  endtask

  // ICC_TICK_MIN
  // TICK_CYCLES 16, the shortest of the loops' range, with every power loop,
  // the allocator and every current loop on. The limiter takes every tick
  // in the small build (RL 10) and every other one in the large build
  // (RL 22), and the scoreboard and the readback compare it with the model.
  localparam int TICK_MIN = 16;
  localparam int TICK_MIN_TICKS = 3000;

  task automatic icc_tick_min();
    int unsigned taken, dropped;
    int expected;
    longint unsigned start;
    bit [31:0] seen;

    loop_gains(3);
    loop_sustained = 300;
    sb_start();
    reg_write(REG_TIMEBASE, {16'd1, 16'(TICK_MIN)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd16});
    loop_vf_table();
    reg_write(REG_PWR_WEIGHT, {4{8'(PWR_WEIGHT_EACH)}});
    reg_write(REG_PWR_CTRL, pwr_ctrl(4, 6, 7, 1'b1));
    reg_write(REG_PL_SUSTAINED, 12 * NUM_CORES);
    reg_write(REG_PL_BURST, 15 * NUM_CORES);
    reg_write(REG_GAIN_SUSTAINED, pwr_gain(pwr_kp_sustained, pwr_ki_sustained));
    reg_write(REG_GAIN_BURST, pwr_gain(240, 16));
    reg_write(REG_GAIN_TEMP, pwr_gain(64, 8));
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon_set_plant(z, 4.0 + 0.5 * z, 40.0);
      imon_set_noise(z, LOOP_NOISE);
      imon_set_period(z, $urandom_range(300, 64), real'($urandom_range(999)) / 1000.0);
    end
    reg_write(REG_CAP_CURRENT, {18'd0, 6'(LOOP_CAP_DUTY), 8'(LOOP_CAP_RATIO)});
    reg_write(REG_ICC_PEAK, {6'd0, 10'(LOOP_HYST), 6'd0, 10'd700});
    reg_write(REG_ICC_STALE, (300 + 2 + TICK_MIN - 1) / TICK_MIN + 1);
    reg_write(REG_GAIN_CURRENT, {16'(loop_ki), 16'(loop_kp)});
    reg_write(REG_ICC_SUSTAINED, loop_sustained);
    reg_write(REG_ICC_CTRL, loop_ctrl(loop_all_planes(), 3, 1'b1));
    reg_commit();
    pwr_demand(1.0);
    u_workload.set_scaling(1'b1);

    wait_cycles(20 * TICK_MIN);
    start = cycle;
    taken = sb.model.icc.ticks_taken;
    dropped = sb.model.icc.ticks_dropped;
    for (int n = 0; n < TICK_MIN_TICKS / 20; n++) begin
      wait_cycles($urandom_range(20 * TICK_MIN - 40, 20 * TICK_MIN - 80));
      loop_check_state(n % NUM_PLANES, "TICK_CYCLES 16", seen);
      if (n % 8 == 0) loop_check_status("TICK_CYCLES 16");
      if (n == TICK_MIN_TICKS / 40) pwr_demand(2.0);
    end
    taken = sb.model.icc.ticks_taken - taken;
    dropped = sb.model.icc.ticks_dropped - dropped;
    u_workload.set_scaling(1'b0);
    $display("MEASURE icc TICK_CYCLES 16, limiter ticks dropped = %0d of %0d (not a target)", dropped,
             taken + dropped);
    expected = int'((cycle - start) / TICK_MIN);
    tb_check(taken + dropped + 1 >= expected && taken + dropped <= expected + 1,
             $sformatf("%0d ticks seen in %0d cycles", taken + dropped, cycle - start));
    if (LOOP_RUN_LEN < TICK_MIN) tb_check(dropped == 0, "the limiter dropped ticks longer than its run");
    else tb_check(dropped + 1 >= taken && dropped <= taken + 1,
                  $sformatf("%0d ticks taken and %0d dropped, expected every other", taken, dropped));
    tb_info($sformatf("%0d ICC_STATE reads compared", loop_state_reads));
    sb_finish("icc_tick_min");
  endtask

  // ICC_LOOP_PULSES
  // PROCHOT_N, VRHOT_N of plane 0 and PWRBRK_N pulses of 1,800 cycles, each
  // spanning four runs. Every run of a held plane leaves its cap, so the cap
  // stays where the settled loop left it until the plane's cores are back.
  localparam int PULSE_CYCLES = 1800;

  task automatic icc_loop_pulses();
    string kinds[3] = '{"PROCHOT_N", "VRHOT_N", "PWRBRK_N"};
    bit [31:0] seen;

    loop_gains(3);
    loop_sustained = $urandom_range(660, 400);
    loop_limit = 1023;
    sb_start();
    loop_set_activity(LOOP_BASE_ACTIVITY);
    loop_plant(150, 180, 4.0);
    reg_write(REG_BRAKE_RAMP, {2'd0, 6'd4, 8'd32, 6'd0, 10'd2});
    loop_settle_config(32'h0);
    loop_wait_runs(LOOP_START_RUNS);

    foreach (kinds[k]) begin
      int caps[NUM_PLANES];
      int ratios[NUM_PLANES];
      bit held[NUM_PLANES];
      bit back[NUM_PLANES];
      int waited, runs_during;
      longint unsigned start;

      loop_wait_runs(1);
      wait_cycles(30);
      for (int z = 0; z < NUM_PLANES; z++) begin
        loop_check_state(z, {kinds[k], " before"}, seen);
        caps[z] = seen[31:24];
        ratios[z] = int'(m_clk_ratio[z*CORES_PER_PLANE*8+:8]);
        held[z] = (k != 1) || (z == 0);
        back[z] = !held[z];
      end

      // Pulse
      case (k)
        0: u_prochot.other_drive(1'b1);
        1: u_vr.set_vrhot(0, 1'b1);
        default: u_pwrbrk.hold_low();
      endcase
      start = cycle;
      runs_during = 0;
      while (cycle < start + PULSE_CYCLES) begin
        loop_wait_runs(1);
        wait_cycles(4);
        runs_during++;
        for (int z = 0; z < NUM_PLANES; z++)
          if (held[z])
            tb_check(loop_cap_of(z) == caps[z], $sformatf("%s: plane %0d cap %0d in a held run, was %0d",
                                                          kinds[k], z, loop_cap_of(z), caps[z]));
      end
      case (k)
        0: u_prochot.other_drive(1'b0);
        1: u_vr.set_vrhot(0, 1'b0);
        default: u_pwrbrk.hold_high();
      endcase
      tb_check(runs_during >= 3, $sformatf("%s spanned %0d runs", kinds[k], runs_during));

      // Each held plane's cap is unchanged until its cores are back
      waited = 0;
      while (waited < 40 * LOOP_TICK) begin
        bit all_back;
        @(negedge clk);
        waited++;
        all_back = 1'b1;
        for (int z = 0; z < NUM_PLANES; z++) begin
          if (!back[z]) begin
            tb_check(loop_cap_of(z) == caps[z], $sformatf("%s: plane %0d cap %0d before its cores are back, was %0d",
                                                          kinds[k], z, loop_cap_of(z), caps[z]));
            if (loop_cap_of(z) != caps[z]) back[z] = 1'b1;
            if (loop_plane_at(z, ratios[z]) || loop_plane_at(z, caps[z])) back[z] = 1'b1;
          end
          if (!back[z]) all_back = 1'b0;
        end
        if (all_back) break;
      end
      for (int z = 0; z < NUM_PLANES; z++)
        tb_check(back[z], $sformatf("%s: plane %0d cores not back after %0d cycles", kinds[k], z, waited));
      tb_info($sformatf("%s: %0d runs during the pulse, cores back %0d cycles after it", kinds[k],
                        runs_during, waited));
      wait_cycles(4);
      for (int z = 0; z < NUM_PLANES; z++) loop_check_state(z, {kinds[k], " after"}, seen);
      loop_wait_runs(20);
    end
    sb_finish("icc_loop_pulses");
  endtask

  // ICC_COMMIT_FIELDS
  // Commits of random values of every limiter field, at a TICK_CYCLES at
  // which the limiter takes every other tick and with INTERVAL_TICKS 3, so
  // that commits come at taken and at dropped ticks. The scoreboard compares
  // every core's ratio and enable, and ICC_STATE and the status bits are
  // compared with the model after each commit.
  localparam int COMMIT_TICK = (NUM_PLANES > 2) ? 16 : 8;
  localparam int COMMIT_COUNT = 80;

  int unsigned loop_commits_taken = 0;
  int unsigned loop_commits_dropped = 0;
  bit loop_commit_watch = 1'b0;

  // A commit loads the model in the step of its tick, which also counts the
  // tick as taken or dropped.
  always @(negedge clk) begin
    int unsigned commits, taken, dropped;
    if (loop_commit_watch) begin
      if (sb.model.commits != commits) begin
        if (sb.model.icc.ticks_taken != taken) loop_commits_taken++;
        else if (sb.model.icc.ticks_dropped != dropped) loop_commits_dropped++;
      end
    end
    commits = sb.model.commits;
    taken = sb.model.icc.ticks_taken;
    dropped = sb.model.icc.ticks_dropped;
  end

  task automatic icc_commit_fields();
    bit [31:0] seen;

    sb_start();
    reg_write(REG_TIMEBASE, {16'd3, 16'(COMMIT_TICK)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd64});
    loop_vf_table();
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon_set_plant(z, 3.0 + 0.3 * z, 50.0);
      imon_set_noise(z, 4);
      imon_set_period(z, $urandom_range(200, 64), real'($urandom_range(999)) / 1000.0);
    end
    loop_set_activity(40);
    reg_write(REG_ICC_STALE, 40);
    reg_write(REG_GAIN_CURRENT, {16'd32, 16'd160});
    reg_write(REG_ICC_SUSTAINED, 450);
    reg_write(REG_ICC_CTRL, loop_ctrl(loop_all_planes(), 3, 1'b1));
    reg_commit();
    wait_cycles(200 * COMMIT_TICK);
    loop_commit_watch = 1'b1;

    for (int n = 0; n < COMMIT_COUNT; n++) begin
      bit [6:0] fields;
      fields = 7'($urandom_range(127, 1));
      if (fields[0])
        reg_write(REG_ICC_CTRL, loop_ctrl(8'($urandom_range(255)) | (n % 4 == 0 ? 8'h0 : loop_all_planes()),
                                          $urandom_range(4, 2), $urandom_range(3) != 0));
      if (fields[1])
        reg_write(REG_ICC_PEAK, {6'd0, 10'($urandom_range(64)), 6'd0, 10'($urandom_range(1023, 350))});
      if (fields[2]) reg_write(REG_ICC_SUSTAINED, $urandom_range(700, 250));
      if (fields[3]) reg_write(REG_ICC_STALE, ($urandom_range(7) == 0) ? $urandom_range(12, 1) :
                                              $urandom_range(60, 0));
      if (fields[4]) reg_write(REG_GAIN_CURRENT, {16'($urandom_range(96)), 16'($urandom_range(400))});
      if (fields[5]) reg_write(REG_ICC_LOOP, $urandom_range(24));
      if (fields[6]) reg_write(REG_CAP_CURRENT, {18'd0, 6'($urandom_range(40, 4)), 8'($urandom_range(120, 20))});
      reg_commit();
      wait_cycles($urandom_range(40));
      for (int z = 0; z < NUM_PLANES; z++) loop_check_state(z, $sformatf("commit %0d", n), seen);
      loop_check_status($sformatf("commit %0d", n));
      wait_cycles($urandom_range(8 * COMMIT_TICK));
    end
    loop_commit_watch = 1'b0;
    $display("MEASURE icc commits at taken ticks = %0d, at dropped ticks = %0d (not a target)",
             loop_commits_taken, loop_commits_dropped);
    tb_check(loop_commits_taken > 0 && loop_commits_dropped > 0,
             $sformatf("commits at taken ticks %0d, at dropped ticks %0d", loop_commits_taken,
                       loop_commits_dropped));
    tb_check(loop_commits_taken + loop_commits_dropped == COMMIT_COUNT,
             $sformatf("%0d of %0d commits placed at a tick", loop_commits_taken + loop_commits_dropped,
                       COMMIT_COUNT));
    sb_finish("icc_commit_fields");
  endtask

  task automatic dispatch_icc_loop(input string name, output bit found);
    found = 1'b1;
    case (name)
      "icc_loop_settle": icc_loop_settle();
      "icc_floor_flag": icc_floor_flag();
      "icc_alloc_caps": icc_alloc_caps();
      "icc_loop_dvfs_raise": icc_loop_dvfs_raise();
      "icc_backoff_settle": icc_backoff_settle();
      "icc_tick_min": icc_tick_min();
      "icc_loop_pulses": icc_loop_pulses();
      "icc_commit_fields": icc_commit_fields();
      default: found = 1'b0;
    endcase
  endtask
