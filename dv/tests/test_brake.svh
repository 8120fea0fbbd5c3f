  // POWER BRAKE TESTS

  localparam int BRK_CPP = NUM_CORES / NUM_PLANES;
  localparam int BRK_TICK = 16;
  localparam int BRK_TOP = 16 + 15 * 15;  // ratio of point 15
  localparam int BRK_SETTLE_LIMIT = 400_000;

  // FIELD PACKING
  function automatic bit [31:0] brk_cap(input int ratio, input int duty);
    return {18'd0, 6'(duty), 8'(ratio)};
  endfunction

  function automatic bit [31:0] brk_ramp(input int period, input int step, input int duty_step);
    return {2'd0, 6'(duty_step), 8'(step), 6'd0, 10'(period)};
  endfunction

  function automatic bit [31:0] brk_filter(input int assert_width, input int deassert_width);
    return {16'(deassert_width), 16'(assert_width)};
  endfunction

  function automatic int brk_min(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int brk_max(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // Steps that a ramp from the caps (ratio, duty) takes to 255 and 32.
  function automatic int brk_steps_needed(input int ratio, input int duty, input int step,
                                          input int duty_step);
    int ratio_steps, duty_steps;
    step = brk_max(step, 1);
    duty_step = brk_max(duty_step, 1);
    ratio_steps = (255 - ratio + step - 1) / step;
    duty_steps = (32 - brk_min(duty, 32) + duty_step - 1) / duty_step;
    return brk_max(ratio_steps, duty_steps);
  endfunction

  // RECORDER
  // Samples the model after each of its steps, at the falling edge, and
  // keeps the cycle of every step, ramp end, assertion and release.
  bit brk_recording = 1'b0;
  longint unsigned brk_step_at[$];
  int brk_step_ratio[$];
  int brk_step_duty[$];
  longint unsigned brk_end_at[$];
  longint unsigned brk_assert_at[$];
  longint unsigned brk_release_at[$];
  longint unsigned brk_last_seen = 0;
  longint unsigned brk_force_at[$];  // first cycle of every stretch in force
  bit brk_was_in_force = 1'b0;
  longint unsigned brk_commit_at[$];
  int unsigned brk_commits_seen = 0;

  always @(negedge clk) begin
    if (brk_recording && sb.model.synced && sb.model.now != brk_last_seen) begin
      int happened;
      brk_last_seen = sb.model.now;
      happened = sb.model.brake_happened;
      if (happened & 8) begin
        brk_step_at.push_back(sb.model.now);
        brk_step_ratio.push_back(sb.model.present_ratio);
        brk_step_duty.push_back(sb.model.present_duty);
      end
      if (happened & 4) brk_end_at.push_back(sb.model.now);
      if (happened & 1) brk_assert_at.push_back(sb.model.now);
      if (happened & 2) brk_release_at.push_back(sb.model.now);
      if (sb.model.brake_in_force && !brk_was_in_force) brk_force_at.push_back(sb.model.now);
      brk_was_in_force = sb.model.brake_in_force;
      if (sb.model.commits > brk_commits_seen) brk_commit_at.push_back(sb.model.now);
      brk_commits_seen = sb.model.commits;
    end
  end

  function automatic void brk_clear_record();
    brk_step_at.delete();
    brk_step_ratio.delete();
    brk_step_duty.delete();
    brk_end_at.delete();
    brk_assert_at.delete();
    brk_release_at.delete();
    brk_force_at.delete();
    brk_commit_at.delete();
  endfunction

  // SETUP
  task automatic brk_commit();
    reg_commit();
    reg_write(REG_STATUS, 32'h1);
  endtask

  task automatic brk_vf_table();
    for (int i = 0; i < 16; i++) reg_write(reg_vf_point(i), {16'd0, 8'(16 + 15 * i), 8'(8'h40 + 8 * i)});
  endtask

  function automatic bit brk_ratios_are(input int ratio);
    for (int c = 0; c < NUM_CORES; c++)
      if (m_clk_ratio[c*8+:8] !== 8'(ratio)) return 1'b0;
    return 1'b1;
  endfunction

  // Waits until the brake is idle and every core runs at the ratio with its
  // clock enabled for 64 cycles in a row.
  task automatic brk_wait_idle(input int ratio, input int limit, input string why);
    int quiet;
    int waited;
    quiet = 0;
    waited = 0;
    while (quiet < 64 && waited <= limit) begin
      @(negedge clk);
      waited++;
      if (!sb.model.brake_busy && brk_ratios_are(ratio) && core_clk_en === '1) quiet++;
      else quiet = 0;
    end
    tb_check(quiet >= 64, $sformatf("%s: cores not idle at ratio %0d after %0d cycles", why, ratio,
                                    limit));
  endtask

  task automatic brk_wait_ratio(input int ratio, input int limit, input string why);
    int waited;
    waited = 0;
    while (!brk_ratios_are(ratio) && waited <= limit) begin
      @(negedge clk);
      waited++;
    end
    tb_check(waited <= limit, $sformatf("%s: cores not at ratio %0d after %0d cycles", why, ratio,
                                        limit));
  endtask

  // The model lags the ports by two cycles, so it is read a few cycles later.
  task automatic brk_model_catch_up();
    wait_cycles(4);
  endtask

  // Holds for n cycles and checks that no core moved off the ratio or lost
  // its clock.
  task automatic brk_hold_still(input int ratio, input int n, input string why);
    bit held;
    held = 1'b1;
    repeat (n) begin
      @(negedge clk);
      if (!brk_ratios_are(ratio) || core_clk_en !== '1) held = 1'b0;
    end
    tb_check(held, $sformatf("%s: a core left ratio %0d or full duty", why, ratio));
  endtask

  task automatic brk_hold_ratio(input int ratio, input int n, input string why);
    bit held;
    held = 1'b1;
    repeat (n) begin
      @(negedge clk);
      if (!brk_ratios_are(ratio)) held = 1'b0;
    end
    tb_check(held, $sformatf("%s: a core left ratio %0d", why, ratio));
  endtask

  task automatic brk_begin(input int tick_cycles = BRK_TICK, input int dwell = 425);
    sb_start();
    brk_clear_record();
    brk_recording = 1'b1;
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, {16'd1, 16'(tick_cycles)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'(dwell)});
    brk_vf_table();
    reg_write(REG_BRAKE_RAMP, brk_ramp(1, 32, 4));
    brk_commit();
    brk_wait_idle(BRK_TOP, 20000, "boot to the top point");
  endtask

  function automatic string brk_state_text();
    return $sformatf("P %0d Q %0d in force %0b ramp %0b count %0d", sb.model.present_ratio,
                     sb.model.present_duty, sb.model.brake_in_force, sb.model.brake_ramp,
                     sb.model.ramp_count);
  endfunction

  // HW_STATE bits 5 and 6 against the model, read where neither moves.
  task automatic brk_check_hw_state(input bit brake, input bit ramp, input string why);
    bit [31:0] data;
    reg_read(REG_HW_STATE, data);
    tb_check(data[HW_BRAKE] == brake && data[HW_BRAKE_RAMP] == ramp,
             $sformatf("%s: HW_STATE.BRAKE %0b BRAKE_RAMP %0b, expected %0b %0b", why,
                       data[HW_BRAKE], data[HW_BRAKE_RAMP], brake, ramp));
  endtask

  task automatic brk_check_status(input bit expected, input string why);
    bit [31:0] data;
    reg_read(REG_STATUS, data);
    tb_check(data[STS_BRAKE] == expected,
             $sformatf("%s: STATUS.BRAKE %0b, expected %0b", why, data[STS_BRAKE], expected));
  endtask

  task automatic brk_clear_status();
    reg_write(REG_STATUS, 32'h1 << STS_BRAKE);
  endtask

  // Releases the line and waits for the ramp to end, then checks that the
  // model took exactly the steps that the caps need.
  task automatic brk_release_and_ramp(input int limit, input string why, input int expect_steps = -1);
    int steps_before;
    brk_model_catch_up();
    steps_before = sb.model.ramp_steps;
    u_pwrbrk.hold_high();
    brk_wait_idle(BRK_TOP, limit, why);
    if (expect_steps >= 0)
      tb_check(sb.model.ramp_steps - steps_before == expect_steps,
               $sformatf("%s: ramp took %0d steps, %0d expected", why,
                         sb.model.ramp_steps - steps_before, expect_steps));
  endtask

  // BRAKE_LATENCY
  // Each case lowers every core from the top point to BRAKE_CAP, so the
  // expected ratio and duty are the programmed caps.
  localparam int LAT_ALONE = 0;
  localparam int LAT_WRITE = 1;
  localparam int LAT_COMMIT = 2;
  localparam int LAT_RAISE = 3;
  localparam int LAT_LOWERING = 4;
  localparam int LAT_ALLOC = 5;
  localparam int LAT_EN_CLEAR = 6;
  localparam int LAT_NO_CAP = 7;

  function automatic string lat_name(input int kind);
    case (kind)
      LAT_ALONE: return "alone";
      LAT_WRITE: return "register write";
      LAT_COMMIT: return "commit";
      LAT_RAISE: return "DVFS raise";
      LAT_LOWERING: return "DVFS lowering";
      LAT_ALLOC: return "allocator run";
      LAT_EN_CLEAR: return "EN clear";
      default: return "caps 255 and 32";
    endcase
  endfunction

  task automatic brk_wait_request(input int limit, output bit seen);
    int waited;
    waited = 0;
    while (m_vr_req === '0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    seen = m_vr_req !== '0;
  endtask

  task automatic brk_latency_case(input int width, input int kind);
    string label;
    bit seen;
    int asserts_before;
    label = $sformatf("brake %s W=%0d", lat_name(kind), width);

    // CONDITION AROUND THE FALL
    case (kind)
      LAT_EN_CLEAR: begin
        reg_write(REG_BRAKE_CTRL, 32'h0);
        brk_commit();
      end
      LAT_NO_CAP: begin
        reg_write(REG_BRAKE_CAP, brk_cap(255, 32));
        brk_commit();
      end
      LAT_RAISE: begin
        // Lower every plane to point 0, then raise with a slow regulator.
        for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), brk_cap(16, 32));
        reg_write(REG_DVFS_HOLD, 32'd2);
        reg_write(REG_DVFS_TIMEOUT, 32'd1000);
        brk_commit();
        brk_wait_ratio(16, 4000, label);
        wait_cycles(2000);
        u_vr.set_slew(20);
        for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), brk_cap(255, 32));
        reg_write(REG_DVFS_HOLD, 32'd10);
        brk_commit();
        brk_wait_request(4000, seen);
        tb_check(seen, $sformatf("%s: no raise request", label));
        wait_cycles(100);
      end
      LAT_LOWERING: begin
        u_vr.set_slew(20);
        for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), brk_cap(16, 32));
        reg_write(REG_DVFS_HOLD, 32'd2);
        reg_write(REG_DVFS_TIMEOUT, 32'd1000);
        brk_commit();
        brk_wait_request(4000, seen);
        tb_check(seen, $sformatf("%s: no lowering request", label));
        wait_cycles(100);
      end
      LAT_ALLOC: begin
        reg_write(REG_PWR_CTRL, 32'h0100_0804);
        brk_commit();
        wait_cycles(50);
      end
      default: ;
    endcase
    tb_info($sformatf("%s: line falls at cycle %0d, %s", label, cycle, brk_state_text()));
    brk_model_catch_up();
    asserts_before = sb.model.brake_asserts;

    // FALL
    // A commit is requested first and the line falls three cycles before its
    // boundary, so the commit lands inside the filter window.
    if (kind == LAT_COMMIT) begin
      reg_write(REG_COMMIT, 32'h1);
      @(negedge clk);
      while (cycle + 3 != sb.model.now + sb.model.tick_cycles - sb.model.tick_count) @(negedge clk);
    end
    u_pwrbrk.hold_low();
    if (kind == LAT_EN_CLEAR || kind == LAT_NO_CAP) begin
      brk_hold_still(BRK_TOP, width + 40, label);
      tb_check(sb.model.brake_asserts == asserts_before + 1,
               $sformatf("%s: the filtered state did not assert", label));
      brk_check_hw_state(1'b1, 1'b0, label);
    end else begin
      fork
        ps_observe(width + 8 + PS_TAIL, '1, 8, 16, width + 8, label);
        if (kind == LAT_WRITE) reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'(8 + $urandom_range(0, 200))});
      join
      brk_model_catch_up();
      tb_check(sb.model.present_ratio == 8 && sb.model.present_duty == 16,
               $sformatf("%s: model %s, caps 8 and 16 expected", label, brk_state_text()));
      brk_check_hw_state(1'b1, 1'b0, label);
    end
    if (kind == LAT_COMMIT) reg_write(REG_STATUS, 32'h1);

    // RELEASE AND RESTORE
    u_vr.set_slew(2);
    if (kind == LAT_EN_CLEAR || kind == LAT_NO_CAP) begin
      u_pwrbrk.hold_high();
      wait_cycles(width + 40);
      reg_write(REG_BRAKE_CTRL, 32'h1);
      reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
      brk_commit();
      brk_wait_idle(BRK_TOP, 4000, label);
    end else begin
      if (kind == LAT_ALLOC) begin
        reg_write(REG_PWR_CTRL, 32'h0000_0804);
        brk_commit();
      end
      if (kind == LAT_LOWERING) begin
        for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), brk_cap(255, 32));
        reg_write(REG_DVFS_HOLD, 32'd10);
        brk_commit();
      end
      brk_release_and_ramp(BRK_SETTLE_LIMIT, label);
    end
  endtask

  task automatic brake_latency();
    int widths[3];
    int kinds[$];
    widths = '{1, 1000, 65535};
    brk_begin();
    foreach (widths[i]) begin
      reg_write(REG_BRAKE_FILTER, brk_filter(widths[i], 4));
      brk_commit();
      // The widest filter runs only alone and with a commit, which keeps
      // the test within a few minutes.
      if (widths[i] > 1000) kinds = '{LAT_ALONE, LAT_COMMIT};
      else kinds = '{LAT_ALONE, LAT_WRITE, LAT_COMMIT, LAT_RAISE, LAT_LOWERING, LAT_ALLOC,
                      LAT_EN_CLEAR, LAT_NO_CAP};
      foreach (kinds[k]) brk_latency_case(widths[i], kinds[k]);
    end
    sb_finish("brake_latency");
  endtask

  // BRAKE_FILTER_PULSES
  task automatic brk_pulse_case(input int width);
    int asserts, releases;
    string label;
    label = $sformatf("W=%0d", width);
    reg_write(REG_BRAKE_FILTER, brk_filter(width, width));
    brk_commit();
    brk_clear_status();

    // LOW PULSES
    brk_model_catch_up();
    asserts = sb.model.brake_asserts;
    u_pwrbrk.pulse(1'b0, width - 1);
    brk_hold_still(BRK_TOP, width + 30, {label, " low pulse of W - 1"});
    tb_check(sb.model.brake_asserts == asserts, {label, ": model saw a short low pulse"});
    brk_check_status(1'b0, {label, " low pulse of W - 1"});
    brk_check_hw_state(1'b0, 1'b0, {label, " low pulse of W - 1"});

    u_pwrbrk.pulse(1'b0, width + 1);
    brk_wait_ratio(8, 40, {label, " low pulse of W + 1"});
    brk_model_catch_up();
    tb_check(sb.model.brake_asserts == asserts + 1, {label, ": model missed a long low pulse"});
    brk_check_status(1'b1, {label, " low pulse of W + 1"});
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, {label, " ramp after the pulse"});
    brk_clear_status();

    // HIGH PULSES DURING A BRAKE
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, width + 40, {label, " brake"});
    brk_model_catch_up();
    releases = sb.model.brake_releases;
    u_pwrbrk.pulse(1'b1, width - 1);
    u_pwrbrk.hold_low();
    repeat (width + 30) begin
      @(negedge clk);
      tb_check(brk_ratios_are(8), {label, " high pulse of W - 1 moved a core"});
    end
    tb_check(sb.model.brake_releases == releases, {label, ": model saw a short high pulse"});
    brk_check_hw_state(1'b1, 1'b0, {label, " high pulse of W - 1"});

    u_pwrbrk.pulse(1'b1, width + 1);
    u_pwrbrk.hold_low();
    wait_cycles(width + 30);
    tb_check(sb.model.brake_releases == releases + 1, {label, ": model missed a long high pulse"});
    tb_check(sb.model.brake_asserts == asserts + 3, {label, ": no new assertion after the high pulse"});
    brk_release_and_ramp(BRK_SETTLE_LIMIT, {label, " release"});
  endtask

  task automatic brake_filter_pulses();
    int widths[3];
    widths = '{2, 4, 1000};
    brk_begin();
    foreach (widths[i]) brk_pulse_case(widths[i]);
    sb_finish("brake_filter_pulses");
  endtask

  // BRAKE_RAMP_STEPS
  // A release after a brake of 20 ticks, with the steps of every ramp
  // checked for their tick spacing and their values.
  task automatic brk_ramp_case(input int tick_cycles, input int period, input int step,
                               input int duty_step, input int dwell);
    int first;
    int expected;
    int effective_period;
    string label;
    label = $sformatf("TICK_CYCLES %0d PERIOD %0d STEP %0d DUTY_STEP %0d", tick_cycles, period,
                      step, duty_step);
    reg_write(REG_TIMEBASE, {16'd1, 16'(tick_cycles)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'(dwell)});
    reg_write(REG_BRAKE_RAMP, brk_ramp(period, step, duty_step));
    // The regulator limits count ticks, so a tick of one cycle needs wide ones.
    reg_write(REG_DVFS_HOLD, (tick_cycles < 16) ? 32'd60000 : 32'd10);
    reg_write(REG_DVFS_TIMEOUT, (tick_cycles < 16) ? 32'd60000 : 32'd100);
    brk_commit();

    u_pwrbrk.hold_low();
    wait_cycles(20 * tick_cycles);
    brk_check_hw_state(1'b1, 1'b0, {label, " in force"});
    brk_model_catch_up();
    first = brk_step_at.size();
    expected = brk_steps_needed(8, 16, step, duty_step);
    u_pwrbrk.hold_high();
    wait_cycles(40 + tick_cycles);
    if (expected > 1) brk_check_hw_state(1'b0, 1'b1, {label, " ramping"});
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, label);
    brk_check_hw_state(1'b0, 1'b0, {label, " after the ramp"});

    // STEPS AGAINST THE FIELDS
    tb_check(brk_step_at.size() - first == expected,
             $sformatf("%s: %0d steps, %0d expected", label, brk_step_at.size() - first, expected));
    effective_period = brk_max(period, 1);
    for (int i = first; i < brk_step_at.size(); i++) begin
      int k;
      int want_ratio, want_duty;
      k = i - first + 1;
      want_ratio = brk_min(255, 8 + k * brk_max(step, 1));
      want_duty = brk_min(32, 16 + k * brk_max(duty_step, 1));
      tb_check(brk_step_ratio[i] == want_ratio && brk_step_duty[i] == want_duty,
               $sformatf("%s: step %0d to %0d/%0d, expected %0d/%0d", label, k, brk_step_ratio[i],
                         brk_step_duty[i], want_ratio, want_duty));
      if (i > first)
        tb_check(brk_step_at[i] - brk_step_at[i-1] >= longint'(effective_period) * tick_cycles,
                 $sformatf("%s: steps %0d cycles apart, period of %0d ticks", label,
                           brk_step_at[i] - brk_step_at[i-1], effective_period));
    end
    tb_check(brk_end_at.size() > 0 && brk_end_at[$] == brk_step_at[$],
             $sformatf("%s: ramp end not in the cycle of the last step", label));
    tb_info($sformatf("%s: %0d steps, ramp of %0d cycles", label, expected,
                      brk_step_at[$] - brk_release_at[$]));
  endtask

  task automatic brake_ramp_steps();
    brk_begin();
    // Every step waits for the dwell, so the long cases run at DWELL 1.
    brk_ramp_case(BRK_TICK, 1, 32, 4, 425);
    brk_ramp_case(BRK_TICK, 7, 100, 40, 425);
    brk_ramp_case(BRK_TICK, 1, 0, 0, 1);
    brk_ramp_case(BRK_TICK, 7, 32, 0, 1);
    brk_ramp_case(BRK_TICK, 1, 100, 4, 1);
    brk_ramp_case(BRK_TICK, 1023, 128, 8, 1);
    brk_ramp_case(1, 1, 32, 4, 1);
    sb_finish("brake_ramp_steps");
  endtask

  // BRAKE_RAMP_REASSERT
  // The cycle of the next boundary, counted by the model while its gate
  // stays open.
  function automatic longint unsigned brk_next_boundary();
    kpu_refmodel m;
    m = sb.model;
    return m.now + (m.tick_cycles - m.tick_count) + longint'(m.ramp_period - m.ramp_count - 1) *
           m.tick_cycles;
  endfunction

  // Falls the line so that the brake is in force from `target`, with the
  // filter width of one cycle.
  task automatic brk_fall_at(input longint unsigned target);
    while (cycle + 4 < target) @(negedge clk);
    u_pwrbrk.hold_low();
  endtask

  task automatic brk_reassert_case(input int which, input int offset);
    longint unsigned target;
    int steps_at;
    int ratio_before;
    string label;
    label = $sformatf("fall at the %s step, offset %0d", which == 0 ? "first" : which == 1 ? "middle" : "last",
                      offset);

    // RAMP UP TO THE CHOSEN STEP
    u_pwrbrk.hold_low();
    wait_cycles(20 * BRK_TICK);
    brk_model_catch_up();
    steps_at = brk_step_at.size();
    u_pwrbrk.hold_high();
    while (!sb.model.brake_ramp) @(negedge clk);
    if (which > 0) begin
      int want;
      want = (which == 1) ? 3 : 6;
      while (brk_step_at.size() - steps_at < want && sb.model.brake_busy) @(negedge clk);
    end
    // the gate opens once the cores caught up with the step
    while ((!sb.model.gate_now || sb.model.ramp_count == sb.model.ramp_period - 1) &&
           sb.model.brake_ramp)
      @(negedge clk);
    tb_check(sb.model.brake_ramp, {label, ": the ramp ended before the fall"});
    // Widened first, because an int added to an unsigned count is zero-extended.
    target = brk_next_boundary() + longint'(offset);
    ratio_before = sb.model.present_ratio;
    brk_fall_at(target);
    wait_cycles(12);
    tb_info($sformatf("%s: boundary expected in cycle %0d, in force from %0d", label,
                      target - longint'(offset), brk_force_at.size() > 0 ? brk_force_at[$] : 0));
    tb_check(sb.model.present_ratio <= brk_max(ratio_before, 8) || offset > 0,
             $sformatf("%s: P rose to %0d from %0d under the assertion", label,
                       sb.model.present_ratio, ratio_before));
    tb_check(sb.model.present_ratio == 8 && sb.model.present_duty == 16,
             $sformatf("%s: model %s after the assertion, caps 8 and 16", label, brk_state_text()));
    brk_wait_ratio(8, 20, label);
    brk_release_and_ramp(BRK_SETTLE_LIMIT, label, brk_steps_needed(8, 16, 32, 4));
  endtask

  task automatic brake_ramp_reassert();
    brk_begin(BRK_TICK, 1);
    reg_write(REG_BRAKE_FILTER, brk_filter(1, 1));
    reg_write(REG_BRAKE_RAMP, brk_ramp(8, 32, 4));
    reg_write(REG_DVFS_HOLD, 32'd1000);
    brk_commit();
    for (int which = 0; which < 3; which++)
      for (int offset = -1; offset <= 1; offset++) brk_reassert_case(which, offset);

    // A raised BRAKE_CAP before a reassertion never raises a cap.
    u_pwrbrk.hold_low();
    wait_cycles(20 * BRK_TICK);
    u_pwrbrk.hold_high();
    while (sb.model.present_ratio < 72 && sb.model.brake_busy) @(negedge clk);
    reg_write(REG_BRAKE_CAP, brk_cap(200, 30));
    brk_commit();
    brk_model_catch_up();
    begin
      int p_before, q_before;
      p_before = sb.model.present_ratio;
      q_before = sb.model.present_duty;
      u_pwrbrk.hold_low();
      wait_cycles(10);
      tb_check(sb.model.present_ratio <= p_before && sb.model.present_duty <= q_before,
               $sformatf("raised cap: P/Q %0d/%0d rose from %0d/%0d at the reassertion",
                         sb.model.present_ratio, sb.model.present_duty, p_before, q_before));
    end
    reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
    brk_commit();
    brk_release_and_ramp(BRK_SETTLE_LIMIT, "raised cap");
    sb_finish("brake_ramp_reassert");
  endtask

  // BRAKE_ENABLE
  task automatic brake_enable();
    int edges_ratio, edges_enable;
    brk_begin();
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, 40, "brake before EN is cleared");

    // CLEAR EN DURING THE BRAKE
    reg_write(REG_BRAKE_CTRL, 32'h0);
    brk_commit();
    brk_model_catch_up();
    tb_check(sb.model.brake_ramp && !sb.model.brake_in_force,
             $sformatf("EN cleared during a brake: %s, a ramp expected", brk_state_text()));
    brk_check_hw_state(1'b1, 1'b1, "EN cleared during a brake");

    // PULSES DURING THE RAMP CHANGE NOTHING
    repeat (6) begin
      u_pwrbrk.pulse(1'b1, $urandom_range(8, 40));
      u_pwrbrk.pulse(1'b0, $urandom_range(8, 40));
    end
    u_pwrbrk.hold_high();
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "ramp with EN clear");
    tb_check(sb.model.brake_in_force == 1'b0, "the line put the brake in force with EN clear");

    // SET EN WITH THE LINE LOW
    u_pwrbrk.hold_low();
    wait_cycles(40);
    brk_hold_still(BRK_TOP, 10, "line low with EN clear");
    reg_write(REG_BRAKE_CTRL, 32'h1);
    fork
      reg_commit();
      begin
        @(posedge irq);
        fork
          res_count_ratio(0, NUM_CORES, 8, 64, edges_ratio);
          // Half of the cores are in a disabled slot of duty 16 in every
          // cycle, so the first clock that stops gives the latency.
          begin
            edges_enable = 0;
            do begin
              @(posedge clk);
              edges_enable++;
              @(negedge clk);
            end while (core_clk_en === '1 && edges_enable <= 64);
          end
        join
      end
    join
    reg_write(REG_STATUS, 32'h1);
    tb_measure("brake EN commit to ratio", edges_ratio + 2, 4);
    tb_check(edges_ratio + 2 == 4, $sformatf("EN commit to ratio took %0d cycles, 4 exactly", edges_ratio + 2));
    tb_measure("brake EN commit to first enable low", edges_enable + 2, 5);
    brk_release_and_ramp(BRK_SETTLE_LIMIT, "after EN set");
    sb_finish("brake_enable");
  endtask

  // BRAKE_COMMIT
  // A commit in the ramp that keeps BRAKE_CAP (or writes it again with its
  // active value) must leave P alone, so no core's ratio may fall from the
  // first write to 40 cycles after the commit. P must be above the ratio
  // field, or a wrong lowering would not move it.
  task automatic brk_commit_in_ramp(input bit same_cap, input string why);
    bit [7:0] floor_ratio[NUM_CORES];
    bit done;
    int falls, p_before, field;
    brk_model_catch_up();
    p_before = sb.model.present_ratio;
    field = sb.model.brake_cap_ratio;
    if (!sb.model.brake_ramp || p_before <= field) begin
      tb_fail($sformatf("%s: no ramp with P above the field %0d to commit in, %s", why, field,
                        brk_state_text()));
      return;
    end
    for (int c = 0; c < NUM_CORES; c++) floor_ratio[c] = m_clk_ratio[c*8+:8];
    done = 1'b0;
    falls = 0;
    fork
      begin
        bit [31:0] cap;
        if (same_cap) begin
          reg_read(REG_BRAKE_CAP, cap);
          reg_write(REG_BRAKE_CAP, cap);
        end else begin
          reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'd8});
        end
        brk_commit();
        wait_cycles(40);
        done = 1'b1;
      end
      while (!done) begin
        @(negedge clk);
        for (int c = 0; c < NUM_CORES; c++) begin
          if (m_clk_ratio[c*8+:8] < floor_ratio[c]) begin
            if (falls == 0)
              tb_info($sformatf("cycle %0d: %s: core %0d ratio fell from %0d to %0d", cycle, why, c,
                                floor_ratio[c], m_clk_ratio[c*8+:8]));
            falls++;
          end
          floor_ratio[c] = m_clk_ratio[c*8+:8];
        end
      end
    join
    brk_model_catch_up();
    tb_check(falls == 0, $sformatf("%s: %0d core ratio falls after the commit, P was %0d", why, falls,
                                   p_before));
    tb_check(sb.model.present_ratio >= p_before,
             $sformatf("%s: model lowered P from %0d, %s", why, p_before, brk_state_text()));
  endtask

  task automatic brake_commit();
    int p_before, q_before;
    brk_begin(BRK_TICK, 1);
    reg_write(REG_DVFS_HOLD, 32'd1000);
    reg_write(REG_BRAKE_RAMP, brk_ramp(10, 32, 4));
    brk_commit();

    // LOWER AND RAISE DURING A BRAKE
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, 40, "brake");
    reg_write(REG_BRAKE_CAP, brk_cap(5, 10));
    res_commit_measure("brake lower cap", 0, NUM_CORES, 5, -1, 4, 5);
    reg_write(REG_BRAKE_CAP, brk_cap(100, 30));
    brk_commit();
    brk_model_catch_up();
    tb_check(sb.model.present_ratio == 5 && sb.model.present_duty == 10,
             $sformatf("raised cap during a brake: %s", brk_state_text()));
    brk_hold_ratio(5, 20, "raised cap during a brake");

    // WIDTHS DURING A BRAKE
    reg_write(REG_BRAKE_FILTER, brk_filter(2, 300));
    brk_commit();
    reg_write(REG_BRAKE_FILTER, brk_filter(4, 4));
    brk_commit();

    // COMMITS DURING THE RAMP
    u_pwrbrk.hold_high();
    while (brk_step_at.size() == 0 || !sb.model.brake_ramp) @(negedge clk);
    brk_model_catch_up();
    p_before = sb.model.present_ratio;
    q_before = sb.model.present_duty;
    reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'd8});
    brk_commit();
    brk_model_catch_up();
    tb_check(sb.model.present_ratio >= p_before && sb.model.present_duty >= q_before,
             $sformatf("commit of other registers during the ramp lowered P/Q to %0d/%0d",
                       sb.model.present_ratio, sb.model.present_duty));

    // PERIOD LOWERED FROM 10 TO 2 WITH TICKS COUNTED
    while (sb.model.ramp_count < 5 && sb.model.brake_ramp) @(negedge clk);
    reg_write(REG_BRAKE_RAMP, brk_ramp(2, 32, 4));
    brk_commit();

    // A LOWER CAP DURING THE RAMP
    while (sb.model.present_ratio < 100 && sb.model.brake_ramp) @(negedge clk);
    reg_write(REG_BRAKE_CAP, brk_cap(60, 20));
    brk_commit();
    brk_model_catch_up();
    tb_check(!sb.model.brake_ramp || sb.model.present_ratio <= 60,
             $sformatf("lowered cap during the ramp: %s", brk_state_text()));

    // COMMITS THAT KEEP THE CAP WITH P ABOVE IT
    while (sb.model.present_ratio <= 60 && sb.model.brake_ramp) @(negedge clk);
    brk_commit_in_ramp(1'b0, "commit of other registers with P above BRAKE_CAP.RATIO");
    brk_commit_in_ramp(1'b1, "commit of an unchanged BRAKE_CAP with P above its ratio");
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "ramp after the commits");

    // CLEAR EN AND LOWER THE CAP WITH CAPS AT 255 AND 32
    reg_write(REG_BRAKE_CAP, brk_cap(255, 32));
    brk_commit();
    u_pwrbrk.hold_low();
    wait_cycles(40);
    reg_write(REG_BRAKE_CTRL, 32'h0);
    reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
    brk_commit();
    brk_hold_still(BRK_TOP, 200, "EN cleared and cap lowered with P and Q at 255 and 32");
    tb_check(sb.model.present_ratio == 255 && sb.model.present_duty == 32,
             $sformatf("dropped lowering: %s", brk_state_text()));
    u_pwrbrk.hold_high();
    reg_write(REG_BRAKE_CTRL, 32'h1);
    brk_commit();

    // LOWERINGS DURING THE RAMP AT SHORT TICKS
    for (int tick_cycles = 5; tick_cycles <= 6; tick_cycles++) begin
      reg_write(REG_TIMEBASE, {16'd1, 16'(tick_cycles)});
      reg_write(REG_BRAKE_RAMP, brk_ramp(1, 16, 2));
      reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
      brk_commit();
      u_pwrbrk.hold_low();
      wait_cycles(100);
      u_pwrbrk.hold_high();
      while (sb.model.present_ratio < 100 && sb.model.brake_ramp) @(negedge clk);
      reg_write(REG_BRAKE_CAP, brk_cap(40, 8));
      brk_commit();
      brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, $sformatf("lowering at TICK_CYCLES %0d", tick_cycles));
    end

    // A LOWERING AT THE STEP THAT ENDS THE RAMP
    reg_write(REG_TIMEBASE, {16'd1, 16'(BRK_TICK)});
    reg_write(REG_BRAKE_RAMP, brk_ramp(1, 64, 8));
    reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
    brk_commit();
    u_pwrbrk.hold_low();
    wait_cycles(200);
    u_pwrbrk.hold_high();
    while (sb.model.present_ratio < 200 && sb.model.brake_busy) @(negedge clk);
    reg_write(REG_BRAKE_CAP, brk_cap(4, 16));
    brk_commit();
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "lowering near the last step");
    brk_hold_still(BRK_TOP, 200, "after the last step");

    // A LOWERING IN THE CYCLE OF THE STEP THAT WOULD END THE RAMP
    // At TICK_CYCLES 1 a commit's lowering applies in the cycle after the
    // commit, which can be the cycle of the last step. The stepped caps then
    // take the lowered fields and the ramp runs on. The commit is moved one
    // cycle at a time until it lands in the cycle before that step.
    reg_write(REG_TIMEBASE, {16'd1, 16'd1});
    reg_write(REG_DVFS_HOLD, 32'd60000);
    reg_write(REG_DVFS_TIMEOUT, 32'd60000);
    reg_write(REG_BRAKE_FILTER, brk_filter(1, 1));
    reg_write(REG_BRAKE_RAMP, brk_ramp(64, 255, 32));
    reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
    brk_commit();
    begin
      bit met;
      met = 1'b0;
      for (int lead = 1; lead <= 8 && !met; lead++) begin
        longint unsigned boundary;
        string label;
        label = $sformatf("lowering at the last step, commit %0d cycles ahead", lead);
        u_pwrbrk.hold_low();
        wait_cycles(100);
        reg_write(REG_BRAKE_CAP, brk_cap(4, 8));
        u_pwrbrk.hold_high();
        while (!(sb.model.brake_ramp && sb.model.ramp_count >= 8)) @(negedge clk);
        boundary = brk_next_boundary();
        while (cycle + lead < boundary) @(negedge clk);
        brk_commit();
        brk_model_catch_up();
        if (brk_commit_at.size() > 0 && brk_step_at.size() > 0 &&
            brk_commit_at[$] + 1 == brk_step_at[$]) begin
          met = 1'b1;
          tb_info($sformatf("%s: commit in cycle %0d, last step in %0d", label, brk_commit_at[$],
                            brk_step_at[$]));
          tb_check(sb.model.present_ratio == 4 && sb.model.present_duty == 8 &&
                   sb.model.brake_ramp, $sformatf("%s: model %s", label, brk_state_text()));
          tb_check(brk_end_at.size() == 0 || brk_end_at[$] < brk_step_at[$],
                   $sformatf("%s: ramp end logged at the step", label));
          brk_wait_ratio(4, 20, label);
          brk_check_hw_state(1'b0, 1'b1, label);
        end
        brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, label);
        reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
        brk_commit();
      end
      tb_check(met, "no commit landed in the cycle before the step that ends the ramp");
    end
    reg_write(REG_TIMEBASE, {16'd1, 16'(BRK_TICK)});
    brk_commit();
    sb_finish("brake_commit");
  endtask

  // BRAKE_LOCK
  task automatic brake_lock();
    bit [15:0] addrs[4];
    bit [31:0] values[4];
    bit [31:0] data;
    bit err;
    addrs = '{REG_BRAKE_CTRL, REG_BRAKE_FILTER, REG_BRAKE_CAP, REG_BRAKE_RAMP};
    values = '{32'h0, brk_filter(7, 9), brk_cap(33, 12), brk_ramp(5, 20, 3)};
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    foreach (addrs[i]) reg_write(addrs[i], values[i]);
    reg_write(REG_LOCK, 32'h1 << LOCK_PIN);
    foreach (addrs[i]) begin
      for (int strobes = 0; strobes < 16; strobes++) begin
        apb_drv.write(addrs[i], $urandom(), 4'(strobes), err);
        tb_check(err, $sformatf("write to locked 0x%04h with strobes %04b answered no pslverr",
                                addrs[i], strobes));
      end
      apb_drv.read(addrs[i], data, err);
      tb_check(!err && data == values[i],
               $sformatf("locked 0x%04h reads 0x%08h, 0x%08h written before the lock", addrs[i],
                         data, values[i]));
    end
    wait_cycles(20);
    sb_finish("brake_lock");
  endtask

  // BRAKE_RESET
  task automatic brk_check_reset_read();
    bit [31:0] data;
    reg_read(REG_BRAKE_CTRL, data);
    tb_check(data == 32'h1, $sformatf("BRAKE_CTRL reads 0x%08h after reset", data));
  endtask

  task automatic brake_reset();
    int edges_ratio;
    bit err;
    bit [31:0] data;
    brk_begin();

    // RESET IN MID-BRAKE
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, 40, "brake before reset");
    u_pwrbrk.hold_high();
    do_reset(4);
    brk_check_reset_read();
    brk_hold_ratio(8, 100, "after a reset in mid-brake");
    brk_model_catch_up();
    tb_check(!sb.model.brake_busy && sb.model.present_ratio == 255, "model brake busy after reset");
    brk_begin();

    // RESET IN MID-RAMP
    u_pwrbrk.hold_low();
    wait_cycles(200);
    u_pwrbrk.hold_high();
    while (brk_step_at.size() == 0 || !sb.model.brake_ramp) @(negedge clk);
    do_reset(4);
    brk_hold_ratio(8, 100, "after a reset in mid-ramp");
    brk_begin();

    // LINE LOW THROUGH RESET, WITH A WRITE IN THE FIRST CYCLE
    u_pwrbrk.hold_low();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    regs.apply_reset(longint'(cycle));
    fork
      begin
        apb_drv.write(REG_BRAKE_CAP, brk_cap(8, 16), 4'hF, err);
        tb_check(!err, "write to BRAKE_CAP in the first cycle after reset answered pslverr");
      end
      begin
        res_count_ratio(0, NUM_CORES, BRK_TOP, 1, edges_ratio);
        edges_ratio = 0;
        while (!brk_ratios_are(8) && edges_ratio < 40) begin
          @(posedge clk);
          edges_ratio++;
          @(negedge clk);
        end
      end
    join
    // Every core stays at the boot ratio 8, which is also the brake's cap,
    // so the ratio shows no assertion and the status and model carry it.
    wait_cycles(20);
    reg_read(REG_STATUS, data);
    tb_check(data[STS_BRAKE], "STATUS.BRAKE clear after a line held low through reset");
    brk_check_reset_read();
    brk_model_catch_up();
    tb_check(sb.model.brake_in_force && sb.model.present_ratio == 8 && sb.model.present_duty == 16,
             $sformatf("line low through reset: model %s", brk_state_text()));
    brk_check_hw_state(1'b1, 1'b0, "line low through reset");
    u_pwrbrk.hold_high();
    wait_cycles(100);
    sb_finish("brake_reset");
  endtask

  // BRAKE_SOURCES
  task automatic brake_sources();
    bit [31:0] data;
    brk_begin(BRK_TICK, 1);
    u_prochot.set_rise_cycles(0);
    u_sensors.send_all(300);
    u_sensors.set_periodic_all(32);
    reg_write(REG_DVFS_HOLD, 32'd1000);
    reg_write(REG_CAP_PROCHOT, {18'd0, 6'd16, 8'd8});
    reg_write(REG_BRAKE_RAMP, brk_ramp(1, 32, 4));
    brk_commit();

    // PWRBRK_N AND PROCHOT_N TOGETHER, CAPS TIED
    fork
      u_pwrbrk.hold_low();
      begin
        @(posedge clk);
        u_prochot.other_drive(1'b1);
      end
    join
    brk_wait_ratio(8, 40, "tied caps");
    wait_cycles(20);
    for (int c = 0; c < NUM_CORES; c++)
      tb_check(sb.model.predicted_cause(c) == 9'h102,
               $sformatf("tied caps: core %0d cause 0x%03h, PROCHOT and brake expected", c,
                         sb.model.predicted_cause(c)));

    // Brake released first: one step, then a wait on PROCHOT.
    u_pwrbrk.hold_high();
    wait_cycles(600);
    brk_model_catch_up();
    tb_check(sb.model.present_ratio == 40 && sb.model.brake_ramp,
             $sformatf("ramp under PROCHOT: %s, one step to 40 expected", brk_state_text()));
    tb_check(brk_ratios_are(8), "a core left the PROCHOT cap during the ramp");
    @(posedge clk);
    u_prochot.other_drive(1'b0);
    brk_wait_ratio(40, 2000, "PROCHOT release lifts the cores to P");
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "ramp after PROCHOT's release");

    // PROCHOT RELEASED FIRST
    fork
      u_pwrbrk.hold_low();
      begin
        @(posedge clk);
        u_prochot.other_drive(1'b1);
      end
    join
    wait_cycles(100);
    @(posedge clk);
    u_prochot.other_drive(1'b0);
    wait_cycles(100);
    brk_hold_ratio(8, 50, "brake after PROCHOT's release");
    brk_release_and_ramp(BRK_SETTLE_LIMIT, "brake released after PROCHOT");

    // OTHER SOURCES DURING THE BRAKE AND MID-RAMP, BELOW, EQUAL AND ABOVE P
    // A period of 40 ticks leaves time to commit a cap next to P after a step.
    reg_write(REG_BRAKE_RAMP, brk_ramp(40, 32, 4));
    brk_commit();
    for (int level = 0; level < 3; level++) begin
      int cap;
      int p_held;
      int steps_seen;
      for (int source = 0; source < 3; source++) begin
        string label;
        label = $sformatf("%s at %s P", source == 0 ? "PROCHOT" : source == 1 ? "VRHOT plane 1" :
                          "thermal zone 0", level == 0 ? "below" : level == 1 ? "equal to" : "above");
        u_pwrbrk.hold_low();
        wait_cycles(100);
        u_pwrbrk.hold_high();
        steps_seen = brk_step_at.size();
        while (brk_step_at.size() < steps_seen + 2 && sb.model.brake_busy) @(negedge clk);
        cap = sb.model.present_ratio + (level - 1) * 20;
        case (source)
          0: reg_write(REG_CAP_PROCHOT, {18'd0, 6'd32, 8'(cap)});
          1: reg_write(REG_CAP_VRHOT, {18'd0, 6'd32, 8'(cap)});
          default: reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'(cap)});
        endcase
        brk_commit();
        case (source)
          0: begin
            @(posedge clk);
            u_prochot.other_drive(1'b1);
          end
          1: u_vr.set_vrhot(NUM_PLANES - 1, 1'b1);
          default: u_sensors.send_zone(0, 390);
        endcase
        wait_cycles(100);
        p_held = sb.model.present_ratio;
        wait_cycles(1500);
        if (level == 0)
          tb_check(sb.model.brake_ramp && sb.model.present_ratio == p_held,
                   $sformatf("%s: %s, the ramp must wait at P %0d", label, brk_state_text(), p_held));
        else
          tb_check(!sb.model.brake_ramp || sb.model.present_ratio > p_held,
                   $sformatf("%s: %s, the ramp must go on from P %0d", label, brk_state_text(),
                             p_held));
        case (source)
          0: begin
            @(posedge clk);
            u_prochot.other_drive(1'b0);
          end
          1: u_vr.set_vrhot(NUM_PLANES - 1, 1'b0);
          default: u_sensors.send_zone(0, 300);
        endcase
        brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, label);
      end
    end
    sb_finish("brake_sources");
  endtask

  // BRAKE_THERMTRIP
  // The trip holds until reset, so each case ends with one.
  task automatic brk_trip(input string label);
    u_sensors.send_all(300);
    u_sensors.set_periodic_all(32);
    wait_cycles(100);
    u_sensors.send_range(0, 2, 500);
    wait_cycles(200);
    tb_check(thermtrip_n === 1'b0, {label, ": no trip"});
    tb_check(core_clk_en === '0, {label, ": a core clock runs after the trip"});
  endtask

  task automatic brake_thermtrip();
    brk_begin(BRK_TICK, 1);
    reg_write(REG_DVFS_HOLD, 32'd1000);
    brk_commit();

    // TRIP DURING A BRAKE, Q OF 0
    reg_write(REG_BRAKE_CAP, brk_cap(20, 0));
    reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'd255});
    brk_commit();
    u_pwrbrk.hold_low();
    brk_wait_ratio(20, 40, "brake with Q of 0");
    brk_trip("trip during a brake");
    wait_cycles(40);
    for (int c = 0; c < NUM_CORES; c++)
      tb_check(sb.model.predicted_cause(c) == 9'h140,
               $sformatf("trip with Q of 0: core %0d cause 0x%03h", c, sb.model.predicted_cause(c)));
    u_pwrbrk.hold_high();
    wait_cycles(3000);
    brk_model_catch_up();
    tb_check(!sb.model.brake_busy, $sformatf("ramp under the trip did not end: %s", brk_state_text()));
    brk_check_hw_state(sb.model.brake_in_force, sb.model.brake_ramp, "ramp under a trip during a brake");
    tb_check(brk_ratios_are(16) && core_clk_en === '0, "trip released its hold after the ramp");
    u_sensors.set_periodic_all(0);
    u_sensors.send_all(300);
    do_reset(4);

    // TRIP DURING A RAMP
    brk_begin(BRK_TICK, 1);
    reg_write(REG_DVFS_HOLD, 32'd1000);
    reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'd255});
    brk_commit();
    u_pwrbrk.hold_low();
    wait_cycles(100);
    u_pwrbrk.hold_high();
    while (brk_step_at.size() == 0 || !sb.model.brake_ramp) @(negedge clk);
    brk_trip("trip during a ramp");
    wait_cycles(4000);
    brk_model_catch_up();
    tb_check(!sb.model.brake_busy, $sformatf("ramp under the trip did not end: %s", brk_state_text()));
    brk_check_hw_state(sb.model.brake_in_force, sb.model.brake_ramp, "ramp under a trip during a ramp");
    tb_check(brk_ratios_are(16), "cores not at the trip ratio after the ramp");
    u_sensors.set_periodic_all(0);
    u_sensors.send_all(300);
    do_reset(4);
    brk_begin();
    sb_finish("brake_thermtrip");
  endtask

  // BRAKE_DROOP
  task automatic brake_droop();
    int cores[4];
    brk_begin(BRK_TICK, 1);
    reg_write(REG_DVFS_HOLD, 32'd1000);
    reg_write(REG_DROOP_CTRL, {16'd16, 2'd0, 6'd20, 2'd0, 6'd30});
    reg_write(REG_DROOP_CAP, 32'd4);
    brk_commit();
    foreach (cores[i]) cores[i] = $urandom_range(0, NUM_CORES - 1);

    // DURING THE BRAKE
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, 40, "brake");
    foreach (cores[i]) u_droop.set_margin(cores[i], 10);
    wait_cycles(20);
    foreach (cores[i]) begin
      tb_check(m_clk_ratio[cores[i]*8+:8] == 8'd4, $sformatf("core %0d not at the droop cap", cores[i]));
      tb_check(core_skip[cores[i]] === 1'b1, $sformatf("core %0d does not skip in its droop", cores[i]));
    end
    foreach (cores[i]) u_droop.set_margin(cores[i], 63);
    wait_cycles(40);

    // DURING THE RAMP
    u_pwrbrk.hold_high();
    while (brk_step_at.size() < 2 && sb.model.brake_busy) @(negedge clk);
    foreach (cores[i]) u_droop.set_margin(cores[i], 25);
    wait_cycles(60);
    foreach (cores[i]) u_droop.set_margin(cores[i], 10);
    wait_cycles(60);
    foreach (cores[i]) u_droop.set_margin(cores[i], 63);
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "ramp with droops");
    tb_check(core_skip === '0, "a core still skips after the droops");
    sb_finish("brake_droop");
  endtask

  // BRAKE_DVFS
  task automatic brake_dvfs();
    bit seen;
    brk_begin();
    reg_write(REG_BRAKE_FILTER, brk_filter(1, 4));
    reg_write(REG_DVFS_HOLD, 32'd2);
    reg_write(REG_DVFS_TIMEOUT, 32'd1000);
    brk_commit();
    u_vr.set_slew(20);

    // DURING A RAISE
    for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), brk_cap(16, 32));
    brk_commit();
    brk_wait_ratio(16, 4000, "lowering before the raise");
    wait_cycles(3000);
    for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), brk_cap(255, 32));
    brk_commit();
    brk_wait_request(4000, seen);
    wait_cycles(50);
    u_pwrbrk.hold_low();
    ps_observe(1 + 8 + PS_TAIL, '1, 8, 16, 1 + 8, "brake during a raise W=1");

    // RAMP, WHICH RAISES EVERY PLANE BEHIND THE GATE
    brk_release_and_ramp(BRK_SETTLE_LIMIT, "ramp with raises");

    // DURING A LOWERING REQUEST
    for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), brk_cap(16, 32));
    brk_commit();
    brk_wait_request(4000, seen);
    wait_cycles(50);
    u_pwrbrk.hold_low();
    ps_observe(1 + 8 + PS_TAIL, '1, 8, 16, 1 + 8, "brake during a lowering W=1");
    for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), brk_cap(255, 32));
    brk_commit();

    // TABLE COMMIT IN THE CYCLE OF THE FALL, AND ANOTHER DURING THE RAMP
    u_pwrbrk.hold_high();
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "ramp after the lowering");
    for (int i = 0; i < 16; i++) reg_write(reg_vf_point(i), {16'd0, 8'(16 + 14 * i), 8'(8'h40 + 8 * i)});
    fork
      brk_commit();
      u_pwrbrk.hold_low();
    join
    wait_cycles(500);
    u_pwrbrk.hold_high();
    while (brk_step_at.size() == 0 || !sb.model.brake_ramp) @(negedge clk);
    brk_vf_table();
    brk_commit();
    u_vr.set_slew(2);
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "ramp after the table commit");
    sb_finish("brake_dvfs");
  endtask

  // BRAKE_TELEMETRY
  // Cycles with cause bit 8 set, counted from the model per core while
  // brk_counting is set. The model's cause after stepping cycle k is the
  // registered cause of cycle k + 1.
  bit brk_counting = 1'b0;
  longint unsigned brk_bit8_cycles[NUM_CORES];
  longint unsigned brk_count_seen = 0;

  always @(negedge clk) begin
    if (brk_counting && sb.model.synced && sb.model.now != brk_count_seen) begin
      brk_count_seen = sb.model.now;
      for (int c = 0; c < NUM_CORES; c++)
        if (sb.model.predicted_cause(c) & 9'h100) brk_bit8_cycles[c]++;
    end
  end

  task automatic brk_read_slot(input int c, input int k, output longint unsigned value);
    bit [31:0] low_word, high_word;
    bit err;
    apb_drv.read(reg_residency(c, k), low_word, err);
    tb_check(!err, $sformatf("residency core %0d slot %0d answered pslverr", c, k));
    apb_drv.read(reg_residency(c, k) + 4, high_word, err);
    tb_check(!err && high_word[31:16] == 16'd0,
             $sformatf("residency core %0d slot %0d high word 0x%08h", c, k, high_word));
    value = {high_word[15:0], low_word};
  endtask

  task automatic brk_read_event(input int e, output int code, output int index);
    bit [31:0] word;
    bit err;
    apb_drv.read(reg_event_log(e) + 16'd8, word, err);
    tb_check(!err, $sformatf("event log entry %0d answered pslverr", e));
    code = word[7:0];
    index = word[23:16];
  endtask

  // Brake codes logged since entry `from`, in order, other codes left out.
  task automatic brk_logged_codes(input int from, output int codes[$]);
    bit [31:0] data;
    int next;
    int code, index;
    codes.delete();
    reg_read(REG_LOG_STATUS, data);
    next = data[5:0];
    for (int e = from; e != next; e = (e + 1) % 64) begin
      brk_read_event(e, code, index);
      if (code >= 8'h07 && code <= 8'h09) begin
        codes.push_back(code);
        tb_check(index == 0, $sformatf("brake event 0x%02h logged with index %0d", code, index));
      end
    end
  endtask

  task automatic brk_log_position(output int position);
    bit [31:0] data;
    reg_read(REG_LOG_STATUS, data);
    position = data[5:0];
  endtask

  function automatic string brk_codes_text(input int codes[$]);
    string text;
    text = "";
    foreach (codes[i]) text = {text, $sformatf(" 0x%02h", codes[i])};
    return text;
  endfunction

  task automatic brk_check_codes(input int from, input int expected[$], input string why);
    int codes[$];
    brk_logged_codes(from, codes);
    tb_check(codes == expected, $sformatf("%s: brake events%s, expected%s", why,
                                          brk_codes_text(codes), brk_codes_text(expected)));
  endtask

  task automatic brk_check_slot9(input longint unsigned base[NUM_CORES], input string why);
    longint unsigned value;
    int cores[3];
    cores = '{0, NUM_CORES / 2 + 1, NUM_CORES - 1};
    foreach (cores[i]) begin
      brk_read_slot(cores[i], 9, value);
      tb_check(value == base[cores[i]] + brk_bit8_cycles[cores[i]],
               $sformatf("%s: core %0d slot 9 reads %0d, expected %0d", why, cores[i], value,
                         base[cores[i]] + brk_bit8_cycles[cores[i]]));
    end
  endtask

  task automatic brake_telemetry();
    longint unsigned base[NUM_CORES];
    longint unsigned value;
    int position;
    brk_begin(BRK_TICK, 1);
    reg_write(REG_DVFS_HOLD, 32'd1000);
    brk_commit();
    for (int c = 0; c < NUM_CORES; c++) begin
      brk_bit8_cycles[c] = 0;
      base[c] = 0;
    end
    tb_check((sb.model.predicted_cause(0) & 9'h100) == 0, "cause bit 8 set before the first brake");

    // BRAKE AND RAMP WITH RESIDENCY_EN SET
    brk_counting = 1'b1;
    brk_log_position(position);
    u_pwrbrk.hold_low();
    wait_cycles(300);
    brk_release_and_ramp(BRK_SETTLE_LIMIT, "counted brake");
    wait_cycles(20);
    brk_check_slot9(base, "brake with RESIDENCY_EN set");
    tb_check(brk_bit8_cycles[0] > 300, $sformatf("cause bit 8 set in only %0d cycles",
                                                 brk_bit8_cycles[0]));
    brk_check_codes(position, '{8'h07, 8'h08, 8'h09}, "brake and ramp");
    brk_read_slot(0, 10, value);
    tb_check(value == 0, $sformatf("slot 10 reads %0d", value));

    // BRAKE AND RAMP WITH RESIDENCY_EN CLEAR
    brk_counting = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) base[c] += brk_bit8_cycles[c];
    for (int c = 0; c < NUM_CORES; c++) brk_bit8_cycles[c] = 0;
    reg_write(REG_TELEM_CTRL, 32'h2);
    brk_commit();
    u_pwrbrk.hold_low();
    wait_cycles(300);
    brk_release_and_ramp(BRK_SETTLE_LIMIT, "uncounted brake");
    reg_write(REG_TELEM_CTRL, 32'h3);
    brk_commit();
    brk_check_slot9(base, "brake with RESIDENCY_EN clear");

    // CAPS OF 255 AND 32, AND EN CLEAR
    // The release makes the brake idle at once, which logs the ramp end,
    // and with EN clear only the assert and release follow the filter.
    brk_log_position(position);
    reg_write(REG_BRAKE_CAP, brk_cap(255, 32));
    brk_commit();
    u_pwrbrk.hold_low();
    wait_cycles(100);
    u_pwrbrk.hold_high();
    wait_cycles(100);
    brk_check_codes(position, '{8'h07, 8'h08, 8'h09}, "caps of 255 and 32");
    brk_log_position(position);
    reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
    reg_write(REG_BRAKE_CTRL, 32'h0);
    brk_commit();
    u_pwrbrk.hold_low();
    wait_cycles(100);
    u_pwrbrk.hold_high();
    wait_cycles(100);
    brk_check_codes(position, '{8'h07, 8'h08}, "EN clear");
    reg_write(REG_BRAKE_CTRL, 32'h1);
    brk_commit();

    // REASSERTION DURING THE RAMP LOGS NO RAMP END
    brk_log_position(position);
    u_pwrbrk.hold_low();
    wait_cycles(200);
    u_pwrbrk.hold_high();
    while (brk_step_at.size() == 0 || !sb.model.brake_ramp) @(negedge clk);
    u_pwrbrk.hold_low();
    wait_cycles(200);
    brk_release_and_ramp(BRK_SETTLE_LIMIT, "reassertion");
    brk_check_codes(position, '{8'h07, 8'h08, 8'h07, 8'h08, 8'h09}, "reassertion during the ramp");

    // SHORT PULSES LEAVE EVENTS PENDING
    // Each pulse of four cycles fires an assert and a release, with the
    // filter at one cycle, and every dropped one is counted.
    reg_write(REG_BRAKE_FILTER, brk_filter(1, 1));
    brk_commit();
    begin
      bit [31:0] dropped_before, dropped_after;
      int fired;
      reg_read(REG_LOG_DROPPED, dropped_before);
      brk_log_position(position);
      fired = 0;
      repeat (8) begin
        u_pwrbrk.pulse(1'b0, 2);
        fired += 2;
      end
      brk_release_and_ramp(BRK_SETTLE_LIMIT, "pulses");
      reg_read(REG_LOG_DROPPED, dropped_after);
      begin
        int codes[$];
        brk_logged_codes(position, codes);
        tb_check(codes.size() + int'(dropped_after - dropped_before) == fired + 1,
                 $sformatf("pulses: %0d brake events logged and %0d dropped, %0d fired", codes.size(),
                           dropped_after - dropped_before, fired + 1));
      end
    end
    sb_finish("brake_telemetry");
  endtask

  // BRAKE_CORNERS
  task automatic brk_check_caps(input int ratio, input int duty, input string why);
    brk_model_catch_up();
    tb_check(sb.model.present_ratio == ratio && sb.model.present_duty == duty,
             $sformatf("%s: %s, P %0d and Q %0d expected", why, brk_state_text(), ratio, duty));
  endtask

  task automatic brake_corners();
    bit err;
    bit [31:0] data;
    int p_before, q_before;
    brk_begin(BRK_TICK, 1);
    reg_write(REG_DVFS_HOLD, 32'd1000);

    // ONE SATURATING STEP AT A PERIOD OF 0
    reg_write(REG_BRAKE_RAMP, brk_ramp(0, 255, 63));
    brk_commit();
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, 40, "brake before a saturating step");
    brk_check_caps(8, 16, "brake before a saturating step");
    brk_release_and_ramp(BRK_SETTLE_LIMIT, "saturating step", 1);

    // EN CLEARED AND CAP LOWERED IN ONE COMMIT
    reg_write(REG_BRAKE_RAMP, brk_ramp(40, 32, 4));
    brk_commit();
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, 40, "brake before EN is cleared");
    reg_write(REG_BRAKE_CTRL, 32'h0);
    reg_write(REG_BRAKE_CAP, brk_cap(4, 8));
    brk_commit();
    brk_check_caps(4, 8, "EN cleared and cap lowered during a brake");
    brk_check_hw_state(1'b1, 1'b1, "EN cleared and cap lowered during a brake");

    // EN SET WITH A RAISED CAP WHILE THE RAMP RUNS
    // The line stays low, so the commit puts the brake in force again, and
    // neither the raised field nor the assertion may lift P or Q.
    while (sb.model.present_ratio == 4 && sb.model.brake_ramp) @(negedge clk);
    brk_model_catch_up();
    tb_check(sb.model.present_ratio == 36 && sb.model.present_duty == 12,
             $sformatf("first step with EN clear: %s, P 36 and Q 12 expected", brk_state_text()));
    reg_write(REG_BRAKE_CTRL, 32'h1);
    reg_write(REG_BRAKE_CAP, brk_cap(100, 30));
    p_before = sb.model.present_ratio;
    q_before = sb.model.present_duty;
    brk_commit();
    brk_check_caps(p_before, q_before, "EN set with a raised cap during the ramp");
    tb_check(sb.model.brake_in_force, "EN set with the line low left the brake out of force");
    brk_check_hw_state(1'b1, 1'b0, "EN set with a raised cap during the ramp");
    brk_hold_ratio(p_before, 200, "EN set with a raised cap during the ramp");

    // LOCKED WRITE AND A COMMIT DURING THE RAMP
    u_pwrbrk.hold_high();
    while (brk_step_at.size() == 0 || sb.model.present_ratio <= p_before) @(negedge clk);
    reg_write(REG_LOCK, 32'h1 << LOCK_PIN);
    apb_drv.write(REG_BRAKE_CAP, brk_cap(2, 2), 4'hF, err);
    tb_check(err, "write to a locked BRAKE_CAP answered no pslverr");
    brk_model_catch_up();
    p_before = sb.model.present_ratio;
    q_before = sb.model.present_duty;
    brk_commit();
    brk_model_catch_up();
    tb_check(sb.model.present_ratio >= p_before && sb.model.present_duty >= q_before,
             $sformatf("commit after a locked write lowered P/Q: %s", brk_state_text()));
    reg_read(REG_BRAKE_CAP, data);
    tb_check(data == brk_cap(100, 30), $sformatf("locked BRAKE_CAP reads 0x%08h", data));
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "ramp after the locked write");
    sb_finish("brake_corners");
  endtask

  // BRAKE_RULES
  localparam int RULES_DEPTH = 64;
  localparam int RULES_HYST = 100;

  // HW_STATE bits by cycle, from the model's step of the cycle before
  bit rules_watch = 1'b0;
  longint unsigned rules_stamp[RULES_DEPTH];
  bit rules_ramp_shown[RULES_DEPTH];
  bit rules_brake_shown[RULES_DEPTH];
  int rules_offsets[$];
  int rules_commit_offsets[$];

  // Forked from the test, so that no static process moves the group's seed.
  task automatic rules_monitor();
    longint unsigned seen;
    seen = sb.model.now;
    while (rules_watch) begin
      @(negedge clk);
      if (sb.model.synced && sb.model.now != seen) begin
        int slot;
        seen = sb.model.now;
        slot = int'((seen + 1) % RULES_DEPTH);
        rules_stamp[slot] = seen + 1;
        rules_ramp_shown[slot] = sb.model.brake_ramp;
        rules_brake_shown[slot] = sb.model.b_filt;
      end
    end
  endtask

  function automatic bit rules_known(input longint unsigned at);
    return rules_stamp[at % RULES_DEPTH] == at;
  endfunction

  // Starts a HW_STATE read whose setup phase falls in cycle `setup`.
  task automatic rules_read_at(input longint unsigned setup, output bit [31:0] data,
                               output longint unsigned sampled);
    @(negedge clk);
    while (cycle + 1 < setup) @(negedge clk);
    @(posedge clk);
    reg_read(REG_HW_STATE, data);
    sampled = apb_drv.last_access_edge - 1;
  endtask

  // The read data is registered at the end of the setup cycle and shown in
  // the access cycle, so it holds HW_STATE of the setup cycle.
  task automatic rules_check_read(input bit [31:0] data, input longint unsigned sampled,
                                  input longint unsigned first, input string why);
    int slot;
    int offset;
    slot = int'(sampled % RULES_DEPTH);
    offset = int'(longint'(sampled) - longint'(first));
    tb_check(rules_known(sampled) && rules_known(first) && rules_known(first + 1),
             $sformatf("%s: model state of cycle %0d not recorded", why, sampled));
    if (!rules_known(sampled)) return;
    rules_offsets.push_back(offset);
    tb_info($sformatf("%s: read set up in cycle %0d gives BRAKE %0b BRAKE_RAMP %0b", why, sampled,
                      data[HW_BRAKE], data[HW_BRAKE_RAMP]));
    tb_check(data[HW_BRAKE] == rules_brake_shown[slot] && data[HW_BRAKE_RAMP] == rules_ramp_shown[slot],
             $sformatf("%s: read set up in cycle %0d (%0d from the first cycle in force %0d) gives BRAKE %0b BRAKE_RAMP %0b, model %0b %0b",
                       why, sampled, offset, first, data[HW_BRAKE], data[HW_BRAKE_RAMP],
                       rules_brake_shown[slot], rules_ramp_shown[slot]));
    tb_check(rules_ramp_shown[first % RULES_DEPTH] && !rules_ramp_shown[(first + 1) % RULES_DEPTH],
             $sformatf("%s: model BRAKE_RAMP %0b in the first cycle in force %0d and %0b after it",
                       why, rules_ramp_shown[first % RULES_DEPTH], first,
                       rules_ramp_shown[(first + 1) % RULES_DEPTH]));
  endtask

  function automatic void rules_check_offsets(input int low, input int high, input string why);
    for (int offset = low; offset <= high; offset++) begin
      bit met;
      met = 1'b0;
      foreach (rules_offsets[i]) if (rules_offsets[i] == offset) met = 1'b1;
      tb_check(met, $sformatf("%s: no read set up %0d cycles from the first cycle in force", why,
                              offset));
    end
  endfunction

  // A lowered field of one cap while the other is already at its maximum.
  task automatic rules_lowered_ratio();
    int edges;
    int q_before;
    string label;
    label = "RATIO lowered with P at 255";
    reg_write(REG_BRAKE_RAMP, brk_ramp(20, 255, 1));
    reg_write(REG_BRAKE_CAP, brk_cap(120, 16));
    brk_commit();
    u_pwrbrk.hold_low();
    brk_wait_ratio(120, 40, label);
    brk_check_caps(120, 16, label);
    brk_release_and_ramp_start(label);
    brk_wait_ratio(BRK_TOP, 200, {label, ", first step"});
    brk_check_caps(255, 17, {label, ", first step"});
    brk_check_hw_state(1'b0, 1'b1, {label, ", first step"});
    q_before = sb.model.present_duty;

    reg_write(REG_BRAKE_CAP, brk_cap(100, 16));
    fork
      reg_commit();
      begin
        @(posedge irq);
        res_count_ratio(0, NUM_CORES, 100, 64, edges);
      end
    join
    reg_write(REG_STATUS, 32'h1);
    tb_measure("brake_rules RATIO lowered with P at 255, commit to ratio", edges + 2, 4);
    tb_check(edges + 2 == 4, $sformatf("%s: commit to ratio took %0d cycles, 4 exactly", label,
                                       edges + 2));
    brk_check_caps(100, q_before, label);
    brk_check_hw_state(1'b0, 1'b1, label);
    brk_hold_ratio(100, 100, label);
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, label);
    tb_check(brk_step_at.size() >= 16, $sformatf("%s: %0d steps recorded", label, brk_step_at.size()));
  endtask

  task automatic rules_lowered_duty();
    int edges;
    int p_before;
    string label;
    label = "DUTY lowered with Q at 32";
    reg_write(REG_BRAKE_RAMP, brk_ramp(20, 1, 32));
    reg_write(REG_BRAKE_CAP, brk_cap(236, 16));
    brk_commit();
    u_pwrbrk.hold_low();
    brk_wait_ratio(236, 40, label);
    brk_check_caps(236, 16, label);
    brk_release_and_ramp_start(label);
    brk_wait_ratio(237, 200, {label, ", first step"});
    brk_check_caps(237, 32, {label, ", first step"});
    duty_high_check_frames(32, {label, ", first step"});
    p_before = sb.model.present_ratio;

    // Every frame of duty 8 stops most cores in every cycle, so the first
    // clock that stops gives the latency.
    reg_write(REG_BRAKE_CAP, brk_cap(236, 8));
    fork
      reg_commit();
      begin
        @(posedge irq);
        edges = 0;
        do begin
          @(posedge clk);
          edges++;
          @(negedge clk);
        end while (core_clk_en === '1 && edges <= 64);
      end
    join
    reg_write(REG_STATUS, 32'h1);
    tb_measure("brake_rules DUTY lowered with Q at 32, commit to first enable low", edges + 2, 5);
    tb_check(edges + 2 == 5, $sformatf("%s: commit to the first enable low took %0d cycles, 5 exactly",
                                       label, edges + 2));
    brk_check_caps(p_before, 8, label);
    brk_check_hw_state(1'b0, 1'b1, label);
    duty_high_check_frames(sb.model.present_duty, label);
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, label);
  endtask

  // Releases the line and waits for the first step of the ramp.
  task automatic brk_release_and_ramp_start(input string why);
    int steps_before;
    brk_model_catch_up();
    steps_before = brk_step_at.size();
    u_pwrbrk.hold_high();
    while (brk_step_at.size() == steps_before && sb.model.brake_busy) @(negedge clk);
    brk_model_catch_up();
    tb_check(sb.model.brake_ramp, $sformatf("%s: no ramp after the first step, %s", why,
                                            brk_state_text()));
  endtask

  // A new assertion of the line during the ramp, with filter widths of 1.
  task automatic rules_ramp_bit_at_fall();
    string label;
    rules_offsets.delete();
    reg_write(REG_BRAKE_FILTER, brk_filter(1, 1));
    reg_write(REG_BRAKE_RAMP, brk_ramp(8, 32, 4));
    reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
    brk_commit();
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, 40, "brake before the new assertions");
    for (int offset = -3; offset <= 3; offset++) begin
      longint unsigned target, sampled;
      bit [31:0] data;
      label = $sformatf("new assertion, read %0d cycles from the first cycle in force", offset);
      brk_release_and_ramp_start(label);
      target = cycle + 12;
      fork
        brk_fall_at(target);
        rules_read_at(longint'(target) + longint'(offset), data, sampled);
      join
      wait_cycles(8);
      tb_check(brk_force_at.size() > 0, {label, ": the brake was never in force"});
      rules_check_read(data, sampled, brk_force_at[$], label);
    end
    rules_check_offsets(-2, 2, "new assertion");
    u_pwrbrk.hold_high();
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "after the new assertions");
  endtask

  // A commit that sets EN during the ramp with the line low. The commit is
  // requested 8 cycles ahead of a tick, so that it lands at that tick.
  task automatic rules_ramp_bit_at_enable();
    string label;
    rules_offsets.delete();
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, 40, "brake before the EN commits");
    for (int offset = -3; offset <= 3; offset++) begin
      longint unsigned tick, sampled;
      bit [31:0] data;
      label = $sformatf("EN set, read %0d cycles from the first cycle in force", offset);
      reg_write(REG_BRAKE_CTRL, 32'h0);
      brk_commit();
      brk_model_catch_up();
      tb_check(sb.model.brake_ramp && !sb.model.brake_in_force,
               $sformatf("%s: EN cleared gives %s, a ramp expected", label, brk_state_text()));
      begin
        int steps_before;
        steps_before = brk_step_at.size();
        while (brk_step_at.size() == steps_before && sb.model.brake_busy) @(negedge clk);
      end
      reg_write(REG_BRAKE_CTRL, 32'h1);
      brk_model_catch_up();
      tick = sb.model.now + longint'(sb.model.tick_cycles - sb.model.tick_count);
      while (tick < cycle + 12) tick += longint'(sb.model.tick_cycles);
      while (cycle + 8 < tick) @(negedge clk);
      reg_write(REG_COMMIT, 32'h1);
      rules_read_at(tick + 1 + longint'(offset), data, sampled);
      reg_write(REG_STATUS, 32'h1);
      wait_cycles(8);
      tb_check(brk_commit_at.size() > 0 && brk_commit_at[$] == tick,
               $sformatf("%s: commit in cycle %0d, tick %0d expected", label,
                         brk_commit_at.size() > 0 ? brk_commit_at[$] : 0, tick));
      tb_check(brk_force_at.size() > 0 && brk_force_at[$] > tick - 8,
               {label, ": the brake was not in force after the commit"});
      rules_check_read(data, sampled, brk_force_at[$], label);
    end
    rules_check_offsets(-2, 2, "EN set");
    u_pwrbrk.hold_high();
    brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, "after the EN commits");
  endtask

  // Commits a HYST `lead` cycles after the given step of the ramp, and keeps
  // the commit's distance to the nearest step.
  task automatic rules_hyst_commit(input int hyst, input int after_step, input int lead,
                                   input string why);
    longint unsigned step_cycle;
    longint unsigned landed;
    longint nearest;
    int steps_before;
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'(hyst), 16'd1});
    steps_before = brk_step_at.size();
    while (brk_step_at.size() - steps_before < after_step && sb.model.brake_busy) @(negedge clk);
    if (!sb.model.brake_busy) begin
      tb_check(1'b0, {why, ": the ramp ended before the HYST commit"});
      brk_commit();
      return;
    end
    step_cycle = brk_step_at[$];
    while (cycle < step_cycle + longint'(lead)) @(negedge clk);
    brk_commit();
    wait_cycles(40);
    landed = brk_commit_at[$];
    nearest = longint'(landed) - longint'(step_cycle);
    foreach (brk_step_at[i]) begin
      longint distance;
      distance = longint'(landed) - longint'(brk_step_at[i]);
      if ((distance < 0 ? -distance : distance) < (nearest < 0 ? -nearest : nearest))
        nearest = distance;
    end
    rules_commit_offsets.push_back(int'(nearest));
    tb_check(sb.model.hyst == hyst, $sformatf("%s: model HYST %0d after the commit, %0d expected",
                                              why, sb.model.hyst, hyst));
    tb_info($sformatf("%s: HYST %0d commit in cycle %0d, %0d cycles from the nearest step", why,
                      hyst, landed, nearest));
  endtask

  task automatic rules_hyst_sweep(input int tick_cycles, input int leads);
    int expected;
    int span;
    expected = brk_steps_needed(8, 16, 16, 2);
    rules_commit_offsets.delete();
    reg_write(REG_TIMEBASE, {16'd1, 16'(tick_cycles)});
    reg_write(REG_BRAKE_RAMP, brk_ramp(2, 16, 2));
    brk_commit();
    for (int lead = 4; lead < 4 + leads; lead++) begin
      string label;
      int steps_before;
      label = $sformatf("TICK_CYCLES %0d, HYST commits %0d cycles after a step", tick_cycles, lead);
      u_pwrbrk.hold_low();
      wait_cycles(100);
      brk_check_caps(8, 16, label);
      rmp_watch(16, BRK_TOP, 0);
      steps_before = brk_step_at.size();
      u_pwrbrk.hold_high();
      rules_hyst_commit(RULES_HYST, 3, lead, label);
      rules_hyst_commit(1, 2, lead, label);
      brk_wait_idle(BRK_TOP, BRK_SETTLE_LIMIT, label);
      rmp_unwatch(label);
      tb_check(brk_step_at.size() - steps_before == expected,
               $sformatf("%s: %0d steps, %0d expected", label, brk_step_at.size() - steps_before,
                         expected));
      tb_check(rmp_model_dwell == 0 && rmp_port_dwell == 0,
               $sformatf("%s: %0d steps over a model dwell count, %0d over a port ratio below P by HYST",
                         label, rmp_model_dwell, rmp_port_dwell));
      tb_check(rmp_largest_rise <= rmp_largest_bound,
               $sformatf("%s: largest rise %0d on core %0d in cycle %0d, bound %0d", label,
                         rmp_largest_rise, rmp_rise_core, rmp_rise_at, rmp_largest_bound));
    end
    // Steps come every few ticks, so at TICK_CYCLES above 1 the nearest step
    // is at most one tick away.
    span = (tick_cycles == 1) ? 2 : 1;
    for (int offset = -span; offset <= span; offset++) begin
      bit met;
      met = 1'b0;
      foreach (rules_commit_offsets[i]) if (rules_commit_offsets[i] == offset * tick_cycles) met = 1'b1;
      tb_check(met, $sformatf("TICK_CYCLES %0d: no HYST commit %0d ticks from a step", tick_cycles,
                              offset));
    end
  endtask

  task automatic brake_rules();
    brk_begin(BRK_TICK, 1);
    reg_write(REG_DVFS_HOLD, 32'd60000);
    reg_write(REG_DVFS_TIMEOUT, 32'd60000);
    brk_commit();
    rules_watch = 1'b1;
    fork
      rules_monitor();
    join_none

    // LOWERED CAP WITH THE OTHER AT ITS MAXIMUM
    rules_lowered_ratio();
    rules_lowered_duty();

    // BRAKE_RAMP IN THE FIRST CYCLE IN FORCE
    rules_ramp_bit_at_fall();
    rules_ramp_bit_at_enable();

    // HYST COMMITS NEAR THE GATE'S TICKS
    reg_write(REG_BRAKE_CAP, brk_cap(8, 16));
    brk_commit();
    rules_hyst_sweep(1, 14);
    rules_hyst_sweep(3, 18);

    reg_write(REG_TIMEBASE, {16'd1, 16'(BRK_TICK)});
    brk_commit();
    rules_watch = 1'b0;
    sb_finish("brake_rules");
  endtask

  // DISPATCH
  task automatic dispatch_brake(input string name, output bit found);
    found = 1'b1;
    case (name)
      "brake_latency": brake_latency();
      "brake_filter_pulses": brake_filter_pulses();
      "brake_ramp_steps": brake_ramp_steps();
      "brake_ramp_reassert": brake_ramp_reassert();
      "brake_enable": brake_enable();
      "brake_commit": brake_commit();
      "brake_lock": brake_lock();
      "brake_reset": brake_reset();
      "brake_sources": brake_sources();
      "brake_thermtrip": brake_thermtrip();
      "brake_droop": brake_droop();
      "brake_dvfs": brake_dvfs();
      "brake_telemetry": brake_telemetry();
      "brake_release_lowered": brake_release_lowered();
      "brake_ramp_fault": brake_ramp_fault();
      "brake_fault_recovery": brake_fault_recovery();
      "brake_ramp_dwell": brake_ramp_dwell();
      "brake_ramp_spacing": brake_ramp_spacing();
      "brake_clock_stuck": brake_clock_stuck();
      "brake_duty_high": brake_duty_high();
      "brake_corners": brake_corners();
      "brake_rules": brake_rules();
      "brake_gate_own_cap": brake_gate_own_cap();
      default: found = 1'b0;
    endcase
  endtask
