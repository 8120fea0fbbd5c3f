  // BRAKE_DUTY_HIGH
  // This file is included ahead of test_brake.svh, so it keeps its own
  // constants and calls the brake helpers only as tasks and functions, which
  // may be declared later in the module.
  localparam int DUTY_HIGH_TICK = 16;
  localparam int DUTY_HIGH_TOP = 16 + 15 * 15;  // ratio of point 15
  localparam int DUTY_HIGH_WIDTH = 4;           // BRAKE_FILTER.ASSERT_WIDTH at reset
  localparam int DUTY_HIGH_LIMIT = 400_000;

  // RAMP MONITOR
  // While armed, no core's ratio may fall, and no core may lose an enabled
  // slot that it had one frame before. The slots of a lower duty are a subset
  // of those of a higher one, so a duty that never falls passes the second
  // check at SLOT_CYCLES 1. The monitor is forked from the test, because a new
  // static process ahead of the brake group would move the group's seed.
  bit duty_high_watch = 1'b0;
  int duty_high_ratio_falls = 0;
  int duty_high_enable_falls = 0;

  task automatic duty_high_monitor();
    bit [7:0] last_ratio[NUM_CORES];
    bit enable_history[NUM_CORES][32];
    int watched;
    watched = 0;
    while (duty_high_watch) begin
      @(negedge clk);
      for (int c = 0; c < NUM_CORES; c++) begin
        bit [7:0] ratio;
        ratio = m_clk_ratio[c*8+:8];
        if (watched > 0 && ratio < last_ratio[c]) begin
          if (duty_high_ratio_falls == 0)
            tb_info($sformatf("cycle %0d: core %0d ratio fell from %0d to %0d in the ramp", cycle,
                              c, last_ratio[c], ratio));
          duty_high_ratio_falls++;
        end
        if (watched >= 32 && enable_history[c][watched%32] && !core_clk_en[c]) begin
          if (duty_high_enable_falls == 0)
            tb_info($sformatf("cycle %0d: core %0d lost an enabled slot in the ramp", cycle, c));
          duty_high_enable_falls++;
        end
        last_ratio[c] = ratio;
        enable_history[c][watched%32] = core_clk_en[c];
      end
      watched++;
    end
  endtask

  task automatic duty_high_watch_start();
    duty_high_ratio_falls = 0;
    duty_high_enable_falls = 0;
    duty_high_watch = 1'b1;
    fork
      duty_high_monitor();
    join_none
  endtask

  task automatic duty_high_watch_stop();
    duty_high_watch = 1'b0;
    @(negedge clk);
  endtask

  // CHECKS
  function automatic string duty_high_state();
    return $sformatf("P %0d Q %0d field duty %0d in force %0b ramp %0b", sb.model.present_ratio,
                     sb.model.present_duty, sb.model.brake_cap_duty, sb.model.brake_in_force,
                     sb.model.brake_ramp);
  endfunction

  task automatic duty_high_check_caps(input int ratio, input int duty, input string why);
    brk_model_catch_up();
    tb_check(sb.model.present_ratio == ratio && sb.model.present_duty == duty,
             $sformatf("%s: model %s, P %0d and Q %0d expected", why, duty_high_state(), ratio,
                       duty));
  endtask

  // Two frames of 32 cycles at SLOT_CYCLES 1, each of which must hold exactly
  // `duty` enabled cycles on every core.
  task automatic duty_high_check_frames(input int duty, input string why);
    int count[NUM_CORES][2];
    int wrong;
    for (int c = 0; c < NUM_CORES; c++) count[c] = '{0, 0};
    for (int n = 0; n < 64; n++) begin
      @(negedge clk);
      for (int c = 0; c < NUM_CORES; c++) count[c][n/32] += core_clk_en[c];
    end
    wrong = 0;
    for (int c = 0; c < NUM_CORES; c++)
      for (int f = 0; f < 2; f++)
        if (count[c][f] != duty) begin
          if (wrong == 0)
            tb_info($sformatf("%s: core %0d frame %0d has %0d enabled cycles", why, c, f,
                              count[c][f]));
          wrong++;
        end
    tb_check(wrong == 0, $sformatf("%s: %0d frames without %0d enabled cycles", why, wrong, duty));
  endtask

  task automatic duty_high_commit_cap(input int ratio, input int duty);
    reg_write(REG_BRAKE_CAP, brk_cap(ratio, duty));
    brk_commit();
  endtask

  // IDLE COMMIT
  task automatic duty_high_idle_commit(input int ratio, input int duty);
    string label;
    label = $sformatf("idle commit of %0d and %0d", ratio, duty);
    duty_high_commit_cap(ratio, duty);
    brk_hold_still(DUTY_HIGH_TOP, 200, label);
    tb_check(!sb.model.brake_busy, $sformatf("%s: model %s, brake idle expected", label,
                                             duty_high_state()));
    duty_high_check_caps(255, 32, label);
    brk_check_hw_state(1'b0, 1'b0, label);
  endtask

  // FALL WITH A DUTY FIELD ABOVE 32
  // The field acts as 32, so the ratio falls to its cap and no clock stops.
  task automatic duty_high_fall(input int ratio, input int duty);
    string label;
    int steps_before;
    label = $sformatf("fall with caps %0d and %0d", ratio, duty);
    duty_high_idle_commit(ratio, duty);
    tb_check(sb.model.brake_cap_duty == 32,
             $sformatf("%s: model takes the duty field as %0d", label, sb.model.brake_cap_duty));

    u_pwrbrk.hold_low();
    ps_observe(DUTY_HIGH_WIDTH + 8 + PS_TAIL, '1, ratio, 32, DUTY_HIGH_WIDTH + 8, label);
    duty_high_check_caps(ratio, 32, label);
    brk_check_hw_state(1'b1, 1'b0, label);
    duty_high_check_frames(32, label);

    steps_before = sb.model.ramp_steps;
    u_pwrbrk.hold_high();
    wait_cycles(40 + DUTY_HIGH_TICK);
    brk_check_hw_state(1'b0, 1'b1, {label, ", ramp"});
    brk_wait_idle(DUTY_HIGH_TOP, DUTY_HIGH_LIMIT, {label, ", ramp"});
    brk_check_hw_state(1'b0, 1'b0, {label, ", after the ramp"});
    tb_check(sb.model.ramp_steps - steps_before == brk_steps_needed(ratio, duty, 16, 2),
             $sformatf("%s: ramp took %0d steps, %0d expected", label,
                       sb.model.ramp_steps - steps_before, brk_steps_needed(ratio, duty, 16, 2)));
  endtask

  // RAISES IN FORCE, TIED FIELDS IN THE RAMP
  // The brake holds caps of 24 and 16. Commits of 33 and 63 raise the duty
  // field and must leave Q at 16. In the ramp, 63 to 33, 33 to 32 and 32 to
  // 33 all keep the field's value of 32, so none of them may lower P or Q.
  task automatic duty_high_commits(input int tick_cycles, input int period, input int step,
                                  input int duty_step);
    string label;
    int steps_before;
    int raises[2];
    int ramp_duties[3];
    label = $sformatf("TICK_CYCLES %0d", tick_cycles);
    raises = '{33, 63};
    ramp_duties = '{33, 32, 33};
    reg_write(REG_TIMEBASE, {16'd1, 16'(tick_cycles)});
    reg_write(REG_BRAKE_RAMP, brk_ramp(period, step, duty_step));
    duty_high_commit_cap(24, 16);
    brk_wait_idle(DUTY_HIGH_TOP, 4000, label);

    u_pwrbrk.hold_low();
    ps_observe(DUTY_HIGH_WIDTH + 8 + PS_TAIL, '1, 24, 16, DUTY_HIGH_WIDTH + 8,
               {label, " fall with caps 24 and 16"});
    duty_high_check_caps(24, 16, {label, " in force"});

    // RAISES DURING THE BRAKE
    foreach (raises[i]) begin
      string step_label;
      step_label = $sformatf("%s raise to %0d in force", label, raises[i]);
      duty_high_commit_cap(24, raises[i]);
      duty_high_check_caps(24, 16, step_label);
      brk_check_hw_state(1'b1, 1'b0, step_label);
      brk_hold_ratio(24, 40, step_label);
      duty_high_check_frames(16, step_label);
    end

    // COMMITS DURING THE RAMP
    brk_model_catch_up();
    steps_before = sb.model.ramp_steps;
    duty_high_watch_start();
    u_pwrbrk.hold_high();
    foreach (ramp_duties[i]) begin
      int p_before, q_before;
      string step_label;
      step_label = $sformatf("%s ramp commit of %0d", label, ramp_duties[i]);
      while (sb.model.ramp_steps - steps_before < 2 * i + 1 && sb.model.brake_busy) @(negedge clk);
      p_before = sb.model.present_ratio;
      q_before = sb.model.present_duty;
      tb_check(sb.model.brake_ramp && q_before < 32,
               $sformatf("%s: model %s before the commit, a ramp with Q below 32 expected",
                         step_label, duty_high_state()));
      duty_high_commit_cap(24, ramp_duties[i]);
      brk_model_catch_up();
      tb_check(sb.model.brake_ramp && sb.model.present_ratio >= p_before &&
               sb.model.present_duty >= q_before,
               $sformatf("%s: model %s after the commit, P %0d and Q %0d before", step_label,
                         duty_high_state(), p_before, q_before));
      brk_check_hw_state(1'b0, 1'b1, step_label);
      tb_info($sformatf("%s: P %0d Q %0d before, %s after", step_label, p_before, q_before,
                        duty_high_state()));
    end
    brk_wait_idle(DUTY_HIGH_TOP, DUTY_HIGH_LIMIT, {label, " ramp"});
    duty_high_watch_stop();
    brk_check_hw_state(1'b0, 1'b0, {label, " after the ramp"});
    tb_check(sb.model.ramp_steps - steps_before == brk_steps_needed(24, 16, step, duty_step),
             $sformatf("%s: ramp took %0d steps, %0d expected", label,
                       sb.model.ramp_steps - steps_before, brk_steps_needed(24, 16, step, duty_step)));
    tb_check(duty_high_ratio_falls == 0 && duty_high_enable_falls == 0,
             $sformatf("%s: %0d ratio falls and %0d lost enabled slots in the ramp", label,
                       duty_high_ratio_falls, duty_high_enable_falls));
  endtask

  // A TIED DUTY FIELD WITH THE GATE OPEN
  // At TICK_CYCLES 4 the gate's hold-off after a change of P or Q reaches
  // the next tick. A commit of 63 to 33 changes neither, so the gate must
  // stay open, and the cores must show the model's next step at edge
  // DWELL + 2 of its boundary, checked with 3 cycles of slack at DWELL 1.
  task automatic duty_high_open_gate();
    string label;
    int steps_before, ratio;
    longint unsigned boundary;
    bit seen;
    label = "duty field 63 to 33 with the gate open at TICK_CYCLES 4";
    reg_write(REG_TIMEBASE, {16'd1, 16'd4});
    reg_write(REG_BRAKE_RAMP, brk_ramp(4, 8, 1));
    duty_high_commit_cap(24, 63);
    u_pwrbrk.hold_low();
    brk_wait_ratio(24, DUTY_HIGH_WIDTH + 40, label);
    reg_write(REG_BRAKE_CAP, brk_cap(24, 33));
    u_pwrbrk.hold_high();

    // Commit at the tick after the first period boundary
    brk_model_catch_up();
    repeat (100) if (!sb.model.brake_ramp) @(negedge clk);
    steps_before = sb.model.ramp_steps;
    while (sb.model.brake_ramp && !(sb.model.ramp_steps > steps_before && sb.model.gate_now &&
                                    sb.model.ramp_count == 1))
      @(negedge clk);
    tb_check(sb.model.brake_ramp && sb.model.ramp_steps > steps_before,
             $sformatf("%s: model %s before the commit, a ramp after its first step expected", label,
                       duty_high_state()));
    steps_before = sb.model.ramp_steps;
    brk_commit();

    // Next step at the ports
    while (sb.model.ramp_steps == steps_before && sb.model.brake_ramp) @(negedge clk);
    boundary = sb.model.now;
    ratio = sb.model.present_ratio;
    tb_check(sb.model.ramp_steps == steps_before + 1,
             $sformatf("%s: model %s, a step after the commit expected", label, duty_high_state()));
    seen = 1'b0;
    while (!seen && cycle <= boundary + 6) begin
      @(negedge clk);
      seen = brk_ratios_are(ratio);
    end
    tb_check(seen, $sformatf("%s: cores not at the stepped ratio %0d by cycle %0d, boundary in cycle %0d",
                             label, ratio, boundary + 6, boundary));
    tb_info($sformatf("%s: boundary in cycle %0d, cores at ratio %0d in cycle %0d", label, boundary,
                      ratio, cycle));
    brk_wait_idle(DUTY_HIGH_TOP, DUTY_HIGH_LIMIT, label);
    reg_write(REG_TIMEBASE, {16'd1, 16'(DUTY_HIGH_TICK)});
    brk_commit();
  endtask

  task automatic brake_duty_high();
    brk_begin(DUTY_HIGH_TICK, 1);
    // The planes must keep their voltage, so the hold never runs out.
    reg_write(REG_DVFS_HOLD, 32'd60000);
    reg_write(REG_DVFS_TIMEOUT, 32'd1000);
    reg_write(REG_BRAKE_RAMP, brk_ramp(10, 16, 2));
    brk_commit();

    duty_high_idle_commit(20, 63);
    duty_high_fall(20, 40);
    duty_high_fall(30, 63);
    duty_high_idle_commit(30, 40);
    duty_high_commits(DUTY_HIGH_TICK, 10, 16, 2);
    // At a tick of 4 cycles a gate hold-off started by a commit taken for a
    // lowering would reach the next tick and delay a step. The smaller steps
    // keep Q below 32 until the last ramp commit.
    duty_high_commits(4, 1, 8, 1);
    duty_high_open_gate();
    sb_finish("brake_duty_high");
  endtask
