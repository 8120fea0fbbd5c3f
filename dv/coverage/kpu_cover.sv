// Cover points of the test plan, bound to kpu_top and to several of its units.

// The coverage data merges the points of a generate loop, so every point
// reported on its own has a line of its own.
`define KPU_COVER_BIT(name, vector, index) \
  name: cover property (@(posedge clk) disable iff (!rst_n) vector[index]);

module kpu_cover #(
    parameter integer NUM_CORES  = 128,
    parameter integer NUM_PLANES = 8
) (
    input logic clk,
    input logic rst_n,

    // PROCHOT_N pin
    input logic        cfg_prochot_in_en,
    input logic        cfg_prochot_out_en,
    input logic [15:0] cfg_prochot_assert_width,
    input logic [15:0] cfg_prochot_deassert_width,
    input logic        prochot_n_sync,
    input logic        prochot_n_oe,
    input logic        prochot_blank,
    input logic        evt_prochot_assert,
    input logic        evt_prochot_release,
    input logic        other_socket_drive,  // second socket of the plant model

    // registers
    input logic [ 7:0] lock,
    input logic [15:0] status_clear,
    input logic [15:0] status_set,
    input logic        commit,
    input logic        commit_write,
    input logic        wr_en,
    input logic [15:0] wr_addr,

    // resolver and duty
    input logic [NUM_CORES*11-1:0] core_cause,
    input logic [NUM_CORES*6-1:0] core_duty,
    input logic [            5:0] cfg_slot_cycles,

    // thermal trip
    input logic                  thermtrip,
    input logic                  cfg_trip_en,
    input logic                  cfg_loss_trip_en,
    input logic                  trip_two_votes,
    input logic [NUM_PLANES-1:0] zone_lost
);

  // Only part of the shared header is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "kpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PROCHOT_N MODES
  wire line_low = !prochot_n_sync;

  cp_mode_input_only: cover property (@(posedge clk) disable iff (!rst_n)
      cfg_prochot_in_en && !cfg_prochot_out_en && line_low);
  cp_mode_output_only: cover property (@(posedge clk) disable iff (!rst_n)
      !cfg_prochot_in_en && cfg_prochot_out_en && line_low);
  cp_mode_bidirectional: cover property (@(posedge clk) disable iff (!rst_n)
      cfg_prochot_in_en && cfg_prochot_out_en && line_low);
  cp_mode_off: cover property (@(posedge clk) disable iff (!rst_n)
      !cfg_prochot_in_en && !cfg_prochot_out_en && line_low);

  // FILTER WIDTHS
  // A width of 0 acts as 1.
  wire assert_one = cfg_prochot_assert_width <= 16'd1;
  wire deassert_one = cfg_prochot_deassert_width <= 16'd1;
  wire assert_wide = cfg_prochot_assert_width > 16'd1000;
  wire deassert_wide = cfg_prochot_deassert_width > 16'd1000;

  cp_filter_width_one: cover property (@(posedge clk) disable iff (!rst_n)
      (evt_prochot_assert && assert_one) || (evt_prochot_release && deassert_one));
  cp_filter_width_wide: cover property (@(posedge clk) disable iff (!rst_n)
      (evt_prochot_assert && assert_wide) || (evt_prochot_release && deassert_wide));

  // EXTERNAL ASSERTION AROUND THE OWN DRIVE
  cp_external_while_driving: cover property (@(posedge clk) disable iff (!rst_n)
      other_socket_drive && prochot_n_oe);
  cp_external_in_window: cover property (@(posedge clk) disable iff (!rst_n)
      other_socket_drive && prochot_blank && !prochot_n_oe);
  cp_external_after_window: cover property (@(posedge clk) disable iff (!rst_n)
      other_socket_drive && evt_prochot_assert);

  // LOCK GROUPS
  `KPU_COVER_BIT(cp_lock_timebase, lock, LOCK_TIMEBASE)
  `KPU_COVER_BIT(cp_lock_pin, lock, LOCK_PIN)
  `KPU_COVER_BIT(cp_lock_sensor, lock, LOCK_SENSOR)
  `KPU_COVER_BIT(cp_lock_droop, lock, LOCK_DROOP)
  `KPU_COVER_BIT(cp_lock_resolver, lock, LOCK_RESOLVE)
  `KPU_COVER_BIT(cp_lock_power, lock, LOCK_POWER)
  `KPU_COVER_BIT(cp_lock_dvfs, lock, LOCK_DVFS)
  `KPU_COVER_BIT(cp_lock_telemetry, lock, LOCK_TELEM)

  // STATUS RACE
  cp_w1c_with_set: cover property (@(posedge clk) disable iff (!rst_n)
      |(status_clear & status_set));

  // COMMIT CYCLE
  // RWS registers are TIMEBASE and the unit blocks from 0x0100, less the
  // W1C sensor status words.
  wire rws_address = wr_addr == 16'h0018 ||
      (wr_addr >= 16'h0100 && !(wr_addr >= 16'h0220 && wr_addr <= 16'h0234));

  cp_write_in_commit: cover property (@(posedge clk) disable iff (!rst_n)
      commit && wr_en && rws_address);
  cp_commit_in_commit: cover property (@(posedge clk) disable iff (!rst_n)
      commit && commit_write);

  // WINNING SOURCES
  logic [CAUSE_W-1:0] sole_seen;
  logic               tie_seen;
  logic [       32:0] duty_seen;
  logic               duty_throttled;

  always_comb begin
    logic [CAUSE_W-1:0] cause;
    logic [DUTY_W-1:0] duty;
    sole_seen = '0;
    tie_seen = 1'b0;
    duty_seen = '0;
    duty_throttled = 1'b0;
    for (int core = 0; core < NUM_CORES; core++) begin
      cause = core_cause[core*CAUSE_W+:CAUSE_W];
      duty = core_duty[core*DUTY_W+:DUTY_W];
      if ($onehot(cause)) sole_seen = sole_seen | cause;
      // Ratio and duty sources only: droop is also set by the skip request
      // and the ceiling by the plane's voltage.
      if ($countones(cause[CAUSE_THERMTRIP:CAUSE_PROCHOT]) + int'(cause[CAUSE_BRAKE]) >= 2)
        tie_seen = 1'b1;
      if (duty <= 6'd32) duty_seen[duty] = 1'b1;
      if (duty < DUTY_FULL) duty_throttled = 1'b1;
    end
  end

  `KPU_COVER_BIT(cp_sole_droop, sole_seen, CAUSE_DROOP)
  `KPU_COVER_BIT(cp_sole_prochot, sole_seen, CAUSE_PROCHOT)
  `KPU_COVER_BIT(cp_sole_vrhot, sole_seen, CAUSE_VRHOT)
  `KPU_COVER_BIT(cp_sole_thermal, sole_seen, CAUSE_THERMAL)
  `KPU_COVER_BIT(cp_sole_power, sole_seen, CAUSE_POWER)
  `KPU_COVER_BIT(cp_sole_software, sole_seen, CAUSE_SOFTWARE)
  `KPU_COVER_BIT(cp_sole_thermtrip, sole_seen, CAUSE_THERMTRIP)
  `KPU_COVER_BIT(cp_sole_ceiling, sole_seen, CAUSE_CEILING)
  `KPU_COVER_BIT(cp_sole_brake, sole_seen, CAUSE_BRAKE)

  cp_sources_tied: cover property (@(posedge clk) disable iff (!rst_n) tie_seen);

  // DUTY MODULATOR
  `KPU_COVER_BIT(cp_duty_0, duty_seen, 0)
  `KPU_COVER_BIT(cp_duty_1, duty_seen, 1)
  `KPU_COVER_BIT(cp_duty_2, duty_seen, 2)
  `KPU_COVER_BIT(cp_duty_3, duty_seen, 3)
  `KPU_COVER_BIT(cp_duty_4, duty_seen, 4)
  `KPU_COVER_BIT(cp_duty_5, duty_seen, 5)
  `KPU_COVER_BIT(cp_duty_6, duty_seen, 6)
  `KPU_COVER_BIT(cp_duty_7, duty_seen, 7)
  `KPU_COVER_BIT(cp_duty_8, duty_seen, 8)
  `KPU_COVER_BIT(cp_duty_9, duty_seen, 9)
  `KPU_COVER_BIT(cp_duty_10, duty_seen, 10)
  `KPU_COVER_BIT(cp_duty_11, duty_seen, 11)
  `KPU_COVER_BIT(cp_duty_12, duty_seen, 12)
  `KPU_COVER_BIT(cp_duty_13, duty_seen, 13)
  `KPU_COVER_BIT(cp_duty_14, duty_seen, 14)
  `KPU_COVER_BIT(cp_duty_15, duty_seen, 15)
  `KPU_COVER_BIT(cp_duty_16, duty_seen, 16)
  `KPU_COVER_BIT(cp_duty_17, duty_seen, 17)
  `KPU_COVER_BIT(cp_duty_18, duty_seen, 18)
  `KPU_COVER_BIT(cp_duty_19, duty_seen, 19)
  `KPU_COVER_BIT(cp_duty_20, duty_seen, 20)
  `KPU_COVER_BIT(cp_duty_21, duty_seen, 21)
  `KPU_COVER_BIT(cp_duty_22, duty_seen, 22)
  `KPU_COVER_BIT(cp_duty_23, duty_seen, 23)
  `KPU_COVER_BIT(cp_duty_24, duty_seen, 24)
  `KPU_COVER_BIT(cp_duty_25, duty_seen, 25)
  `KPU_COVER_BIT(cp_duty_26, duty_seen, 26)
  `KPU_COVER_BIT(cp_duty_27, duty_seen, 27)
  `KPU_COVER_BIT(cp_duty_28, duty_seen, 28)
  `KPU_COVER_BIT(cp_duty_29, duty_seen, 29)
  `KPU_COVER_BIT(cp_duty_30, duty_seen, 30)
  `KPU_COVER_BIT(cp_duty_31, duty_seen, 31)
  `KPU_COVER_BIT(cp_duty_32, duty_seen, 32)

  cp_slot_one: cover property (@(posedge clk) disable iff (!rst_n)
      cfg_slot_cycles <= 6'd1 && duty_throttled);
  cp_slot_thirty_two: cover property (@(posedge clk) disable iff (!rst_n)
      cfg_slot_cycles >= 6'd32 && duty_throttled);

  // THERMAL TRIP
  cp_trip_two_sensors: cover property (@(posedge clk) disable iff (!rst_n)
      !thermtrip && cfg_trip_en && trip_two_votes);
  cp_trip_zone_loss: cover property (@(posedge clk) disable iff (!rst_n)
      !thermtrip && cfg_loss_trip_en && |zone_lost);

endmodule

// Raise rule of a desired ratio.
module kpu_cover_raise #(
    parameter integer VALUE_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic lower,
    input logic above,
    input logic qualify,
    input logic dwell_done
);

  // The duty instances run without hysteresis, so only ratios are covered.
  generate
    if (VALUE_W == 8) begin : g_ratio
      cp_raise_refused: cover property (@(posedge clk) disable iff (!rst_n)
          enable && above && !qualify);
      cp_raise_after_dwell: cover property (@(posedge clk) disable iff (!rst_n)
          enable && !lower && qualify && dwell_done);
    end
  endgenerate

endmodule

// Sensor channel flags.
module kpu_cover_sensor (
    input logic clk,
    input logic rst_n,
    input logic sampled,
    input logic evt_low,
    input logic evt_high,
    input logic evt_stale
);

  cp_sensor_low: cover property (@(posedge clk) disable iff (!rst_n) evt_low);
  cp_sensor_high: cover property (@(posedge clk) disable iff (!rst_n) evt_high);
  cp_sensor_stale: cover property (@(posedge clk) disable iff (!rst_n) evt_stale && sampled);
  cp_sensor_never_sampled: cover property (@(posedge clk) disable iff (!rst_n)
      evt_stale && !sampled);

endmodule

// Droop states of every core.
module kpu_cover_droop #(
    parameter integer NUM_CORES = 128
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_CORES*6-1:0] droop_margin,
    input logic [            5:0] cfg_droop_light,
    input logic [  NUM_CORES-1:0] cfg_droop_en,
    input logic [  NUM_CORES-1:0] droop_skip,
    input logic [  NUM_CORES-1:0] droop_heavy
);

  logic [NUM_CORES-1:0] masked;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++)
      masked[core] = !cfg_droop_en[core] && droop_margin[core*6+:6] < cfg_droop_light;
  end

  cp_droop_light_only: cover property (@(posedge clk) disable iff (!rst_n)
      |(droop_skip & ~droop_heavy));
  cp_droop_heavy: cover property (@(posedge clk) disable iff (!rst_n) |droop_heavy);
  cp_droop_masked: cover property (@(posedge clk) disable iff (!rst_n) |masked);

endmodule

// Voltage sequencer of one plane.
module kpu_cover_dvfs (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state,
    input logic       setup,
    input logic [7:0] need_vid,
    input logic [7:0] target_vid,
    input logic       cleared_wait,
    input logic       sts_vr_timeout
);

  logic [7:0] state_seen;

  always_comb begin
    state_seen = '0;
    state_seen[state] = 1'b1;
  end

  `KPU_COVER_BIT(cp_dvfs_state_boot_wait, state_seen, 0)
  `KPU_COVER_BIT(cp_dvfs_state_boot_request, state_seen, 1)
  `KPU_COVER_BIT(cp_dvfs_state_idle, state_seen, 2)
  `KPU_COVER_BIT(cp_dvfs_state_raise, state_seen, 3)
  `KPU_COVER_BIT(cp_dvfs_state_lowering_clamp, state_seen, 4)
  `KPU_COVER_BIT(cp_dvfs_state_lowering_request, state_seen, 5)
  `KPU_COVER_BIT(cp_dvfs_state_release_wait, state_seen, 6)
  `KPU_COVER_BIT(cp_dvfs_state_fault, state_seen, 7)

  cp_dvfs_abandoned: cover property (@(posedge clk) disable iff (!rst_n)
      state == 3'd4 && !setup && need_vid > target_vid);
  cp_dvfs_fault_cleared: cover property (@(posedge clk) disable iff (!rst_n)
      state == 3'd7 && cleared_wait && !sts_vr_timeout);

endmodule

// Loop selection and tracking.
module kpu_cover_loop #(
    parameter integer BUDGET_W = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  budget_phase,
    input logic                  track_phase,
    input logic [           2:0] loop_en,
    input logic [           2:0] loop_ran,
    input logic [3*BUDGET_W-1:0] output_bus,
    input logic [3*BUDGET_W-1:0] limited_bus,
    input logic [  BUDGET_W-1:0] budget_next,
    input logic [  BUDGET_W-1:0] budget,
    input logic                  applied_short
);

  logic [2:0] selected;
  logic [2:0] above;

  always_comb begin
    for (int loop = 0; loop < 3; loop++) begin
      selected[loop] = budget_phase && loop_en[loop] &&
          limited_bus[loop*BUDGET_W+:BUDGET_W] == budget_next;
      above[loop] = loop_ran[loop] && output_bus[loop*BUDGET_W+:BUDGET_W] > budget;
    end
  end

  `KPU_COVER_BIT(cp_loop_selected_sustained, selected, 0)
  `KPU_COVER_BIT(cp_loop_selected_burst, selected, 1)
  `KPU_COVER_BIT(cp_loop_selected_temperature, selected, 2)

  cp_loop_track_budget: cover property (@(posedge clk) disable iff (!rst_n)
      track_phase && !applied_short && |above);
  cp_loop_track_applied: cover property (@(posedge clk) disable iff (!rst_n)
      track_phase && applied_short && |loop_ran);

endmodule

// Allocator runs.
module kpu_cover_alloc (
    input logic       clk,
    input logic       rst_n,
    input logic       update,
    input logic [3:0] full_mask,
    input logic       fill_valid,
    input logic       overrun
);

  cp_alloc_every_class_fits: cover property (@(posedge clk) disable iff (!rst_n)
      update && full_mask == 4'hF);
  cp_alloc_water_filled: cover property (@(posedge clk) disable iff (!rst_n)
      update && fill_valid);
  cp_alloc_overrun: cover property (@(posedge clk) disable iff (!rst_n) overrun);

endmodule

// Event log ring.
module kpu_cover_log (
    input logic clk,
    input logic rst_n,
    input logic drop,
    input logic entry_valid,
    input logic last_entry
);

  cp_log_drop_pending: cover property (@(posedge clk) disable iff (!rst_n) drop);
  cp_log_ring_wrap: cover property (@(posedge clk) disable iff (!rst_n)
      entry_valid && last_entry);

endmodule

// Residency folds.
module kpu_cover_residency (
    input logic clk,
    input logic rst_n,
    input logic read_wait,
    input logic read_busy
);

  cp_residency_read_in_fold: cover property (@(posedge clk) disable iff (!rst_n)
      read_wait && read_busy);

endmodule

// Power brake present caps and release ramp.
module kpu_cover_brake (
    input logic clk,
    input logic rst_n,
    input logic tick,
    input logic in_force,
    input logic brake,
    input logic cfg_brake_en,
    input logic busy,
    input logic ramping,
    input logic ramp,
    input logic at_rest,
    input logic boundary,
    input logic ratio_carry,
    input logic duty_saturates,
    input logic gate,
    input logic gate_open,
    input logic ratio_lowered,
    input logic duty_lowered,
    input logic ramp_end
);

  // ASSERTIONS
  cp_brake_from_idle: cover property (@(posedge clk) disable iff (!rst_n)
      in_force && !busy);
  cp_brake_again_in_ramp: cover property (@(posedge clk) disable iff (!rst_n)
      in_force && ramp);
  cp_brake_enable_cleared: cover property (@(posedge clk) disable iff (!rst_n)
      brake && !cfg_brake_en && ramping);

  // RAMP STEPS AND GATE
  cp_brake_step: cover property (@(posedge clk) disable iff (!rst_n) boundary);
  cp_brake_step_saturates: cover property (@(posedge clk) disable iff (!rst_n)
      boundary && (ratio_carry || duty_saturates));
  cp_brake_gate_closed_tick: cover property (@(posedge clk) disable iff (!rst_n)
      ramping && tick && !gate);
  cp_brake_held_off_tick: cover property (@(posedge clk) disable iff (!rst_n)
      ramping && tick && gate && !gate_open);
  cp_brake_ramp_end: cover property (@(posedge clk) disable iff (!rst_n) ramp_end);

  // COMMITTED LOWERINGS
  cp_brake_lowered_in_force: cover property (@(posedge clk) disable iff (!rst_n)
      in_force && (ratio_lowered || duty_lowered));
  cp_brake_lowered_in_ramp: cover property (@(posedge clk) disable iff (!rst_n)
      ramping && !at_rest && (ratio_lowered || duty_lowered));
  cp_brake_lowered_at_rest: cover property (@(posedge clk) disable iff (!rst_n)
      !in_force && at_rest && (ratio_lowered || duty_lowered));

endmodule

// Current limiter.
module kpu_cover_icc #(
    parameter integer NUM_CORES  = 128,
    parameter integer NUM_PLANES = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  NUM_PLANES-1:0] plane_en,
    input logic [  NUM_PLANES-1:0] peak_assert,
    input logic [  NUM_PLANES-1:0] peak_release,
    input logic [  NUM_PLANES-1:0] stale,
    input logic [  NUM_PLANES-1:0] backoff,
    input logic                    tick,
    input logic                    run_start,
    input logic                    floor_set,
    input logic [NUM_CORES*11-1:0] core_cause,
    input logic                    cfg_residency_en
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PEAK STATE ON EVERY PLANE
  // The planes seen so far are kept through resets, so a run that resets
  // in mid-traffic still counts the planes of its earlier segments.
  logic [NUM_PLANES-1:0] assert_seen = '0;
  logic [NUM_PLANES-1:0] release_seen = '0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert_seen  <= assert_seen | peak_assert;
      release_seen <= release_seen | peak_release;
    end
  end

  cp_icc_peak_assert_every_plane: cover property (@(posedge clk) disable iff (!rst_n)
      &(assert_seen | peak_assert));
  cp_icc_peak_release_every_plane: cover property (@(posedge clk) disable iff (!rst_n)
      &(release_seen | peak_release));

  // STALE AND BACK-OFF
  cp_icc_stale_enabled: cover property (@(posedge clk) disable iff (!rst_n) |(stale & plane_en));
  cp_icc_stale_disabled: cover property (@(posedge clk) disable iff (!rst_n) |(stale & ~plane_en));
  cp_icc_backoff: cover property (@(posedge clk) disable iff (!rst_n) |backoff);

  // RUNS
  cp_icc_tick_dropped: cover property (@(posedge clk) disable iff (!rst_n) tick && !run_start);
  cp_icc_floor: cover property (@(posedge clk) disable iff (!rst_n) floor_set);

  // CAUSE BITS AND RESIDENCY SLOTS
  logic [1:0] sole_seen;
  logic [1:0] tie_seen;
  logic [1:0] slot_seen;

  always_comb begin
    logic [CAUSE_W-1:0] cause;
    int others;
    sole_seen = '0;
    tie_seen  = '0;
    slot_seen = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      cause = core_cause[core*CAUSE_W+:CAUSE_W];
      // Ratio and duty sources only, as for the other sources' tie.
      others = $countones(cause[CAUSE_THERMTRIP:CAUSE_PROCHOT]) + int'(cause[CAUSE_BRAKE]);
      if (cause == CAUSE_W'(1 << CAUSE_CURRENT_PEAK)) sole_seen[0] = 1'b1;
      if (cause == CAUSE_W'(1 << CAUSE_CURRENT)) sole_seen[1] = 1'b1;
      if (cause[CAUSE_CURRENT_PEAK] && others + int'(cause[CAUSE_CURRENT]) >= 1) tie_seen[0] = 1'b1;
      if (cause[CAUSE_CURRENT] && others + int'(cause[CAUSE_CURRENT_PEAK]) >= 1) tie_seen[1] = 1'b1;
      if (cfg_residency_en && cause[CAUSE_CURRENT_PEAK]) slot_seen[0] = 1'b1;
      if (cfg_residency_en && cause[CAUSE_CURRENT]) slot_seen[1] = 1'b1;
    end
  end

  `KPU_COVER_BIT(cp_icc_sole_current_peak, sole_seen, 0)
  `KPU_COVER_BIT(cp_icc_sole_current, sole_seen, 1)
  `KPU_COVER_BIT(cp_icc_tied_current_peak, tie_seen, 0)
  `KPU_COVER_BIT(cp_icc_tied_current, tie_seen, 1)
  `KPU_COVER_BIT(cp_icc_slot_current_peak, slot_seen, 0)
  `KPU_COVER_BIT(cp_icc_slot_current, slot_seen, 1)

endmodule

bind kpu_top kpu_cover #(
    .NUM_CORES (NUM_CORES),
    .NUM_PLANES(NUM_PLANES)
) u_cover (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .cfg_prochot_in_en         (cfg_prochot_in_en),
    .cfg_prochot_out_en        (cfg_prochot_out_en),
    .cfg_prochot_assert_width  (cfg_prochot_assert_width),
    .cfg_prochot_deassert_width(cfg_prochot_deassert_width),
    .prochot_n_sync            (u_pin.prochot_n_sync),
    .prochot_n_oe              (prochot_n_oe),
    .prochot_blank             (prochot_blank),
    .evt_prochot_assert        (evt_prochot_assert),
    .evt_prochot_release       (evt_prochot_release),
    .other_socket_drive        (tb_top.u_prochot.other_pull),
    .lock                      (u_reg.lock),
    .status_clear              (u_reg.u_status.status_clear),
    .status_set                (u_reg.u_status.status_set),
    .commit                    (commit),
    .commit_write              (u_reg.u_timebase.commit_write),
    .wr_en                     (u_reg.wr_en),
    .wr_addr                   (u_reg.wr_addr),
    .core_cause                (core_cause),
    .core_duty                 (core_duty),
    .cfg_slot_cycles           (cfg_slot_cycles),
    .thermtrip                 (u_sensor.thermtrip_reg),
    .cfg_trip_en               (cfg_trip_en),
    .cfg_loss_trip_en          (cfg_loss_trip_en),
    .trip_two_votes            (u_sensor.trip_two_votes),
    .zone_lost                 (u_sensor.zone_lost)
);

bind kpu_top kpu_cover_icc #(
    .NUM_CORES (NUM_CORES),
    .NUM_PLANES(NUM_PLANES)
) u_cover_icc (
    .clk             (clk),
    .rst_n           (rst_n),
    .plane_en        (cfg_icc_en),
    .peak_assert     (evt_icc_peak_assert),
    .peak_release    (evt_icc_peak_release),
    .stale           (icc_stale),
    .backoff         (u_icc.backoff),
    .tick            (tick),
    .run_start       (u_icc.u_loop.run_start),
    .floor_set       (sts_icc_floor),
    .core_cause      (core_cause),
    .cfg_residency_en(cfg_residency_en)
);

bind kpu_resolve_raise kpu_cover_raise #(
    .VALUE_W(VALUE_W)
) u_cover_raise (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (enable),
    .lower     (lower),
    .above     (above),
    .qualify   (qualify),
    .dwell_done(dwell_done)
);

bind kpu_sensor_channel kpu_cover_sensor u_cover_sensor (
    .clk      (clk),
    .rst_n    (rst_n),
    .sampled  (sampled),
    .evt_low  (evt_low),
    .evt_high (evt_high),
    .evt_stale(evt_stale)
);

bind kpu_droop kpu_cover_droop #(
    .NUM_CORES(NUM_CORES)
) u_cover_droop (
    .clk            (clk),
    .rst_n          (rst_n),
    .droop_margin   (droop_margin),
    .cfg_droop_light(cfg_droop_light),
    .cfg_droop_en   (cfg_droop_en),
    .droop_skip     (droop_skip),
    .droop_heavy    (droop_heavy)
);

bind kpu_dvfs_plane kpu_cover_dvfs u_cover_dvfs (
    .clk           (clk),
    .rst_n         (rst_n),
    .state         (state_reg),
    .setup         (setup_reg),
    .need_vid      (need_vid_reg),
    .target_vid    (target_vid_reg),
    .cleared_wait  (cleared_wait_reg),
    .sts_vr_timeout(sts_vr_timeout)
);

bind kpu_loop_pi kpu_cover_loop #(
    .BUDGET_W(BUDGET_W)
) u_cover_loop (
    .clk          (clk),
    .rst_n        (rst_n),
    .budget_phase (run_active && run_phase == PH_BUDGET),
    .track_phase  (run_active && run_phase == PH_TRACK),
    .loop_en      (loop_en),
    .loop_ran     (loop_ran),
    .output_bus   ({g_loop[2].output_reg, g_loop[1].output_reg, g_loop[0].output_reg}),
    .limited_bus  (limited_bus),
    .budget_next  (budget_next),
    .budget       (budget_reg),
    .applied_short(applied_short_reg)
);

bind kpu_alloc kpu_cover_alloc u_cover_alloc (
    .clk       (clk),
    .rst_n     (rst_n),
    .update    (update),
    .full_mask (full_mask_reg),
    .fill_valid(fill_valid_reg),
    .overrun   (evt_alloc_overrun)
);

bind kpu_resolve_brake kpu_cover_brake u_cover_brake (
    .clk           (clk),
    .rst_n         (rst_n),
    .tick          (tick),
    .in_force      (in_force),
    .brake         (brake),
    .cfg_brake_en  (cfg_brake_en),
    .busy          (busy_reg),
    .ramping       (ramping),
    .ramp          (ramp_reg),
    .at_rest       (at_rest),
    .boundary      (boundary),
    .ratio_carry   (ratio_sum[RATIO_W]),
    .duty_saturates(duty_sum > {1'b0, DUTY_FULL}),
    .gate          (gate_reg),
    .gate_open     (gate_open),
    .ratio_lowered (ratio_lowered),
    .duty_lowered  (duty_lowered),
    .ramp_end      (ramp_end_reg)
);

bind kpu_telem_log kpu_cover_log u_cover_log (
    .clk        (clk),
    .rst_n      (rst_n),
    .drop       (|drop),
    .entry_valid(entry_valid_reg),
    .last_entry (&next_entry_reg)
);

bind kpu_telem_residency kpu_cover_residency u_cover_residency (
    .clk      (clk),
    .rst_n    (rst_n),
    .read_wait(read_wait),
    .read_busy(read_busy)
);

`undef KPU_COVER_BIT
