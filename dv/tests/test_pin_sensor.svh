  // PIN AND SENSOR TESTS

  localparam integer PS_CPP = NUM_CORES / NUM_PLANES;
  localparam integer PS_SPZ = NUM_SENSORS / NUM_PLANES;
  localparam integer PS_TICK = 16;  // tick cycles for fast commits
  localparam integer PS_PERIOD = 32;  // sensor resend period
  localparam integer PS_TAIL = 80;  // cycles watched past a bound

  int ps_base_ratio[NUM_CORES];
  int ps_trim[NUM_SENSORS];

  // FIELD PACKING
  function automatic bit [31:0] ps_cap(input int ratio, input int duty);
    return (32'(duty) << 8) | 32'(ratio);
  endfunction

  function automatic bit [31:0] ps_pair(input int low_field, input int high_field);
    return (32'(high_field) << 16) | 32'(low_field);
  endfunction

  function automatic bit [31:0] ps_pin_ctrl(input bit in_en, input bit out_en, input bit force_on);
    bit [31:0] value;
    value = {29'd0, force_on, out_en, in_en};
    for (int z = 0; z < NUM_PLANES; z++) value[8+z] = 1'b1;
    return value;
  endfunction

  function automatic int ps_ratio(input int core);
    return int'(m_clk_ratio[core*8+:8]);
  endfunction

  function automatic bit [NUM_CORES-1:0] ps_plane_mask(input int z);
    bit [NUM_CORES-1:0] mask;
    mask = '0;
    for (int c = z * PS_CPP; c < (z + 1) * PS_CPP; c++) mask[c] = 1'b1;
    return mask;
  endfunction

  function automatic int ps_min_base();
    int low;
    low = 255;
    for (int c = 0; c < NUM_CORES; c++) if (ps_base_ratio[c] < low) low = ps_base_ratio[c];
    return low;
  endfunction

  // DUTY PATTERN
  function automatic bit ps_slot_on(input int duty, input int slot);
    bit [4:0] s, reversed;
    if (duty >= 32) return 1'b1;
    s = 5'(slot % 32);
    for (int b = 0; b < 5; b++) reversed[b] = s[4-b];
    return int'(reversed) < duty;
  endfunction

  function automatic int ps_trimmed(input int code, input int trim);
    int value;
    value = code + trim;
    if (value < 0) return 0;
    if (value > 1023) return 1023;
    return value;
  endfunction

  // SETUP
  task automatic ps_wait_steady(input int timeout = 5000);
    int quiet;
    int waited;
    logic [NUM_CORES*8-1:0] last;
    quiet = 0;
    waited = 0;
    last = m_clk_ratio;
    while (quiet < 64) begin
      @(posedge clk);
      waited++;
      if (m_clk_ratio == last && &core_clk_en) quiet++;
      else quiet = 0;
      last = m_clk_ratio;
      if (waited > timeout) begin
        tb_fail($sformatf("ratios and enables did not settle in %0d cycles", timeout));
        break;
      end
    end
    for (int c = 0; c < NUM_CORES; c++) ps_base_ratio[c] = ps_ratio(c);
  endtask

  // Fast ticks so that commits land within PS_TICK cycles, and a dwell of one
  // cycle so that raises show a fixed latency.
  task automatic ps_setup();
    u_prochot.set_rise_cycles(0);
    reg_write(REG_TIMEBASE, ps_pair(PS_TICK, 1));
    reg_write(REG_RESOLVE_CTRL, ps_pair(1, 1));
    reg_commit();
    ps_wait_steady();
    tb_check(ps_min_base() > 1, $sformatf("steady ratio %0d leaves no room for a cap", ps_min_base()));
  endtask

  task automatic ps_drive(input bit prochot, input int z, input bit asserted);
    if (prochot) u_prochot.other_drive(asserted);
    else u_vr.set_vrhot(z, asserted);
  endtask

  task automatic ps_sensors_start(input int code);
    for (int s = 0; s < NUM_SENSORS; s++) ps_trim[s] = 0;
    u_sensors.send_all(code);
    u_sensors.set_periodic_all(PS_PERIOD);
    wait_cycles(2 * PS_PERIOD);
  endtask

  task automatic ps_clear_status();
    reg_write(REG_STATUS, 32'hFFFF);
  endtask

  // LATENCY OBSERVER
  // Samples every output once per cycle, between edges, for cycles edges after
  // a change made just after an edge. A latency is the first edge from which
  // the output keeps its expected value to the end of the watch. The enable
  // pattern's slot phase is fitted on the last 64 cycles of the watch.
  task automatic ps_observe(input int cycles, input bit [NUM_CORES-1:0] affected,
                            input int exp_ratio, input int exp_duty, input int bound,
                            input string label);
    logic [NUM_CORES-1:0] en_hist[$];
    int last_bad[NUM_CORES];
    int worst_ratio;
    int worst_enable;
    int outside;

    outside = 0;
    for (int c = 0; c < NUM_CORES; c++) last_bad[c] = 0;

    for (int n = 1; n <= cycles; n++) begin
      @(posedge clk);
      @(negedge clk);
      en_hist.push_back(core_clk_en);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (affected[c]) begin
          if (ps_ratio(c) != ((exp_ratio < 0) ? ps_base_ratio[c] : exp_ratio)) last_bad[c] = n;
        end else if (ps_ratio(c) != ps_base_ratio[c] || !core_clk_en[c]) begin
          outside++;
        end
      end
    end

    worst_ratio = 0;
    worst_enable = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      int phase;
      int last_en_bad;
      if (!affected[c]) continue;
      if (last_bad[c] + 1 > worst_ratio) worst_ratio = last_bad[c] + 1;

      phase = -1;
      for (int p = 0; p < 32 && phase < 0; p++) begin
        bit fits;
        fits = 1'b1;
        for (int n = cycles - 63; n <= cycles; n++)
          if (en_hist[n-1][c] != ps_slot_on(exp_duty, n + p)) fits = 1'b0;
        if (fits) phase = p;
      end
      if (phase < 0) begin
        tb_fail($sformatf("%s: core %0d enable does not follow duty %0d at the end of the watch",
                          label, c, exp_duty));
        last_en_bad = cycles;
      end else begin
        last_en_bad = 0;
        for (int n = 1; n <= cycles; n++)
          if (en_hist[n-1][c] != ps_slot_on(exp_duty, n + phase)) last_en_bad = n;
      end
      if (last_en_bad + 1 > worst_enable) worst_enable = last_en_bad + 1;
    end

    tb_measure({label, " ratio"}, worst_ratio, bound);
    tb_measure({label, " enable"}, worst_enable, bound);
    tb_check(outside == 0, $sformatf("%s: %0d samples changed on cores outside the scope",
                                     label, outside));
  endtask

  // PIN LATENCY
  task automatic ps_pin_latency(input bit prochot, input int z, input bit bidir,
                                input int assert_width, input int deassert_width);
    int wa;
    int wd;
    int ratio;
    int duty;
    bit [31:0] data;
    bit [NUM_CORES-1:0] affected;
    string label;

    wa = (assert_width == 0) ? 1 : assert_width;
    wd = (deassert_width == 0) ? 1 : deassert_width;
    ratio = $urandom_range(1, ps_min_base() - 1);
    duty = $urandom_range(0, 31);
    affected = prochot ? '1 : ps_plane_mask(z);
    label = prochot ? $sformatf("prochot %s", bidir ? "bidirectional" : "input-only")
                    : $sformatf("vrhot plane %0d", z);

    if (prochot) begin
      reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b1, bidir, 1'b0));
      reg_write(REG_PROCHOT_FILTER, ps_pair(assert_width, deassert_width));
      reg_write(REG_CAP_PROCHOT, ps_cap(ratio, duty));
    end else begin
      reg_write(REG_VRHOT_FILTER, ps_pair(assert_width, deassert_width));
      reg_write(REG_CAP_VRHOT, ps_cap(ratio, duty));
    end
    reg_commit();
    ps_wait_steady();
    tb_info($sformatf("%s: widths %0d/%0d, cap ratio %0d duty %0d", label, assert_width,
                      deassert_width, ratio, duty));

    @(posedge clk);
    ps_drive(prochot, z, 1'b1);
    ps_observe(wa + 8 + PS_TAIL, affected, ratio, duty, wa + 8,
               $sformatf("%s assert W=%0d", label, wa));

    reg_read(REG_HW_STATE, data);
    if (prochot) tb_check(data[2], "HW_STATE.PROCHOT_EXT clear while the line is asserted");
    else tb_check(data[16+z], $sformatf("HW_STATE.VRHOT[%0d] clear while asserted", z));

    @(posedge clk);
    ps_drive(prochot, z, 1'b0);
    ps_observe(wd + 8 + PS_TAIL, affected, -1, 32, wd + 8,
               $sformatf("%s release W=%0d", label, wd));
  endtask

  task automatic pin_prochot_latency();
    int widths[$];
    ps_setup();
    if ($test$plusargs("PS_WIDE")) begin
      ps_pin_latency(1'b1, 0, 1'b0, $urandom_range(65000, 65535), $urandom_range(65000, 65535));
      return;
    end
    widths = {1, 0, $urandom_range(2, 16), $urandom_range(17, 400), 1000};
    for (int mode = 0; mode < 2; mode++)
      foreach (widths[i])
        ps_pin_latency(1'b1, 0, mode[0], widths[i],
                       (widths[i] > 16) ? widths[i] : $urandom_range(0, 16));
  endtask

  task automatic pin_vrhot_latency();
    int widths[$];
    ps_setup();
    if ($test$plusargs("PS_WIDE")) begin
      ps_pin_latency(1'b0, $urandom_range(0, NUM_PLANES - 1), 1'b0,
                     $urandom_range(65000, 65535), $urandom_range(65000, 65535));
      return;
    end
    widths = {1, 0, $urandom_range(2, 16), $urandom_range(17, 400), 1000};
    foreach (widths[i])
      ps_pin_latency(1'b0, $urandom_range(0, NUM_PLANES - 1), 1'b0, widths[i],
                     (widths[i] > 16) ? widths[i] : $urandom_range(0, 16));
  endtask

  // FILTER PULSES
  // A pulse of k cycles is driven just after edges, so the synchronized line
  // holds it for exactly k cycles. Whether it was seen is read from the cap on
  // one affected core and from the sticky status bit.
  task automatic ps_pulse(input bit prochot, input int z, input bit level, input int k,
                          input int watch, output int low_ratio, output int high_ratio);
    int core;
    core = prochot ? $urandom_range(0, NUM_CORES - 1) : z * PS_CPP + $urandom_range(0, PS_CPP - 1);
    low_ratio = 255;
    high_ratio = 0;
    @(posedge clk);
    ps_drive(prochot, z, level);
    for (int n = 1; n <= watch; n++) begin
      @(posedge clk);
      if (n == k) ps_drive(prochot, z, !level);
      if (ps_ratio(core) < low_ratio) low_ratio = ps_ratio(core);
      if (ps_ratio(core) > high_ratio) high_ratio = ps_ratio(core);
    end
  endtask

  task automatic ps_filter_pulses(input bit prochot, input int z);
    int wa;
    int wd;
    int ratio;
    int status_bit;
    int low_ratio;
    int high_ratio;
    int base;
    bit [31:0] data;
    string label;

    wa = $urandom_range(2, 24);
    wd = $urandom_range(2, 24);
    base = ps_min_base();
    ratio = $urandom_range(1, base - 1);
    status_bit = prochot ? 1 : 2;
    label = prochot ? "prochot" : $sformatf("vrhot plane %0d", z);
    if (prochot) begin
      reg_write(REG_PROCHOT_FILTER, ps_pair(wa, wd));
      reg_write(REG_CAP_PROCHOT, ps_cap(ratio, 32));
    end else begin
      reg_write(REG_VRHOT_FILTER, ps_pair(wa, wd));
      reg_write(REG_CAP_VRHOT, ps_cap(ratio, 32));
    end
    reg_commit();
    ps_wait_steady();

    // ASSERT PULSES
    for (int k = wa - 1; k <= wa + 1; k++) begin
      bit seen;
      ps_clear_status();
      ps_pulse(prochot, z, 1'b1, k, k + wa + 24, low_ratio, high_ratio);
      reg_read(REG_STATUS, data);
      seen = k >= wa;
      tb_check((low_ratio == ratio) == seen,
               $sformatf("%s: assert pulse of %0d cycles with width %0d %s the cap", label, k,
                         wa, seen ? "did not apply" : "applied"));
      tb_check(data[status_bit] == seen,
               $sformatf("%s: assert pulse of %0d cycles with width %0d: status bit %0b",
                         label, k, wa, data[status_bit]));
      ps_wait_steady();
    end

    // DEASSERT PULSES
    @(posedge clk);
    ps_drive(prochot, z, 1'b1);
    wait_cycles(wa + 24);
    for (int k = wd - 1; k <= wd + 1; k++) begin
      bit seen;
      ps_clear_status();
      ps_pulse(prochot, z, 1'b0, k, k + wd + wa + 24, low_ratio, high_ratio);
      reg_read(REG_STATUS, data);
      seen = k >= wd;
      tb_check((high_ratio > ratio) == seen,
               $sformatf("%s: release pulse of %0d cycles with width %0d %s", label, k, wd,
                         seen ? "was not seen" : "lifted the cap"));
      tb_check(data[status_bit] == seen,
               $sformatf("%s: release pulse of %0d cycles with width %0d: status bit %0b",
                         label, k, wd, data[status_bit]));
      wait_cycles(wa + 24);
    end
    @(posedge clk);
    ps_drive(prochot, z, 1'b0);
    ps_wait_steady();
  endtask

  task automatic pin_filter_pulses();
    ps_setup();
    repeat (3) begin
      ps_filter_pulses(1'b1, 0);
      ps_filter_pulses(1'b0, $urandom_range(0, NUM_PLANES - 1));
    end
  endtask

  // PORT MONITOR
  // Edge counts, sampled between edges, of the last PROCHOT_N drive edges, of
  // the last irq rise, and of the first cycle after arming in which any core
  // leaves the watched ratio.
  bit ps_mon_armed = 1'b0;
  int ps_mon_ratio = 0;
  longint ps_leave_cycle = -1;
  longint ps_oe_rise_cycle = -1;
  longint ps_oe_fall_cycle = -1;
  longint ps_irq_rise_cycle = -1;
  bit ps_oe_prev = 1'b0;
  bit ps_irq_prev = 1'b0;

  always @(negedge clk) begin
    if (prochot_n_oe === 1'b1 && !ps_oe_prev) ps_oe_rise_cycle = cycle;
    if (prochot_n_oe === 1'b0 && ps_oe_prev) ps_oe_fall_cycle = cycle;
    if (irq === 1'b1 && !ps_irq_prev) ps_irq_rise_cycle = cycle;
    ps_oe_prev = (prochot_n_oe === 1'b1);
    ps_irq_prev = (irq === 1'b1);
    if (ps_mon_armed && ps_leave_cycle < 0) begin
      for (int c = 0; c < NUM_CORES; c++)
        if (ps_ratio(c) != ps_mon_ratio) ps_leave_cycle = cycle;
    end
  end

  task automatic ps_arm(input int ratio);
    ps_mon_ratio = ratio;
    ps_leave_cycle = -1;
    ps_mon_armed = 1'b1;
  endtask

  task automatic ps_wait_until(input longint target);
    while (cycle < target) @(posedge clk);
  endtask

  task automatic ps_wait_cap(input int ratio, input int timeout, input string what);
    int waited;
    bit capped;
    waited = 0;
    do begin
      @(negedge clk);
      capped = 1'b1;
      for (int c = 0; c < NUM_CORES; c++) if (ps_ratio(c) != ratio) capped = 1'b0;
      waited++;
    end while (!capped && waited < timeout);
    tb_check(capped, $sformatf("%s: cap %0d not applied within %0d cycles", what, ratio, timeout));
  endtask

  task automatic ps_commit_request();
    reg_write(REG_COMMIT, 32'h1);
  endtask

  // Drive with PROCHOT_FORCE until the caps hold, then end the drive with the
  // given PIN_CTRL value and return the edge count of the fall of prochot_n_oe.
  task automatic ps_drive_then_stop(input int ratio, input bit [31:0] stop_ctrl,
                                    input bit other_during, output longint fall);
    longint start;
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b1, 1'b1, 1'b1));
    reg_commit();
    ps_wait_cap(ratio, 40, "drive with PROCHOT_FORCE");
    tb_check(prochot_n_oe === 1'b1, "PROCHOT_FORCE in bidirectional mode did not drive");
    ps_arm(ratio);
    wait_cycles(20);
    if (other_during) begin
      @(posedge clk);
      u_prochot.other_drive(1'b1);
      wait_cycles(10);
    end
    start = cycle;
    reg_write(REG_PIN_CTRL, stop_ctrl);
    ps_commit_request();
    while (!(ps_oe_fall_cycle > start) && cycle < start + 200) @(posedge clk);
    tb_check(ps_oe_fall_cycle > start, "prochot_n_oe did not fall after the drive was ended");
    fall = ps_oe_fall_cycle;
  endtask

  task automatic ps_check_release(input longint from, input int low, input int high,
                                  input string what);
    longint deadline;
    deadline = from + high + 40;
    while (ps_leave_cycle < 0 && cycle < deadline) @(posedge clk);
    tb_check(ps_leave_cycle >= 0, $sformatf("%s: caps never released", what));
    if (ps_leave_cycle >= 0) begin
      tb_check(ps_leave_cycle - from > low,
               $sformatf("%s: caps released after %0d cycles, before %0d", what,
                         ps_leave_cycle - from, low + 1));
      tb_measure(what, ps_leave_cycle - from, high);
    end
    ps_mon_armed = 1'b0;
    ps_wait_steady();
  endtask

  task automatic pin_blanking();
    int settle;
    int wa;
    int wd;
    int ratio;
    int rise;
    int zeros;
    longint fall;
    longint release_at;
    longint drives;
    bit [31:0] data;

    // WINDOW FROM RESET
    do_reset(4);
    @(posedge clk);
    reg_read(REG_HW_STATE, data);
    tb_check(data[4], "HW_STATE.PROCHOT_BLANK clear just after reset");
    zeros = 0;
    repeat (40) begin
      @(negedge clk);
      if (!core_clk_en[0]) zeros++;
    end
    tb_check(zeros > 0, "no PROCHOT duty in the release-blanking window after reset");

    ps_setup();
    reg_read(REG_STATUS, data);
    tb_check(!data[1], "the window after reset set STATUS.PROCHOT_EXT");
    rise = 4;
    u_prochot.set_rise_cycles(rise);
    repeat (2) begin
      settle = $urandom_range(16, 200);
      wa = $urandom_range(1, 8);
      wd = $urandom_range(1, 8);
      ratio = $urandom_range(1, ps_min_base() - 1);
      reg_write(REG_PROCHOT_FILTER, ps_pair(wa, wd));
      reg_write(REG_PROCHOT_SETTLE, settle);
      reg_write(REG_CAP_PROCHOT, ps_cap(ratio, 32));
      reg_commit();
      ps_wait_steady();
      tb_info($sformatf("blanking: settle %0d, widths %0d/%0d, cap %0d", settle, wa, wd, ratio));

      // DRIVE, WINDOW, RELEASE
      ps_drive_then_stop(ratio, ps_pin_ctrl(1'b1, 1'b1, 1'b0), 1'b0, fall);
      ps_check_release(fall, settle + wd, settle + wd + 8, "release after drive and window");

      // ASSERTION INSIDE THE WINDOW
      // The line falls two cycles after the drawn cycle and reaches the filter
      // two cycles later through the synchronizer. Drawing up to SETTLE - 4
      // keeps the synchronized line asserted at the window end, so the state
      // must not release whatever the deassert width.
      ps_drive_then_stop(ratio, ps_pin_ctrl(1'b1, 1'b1, 1'b0), 1'b0, fall);
      ps_wait_until(fall + $urandom_range(1, settle - 4));
      @(posedge clk);
      u_prochot.other_drive(1'b1);
      ps_wait_until(fall + settle + wd + 60);
      tb_check(ps_leave_cycle < 0, "external assertion inside the window was dropped");
      @(posedge clk);
      release_at = cycle + 1;
      u_prochot.other_drive(1'b0);
      ps_check_release(release_at, rise + wd, rise + wd + 8, "release after an assertion in the window");

      // ASSERTION WHILE DRIVING
      ps_drive_then_stop(ratio, ps_pin_ctrl(1'b1, 1'b1, 1'b0), 1'b1, fall);
      ps_wait_until(fall + settle + wd + 60);
      tb_check(ps_leave_cycle < 0, "external assertion made while driving was dropped");
      @(posedge clk);
      release_at = cycle + 1;
      u_prochot.other_drive(1'b0);
      ps_check_release(release_at, rise + wd, rise + wd + 8, "release after an assertion while driving");

      // MODE COMMIT WHILE DRIVING
      ps_drive_then_stop(ratio, ps_pin_ctrl(1'b1, 1'b0, 1'b1), 1'b0, fall);
      ps_check_release(fall, settle + wd, settle + wd + 8, "release after OUT_EN cleared");
      reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b1, 1'b1, 1'b0));
      reg_commit();
      ps_wait_steady();
    end

    // DRIVE AGAIN INSIDE A WINDOW
    settle = $urandom_range(250, 400);
    reg_write(REG_PROCHOT_SETTLE, settle);
    reg_commit();
    ps_drive_then_stop(ratio, ps_pin_ctrl(1'b1, 1'b1, 1'b0), 1'b0, fall);
    wait_cycles(settle / 4);
    tb_check(ps_leave_cycle < 0, "caps released early in the window");
    ps_drive_then_stop(ratio, ps_pin_ctrl(1'b1, 1'b1, 1'b0), 1'b0, fall);
    ps_check_release(fall, settle + wd, settle + wd + 8, "release after a drive restarted in the window");

    // NO WINDOW
    reg_write(REG_PROCHOT_SETTLE, 0);
    reg_commit();
    ps_drive_then_stop(ratio, ps_pin_ctrl(1'b1, 1'b1, 1'b0), 1'b0, fall);
    ps_check_release(fall, rise + wd, rise + wd + 8, "release with SETTLE 0");

    // ASSERTION IN THE LAST WINDOW CYCLE
    // The line falls in the last window cycle, so the filter sees it released
    // once after the window. That releases the state with a deassert width of
    // 1 but not of 2. Placed after the random draws to keep their streams.
    reg_write(REG_PROCHOT_SETTLE, 40);
    for (int width = 1; width <= 2; width++) begin
      reg_write(REG_PROCHOT_FILTER, ps_pair(2, width));
      reg_commit();
      ps_wait_steady();
      ps_drive_then_stop(ratio, ps_pin_ctrl(1'b1, 1'b1, 1'b0), 1'b0, fall);
      ps_wait_until(fall + 40 - 3);
      @(posedge clk);
      u_prochot.other_drive(1'b1);
      ps_wait_until(fall + 40 + width + 60);
      if (width == 1)
        tb_check(ps_leave_cycle >= 0,
                 "assertion in the last window cycle did not release with a deassert width of 1");
      else tb_check(ps_leave_cycle < 0, "assertion in the last window cycle was dropped");
      ps_arm(ratio);
      @(posedge clk);
      release_at = cycle + 1;
      u_prochot.other_drive(1'b0);
      ps_check_release(release_at, rise + width, rise + width + 8,
                       $sformatf("release after an assertion in the last window cycle, width %0d", width));
    end
    reg_write(REG_PROCHOT_FILTER, ps_pair(wa, wd));
    reg_write(REG_PROCHOT_SETTLE, 0);
    reg_commit();
    ps_wait_steady();

    // NO DRIVE FROM THE OTHER SOCKET
    drives = u_prochot.dut_drive_cycles();
    @(posedge clk);
    u_prochot.other_drive(1'b1);
    ps_wait_cap(ratio, wa + 12, "other socket in bidirectional mode");
    wait_cycles(1500);
    tb_check(u_prochot.dut_drive_cycles() == drives,
             "this chip drove PROCHOT_N while only the other socket asserted it");
    @(posedge clk);
    u_prochot.other_drive(1'b0);
    ps_wait_steady();

    // OUTPUT-ONLY MODE
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b0, 1'b1, 1'b0));
    reg_commit();
    ps_wait_steady();
    ps_arm(ps_base_ratio[0]);
    @(posedge clk);
    u_prochot.other_drive(1'b1);
    wait_cycles(300);
    reg_read(REG_HW_STATE, data);
    tb_check(!data[2], "external state asserted in output-only mode");
    tb_check(ps_leave_cycle < 0, "external PROCHOT_N capped cores in output-only mode");
    @(posedge clk);
    u_prochot.other_drive(1'b0);
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b0, 1'b1, 1'b1));
    reg_commit();
    wait_cycles(300);
    tb_check(prochot_n_oe === 1'b1, "PROCHOT_FORCE did not drive in output-only mode");
    tb_check(ps_leave_cycle < 0, "own drive capped cores in output-only mode");
    ps_mon_armed = 1'b0;
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b1, 1'b0, 1'b0));
    reg_commit();
    ps_wait_steady();

    // FILTER TRACKING WITH THE INPUT OFF
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_PROCHOT_FILTER, ps_pair(2000, wd));
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b0, 1'b1, 1'b0));
    reg_commit();
    ps_wait_steady();
    ps_arm(ps_base_ratio[0]);
    @(posedge clk);
    u_prochot.other_drive(1'b1);
    wait_cycles(2500);
    tb_check(ps_leave_cycle < 0, "external PROCHOT_N capped cores with the input off");
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b1, 1'b1, 1'b0));
    ps_timed_commit(fall);
    while (ps_leave_cycle < 0 && cycle < fall + 100) @(posedge clk);
    tb_check(ps_leave_cycle >= 0, "input enabled on a held line did not apply the caps");
    if (ps_leave_cycle >= 0)
      tb_measure("input enabled with the line held, commit to ratio", ps_leave_cycle - fall, 8);
    ps_mon_armed = 1'b0;
    @(posedge clk);
    u_prochot.other_drive(1'b0);
    reg_write(REG_IRQ_EN, 32'h0);
    ps_wait_steady();
  endtask

  // PROCHOT_N OFF MODE
  // With both directions disabled the line, driven by the other socket, caps
  // nothing, and neither PROCHOT_FORCE nor a hot chip drives it. The
  // scoreboard runs, so commits are seen through COMMIT_DONE.
  task automatic ps_sb_commit();
    reg_commit();
    reg_write(REG_STATUS, 32'h1);
  endtask

  // The watch runs as a branch of this task rather than an always block,
  // because a new static process would reseed the processes declared after
  // it and change the stimulus of the random tests.
  task automatic ps_off_pulses(input string what);
    int lengths[$];
    int bad, low, drive;
    bit done;
    lengths = {1, 2, 3, 1 + $urandom_range(10), 40, 400, 3000};
    bad = 0;
    low = 0;
    drive = 0;
    done = 1'b0;
    fork
      begin
        foreach (lengths[i]) begin
          bit [31:0] data;
          @(posedge clk);
          u_prochot.other_drive(1'b1);
          wait_cycles(lengths[i] / 2);
          reg_read(REG_HW_STATE, data);
          if (lengths[i] > 8)
            tb_check(!data[2] && !data[3], $sformatf("%s: HW_STATE 0x%08h with the line held low", what, data));
          wait_cycles(lengths[i] - lengths[i] / 2);
          @(posedge clk);
          u_prochot.other_drive(1'b0);
          wait_cycles(5 + $urandom_range(30));
        end
        done = 1'b1;
      end
      while (!done) begin
        @(negedge clk);
        if (prochot_n_i === 1'b0) low++;
        if (prochot_n_oe !== 1'b0) drive++;
        for (int c = 0; c < NUM_CORES; c++)
          if (ps_ratio(c) != ps_base_ratio[c] || core_clk_en[c] !== 1'b1) bad++;
      end
    join
    tb_check(low >= 3400, $sformatf("%s: line low in only %0d samples", what, low));
    tb_check(drive == 0, $sformatf("%s: prochot_n_oe high in %0d samples", what, drive));
    tb_check(bad == 0, $sformatf("%s: %0d core samples left the unthrottled ratio or enable", what, bad));
  endtask

  task automatic pin_prochot_off();
    bit [31:0] data;
    longint load;
    sb_start();
    u_prochot.set_rise_cycles(0);
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, ps_pair(PS_TICK, 1));
    reg_write(REG_RESOLVE_CTRL, ps_pair(1, 1));
    reg_write(REG_PROCHOT_FILTER, ps_pair(1, 1));
    reg_write(REG_CAP_PROCHOT, ps_cap(4, 8));
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b0, 1'b0, 1'b0));
    ps_sb_commit();
    ps_wait_steady();
    ps_sensors_start(300);
    tb_check(ps_min_base() > 4, $sformatf("steady ratio %0d leaves no room for the PROCHOT cap", ps_min_base()));

    // line toggled by the other socket
    ps_off_pulses("off mode");

    // PROCHOT_FORCE and a hot chip
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b0, 1'b0, 1'b1));
    ps_sb_commit();
    ps_sensors_start(420);
    reg_read(REG_HW_STATE, data);
    tb_check(data[1], "chip not hot at code 420");
    ps_off_pulses("off mode with PROCHOT_FORCE and a hot chip");
    reg_read(REG_STATUS, data);
    tb_check(!data[STS_PROCHOT_DRIVE], "STATUS.PROCHOT_DRIVE set in off mode");
    ps_sensors_start(300);
    wait_cycles(100);

    // from a drive to off mode: the caps end with the drive, with no window
    reg_write(REG_PROCHOT_SETTLE, 2000);
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b1, 1'b1, 1'b1));
    ps_sb_commit();
    ps_wait_cap(4, 60, "drive in bidirectional mode");
    tb_check(prochot_n_oe === 1'b1, "PROCHOT_FORCE in bidirectional mode did not drive");
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b0, 1'b0, 1'b0));
    ps_timed_commit(load);
    reg_write(REG_STATUS, 32'h1);
    while (ps_ratio(0) == 4 && cycle < load + 40) @(negedge clk);
    tb_check(ps_ratio(0) != 4 && cycle <= load + 8,
             $sformatf("PROCHOT caps held %0d cycles after the commit to off mode", cycle - load));
    tb_check(prochot_n_oe === 1'b0, "drive kept after the change to off mode");
    wait_cycles(8);
    ps_wait_steady(200);
    tb_check(ps_min_base() > 4, "PROCHOT caps held after the change to off mode");
    ps_off_pulses("off mode inside the window after the drive");
    reg_write(REG_PROCHOT_SETTLE, 64);
    ps_sb_commit();

    // the same line in input-only mode caps the cores
    reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b1, 1'b0, 1'b0));
    ps_sb_commit();
    ps_wait_steady();
    @(posedge clk);
    u_prochot.other_drive(1'b1);
    ps_wait_cap(4, 20, "input-only mode after off mode");
    @(posedge clk);
    u_prochot.other_drive(1'b0);
    ps_wait_steady();
    sb_finish("pin_prochot_off");
  endtask

  // WIDTH AND SETTLE COMMITS
  // The commit edge is found from irq on COMMIT_DONE: the status bit shows
  // after the loading edge and irq one edge later.
  task automatic ps_timed_commit(output longint load_edge);
    longint start;
    ps_clear_status();
    start = cycle;
    ps_commit_request();
    while (!(ps_irq_rise_cycle > start) && cycle < start + 200) @(posedge clk);
    tb_check(ps_irq_rise_cycle > start, "no COMMIT_DONE interrupt after a commit request");
    load_edge = ps_irq_rise_cycle - 1;
  endtask

  task automatic pin_width_commit();
    int ratio;
    int wide;
    int narrow;
    longint load_edge;
    longint fall;

    ps_setup();
    reg_write(REG_IRQ_EN, 32'h1);
    repeat (2) begin
      wide = $urandom_range(20000, 65535);
      narrow = $urandom_range(1, 200);
      ratio = $urandom_range(1, ps_min_base() - 1);

      // ASSERT WIDTH
      reg_write(REG_PROCHOT_FILTER, ps_pair(wide, 4));
      reg_write(REG_CAP_PROCHOT, ps_cap(ratio, 32));
      reg_commit();
      ps_wait_steady();
      ps_arm(ps_base_ratio[0]);
      @(posedge clk);
      u_prochot.other_drive(1'b1);
      wait_cycles(300);
      tb_check(ps_leave_cycle < 0, "assert width honoured too early");
      reg_write(REG_PROCHOT_FILTER, ps_pair(narrow, 4));
      ps_timed_commit(load_edge);
      while (ps_leave_cycle < 0 && cycle < load_edge + 100) @(posedge clk);
      tb_check(ps_leave_cycle >= 0, "lowered assert width did not fire after the commit");
      if (ps_leave_cycle >= 0) tb_measure("assert width lowered, commit to ratio", ps_leave_cycle - load_edge, 8);
      ps_mon_armed = 1'b0;

      // DEASSERT WIDTH
      reg_write(REG_PROCHOT_FILTER, ps_pair(narrow, wide));
      reg_commit();
      ps_wait_cap(ratio, 20, "before the deassert width test");
      ps_arm(ratio);
      @(posedge clk);
      u_prochot.other_drive(1'b0);
      wait_cycles(300);
      tb_check(ps_leave_cycle < 0, "deassert width honoured too early");
      reg_write(REG_PROCHOT_FILTER, ps_pair(narrow, narrow));
      ps_timed_commit(load_edge);
      while (ps_leave_cycle < 0 && cycle < load_edge + 100) @(posedge clk);
      tb_check(ps_leave_cycle >= 0, "lowered deassert width did not fire after the commit");
      if (ps_leave_cycle >= 0) tb_measure("deassert width lowered, commit to ratio", ps_leave_cycle - load_edge, 8);
      ps_mon_armed = 1'b0;
      ps_wait_steady();

      // SETTLE
      reg_write(REG_PROCHOT_FILTER, ps_pair(4, 4));
      reg_write(REG_PROCHOT_SETTLE, wide);
      reg_commit();
      ps_drive_then_stop(ratio, ps_pin_ctrl(1'b1, 1'b1, 1'b0), 1'b0, fall);
      wait_cycles(300);
      tb_check(ps_leave_cycle < 0, "release-blanking window ended too early");
      reg_write(REG_PROCHOT_SETTLE, narrow);
      ps_timed_commit(load_edge);
      while (ps_leave_cycle < 0 && cycle < load_edge + 100) @(posedge clk);
      tb_check(ps_leave_cycle >= 0, "lowered settle time did not end the window");
      if (ps_leave_cycle >= 0) tb_measure("settle lowered, commit to ratio", ps_leave_cycle - load_edge, 8 + 4);
      ps_mon_armed = 1'b0;
      reg_write(REG_PIN_CTRL, ps_pin_ctrl(1'b1, 1'b0, 1'b0));
      reg_write(REG_PROCHOT_SETTLE, 64);
      reg_commit();
      ps_wait_steady();
    end
  endtask

  // SENSOR REFERENCE
  // Zone warm and chip hot from trimmed, valid codes, with the hysteresis of
  // the thresholds.
  int ps_t0 = 380;
  int ps_h0 = 8;
  int ps_t1 = 400;
  int ps_h1 = 8;
  bit ps_warm[NUM_PLANES];
  bit ps_hot = 1'b0;

  function automatic void ps_reference_reset();
    for (int z = 0; z < NUM_PLANES; z++) ps_warm[z] = 1'b0;
    ps_hot = 1'b0;
  endfunction

  function automatic int ps_floor(input int t, input int h);
    return (t > h) ? t - h : 0;
  endfunction

  // codes[] are trimmed codes, valid[] the sensors counted
  function automatic void ps_reference_step(input int codes[NUM_SENSORS], input bit valid[NUM_SENSORS]);
    bit any_hot;
    bit all_cool;
    for (int z = 0; z < NUM_PLANES; z++) begin
      bit any_warm;
      bit all_below;
      any_warm = 1'b0;
      all_below = 1'b1;
      for (int s = z * PS_SPZ; s < (z + 1) * PS_SPZ; s++) begin
        if (!valid[s]) continue;
        if (codes[s] >= ps_t0) any_warm = 1'b1;
        if (codes[s] >= ps_floor(ps_t0, ps_h0)) all_below = 1'b0;
      end
      if (any_warm) ps_warm[z] = 1'b1;
      else if (all_below) ps_warm[z] = 1'b0;
    end
    any_hot = 1'b0;
    all_cool = 1'b1;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (!valid[s]) continue;
      if (codes[s] >= ps_t1) any_hot = 1'b1;
      if (codes[s] >= ps_floor(ps_t1, ps_h1)) all_cool = 1'b0;
    end
    if (any_hot) ps_hot = 1'b1;
    else if (all_cool) ps_hot = 1'b0;
  endfunction

  function automatic int ps_expected_ratio(input int core, input int cap);
    if (ps_hot || ps_warm[core/PS_CPP]) return (cap < ps_base_ratio[core]) ? cap : ps_base_ratio[core];
    return ps_base_ratio[core];
  endfunction

  task automatic ps_check_thermal(input int cap, input string what);
    bit [31:0] data;
    int bad;
    reg_read(REG_HW_STATE, data);
    tb_check(data[1] == ps_hot, $sformatf("%s: HW_STATE.THERM_HOT %0b, expected %0b", what,
                                          data[1], ps_hot));
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(data[8+z] == ps_warm[z], $sformatf("%s: HW_STATE.ZONE_WARM[%0d] %0b, expected %0b",
                                                  what, z, data[8+z], ps_warm[z]));
    bad = -1;
    for (int c = NUM_CORES - 1; c >= 0; c--) if (ps_ratio(c) != ps_expected_ratio(c, cap)) bad = c;
    tb_check(bad < 0, $sformatf("%s: core %0d ratio %0d, expected %0d", what, bad,
                                (bad < 0) ? 0 : ps_ratio(bad),
                                (bad < 0) ? 0 : ps_expected_ratio(bad, cap)));
  endtask

  // Sends one code to one sensor, lets it reach every output, and steps the
  // reference with the codes now held by every sensor.
  task automatic ps_send_step(input int s, input int code, input int cap, input string what);
    int codes[NUM_SENSORS];
    bit valid[NUM_SENSORS];
    u_sensors.send(s, code);
    for (int i = 0; i < NUM_SENSORS; i++) begin
      codes[i] = ps_trimmed(u_sensors.code_of(i), ps_trim[i]);
      valid[i] = 1'b1;
    end
    ps_reference_step(codes, valid);
    wait_cycles(30);
    ps_check_thermal(cap, what);
  endtask

  task automatic ps_sensor_config(input int ratio);
    reg_write(REG_THERM_T0, ps_pair(ps_t0, ps_h0));
    reg_write(REG_THERM_T1, ps_pair(ps_t1, ps_h1));
    reg_write(REG_CAP_THERMAL, ps_cap(ratio, 32));
  endtask

  // SENSOR TESTS
  task automatic sensor_drive_latency();
    int ratio;
    int s;
    int s2;
    int trip;
    int latency;
    int code;
    bit [31:0] data;

    ps_setup();
    ratio = $urandom_range(1, ps_min_base() - 1);
    ps_t0 = 380;
    ps_h0 = 8;
    ps_sensors_start(200);

    for (int round = 0; round < 4; round++) begin
      bit output_only;
      output_only = round[0];
      ps_t1 = $urandom_range(400, 700);
      ps_h1 = $urandom_range(1, 30);
      ps_sensor_config(ratio);
      reg_write(REG_PIN_CTRL, ps_pin_ctrl(!output_only, 1'b1, 1'b0));
      reg_commit();
      ps_wait_steady();
      tb_check(prochot_n_oe === 1'b0, "prochot_n_oe high with every sensor cool");

      s = $urandom_range(0, NUM_SENSORS - 1);
      code = ps_t1 + $urandom_range(0, 20);
      u_sensors.send(s, code);
      latency = 0;
      for (int n = 1; n <= 40 && latency == 0; n++) begin
        @(posedge clk);
        @(negedge clk);
        if (prochot_n_oe === 1'b1) latency = n;
      end
      if (latency == 0) latency = 41;
      tb_measure($sformatf("sensor %0d code %0d over T1 %0d to prochot_n_oe (%s)", s, code,
                           ps_t1, output_only ? "output-only" : "bidirectional"), latency, 8);

      u_sensors.send_all(200);
      wait_cycles(40);
      tb_check(prochot_n_oe === 1'b0, "prochot_n_oe still high after every sensor cooled");
      ps_wait_steady();
    end

    // THERMAL CAP LATENCY
    ps_t1 = 450;
    ps_sensor_config(ratio);
    reg_commit();
    ps_wait_steady();
    s = $urandom_range(0, NUM_SENSORS - 1);
    u_sensors.send(s, 460);
    ps_observe(10 + PS_TAIL, '1, ratio, 32, 10, "sensor over T1 to every core's ratio");
    u_sensors.send_all(200);
    wait_cycles(40);
    ps_wait_steady();

    // TRIP
    trip = $urandom_range(ps_t1 + 10, 900);
    reg_write(REG_THERM_TRIP, trip);
    reg_commit();
    ps_wait_steady();
    s = $urandom_range(0, NUM_SENSORS - 1);
    do s2 = $urandom_range(0, NUM_SENSORS - 1); while (s2 == s);
    u_sensors.send(s, trip);
    u_sensors.send(s2, trip + $urandom_range(0, 1023 - trip));
    latency = 0;
    begin
      int enable_latency;
      enable_latency = 0;
      for (int n = 1; n <= 40 && (latency == 0 || enable_latency == 0); n++) begin
        @(posedge clk);
        @(negedge clk);
        if (latency == 0 && thermtrip_n === 1'b0) latency = n;
        if (enable_latency == 0 && core_clk_en == '0) enable_latency = n;
      end
      if (latency == 0) latency = 41;
      if (enable_latency == 0) enable_latency = 41;
      tb_measure($sformatf("sensors %0d and %0d at TRIP %0d to thermtrip_n", s, s2, trip), latency, 8);
      tb_measure("tripping code to every core's enable low", enable_latency, 10);
    end
    reg_read(REG_HW_STATE, data);
    tb_check(data[0], "HW_STATE.THERMTRIP clear after a trip");
  endtask

  task automatic ps_check_value(input int s, input int code, input bit valid, input bit stale,
                                input bit low, input bit high, input string what);
    bit [31:0] data;
    reg_read(reg_sensor_value(s), data);
    tb_check(data[9:0] == code, $sformatf("%s: SENSOR_VALUE[%0d] code %0d, expected %0d", what, s,
                                          data[9:0], code));
    tb_check(data[16] == valid && data[17] == stale && data[18] == low && data[19] == high,
             $sformatf("%s: SENSOR_VALUE[%0d] flags VALID %0b STALE %0b LOW %0b HIGH %0b, expected %0b %0b %0b %0b",
                       what, s, data[16], data[17], data[18], data[19], valid, stale, low, high));
  endtask

  function automatic bit [15:0] ps_sts_reg(input bit [15:0] first, input int s);
    return first + 16'(4 * (s / 32));
  endfunction

  task automatic ps_check_sts(input bit [15:0] first, input int s, input bit expected,
                              input string what);
    bit [31:0] data;
    reg_read(ps_sts_reg(first, s), data);
    tb_check(data[s%32] == expected, $sformatf("%s: status of sensor %0d is %0b, expected %0b",
                                               what, s, data[s%32], expected));
  endtask

  task automatic sensor_range();
    int low;
    int high;
    int a;
    int b;
    int c;
    int code;
    bit [31:0] data;

    ps_setup();
    low = $urandom_range(50, 150);
    high = $urandom_range(600, 900);
    ps_sensors_start(300);
    reg_write(REG_SENSOR_RANGE, ps_pair(low, high));
    reg_write(REG_THERM_TRIP, 1000);
    reg_commit();
    ps_clear_status();

    // ABOVE RANGE
    a = $urandom_range(0, NUM_SENSORS - 1);
    do b = $urandom_range(0, NUM_SENSORS - 1); while (b == a);
    code = $urandom_range(high + 1, 1023);
    u_sensors.send(a, code);
    wait_cycles(20);
    ps_check_value(a, 1023, 1'b1, 1'b0, 1'b0, 1'b1, "above range");
    ps_check_sts(REG_HIGH_STS0, a, 1'b1, "HIGH_STS above range");
    ps_check_sts(REG_HIGH_STS0, b, 1'b0, "HIGH_STS in range");
    reg_read(REG_STATUS, data);
    tb_check(data[8], "STATUS.SENSOR_HIGH clear after a sensor went above range");
    reg_read(REG_HW_STATE, data);
    tb_check(data[1], "a clamped full-scale sensor did not make the chip hot");
    reg_read(reg_zone_max(a / PS_SPZ), data);
    tb_check(data[16] && data[9:0] == 1023, $sformatf("zone %0d max %0d valid %0b with a clamped sensor",
                                                     a / PS_SPZ, data[9:0], data[16]));
    tb_check(thermtrip_n === 1'b1, "one sensor above range tripped the chip");

    // back in range the flag clears and the sticky status stays
    u_sensors.send(a, 300);
    wait_cycles(20);
    ps_check_value(a, 300, 1'b1, 1'b0, 1'b0, 1'b0, "back in range from above");
    ps_check_sts(REG_HIGH_STS0, a, 1'b1, "HIGH_STS after return");
    reg_write(ps_sts_reg(REG_HIGH_STS0, a), 32'(1) << (a % 32));
    ps_check_sts(REG_HIGH_STS0, a, 1'b0, "HIGH_STS after a W1C write");

    // BELOW RANGE
    c = $urandom_range(0, NUM_SENSORS - 1);
    code = $urandom_range(0, low - 1);
    u_sensors.send(c, code);
    wait_cycles(20);
    ps_check_value(c, code, 1'b0, 1'b0, 1'b1, 1'b0, "below range");
    ps_check_sts(REG_LOW_STS0, c, 1'b1, "LOW_STS below range");
    reg_read(REG_STATUS, data);
    tb_check(data[7], "STATUS.SENSOR_LOW clear after a sensor went below range");
    reg_read(reg_zone_max(c / PS_SPZ), data);
    tb_check(data[16] && data[9:0] == 300, $sformatf("zone %0d max %0d valid %0b with one low sensor",
                                                    c / PS_SPZ, data[9:0], data[16]));
    u_sensors.send(c, low);
    wait_cycles(20);
    ps_check_value(c, low, 1'b1, 1'b0, 1'b0, 1'b0, "at the low limit");
    ps_check_sts(REG_LOW_STS0, c, 1'b1, "LOW_STS after return");

    // TRIMMED ACROSS THE LIMITS
    ps_trim[c] = -$urandom_range(1, 20);
    reg_write(reg_sensor_trim(c), 32'(ps_trim[c]) & 32'hFF);
    reg_commit();
    u_sensors.send(c, low - ps_trim[c] - 1);
    wait_cycles(20);
    ps_check_value(c, low - 1, 1'b0, 1'b0, 1'b1, 1'b0, "trimmed below range");
    ps_trim[c] = $urandom_range(1, 20);
    reg_write(reg_sensor_trim(c), 32'(ps_trim[c]));
    reg_commit();
    u_sensors.send(c, high - ps_trim[c] + 1);
    wait_cycles(20);
    ps_check_value(c, 1023, 1'b1, 1'b0, 1'b0, 1'b1, "trimmed above range");
    u_sensors.send(c, high - ps_trim[c]);
    wait_cycles(20);
    ps_check_value(c, high, 1'b1, 1'b0, 1'b0, 1'b0, "trimmed to the high limit");

    // TWO CLAMPED SENSORS TRIP
    u_sensors.send(a, $urandom_range(high + 1, 1023));
    wait_cycles(20);
    tb_check(thermtrip_n === 1'b1, "one clamped sensor tripped the chip");
    u_sensors.send(b, $urandom_range(high + 1, 1023));
    wait_cycles(20);
    tb_check(thermtrip_n === 1'b0, "two sensors clamped to full scale did not trip at TRIP 1000");
  endtask

  // SENSOR_RANGE_CROSSED
  // LOW is committed above HIGH, so a code between them is both low and high
  // and must read as low only. The other sensors sit below both limits.
  localparam int PS_EV_SENSOR_LOW = 8'h16;
  localparam int PS_EV_SENSOR_HIGH = 8'h17;

  task automatic ps_count_logged(input int from, input int code, input int index,
                                 output int count);
    bit [31:0] data;
    int next;
    count = 0;
    reg_read(REG_LOG_STATUS, data);
    next = data[5:0];
    for (int e = from; e != next; e = (e + 1) % 64) begin
      reg_read(reg_event_log(e) + 16'd8, data);
      if (data[7:0] == code && data[23:16] == index) count++;
    end
  endtask

  // The status bits and log entries expected are those of the flags that the
  // code raises, so a flag already set gives none.
  task automatic ps_crossed_case(input int s, input int code, input bit [31:0] expected,
                                 input bit low_rise, input bit high_rise, input string what);
    bit [31:0] data;
    int from;
    int count;

    ps_clear_status();
    reg_write(ps_sts_reg(REG_LOW_STS0, s), 32'(1) << (s % 32));
    reg_write(ps_sts_reg(REG_HIGH_STS0, s), 32'(1) << (s % 32));
    reg_read(REG_LOG_STATUS, data);
    from = data[5:0];
    u_sensors.send(s, code);
    wait_cycles(20);

    reg_read(reg_sensor_value(s), data);
    tb_check(sb.model.sensor_word(s) == expected,
             $sformatf("%s: model gives SENSOR_VALUE[%0d] 0x%08h, expected 0x%08h", what, s,
                       sb.model.sensor_word(s), expected));
    tb_check(data == sb.model.sensor_word(s),
             $sformatf("%s: SENSOR_VALUE[%0d] 0x%08h, expected 0x%08h", what, s, data,
                       sb.model.sensor_word(s)));
    ps_check_sts(REG_LOW_STS0, s, low_rise, {what, ": LOW_STS"});
    ps_check_sts(REG_HIGH_STS0, s, high_rise, {what, ": HIGH_STS"});
    reg_read(REG_STATUS, data);
    tb_check(data[STS_SENSOR_LOW] == low_rise,
             $sformatf("%s: STATUS.SENSOR_LOW %0b, expected %0b", what, data[STS_SENSOR_LOW],
                       low_rise));
    tb_check(data[STS_SENSOR_HIGH] == high_rise,
             $sformatf("%s: STATUS.SENSOR_HIGH %0b, expected %0b", what, data[STS_SENSOR_HIGH],
                       high_rise));
    ps_count_logged(from, PS_EV_SENSOR_LOW, s, count);
    tb_check(count == low_rise, $sformatf("%s: %0d sensor-low events of sensor %0d, expected %0d",
                                          what, count, s, low_rise));
    ps_count_logged(from, PS_EV_SENSOR_HIGH, s, count);
    tb_check(count == high_rise, $sformatf("%s: %0d sensor-high events of sensor %0d, expected %0d",
                                           what, count, s, high_rise));
  endtask

  task automatic sensor_range_crossed();
    int s;
    int code;

    sb_start();
    u_prochot.set_rise_cycles(0);
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, ps_pair(PS_TICK, 1));
    reg_write(REG_RESOLVE_CTRL, ps_pair(1, 1));
    ps_sb_commit();
    ps_wait_steady();
    ps_sensors_start(150);

    reg_write(REG_SENSOR_RANGE, ps_pair(300, 200));
    ps_sb_commit();
    wait_cycles(2 * PS_PERIOD + NUM_SENSORS);

    // BOTH LIMITS
    ps_crossed_case(0, 250, 32'h0004_00FA, 1'b0, 1'b0, "code 250 from below both limits");

    // ONE LIMIT
    ps_crossed_case(0, 350, 32'h0009_03FF, 1'b0, 1'b1, "code 350 above both limits");
    ps_crossed_case(0, 150, 32'h0004_0096, 1'b1, 1'b0, "code 150 below both limits");
    ps_crossed_case(0, 350, 32'h0009_03FF, 1'b0, 1'b1, "code 350 again");

    // BOTH LIMITS FROM HIGH
    ps_crossed_case(0, 250, 32'h0004_00FA, 1'b1, 1'b0, "code 250 from above both limits");

    do s = $urandom_range(0, NUM_SENSORS - 1); while (s == 0);
    code = $urandom_range(201, 299);
    ps_crossed_case(s, code, 32'h0004_0000 | 32'(code), 1'b0, 1'b0,
                    $sformatf("code %0d between the limits", code));
    sb_finish("sensor_range_crossed");
  endtask

  task automatic sensor_stale_zone();
    int ticks;
    int z;
    int keep;
    longint last;
    bit [31:0] data;

    ps_setup();
    ticks = $urandom_range(8, 40);
    ps_sensors_start(250);
    reg_write(REG_SENSOR_STALE, ticks);
    reg_commit();
    wait_cycles(2 * PS_PERIOD);
    for (int w = 0; w <= (NUM_SENSORS - 1) / 32; w++) reg_write(reg_stale_sts(w), 32'hFFFF_FFFF);
    ps_clear_status();

    // ZONE STALE WITHOUT LOSS_TRIP_EN
    z = $urandom_range(0, NUM_PLANES - 1);
    for (int s = z * PS_SPZ; s < (z + 1) * PS_SPZ; s++) u_sensors.set_periodic(s, 0);
    u_sensors.send_zone(z, 250);
    last = cycle;
    ps_wait_until(last + (ticks - 2) * PS_TICK);
    ps_check_sts(REG_STALE_STS0, z * PS_SPZ, 1'b0, "STALE_STS before STALE_TICKS");
    ps_wait_until(last + (ticks + 2) * PS_TICK + 16);
    for (int s = 0; s < NUM_SENSORS; s++)
      ps_check_sts(REG_STALE_STS0, s, s / PS_SPZ == z, "STALE_STS after one zone stopped");
    ps_check_value(z * PS_SPZ, 250, 1'b0, 1'b1, 1'b0, 1'b0, "stale sensor");
    reg_read(reg_zone_max(z), data);
    tb_check(!data[16] && data[9:0] == 0, $sformatf("stale zone %0d max %0d valid %0b", z,
                                                    data[9:0], data[16]));
    reg_read(REG_STATUS, data);
    tb_check(data[6], "STATUS.SENSOR_STALE clear after a zone went stale");
    tb_check(thermtrip_n === 1'b1, "a stale zone tripped the chip without LOSS_TRIP_EN");

    // zone back, sticky status until cleared
    u_sensors.send_zone(z, 250);
    for (int s = z * PS_SPZ; s < (z + 1) * PS_SPZ; s++) u_sensors.set_periodic(s, PS_PERIOD);
    wait_cycles(20);
    ps_check_value(z * PS_SPZ, 250, 1'b1, 1'b0, 1'b0, 1'b0, "sensor reporting again");
    ps_check_sts(REG_STALE_STS0, z * PS_SPZ, 1'b1, "STALE_STS after the zone reported again");
    reg_write(ps_sts_reg(REG_STALE_STS0, z * PS_SPZ), 32'hFFFF_FFFF);
    ps_check_sts(REG_STALE_STS0, z * PS_SPZ, 1'b0, "STALE_STS after a W1C write");

    // ZONE STALE WITH LOSS_TRIP_EN
    reg_write(REG_THERM_CTRL, 32'h3);
    reg_commit();
    wait_cycles(20);
    tb_check(thermtrip_n === 1'b1, "LOSS_TRIP_EN tripped with every sensor reporting");
    z = $urandom_range(0, NUM_PLANES - 1);
    keep = z * PS_SPZ + $urandom_range(0, PS_SPZ - 1);
    for (int s = z * PS_SPZ; s < (z + 1) * PS_SPZ; s++) if (s != keep) u_sensors.set_periodic(s, 0);
    wait_cycles((ticks + 4) * PS_TICK + PS_PERIOD);
    tb_check(thermtrip_n === 1'b1, "a zone with one reporting sensor tripped the chip");
    u_sensors.set_periodic(keep, 0);
    u_sensors.send(keep, 250);
    last = cycle;
    ps_wait_until(last + (ticks - 2) * PS_TICK);
    tb_check(thermtrip_n === 1'b1, "zone loss tripped before its last sensor went stale");
    ps_wait_until(last + (ticks + 2) * PS_TICK + 16);
    tb_check(thermtrip_n === 1'b0, "LOSS_TRIP_EN with a whole zone stale did not trip");
    wait_cycles(4);
    tb_check(core_clk_en == '0, "enables not held low after a zone-loss trip");
  endtask

  task automatic sensor_trip_two();
    int trip;
    int s1;
    int s2;
    int vf_ratio;
    bit [31:0] data;
    bit enables_low;

    ps_setup();
    trip = $urandom_range(450, 1000);
    ps_sensors_start(200);
    reg_write(REG_THERM_TRIP, trip);
    reg_commit();
    reg_read(reg_vf_point(0), data);
    vf_ratio = data[15:8];
    s1 = $urandom_range(0, NUM_SENSORS - 1);
    do s2 = $urandom_range(0, NUM_SENSORS - 1); while (s2 == s1);

    // BELOW AND SINGLE
    u_sensors.send(s1, trip - 1);
    u_sensors.send(s2, trip - 1);
    wait_cycles(40);
    tb_check(thermtrip_n === 1'b1, "two sensors one below TRIP tripped the chip");
    u_sensors.send(s1, $urandom_range(trip, 1023));
    wait_cycles(40);
    tb_check(thermtrip_n === 1'b1, "one sensor at TRIP tripped the chip");

    // TRIP_EN CLEAR
    reg_write(REG_THERM_CTRL, 32'h0);
    reg_commit();
    u_sensors.send(s2, trip);
    wait_cycles(60);
    tb_check(thermtrip_n === 1'b1, "two sensors at TRIP tripped the chip with TRIP_EN clear");

    // TRIP_EN SET
    reg_write(REG_THERM_CTRL, 32'h1);
    reg_commit();
    wait_cycles(20);
    tb_check(thermtrip_n === 1'b0, "two sensors at TRIP with TRIP_EN did not trip");

    // HELD UNTIL RESET
    u_sensors.send_all(100);
    enables_low = 1'b1;
    for (int n = 0; n < 400; n++) begin
      @(negedge clk);
      if (core_clk_en != '0) enables_low = 1'b0;
    end
    tb_check(thermtrip_n === 1'b0, "thermtrip_n released after the sensors cooled");
    tb_check(enables_low, "an enable rose while THERMTRIP was latched");
    for (int c = 0; c < NUM_CORES; c++)
      tb_check(ps_ratio(c) == vf_ratio, $sformatf("core %0d ratio %0d under THERMTRIP, expected %0d",
                                                  c, ps_ratio(c), vf_ratio));
    reg_read(REG_HW_STATE, data);
    tb_check(data[0], "HW_STATE.THERMTRIP clear while latched");
    reg_read(REG_STATUS, data);
    tb_check(data[5], "STATUS.THERMTRIP clear after a trip");

    do_reset(4);
    @(posedge clk);
    @(negedge clk);
    tb_check(thermtrip_n === 1'b1, "thermtrip_n low after reset");
    ps_setup();
    tb_check(thermtrip_n === 1'b1, "thermtrip_n low after reset and setup");
  endtask

  task automatic sensor_hysteresis();
    int ratio;
    int z;
    int s;
    int s_other;

    ps_setup();
    ratio = $urandom_range(1, ps_min_base() - 1);
    ps_t0 = $urandom_range(300, 450);
    ps_h0 = $urandom_range(1, 30);
    ps_t1 = ps_t0 + $urandom_range(20, 100);
    ps_h1 = $urandom_range(1, 30);
    ps_sensors_start(100);
    reg_write(REG_THERM_TRIP, 1023);
    ps_sensor_config(ratio);
    reg_commit();
    ps_wait_steady();
    ps_reference_reset();
    tb_info($sformatf("hysteresis: T0 %0d H0 %0d T1 %0d H1 %0d cap %0d", ps_t0, ps_h0, ps_t1,
                      ps_h1, ratio));

    z = $urandom_range(0, NUM_PLANES - 1);
    s = z * PS_SPZ + $urandom_range(0, PS_SPZ - 1);
    do s_other = z * PS_SPZ + $urandom_range(0, PS_SPZ - 1); while (s_other == s);

    // ZONE WARM
    ps_send_step(s, ps_t0 - 1, ratio, "below T0");
    ps_send_step(s, ps_t0, ratio, "at T0");
    ps_send_step(s, ps_t0 - ps_h0, ratio, "at T0 - H0");
    ps_send_step(s, ps_t0 - ps_h0 - 1, ratio, "below T0 - H0");
    ps_send_step(s, ps_t0 + 5, ratio, "warm again");
    ps_send_step(s_other, ps_t0 + 2, ratio, "second sensor warm");
    ps_send_step(s, 100, ratio, "one of two sensors cool");
    ps_send_step(s_other, ps_t0 - ps_h0 - 1, ratio, "both below T0 - H0");

    // CHIP HOT
    ps_send_step(s, ps_t1 - 1, ratio, "below T1");
    ps_send_step(s, ps_t1, ratio, "at T1");
    ps_send_step(s, ps_t1 - ps_h1, ratio, "at T1 - H1");
    ps_send_step(s, ps_t1 - ps_h1 - 1, ratio, "below T1 - H1");
    ps_send_step(s, ps_t1 + 3, ratio, "hot again");
    ps_send_step(s, 100, ratio, "cool");

    // SATURATED FLOOR
    ps_t0 = $urandom_range(1, 20);
    ps_h0 = ps_t0 + $urandom_range(0, 10);
    reg_write(REG_THERM_T0, ps_pair(ps_t0, ps_h0));
    u_sensors.send_all(0);
    reg_commit();
    wait_cycles(40);
    ps_reference_reset();
    ps_send_step(s, ps_t0, ratio, "at a low T0");
    ps_send_step(s, 0, ratio, "code 0 with H0 at or above T0");
  endtask

  // RC RANDOM
  // Codes captured as the block sees them: on each toggle change at the ports.
  bit ps_track_on = 1'b0;
  logic [NUM_SENSORS-1:0] ps_toggle_prev;

  always @(posedge clk) begin
    if (ps_track_on) begin
      int codes[NUM_SENSORS];
      bit valid[NUM_SENSORS];
      bit changed;
      changed = 1'b0;
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (sensor_toggle[s] != ps_toggle_prev[s]) changed = 1'b1;
      end
      if (changed) begin
        for (int s = 0; s < NUM_SENSORS; s++) begin
          codes[s] = ps_trimmed(int'(sensor_code[s*10+:10]), ps_trim[s]);
          valid[s] = 1'b1;
        end
        ps_reference_step(codes, valid);
      end
    end
    ps_toggle_prev <= sensor_toggle;
  end

  task automatic sensor_rc_random();
    int ratio;
    int chip_max;
    bit [31:0] data;

    ps_setup();
    ratio = $urandom_range(1, ps_min_base() - 1);
    ps_t0 = $urandom_range(330, 400);
    ps_h0 = $urandom_range(2, 16);
    ps_t1 = ps_t0 + $urandom_range(10, 40);
    ps_h1 = $urandom_range(2, 16);
    for (int s = 0; s < NUM_SENSORS; s++) begin
      ps_trim[s] = $urandom_range(0, 40) - 20;
      reg_write(reg_sensor_trim(s), 32'(ps_trim[s]) & 32'hFF);
    end
    reg_write(REG_THERM_CTRL, 32'h0);
    ps_sensor_config(ratio);
    reg_commit();
    ps_reference_reset();
    ps_track_on = 1'b1;

    for (int z = 0; z < NUM_PLANES; z++) begin
      u_sensors.rc_set_params(z, 0.5, 1500.0);
      u_sensors.rc_set_temp(z, 40.0 + $urandom_range(0, 40));
    end
    u_sensors.rc_set_period(PS_PERIOD);
    u_sensors.rc_enable(1'b1);

    for (int step = 0; step < 12; step++) begin
      for (int z = 0; z < NUM_PLANES; z++) u_sensors.rc_set_power(z, real'($urandom_range(0, 150)));
      wait_cycles(3000);

      // freeze and compare once every sensor has resent its last code
      u_sensors.rc_enable(1'b0);
      wait_cycles(2 * PS_PERIOD + 20);
      chip_max = 0;
      for (int z = 0; z < NUM_PLANES; z++) begin
        int zone_max;
        zone_max = 0;
        for (int s = z * PS_SPZ; s < (z + 1) * PS_SPZ; s++) begin
          int code;
          code = ps_trimmed(u_sensors.code_of(s), ps_trim[s]);
          if (code > zone_max) zone_max = code;
        end
        if (zone_max > chip_max) chip_max = zone_max;
        reg_read(reg_zone_max(z), data);
        tb_check(data[16] && data[9:0] == zone_max,
                 $sformatf("step %0d: ZONE_MAX[%0d] %0d valid %0b, expected %0d", step, z,
                           data[9:0], data[16], zone_max));
      end
      reg_read(REG_CHIP_MAX, data);
      tb_check(data[16] && data[9:0] == chip_max,
               $sformatf("step %0d: CHIP_MAX %0d valid %0b, expected %0d", step, data[9:0],
                         data[16], chip_max));
      ps_check_thermal(ratio, $sformatf("step %0d (chip max %0d)", step, chip_max));
      u_sensors.rc_enable(1'b1);
    end
    ps_track_on = 1'b0;
  endtask

  // DISPATCH
  // NEVER-SAMPLED SENSORS AFTER RESET
  // The stale count of a sensor starts at reset, so with the reset limit of
  // 1000 ticks no sensor may be stale shortly after reset, and every sensor
  // is once the count has run out with a shorter tick.
  task automatic sensor_stale_boot();
    bit [31:0] data;

    wait_cycles(200);
    for (int w = 0; w <= (NUM_SENSORS - 1) / 32; w++) begin
      reg_read(reg_stale_sts(w), data);
      tb_check(data == 32'h0, $sformatf("STALE_STS%0d 0x%08h shortly after reset", w, data));
    end
    reg_read(REG_STATUS, data);
    tb_check(!data[6], "STATUS.SENSOR_STALE set shortly after reset");
    for (int s = 0; s < NUM_SENSORS; s++) begin
      reg_read(reg_sensor_value(s), data);
      tb_check(!data[16] && !data[17], $sformatf(
               "sensor %0d never sampled reads valid %0b stale %0b", s, data[16], data[17]));
    end

    // 1000 ticks of 4 cycles
    reg_write(REG_TIMEBASE, (32'd1 << 16) | 32'd4);
    reg_commit();
    wait_cycles(4 * 1000 + 64);
    for (int s = 0; s < NUM_SENSORS; s++) begin
      reg_read(reg_sensor_value(s), data);
      tb_check(!data[16] && data[17], $sformatf(
               "sensor %0d never sampled after 1000 ticks reads valid %0b stale %0b", s, data[16],
               data[17]));
    end
    reg_read(REG_STATUS, data);
    tb_check(data[6], "STATUS.SENSOR_STALE clear after every sensor went stale");
  endtask

  // COMMIT LATENCIES
  // Exact latencies of a commit in the interface specification (Latency
  // bounds), counted with the loading edge as edge 1.
  localparam int PS_COMMIT_MODE_RATIO = 5;
  localparam int PS_COMMIT_MODE_ENABLE = 6;
  localparam int PS_COMMIT_DRIVE = 2;
  localparam int PS_COMMIT_THRESHOLD_RATIO = 6;
  localparam int PS_COMMIT_THRESHOLD_PIN = 4;
  localparam int PS_COMMIT_TRIP_ENABLE = 7;
  localparam int PS_RING = 512;

  // Port history sampled between edges. Like the watch of ps_off_pulses, it
  // runs as a branch started by the test, not as an always block.
  bit ps_ring_on = 1'b0;
  logic [NUM_CORES*8-1:0] ps_ring_ratio[PS_RING];
  logic [NUM_CORES-1:0] ps_ring_en[PS_RING];
  logic ps_ring_oe[PS_RING];
  logic ps_ring_trip_n[PS_RING];

  task automatic ps_ring_start();
    if (ps_ring_on) return;
    ps_ring_on = 1'b1;
    fork
      forever begin
        @(negedge clk);
        ps_ring_ratio[cycle%PS_RING] = m_clk_ratio;
        ps_ring_en[cycle%PS_RING] = core_clk_en;
        ps_ring_oe[cycle%PS_RING] = prochot_n_oe;
        ps_ring_trip_n[cycle%PS_RING] = thermtrip_n;
      end
    join_none
  endtask

  // What a sample must show: every core of mask at ratio (or at its steady
  // ratio when ratio is negative) and with enable, and the pads at oe and
  // thermtrip_n. A negative enable, oe or trip leaves that output out.
  function automatic bit ps_sample_shows(input longint unsigned k, input bit [NUM_CORES-1:0] mask,
                                         input int ratio, input int enable, input int oe, input int trip_n);
    int i;
    i = int'(k % PS_RING);
    if (oe >= 0 && ps_ring_oe[i] !== oe[0]) return 1'b0;
    if (trip_n >= 0 && ps_ring_trip_n[i] !== trip_n[0]) return 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!mask[c]) continue;
      if (ratio != -2 && int'(ps_ring_ratio[i][c*8+:8]) != ((ratio < 0) ? ps_base_ratio[c] : ratio)) return 1'b0;
      if (enable >= 0 && ps_ring_en[i][c] !== enable[0]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Latency from the loading edge at which the outputs took what is asked
  // and kept it to the last sample, or -1 when the last sample does not show
  // it. A latency of 1 or less means the outputs showed it before the load.
  function automatic int ps_commit_latency(input longint unsigned load, input bit [NUM_CORES-1:0] mask,
                                           input int ratio, input int enable, input int oe, input int trip_n);
    longint unsigned last;
    last = cycle - 1;
    if (last - load + 2 >= PS_RING) begin
      tb_fail($sformatf("port history holds %0d cycles, not the %0d asked for", PS_RING, last - load + 2));
      return -1;
    end
    if (!ps_sample_shows(last, mask, ratio, enable, oe, trip_n)) return -1;
    for (longint unsigned k = last; k >= load; k--)
      if (!ps_sample_shows(k - 1, mask, ratio, enable, oe, trip_n)) return int'(k - load + 1);
    return 0;
  endfunction

  task automatic ps_expect_latency(input longint unsigned load, input bit [NUM_CORES-1:0] mask,
                                   input int ratio, input int enable, input int oe, input int trip_n,
                                   input int expected, input string what);
    int latency;
    latency = ps_commit_latency(load, mask, ratio, enable, oe, trip_n);
    tb_measure(what, latency, expected);
    tb_check(latency == expected, $sformatf("%s: latency %0d, specified %0d", what, latency, expected));
  endtask

  // Cores outside mask keep their steady ratio and full enable from the load on.
  task automatic ps_expect_untouched(input longint unsigned load, input bit [NUM_CORES-1:0] mask,
                                     input string what);
    tb_check(ps_commit_latency(load, ~mask, -1, 1, -1, -1) == 0,
             $sformatf("%s: a core outside the scope moved", what));
  endtask

  function automatic bit ps_at_base();
    for (int c = 0; c < NUM_CORES; c++) if (ps_ratio(c) != ps_base_ratio[c] || core_clk_en[c] !== 1'b1) return 1'b0;
    return 1'b1;
  endfunction

  // Commit whose loading edge is returned, with COMMIT_DONE cleared for the
  // scoreboard, and the port history filled to 20 edges after the load.
  task automatic ps_watched_commit(output longint load);
    ps_timed_commit(load);
    reg_write(REG_STATUS, 32'h1);
    ps_wait_until(load + 20);
  endtask

  function automatic bit [31:0] ps_pin_word(input bit in_en, input bit out_en, input bit force_on,
                                            input bit [7:0] vrhot_en);
    bit [31:0] value;
    value = ps_pin_ctrl(in_en, out_en, force_on);
    for (int z = 0; z < NUM_PLANES; z++) value[8+z] = vrhot_en[z];
    return value;
  endfunction

  task automatic ps_commit_setup();
    sb_start();
    ps_ring_start();
    u_prochot.set_rise_cycles(0);
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, ps_pair(PS_TICK, 1));
    reg_write(REG_RESOLVE_CTRL, ps_pair(1, 1));
    reg_write(REG_PROCHOT_FILTER, ps_pair(1, 1));
    reg_write(REG_VRHOT_FILTER, ps_pair(1, 1));
    reg_write(REG_PIN_CTRL, ps_pin_word(1'b0, 1'b0, 1'b0, 8'h00));
    ps_sb_commit();
    ps_wait_steady();
    tb_check(ps_min_base() > 1, $sformatf("steady ratio %0d leaves no room for a cap", ps_min_base()));
  endtask

  // PIN_CTRL_COMMIT
  // The PROCHOT_N line and one plane's VRHOT_N are asserted while the input
  // or VRHOT_EN is off, and a commit turns it on. The drive follows
  // PROCHOT_OUT_EN and PROCHOT_FORCE.
  task automatic pin_ctrl_commit();
    longint load;
    ps_commit_setup();

    for (int round = 0; round < 3; round++) begin
      int ratio, z;
      bit bidir;
      ratio = $urandom_range(1, ps_min_base() - 1);
      z = $urandom_range(0, NUM_PLANES - 1);
      bidir = round[0];
      reg_write(REG_CAP_PROCHOT, ps_cap(ratio, 0));
      reg_write(REG_CAP_VRHOT, ps_cap(ratio, 0));
      ps_sb_commit();
      tb_info($sformatf("round %0d: cap ratio %0d, plane %0d, %s", round, ratio, z,
                        bidir ? "bidirectional" : "input-only"));

      // input mode with the line already low
      @(posedge clk);
      u_prochot.other_drive(1'b1);
      wait_cycles(20);
      tb_check(ps_at_base(), "line capped the cores with the input off");
      reg_write(REG_PIN_CTRL, ps_pin_word(1'b1, bidir, 1'b0, 8'h00));
      ps_watched_commit(load);
      ps_expect_latency(load, '1, ratio, -1, -1, -1, PS_COMMIT_MODE_RATIO, "input mode commit to every core's ratio");
      ps_expect_latency(load, '1, -2, 0, -1, -1, PS_COMMIT_MODE_ENABLE, "input mode commit to every core's enable");
      reg_write(REG_PIN_CTRL, ps_pin_word(1'b0, 1'b0, 1'b0, 8'h00));
      ps_watched_commit(load);
      ps_expect_latency(load, '1, -1, -1, -1, -1, PS_COMMIT_MODE_RATIO, "off mode commit to every core's ratio");
      @(posedge clk);
      u_prochot.other_drive(1'b0);
      ps_wait_steady(500);

      // drive request in output-only mode, no caps
      reg_write(REG_PIN_CTRL, ps_pin_word(1'b0, 1'b1, 1'b1, 8'h00));
      ps_watched_commit(load);
      ps_expect_latency(load, '0, -2, -1, 1, -1, PS_COMMIT_DRIVE, "PROCHOT_FORCE commit to prochot_n_oe high");
      ps_expect_untouched(load, '0, "drive in output-only mode");
      reg_write(REG_PIN_CTRL, ps_pin_word(1'b0, 1'b1, 1'b0, 8'h00));
      ps_watched_commit(load);
      ps_expect_latency(load, '0, -2, -1, 0, -1, PS_COMMIT_DRIVE, "PROCHOT_FORCE clear to prochot_n_oe low");

      // bidirectional with force: the own drive asserts the external state
      reg_write(REG_PIN_CTRL, ps_pin_word(1'b1, 1'b1, 1'b1, 8'h00));
      ps_watched_commit(load);
      ps_expect_latency(load, '0, -2, -1, 1, -1, PS_COMMIT_DRIVE, "bidirectional force commit to prochot_n_oe");
      ps_expect_latency(load, '1, -2, 0, -1, -1, PS_COMMIT_MODE_ENABLE,
                        "bidirectional force commit to every core's enable");
      ps_expect_latency(load, '1, ratio, -1, -1, -1, PS_COMMIT_MODE_RATIO,
                        "bidirectional force commit to every core's ratio");
      reg_write(REG_PIN_CTRL, ps_pin_word(1'b0, 1'b0, 1'b0, 8'h00));
      ps_watched_commit(load);
      ps_expect_latency(load, '0, -2, -1, 0, -1, PS_COMMIT_DRIVE, "off mode commit to prochot_n_oe low");
      ps_wait_steady(500);

      // VRHOT_EN of one plane with its VRHOT_N already low
      @(posedge clk);
      u_vr.set_vrhot(z, 1'b1);
      wait_cycles(20);
      tb_check(ps_at_base(), "VRHOT_N capped the cores with VRHOT_EN clear");
      reg_write(REG_PIN_CTRL, ps_pin_word(1'b0, 1'b0, 1'b0, 8'h01 << z));
      ps_watched_commit(load);
      ps_expect_latency(load, ps_plane_mask(z), ratio, -1, -1, -1, PS_COMMIT_MODE_RATIO,
                        "VRHOT_EN commit to the plane's ratio");
      ps_expect_latency(load, ps_plane_mask(z), -2, 0, -1, -1, PS_COMMIT_MODE_ENABLE,
                        "VRHOT_EN commit to the plane's enable");
      ps_expect_untouched(load, ps_plane_mask(z), "VRHOT_EN of one plane");
      reg_write(REG_PIN_CTRL, ps_pin_word(1'b0, 1'b0, 1'b0, 8'h00));
      ps_watched_commit(load);
      ps_expect_latency(load, ps_plane_mask(z), -1, -1, -1, -1, PS_COMMIT_MODE_RATIO,
                        "VRHOT_EN clear to the plane's ratio");
      @(posedge clk);
      u_vr.set_vrhot(z, 1'b0);
      ps_wait_steady(500);
    end
    sb_finish("pin_ctrl_commit");
  endtask

  // SENSOR_THRESHOLD_COMMIT
  // Every sensor holds a fixed code, one sensor of a zone a higher one, and
  // commits move the thresholds across the held values.
  task automatic sensor_threshold_commit();
    int ratio, z, s, s2, code;
    bit [NUM_CORES-1:0] zone;
    longint load;
    ps_commit_setup();
    ratio = $urandom_range(1, ps_min_base() - 1);
    reg_write(REG_CAP_THERMAL, ps_cap(ratio, 32));
    reg_write(REG_PIN_CTRL, ps_pin_word(1'b0, 1'b1, 1'b0, 8'h00));
    reg_write(REG_THERM_T0, ps_pair(700, 8));
    reg_write(REG_THERM_T1, ps_pair(800, 8));
    reg_write(REG_THERM_TRIP, 1000);
    ps_sb_commit();
    ps_sensors_start(300);
    z = $urandom_range(0, NUM_PLANES - 1);
    s = z * PS_SPZ + $urandom_range(0, PS_SPZ - 1);
    do s2 = $urandom_range(0, NUM_SENSORS - 1); while (s2 == s);
    code = $urandom_range(400, 600);
    zone = ps_plane_mask(z);
    u_sensors.send(s, code);
    wait_cycles(2 * PS_PERIOD);
    ps_wait_steady(500);
    tb_info($sformatf("sensor %0d of zone %0d at %0d, cap ratio %0d", s, z, code, ratio));

    // zone warm set by T0, held by H0, ended by a narrower H0
    reg_write(REG_THERM_T0, ps_pair(code - $urandom_range(0, 20), 30));
    ps_watched_commit(load);
    ps_expect_latency(load, zone, ratio, -1, -1, -1, PS_COMMIT_THRESHOLD_RATIO, "T0 commit to the zone's ratio");
    ps_expect_untouched(load, zone, "T0 commit");
    reg_write(REG_THERM_T0, ps_pair(code + 10, 30));
    ps_watched_commit(load);
    tb_check(ps_commit_latency(load, zone, ratio, -1, -1, -1) == 0, "zone warm ended inside H0");
    reg_write(REG_THERM_T0, ps_pair(code + 10, 9));
    ps_watched_commit(load);
    ps_expect_latency(load, zone, -1, -1, -1, -1, PS_COMMIT_THRESHOLD_RATIO, "H0 commit to the zone's release");
    ps_expect_untouched(load, zone, "H0 commit");

    // chip hot set by T1 and ended by H1
    reg_write(REG_THERM_T1, ps_pair(code, 5));
    ps_watched_commit(load);
    ps_expect_latency(load, '0, -2, -1, 1, -1, PS_COMMIT_THRESHOLD_PIN, "T1 commit to prochot_n_oe high");
    ps_expect_latency(load, '1, ratio, -1, -1, -1, PS_COMMIT_THRESHOLD_RATIO, "T1 commit to every core's ratio");
    reg_write(REG_THERM_T1, ps_pair(code + 5, 5));
    ps_watched_commit(load);
    tb_check(ps_commit_latency(load, '0, -2, -1, 1, -1) == 0, "chip hot ended inside H1");
    reg_write(REG_THERM_T1, ps_pair(code + 5, 4));
    ps_watched_commit(load);
    ps_expect_latency(load, '0, -2, -1, 0, -1, PS_COMMIT_THRESHOLD_PIN, "H1 commit to prochot_n_oe low");
    ps_expect_latency(load, '1, -1, -1, -1, -1, PS_COMMIT_THRESHOLD_RATIO, "H1 commit to every core's release");

    // trip by two sensors at a lowered TRIP
    u_sensors.send(s2, code);
    wait_cycles(2 * PS_PERIOD);
    tb_check(thermtrip_n === 1'b1, "trip before the TRIP commit");
    reg_write(REG_THERM_TRIP, code - $urandom_range(0, 20));
    ps_watched_commit(load);
    ps_expect_latency(load, '0, -2, -1, -1, 0, PS_COMMIT_THRESHOLD_PIN, "TRIP commit to thermtrip_n");
    ps_expect_latency(load, '1, -2, 0, -1, -1, PS_COMMIT_TRIP_ENABLE, "TRIP commit to every core's enable low");
    sb_finish("sensor_threshold_commit");
  endtask

  task automatic dispatch_pin_sensor(input string name, output bit found);
    found = 1'b1;
    case (name)
      "pin_prochot_latency": pin_prochot_latency();
      "pin_vrhot_latency": pin_vrhot_latency();
      "pin_filter_pulses": pin_filter_pulses();
      "pin_blanking": pin_blanking();
      "pin_prochot_off": pin_prochot_off();
      "pin_width_commit": pin_width_commit();
      "sensor_drive_latency": sensor_drive_latency();
      "sensor_range": sensor_range();
      "sensor_range_crossed": sensor_range_crossed();
      "sensor_stale_zone": sensor_stale_zone();
      "sensor_stale_boot": sensor_stale_boot();
      "sensor_trip_two": sensor_trip_two();
      "sensor_hysteresis": sensor_hysteresis();
      "sensor_rc_random": sensor_rc_random();
      "pin_ctrl_commit": pin_ctrl_commit();
      "sensor_threshold_commit": sensor_threshold_commit();
      default: found = 1'b0;
    endcase
  endtask
