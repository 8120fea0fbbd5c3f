// Proof harness for the register unit at the small build.
module kpu_reg_formal #(
    parameter integer NUM_CORES   = 16,
    parameter integer NUM_PLANES  = 2,
    parameter integer NUM_SENSORS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [15:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    input wire [19:0] sts_set,
    input wire [NUM_SENSORS-1:0] sensor_stale_set,
    input wire [NUM_SENSORS-1:0] sensor_low_set,
    input wire [NUM_SENSORS-1:0] sensor_high_set,
    input wire hw_thermtrip,
    input wire hw_therm_hot,
    input wire hw_prochot_ext,
    input wire hw_prochot_drive,
    input wire hw_prochot_blank,
    input wire hw_brake,
    input wire hw_brake_ramp,
    input wire [NUM_PLANES-1:0] hw_zone_warm,
    input wire [NUM_PLANES-1:0] hw_vrhot,
    input wire [NUM_SENSORS*10-1:0] sensor_value,
    input wire [NUM_SENSORS-1:0] sensor_valid,
    input wire [NUM_SENSORS-1:0] sensor_stale,
    input wire [NUM_SENSORS-1:0] sensor_low,
    input wire [NUM_SENSORS-1:0] sensor_high,
    input wire [NUM_PLANES*10-1:0] zone_max,
    input wire [NUM_PLANES-1:0] zone_max_valid,
    input wire [9:0] chip_max,
    input wire chip_max_valid,
    input wire [NUM_PLANES*32-1:0] plane_state,
    input wire [23:0] pwr_short,
    input wire [23:0] pwr_long,
    input wire [31:0] chip_budget,
    input wire [31:0] log_status,
    input wire [15:0] log_dropped,
    input wire [NUM_PLANES*10-1:0] icc_sample,
    input wire [NUM_PLANES-1:0] icc_valid,
    input wire [NUM_PLANES-1:0] icc_peak,
    input wire [NUM_PLANES-1:0] icc_stale,
    input wire [NUM_PLANES*10-1:0] icc_average,
    input wire [NUM_PLANES*8-1:0] icc_cap,
    input wire [31:0] win_rdata,
    input wire win_ready,
    input wire win_err
);

  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;
  wire [19:0] sts_value;
  wire tick;
  wire interval;
  wire commit;
  wire [63:0] usec;
  wire cfg_prochot_in_en;
  wire cfg_prochot_out_en;
  wire cfg_prochot_force;
  wire [NUM_PLANES-1:0] cfg_vrhot_en;
  wire [15:0] cfg_prochot_assert_width;
  wire [15:0] cfg_prochot_deassert_width;
  wire [15:0] cfg_vrhot_assert_width;
  wire [15:0] cfg_vrhot_deassert_width;
  wire [15:0] cfg_prochot_settle;
  wire [15:0] cfg_brake_assert_width;
  wire [15:0] cfg_brake_deassert_width;
  wire cfg_brake_en;
  wire [7:0] cfg_brake_ratio;
  wire [5:0] cfg_brake_duty;
  wire brake_ratio_lowered;
  wire brake_duty_lowered;
  wire [9:0] cfg_ramp_period;
  wire [7:0] cfg_ramp_step;
  wire [5:0] cfg_ramp_duty_step;
  wire cfg_trip_en;
  wire cfg_loss_trip_en;
  wire [9:0] cfg_t0;
  wire [9:0] cfg_h0;
  wire [9:0] cfg_t1;
  wire [9:0] cfg_h1;
  wire [9:0] cfg_trip;
  wire [9:0] cfg_range_low;
  wire [9:0] cfg_range_high;
  wire [15:0] cfg_stale_ticks;
  wire [NUM_SENSORS*8-1:0] cfg_trim;
  wire [5:0] cfg_droop_light;
  wire [5:0] cfg_droop_heavy;
  wire [15:0] cfg_droop_quiet;
  wire [7:0] cfg_droop_ratio;
  wire [NUM_CORES-1:0] cfg_droop_en;
  wire [7:0] cfg_prochot_ratio;
  wire [5:0] cfg_prochot_duty;
  wire [7:0] cfg_vrhot_ratio;
  wire [5:0] cfg_vrhot_duty;
  wire [7:0] cfg_thermal_ratio;
  wire [5:0] cfg_thermal_duty;
  wire [15:0] cfg_dwell;
  wire [7:0] cfg_hyst;
  wire [5:0] cfg_slot_cycles;
  wire [NUM_CORES*8-1:0] cfg_sw_ratio;
  wire [NUM_CORES*6-1:0] cfg_sw_duty;
  wire [7:0] cfg_current_ratio;
  wire [5:0] cfg_current_duty;
  wire [127:0] cfg_vf_vid;
  wire [127:0] cfg_vf_ratio;
  wire [15:0] cfg_dvfs_hold;
  wire [15:0] cfg_dvfs_timeout;
  wire [31:0] cfg_pwr_weight;
  wire [3:0] cfg_short_shift;
  wire [3:0] cfg_long_shift;
  wire [2:0] cfg_loop_en;
  wire cfg_alloc_en;
  wire [9:0] cfg_leak_temp_base;
  wire [3:0] cfg_leak_temp_shift;
  wire [7:0] cfg_leak_vid_base;
  wire [3:0] cfg_leak_vid_shift;
  wire [23:0] cfg_pl_sustained;
  wire [23:0] cfg_pl_burst;
  wire [9:0] cfg_temp_target;
  wire [47:0] cfg_kp;
  wire [47:0] cfg_ki;
  wire [15:0] cfg_loop_margin;
  wire [1023:0] cfg_leak_table;
  wire [NUM_CORES*8-1:0] cfg_core_min;
  wire [NUM_CORES*8-1:0] cfg_core_max;
  wire [NUM_CORES*8-1:0] cfg_core_weight;
  wire [NUM_CORES*2-1:0] cfg_core_class;
  wire [NUM_PLANES-1:0] cfg_icc_en;
  wire [3:0] cfg_icc_shift;
  wire cfg_icc_loop_en;
  wire [9:0] cfg_icc_limit;
  wire [9:0] cfg_icc_hyst;
  wire [9:0] cfg_icc_sustained;
  wire [15:0] cfg_icc_stale;
  wire [15:0] cfg_icc_kp;
  wire [15:0] cfg_icc_ki;
  wire [7:0] cfg_icc_backoff;
  wire cfg_residency_en;
  wire cfg_log_en;
  wire win_req;
  wire [15:0] win_addr;

  kpu_reg #(
      .NUM_CORES  (NUM_CORES),
      .NUM_PLANES (NUM_PLANES),
      .NUM_SENSORS(NUM_SENSORS)
  ) dut (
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
      .cfg_current_ratio         (cfg_current_ratio),
      .cfg_current_duty          (cfg_current_duty),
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
      .cfg_residency_en          (cfg_residency_en),
      .cfg_log_en                (cfg_log_en),
      .sts_set                   (sts_set),
      .sensor_stale_set          (sensor_stale_set),
      .sensor_low_set            (sensor_low_set),
      .sensor_high_set           (sensor_high_set),
      .hw_thermtrip              (hw_thermtrip),
      .hw_therm_hot              (hw_therm_hot),
      .hw_prochot_ext            (hw_prochot_ext),
      .hw_prochot_drive          (hw_prochot_drive),
      .hw_prochot_blank          (hw_prochot_blank),
      .hw_brake                  (hw_brake),
      .hw_brake_ramp             (hw_brake_ramp),
      .hw_zone_warm              (hw_zone_warm),
      .hw_vrhot                  (hw_vrhot),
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
      .chip_budget               (chip_budget),
      .log_status                (log_status),
      .log_dropped               (log_dropped),
      .icc_sample                (icc_sample),
      .icc_valid                 (icc_valid),
      .icc_peak                  (icc_peak),
      .icc_stale                 (icc_stale),
      .icc_average               (icc_average),
      .icc_cap                   (icc_cap),
      .win_req                   (win_req),
      .win_addr                  (win_addr),
      .win_rdata                 (win_rdata),
      .win_ready                 (win_ready),
      .win_err                   (win_err)
  );

  // RESET IN THE FIRST CYCLE
  reg first = 1'b1;
  reg rst_n_prev;

  always @(posedge clk) begin
    first      <= 1'b0;
    rst_n_prev <= rst_n;
  end

  always @(*) if (first) assume (!rst_n);

  // ACTIVE COPIES
  // Every active field, the timebase's own included.
  localparam integer ACTIVE_W = 2029 + 41 * NUM_CORES + 8 * NUM_SENSORS + 2 * NUM_PLANES;

  wire [ACTIVE_W-1:0] active = {
    dut.cfg_tick_cycles, dut.cfg_interval_ticks,
    cfg_prochot_in_en, cfg_prochot_out_en, cfg_prochot_force, cfg_vrhot_en,
    cfg_prochot_assert_width, cfg_prochot_deassert_width, cfg_vrhot_assert_width,
    cfg_vrhot_deassert_width, cfg_prochot_settle, cfg_brake_assert_width, cfg_brake_deassert_width,
    cfg_brake_en, cfg_brake_ratio, cfg_brake_duty, cfg_ramp_period, cfg_ramp_step,
    cfg_ramp_duty_step, cfg_trip_en, cfg_loss_trip_en, cfg_t0, cfg_h0,
    cfg_t1, cfg_h1, cfg_trip, cfg_range_low, cfg_range_high, cfg_stale_ticks, cfg_trim,
    cfg_droop_light, cfg_droop_heavy, cfg_droop_quiet, cfg_droop_ratio, cfg_droop_en,
    cfg_prochot_ratio, cfg_prochot_duty, cfg_vrhot_ratio, cfg_vrhot_duty, cfg_thermal_ratio,
    cfg_thermal_duty, cfg_dwell, cfg_hyst, cfg_slot_cycles, cfg_sw_ratio, cfg_sw_duty, cfg_vf_vid,
    cfg_vf_ratio, cfg_dvfs_hold, cfg_dvfs_timeout, cfg_pwr_weight, cfg_short_shift,
    cfg_long_shift, cfg_loop_en, cfg_alloc_en, cfg_leak_temp_base, cfg_leak_temp_shift,
    cfg_leak_vid_base, cfg_leak_vid_shift, cfg_pl_sustained, cfg_pl_burst, cfg_temp_target,
    cfg_kp, cfg_ki, cfg_loop_margin, cfg_leak_table, cfg_core_min, cfg_core_max, cfg_core_weight,
    cfg_core_class, cfg_residency_en, cfg_log_en, cfg_current_ratio, cfg_current_duty,
    cfg_icc_en, cfg_icc_shift, cfg_icc_loop_en, cfg_icc_limit, cfg_icc_hyst, cfg_icc_sustained,
    cfg_icc_stale, cfg_icc_kp, cfg_icc_ki, cfg_icc_backoff
  };

  reg [ACTIVE_W-1:0] active_prev;
  reg                commit_prev;

  always @(posedge clk) begin
    active_prev <= active;
    commit_prev <= commit;
  end

  // COMMIT RULE
  wire pending = dut.pending;

  always @(*) begin
    if (rst_n && rst_n_prev && !commit_prev) assert (active == active_prev);
    if (rst_n) assert (commit == (interval && pending));
    if (rst_n && rst_n_prev && (brake_ratio_lowered || brake_duty_lowered)) assert (commit_prev);
  end

endmodule
