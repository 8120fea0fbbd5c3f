// Assertions on one core's slice of the throttle resolver.
module kpu_resolve_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        stage2_en,
    input logic [ 7:0] ceiling,
    input logic        ceiling_top,
    input logic [ 7:0] top_cap,
    input logic [ 5:0] own_duty_cap,
    input logic        tick,
    input logic [ 7:0] shared_ratio,
    input logic [ 5:0] shared_duty,
    input logic [ 5:0] shared_duty_cause,
    input logic [15:0] dwell_last,
    input logic [ 7:0] hyst,
    input logic [ 7:0] droop_ratio,
    input logic        droop_heavy,
    input logic [ 7:0] power_ratio,
    input logic [ 7:0] sw_ratio,
    input logic [ 5:0] sw_duty,
    input logic        droop_skip,
    input logic [ 7:0] target_ratio,
    input logic [ 7:0] nodroop_target,
    input logic [ 5:0] target_duty,
    input logic [ 7:0] desired_ratio,
    input logic [ 7:0] nodroop_ratio,
    input logic [ 5:0] desired_duty,
    input logic [ 7:0] m_clk_ratio,
    input logic        m_clk_ack,
    input logic [ 5:0] core_duty,
    input logic        core_skip,
    input logic [10:0] core_cause,
    input logic        core_settled,
    input logic        hold,
    input logic        window,
    input logic [ 7:0] usable_ratio,
    input logic [ 7:0] brake_ratio,
    input logic        event_below_brake,
    input logic        caught_up_bit
);

  localparam int CauseDroop = 0;
  localparam int CauseThermtrip = 6;
  localparam int CauseCeiling = 7;
  localparam int SharedThermtrip = 3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  // A history register of depth n is only trusted once run reaches n, so no
  // check looks at a value from before the reset edge.
  logic [2:0] run;

  always_ff @(posedge clk) begin
    if (!rst_n) run <= '0;
    else if (run != '1) run <= run + 1'b1;
  end

  // HISTORY
  logic [7:0] ceiling_prev1, ceiling_prev2;
  logic [7:0] ratio_prev1, ratio_prev2, ratio_prev3;
  logic [7:0] desired_ratio_prev, target_ratio_prev, nodroop_target_prev;
  logic [5:0] desired_duty_prev, target_duty_prev;
  logic [7:0] shared_ratio_prev1, shared_ratio_prev2;
  logic [5:0] shared_duty_prev1, shared_duty_prev2;
  logic trip_prev1, trip_prev2;
  logic stage2_en_prev, droop_skip_prev, ack_prev;

  always_ff @(posedge clk) begin
    ceiling_prev1       <= ceiling;
    ceiling_prev2       <= ceiling_prev1;
    ratio_prev1         <= m_clk_ratio;
    ratio_prev2         <= ratio_prev1;
    ratio_prev3         <= ratio_prev2;
    desired_ratio_prev  <= desired_ratio;
    target_ratio_prev   <= target_ratio;
    nodroop_target_prev <= nodroop_target;
    desired_duty_prev   <= desired_duty;
    target_duty_prev    <= target_duty;
    shared_ratio_prev1  <= shared_ratio;
    shared_ratio_prev2  <= shared_ratio_prev1;
    shared_duty_prev1   <= shared_duty;
    shared_duty_prev2   <= shared_duty_prev1;
    trip_prev1          <= shared_duty_cause[SharedThermtrip];
    trip_prev2          <= trip_prev1;
    stage2_en_prev      <= stage2_en;
    droop_skip_prev     <= droop_skip;
    ack_prev            <= m_clk_ack;
  end

  // QUALIFYING STREAKS
  // Each streak counts the qualifying cycles up to and including this one
  // while the desired value stays put, and keeps the lowest target seen.
  logic [ 7:0] ratio_rise;
  logic        ratio_qualify;
  logic        duty_qualify;
  logic [16:0] dwell;
  logic [16:0] ratio_streak, ratio_streak_prev;
  logic [16:0] duty_streak, duty_streak_prev;
  logic [7:0] ratio_lowest, ratio_lowest_prev;
  logic [5:0] duty_lowest, duty_lowest_prev;

  assign ratio_rise = target_ratio - desired_ratio;
  assign ratio_qualify = stage2_en && (target_ratio > desired_ratio) &&
      ((ratio_rise >= hyst) || (&target_ratio));
  assign duty_qualify = stage2_en && (target_duty > desired_duty);
  assign dwell = {1'b0, dwell_last} + 17'd1;

  always_comb begin
    ratio_streak = '0;
    ratio_lowest = target_ratio;
    if (ratio_qualify) begin
      if (run != '0 && desired_ratio == desired_ratio_prev && ratio_streak_prev != '0) begin
        ratio_streak = ratio_streak_prev + 1'b1;
        if (ratio_lowest_prev < target_ratio) ratio_lowest = ratio_lowest_prev;
      end else begin
        ratio_streak = 17'd1;
      end
    end

    duty_streak = '0;
    duty_lowest = target_duty;
    if (duty_qualify) begin
      if (run != '0 && desired_duty == desired_duty_prev && duty_streak_prev != '0) begin
        duty_streak = duty_streak_prev + 1'b1;
        if (duty_lowest_prev < target_duty) duty_lowest = duty_lowest_prev;
      end else begin
        duty_streak = 17'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    ratio_streak_prev <= ratio_streak;
    ratio_lowest_prev <= ratio_lowest;
    duty_streak_prev  <= duty_streak;
    duty_lowest_prev  <= duty_lowest;
  end

  // APPLIED RATIO
  logic [7:0] applied;

  assign applied = (desired_ratio < ceiling_prev1) ? desired_ratio : ceiling_prev1;

  a_under_ceiling :
  assert property (run >= 1 |-> m_clk_ratio <= ceiling_prev1)
  else $error("m_clk_ratio %0d above the ceiling %0d", m_clk_ratio, ceiling_prev1);

  a_applied_is_min :
  assert property (run >= 1 |-> m_clk_ratio == applied)
  else $error("m_clk_ratio %0d, D %0d, ceiling %0d", m_clk_ratio, desired_ratio, ceiling_prev1);

  a_rise_has_reason :
  assert property (run >= 2 && m_clk_ratio > ratio_prev1
      |-> desired_ratio > desired_ratio_prev || ceiling_prev1 > ceiling_prev2)
  else $error("m_clk_ratio rose with neither D nor the ceiling rising");

  // DESIRED VALUES NEVER ABOVE THEIR TARGETS
  a_ratio_at_most_target :
  assert property (run >= 1 && stage2_en_prev |-> desired_ratio <= target_ratio_prev)
  else $error("D %0d above the target %0d", desired_ratio, target_ratio_prev);

  a_nodroop_at_most_target :
  assert property (run >= 1 && stage2_en_prev |-> nodroop_ratio <= nodroop_target_prev)
  else $error("no-droop D %0d above its target %0d", nodroop_ratio, nodroop_target_prev);

  a_duty_at_most_target :
  assert property (run >= 1 && stage2_en_prev |-> desired_duty <= target_duty_prev)
  else $error("DD %0d above the target duty %0d", desired_duty, target_duty_prev);

  // LOWER TARGETS TAKEN AT ONCE
  a_ratio_lowered_at_once :
  assert property (run >= 1 && stage2_en && target_ratio < desired_ratio
      |=> desired_ratio == target_ratio_prev)
  else $error("D %0d did not take the lower target %0d", desired_ratio, target_ratio_prev);

  a_duty_lowered_at_once :
  assert property (run >= 1 && stage2_en && target_duty < desired_duty
      |=> desired_duty == target_duty_prev)
  else $error("DD %0d did not take the lower target duty %0d", desired_duty, target_duty_prev);

  // RAISE RULE
  a_ratio_raise_after_dwell :
  assert property (ratio_streak < dwell && run >= 1 |=> desired_ratio <= desired_ratio_prev)
  else $error("D rose to %0d before a full dwell", desired_ratio);

  a_ratio_raise_on_time :
  assert property (ratio_streak >= dwell |=> desired_ratio == ratio_lowest_prev)
  else $error("D %0d after a full dwell, lowest target %0d", desired_ratio, ratio_lowest_prev);

  a_duty_raise_after_dwell :
  assert property (duty_streak < dwell && run >= 1 |=> desired_duty <= desired_duty_prev)
  else $error("DD rose to %0d before a full dwell", desired_duty);

  a_duty_raise_on_time :
  assert property (duty_streak >= dwell |=> desired_duty == duty_lowest_prev)
  else $error("DD %0d after a full dwell, lowest target %0d", desired_duty, duty_lowest_prev);

  // SHARED CAPS AND THERMTRIP
  // The chip and plane caps reach the slice already merged in stage 0. A
  // latched trip gives the shared duty 0, which is always at the target.
  a_shared_caps_hold :
  assert property (run >= 2 && stage2_en_prev
      |-> core_duty <= shared_duty_prev2 && m_clk_ratio <= shared_ratio_prev2)
  else $error("duty %0d or ratio %0d above the shared caps", core_duty, m_clk_ratio);

  a_trip_stops_clock :
  assert property (run >= 2 && trip_prev2 && stage2_en_prev
      |-> core_duty == 6'd0 && core_cause[CauseThermtrip])
  else $error("thermtrip left duty %0d and cause 0x%03h", core_duty, core_cause);

  // SKIP AND CAUSES
  a_skip_follows :
  assert property (run >= 1 |-> core_skip == droop_skip_prev)
  else $error("core_skip does not follow droop_skip");

  a_skip_cause :
  assert property (core_skip |-> core_cause[CauseDroop])
  else $error("skip without the droop cause");

  a_ceiling_cause :
  assert property (core_cause[CauseCeiling] == (m_clk_ratio < desired_ratio))
  else $error("ceiling cause disagrees with the applied ratio");

  // CLOCK GENERATOR ACKNOWLEDGE
  logic ratio_held;

  assign ratio_held = m_clk_ratio == ratio_prev1 && ratio_prev1 == ratio_prev2 &&
      ratio_prev2 == ratio_prev3;

  a_settled_after_window :
  assert property (core_settled |-> run >= 3 && ratio_held && ack_prev)
  else $error("core_settled inside the ignore window or without an acknowledge");

  a_settled_when_acked :
  assert property (run >= 3 && ratio_held && ack_prev |-> core_settled)
  else $error("core_settled low after an acknowledge outside the window");


  // EVENT HOLD
  // The own cap and the event flag are formed here from the stage 0
  // registers, and h two cycles later from the flag and the catch-up test
  // of the cycle before. The stage 0 top cap and own duty cap already hold
  // the plane's current caps that are own limits, so the shared minimum is
  // below the own cap only through an event (the resolver's cap checker
  // forms both from the ports).
  logic [7:0] own_cap, event_ratio, own_cap_prev1, own_cap_prev2;
  logic [5:0] own_duty;
  logic held, held_prev1, held_prev2;
  logic [7:0] hyst_prev;
  logic ceiling_top_prev, hold_prev, window_prev, tick_prev;

  always_comb begin
    own_cap = top_cap;
    if (power_ratio < own_cap) own_cap = power_ratio;
    if (sw_ratio < own_cap) own_cap = sw_ratio;
    own_duty = (own_duty_cap < sw_duty) ? own_duty_cap : sw_duty;
    event_ratio = shared_ratio;
    if (droop_heavy && droop_ratio < event_ratio) event_ratio = droop_ratio;
  end

  assign held = event_ratio < own_cap || shared_duty < own_duty;

  always_ff @(posedge clk) begin
    own_cap_prev1    <= own_cap;
    own_cap_prev2    <= own_cap_prev1;
    held_prev1       <= held;
    held_prev2       <= held_prev1;
    hyst_prev        <= hyst;
    ceiling_top_prev <= ceiling_top;
    hold_prev        <= hold;
    window_prev      <= window;
    tick_prev        <= tick;
  end

  // Caught up: the target of the cycle before does not count towards a
  // raise of this D, the duty target is met, and the applied ratio is D or
  // the ceiling cannot rise.
  logic [7:0] rise_left;
  logic caught_up;

  logic ratio_caught_up, duty_caught_up;

  assign rise_left = target_ratio_prev - desired_ratio;
  assign ratio_caught_up = !(target_ratio_prev > desired_ratio &&
      (rise_left >= hyst_prev || (&target_ratio_prev))) &&
      (m_clk_ratio == desired_ratio || ceiling_top_prev);
  assign duty_caught_up = target_duty_prev <= desired_duty;
  assign caught_up = ratio_caught_up && duty_caught_up;

  a_hold_on_event :
  assert property (run >= 2 && held_prev2 |-> hold)
  else $error("h clear while an event cap is below the own cap %0d", own_cap_prev2);

  a_hold_until_caught_up :
  assert property (run >= 2 && hold_prev && !caught_up |-> hold)
  else $error("h cleared before the core caught up (T %0d, D %0d, ratio %0d)",
              target_ratio_prev, desired_ratio, m_clk_ratio);

  a_hold_released :
  assert property (run >= 2 && hold_prev && caught_up && !held_prev2 |-> !hold)
  else $error("h still set after the core caught up");

  a_hold_has_reason :
  assert property (run >= 2 && hold |-> held_prev2 || hold_prev)
  else $error("h set with no event");

  a_usable_when_clear :
  assert property (!hold |-> usable_ratio == m_clk_ratio)
  else $error("usable ratio %0d differs from m_clk_ratio %0d with h clear", usable_ratio,
              m_clk_ratio);

  a_usable_when_held :
  assert property (run >= 2 && hold |-> usable_ratio == own_cap_prev2)
  else $error("usable ratio %0d, own cap %0d with h set", usable_ratio, own_cap_prev2);

  a_window :
  assert property (run >= 1 |-> window == (hold || (window_prev && !tick_prev)))
  else $error("window bit %0d, h %0d, tick %0d", window, hold, tick_prev);

  // RAMP GATE
  // The gate bit is the catch-up test without the event term of h, with the
  // ratio terms waived while the own cap behind the target is below P and h
  // of the same cycle is clear, and cleared while another event holds the
  // plane below P or Q.
  logic own_below_brake, own_below_prev1, own_below_prev2, event_below_prev;

  assign own_below_brake = own_cap < brake_ratio;

  always_ff @(posedge clk) begin
    own_below_prev1  <= own_below_brake;
    own_below_prev2  <= own_below_prev1;
    event_below_prev <= event_below_brake;
  end

  a_gate_bit :
  assert property (run >= 2 |-> caught_up_bit ==
      ((ratio_caught_up || (own_below_prev2 && !hold)) && duty_caught_up && !event_below_prev))
  else $error("gate bit %0d (T %0d, D %0d, ratio %0d, own cap %0d, below P %0d, h %0d)",
              $sampled(caught_up_bit), $sampled(target_ratio_prev), $sampled(desired_ratio),
              $sampled(m_clk_ratio), $sampled(own_cap_prev2), $sampled(own_below_prev2),
              $sampled(hold));

endmodule

bind kpu_resolve_slice kpu_resolve_checker u_resolve_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .stage2_en        (stage2_en),
    .ceiling          (ceiling),
    .ceiling_top      (ceiling_top),
    .top_cap          (top_cap),
    .own_duty_cap     (own_duty_cap),
    .tick             (tick),
    .shared_ratio     (shared_ratio),
    .shared_duty      (shared_duty),
    .shared_duty_cause(shared_duty_cause),
    .dwell_last       (dwell_last),
    .hyst             (hyst),
    .droop_ratio      (droop_ratio),
    .droop_heavy      (heavy_reg),
    .power_ratio      (power_ratio_reg),
    .sw_ratio         (sw_ratio_reg),
    .sw_duty          (sw_duty_reg),
    .droop_skip       (droop_skip),
    .target_ratio     (target_ratio_reg),
    .nodroop_target   (nodroop_target_reg),
    .target_duty      (target_duty_reg),
    .desired_ratio    (desired_ratio_reg),
    .nodroop_ratio    (nodroop_ratio_reg),
    .desired_duty     (desired_duty_reg),
    .m_clk_ratio      (m_clk_ratio),
    .m_clk_ack        (m_clk_ack),
    .core_duty        (core_duty),
    .core_skip        (core_skip),
    .core_cause       (core_cause),
    .core_settled     (core_settled),
    .hold             (hold_reg),
    .window           (window_reg),
    .usable_ratio     (usable_ratio),
    .brake_ratio      (brake_ratio),
    .event_below_brake(event_below_brake),
    .caught_up_bit    (caught_up_reg)
);

// Assertions on every core's caps, from the resolver inputs to its ratio and duty.
module kpu_resolve_cap_checker #(
    parameter int NUM_CORES  = 128,
    parameter int NUM_PLANES = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    prochot_ext,
    input logic [  NUM_PLANES-1:0] vrhot,
    input logic [  NUM_PLANES-1:0] zone_warm,
    input logic                    therm_hot,
    input logic                    thermtrip,
    input logic [   NUM_CORES-1:0] droop_heavy,
    input logic [ NUM_CORES*8-1:0] power_ratio,
    input logic [NUM_PLANES*8-1:0] plane_ceiling,
    input logic [             7:0] cfg_prochot_ratio,
    input logic [             5:0] cfg_prochot_duty,
    input logic [             7:0] cfg_vrhot_ratio,
    input logic [             5:0] cfg_vrhot_duty,
    input logic [             7:0] cfg_thermal_ratio,
    input logic [             5:0] cfg_thermal_duty,
    input logic [             7:0] cfg_droop_ratio,
    input logic [             7:0] cfg_trip_ratio,
    input logic [             7:0] brake_ratio_next,
    input logic [             5:0] brake_duty_next,
    input logic [             7:0] brake_ratio,
    input logic [             5:0] brake_duty,
    input logic [ NUM_CORES*8-1:0] cfg_sw_ratio,
    input logic [ NUM_CORES*6-1:0] cfg_sw_duty,
    input logic [ NUM_CORES*8-1:0] m_clk_ratio,
    input logic [ NUM_CORES*6-1:0] core_duty,

    // current limiter, event hold and ramp gate
    input logic [  NUM_PLANES-1:0] peak_cap_active,
    input logic [  NUM_PLANES-1:0] peak_event,
    input logic [NUM_PLANES*8-1:0] current_cap,
    input logic [  NUM_PLANES-1:0] current_cap_active,
    input logic [             7:0] cfg_current_ratio,
    input logic [             5:0] cfg_current_duty,
    input logic [NUM_PLANES*8-1:0] plane_top_ratio,
    input logic [  NUM_PLANES-1:0] plane_ceiling_top,
    input logic [NUM_PLANES*8-1:0] plane_need_ratio,
    input logic [NUM_CORES*11-1:0] core_cause,
    input logic [   NUM_CORES-1:0] core_hold,
    input logic [ NUM_CORES*8-1:0] usable_ratio,
    input logic [  NUM_PLANES-1:0] plane_event_below,
    input logic [   NUM_CORES-1:0] core_caught_up,
    input logic [  NUM_PLANES-1:0] plane_brake_caught_up,
    input logic [  NUM_PLANES-1:0] plane_held,
    input logic [NUM_PLANES*8-1:0] plane_ratio_max,
    input logic [  NUM_PLANES-1:0] plane_raising
);

  localparam int CoresPerPlane = NUM_CORES / NUM_PLANES;
  localparam int TreeStages = (CoresPerPlane > 8) ? 2 : 1;  // plane maximum trees
  localparam logic [7:0] NoRatioCap = 8'd255;
  localparam logic [5:0] NoDutyCap = 6'd32;
  localparam int CausePeak = 9;
  localparam int CauseCurrent = 10;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  logic [2:0] run;

  always_ff @(posedge clk) begin
    if (!rst_n) run <= '0;
    else if (run != '1) run <= run + 1'b1;
  end

  function automatic logic [7:0] lower_ratio(input logic [7:0] left, input logic [7:0] right);
    return (left < right) ? left : right;
  endfunction

  function automatic logic [5:0] lower_duty(input logic [5:0] left, input logic [5:0] right);
    return (left < right) ? left : right;
  endfunction

  // CURRENT LIMITER CAPS IN FORCE, PER PLANE
  // The peak caps apply in full. Only the peak state makes them an event,
  // and the stale flag alone makes them an own limit.
  logic [NUM_PLANES*8-1:0] peak_ratio_all, sustained_ratio_all;
  logic [NUM_PLANES*6-1:0] peak_duty_all;
  logic [NUM_PLANES*8-1:0] event_peak_ratio_all, stale_ratio_all;
  logic [NUM_PLANES*6-1:0] event_peak_duty_all, stale_duty_all;

  always_comb
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      peak_ratio_all[8*plane+:8] = peak_cap_active[plane] ? cfg_current_ratio : NoRatioCap;
      peak_duty_all[6*plane+:6] = peak_cap_active[plane] ?
          lower_duty(cfg_current_duty, NoDutyCap) : NoDutyCap;
      event_peak_ratio_all[8*plane+:8] = peak_event[plane] ? cfg_current_ratio : NoRatioCap;
      event_peak_duty_all[6*plane+:6] = peak_event[plane] ?
          lower_duty(cfg_current_duty, NoDutyCap) : NoDutyCap;
      stale_ratio_all[8*plane+:8] = (peak_cap_active[plane] && !peak_event[plane]) ?
          cfg_current_ratio : NoRatioCap;
      stale_duty_all[6*plane+:6] = (peak_cap_active[plane] && !peak_event[plane]) ?
          lower_duty(cfg_current_duty, NoDutyCap) : NoDutyCap;
      sustained_ratio_all[8*plane+:8] = current_cap_active[plane] ?
          current_cap[8*plane+:8] : NoRatioCap;
    end

  // The next-cycle checks read these module-scope copies and the ports. In
  // |=>, Verilator 5.052 samples signals declared in a generate block wrongly
  // after the block's first iteration.
  logic [NUM_CORES*8-1:0] ratio_cap_back2_all, ratio_bound_all;
  logic [NUM_CORES*6-1:0] duty_cap_back2_all, duty_cap_back3_all;
  logic [NUM_CORES*8-1:0] nodroop_cap_back_all;  // 3 + TreeStages cycles back

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    localparam int Plane = core / CoresPerPlane;

    // CAPS IN FORCE
    logic thermal;
    logic [7:0] ratio_cap, ratio, ceiling, nodroop_cap;
    logic [5:0] duty_cap, duty;
    logic [7:0] peak_ratio, sustained_ratio;
    logic [5:0] peak_duty;

    assign peak_ratio = peak_ratio_all[8*Plane+:8];
    assign peak_duty = peak_duty_all[6*Plane+:6];
    assign sustained_ratio = sustained_ratio_all[8*Plane+:8];

    assign thermal = zone_warm[Plane] || therm_hot;
    assign ratio = m_clk_ratio[8*core+:8];
    assign duty = core_duty[6*core+:6];
    assign ceiling = plane_ceiling[8*Plane+:8];

    always_comb begin
      ratio_cap = lower_ratio(cfg_sw_ratio[8*core+:8], power_ratio[8*core+:8]);
      if (prochot_ext) ratio_cap = lower_ratio(ratio_cap, cfg_prochot_ratio);
      if (vrhot[Plane]) ratio_cap = lower_ratio(ratio_cap, cfg_vrhot_ratio);
      if (thermal) ratio_cap = lower_ratio(ratio_cap, cfg_thermal_ratio);
      if (thermtrip) ratio_cap = lower_ratio(ratio_cap, cfg_trip_ratio);
      ratio_cap = lower_ratio(ratio_cap, brake_ratio_next);
      ratio_cap = lower_ratio(ratio_cap, lower_ratio(peak_ratio, sustained_ratio));
      nodroop_cap = ratio_cap;
      if (droop_heavy[core]) ratio_cap = lower_ratio(ratio_cap, cfg_droop_ratio);

      duty_cap = lower_duty(cfg_sw_duty[6*core+:6], NoDutyCap);
      if (prochot_ext) duty_cap = lower_duty(duty_cap, cfg_prochot_duty);
      if (vrhot[Plane]) duty_cap = lower_duty(duty_cap, cfg_vrhot_duty);
      if (thermal) duty_cap = lower_duty(duty_cap, cfg_thermal_duty);
      duty_cap = lower_duty(duty_cap, brake_duty_next);
      duty_cap = lower_duty(duty_cap, peak_duty);
      if (thermtrip) duty_cap = 6'd0;
    end

    // CAPS THREE CYCLES BACK, CEILING TWO
    logic [7:0] ratio_cap_back1, ratio_cap_back2, ratio_cap_back3;
    logic [5:0] duty_cap_back1, duty_cap_back2, duty_cap_back3;
    logic [7:0] ceiling_back1, ceiling_back2, bound;

    always_ff @(posedge clk) begin
      ratio_cap_back1 <= ratio_cap;
      ratio_cap_back2 <= ratio_cap_back1;
      ratio_cap_back3 <= ratio_cap_back2;
      duty_cap_back1  <= duty_cap;
      duty_cap_back2  <= duty_cap_back1;
      duty_cap_back3  <= duty_cap_back2;
      ceiling_back1   <= ceiling;
      ceiling_back2   <= ceiling_back1;
    end

    assign bound = lower_ratio(ratio_cap_back3, ceiling_back2);
    assign ratio_cap_back2_all[8*core+:8] = ratio_cap_back2;
    assign ratio_bound_all[8*core+:8] = bound;
    assign duty_cap_back2_all[6*core+:6] = duty_cap_back2;
    assign duty_cap_back3_all[6*core+:6] = duty_cap_back3;

    a_cap_bound :
    assert property (run >= 3 |-> ratio <= bound)
    else
      $error("core %0d: ratio %0d above the caps of three cycles back (%0d)", core, ratio, bound);

    a_duty_cap_bound :
    assert property (run >= 3 |-> duty <= duty_cap_back3)
    else
      $error(
          "core %0d: duty %0d above the caps of three cycles back (%0d)", core, duty, duty_cap_back3
      );

    a_cap_taken :
    assert property (run >= 3 && ratio_cap_back2_all[8*core+:8] < m_clk_ratio[8*core+:8] |=>
        m_clk_ratio[8*core+:8] == ratio_bound_all[8*core+:8])
    else $error("core %0d: ratio %0d did not take the lowest cap (%0d)", core, ratio, bound);

    a_duty_cap_taken :
    assert property (run >= 3 && duty_cap_back2_all[6*core+:6] < core_duty[6*core+:6] |=>
        core_duty[6*core+:6] == duty_cap_back3_all[6*core+:6])
    else $error("core %0d: duty %0d did not take the lowest cap (%0d)", core, duty, duty_cap_back3);

    // CURRENT LIMITER CAUSE BITS
    // Set when the source is in force and its cap equals the target below
    // 255 (or the target duty below 32), three cycles after the caps.
    logic peak_cause, current_cause;
    logic [2:0] peak_cause_back, current_cause_back;

    assign peak_cause = peak_cap_active[Plane] &&
        ((peak_ratio == ratio_cap && ratio_cap != NoRatioCap) ||
         (peak_duty == duty_cap && duty_cap != NoDutyCap));
    assign current_cause = current_cap_active[Plane] &&
        sustained_ratio == ratio_cap && ratio_cap != NoRatioCap;

    always_ff @(posedge clk) begin
      peak_cause_back    <= {peak_cause_back[1:0], peak_cause};
      current_cause_back <= {current_cause_back[1:0], current_cause};
    end

    a_peak_cause :
    assert property (run >= 3 |-> core_cause[11*core+CausePeak] == peak_cause_back[2])
    else $error("core %0d: current peak cause %0d, expected %0d", core,
                core_cause[11*core+CausePeak], peak_cause_back[2]);

    a_current_cause :
    assert property (run >= 3 |-> core_cause[11*core+CauseCurrent] == current_cause_back[2])
    else $error("core %0d: current cause %0d, expected %0d", core,
                core_cause[11*core+CauseCurrent], current_cause_back[2]);

    // EVENT HOLD
    // The events are every source but the power cap, the software caps, the
    // sustained current cap, a stale-only current peak and the ceiling. The
    // own cap is the lowest of the power cap, the software ratio, point 15,
    // the sustained cap and the stale-only peak ratio, and the own duty the
    // lower of the software duty and the stale-only peak duty.
    logic [7:0] own_cap, event_ratio;
    logic [5:0] own_duty, event_duty;
    logic held;
    logic [2:0] held_back;
    logic [7:0] own_cap_back[3];

    always_comb begin
      own_cap = lower_ratio(cfg_sw_ratio[8*core+:8], power_ratio[8*core+:8]);
      own_cap = lower_ratio(own_cap, lower_ratio(plane_top_ratio[8*Plane+:8], sustained_ratio));
      own_cap = lower_ratio(own_cap, stale_ratio_all[8*Plane+:8]);
      own_duty = lower_duty(lower_duty(cfg_sw_duty[6*core+:6], NoDutyCap),
                            stale_duty_all[6*Plane+:6]);
      event_ratio = lower_ratio(brake_ratio_next, event_peak_ratio_all[8*Plane+:8]);
      if (prochot_ext) event_ratio = lower_ratio(event_ratio, cfg_prochot_ratio);
      if (vrhot[Plane]) event_ratio = lower_ratio(event_ratio, cfg_vrhot_ratio);
      if (thermal) event_ratio = lower_ratio(event_ratio, cfg_thermal_ratio);
      if (thermtrip) event_ratio = lower_ratio(event_ratio, cfg_trip_ratio);
      if (droop_heavy[core]) event_ratio = lower_ratio(event_ratio, cfg_droop_ratio);
      event_duty = lower_duty(brake_duty_next, event_peak_duty_all[6*Plane+:6]);
      if (prochot_ext) event_duty = lower_duty(event_duty, lower_duty(cfg_prochot_duty, NoDutyCap));
      if (vrhot[Plane]) event_duty = lower_duty(event_duty, lower_duty(cfg_vrhot_duty, NoDutyCap));
      if (thermal) event_duty = lower_duty(event_duty, lower_duty(cfg_thermal_duty, NoDutyCap));
      if (thermtrip) event_duty = 6'd0;
    end

    assign held = event_ratio < own_cap || event_duty < own_duty;

    always_ff @(posedge clk) begin
      held_back <= {held_back[1:0], held};
      own_cap_back[0] <= own_cap;
      own_cap_back[1] <= own_cap_back[0];
      own_cap_back[2] <= own_cap_back[1];
    end

    a_event_hold :
    assert property (run >= 3 && held_back[2] |-> core_hold[core])
    else $error("core %0d: h clear while an event cap is below the own cap %0d", core,
                own_cap_back[2]);

    a_held_usable :
    assert property (run >= 3 && core_hold[core] |-> usable_ratio[8*core+:8] == own_cap_back[2])
    else $error("core %0d: usable ratio %0d with h set, own cap %0d", core,
                usable_ratio[8*core+:8], own_cap_back[2]);

    // NO-DROOP CAP, FOR THE PLANE NEED
    logic [7:0] nodroop_back[3+TreeStages];

    always_ff @(posedge clk) begin
      nodroop_back[0] <= nodroop_cap;
      for (int i = 1; i < 3 + TreeStages; i++) nodroop_back[i] <= nodroop_back[i-1];
    end

    assign nodroop_cap_back_all[8*core+:8] = nodroop_back[2+TreeStages];
  end

  // PLANE FLAGS FOR THE CURRENT LIMITER
  // The need is the highest D' of the plane TreeStages cycles back, and a
  // core's D' is never above its no-droop cap of the caps three cycles
  // before that. The highest applied ratio follows the same trees.
  logic [NUM_CORES*8-1:0] ratio_back[TreeStages];

  always_ff @(posedge clk) begin
    ratio_back[0] <= m_clk_ratio;
    for (int i = 1; i < TreeStages; i++) ratio_back[i] <= ratio_back[i-1];
  end

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
    localparam int First = plane * CoresPerPlane;

    logic [7:0] need_bound, applied_max;
    logic [7:0] gate_ratio;
    logic [5:0] gate_duty;
    logic below_brake;
    logic [1:0] below_back;

    always_comb begin
      need_bound  = '0;
      applied_max = '0;
      for (int core = First; core < First + CoresPerPlane; core++) begin
        if (nodroop_cap_back_all[8*core+:8] > need_bound)
          need_bound = nodroop_cap_back_all[8*core+:8];
        if (ratio_back[TreeStages-1][8*core+:8] > applied_max)
          applied_max = ratio_back[TreeStages-1][8*core+:8];
      end
    end

    // Other events against the brake's caps: PROCHOT, VRHOT, thermal and
    // the current peak in force by the peak state, from the caps two cycles
    // back.
    always_comb begin
      gate_ratio = event_peak_ratio_all[8*plane+:8];
      gate_duty  = event_peak_duty_all[6*plane+:6];
      if (prochot_ext) begin
        gate_ratio = lower_ratio(gate_ratio, cfg_prochot_ratio);
        gate_duty  = lower_duty(gate_duty, lower_duty(cfg_prochot_duty, NoDutyCap));
      end
      if (vrhot[plane]) begin
        gate_ratio = lower_ratio(gate_ratio, cfg_vrhot_ratio);
        gate_duty  = lower_duty(gate_duty, lower_duty(cfg_vrhot_duty, NoDutyCap));
      end
      if (zone_warm[plane] || therm_hot) begin
        gate_ratio = lower_ratio(gate_ratio, cfg_thermal_ratio);
        gate_duty  = lower_duty(gate_duty, lower_duty(cfg_thermal_duty, NoDutyCap));
      end
    end

    assign below_brake = gate_ratio < brake_ratio_next || gate_duty < brake_duty_next;

    always_ff @(posedge clk) below_back <= {below_back[0], below_brake};

    // Caught up under the brake: every core's catch-up bit TreeStages cycles
    // back, with P and Q of this cycle.
    logic caught_up_back[TreeStages];

    always_ff @(posedge clk) begin
      caught_up_back[0] <= &core_caught_up[First+:CoresPerPlane];
      for (int i = 1; i < TreeStages; i++) caught_up_back[i] <= caught_up_back[i-1];
    end

    a_brake_caught_up :
    assert property (run >= TreeStages |-> plane_brake_caught_up[plane] ==
        ((brake_ratio < NoRatioCap || brake_duty < NoDutyCap) && caught_up_back[TreeStages-1]))
    else $error("plane %0d: caught up under the brake %0d with P %0d, Q %0d", plane,
                plane_brake_caught_up[plane], brake_ratio, brake_duty);

    a_peak_event_in_force :
    assert property (peak_event[plane] |-> peak_cap_active[plane])
    else $error("plane %0d: current peak event flag without the source in force", plane);

    a_gate_events :
    assert property (run >= 2 |-> plane_event_below[plane] == below_back[1])
    else $error("plane %0d: flag of other events below the brake %0d, expected %0d", plane,
                plane_event_below[plane], below_back[1]);

    a_need_under_caps :
    assert property (run >= 4 + TreeStages |-> plane_need_ratio[8*plane+:8] <= need_bound)
    else $error("plane %0d: need %0d above every core's no-droop cap (%0d)", plane,
                plane_need_ratio[8*plane+:8], need_bound);

    a_ratio_max :
    assert property (run >= TreeStages |-> plane_ratio_max[8*plane+:8] == applied_max)
    else $error("plane %0d: highest applied ratio %0d, expected %0d", plane,
                plane_ratio_max[8*plane+:8], applied_max);

    a_plane_held :
    assert property (plane_held[plane] == |core_hold[First+:CoresPerPlane])
    else $error("plane %0d: held flag disagrees with the hold bits", plane);

    a_plane_raising :
    assert property (plane_raising[plane] ==
        (plane_ceiling[8*plane+:8] < plane_need_ratio[8*plane+:8] && !plane_ceiling_top[plane]))
    else $error("plane %0d: raise flag disagrees with the ceiling and the need", plane);
  end

endmodule

bind kpu_resolve kpu_resolve_cap_checker #(
    .NUM_CORES (NUM_CORES),
    .NUM_PLANES(NUM_PLANES)
) u_resolve_cap_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .prochot_ext      (prochot_ext),
    .vrhot            (vrhot),
    .zone_warm        (zone_warm),
    .therm_hot        (therm_hot),
    .thermtrip        (thermtrip),
    .droop_heavy      (droop_heavy),
    .power_ratio      (power_ratio),
    .plane_ceiling    (plane_ceiling),
    .cfg_prochot_ratio(cfg_prochot_ratio),
    .cfg_prochot_duty (cfg_prochot_duty),
    .cfg_vrhot_ratio  (cfg_vrhot_ratio),
    .cfg_vrhot_duty   (cfg_vrhot_duty),
    .cfg_thermal_ratio(cfg_thermal_ratio),
    .cfg_thermal_duty (cfg_thermal_duty),
    .cfg_droop_ratio  (cfg_droop_ratio),
    .cfg_trip_ratio   (cfg_trip_ratio),
    .brake_ratio_next (brake_boundary ? brake_ratio_step : brake_ratio_hold),
    .brake_duty_next  (brake_boundary ? brake_duty_step : brake_duty_hold),
    .brake_ratio      (brake_ratio),
    .brake_duty       (brake_duty),
    .cfg_sw_ratio     (cfg_sw_ratio),
    .cfg_sw_duty      (cfg_sw_duty),
    .m_clk_ratio      (m_clk_ratio),
    .core_duty        (core_duty),
    .peak_cap_active   (peak_cap_active),
    .peak_event        (peak_event),
    .current_cap       (current_cap),
    .current_cap_active(current_cap_active),
    .cfg_current_ratio (cfg_current_ratio),
    .cfg_current_duty  (cfg_current_duty),
    .plane_top_ratio   (plane_top_ratio),
    .plane_ceiling_top (plane_ceiling_top),
    .plane_need_ratio  (plane_need_ratio),
    .core_cause        (core_cause),
    .core_hold         (core_hold),
    .usable_ratio      (usable_ratio),
    .plane_event_below (plane_event_below),
    .core_caught_up    (core_caught_up),
    .plane_brake_caught_up(plane_brake_caught_up),
    .plane_held        (plane_held),
    .plane_ratio_max   (plane_ratio_max),
    .plane_raising     (plane_raising)
);
