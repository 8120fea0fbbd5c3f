// Proof harness for the caps of one resolver slice behind its plane's shared cap stage.
module kpu_resolve_formal (
    input wire clk,
    input wire rst_n,

    input wire       prochot_ext,
    input wire       vrhot,
    input wire       zone_warm,
    input wire       therm_hot,
    input wire       thermtrip,
    input wire       droop_skip,
    input wire       droop_heavy,
    input wire [7:0] power_ratio,
    input wire [7:0] plane_ceiling,
    input wire       plane_ceiling_top,
    input wire [7:0] plane_top_ratio,
    input wire       tick,
    input wire       m_clk_ack,
    input wire       brake,
    input wire       peak_cap_active,
    input wire       peak_event,
    input wire [7:0] current_cap,
    input wire       current_cap_active,

    input wire [ 7:0] cfg_prochot_ratio,
    input wire [ 5:0] cfg_prochot_duty,
    input wire [ 7:0] cfg_vrhot_ratio,
    input wire [ 5:0] cfg_vrhot_duty,
    input wire [ 7:0] cfg_thermal_ratio,
    input wire [ 5:0] cfg_thermal_duty,
    input wire [ 7:0] cfg_droop_ratio,
    input wire [ 7:0] cfg_trip_ratio,
    input wire [ 7:0] cfg_sw_ratio,
    input wire [ 5:0] cfg_sw_duty,
    input wire [15:0] cfg_dwell,
    input wire [ 7:0] cfg_hyst,
    input wire        cfg_brake_en,
    input wire [ 7:0] cfg_brake_ratio,
    input wire [ 5:0] cfg_brake_duty,
    input wire        brake_ratio_lowered,
    input wire        brake_duty_lowered,
    input wire [ 9:0] cfg_ramp_period,
    input wire [ 7:0] cfg_ramp_step,
    input wire [ 5:0] cfg_ramp_duty_step,
    input wire [ 7:0] cfg_current_ratio,
    input wire [ 5:0] cfg_current_duty
);

  localparam [7:0] NO_RATIO_CAP = 8'd255;
  localparam [5:0] NO_DUTY_CAP = 6'd32;
  localparam integer LATENCY = 3;  // resolver input to m_clk_ratio and core_duty

  wire [7:0] m_clk_ratio;
  wire [5:0] core_duty;
  wire [7:0] usable_ratio;
  wire       core_window;
  wire       plane_held;
  wire [7:0] plane_ratio_max;

  kpu_resolve #(
      .NUM_CORES (1),
      .NUM_PLANES(1)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .prochot_ext        (prochot_ext),
      .vrhot              (vrhot),
      .zone_warm          (zone_warm),
      .therm_hot          (therm_hot),
      .thermtrip          (thermtrip),
      .droop_skip         (droop_skip),
      .droop_heavy        (droop_heavy),
      .power_ratio        (power_ratio),
      .plane_ceiling      (plane_ceiling),
      .plane_ceiling_top  (plane_ceiling_top),
      .plane_top_ratio    (plane_top_ratio),
      .tick               (tick),
      .brake              (brake),
      .cfg_brake_en       (cfg_brake_en),
      .cfg_brake_ratio    (cfg_brake_ratio),
      .cfg_brake_duty     (cfg_brake_duty),
      .brake_ratio_lowered(brake_ratio_lowered),
      .brake_duty_lowered (brake_duty_lowered),
      .cfg_ramp_period    (cfg_ramp_period),
      .cfg_ramp_step      (cfg_ramp_step),
      .cfg_ramp_duty_step (cfg_ramp_duty_step),
      .brake_ramp         (),
      .evt_brake_ramp_end (),
      .peak_cap_active    (peak_cap_active),
      .peak_event         (peak_event),
      .current_cap        (current_cap),
      .current_cap_active (current_cap_active),
      .cfg_current_ratio  (cfg_current_ratio),
      .cfg_current_duty   (cfg_current_duty),
      .plane_held         (plane_held),
      .plane_ratio_max    (plane_ratio_max),
      .plane_raising      (),
      .plane_brake_caught_up(),
      .m_clk_ack          (m_clk_ack),
      .cfg_prochot_ratio  (cfg_prochot_ratio),
      .cfg_prochot_duty   (cfg_prochot_duty),
      .cfg_vrhot_ratio    (cfg_vrhot_ratio),
      .cfg_vrhot_duty     (cfg_vrhot_duty),
      .cfg_thermal_ratio  (cfg_thermal_ratio),
      .cfg_thermal_duty   (cfg_thermal_duty),
      .cfg_droop_ratio    (cfg_droop_ratio),
      .cfg_trip_ratio     (cfg_trip_ratio),
      .cfg_sw_ratio       (cfg_sw_ratio),
      .cfg_sw_duty        (cfg_sw_duty),
      .cfg_dwell          (cfg_dwell),
      .cfg_hyst           (cfg_hyst),
      .m_clk_ratio        (m_clk_ratio),
      .core_duty          (core_duty),
      .core_skip          (),
      .core_cause         (),
      .plane_need_ratio   (),
      .core_settled       (),
      .usable_ratio       (usable_ratio),
      .core_window        (core_window)
  );

  wire [7:0] desired_ratio = dut.g_plane[0].g_core[0].u_slice.desired_ratio_reg;
  wire [5:0] desired_duty = dut.g_plane[0].g_core[0].u_slice.desired_duty_reg;
  wire       hold = dut.g_plane[0].g_core[0].u_slice.hold_reg;

  // The brake's present caps are taken as the brake unit gives them to
  // stage 0, and enter the checks below as one more chip source.
  wire [7:0] brake_cap = dut.u_brake.brake_ratio_next;
  wire [5:0] brake_duty_cap = dut.u_brake.brake_duty_next;

  // RESET IN THE FIRST CYCLE
  reg        first = 1'b1;
  reg  [2:0] run;  // cycles since reset, saturating

  always @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n) run <= 3'd0;
    else if (run != 3'd7) run <= run + 3'd1;
  end

  always @(*) if (first) assume (!rst_n);

  // The limiter sets the event flag only with the source in force.
  always @(*) assume (!peak_event || peak_cap_active);

  // CAPS IN FORCE, AS IN THE SOURCES TABLE
  function [7:0] lower_ratio;
    input [7:0] left;
    input [7:0] right;
    begin
      lower_ratio = (left < right) ? left : right;
    end
  endfunction

  function [5:0] lower_duty;
    input [5:0] left;
    input [5:0] right;
    begin
      lower_duty = (left < right) ? left : right;
    end
  endfunction

  wire thermal = zone_warm || therm_hot;

  wire [7:0] prochot_cap = prochot_ext ? cfg_prochot_ratio : NO_RATIO_CAP;
  wire [7:0] vrhot_cap = vrhot ? cfg_vrhot_ratio : NO_RATIO_CAP;
  wire [7:0] thermal_cap = thermal ? cfg_thermal_ratio : NO_RATIO_CAP;
  wire [7:0] trip_cap = thermtrip ? cfg_trip_ratio : NO_RATIO_CAP;
  wire [7:0] droop_cap = droop_heavy ? cfg_droop_ratio : NO_RATIO_CAP;
  wire [7:0] peak_cap = peak_cap_active ? cfg_current_ratio : NO_RATIO_CAP;
  wire [7:0] peak_event_cap = peak_event ? cfg_current_ratio : NO_RATIO_CAP;
  wire       stale_only = peak_cap_active && !peak_event;
  wire [7:0] stale_cap = stale_only ? cfg_current_ratio : NO_RATIO_CAP;
  wire [7:0] sustained_cap = current_cap_active ? current_cap : NO_RATIO_CAP;
  wire [7:0] ratio_cap = lower_ratio(
      lower_ratio(
          lower_ratio(
              lower_ratio(prochot_cap, vrhot_cap), lower_ratio(thermal_cap, trip_cap)
          ),
          lower_ratio(
              lower_ratio(droop_cap, brake_cap), lower_ratio(power_ratio, cfg_sw_ratio))
      ),
      lower_ratio(
          peak_cap, sustained_cap)
  );

  wire [5:0] prochot_duty_cap = prochot_ext ? cfg_prochot_duty : NO_DUTY_CAP;
  wire [5:0] vrhot_duty_cap = vrhot ? cfg_vrhot_duty : NO_DUTY_CAP;
  wire [5:0] thermal_duty_cap = thermal ? cfg_thermal_duty : NO_DUTY_CAP;
  wire [5:0] trip_duty_cap = thermtrip ? 6'd0 : NO_DUTY_CAP;
  wire [5:0] peak_duty_cap = peak_cap_active ? cfg_current_duty : NO_DUTY_CAP;
  wire [5:0] peak_event_duty_cap = peak_event ? cfg_current_duty : NO_DUTY_CAP;
  wire [5:0] stale_duty_cap = stale_only ? cfg_current_duty : NO_DUTY_CAP;
  wire [5:0] duty_cap = lower_duty(
      lower_duty(
          lower_duty(prochot_duty_cap, vrhot_duty_cap), lower_duty(thermal_duty_cap, trip_duty_cap)
      ),
      lower_duty(
          cfg_sw_duty, lower_duty(brake_duty_cap, peak_duty_cap))
  );

  // STAGE 0 LEMMAS
  // The shared minimum of stage 0 equals the lowest of the chip and plane
  // caps a cycle back. Proving it first keeps the solver from working the
  // seven-input minimum out again inside every later check.
  wire [7:0] shared_cap = lower_ratio(
      lower_ratio(
          lower_ratio(prochot_cap, vrhot_cap), lower_ratio(thermal_cap, trip_cap)
      ),
      lower_ratio(
          brake_cap, lower_ratio(peak_cap, sustained_cap))
  );
  wire [5:0] shared_duty_cap = lower_duty(
      lower_duty(
          lower_duty(clamp_duty(prochot_duty_cap), clamp_duty(vrhot_duty_cap)),
          lower_duty(clamp_duty(thermal_duty_cap), trip_duty_cap)
      ),
      lower_duty(
          brake_duty_cap, clamp_duty(peak_duty_cap))
  );
  reg [7:0] shared_cap_prev;
  reg [5:0] shared_duty_cap_prev;

  always @(posedge clk) begin
    shared_cap_prev      <= shared_cap;
    shared_duty_cap_prev <= shared_duty_cap;
  end

  reg [7:0] brake_cap_prev;

  always @(posedge clk) brake_cap_prev <= brake_cap;

  always @(*) begin
    if (rst_n && run >= 1) begin
      assert (dut.g_plane[0].shared_ratio_reg == shared_cap_prev);
      assert (dut.g_plane[0].shared_duty_reg == shared_duty_cap_prev);
      assert (dut.g_plane[0].brake_ratio_reg == brake_cap_prev);
    end
  end

  // EVENT HOLD
  // An event cap below the own cap, or an event duty cap below the
  // software duty, sets h with the ratio that it caps.
  function [5:0] clamp_duty;
    input [5:0] duty;
    begin
      clamp_duty = (duty > NO_DUTY_CAP) ? NO_DUTY_CAP : duty;
    end
  endfunction

  // The sustained current cap and a stale-only current peak are own limits,
  // and the current peak in force by the peak state an event.
  wire [7:0] own_cap = lower_ratio(
      lower_ratio(lower_ratio(plane_top_ratio, sustained_cap), stale_cap),
      lower_ratio(power_ratio, cfg_sw_ratio)
  );
  wire [5:0] own_duty = lower_duty(clamp_duty(cfg_sw_duty), clamp_duty(stale_duty_cap));
  wire [7:0] event_cap = lower_ratio(
      lower_ratio(
          lower_ratio(prochot_cap, vrhot_cap), lower_ratio(brake_cap, peak_event_cap)
      ),
      lower_ratio(
          lower_ratio(thermal_cap, trip_cap), droop_cap)
  );
  wire [5:0] event_duty = lower_duty(
      lower_duty(
          lower_duty(clamp_duty(prochot_duty_cap), clamp_duty(vrhot_duty_cap)),
          lower_duty(brake_duty_cap, clamp_duty(peak_event_duty_cap))
      ),
      lower_duty(
          clamp_duty(thermal_duty_cap), trip_duty_cap)
  );
  wire held = (event_cap < own_cap) || (event_duty < own_duty);

  // RAMP GATE COMPARE
  // PROCHOT, VRHOT, thermal and the current peak in force by the peak state
  // against P and Q, from the caps two cycles back.
  wire [7:0] gate_cap = lower_ratio(
      lower_ratio(prochot_cap, vrhot_cap), lower_ratio(thermal_cap, peak_event_cap)
  );
  wire [5:0] gate_duty = lower_duty(
      lower_duty(clamp_duty(prochot_duty_cap), clamp_duty(vrhot_duty_cap)),
      lower_duty(clamp_duty(thermal_duty_cap), clamp_duty(peak_event_duty_cap))
  );
  wire below_brake = (gate_cap < brake_cap) || (gate_duty < brake_duty_cap);
  integer back;
  reg [1:LATENCY] below_back;
  reg [1:LATENCY] own_below_back;  // own cap below P

  always @(posedge clk) begin
    below_back[1]     <= below_brake;
    own_below_back[1] <= own_cap < brake_cap;
    for (back = 2; back <= LATENCY; back = back + 1) begin
      below_back[back]     <= below_back[back-1];
      own_below_back[back] <= own_below_back[back-1];
    end
  end

  reg [1:LATENCY] held_back;
  reg [7:0] own_cap_back[1:LATENCY];
  integer held_step;

  always @(posedge clk) begin
    held_back[1]    <= held;
    own_cap_back[1] <= own_cap;
    for (held_step = 2; held_step <= LATENCY; held_step = held_step + 1) begin
      held_back[held_step]    <= held_back[held_step-1];
      own_cap_back[held_step] <= own_cap_back[held_step-1];
    end
  end

  // CAPS THREE CYCLES BACK, CEILING TWO
  reg [7:0] ratio_cap_back[1:LATENCY];
  reg [5:0] duty_cap_back[1:LATENCY];
  reg [7:0] ceiling_back[1:2];
  reg [7:0] desired_ratio_prev;
  reg [5:0] desired_duty_prev;
  reg [7:0] ratio_prev;

  always @(posedge clk) begin
    ratio_cap_back[1] <= ratio_cap;
    duty_cap_back[1]  <= duty_cap;
    for (back = 2; back <= LATENCY; back = back + 1) begin
      ratio_cap_back[back] <= ratio_cap_back[back-1];
      duty_cap_back[back]  <= duty_cap_back[back-1];
    end
    ceiling_back[1]    <= plane_ceiling;
    ceiling_back[2]    <= ceiling_back[1];
    desired_ratio_prev <= desired_ratio;
    desired_duty_prev  <= desired_duty;
    ratio_prev         <= m_clk_ratio;
  end

  wire [7:0] ratio_bound = lower_ratio(ratio_cap_back[LATENCY], ceiling_back[2]);
  wire       checking = rst_n && run >= LATENCY;

  // GATE BIT
  // The catch-up test runs on the slice's own T, D and ceiling flag of the
  // cycle before. The own cap against P comes from the ports, so the
  // exemption is checked apart from the slice's registers. Its h term is
  // the slice's h, which the checks below tie to the events.
  wire [7:0] target_ratio = dut.g_plane[0].g_core[0].u_slice.target_ratio_reg;
  wire [5:0] target_duty = dut.g_plane[0].g_core[0].u_slice.target_duty_reg;
  wire [7:0] hyst = dut.g_plane[0].hyst_reg;
  wire       ceiling_top = dut.g_plane[0].ceiling_top_reg;
  wire       gate_bit = dut.g_plane[0].g_core[0].u_slice.caught_up_reg;
  reg  [7:0] target_ratio_prev;
  reg  [5:0] target_duty_prev;
  reg  [7:0] hyst_prev;
  reg        ceiling_top_prev;

  always @(posedge clk) begin
    target_ratio_prev <= target_ratio;
    target_duty_prev  <= target_duty;
    hyst_prev         <= hyst;
    ceiling_top_prev  <= ceiling_top;
  end

  wire [7:0] rise_left = target_ratio_prev - desired_ratio;
  wire ratio_met = !(target_ratio_prev > desired_ratio &&
      (rise_left >= hyst_prev || (&target_ratio_prev))) &&
      (m_clk_ratio == desired_ratio || ceiling_top_prev);
  wire duty_met = target_duty_prev <= desired_duty;

  // CHECKS
  // Every cap holds within the bound, and a lowest cap that falls below the
  // desired value is taken exactly. The checker sees D only through the
  // ratio, which is at or below it.
  always @(*) begin
    if (checking) begin
      assert (m_clk_ratio <= ratio_bound);
      assert (core_duty <= duty_cap_back[LATENCY]);
      if (ratio_cap_back[LATENCY] < desired_ratio_prev) assert (m_clk_ratio == ratio_bound);
      if (ratio_cap_back[LATENCY] < ratio_prev) assert (m_clk_ratio == ratio_bound);
      if (duty_cap_back[LATENCY] < desired_duty_prev) assert (core_duty == duty_cap_back[LATENCY]);
      if (held_back[LATENCY]) assert (hold && core_window && usable_ratio == own_cap_back[LATENCY]);
    end
    if (!first && !hold) assert (usable_ratio == m_clk_ratio);
    if (!first && hold) assert (core_window);
    if (!first) assert (plane_held == hold);
    if (rst_n && run >= 1) assert (plane_ratio_max == ratio_prev);
    if (rst_n && run >= 2) assert (dut.plane_event_below[0] == below_back[2]);
    if (checking)
      assert (gate_bit == ((ratio_met || (own_below_back[LATENCY] && !hold)) && duty_met &&
                           !below_back[LATENCY]));
  end

endmodule
