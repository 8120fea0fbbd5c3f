  // BRAKE RAMP TESTS

  localparam int RMP_DEPTH = 16;
  localparam int RMP_TICK = 16;
  localparam int RMP_TOP = 16 + 15 * 15;  // point 15 of the default table

  function automatic int rmp_max(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // RAMP MONITOR
  // The model runs three cycles behind the ports at the falling edge, so the
  // port ratios are kept by cycle and every rule is judged in the model's
  // cycle.
  logic [NUM_CORES*8-1:0] rmp_ratios[RMP_DEPTH];
  int rmp_hyst[RMP_DEPTH];

  bit rmp_watching = 1'b0;
  longint unsigned rmp_seen = 0;
  int rmp_step;                     // STEP of the ramp under watch
  int rmp_top;                      // ratio of accepted point 15
  int rmp_h[NUM_CORES];             // largest HYST since the last step that raised the target
  int rmp_target[NUM_CORES];        // model target of the cycle before
  int rmp_p;                        // P before the newest step
  int rmp_reports;
  int rmp_steps;
  int rmp_model_dwell;              // steps with a model dwell count that the gate waits on
  int rmp_exempt_dwell;             // steps over a ratio dwell of a core below P by its own cap
  int rmp_port_dwell;               // steps with a port ratio that still counts
  int rmp_largest_rise;
  int rmp_largest_bound;
  int rmp_rise_core;
  longint unsigned rmp_rise_at;
  longint unsigned rmp_spacing;     // 0 leaves the spacing unchecked
  longint unsigned rmp_last_rise[NUM_CORES];
  longint unsigned rmp_closest;
  int rmp_closest_core;
  longint unsigned rmp_closest_at;
  int rmp_off_tick;
  bit rmp_gate_was;
  longint unsigned rmp_open_at;
  longint unsigned rmp_open_to_step;

  always @(negedge clk) rmp_ratios[cycle % RMP_DEPTH] = m_clk_ratio;

  function automatic void rmp_report(input string msg);
    rmp_reports++;
    if (rmp_reports <= 10) tb_fail(msg);
  endfunction

  always @(negedge clk) begin
    if (rmp_watching && sb.model.synced && sb.model.now != rmp_seen) begin
      kpu_refmodel m;
      longint unsigned now;
      int slot, prior;
      m = sb.model;
      now = m.now;
      rmp_seen = now;
      slot = int'(now % RMP_DEPTH);
      prior = int'((now - 1) % RMP_DEPTH);
      rmp_hyst[slot] = m.hyst;
      foreach (rmp_h[c]) rmp_h[c] = rmp_max(rmp_h[c], m.hyst);
      if (m.gate_now && !rmp_gate_was) rmp_open_at = now;
      rmp_gate_was = m.gate_now;

      // RISES OF THE APPLIED RATIO
      for (int c = 0; c < NUM_CORES; c++) begin
        int was, is;
        was = int'(rmp_ratios[prior][c*8+:8]);
        is = int'(rmp_ratios[slot][c*8+:8]);
        if (is > was) begin
          tb_checks++;
          if (is - was > rmp_largest_rise) begin
            rmp_largest_rise = is - was;
            rmp_largest_bound = rmp_step + rmp_h[c] - 1;
            rmp_rise_core = c;
            rmp_rise_at = now;
          end
          if (is - was > rmp_step + rmp_h[c] - 1)
            rmp_report($sformatf("cycle %0d: core %0d ratio rose from %0d to %0d, bound STEP %0d + H %0d - 1",
                                 now, c, was, is, rmp_step, rmp_h[c]));
          if (rmp_spacing != 0 && rmp_last_rise[c] != 0) begin
            tb_checks++;
            if (now - rmp_last_rise[c] < rmp_closest) begin
              rmp_closest = now - rmp_last_rise[c];
              rmp_closest_core = c;
              rmp_closest_at = now;
            end
            if (now - rmp_last_rise[c] < rmp_spacing)
              rmp_report($sformatf("cycle %0d: core %0d rose %0d cycles after its previous rise, at least %0d",
                                   now, c, now - rmp_last_rise[c], rmp_spacing));
          end
          rmp_last_rise[c] = now;
        end
      end

      // STEPS
      // A step that raises a core's target restarts its H from the HYST of
      // the cycles whose catch-up bits opened the gate for the step. The
      // model's targets of the step's cycle already take the new P.
      if (m.brake_happened & 8) begin
        int h_gate;
        h_gate = m.hyst;
        for (int k = 1; k <= 5; k++) h_gate = rmp_max(h_gate, rmp_hyst[int'((now - k) % RMP_DEPTH)]);
        rmp_steps++;
        if (m.tick_count != 0) rmp_off_tick++;
        if (now - rmp_open_at < rmp_open_to_step) rmp_open_to_step = now - rmp_open_at;
        for (int c = 0; c < NUM_CORES; c++) begin
          int applied;
          applied = int'(rmp_ratios[slot][c*8+:8]);
          // A core whose own cap, the ratio of point 15 here, was below the
          // P that formed the gate's bits counts its ratio terms as met while
          // its h is clear, so only its duty dwell holds the step back.
          if (m.u_count[c] != 0 || (m.r_count[c] != 0 && !(rmp_top < rmp_p && !m.hold[c]))) begin
            rmp_model_dwell++;
            rmp_report($sformatf("cycle %0d: step to P %0d while core %0d counts a dwell (ratio %0d, duty %0d)",
                                 now, m.present_ratio, c, m.r_count[c], m.u_count[c]));
          end else if (m.r_count[c] != 0) begin
            rmp_exempt_dwell++;
          end
          if (!(applied >= rmp_top || rmp_p <= applied || rmp_p < applied + h_gate)) begin
            rmp_port_dwell++;
            rmp_report($sformatf("cycle %0d: step to P %0d with core %0d at ratio %0d below P %0d by HYST %0d or more",
                                 now, m.present_ratio, c, applied, rmp_p, h_gate));
          end
        end
        tb_checks++;
        rmp_p = m.present_ratio;
        for (int c = 0; c < NUM_CORES; c++) if (m.t_ratio[c] > rmp_target[c]) rmp_h[c] = h_gate;
      end
      for (int c = 0; c < NUM_CORES; c++) rmp_target[c] = m.t_ratio[c];
    end
  end

  // Starts the monitor with the model caught up with the ports.
  task automatic rmp_watch(input int step, input int top, input int spacing);
    brk_model_catch_up();
    rmp_step = rmp_max(step, 1);
    rmp_top = top;
    rmp_spacing = spacing;
    foreach (rmp_h[c]) begin
      rmp_h[c] = sb.model.hyst;
      rmp_target[c] = sb.model.t_ratio[c];
    end
    rmp_p = sb.model.present_ratio;
    rmp_reports = 0;
    rmp_steps = 0;
    rmp_model_dwell = 0;
    rmp_exempt_dwell = 0;
    rmp_port_dwell = 0;
    rmp_largest_rise = 0;
    rmp_largest_bound = 0;
    rmp_rise_core = -1;
    rmp_rise_at = 0;
    foreach (rmp_last_rise[c]) rmp_last_rise[c] = 0;
    rmp_closest = '1;
    rmp_closest_core = -1;
    rmp_closest_at = 0;
    rmp_off_tick = 0;
    rmp_gate_was = sb.model.gate_now;
    rmp_open_at = sb.model.now;
    rmp_open_to_step = '1;
    for (int k = 0; k < RMP_DEPTH; k++) rmp_hyst[k] = sb.model.hyst;
    rmp_seen = sb.model.now;
    rmp_watching = 1'b1;
  endtask

  task automatic rmp_unwatch(input string label);
    brk_model_catch_up();
    rmp_watching = 1'b0;
    if (rmp_reports > 10)
      tb_fail($sformatf("%s: %0d further ramp reports not listed", label, rmp_reports - 10));
  endtask

  // BRAKE_RAMP_DWELL
  task automatic rmp_brake(input int ticks, input string label);
    u_pwrbrk.hold_low();
    wait_cycles(ticks * RMP_TICK);
    tb_check(brk_ratios_are(8), $sformatf("%s: cores not at the brake's ratio 8", label));
    brk_check_hw_state(1'b1, 1'b0, {label, " in force"});
  endtask

  task automatic rmp_dwell_report(input string label, input int expect_steps);
    tb_check(rmp_steps == expect_steps,
             $sformatf("%s: %0d steps, %0d expected", label, rmp_steps, expect_steps));
    tb_check(rmp_model_dwell == 0 && rmp_port_dwell == 0,
             $sformatf("%s: %0d steps over a model dwell count, %0d over a port ratio still counting",
                       label, rmp_model_dwell, rmp_port_dwell));
    tb_check(rmp_largest_rise > 0, $sformatf("%s: no core rose during the ramp", label));
    tb_info($sformatf("%s: largest rise %0d on core %0d in cycle %0d", label, rmp_largest_rise,
                      rmp_rise_core, rmp_rise_at));
    tb_info($sformatf("%s: %0d core steps over a ratio dwell below P by the own cap", label,
                      rmp_exempt_dwell));
    tb_measure($sformatf("brake_ramp_dwell %s largest rise of an applied ratio", label),
               rmp_largest_rise, rmp_largest_bound, "ratio units");
  endtask

  task automatic brake_ramp_dwell();
    int waited;
    brk_begin();
    // The planes stay at point 15, so every rise comes from D alone.
    reg_write(REG_DVFS_HOLD, 32'd60000);
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd4250});
    reg_write(REG_BRAKE_RAMP, brk_ramp(1, 4, 4));
    brk_commit();

    // STEP 4 BEHIND A LONG DWELL
    rmp_brake(100, "STEP 4");
    rmp_watch(4, RMP_TOP, 0);
    u_pwrbrk.hold_high();
    brk_wait_idle(RMP_TOP, 500_000, "STEP 4");
    rmp_unwatch("STEP 4");
    rmp_dwell_report("STEP 4", brk_steps_needed(8, 16, 4, 4));

    // HYST 100 UNTIL P REACHES 104, THEN HYST 1
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd100, 16'd4250});
    reg_write(REG_BRAKE_RAMP, brk_ramp(1, 8, 4));
    brk_commit();
    rmp_brake(100, "HYST 100");
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd4250});
    rmp_watch(8, RMP_TOP, 0);
    u_pwrbrk.hold_high();
    waited = 0;
    while (sb.model.present_ratio < 96 && waited < 100_000) begin
      @(negedge clk);
      waited++;
    end
    // The commit lands at the next tick, which steps P from 96 to 104.
    brk_commit();
    brk_model_catch_up();
    tb_check(sb.model.present_ratio == 104 && sb.model.hyst == 1,
             $sformatf("HYST 100: P %0d and HYST %0d after the commit, 104 and 1 expected",
                       sb.model.present_ratio, sb.model.hyst));
    brk_wait_idle(RMP_TOP, 300_000, "HYST 100");
    rmp_unwatch("HYST 100");
    rmp_dwell_report("HYST 100", brk_steps_needed(8, 16, 8, 4));
    tb_check(rmp_largest_rise == 104 - 8,
             $sformatf("HYST 100: largest rise %0d, the cores should go from 8 to 104",
                       rmp_largest_rise));
    sb_finish("brake_ramp_dwell");
  endtask

  // BRAKE_RAMP_SPACING
  localparam int RMP_WIDE_TOP = 8 + 16 * 15;  // point 15 of the spacing table
  localparam int RMP_SPACING_TICK = 425;
  localparam int RMP_SPACING_PERIOD = 10;
  localparam int RMP_SLEW = 512;  // 8 VID steps settle in about 4,100 cycles

  task automatic rmp_spacing_case(input int dwell);
    int waited;
    bit lowered;
    int closed_before;
    string label;
    label = $sformatf("DWELL %0d", dwell);
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'(dwell)});
    brk_commit();

    // BRAKE UNTIL EVERY PLANE IS AT POINT 0
    u_vr.set_slew(2);
    u_pwrbrk.hold_low();
    waited = 0;
    lowered = 1'b0;
    while (!lowered && waited < 40 * RMP_SPACING_TICK) begin
      @(negedge clk);
      waited++;
      lowered = m_vr_req === '0;
      for (int z = 0; z < NUM_PLANES; z++) if (u_vr.vid_of(z) != 'h40) lowered = 1'b0;
    end
    tb_check(lowered, $sformatf("%s: planes not lowered to point 0 during the brake", label));
    wait_cycles(2 * RMP_SPACING_TICK);
    tb_check(brk_ratios_are(8), $sformatf("%s: cores not at the brake's ratio 8", label));

    // RELEASE WITH A SLOW REGULATOR
    u_vr.set_slew(RMP_SLEW);
    rmp_watch(8, RMP_WIDE_TOP, (RMP_SPACING_PERIOD - 1) * RMP_SPACING_TICK);
    closed_before = sb.model.gate_closed_ticks;
    u_pwrbrk.hold_high();
    brk_wait_idle(RMP_WIDE_TOP, 900_000, label);
    rmp_unwatch(label);
    u_vr.set_slew(2);

    tb_check(rmp_steps == brk_steps_needed(8, 16, 8, 4),
             $sformatf("%s: %0d steps, %0d expected", label, rmp_steps, brk_steps_needed(8, 16, 8, 4)));
    tb_check(rmp_off_tick == 0, $sformatf("%s: %0d steps away from a tick", label, rmp_off_tick));
    tb_check(rmp_open_to_step >= (RMP_SPACING_PERIOD - 1) * RMP_SPACING_TICK,
             $sformatf("%s: a step %0d cycles after the gate opened, at least %0d", label,
                       rmp_open_to_step, (RMP_SPACING_PERIOD - 1) * RMP_SPACING_TICK));
    tb_check(sb.model.gate_closed_ticks > closed_before,
             $sformatf("%s: the gate never closed at a tick", label));
    tb_check(rmp_closest_core >= 0, $sformatf("%s: no core rose twice", label));
    tb_info($sformatf("%s: %0d ticks with the gate closed, closest rises on core %0d ending in cycle %0d, fewest %0d cycles from the gate opening to a step",
                      label, sb.model.gate_closed_ticks - closed_before, rmp_closest_core,
                      rmp_closest_at, rmp_open_to_step));
    tb_checks++;
    $display("MEASURE brake_ramp_spacing %s closest rises of one core = %0d cycles (at least %0d)",
             label, rmp_closest, rmp_spacing);
  endtask

  task automatic brake_ramp_spacing();
    brk_begin();
    reg_write(REG_TIMEBASE, {16'd1, 16'(RMP_SPACING_TICK)});
    for (int i = 0; i < 16; i++) reg_write(reg_vf_point(i), {16'd0, 8'(8 + 16 * i), 8'(8'h40 + 8 * i)});
    reg_write(REG_BRAKE_RAMP, brk_ramp(RMP_SPACING_PERIOD, 8, 4));
    reg_write(REG_DVFS_HOLD, 32'd1);
    reg_write(REG_DVFS_TIMEOUT, 32'd100);
    brk_commit();
    brk_wait_idle(RMP_WIDE_TOP, 40_000, "new table");
    rmp_spacing_case(1);
    rmp_spacing_case(425);
    sb_finish("brake_ramp_spacing");
  endtask

  // BRAKE_CLOCK_STUCK
  localparam int RMP_STUCK_CORE = 5;

  // Waits until every core of plane 0 runs at the boot ratio and every other
  // core at the ratio for 64 cycles in a row.
  task automatic rmp_wait_split(input int ratio, input int limit, input string why);
    int quiet, waited;
    quiet = 0;
    waited = 0;
    while (quiet < 64 && waited <= limit) begin
      bit split;
      @(negedge clk);
      waited++;
      split = 1'b1;
      for (int c = 0; c < NUM_CORES; c++)
        if (m_clk_ratio[c*8+:8] !== 8'((c < NUM_CORES / NUM_PLANES) ? 8 : ratio)) split = 1'b0;
      if (split) quiet++;
      else quiet = 0;
    end
    tb_check(quiet >= 64, $sformatf("%s: plane 0 not at 8 and the rest at %0d after %0d cycles", why,
                                    ratio, limit));
  endtask

  task automatic rmp_check_plane_state(input int z, input int state, input string why);
    bit [31:0] data;
    reg_read(reg_plane_state(z), data);
    tb_check(int'(data[27:24]) == state && sb.model.pl_state[z] == state,
             $sformatf("%s: plane %0d state %0d, model %0d, expected %0d", why, z, data[27:24],
                       sb.model.pl_state[z], state));
  endtask

  // Core 5 never acknowledges, so plane 0 never leaves its boot wait and its
  // ceiling can still rise.
  task automatic brake_clock_stuck();
    int expect_ratio;
    u_clkgen.hold_ack_low(RMP_STUCK_CORE, 1'b1);
    do_reset(8);
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, {16'd1, 16'(RMP_TICK)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd425});
    brk_vf_table();
    reg_write(REG_BRAKE_RAMP, brk_ramp(1, 32, 4));
    brk_commit();
    rmp_wait_split(RMP_TOP, 20_000, "boot with core 5 unacknowledged");
    rmp_check_plane_state(0, DV_BOOT_WAIT, "before the brake");

    rmp_brake(20, "brake of 20 ticks");
    rmp_watch(32, RMP_TOP, 0);
    u_pwrbrk.hold_high();
    wait_cycles(200 * RMP_TICK);
    rmp_unwatch("ramp");

    // ONE STEP, THEN A CLOSED GATE
    expect_ratio = 8 + 32;
    tb_check(rmp_steps == 1, $sformatf("ramp took %0d steps, 1 expected", rmp_steps));
    tb_check(sb.model.brake_ramp && sb.model.present_ratio == expect_ratio &&
             sb.model.present_duty == 16 + 4,
             $sformatf("model %s, P %0d and Q 20 expected", brk_state_text(), expect_ratio));
    brk_check_hw_state(1'b0, 1'b1, "after the first step");
    rmp_check_plane_state(0, DV_BOOT_WAIT, "after the first step");
    rmp_wait_split(expect_ratio, 1000, "after the first step");
    tb_check(rmp_model_dwell == 0 && rmp_port_dwell == 0, "a step came while a core counted a dwell");
    sb_finish("brake_clock_stuck");
  endtask

  // BRAKE_GATE_OWN_CAP
  localparam int GATE_TICK = 64;
  localparam int GATE_DWELL = 96;       // longer than a tick, shorter than two
  localparam int GATE_P = 136;
  localparam int GATE_PERIOD = 2;
  localparam int GATE_STEP = 16;
  localparam int GATE_RISING_CORE = 1;  // own cap below P, raised every tick
  localparam int GATE_LATE_CORE = 2;    // own cap raised to P, must be waited for
  localparam int GATE_RISING_START = 60;
  localparam int GATE_LATE_START = 40;
  localparam int GATE_LATE_AFTER = 3;   // steps before the late core's raise
  localparam int GATE_MOST_TICKS = 60;   // keeps the rising core's cap below P

  // A lift reaches m_clk_ratio DWELL + 2 cycles after its tick, and the gate
  // sees the catch-up bit 2 (small) or 3 (large) cycles later, so a tick
  // closer than this to the lift still finds the core in its dwell.
  localparam int GATE_REACH = GATE_DWELL + 6;

  bit gate_watching = 1'b0;
  longint unsigned gate_rises[$];  // cycles in which core 0's ratio rose
  int gate_last_ratio;
  longint unsigned gate_first_tick;
  int gate_rising_active;          // rising core's cap active since the last tick
  int gate_rising_dwells;          // ticks at which the rising core was below it

  // Runs as a child of the test, not as a static process, so that the
  // random seeds of the processes declared after it stay as they were.
  task automatic gate_monitor();
    while (gate_watching) begin
      int ratio;
      @(posedge clk);
      ratio = int'(m_clk_ratio[7:0]);
      if (ratio > gate_last_ratio) gate_rises.push_back(cycle);
      gate_last_ratio = ratio;
      if (cycle > gate_first_tick && (cycle + 3 - gate_first_tick) % GATE_TICK == 0 &&
          int'(m_clk_ratio[GATE_RISING_CORE*8+:8]) < gate_rising_active)
        gate_rising_dwells++;
    end
  endtask

  function automatic bit gate_in_dwell(input int ticks_since_lift);
    return ticks_since_lift >= 1 && ticks_since_lift * GATE_TICK < GATE_REACH;
  endfunction

  // Ramp ticks (1 for the first tick of the ramp) of every step, from the
  // ramp gate's rule: every core but the rising one follows P, and the late
  // core is lifted at its commit tick unless a step there takes P above it.
  // The brake holds the cores that follow P until each step, so their hold
  // bits stay set through the dwell, and the gate waits for them also after
  // the step that takes P above the ratio of point 15.
  function automatic void gate_expected_steps(input int late_tick, input int late_cap,
                                              output int steps[$]);
    int p, count, last_step;
    bit late_lifted;
    p = GATE_P;
    count = 0;
    last_step = -100;
    late_lifted = 1'b0;
    steps.delete();
    for (int k = 1; k <= GATE_MOST_TICKS && p < 255; k++) begin
      bit open;
      open = !gate_in_dwell(k - last_step) && !(late_lifted && gate_in_dwell(k - late_tick));
      if (open) begin
        count++;
        if (count == GATE_PERIOD) begin
          p = brk_min(255, p + GATE_STEP);
          count = 0;
          last_step = k;
          steps.push_back(k);
        end
      end else begin
        count = 0;
      end
      if (k == late_tick) late_lifted = late_cap >= p;
    end
  endfunction

  function automatic bit gate_same(input int a[$], input int b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string gate_text(input int ticks[$]);
    string text;
    text = "";
    foreach (ticks[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", ticks[i])};
    return text;
  endfunction

  task automatic gate_commit_at(output longint unsigned boundary);
    checked_write(REG_COMMIT, 32'h1);
    boundary = longint'(regs.next_boundary(longint'(apb_drv.last_access_edge)));
  endtask

  task automatic brake_gate_own_cap();
    longint unsigned boundary, release_tick;
    bit [31:0] data;
    int expected[$], without_late[$], seen[$];
    int rising_cap, late_tick, late_cap, end_tick, last_ramp_tick, ramp_tick;
    bit ended;

    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'(GATE_TICK)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'(GATE_DWELL)});
    brk_vf_table();
    // The planes stay at point 15, so the ceiling never holds a core back.
    reg_write(REG_DVFS_HOLD, 32'd60000);
    reg_write(REG_BRAKE_CAP, brk_cap(GATE_P, 32));
    reg_write(REG_BRAKE_RAMP, brk_ramp(GATE_PERIOD, GATE_STEP, 4));
    gate_commit_at(boundary);
    wait_edge(boundary + 2);
    brk_wait_idle(RMP_TOP, 40000, "boot to the top point");
    tb_check(GATE_REACH + 16 <= 2 * GATE_TICK && GATE_TICK + 16 <= GATE_REACH,
             "the dwell must end between the first and the second tick after a lift");

    // OWN CAPS BELOW P
    reg_write(reg_sw_cap(GATE_RISING_CORE), brk_cap(GATE_RISING_START, 32));
    reg_write(reg_sw_cap(GATE_LATE_CORE), brk_cap(GATE_LATE_START, 32));
    gate_commit_at(boundary);
    wait_edge(boundary + 2);
    u_pwrbrk.hold_low();
    wait_cycles(8 * GATE_TICK);
    for (int c = 0; c < NUM_CORES; c++) begin
      int want;
      want = (c == GATE_RISING_CORE) ? GATE_RISING_START :
             (c == GATE_LATE_CORE) ? GATE_LATE_START : GATE_P;
      tb_check(int'(m_clk_ratio[c*8+:8]) == want,
               $sformatf("core %0d at ratio %0d under the brake, %0d expected", c,
                         m_clk_ratio[c*8+:8], want));
    end

    // RELEASE IN MID-TICK
    // The brake leaves force about W + 3 cycles after the line, well before
    // the next tick, which is the ramp's first.
    release_tick = longint'(regs.next_boundary(longint'(cycle) + 2));
    wait_edge(release_tick + 8);
    gate_rises.delete();
    gate_last_ratio = int'(m_clk_ratio[7:0]);
    gate_first_tick = release_tick + GATE_TICK;
    gate_rising_active = GATE_RISING_START;
    gate_rising_dwells = 0;
    gate_watching = 1'b1;
    fork
      gate_monitor();
    join_none
    u_pwrbrk.hold_high();

    // ONE RATIO UNIT A TICK ON THE RISING CORE
    rising_cap = GATE_RISING_START;
    late_tick = 0;
    late_cap = GATE_P + GATE_LATE_AFTER * GATE_STEP;
    end_tick = 0;
    last_ramp_tick = 0;
    ended = 1'b0;
    do begin
      bit late_now;
      rising_cap++;
      reg_write(reg_sw_cap(GATE_RISING_CORE), brk_cap(rising_cap, 32));
      late_now = late_tick == 0 && gate_rises.size() >= GATE_LATE_AFTER;
      if (late_now) reg_write(reg_sw_cap(GATE_LATE_CORE), brk_cap(late_cap, 32));
      gate_commit_at(boundary);
      ramp_tick = int'((boundary - gate_first_tick) / GATE_TICK) + 1;
      tb_check((boundary - gate_first_tick) % GATE_TICK == 0,
               $sformatf("commit boundary %0d is not a tick", boundary));
      if (late_now) late_tick = ramp_tick;
      wait_edge(boundary + 2);
      gate_rising_active = rising_cap;
      reg_read(REG_HW_STATE, data);
      if (!data[HW_BRAKE_RAMP]) begin
        ended = 1'b1;
        end_tick = ramp_tick;
      end else begin
        last_ramp_tick = ramp_tick;
        wait_edge(boundary + 40);
      end
    end while (!ended && ramp_tick < GATE_MOST_TICKS);
    gate_watching = 1'b0;
    @(posedge clk);

    // STEPS AGAINST THE GATE RULE
    gate_expected_steps(late_tick, late_cap, expected);
    gate_expected_steps(0, 0, without_late);
    foreach (gate_rises[i]) begin
      longint unsigned step_at;
      step_at = gate_rises[i] - GATE_DWELL - 2;
      tb_check(step_at >= gate_first_tick && (step_at - gate_first_tick) % GATE_TICK == 0,
               $sformatf("core 0 rose in cycle %0d, %0d cycles after no tick", gate_rises[i],
                         GATE_DWELL + 2));
      seen.push_back(int'((step_at - gate_first_tick) / GATE_TICK) + 1);
    end
    tb_info($sformatf("late core raised to %0d at ramp tick %0d; steps seen at ticks %s, expected %s",
                      late_cap, late_tick, gate_text(seen), gate_text(expected)));
    tb_check(late_tick > 0 && !gate_same(expected, without_late),
             "the late core's raise did not come where the gate has to wait for it");
    tb_check(ended, $sformatf("the ramp did not end within %0d ticks", GATE_MOST_TICKS));
    tb_check(expected.size() == brk_steps_needed(GATE_P, 32, GATE_STEP, 4),
             "expected step count differs from the caps");
    // The last step lifts P from 248 to 255 above the ceiling of 241, so it
    // shows only in BRAKE_RAMP.
    tb_check(seen.size() == expected.size() - 1,
             $sformatf("%0d steps reached core 0, %0d expected", seen.size(), expected.size() - 1));
    foreach (seen[i])
      if (i < expected.size())
        tb_check(seen[i] == expected[i],
                 $sformatf("step %0d at ramp tick %0d, %0d expected", i + 1, seen[i], expected[i]));
    if (ended && expected.size() > 0)
      tb_check(expected[$] > last_ramp_tick && expected[$] <= end_tick,
               $sformatf("ramp ended between ticks %0d and %0d, last step expected at tick %0d",
                         last_ramp_tick, end_tick, expected[$]));
    tb_check(gate_rising_dwells * 2 >= end_tick,
             $sformatf("the rising core counted a dwell at only %0d of %0d ticks",
                       gate_rising_dwells, end_tick));
    tb_check(int'(m_clk_ratio[GATE_LATE_CORE*8+:8]) == late_cap,
             $sformatf("late core at %0d after the ramp, %0d expected",
                       m_clk_ratio[GATE_LATE_CORE*8+:8], late_cap));
    $display("MEASURE brake_gate_own_cap ramp seen ended at tick %0d, last step expected at tick %0d",
             end_tick, expected.size() > 0 ? expected[$] : 0);
    tb_info($sformatf("rising core in a dwell at %0d ticks, its cap at %0d", gate_rising_dwells,
                      rising_cap));
    tb_info($sformatf("brake_gate_own_cap ran %0d cycles", cycle));
    sb_finish("brake_gate_own_cap");
  endtask
