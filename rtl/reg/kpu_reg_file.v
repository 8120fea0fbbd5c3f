// Scalar shadowed registers and the configuration taken from their active copies.
module kpu_reg_file #(
    parameter integer NUM_PLANES = 8
) (
    input wire clk,
    input wire rst_n,

    // register writes
    input wire        wr_en,
    input wire [15:0] wr_addr,
    input wire [31:0] wr_data,
    input wire [31:0] wr_mask,
    input wire        commit,

    // shadow copies for reads
    output wire [31:0] timebase_shadow,
    output wire [31:0] pin_ctrl_shadow,
    output wire [31:0] prochot_filter_shadow,
    output wire [31:0] vrhot_filter_shadow,
    output wire [31:0] prochot_settle_shadow,
    output wire [31:0] brake_ctrl_shadow,
    output wire [31:0] brake_filter_shadow,
    output wire [31:0] brake_cap_shadow,
    output wire [31:0] brake_ramp_shadow,
    output wire [31:0] therm_ctrl_shadow,
    output wire [31:0] therm_t0_shadow,
    output wire [31:0] therm_t1_shadow,
    output wire [31:0] therm_trip_shadow,
    output wire [31:0] sensor_range_shadow,
    output wire [31:0] sensor_stale_shadow,
    output wire [31:0] droop_ctrl_shadow,
    output wire [31:0] droop_cap_shadow,
    output wire [31:0] cap_prochot_shadow,
    output wire [31:0] cap_vrhot_shadow,
    output wire [31:0] cap_thermal_shadow,
    output wire [31:0] resolve_ctrl_shadow,
    output wire [31:0] duty_ctrl_shadow,
    output wire [31:0] dvfs_hold_shadow,
    output wire [31:0] dvfs_timeout_shadow,
    output wire [31:0] pwr_weight_shadow,
    output wire [31:0] pwr_ctrl_shadow,
    output wire [31:0] leak_grid_shadow,
    output wire [31:0] pl_sustained_shadow,
    output wire [31:0] pl_burst_shadow,
    output wire [31:0] temp_target_shadow,
    output wire [31:0] gain_sustained_shadow,
    output wire [31:0] gain_burst_shadow,
    output wire [31:0] gain_temp_shadow,
    output wire [31:0] loop_margin_shadow,
    output wire [31:0] telem_ctrl_shadow,

    // timebase
    output wire [9:0] cfg_tick_cycles,
    output wire [9:0] cfg_interval_ticks,

    // pin unit
    output wire                  cfg_prochot_in_en,
    output wire                  cfg_prochot_out_en,
    output wire                  cfg_prochot_force,
    output wire [NUM_PLANES-1:0] cfg_vrhot_en,
    output wire [          15:0] cfg_prochot_assert_width,
    output wire [          15:0] cfg_prochot_deassert_width,
    output wire [          15:0] cfg_vrhot_assert_width,
    output wire [          15:0] cfg_vrhot_deassert_width,
    output wire [          15:0] cfg_prochot_settle,
    output wire [          15:0] cfg_brake_assert_width,
    output wire [          15:0] cfg_brake_deassert_width,

    // power brake
    output wire       cfg_brake_en,
    output wire [7:0] cfg_brake_ratio,
    output wire [5:0] cfg_brake_duty,
    output wire       brake_ratio_lowered,  // for one cycle after the commit
    output wire       brake_duty_lowered,
    output wire [9:0] cfg_ramp_period,
    output wire [7:0] cfg_ramp_step,
    output wire [5:0] cfg_ramp_duty_step,

    // sensor unit
    output wire        cfg_trip_en,
    output wire        cfg_loss_trip_en,
    output wire [ 9:0] cfg_t0,
    output wire [ 9:0] cfg_h0,
    output wire [ 9:0] cfg_t1,
    output wire [ 9:0] cfg_h1,
    output wire [ 9:0] cfg_trip,
    output wire [ 9:0] cfg_range_low,
    output wire [ 9:0] cfg_range_high,
    output wire [15:0] cfg_stale_ticks,

    // droop unit
    output wire [ 5:0] cfg_droop_light,
    output wire [ 5:0] cfg_droop_heavy,
    output wire [15:0] cfg_droop_quiet,
    output wire [ 7:0] cfg_droop_ratio,

    // resolver and duty modulators
    output wire [ 7:0] cfg_prochot_ratio,
    output wire [ 5:0] cfg_prochot_duty,
    output wire [ 7:0] cfg_vrhot_ratio,
    output wire [ 5:0] cfg_vrhot_duty,
    output wire [ 7:0] cfg_thermal_ratio,
    output wire [ 5:0] cfg_thermal_duty,
    output wire [15:0] cfg_dwell,
    output wire [ 7:0] cfg_hyst,
    output wire [ 5:0] cfg_slot_cycles,

    // DVFS
    output wire [15:0] cfg_dvfs_hold,
    output wire [15:0] cfg_dvfs_timeout,

    // power estimator, loops and allocator
    output wire [31:0] cfg_pwr_weight,
    output wire [ 3:0] cfg_short_shift,
    output wire [ 3:0] cfg_long_shift,
    output wire [ 2:0] cfg_loop_en,
    output wire        cfg_alloc_en,
    output wire [ 9:0] cfg_leak_temp_base,
    output wire [ 3:0] cfg_leak_temp_shift,
    output wire [ 7:0] cfg_leak_vid_base,
    output wire [ 3:0] cfg_leak_vid_shift,
    output wire [23:0] cfg_pl_sustained,
    output wire [23:0] cfg_pl_burst,
    output wire [ 9:0] cfg_temp_target,
    output wire [47:0] cfg_kp,
    output wire [47:0] cfg_ki,
    output wire [15:0] cfg_loop_margin,

    // telemetry
    output wire cfg_residency_en,
    output wire cfg_log_en
);

  `include "kpu_defs.vh"

  // FIELDS NOT NAMED IN THE SHARED HEADER
  localparam integer THERM_TRIP_EN_BIT = 0;
  localparam integer THERM_LOSS_TRIP_EN_BIT = 1;
  localparam integer PWR_SHORT_SHIFT_LSB = 0;
  localparam integer PWR_LONG_SHIFT_LSB = 8;
  localparam integer PWR_LOOP_EN_LSB = 16;
  localparam integer PWR_ALLOC_EN_BIT = 24;
  localparam integer SHIFT_W = 4;
  localparam integer LOOPS = 3;
  localparam integer LEAK_TEMP_SHIFT_LSB = 10;
  localparam integer LEAK_VID_BASE_LSB = 16;
  localparam integer LEAK_VID_SHIFT_LSB = 24;
  localparam integer GAIN_KI_LSB = 16;
  localparam integer TELEM_RESIDENCY_EN_BIT = 0;
  localparam integer TELEM_LOG_EN_BIT = 1;

  // RESET VALUES NOT NAMED IN THE SHARED HEADER
  localparam [SHIFT_W-1:0] RST_LONG_SHIFT = 4'd8;
  localparam [SHIFT_W-1:0] RST_LEAK_TEMP_SHIFT = 4'd7;
  localparam [SHIFT_W-1:0] RST_LEAK_VID_SHIFT = 4'd5;
  localparam [WEIGHT_W-1:0] RST_CLASS_WEIGHT = 8'd1;
  localparam [TEMP_W-1:0] RST_TEMP_TARGET = 10'd380;  // 95 C

  // The header's values are sized to their fields, and the words below are
  // built from them by shifts, so the width warnings are waived here only.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  // FIELD MASKS
  localparam [31:0] WORD_MASK = 32'hFFFF_FFFF;
  localparam [31:0] TIMEBASE_MASK = field_mask(INTERVAL_W, INTERVAL_LSB) | field_mask(TICK_W, 0);
  localparam [31:0] PIN_CTRL_MASK = field_mask(
      NUM_PLANES, PIN_VRHOT_EN_LSB
  ) | field_mask(
      1, PIN_FORCE_BIT
  ) | field_mask(
      1, PIN_OUT_EN_BIT
  ) | field_mask(
      1, PIN_IN_EN_BIT
  );
  localparam [31:0] FILTER_MASK = field_mask(WIDTH_W, FILTER_DEASSERT_LSB) | field_mask(WIDTH_W, 0);
  localparam [31:0] SETTLE_MASK = field_mask(WIDTH_W, 0);
  localparam [31:0] COUNT_MASK = field_mask(WIDTH_W, 0);
  localparam [31:0] THERM_CTRL_MASK = field_mask(
      1, THERM_LOSS_TRIP_EN_BIT
  ) | field_mask(
      1, THERM_TRIP_EN_BIT
  );
  localparam [31:0] THRESHOLD_MASK = field_mask(TEMP_W, HYST_LSB) | field_mask(TEMP_W, 0);
  localparam [31:0] TEMP_MASK = field_mask(TEMP_W, 0);
  localparam [31:0] STALE_MASK = field_mask(STALE_W, 0);
  localparam [31:0] DROOP_CTRL_MASK = field_mask(
      WIDTH_W, DROOP_QUIET_LSB
  ) | field_mask(
      MARGIN_W, DROOP_HEAVY_LSB
  ) | field_mask(
      MARGIN_W, 0
  );
  localparam [31:0] RATIO_MASK = field_mask(RATIO_W, 0);
  localparam [31:0] CAP_MASK = field_mask(DUTY_W, CAP_DUTY_LSB) | field_mask(RATIO_W, 0);
  localparam [31:0] RESOLVE_CTRL_MASK = field_mask(
      RATIO_W, RESOLVE_HYST_LSB
  ) | field_mask(
      WIDTH_W, 0
  );
  localparam [31:0] DUTY_CTRL_MASK = field_mask(SLOT_W, 0);
  localparam [31:0] PWR_CTRL_MASK = field_mask(
      1, PWR_ALLOC_EN_BIT
  ) | field_mask(
      LOOPS, PWR_LOOP_EN_LSB
  ) | field_mask(
      SHIFT_W, PWR_LONG_SHIFT_LSB
  ) | field_mask(
      SHIFT_W, PWR_SHORT_SHIFT_LSB
  );
  localparam [31:0] LEAK_GRID_MASK = field_mask(
      SHIFT_W, LEAK_VID_SHIFT_LSB
  ) | field_mask(
      VID_W, LEAK_VID_BASE_LSB
  ) | field_mask(
      SHIFT_W, LEAK_TEMP_SHIFT_LSB
  ) | field_mask(
      TEMP_W, 0
  );
  localparam [31:0] POWER_MASK = field_mask(POWER_W, 0);
  localparam [31:0] BRAKE_CTRL_MASK = field_mask(1, BRAKE_EN_BIT);
  localparam [31:0] BRAKE_RAMP_MASK = field_mask(
      DUTY_W, RAMP_DUTY_STEP_LSB
  ) | field_mask(
      RATIO_W, RAMP_STEP_LSB
  ) | field_mask(
      RAMP_PERIOD_W, 0
  );
  localparam [31:0] TELEM_CTRL_MASK = field_mask(
      1, TELEM_LOG_EN_BIT
  ) | field_mask(
      1, TELEM_RESIDENCY_EN_BIT
  );

  // REGISTER RESET VALUES
  localparam [31:0] TIMEBASE_RESET = (RST_INTERVAL_TICKS << INTERVAL_LSB) | RST_TICK_CYCLES;
  localparam [31:0] PIN_CTRL_RESET = (field_mask(
      NUM_PLANES, 0
  ) << PIN_VRHOT_EN_LSB) | (1 << PIN_IN_EN_BIT);
  localparam [31:0] FILTER_RESET = (RST_FILTER_WIDTH << FILTER_DEASSERT_LSB) | RST_FILTER_WIDTH;
  localparam [31:0] SETTLE_RESET = RST_SETTLE;
  localparam [31:0] BRAKE_CTRL_RESET = RST_BRAKE_EN << BRAKE_EN_BIT;
  localparam [31:0] BRAKE_CAP_RESET = (RST_BRAKE_DUTY << CAP_DUTY_LSB) | RST_BRAKE_RATIO;
  localparam [31:0] BRAKE_RAMP_RESET = (RST_RAMP_DUTY_STEP << RAMP_DUTY_STEP_LSB) |
      (RST_RAMP_STEP << RAMP_STEP_LSB) | RST_RAMP_PERIOD;
  localparam [31:0] THERM_CTRL_RESET = 1 << THERM_TRIP_EN_BIT;
  localparam [31:0] THERM_T0_RESET = (RST_HYST << HYST_LSB) | RST_T0;
  localparam [31:0] THERM_T1_RESET = (RST_HYST << HYST_LSB) | RST_T1;
  localparam [31:0] THERM_TRIP_RESET = RST_TRIP;
  localparam [31:0] SENSOR_RANGE_RESET = (RST_RANGE_HIGH << RANGE_HIGH_LSB) | RST_RANGE_LOW;
  localparam [31:0] SENSOR_STALE_RESET = RST_STALE_TICKS;
  localparam [31:0] DROOP_CTRL_RESET = RST_DROOP_QUIET << DROOP_QUIET_LSB;
  localparam [31:0] DROOP_CAP_RESET = RST_CAP_RATIO;
  localparam [31:0] CAP_PROCHOT_RESET = (RST_PROCHOT_DUTY << CAP_DUTY_LSB) | RST_CAP_RATIO;
  localparam [31:0] CAP_VRHOT_RESET = (RST_VRHOT_DUTY << CAP_DUTY_LSB) | RST_CAP_RATIO;
  localparam [31:0] CAP_THERMAL_RESET = (RST_THERMAL_DUTY << CAP_DUTY_LSB) | RST_CAP_RATIO;
  localparam [31:0] RESOLVE_CTRL_RESET = (RST_HYST_RATIO << RESOLVE_HYST_LSB) | RST_DWELL;
  localparam [31:0] DUTY_CTRL_RESET = RST_SLOT_CYCLES;
  localparam [31:0] DVFS_HOLD_RESET = RST_DVFS_HOLD;
  localparam [31:0] DVFS_TIMEOUT_RESET = RST_DVFS_TIMEOUT;
  localparam [31:0] PWR_WEIGHT_RESET = {ACT_CLASSES{RST_CLASS_WEIGHT}};
  localparam [31:0] PWR_CTRL_RESET = (RST_LONG_SHIFT << PWR_LONG_SHIFT_LSB) |
      (RST_SHORT_SHIFT << PWR_SHORT_SHIFT_LSB);
  localparam [31:0] LEAK_GRID_RESET = (RST_LEAK_VID_SHIFT << LEAK_VID_SHIFT_LSB) |
      (RST_LEAK_TEMP_SHIFT << LEAK_TEMP_SHIFT_LSB);
  localparam [31:0] POWER_RESET = field_mask(POWER_W, 0);
  localparam [31:0] TEMP_TARGET_RESET = RST_TEMP_TARGET;
  localparam [31:0] TELEM_CTRL_RESET = (1 << TELEM_LOG_EN_BIT) | (1 << TELEM_RESIDENCY_EN_BIT);

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

  function [31:0] field_mask;
    input integer width;
    input integer lsb;
    integer bit_index;
    begin
      field_mask = 32'h0;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        if (bit_index >= lsb && bit_index < lsb + width) begin
          field_mask[bit_index] = 1'b1;
        end
      end
    end
  endfunction

  // ACTIVE COPIES
  // Only the defined fields of each active word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] timebase_active;
  wire [31:0] pin_ctrl_active;
  wire [31:0] prochot_filter_active;
  wire [31:0] vrhot_filter_active;
  wire [31:0] prochot_settle_active;
  wire [31:0] brake_ctrl_active;
  wire [31:0] brake_filter_active;
  wire [31:0] brake_cap_active;
  wire [31:0] brake_ramp_active;
  wire [31:0] therm_ctrl_active;
  wire [31:0] therm_t0_active;
  wire [31:0] therm_t1_active;
  wire [31:0] therm_trip_active;
  wire [31:0] sensor_range_active;
  wire [31:0] sensor_stale_active;
  wire [31:0] droop_ctrl_active;
  wire [31:0] droop_cap_active;
  wire [31:0] cap_prochot_active;
  wire [31:0] cap_vrhot_active;
  wire [31:0] cap_thermal_active;
  wire [31:0] resolve_ctrl_active;
  wire [31:0] duty_ctrl_active;
  wire [31:0] dvfs_hold_active;
  wire [31:0] dvfs_timeout_active;
  wire [31:0] pwr_weight_active;
  wire [31:0] pwr_ctrl_active;
  wire [31:0] leak_grid_active;
  wire [31:0] pl_sustained_active;
  wire [31:0] pl_burst_active;
  wire [31:0] temp_target_active;
  wire [31:0] gain_sustained_active;
  wire [31:0] gain_burst_active;
  wire [31:0] gain_temp_active;
  wire [31:0] loop_margin_active;
  wire [31:0] telem_ctrl_active;
  /* verilator lint_on UNUSEDSIGNAL */

  // SHADOWED REGISTERS
  kpu_reg_rws #(
      .MASK (TIMEBASE_MASK),
      .RESET(TIMEBASE_RESET)
  ) u_timebase (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_TIMEBASE),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (timebase_shadow),
      .active    (timebase_active)
  );

  kpu_reg_rws #(
      .MASK (PIN_CTRL_MASK),
      .RESET(PIN_CTRL_RESET)
  ) u_pin_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_PIN_CTRL),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (pin_ctrl_shadow),
      .active    (pin_ctrl_active)
  );

  kpu_reg_rws #(
      .MASK (FILTER_MASK),
      .RESET(FILTER_RESET)
  ) u_prochot_filter (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_PROCHOT_FILTER),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (prochot_filter_shadow),
      .active    (prochot_filter_active)
  );

  kpu_reg_rws #(
      .MASK (FILTER_MASK),
      .RESET(FILTER_RESET)
  ) u_vrhot_filter (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_VRHOT_FILTER),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (vrhot_filter_shadow),
      .active    (vrhot_filter_active)
  );

  kpu_reg_rws #(
      .MASK (SETTLE_MASK),
      .RESET(SETTLE_RESET)
  ) u_prochot_settle (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_PROCHOT_SETTLE),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (prochot_settle_shadow),
      .active    (prochot_settle_active)
  );

  kpu_reg_rws #(
      .MASK (BRAKE_CTRL_MASK),
      .RESET(BRAKE_CTRL_RESET)
  ) u_brake_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_BRAKE_CTRL),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (brake_ctrl_shadow),
      .active    (brake_ctrl_active)
  );

  kpu_reg_rws #(
      .MASK (FILTER_MASK),
      .RESET(FILTER_RESET)
  ) u_brake_filter (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_BRAKE_FILTER),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (brake_filter_shadow),
      .active    (brake_filter_active)
  );

  kpu_reg_rws #(
      .MASK (CAP_MASK),
      .RESET(BRAKE_CAP_RESET)
  ) u_brake_cap (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_BRAKE_CAP),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (brake_cap_shadow),
      .active    (brake_cap_active)
  );

  kpu_reg_rws #(
      .MASK (BRAKE_RAMP_MASK),
      .RESET(BRAKE_RAMP_RESET)
  ) u_brake_ramp (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_BRAKE_RAMP),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (brake_ramp_shadow),
      .active    (brake_ramp_active)
  );

  kpu_reg_rws #(
      .MASK (THERM_CTRL_MASK),
      .RESET(THERM_CTRL_RESET)
  ) u_therm_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_THERM_CTRL),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (therm_ctrl_shadow),
      .active    (therm_ctrl_active)
  );

  kpu_reg_rws #(
      .MASK (THRESHOLD_MASK),
      .RESET(THERM_T0_RESET)
  ) u_therm_t0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_THERM_T0),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (therm_t0_shadow),
      .active    (therm_t0_active)
  );

  kpu_reg_rws #(
      .MASK (THRESHOLD_MASK),
      .RESET(THERM_T1_RESET)
  ) u_therm_t1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_THERM_T1),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (therm_t1_shadow),
      .active    (therm_t1_active)
  );

  kpu_reg_rws #(
      .MASK (TEMP_MASK),
      .RESET(THERM_TRIP_RESET)
  ) u_therm_trip (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_THERM_TRIP),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (therm_trip_shadow),
      .active    (therm_trip_active)
  );

  kpu_reg_rws #(
      .MASK (THRESHOLD_MASK),
      .RESET(SENSOR_RANGE_RESET)
  ) u_sensor_range (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_SENSOR_RANGE),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (sensor_range_shadow),
      .active    (sensor_range_active)
  );

  kpu_reg_rws #(
      .MASK (STALE_MASK),
      .RESET(SENSOR_STALE_RESET)
  ) u_sensor_stale (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_SENSOR_STALE),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (sensor_stale_shadow),
      .active    (sensor_stale_active)
  );

  kpu_reg_rws #(
      .MASK (DROOP_CTRL_MASK),
      .RESET(DROOP_CTRL_RESET)
  ) u_droop_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_DROOP_CTRL),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (droop_ctrl_shadow),
      .active    (droop_ctrl_active)
  );

  kpu_reg_rws #(
      .MASK (RATIO_MASK),
      .RESET(DROOP_CAP_RESET)
  ) u_droop_cap (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_DROOP_CAP),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (droop_cap_shadow),
      .active    (droop_cap_active)
  );

  kpu_reg_rws #(
      .MASK (CAP_MASK),
      .RESET(CAP_PROCHOT_RESET)
  ) u_cap_prochot (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_CAP_PROCHOT),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (cap_prochot_shadow),
      .active    (cap_prochot_active)
  );

  kpu_reg_rws #(
      .MASK (CAP_MASK),
      .RESET(CAP_VRHOT_RESET)
  ) u_cap_vrhot (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_CAP_VRHOT),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (cap_vrhot_shadow),
      .active    (cap_vrhot_active)
  );

  kpu_reg_rws #(
      .MASK (CAP_MASK),
      .RESET(CAP_THERMAL_RESET)
  ) u_cap_thermal (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_CAP_THERMAL),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (cap_thermal_shadow),
      .active    (cap_thermal_active)
  );

  kpu_reg_rws #(
      .MASK (RESOLVE_CTRL_MASK),
      .RESET(RESOLVE_CTRL_RESET)
  ) u_resolve_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_RESOLVE_CTRL),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (resolve_ctrl_shadow),
      .active    (resolve_ctrl_active)
  );

  kpu_reg_rws #(
      .MASK (DUTY_CTRL_MASK),
      .RESET(DUTY_CTRL_RESET)
  ) u_duty_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_DUTY_CTRL),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (duty_ctrl_shadow),
      .active    (duty_ctrl_active)
  );

  kpu_reg_rws #(
      .MASK (COUNT_MASK),
      .RESET(DVFS_HOLD_RESET)
  ) u_dvfs_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_DVFS_HOLD),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (dvfs_hold_shadow),
      .active    (dvfs_hold_active)
  );

  kpu_reg_rws #(
      .MASK (COUNT_MASK),
      .RESET(DVFS_TIMEOUT_RESET)
  ) u_dvfs_timeout (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_DVFS_TIMEOUT),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (dvfs_timeout_shadow),
      .active    (dvfs_timeout_active)
  );

  kpu_reg_rws #(
      .MASK (WORD_MASK),
      .RESET(PWR_WEIGHT_RESET)
  ) u_pwr_weight (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_PWR_WEIGHT),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (pwr_weight_shadow),
      .active    (pwr_weight_active)
  );

  // SHORT_SHIFT CLAMP
  wire [SHIFT_W-1:0] short_shift_written = wr_data[PWR_SHORT_SHIFT_LSB+:SHIFT_W];
  wire [SHIFT_W-1:0] short_shift_stored =
      (short_shift_written < SHORT_SHIFT_MIN) ? SHORT_SHIFT_MIN :
      (short_shift_written > SHORT_SHIFT_MAX) ? SHORT_SHIFT_MAX : short_shift_written;
  wire [31:0] pwr_ctrl_write_data = {wr_data[31:PWR_SHORT_SHIFT_LSB+SHIFT_W], short_shift_stored};

  kpu_reg_rws #(
      .MASK (PWR_CTRL_MASK),
      .RESET(PWR_CTRL_RESET)
  ) u_pwr_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_PWR_CTRL),
      .write_data(pwr_ctrl_write_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (pwr_ctrl_shadow),
      .active    (pwr_ctrl_active)
  );

  kpu_reg_rws #(
      .MASK (LEAK_GRID_MASK),
      .RESET(LEAK_GRID_RESET)
  ) u_leak_grid (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_LEAK_GRID),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (leak_grid_shadow),
      .active    (leak_grid_active)
  );

  kpu_reg_rws #(
      .MASK (POWER_MASK),
      .RESET(POWER_RESET)
  ) u_pl_sustained (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_PL_SUSTAINED),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (pl_sustained_shadow),
      .active    (pl_sustained_active)
  );

  kpu_reg_rws #(
      .MASK (POWER_MASK),
      .RESET(POWER_RESET)
  ) u_pl_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_PL_BURST),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (pl_burst_shadow),
      .active    (pl_burst_active)
  );

  kpu_reg_rws #(
      .MASK (TEMP_MASK),
      .RESET(TEMP_TARGET_RESET)
  ) u_temp_target (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_TEMP_TARGET),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (temp_target_shadow),
      .active    (temp_target_active)
  );

  kpu_reg_rws #(
      .MASK (WORD_MASK),
      .RESET(32'h0)
  ) u_gain_sustained (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_GAIN_SUSTAINED),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (gain_sustained_shadow),
      .active    (gain_sustained_active)
  );

  kpu_reg_rws #(
      .MASK (WORD_MASK),
      .RESET(32'h0)
  ) u_gain_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_GAIN_BURST),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (gain_burst_shadow),
      .active    (gain_burst_active)
  );

  kpu_reg_rws #(
      .MASK (WORD_MASK),
      .RESET(32'h0)
  ) u_gain_temp (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_GAIN_TEMP),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (gain_temp_shadow),
      .active    (gain_temp_active)
  );

  kpu_reg_rws #(
      .MASK (COUNT_MASK),
      .RESET(32'h0)
  ) u_loop_margin (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_LOOP_MARGIN),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (loop_margin_shadow),
      .active    (loop_margin_active)
  );

  kpu_reg_rws #(
      .MASK (TELEM_CTRL_MASK),
      .RESET(TELEM_CTRL_RESET)
  ) u_telem_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_TELEM_CTRL),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (telem_ctrl_shadow),
      .active    (telem_ctrl_active)
  );

  // TIMEBASE
  assign cfg_tick_cycles = timebase_active[0+:TICK_W];
  assign cfg_interval_ticks = timebase_active[INTERVAL_LSB+:INTERVAL_W];

  // PIN UNIT
  assign cfg_prochot_in_en = pin_ctrl_active[PIN_IN_EN_BIT];
  assign cfg_prochot_out_en = pin_ctrl_active[PIN_OUT_EN_BIT];
  assign cfg_prochot_force = pin_ctrl_active[PIN_FORCE_BIT];
  assign cfg_vrhot_en = pin_ctrl_active[PIN_VRHOT_EN_LSB+:NUM_PLANES];
  assign cfg_prochot_assert_width = prochot_filter_active[0+:WIDTH_W];
  assign cfg_prochot_deassert_width = prochot_filter_active[FILTER_DEASSERT_LSB+:WIDTH_W];
  assign cfg_vrhot_assert_width = vrhot_filter_active[0+:WIDTH_W];
  assign cfg_vrhot_deassert_width = vrhot_filter_active[FILTER_DEASSERT_LSB+:WIDTH_W];
  assign cfg_prochot_settle = prochot_settle_active[0+:WIDTH_W];
  assign cfg_brake_assert_width = brake_filter_active[0+:WIDTH_W];
  assign cfg_brake_deassert_width = brake_filter_active[FILTER_DEASSERT_LSB+:WIDTH_W];

  // POWER BRAKE
  assign cfg_brake_en = brake_ctrl_active[BRAKE_EN_BIT];
  assign cfg_brake_ratio = brake_cap_active[0+:RATIO_W];
  assign cfg_brake_duty = brake_cap_active[CAP_DUTY_LSB+:DUTY_W];
  assign cfg_ramp_period = brake_ramp_active[0+:RAMP_PERIOD_W];
  assign cfg_ramp_step = brake_ramp_active[RAMP_STEP_LSB+:RATIO_W];
  assign cfg_ramp_duty_step = brake_ramp_active[RAMP_DUTY_STEP_LSB+:DUTY_W];

  // BRAKE_CAP LOWERED AT A COMMIT
  // Once a commit has loaded, the ramp cannot tell a lowered field from one
  // that stayed, so the compare is made here in the commit cycle. The duty
  // is compared after the clamp to 32.
  wire [RATIO_W-1:0] brake_ratio_shadow = brake_cap_shadow[0+:RATIO_W];
  wire [DUTY_W-1:0] brake_duty_shadow = brake_cap_shadow[CAP_DUTY_LSB+:DUTY_W];
  wire [ DUTY_W-1:0] brake_duty_shadow_clamped =
      (brake_duty_shadow > DUTY_FULL) ? DUTY_FULL : brake_duty_shadow;
  wire [ DUTY_W-1:0] brake_duty_active_clamped =
      (cfg_brake_duty > DUTY_FULL) ? DUTY_FULL : cfg_brake_duty;
  reg brake_ratio_lowered_reg;
  reg brake_duty_lowered_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      brake_ratio_lowered_reg <= 1'b0;
      brake_duty_lowered_reg  <= 1'b0;
    end else begin
      brake_ratio_lowered_reg <= commit && (brake_ratio_shadow < cfg_brake_ratio);
      brake_duty_lowered_reg  <= commit && (brake_duty_shadow_clamped < brake_duty_active_clamped);
    end
  end

  assign brake_ratio_lowered = brake_ratio_lowered_reg;
  assign brake_duty_lowered = brake_duty_lowered_reg;

  // SENSOR UNIT
  assign cfg_trip_en = therm_ctrl_active[THERM_TRIP_EN_BIT];
  assign cfg_loss_trip_en = therm_ctrl_active[THERM_LOSS_TRIP_EN_BIT];
  assign cfg_t0 = therm_t0_active[0+:TEMP_W];
  assign cfg_h0 = therm_t0_active[HYST_LSB+:TEMP_W];
  assign cfg_t1 = therm_t1_active[0+:TEMP_W];
  assign cfg_h1 = therm_t1_active[HYST_LSB+:TEMP_W];
  assign cfg_trip = therm_trip_active[0+:TEMP_W];
  assign cfg_range_low = sensor_range_active[0+:TEMP_W];
  assign cfg_range_high = sensor_range_active[RANGE_HIGH_LSB+:TEMP_W];
  assign cfg_stale_ticks = sensor_stale_active[0+:STALE_W];

  // DROOP UNIT
  assign cfg_droop_light = droop_ctrl_active[0+:MARGIN_W];
  assign cfg_droop_heavy = droop_ctrl_active[DROOP_HEAVY_LSB+:MARGIN_W];
  assign cfg_droop_quiet = droop_ctrl_active[DROOP_QUIET_LSB+:WIDTH_W];
  assign cfg_droop_ratio = droop_cap_active[0+:RATIO_W];

  // RESOLVER AND DUTY MODULATORS
  assign cfg_prochot_ratio = cap_prochot_active[0+:RATIO_W];
  assign cfg_prochot_duty = cap_prochot_active[CAP_DUTY_LSB+:DUTY_W];
  assign cfg_vrhot_ratio = cap_vrhot_active[0+:RATIO_W];
  assign cfg_vrhot_duty = cap_vrhot_active[CAP_DUTY_LSB+:DUTY_W];
  assign cfg_thermal_ratio = cap_thermal_active[0+:RATIO_W];
  assign cfg_thermal_duty = cap_thermal_active[CAP_DUTY_LSB+:DUTY_W];
  assign cfg_dwell = resolve_ctrl_active[0+:WIDTH_W];
  assign cfg_hyst = resolve_ctrl_active[RESOLVE_HYST_LSB+:RATIO_W];
  assign cfg_slot_cycles = duty_ctrl_active[0+:SLOT_W];

  // DVFS
  assign cfg_dvfs_hold = dvfs_hold_active[0+:WIDTH_W];
  assign cfg_dvfs_timeout = dvfs_timeout_active[0+:WIDTH_W];

  // POWER ESTIMATOR, LOOPS AND ALLOCATOR
  assign cfg_pwr_weight = pwr_weight_active[0+:ACT_CLASSES*WEIGHT_W];
  assign cfg_short_shift = pwr_ctrl_active[PWR_SHORT_SHIFT_LSB+:SHIFT_W];
  assign cfg_long_shift = pwr_ctrl_active[PWR_LONG_SHIFT_LSB+:SHIFT_W];
  assign cfg_loop_en = pwr_ctrl_active[PWR_LOOP_EN_LSB+:LOOPS];
  assign cfg_alloc_en = pwr_ctrl_active[PWR_ALLOC_EN_BIT];
  assign cfg_leak_temp_base = leak_grid_active[0+:TEMP_W];
  assign cfg_leak_temp_shift = leak_grid_active[LEAK_TEMP_SHIFT_LSB+:SHIFT_W];
  assign cfg_leak_vid_base = leak_grid_active[LEAK_VID_BASE_LSB+:VID_W];
  assign cfg_leak_vid_shift = leak_grid_active[LEAK_VID_SHIFT_LSB+:SHIFT_W];
  assign cfg_pl_sustained = pl_sustained_active[0+:POWER_W];
  assign cfg_pl_burst = pl_burst_active[0+:POWER_W];
  assign cfg_temp_target = temp_target_active[0+:TEMP_W];
  assign cfg_loop_margin = loop_margin_active[0+:GAIN_W];

  // Loops are packed sustained, burst, temperature.
  assign cfg_kp = {
    gain_temp_active[0+:GAIN_W], gain_burst_active[0+:GAIN_W], gain_sustained_active[0+:GAIN_W]
  };
  assign cfg_ki = {
    gain_temp_active[GAIN_KI_LSB+:GAIN_W],
    gain_burst_active[GAIN_KI_LSB+:GAIN_W],
    gain_sustained_active[GAIN_KI_LSB+:GAIN_W]
  };

  // TELEMETRY
  assign cfg_residency_en = telem_ctrl_active[TELEM_RESIDENCY_EN_BIT];
  assign cfg_log_en = telem_ctrl_active[TELEM_LOG_EN_BIT];

endmodule
