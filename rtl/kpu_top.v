// Kintore-PCU power, thermal and droop management controller.

module kpu_top #(
    parameter integer NUM_CORES   = 128,
    parameter integer NUM_PLANES  = 8,
    parameter integer NUM_SENSORS = 64
) (
    input wire clk,
    input wire rst_n,

    // APB4 register bus
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // PROCHOT_N, PWRBRK_N and THERMTRIP_N pads
    input  wire prochot_n_i,
    output wire prochot_n_oe,
    input  wire pwrbrk_n_i,
    output wire thermtrip_n,

    // regulators, one per plane
    output wire [NUM_PLANES*8-1:0] m_vr_vid,
    output wire [  NUM_PLANES-1:0] m_vr_req,
    input  wire [  NUM_PLANES-1:0] m_vr_ack,
    input  wire [  NUM_PLANES-1:0] vrhot_n_i,

    // regulator current telemetry, one channel per plane
    input wire [NUM_PLANES*10-1:0] vr_imon,
    input wire [   NUM_PLANES-1:0] vr_imon_toggle,

    // temperature sensor channels
    input wire [NUM_SENSORS*10-1:0] sensor_code,
    input wire [   NUM_SENSORS-1:0] sensor_toggle,

    // droop detectors and activity counters, per core
    input wire [ NUM_CORES*6-1:0] droop_margin,
    input wire [NUM_CORES*16-1:0] activity,

    // clock generators, per core
    output wire [NUM_CORES*8-1:0] m_clk_ratio,
    input  wire [  NUM_CORES-1:0] m_clk_ack,
    output wire [  NUM_CORES-1:0] core_clk_en,
    output wire [  NUM_CORES-1:0] core_skip
);

  `include "kpu_defs.vh"

  genvar core;

  // TIMEBASE AND ACTIVE CONFIGURATION
  wire tick;
  wire interval;
  wire commit;
  wire [USEC_W-1:0] usec;

  wire cfg_prochot_in_en;
  wire cfg_prochot_out_en;
  wire cfg_prochot_force;
  wire [NUM_PLANES-1:0] cfg_vrhot_en;
  wire [WIDTH_W-1:0] cfg_prochot_assert_width;
  wire [WIDTH_W-1:0] cfg_prochot_deassert_width;
  wire [WIDTH_W-1:0] cfg_vrhot_assert_width;
  wire [WIDTH_W-1:0] cfg_vrhot_deassert_width;
  wire [WIDTH_W-1:0] cfg_prochot_settle;
  wire [WIDTH_W-1:0] cfg_brake_assert_width;
  wire [WIDTH_W-1:0] cfg_brake_deassert_width;

  wire cfg_brake_en;
  wire [RATIO_W-1:0] cfg_brake_ratio;
  wire [DUTY_W-1:0] cfg_brake_duty;
  wire brake_ratio_lowered;
  wire brake_duty_lowered;
  wire [RAMP_PERIOD_W-1:0] cfg_ramp_period;
  wire [RATIO_W-1:0] cfg_ramp_step;
  wire [DUTY_W-1:0] cfg_ramp_duty_step;

  wire cfg_trip_en;
  wire cfg_loss_trip_en;
  wire [TEMP_W-1:0] cfg_t0;
  wire [TEMP_W-1:0] cfg_h0;
  wire [TEMP_W-1:0] cfg_t1;
  wire [TEMP_W-1:0] cfg_h1;
  wire [TEMP_W-1:0] cfg_trip;
  wire [TEMP_W-1:0] cfg_range_low;
  wire [TEMP_W-1:0] cfg_range_high;
  wire [STALE_W-1:0] cfg_stale_ticks;
  wire [NUM_SENSORS*TRIM_W-1:0] cfg_trim;

  wire [MARGIN_W-1:0] cfg_droop_light;
  wire [MARGIN_W-1:0] cfg_droop_heavy;
  wire [WIDTH_W-1:0] cfg_droop_quiet;
  wire [RATIO_W-1:0] cfg_droop_ratio;
  wire [NUM_CORES-1:0] cfg_droop_en;

  wire [RATIO_W-1:0] cfg_prochot_ratio;
  wire [DUTY_W-1:0] cfg_prochot_duty;
  wire [RATIO_W-1:0] cfg_vrhot_ratio;
  wire [DUTY_W-1:0] cfg_vrhot_duty;
  wire [RATIO_W-1:0] cfg_thermal_ratio;
  wire [DUTY_W-1:0] cfg_thermal_duty;
  wire [WIDTH_W-1:0] cfg_dwell;
  wire [RATIO_W-1:0] cfg_hyst;
  wire [SLOT_W-1:0] cfg_slot_cycles;
  wire [NUM_CORES*RATIO_W-1:0] cfg_sw_ratio;
  wire [NUM_CORES*DUTY_W-1:0] cfg_sw_duty;

  wire [VF_POINTS*VID_W-1:0] cfg_vf_vid;
  wire [VF_POINTS*RATIO_W-1:0] cfg_vf_ratio;
  wire [WIDTH_W-1:0] cfg_dvfs_hold;
  wire [WIDTH_W-1:0] cfg_dvfs_timeout;

  wire [ACT_CLASSES*WEIGHT_W-1:0] cfg_pwr_weight;
  wire [3:0] cfg_short_shift;
  wire [3:0] cfg_long_shift;
  wire [2:0] cfg_loop_en;
  wire cfg_alloc_en;
  wire [TEMP_W-1:0] cfg_leak_temp_base;
  wire [3:0] cfg_leak_temp_shift;
  wire [VID_W-1:0] cfg_leak_vid_base;
  wire [3:0] cfg_leak_vid_shift;
  wire [POWER_W-1:0] cfg_pl_sustained;
  wire [POWER_W-1:0] cfg_pl_burst;
  wire [TEMP_W-1:0] cfg_temp_target;
  wire [3*GAIN_W-1:0] cfg_kp;
  wire [3*GAIN_W-1:0] cfg_ki;
  wire [GAIN_W-1:0] cfg_loop_margin;
  wire [LEAK_POINTS*LEAK_W-1:0] cfg_leak_table;
  wire [NUM_CORES*RATIO_W-1:0] cfg_core_min;
  wire [NUM_CORES*RATIO_W-1:0] cfg_core_max;
  wire [NUM_CORES*WEIGHT_W-1:0] cfg_core_weight;
  wire [NUM_CORES*CLASS_W-1:0] cfg_core_class;

  wire cfg_residency_en;
  wire cfg_log_en;

  // UNIT OUTPUTS
  wire prochot_ext;
  wire prochot_drive;
  wire prochot_blank;
  wire [NUM_PLANES-1:0] vrhot;
  wire evt_prochot_assert;
  wire evt_prochot_release;
  wire evt_drive_on;
  wire evt_drive_off;
  wire [NUM_PLANES-1:0] evt_vrhot_assert;
  wire [NUM_PLANES-1:0] evt_vrhot_release;
  wire brake;
  wire brake_ramp;
  wire evt_brake_assert;
  wire evt_brake_release;
  wire evt_brake_ramp_end;

  wire [NUM_PLANES-1:0] zone_warm;
  wire therm_hot;
  wire thermtrip;
  wire [NUM_PLANES*TEMP_W-1:0] zone_max;
  wire [NUM_PLANES-1:0] zone_max_valid;
  wire [TEMP_W-1:0] chip_max;
  wire chip_max_valid;
  wire [NUM_SENSORS*TEMP_W-1:0] sensor_value;
  wire [NUM_SENSORS-1:0] sensor_valid;
  wire [NUM_SENSORS-1:0] sensor_stale;
  wire [NUM_SENSORS-1:0] sensor_low;
  wire [NUM_SENSORS-1:0] sensor_high;
  wire [NUM_PLANES-1:0] evt_zone_warm;
  wire [NUM_PLANES-1:0] evt_zone_cool;
  wire evt_hot_on;
  wire evt_hot_off;
  wire evt_thermtrip;
  wire [NUM_SENSORS-1:0] evt_sensor_stale;
  wire [NUM_SENSORS-1:0] evt_sensor_low;
  wire [NUM_SENSORS-1:0] evt_sensor_high;

  wire [NUM_CORES*DUTY_W-1:0] core_duty;
  wire [NUM_CORES*CAUSE_W-1:0] core_cause;
  wire [NUM_PLANES*RATIO_W-1:0] plane_need_ratio;
  wire [NUM_CORES-1:0] core_settled;

  wire [NUM_CORES-1:0] droop_skip;
  wire [NUM_CORES-1:0] droop_heavy;
  wire [NUM_CORES-1:0] evt_droop_heavy;
  wire [NUM_PLANES*RATIO_W-1:0] plane_ceiling;
  wire [NUM_PLANES-1:0] plane_ceiling_top;
  wire [NUM_PLANES*RATIO_W-1:0] plane_top_ratio;
  wire [NUM_CORES*RATIO_W-1:0] usable_ratio;
  wire [NUM_CORES-1:0] core_window;
  wire [NUM_PLANES*VID_W-1:0] plane_vid;
  wire [NUM_PLANES*32-1:0] plane_state;
  wire [RATIO_W-1:0] floor_ratio;
  wire [RATIO_W-1:0] point15_ratio;
  wire evt_vf_reject;
  wire [NUM_PLANES-1:0] evt_vr_timeout;
  wire [NUM_PLANES-1:0] evt_dvfs_raised;
  wire [NUM_PLANES-1:0] evt_dvfs_lowered;
  wire [STATUS_W-1:0] sts_value;
  wire [POWER_W-1:0] pwr_short;
  wire [POWER_W-1:0] pwr_long;
  wire [POWER_W-1:0] pwr_dynamic;
  wire [POWER_W-1:0] pwr_leak;
  wire pwr_valid;
  wire [31:0] log_status;
  wire [15:0] log_dropped;
  wire evt_drop;
  wire win_req;
  wire [15:0] win_addr;
  wire [31:0] win_rdata;
  wire win_ready;
  wire win_err;

  wire [NUM_CORES*RATIO_W-1:0] power_ratio;
  wire [15:0] chip_budget;
  wire budget_valid;
  wire evt_power_floor;
  wire evt_alloc_overrun;

  // CURRENT LIMITER
  wire [RATIO_W-1:0] cfg_current_ratio;
  wire [DUTY_W-1:0] cfg_current_duty;
  wire [NUM_PLANES-1:0] cfg_icc_en;
  wire [ICC_SHIFT_W-1:0] cfg_icc_shift;
  wire cfg_icc_loop_en;
  wire [IMON_W-1:0] cfg_icc_limit;
  wire [IMON_W-1:0] cfg_icc_hyst;
  wire [IMON_W-1:0] cfg_icc_sustained;
  wire [STALE_W-1:0] cfg_icc_stale;
  wire [GAIN_W-1:0] cfg_icc_kp;
  wire [GAIN_W-1:0] cfg_icc_ki;
  wire [RATIO_W-1:0] cfg_icc_backoff;

  wire [NUM_PLANES-1:0] plane_held;
  wire [NUM_PLANES-1:0] plane_raising;
  wire [NUM_PLANES-1:0] plane_brake_caught_up;
  wire [RATIO_W-1:0] present_ratio;
  wire [NUM_PLANES*RATIO_W-1:0] plane_ratio_max;

  wire [NUM_PLANES-1:0] peak_cap_active;
  wire [NUM_PLANES-1:0] peak_event;
  wire [NUM_PLANES*RATIO_W-1:0] current_cap;
  wire [NUM_PLANES-1:0] current_cap_active;
  wire [NUM_PLANES-1:0] icc_peak;
  wire [NUM_PLANES-1:0] icc_valid;
  wire [NUM_PLANES-1:0] icc_stale;
  wire [NUM_PLANES*IMON_W-1:0] icc_sample;
  wire [NUM_PLANES*IMON_W-1:0] icc_average;
  wire sts_icc_peak;
  wire sts_icc_stale;
  wire sts_icc_floor;
  wire [NUM_PLANES-1:0] evt_icc_peak_assert;
  wire [NUM_PLANES-1:0] evt_icc_peak_release;
  wire [NUM_PLANES-1:0] evt_icc_stale;

  // STATUS SET PULSES
  wire [STATUS_W-1:0] sts_set;

  assign sts_set[STS_COMMIT_DONE]   = 1'b0;
  assign sts_set[STS_PROCHOT_EXT]   = evt_prochot_assert;
  assign sts_set[STS_VRHOT]         = |evt_vrhot_assert;
  assign sts_set[STS_ZONE_WARM]     = |evt_zone_warm;
  assign sts_set[STS_THERM_HOT]     = evt_hot_on;
  assign sts_set[STS_THERMTRIP]     = evt_thermtrip;
  assign sts_set[STS_SENSOR_STALE]  = |evt_sensor_stale;
  assign sts_set[STS_SENSOR_LOW]    = |evt_sensor_low;
  assign sts_set[STS_SENSOR_HIGH]   = |evt_sensor_high;
  assign sts_set[STS_DROOP_HEAVY]   = |evt_droop_heavy;
  assign sts_set[STS_POWER_FLOOR]   = evt_power_floor;
  assign sts_set[STS_ALLOC_OVERRUN] = evt_alloc_overrun;
  assign sts_set[STS_VR_TIMEOUT]    = |evt_vr_timeout;
  assign sts_set[STS_VF_REJECT]     = evt_vf_reject;
  assign sts_set[STS_EVENT_DROP]    = evt_drop;
  assign sts_set[STS_PROCHOT_DRIVE] = evt_drive_on;
  assign sts_set[STS_BRAKE]         = evt_brake_assert;

  assign sts_set[STS_ICC_PEAK]      = sts_icc_peak;
  assign sts_set[STS_ICC_STALE]     = sts_icc_stale;
  assign sts_set[STS_ICC_FLOOR]     = sts_icc_floor;

  // REGISTER UNIT
  kpu_reg #(
      .NUM_CORES  (NUM_CORES),
      .NUM_PLANES (NUM_PLANES),
      .NUM_SENSORS(NUM_SENSORS)
  ) u_reg (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_apb_psel                (s_apb_psel),
      .s_apb_penable             (s_apb_penable),
      .s_apb_pwrite              (s_apb_pwrite),
      .s_apb_paddr               (s_apb_paddr),
      .s_apb_pwdata              (s_apb_pwdata),
      .s_apb_pstrb               (s_apb_pstrb),
      .s_apb_pprot               (s_apb_pprot),
      .s_apb_prdata              (s_apb_prdata),
      .s_apb_pready              (s_apb_pready),
      .s_apb_pslverr             (s_apb_pslverr),
      .irq                       (irq),
      .sts_value                 (sts_value),
      .tick                      (tick),
      .interval                  (interval),
      .commit                    (commit),
      .usec                      (usec),
      .cfg_prochot_in_en         (cfg_prochot_in_en),
      .cfg_prochot_out_en        (cfg_prochot_out_en),
      .cfg_prochot_force         (cfg_prochot_force),
      .cfg_vrhot_en              (cfg_vrhot_en),
      .cfg_prochot_assert_width  (cfg_prochot_assert_width),
      .cfg_prochot_deassert_width(cfg_prochot_deassert_width),
      .cfg_vrhot_assert_width    (cfg_vrhot_assert_width),
      .cfg_vrhot_deassert_width  (cfg_vrhot_deassert_width),
      .cfg_prochot_settle        (cfg_prochot_settle),
      .cfg_brake_assert_width    (cfg_brake_assert_width),
      .cfg_brake_deassert_width  (cfg_brake_deassert_width),
      .cfg_brake_en              (cfg_brake_en),
      .cfg_brake_ratio           (cfg_brake_ratio),
      .cfg_brake_duty            (cfg_brake_duty),
      .brake_ratio_lowered       (brake_ratio_lowered),
      .brake_duty_lowered        (brake_duty_lowered),
      .cfg_ramp_period           (cfg_ramp_period),
      .cfg_ramp_step             (cfg_ramp_step),
      .cfg_ramp_duty_step        (cfg_ramp_duty_step),
      .cfg_trip_en               (cfg_trip_en),
      .cfg_loss_trip_en          (cfg_loss_trip_en),
      .cfg_t0                    (cfg_t0),
      .cfg_h0                    (cfg_h0),
      .cfg_t1                    (cfg_t1),
      .cfg_h1                    (cfg_h1),
      .cfg_trip                  (cfg_trip),
      .cfg_range_low             (cfg_range_low),
      .cfg_range_high            (cfg_range_high),
      .cfg_stale_ticks           (cfg_stale_ticks),
      .cfg_trim                  (cfg_trim),
      .cfg_droop_light           (cfg_droop_light),
      .cfg_droop_heavy           (cfg_droop_heavy),
      .cfg_droop_quiet           (cfg_droop_quiet),
      .cfg_droop_ratio           (cfg_droop_ratio),
      .cfg_droop_en              (cfg_droop_en),
      .cfg_prochot_ratio         (cfg_prochot_ratio),
      .cfg_prochot_duty          (cfg_prochot_duty),
      .cfg_vrhot_ratio           (cfg_vrhot_ratio),
      .cfg_vrhot_duty            (cfg_vrhot_duty),
      .cfg_thermal_ratio         (cfg_thermal_ratio),
      .cfg_thermal_duty          (cfg_thermal_duty),
      .cfg_dwell                 (cfg_dwell),
      .cfg_hyst                  (cfg_hyst),
      .cfg_slot_cycles           (cfg_slot_cycles),
      .cfg_sw_ratio              (cfg_sw_ratio),
      .cfg_sw_duty               (cfg_sw_duty),
      // read by the resolver once its current sources are wired
      /* verilator lint_off PINCONNECTEMPTY */
      .cfg_current_ratio         (cfg_current_ratio),
      .cfg_current_duty          (cfg_current_duty),
      /* verilator lint_on PINCONNECTEMPTY */
      .cfg_vf_vid                (cfg_vf_vid),
      .cfg_vf_ratio              (cfg_vf_ratio),
      .cfg_dvfs_hold             (cfg_dvfs_hold),
      .cfg_dvfs_timeout          (cfg_dvfs_timeout),
      .cfg_pwr_weight            (cfg_pwr_weight),
      .cfg_short_shift           (cfg_short_shift),
      .cfg_long_shift            (cfg_long_shift),
      .cfg_loop_en               (cfg_loop_en),
      .cfg_alloc_en              (cfg_alloc_en),
      .cfg_leak_temp_base        (cfg_leak_temp_base),
      .cfg_leak_temp_shift       (cfg_leak_temp_shift),
      .cfg_leak_vid_base         (cfg_leak_vid_base),
      .cfg_leak_vid_shift        (cfg_leak_vid_shift),
      .cfg_pl_sustained          (cfg_pl_sustained),
      .cfg_pl_burst              (cfg_pl_burst),
      .cfg_temp_target           (cfg_temp_target),
      .cfg_kp                    (cfg_kp),
      .cfg_ki                    (cfg_ki),
      .cfg_loop_margin           (cfg_loop_margin),
      .cfg_leak_table            (cfg_leak_table),
      .cfg_core_min              (cfg_core_min),
      .cfg_core_max              (cfg_core_max),
      .cfg_core_weight           (cfg_core_weight),
      .cfg_core_class            (cfg_core_class),
      /* verilator lint_off PINCONNECTEMPTY */
      .cfg_icc_en                (cfg_icc_en),
      .cfg_icc_shift             (cfg_icc_shift),
      .cfg_icc_loop_en           (cfg_icc_loop_en),
      .cfg_icc_limit             (cfg_icc_limit),
      .cfg_icc_hyst              (cfg_icc_hyst),
      .cfg_icc_sustained         (cfg_icc_sustained),
      .cfg_icc_stale             (cfg_icc_stale),
      .cfg_icc_kp                (cfg_icc_kp),
      .cfg_icc_ki                (cfg_icc_ki),
      .cfg_icc_backoff           (cfg_icc_backoff),
      /* verilator lint_on PINCONNECTEMPTY */
      .cfg_residency_en          (cfg_residency_en),
      .cfg_log_en                (cfg_log_en),
      .sts_set                   (sts_set),
      .sensor_stale_set          (evt_sensor_stale),
      .sensor_low_set            (evt_sensor_low),
      .sensor_high_set           (evt_sensor_high),
      .hw_thermtrip              (thermtrip),
      .hw_therm_hot              (therm_hot),
      .hw_prochot_ext            (prochot_ext),
      .hw_prochot_drive          (prochot_drive),
      .hw_prochot_blank          (prochot_blank),
      .hw_brake                  (brake),
      .hw_brake_ramp             (brake_ramp),
      .hw_zone_warm              (zone_warm),
      .hw_vrhot                  (vrhot),
      .sensor_value              (sensor_value),
      .sensor_valid              (sensor_valid),
      .sensor_stale              (sensor_stale),
      .sensor_low                (sensor_low),
      .sensor_high               (sensor_high),
      .zone_max                  (zone_max),
      .zone_max_valid            (zone_max_valid),
      .chip_max                  (chip_max),
      .chip_max_valid            (chip_max_valid),
      .plane_state               (plane_state),
      .pwr_short                 (pwr_short),
      .pwr_long                  (pwr_long),
      .chip_budget               ({16'h0, chip_budget}),
      .log_status                (log_status),
      .log_dropped               (log_dropped),
      .icc_sample                (icc_sample),
      .icc_valid                 (icc_valid),
      .icc_peak                  (icc_peak),
      .icc_stale                 (icc_stale),
      .icc_average               (icc_average),
      .icc_cap                   (current_cap),
      .win_req                   (win_req),
      .win_addr                  (win_addr),
      .win_rdata                 (win_rdata),
      .win_ready                 (win_ready),
      .win_err                   (win_err)
  );

  // PIN UNIT
  kpu_pin #(
      .NUM_PLANES(NUM_PLANES)
  ) u_pin (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .prochot_n_i               (prochot_n_i),
      .vrhot_n_i                 (vrhot_n_i),
      .pwrbrk_n_i                (pwrbrk_n_i),
      .therm_hot                 (therm_hot),
      .cfg_prochot_in_en         (cfg_prochot_in_en),
      .cfg_prochot_out_en        (cfg_prochot_out_en),
      .cfg_prochot_force         (cfg_prochot_force),
      .cfg_vrhot_en              (cfg_vrhot_en),
      .cfg_prochot_assert_width  (cfg_prochot_assert_width),
      .cfg_prochot_deassert_width(cfg_prochot_deassert_width),
      .cfg_vrhot_assert_width    (cfg_vrhot_assert_width),
      .cfg_vrhot_deassert_width  (cfg_vrhot_deassert_width),
      .cfg_prochot_settle        (cfg_prochot_settle),
      .cfg_brake_assert_width    (cfg_brake_assert_width),
      .cfg_brake_deassert_width  (cfg_brake_deassert_width),
      .prochot_n_oe              (prochot_n_oe),
      .prochot_ext               (prochot_ext),
      .prochot_drive             (prochot_drive),
      .prochot_blank             (prochot_blank),
      .vrhot                     (vrhot),
      .brake                     (brake),
      .evt_prochot_assert        (evt_prochot_assert),
      .evt_prochot_release       (evt_prochot_release),
      .evt_drive_on              (evt_drive_on),
      .evt_drive_off             (evt_drive_off),
      .evt_vrhot_assert          (evt_vrhot_assert),
      .evt_vrhot_release         (evt_vrhot_release),
      .evt_brake_assert          (evt_brake_assert),
      .evt_brake_release         (evt_brake_release)
  );

  // SENSOR UNIT
  kpu_sensor #(
      .NUM_SENSORS(NUM_SENSORS),
      .NUM_PLANES (NUM_PLANES)
  ) u_sensor (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .sensor_code     (sensor_code),
      .sensor_toggle   (sensor_toggle),
      .cfg_trip_en     (cfg_trip_en),
      .cfg_loss_trip_en(cfg_loss_trip_en),
      .cfg_t0          (cfg_t0),
      .cfg_h0          (cfg_h0),
      .cfg_t1          (cfg_t1),
      .cfg_h1          (cfg_h1),
      .cfg_trip        (cfg_trip),
      .cfg_range_low   (cfg_range_low),
      .cfg_range_high  (cfg_range_high),
      .cfg_stale_ticks (cfg_stale_ticks),
      .cfg_trim        (cfg_trim),
      .zone_warm       (zone_warm),
      .therm_hot       (therm_hot),
      .thermtrip       (thermtrip),
      .thermtrip_n     (thermtrip_n),
      .zone_max        (zone_max),
      .zone_max_valid  (zone_max_valid),
      .chip_max        (chip_max),
      .chip_max_valid  (chip_max_valid),
      .sensor_value    (sensor_value),
      .sensor_valid    (sensor_valid),
      .sensor_stale    (sensor_stale),
      .sensor_low      (sensor_low),
      .sensor_high     (sensor_high),
      .evt_zone_warm   (evt_zone_warm),
      .evt_zone_cool   (evt_zone_cool),
      .evt_hot_on      (evt_hot_on),
      .evt_hot_off     (evt_hot_off),
      .evt_thermtrip   (evt_thermtrip),
      .evt_sensor_stale(evt_sensor_stale),
      .evt_sensor_low  (evt_sensor_low),
      .evt_sensor_high (evt_sensor_high)
  );

  // CURRENT LIMITER
  kpu_icc #(
      .NUM_PLANES(NUM_PLANES)
  ) u_icc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .vr_imon              (vr_imon),
      .vr_imon_toggle       (vr_imon_toggle),
      .tick                 (tick),
      .icc_en               (cfg_icc_en),
      .icc_shift            (cfg_icc_shift),
      .icc_loop_en          (cfg_icc_loop_en),
      .icc_limit            (cfg_icc_limit),
      .icc_hyst             (cfg_icc_hyst),
      .icc_sustained        (cfg_icc_sustained),
      .icc_stale_ticks      (cfg_icc_stale),
      .icc_kp               (cfg_icc_kp),
      .icc_ki               (cfg_icc_ki),
      .icc_backoff          (cfg_icc_backoff),
      .point0_ratio         (floor_ratio),
      .point15_ratio        (point15_ratio),
      .plane_held           (plane_held),
      .plane_raising        (plane_raising),
      .plane_brake_caught_up(plane_brake_caught_up),
      .present_ratio        (present_ratio),
      .plane_ratio_max      (plane_ratio_max),
      .peak_cap_active      (peak_cap_active),
      .peak_event           (peak_event),
      .current_cap          (current_cap),
      .current_cap_active   (current_cap_active),
      .peak_state           (icc_peak),
      .imon_valid           (icc_valid),
      .imon_stale           (icc_stale),
      .imon_sample          (icc_sample),
      .imon_average         (icc_average),
      .status_peak_set      (sts_icc_peak),
      .status_stale_set     (sts_icc_stale),
      .status_floor_set     (sts_icc_floor),
      .event_peak_assert    (evt_icc_peak_assert),
      .event_peak_release   (evt_icc_peak_release),
      .event_stale          (evt_icc_stale),
      .run_busy             ()
  );

  // THROTTLE RESOLVER
  kpu_resolve #(
      .NUM_CORES (NUM_CORES),
      .NUM_PLANES(NUM_PLANES)
  ) u_resolve (
      .clk                  (clk),
      .rst_n                (rst_n),
      .prochot_ext          (prochot_ext),
      .vrhot                (vrhot),
      .zone_warm            (zone_warm),
      .therm_hot            (therm_hot),
      .thermtrip            (thermtrip),
      .droop_skip           (droop_skip),
      .droop_heavy          (droop_heavy),
      .power_ratio          (power_ratio),
      .plane_ceiling        (plane_ceiling),
      .plane_ceiling_top    (plane_ceiling_top),
      .plane_top_ratio      (plane_top_ratio),
      .tick                 (tick),
      .brake                (brake),
      .cfg_brake_en         (cfg_brake_en),
      .cfg_brake_ratio      (cfg_brake_ratio),
      .cfg_brake_duty       (cfg_brake_duty),
      .brake_ratio_lowered  (brake_ratio_lowered),
      .brake_duty_lowered   (brake_duty_lowered),
      .cfg_ramp_period      (cfg_ramp_period),
      .cfg_ramp_step        (cfg_ramp_step),
      .cfg_ramp_duty_step   (cfg_ramp_duty_step),
      .brake_ramp           (brake_ramp),
      .evt_brake_ramp_end   (evt_brake_ramp_end),
      .peak_cap_active      (peak_cap_active),
      .peak_event           (peak_event),
      .current_cap          (current_cap),
      .current_cap_active   (current_cap_active),
      .cfg_current_ratio    (cfg_current_ratio),
      .cfg_current_duty     (cfg_current_duty),
      .plane_held           (plane_held),
      .plane_ratio_max      (plane_ratio_max),
      .plane_raising        (plane_raising),
      .plane_brake_caught_up(plane_brake_caught_up),
      .m_clk_ack            (m_clk_ack),
      .cfg_prochot_ratio    (cfg_prochot_ratio),
      .cfg_prochot_duty     (cfg_prochot_duty),
      .cfg_vrhot_ratio      (cfg_vrhot_ratio),
      .cfg_vrhot_duty       (cfg_vrhot_duty),
      .cfg_thermal_ratio    (cfg_thermal_ratio),
      .cfg_thermal_duty     (cfg_thermal_duty),
      .cfg_droop_ratio      (cfg_droop_ratio),
      .cfg_trip_ratio       (floor_ratio),
      .cfg_sw_ratio         (cfg_sw_ratio),
      .cfg_sw_duty          (cfg_sw_duty),
      .cfg_dwell            (cfg_dwell),
      .cfg_hyst             (cfg_hyst),
      .m_clk_ratio          (m_clk_ratio),
      .core_duty            (core_duty),
      .core_skip            (core_skip),
      .core_cause           (core_cause),
      .plane_need_ratio     (plane_need_ratio),
      .core_settled         (core_settled),
      .usable_ratio         (usable_ratio),
      .core_window          (core_window),
      .present_ratio        (present_ratio)
  );

  // DUTY-CYCLE MODULATORS
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_duty
      kpu_duty #(
          .START_SLOT(core % 32)
      ) u_duty (
          .clk            (clk),
          .rst_n          (rst_n),
          .duty           (core_duty[core*DUTY_W+:DUTY_W]),
          .cfg_slot_cycles(cfg_slot_cycles),
          .core_clk_en    (core_clk_en[core])
      );
    end
  endgenerate

  // DROOP UNIT
  kpu_droop #(
      .NUM_CORES(NUM_CORES)
  ) u_droop (
      .clk            (clk),
      .rst_n          (rst_n),
      .droop_margin   (droop_margin),
      .cfg_droop_light(cfg_droop_light),
      .cfg_droop_heavy(cfg_droop_heavy),
      .cfg_droop_quiet(cfg_droop_quiet),
      .cfg_droop_en   (cfg_droop_en),
      .droop_skip     (droop_skip),
      .droop_heavy    (droop_heavy),
      .evt_droop_heavy(evt_droop_heavy)
  );

  // DVFS SEQUENCER
  kpu_dvfs #(
      .NUM_CORES (NUM_CORES),
      .NUM_PLANES(NUM_PLANES)
  ) u_dvfs (
      .clk              (clk),
      .rst_n            (rst_n),
      .tick             (tick),
      .commit           (commit),
      .cfg_vf_vid       (cfg_vf_vid),
      .cfg_vf_ratio     (cfg_vf_ratio),
      .cfg_dvfs_hold    (cfg_dvfs_hold),
      .cfg_dvfs_timeout (cfg_dvfs_timeout),
      .sts_vr_timeout   (sts_value[STS_VR_TIMEOUT]),
      .plane_need_ratio (plane_need_ratio),
      .core_settled     (core_settled),
      .m_clk_ratio      (m_clk_ratio),
      .m_vr_ack         (m_vr_ack),
      .m_vr_vid         (m_vr_vid),
      .m_vr_req         (m_vr_req),
      .plane_ceiling    (plane_ceiling),
      .plane_ceiling_top(plane_ceiling_top),
      .plane_top_ratio  (plane_top_ratio),
      .plane_vid        (plane_vid),
      .plane_state      (plane_state),
      .floor_ratio      (floor_ratio),
      .point15_ratio    (point15_ratio),
      .evt_vf_reject    (evt_vf_reject),
      .evt_vr_timeout   (evt_vr_timeout),
      .evt_dvfs_raised  (evt_dvfs_raised),
      .evt_dvfs_lowered (evt_dvfs_lowered)
  );

  // POWER ESTIMATOR
  kpu_power #(
      .NUM_CORES (NUM_CORES),
      .NUM_PLANES(NUM_PLANES)
  ) u_power (
      .clk                (clk),
      .rst_n              (rst_n),
      .tick               (tick),
      .activity           (activity),
      .cfg_pwr_weight     (cfg_pwr_weight),
      .cfg_short_shift    (cfg_short_shift),
      .cfg_long_shift     (cfg_long_shift),
      .cfg_leak_temp_base (cfg_leak_temp_base),
      .cfg_leak_temp_shift(cfg_leak_temp_shift),
      .cfg_leak_vid_base  (cfg_leak_vid_base),
      .cfg_leak_vid_shift (cfg_leak_vid_shift),
      .cfg_leak_table     (cfg_leak_table),
      .zone_max           (zone_max),
      .zone_max_valid     (zone_max_valid),
      .plane_vid          (plane_vid),
      .pwr_short          (pwr_short),
      .pwr_long           (pwr_long),
      .pwr_valid          (pwr_valid),
      .pwr_dynamic        (pwr_dynamic),
      .pwr_leak           (pwr_leak)
  );

  // TELEMETRY
  kpu_telem #(
      .NUM_CORES  (NUM_CORES),
      .NUM_PLANES (NUM_PLANES),
      .NUM_SENSORS(NUM_SENSORS),
      .CAUSE_WIDTH(CAUSE_W)
  ) u_telem (
      .clk                (clk),
      .rst_n              (rst_n),
      .commit             (commit),
      .usec               (usec),
      .core_cause         (core_cause),
      .cfg_residency_en   (cfg_residency_en),
      .cfg_log_en         (cfg_log_en),
      .evt_prochot_assert (evt_prochot_assert),
      .evt_prochot_release(evt_prochot_release),
      .evt_drive_on       (evt_drive_on),
      .evt_drive_off      (evt_drive_off),
      .evt_vrhot_assert   (evt_vrhot_assert),
      .evt_vrhot_release  (evt_vrhot_release),
      .evt_brake_assert   (evt_brake_assert),
      .evt_brake_release  (evt_brake_release),
      .evt_brake_ramp_end (evt_brake_ramp_end),
      .evt_zone_warm      (evt_zone_warm),
      .evt_zone_cool      (evt_zone_cool),
      .evt_hot_on         (evt_hot_on),
      .evt_hot_off        (evt_hot_off),
      .evt_thermtrip      (evt_thermtrip),
      .evt_sensor_stale   (evt_sensor_stale),
      .evt_sensor_low     (evt_sensor_low),
      .evt_sensor_high    (evt_sensor_high),
      .evt_droop_heavy    (evt_droop_heavy),
      .evt_power_floor    (evt_power_floor),
      .evt_alloc_overrun  (evt_alloc_overrun),
      .evt_vr_timeout     (evt_vr_timeout),
      .evt_vf_reject      (evt_vf_reject),
      .evt_dvfs_raised    (evt_dvfs_raised),
      .evt_dvfs_lowered   (evt_dvfs_lowered),
      .evt_peak_assert    (evt_icc_peak_assert),
      .evt_peak_release   (evt_icc_peak_release),
      .evt_imon_stale     (evt_icc_stale),
      .win_req            (win_req),
      .win_addr           (win_addr),
      .win_rdata          (win_rdata),
      .win_ready          (win_ready),
      .win_err            (win_err),
      .log_status         (log_status),
      .log_dropped        (log_dropped),
      .evt_drop           (evt_drop)
  );

  // CONTROL LOOPS
  kpu_loop #(
      .NUM_CORES(NUM_CORES)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .interval        (interval),
      .pwr_valid       (pwr_valid),
      .pwr_short       (pwr_short),
      .pwr_long        (pwr_long),
      .pwr_dynamic     (pwr_dynamic),
      .pwr_leak        (pwr_leak),
      .chip_max        (chip_max),
      .chip_max_valid  (chip_max_valid),
      .m_clk_ratio     (m_clk_ratio),
      .core_clk_en     (core_clk_en),
      .usable_ratio    (usable_ratio),
      .core_window     (core_window),
      .cfg_loop_en     (cfg_loop_en),
      .cfg_pl_sustained(cfg_pl_sustained),
      .cfg_pl_burst    (cfg_pl_burst),
      .cfg_short_shift (cfg_short_shift),
      .cfg_long_shift  (cfg_long_shift),
      .cfg_temp_target (cfg_temp_target),
      .cfg_kp          (cfg_kp),
      .cfg_ki          (cfg_ki),
      .cfg_loop_margin (cfg_loop_margin),
      .cfg_core_min    (cfg_core_min),
      .cfg_core_max    (cfg_core_max),
      .floor_ratio     (floor_ratio),
      .chip_budget     (chip_budget),
      .budget_valid    (budget_valid),
      .evt_power_floor (evt_power_floor)
  );

  // BUDGET ALLOCATOR
  // A plane's current cap for the water-fill is its sustained cap while in
  // force, lowered to CAP_CURRENT while the stale flag alone holds the plane.
  wire [NUM_PLANES*RATIO_W-1:0] alloc_current_cap;
  wire [NUM_PLANES-1:0] alloc_current_active;

  genvar plane;
  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_alloc_cap
      wire stale_only = peak_cap_active[plane] && !peak_event[plane];
      wire [RATIO_W-1:0] sustained = current_cap_active[plane] ?
          current_cap[plane*RATIO_W+:RATIO_W] : RATIO_MAX;
      wire [RATIO_W-1:0] stale_cap = stale_only ? cfg_current_ratio : RATIO_MAX;

      assign alloc_current_cap[plane*RATIO_W+:RATIO_W] =
          (stale_cap < sustained) ? stale_cap : sustained;
      assign alloc_current_active[plane] = current_cap_active[plane] || stale_only;
    end
  endgenerate


  kpu_alloc #(
      .NUM_CORES (NUM_CORES),
      .NUM_PLANES(NUM_PLANES)
  ) u_alloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .commit            (commit),
      .budget_valid      (budget_valid),
      .chip_budget       (chip_budget),
      .cfg_alloc_en      (cfg_alloc_en),
      .cfg_core_min      (cfg_core_min),
      .cfg_core_max      (cfg_core_max),
      .cfg_core_weight   (cfg_core_weight),
      .cfg_core_class    (cfg_core_class),
      .cfg_sw_ratio      (cfg_sw_ratio),
      .floor_ratio       (floor_ratio),
      .point15_ratio     (point15_ratio),
      .current_cap       (alloc_current_cap),
      .current_cap_active(alloc_current_active),
      .power_ratio       (power_ratio),
      .evt_alloc_overrun (evt_alloc_overrun)
  );

endmodule
