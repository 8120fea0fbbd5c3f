// Register unit: APB4 slave, shadow and active registers, status and timebase.

// The APB protection bits are accepted and ignored, so s_apb_pprot is unread.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

module kpu_reg #(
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
    output wire [19:0] sts_value,

    // timebase
    output wire        tick,
    output wire        interval,
    output wire        commit,
    output wire [63:0] usec,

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
    output wire       brake_ratio_lowered,
    output wire       brake_duty_lowered,
    output wire [9:0] cfg_ramp_period,
    output wire [7:0] cfg_ramp_step,
    output wire [5:0] cfg_ramp_duty_step,

    // sensor unit
    output wire                     cfg_trip_en,
    output wire                     cfg_loss_trip_en,
    output wire [              9:0] cfg_t0,
    output wire [              9:0] cfg_h0,
    output wire [              9:0] cfg_t1,
    output wire [              9:0] cfg_h1,
    output wire [              9:0] cfg_trip,
    output wire [              9:0] cfg_range_low,
    output wire [              9:0] cfg_range_high,
    output wire [             15:0] cfg_stale_ticks,
    output wire [NUM_SENSORS*8-1:0] cfg_trim,

    // droop unit
    output wire [5:0] cfg_droop_light,
    output wire [5:0] cfg_droop_heavy,
    output wire [15:0] cfg_droop_quiet,
    output wire [7:0] cfg_droop_ratio,
    output wire [NUM_CORES-1:0] cfg_droop_en,

    // resolver and duty modulators
    output wire [7:0] cfg_prochot_ratio,
    output wire [5:0] cfg_prochot_duty,
    output wire [7:0] cfg_vrhot_ratio,
    output wire [5:0] cfg_vrhot_duty,
    output wire [7:0] cfg_thermal_ratio,
    output wire [5:0] cfg_thermal_duty,
    output wire [15:0] cfg_dwell,
    output wire [7:0] cfg_hyst,
    output wire [5:0] cfg_slot_cycles,
    output wire [NUM_CORES*8-1:0] cfg_sw_ratio,
    output wire [NUM_CORES*6-1:0] cfg_sw_duty,
    output wire [7:0] cfg_current_ratio,
    output wire [5:0] cfg_current_duty,

    // DVFS
    output wire [127:0] cfg_vf_vid,
    output wire [127:0] cfg_vf_ratio,
    output wire [ 15:0] cfg_dvfs_hold,
    output wire [ 15:0] cfg_dvfs_timeout,

    // power estimator, loops and allocator
    output wire [           31:0] cfg_pwr_weight,
    output wire [            3:0] cfg_short_shift,
    output wire [            3:0] cfg_long_shift,
    output wire [            2:0] cfg_loop_en,
    output wire                   cfg_alloc_en,
    output wire [            9:0] cfg_leak_temp_base,
    output wire [            3:0] cfg_leak_temp_shift,
    output wire [            7:0] cfg_leak_vid_base,
    output wire [            3:0] cfg_leak_vid_shift,
    output wire [           23:0] cfg_pl_sustained,
    output wire [           23:0] cfg_pl_burst,
    output wire [            9:0] cfg_temp_target,
    output wire [           47:0] cfg_kp,
    output wire [           47:0] cfg_ki,
    output wire [           15:0] cfg_loop_margin,
    output wire [         1023:0] cfg_leak_table,
    output wire [NUM_CORES*8-1:0] cfg_core_min,
    output wire [NUM_CORES*8-1:0] cfg_core_max,
    output wire [NUM_CORES*8-1:0] cfg_core_weight,
    output wire [NUM_CORES*2-1:0] cfg_core_class,

    // current limiter
    output wire [NUM_PLANES-1:0] cfg_icc_en,
    output wire [           3:0] cfg_icc_shift,
    output wire                  cfg_icc_loop_en,
    output wire [           9:0] cfg_icc_limit,
    output wire [           9:0] cfg_icc_hyst,
    output wire [           9:0] cfg_icc_sustained,
    output wire [          15:0] cfg_icc_stale,
    output wire [          15:0] cfg_icc_kp,
    output wire [          15:0] cfg_icc_ki,
    output wire [           7:0] cfg_icc_backoff,

    // telemetry
    output wire cfg_residency_en,
    output wire cfg_log_en,

    // status set pulses
    input wire [19:0] sts_set,
    input wire [NUM_SENSORS-1:0] sensor_stale_set,
    input wire [NUM_SENSORS-1:0] sensor_low_set,
    input wire [NUM_SENSORS-1:0] sensor_high_set,

    // live hardware state
    input wire                      hw_thermtrip,
    input wire                      hw_therm_hot,
    input wire                      hw_prochot_ext,
    input wire                      hw_prochot_drive,
    input wire                      hw_prochot_blank,
    input wire                      hw_brake,
    input wire                      hw_brake_ramp,
    input wire [    NUM_PLANES-1:0] hw_zone_warm,
    input wire [    NUM_PLANES-1:0] hw_vrhot,
    input wire [NUM_SENSORS*10-1:0] sensor_value,
    input wire [   NUM_SENSORS-1:0] sensor_valid,
    input wire [   NUM_SENSORS-1:0] sensor_stale,
    input wire [   NUM_SENSORS-1:0] sensor_low,
    input wire [   NUM_SENSORS-1:0] sensor_high,
    input wire [ NUM_PLANES*10-1:0] zone_max,
    input wire [    NUM_PLANES-1:0] zone_max_valid,
    input wire [               9:0] chip_max,
    input wire                      chip_max_valid,
    input wire [ NUM_PLANES*32-1:0] plane_state,
    input wire [              23:0] pwr_short,
    input wire [              23:0] pwr_long,
    input wire [              31:0] chip_budget,
    input wire [              31:0] log_status,
    input wire [              15:0] log_dropped,
    input wire [ NUM_PLANES*10-1:0] icc_sample,
    input wire [    NUM_PLANES-1:0] icc_valid,
    input wire [    NUM_PLANES-1:0] icc_peak,
    input wire [    NUM_PLANES-1:0] icc_stale,
    input wire [ NUM_PLANES*10-1:0] icc_average,
    input wire [  NUM_PLANES*8-1:0] icc_cap,

    // residency and event-log windows
    output wire        win_req,
    output wire [15:0] win_addr,
    input  wire [31:0] win_rdata,
    input  wire        win_ready,
    input  wire        win_err
);

  `include "kpu_defs.vh"

  localparam integer DROOP_WORDS = (NUM_CORES + 31) / 32;

  // WRITE PORT
  wire wr_en;
  wire [15:0] wr_addr;
  wire [31:0] wr_data;
  wire [31:0] wr_mask;
  wire usec_lo_read;

  // CONTROL AND STATUS
  wire pending;
  wire [LOCK_GROUPS-1:0] lock;
  wire [STATUS_W-1:0] status;

  assign sts_value = status;
  wire [STATUS_W-1:0] irq_en;
  wire [63:0] stale_sts;
  wire [63:0] low_sts;
  wire [63:0] high_sts;
  wire [31:0] usec_hi_latched;
  wire [TICK_W-1:0] cfg_tick_cycles;
  wire [INTERVAL_W-1:0] cfg_interval_ticks;

  // SHADOW COPIES
  wire [31:0] timebase_shadow;
  wire [31:0] pin_ctrl_shadow;
  wire [31:0] prochot_filter_shadow;
  wire [31:0] vrhot_filter_shadow;
  wire [31:0] prochot_settle_shadow;
  wire [31:0] brake_ctrl_shadow;
  wire [31:0] brake_filter_shadow;
  wire [31:0] brake_cap_shadow;
  wire [31:0] brake_ramp_shadow;
  wire [31:0] therm_ctrl_shadow;
  wire [31:0] therm_t0_shadow;
  wire [31:0] therm_t1_shadow;
  wire [31:0] therm_trip_shadow;
  wire [31:0] sensor_range_shadow;
  wire [31:0] sensor_stale_shadow;
  wire [31:0] droop_ctrl_shadow;
  wire [31:0] droop_cap_shadow;
  wire [31:0] cap_prochot_shadow;
  wire [31:0] cap_vrhot_shadow;
  wire [31:0] cap_thermal_shadow;
  wire [31:0] resolve_ctrl_shadow;
  wire [31:0] duty_ctrl_shadow;
  wire [31:0] dvfs_hold_shadow;
  wire [31:0] dvfs_timeout_shadow;
  wire [31:0] pwr_weight_shadow;
  wire [31:0] pwr_ctrl_shadow;
  wire [31:0] leak_grid_shadow;
  wire [31:0] pl_sustained_shadow;
  wire [31:0] pl_burst_shadow;
  wire [31:0] temp_target_shadow;
  wire [31:0] gain_sustained_shadow;
  wire [31:0] gain_burst_shadow;
  wire [31:0] gain_temp_shadow;
  wire [31:0] loop_margin_shadow;
  wire [31:0] telem_ctrl_shadow;
  wire [31:0] cap_current_shadow;
  wire [31:0] icc_ctrl_shadow;
  wire [31:0] icc_peak_shadow;
  wire [31:0] icc_sustained_shadow;
  wire [31:0] icc_stale_shadow;
  wire [31:0] gain_current_shadow;
  wire [31:0] icc_loop_shadow;
  wire [NUM_SENSORS*32-1:0] trim_shadow;
  wire [DROOP_WORDS*32-1:0] droop_en_shadow;
  wire [VF_POINTS*32-1:0] vf_point_shadow;
  wire [LEAK_POINTS*32-1:0] leak_table_shadow;
  wire [NUM_CORES*32-1:0] sw_cap_shadow;
  wire [NUM_CORES*32-1:0] core_alloc_shadow;

  // APB SLAVE
  kpu_reg_apb #(
      .NUM_CORES  (NUM_CORES),
      .NUM_PLANES (NUM_PLANES),
      .NUM_SENSORS(NUM_SENSORS)
  ) u_apb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pready         (s_apb_pready),
      .s_apb_pslverr        (s_apb_pslverr),
      .wr_en                (wr_en),
      .wr_addr              (wr_addr),
      .wr_data              (wr_data),
      .wr_mask              (wr_mask),
      .usec_lo_read         (usec_lo_read),
      .win_req              (win_req),
      .win_addr             (win_addr),
      .win_rdata            (win_rdata),
      .win_ready            (win_ready),
      .win_err              (win_err),
      .pending              (pending),
      .lock                 (lock),
      .status               (status),
      .irq_en               (irq_en),
      .stale_sts            (stale_sts),
      .low_sts              (low_sts),
      .high_sts             (high_sts),
      .usec_lo              (usec[31:0]),
      .usec_hi_latched      (usec_hi_latched),
      .timebase_shadow      (timebase_shadow),
      .pin_ctrl_shadow      (pin_ctrl_shadow),
      .prochot_filter_shadow(prochot_filter_shadow),
      .vrhot_filter_shadow  (vrhot_filter_shadow),
      .prochot_settle_shadow(prochot_settle_shadow),
      .brake_ctrl_shadow    (brake_ctrl_shadow),
      .brake_filter_shadow  (brake_filter_shadow),
      .brake_cap_shadow     (brake_cap_shadow),
      .brake_ramp_shadow    (brake_ramp_shadow),
      .therm_ctrl_shadow    (therm_ctrl_shadow),
      .therm_t0_shadow      (therm_t0_shadow),
      .therm_t1_shadow      (therm_t1_shadow),
      .therm_trip_shadow    (therm_trip_shadow),
      .sensor_range_shadow  (sensor_range_shadow),
      .sensor_stale_shadow  (sensor_stale_shadow),
      .droop_ctrl_shadow    (droop_ctrl_shadow),
      .droop_cap_shadow     (droop_cap_shadow),
      .cap_prochot_shadow   (cap_prochot_shadow),
      .cap_vrhot_shadow     (cap_vrhot_shadow),
      .cap_thermal_shadow   (cap_thermal_shadow),
      .resolve_ctrl_shadow  (resolve_ctrl_shadow),
      .duty_ctrl_shadow     (duty_ctrl_shadow),
      .dvfs_hold_shadow     (dvfs_hold_shadow),
      .dvfs_timeout_shadow  (dvfs_timeout_shadow),
      .pwr_weight_shadow    (pwr_weight_shadow),
      .pwr_ctrl_shadow      (pwr_ctrl_shadow),
      .leak_grid_shadow     (leak_grid_shadow),
      .pl_sustained_shadow  (pl_sustained_shadow),
      .pl_burst_shadow      (pl_burst_shadow),
      .temp_target_shadow   (temp_target_shadow),
      .gain_sustained_shadow(gain_sustained_shadow),
      .gain_burst_shadow    (gain_burst_shadow),
      .gain_temp_shadow     (gain_temp_shadow),
      .loop_margin_shadow   (loop_margin_shadow),
      .telem_ctrl_shadow    (telem_ctrl_shadow),
      .cap_current_shadow   (cap_current_shadow),
      .icc_ctrl_shadow      (icc_ctrl_shadow),
      .icc_peak_shadow      (icc_peak_shadow),
      .icc_sustained_shadow (icc_sustained_shadow),
      .icc_stale_shadow     (icc_stale_shadow),
      .gain_current_shadow  (gain_current_shadow),
      .icc_loop_shadow      (icc_loop_shadow),
      .trim_shadow          (trim_shadow),
      .droop_en_shadow      (droop_en_shadow),
      .vf_point_shadow      (vf_point_shadow),
      .leak_table_shadow    (leak_table_shadow),
      .sw_cap_shadow        (sw_cap_shadow),
      .core_alloc_shadow    (core_alloc_shadow),
      .hw_thermtrip         (hw_thermtrip),
      .hw_therm_hot         (hw_therm_hot),
      .hw_prochot_ext       (hw_prochot_ext),
      .hw_prochot_drive     (hw_prochot_drive),
      .hw_prochot_blank     (hw_prochot_blank),
      .hw_brake             (hw_brake),
      .hw_brake_ramp        (hw_brake_ramp),
      .hw_zone_warm         (hw_zone_warm),
      .hw_vrhot             (hw_vrhot),
      .sensor_value         (sensor_value),
      .sensor_valid         (sensor_valid),
      .sensor_stale         (sensor_stale),
      .sensor_low           (sensor_low),
      .sensor_high          (sensor_high),
      .zone_max             (zone_max),
      .zone_max_valid       (zone_max_valid),
      .chip_max             (chip_max),
      .chip_max_valid       (chip_max_valid),
      .plane_state          (plane_state),
      .pwr_short            (pwr_short),
      .pwr_long             (pwr_long),
      .chip_budget          (chip_budget),
      .log_status           (log_status),
      .log_dropped          (log_dropped),
      .icc_sample           (icc_sample),
      .icc_valid            (icc_valid),
      .icc_peak             (icc_peak),
      .icc_stale            (icc_stale),
      .icc_average          (icc_average),
      .icc_cap              (icc_cap)
  );

  // TIMEBASE
  kpu_timebase u_timebase (
      .clk               (clk),
      .rst_n             (rst_n),
      .wr_en             (wr_en),
      .wr_addr           (wr_addr),
      .wr_data           (wr_data),
      .wr_mask           (wr_mask),
      .cfg_tick_cycles   (cfg_tick_cycles),
      .cfg_interval_ticks(cfg_interval_ticks),
      .usec_lo_read      (usec_lo_read),
      .tick              (tick),
      .interval          (interval),
      .commit            (commit),
      .pending           (pending),
      .usec              (usec),
      .usec_hi_latched   (usec_hi_latched)
  );

  // STATUS, INTERRUPT AND LOCKS
  kpu_reg_status #(
      .NUM_SENSORS(NUM_SENSORS)
  ) u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (wr_en),
      .wr_addr         (wr_addr),
      .wr_data         (wr_data),
      .wr_mask         (wr_mask),
      .commit          (commit),
      .sts_set         (sts_set),
      .sensor_stale_set(sensor_stale_set),
      .sensor_low_set  (sensor_low_set),
      .sensor_high_set (sensor_high_set),
      .status          (status),
      .irq_en          (irq_en),
      .lock            (lock),
      .stale_sts       (stale_sts),
      .low_sts         (low_sts),
      .high_sts        (high_sts),
      .irq             (irq)
  );

  // SCALAR REGISTERS
  kpu_reg_file #(
      .NUM_PLANES(NUM_PLANES)
  ) u_file (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .wr_en                     (wr_en),
      .wr_addr                   (wr_addr),
      .wr_data                   (wr_data),
      .wr_mask                   (wr_mask),
      .commit                    (commit),
      .timebase_shadow           (timebase_shadow),
      .pin_ctrl_shadow           (pin_ctrl_shadow),
      .prochot_filter_shadow     (prochot_filter_shadow),
      .vrhot_filter_shadow       (vrhot_filter_shadow),
      .prochot_settle_shadow     (prochot_settle_shadow),
      .brake_ctrl_shadow         (brake_ctrl_shadow),
      .brake_filter_shadow       (brake_filter_shadow),
      .brake_cap_shadow          (brake_cap_shadow),
      .brake_ramp_shadow         (brake_ramp_shadow),
      .therm_ctrl_shadow         (therm_ctrl_shadow),
      .therm_t0_shadow           (therm_t0_shadow),
      .therm_t1_shadow           (therm_t1_shadow),
      .therm_trip_shadow         (therm_trip_shadow),
      .sensor_range_shadow       (sensor_range_shadow),
      .sensor_stale_shadow       (sensor_stale_shadow),
      .droop_ctrl_shadow         (droop_ctrl_shadow),
      .droop_cap_shadow          (droop_cap_shadow),
      .cap_prochot_shadow        (cap_prochot_shadow),
      .cap_vrhot_shadow          (cap_vrhot_shadow),
      .cap_thermal_shadow        (cap_thermal_shadow),
      .resolve_ctrl_shadow       (resolve_ctrl_shadow),
      .duty_ctrl_shadow          (duty_ctrl_shadow),
      .dvfs_hold_shadow          (dvfs_hold_shadow),
      .dvfs_timeout_shadow       (dvfs_timeout_shadow),
      .pwr_weight_shadow         (pwr_weight_shadow),
      .pwr_ctrl_shadow           (pwr_ctrl_shadow),
      .leak_grid_shadow          (leak_grid_shadow),
      .pl_sustained_shadow       (pl_sustained_shadow),
      .pl_burst_shadow           (pl_burst_shadow),
      .temp_target_shadow        (temp_target_shadow),
      .gain_sustained_shadow     (gain_sustained_shadow),
      .gain_burst_shadow         (gain_burst_shadow),
      .gain_temp_shadow          (gain_temp_shadow),
      .loop_margin_shadow        (loop_margin_shadow),
      .telem_ctrl_shadow         (telem_ctrl_shadow),
      .cfg_tick_cycles           (cfg_tick_cycles),
      .cfg_interval_ticks        (cfg_interval_ticks),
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
      .cfg_droop_light           (cfg_droop_light),
      .cfg_droop_heavy           (cfg_droop_heavy),
      .cfg_droop_quiet           (cfg_droop_quiet),
      .cfg_droop_ratio           (cfg_droop_ratio),
      .cfg_prochot_ratio         (cfg_prochot_ratio),
      .cfg_prochot_duty          (cfg_prochot_duty),
      .cfg_vrhot_ratio           (cfg_vrhot_ratio),
      .cfg_vrhot_duty            (cfg_vrhot_duty),
      .cfg_thermal_ratio         (cfg_thermal_ratio),
      .cfg_thermal_duty          (cfg_thermal_duty),
      .cfg_dwell                 (cfg_dwell),
      .cfg_hyst                  (cfg_hyst),
      .cfg_slot_cycles           (cfg_slot_cycles),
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
      .cfg_residency_en          (cfg_residency_en),
      .cfg_log_en                (cfg_log_en)
  );

  // CURRENT LIMITER REGISTERS
  kpu_reg_icc #(
      .NUM_PLANES(NUM_PLANES)
  ) u_icc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wr_en               (wr_en),
      .wr_addr             (wr_addr),
      .wr_data             (wr_data),
      .wr_mask             (wr_mask),
      .commit              (commit),
      .cap_current_shadow  (cap_current_shadow),
      .icc_ctrl_shadow     (icc_ctrl_shadow),
      .icc_peak_shadow     (icc_peak_shadow),
      .icc_sustained_shadow(icc_sustained_shadow),
      .icc_stale_shadow    (icc_stale_shadow),
      .gain_current_shadow (gain_current_shadow),
      .icc_loop_shadow     (icc_loop_shadow),
      .cfg_current_ratio   (cfg_current_ratio),
      .cfg_current_duty    (cfg_current_duty),
      .cfg_icc_en          (cfg_icc_en),
      .cfg_icc_shift       (cfg_icc_shift),
      .cfg_icc_loop_en     (cfg_icc_loop_en),
      .cfg_icc_limit       (cfg_icc_limit),
      .cfg_icc_hyst        (cfg_icc_hyst),
      .cfg_icc_sustained   (cfg_icc_sustained),
      .cfg_icc_stale       (cfg_icc_stale),
      .cfg_icc_kp          (cfg_icc_kp),
      .cfg_icc_ki          (cfg_icc_ki),
      .cfg_icc_backoff     (cfg_icc_backoff)
  );

  // INDEXED REGISTERS
  kpu_reg_table #(
      .NUM_CORES  (NUM_CORES),
      .NUM_SENSORS(NUM_SENSORS)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_en            (wr_en),
      .wr_addr          (wr_addr),
      .wr_data          (wr_data),
      .wr_mask          (wr_mask),
      .commit           (commit),
      .trim_shadow      (trim_shadow),
      .droop_en_shadow  (droop_en_shadow),
      .vf_point_shadow  (vf_point_shadow),
      .leak_table_shadow(leak_table_shadow),
      .sw_cap_shadow    (sw_cap_shadow),
      .core_alloc_shadow(core_alloc_shadow),
      .cfg_trim         (cfg_trim),
      .cfg_droop_en     (cfg_droop_en),
      .cfg_vf_vid       (cfg_vf_vid),
      .cfg_vf_ratio     (cfg_vf_ratio),
      .cfg_leak_table   (cfg_leak_table),
      .cfg_sw_ratio     (cfg_sw_ratio),
      .cfg_sw_duty      (cfg_sw_duty),
      .cfg_core_min     (cfg_core_min),
      .cfg_core_max     (cfg_core_max),
      .cfg_core_weight  (cfg_core_weight),
      .cfg_core_class   (cfg_core_class)
  );

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
