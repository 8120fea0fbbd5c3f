// Current limiter: peak and stale caps per plane from the regulators' current reports, and the sustained current loops.
module kpu_icc #(
    parameter integer NUM_PLANES = 8
) (
    clk,
    rst_n,
    vr_imon,
    vr_imon_toggle,
    tick,
    icc_en,
    icc_shift,
    icc_loop_en,
    icc_limit,
    icc_hyst,
    icc_sustained,
    icc_stale_ticks,
    icc_kp,
    icc_ki,
    icc_backoff,
    point0_ratio,
    point15_ratio,
    plane_held,
    plane_raising,
    plane_brake_caught_up,
    present_ratio,
    plane_ratio_max,
    peak_cap_active,
    peak_event,
    current_cap,
    current_cap_active,
    peak_state,
    imon_valid,
    imon_stale,
    imon_sample,
    imon_average,
    status_peak_set,
    status_stale_set,
    status_floor_set,
    event_peak_assert,
    event_peak_release,
    event_stale,
    run_busy
);

  `include "kpu_defs.vh"


  input wire clk;
  input wire rst_n;

  // regulator reports
  input wire [NUM_PLANES*IMON_W-1:0] vr_imon;
  input wire [NUM_PLANES-1:0] vr_imon_toggle;
  input wire tick;

  // active settings
  input wire [NUM_PLANES-1:0] icc_en;
  input wire [ICC_SHIFT_W-1:0] icc_shift;
  input wire icc_loop_en;
  input wire [IMON_W-1:0] icc_limit;
  input wire [IMON_W-1:0] icc_hyst;
  input wire [IMON_W-1:0] icc_sustained;
  input wire [STALE_W-1:0] icc_stale_ticks;
  input wire [GAIN_W-1:0] icc_kp;
  input wire [GAIN_W-1:0] icc_ki;
  input wire [RATIO_W-1:0] icc_backoff;
  input wire [RATIO_W-1:0] point0_ratio;
  input wire [RATIO_W-1:0] point15_ratio;

  // planes
  input wire [NUM_PLANES-1:0] plane_held;
  input wire [NUM_PLANES-1:0] plane_raising;
  input wire [NUM_PLANES-1:0] plane_brake_caught_up;
  input wire [RATIO_W-1:0] present_ratio;  // P
  input wire [NUM_PLANES*RATIO_W-1:0] plane_ratio_max;

  // caps
  output wire [NUM_PLANES-1:0] peak_cap_active;
  output wire [NUM_PLANES-1:0] peak_event;
  output wire [NUM_PLANES*RATIO_W-1:0] current_cap;
  output wire [NUM_PLANES-1:0] current_cap_active;

  // state, status and events
  output wire [NUM_PLANES-1:0] peak_state;
  output wire [NUM_PLANES-1:0] imon_valid;
  output wire [NUM_PLANES-1:0] imon_stale;
  output wire [NUM_PLANES*IMON_W-1:0] imon_sample;
  output wire [NUM_PLANES*IMON_W-1:0] imon_average;
  output wire status_peak_set;
  output wire status_stale_set;
  output wire status_floor_set;
  output wire [NUM_PLANES-1:0] event_peak_assert;
  output wire [NUM_PLANES-1:0] event_peak_release;
  output wire [NUM_PLANES-1:0] event_stale;
  output wire run_busy;

  genvar plane;

  // HELD PLANES
  wire [NUM_PLANES-1:0] plane_hold = plane_held | plane_raising;

  // PLANES
  wire [NUM_PLANES-1:0] plane_eligible;
  wire [NUM_PLANES-1:0] peak_rise;
  wire [NUM_PLANES-1:0] stale_rise;
  wire [NUM_PLANES-1:0] backoff;
  wire [NUM_PLANES*RATIO_W-1:0] backoff_ceiling;
  wire [NUM_PLANES-1:0] backoff_flag;

  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_plane
      kpu_icc_plane u_plane (
          .clk             (clk),
          .rst_n           (rst_n),
          .tick            (tick),
          .imon_code       (vr_imon[plane*IMON_W+:IMON_W]),
          .imon_toggle     (vr_imon_toggle[plane]),
          .plane_en        (icc_en[plane]),
          .loop_en         (icc_loop_en),
          .held            (plane_hold[plane]),
          .raising         (plane_raising[plane]),
          .brake_caught_up (plane_brake_caught_up[plane]),
          .cfg_limit       (icc_limit),
          .cfg_hyst        (icc_hyst),
          .cfg_stale_ticks (icc_stale_ticks),
          .cfg_backoff     (icc_backoff),
          .ratio_max       (plane_ratio_max[plane*RATIO_W+:RATIO_W]),
          .sample          (imon_sample[plane*IMON_W+:IMON_W]),
          .valid           (imon_valid[plane]),
          .eligible        (plane_eligible[plane]),
          .stale           (imon_stale[plane]),
          .peak            (peak_state[plane]),
          .peak_cap_active (peak_cap_active[plane]),
          .peak_event      (peak_event[plane]),
          .evt_peak_assert (event_peak_assert[plane]),
          .evt_peak_release(event_peak_release[plane]),
          .evt_stale       (event_stale[plane]),
          .peak_rise       (peak_rise[plane]),
          .stale_rise      (stale_rise[plane]),
          .backoff         (backoff[plane]),
          .backoff_ceiling (backoff_ceiling[plane*RATIO_W+:RATIO_W]),
          .backoff_flag    (backoff_flag[plane])
      );
    end
  endgenerate

  // SUSTAINED LOOPS
  kpu_icc_loop #(
      .NUM_PLANES(NUM_PLANES)
  ) u_loop (
      .clk            (clk),
      .rst_n          (rst_n),
      .tick           (tick),
      .plane_en       (icc_en),
      .loop_en        (icc_loop_en),
      .cfg_shift      (icc_shift),
      .cfg_sustained  (icc_sustained),
      .cfg_kp         (icc_kp),
      .cfg_ki         (icc_ki),
      .point0_ratio   (point0_ratio),
      .point15_ratio  (point15_ratio),
      .plane_hold     (plane_hold),
      .present_ratio  (present_ratio),
      .sample         (imon_sample),
      .valid          (imon_valid),
      .eligible       (plane_eligible),
      .backoff        (backoff),
      .backoff_ceiling(backoff_ceiling),
      .backoff_flag   (backoff_flag),
      .average        (imon_average),
      .cap            (current_cap),
      .cap_active     (current_cap_active),
      .floor_set      (status_floor_set),
      .run_busy       (run_busy)
  );

  // STATUS
  reg status_peak_set_reg;
  reg status_stale_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_peak_set_reg  <= 1'b0;
      status_stale_set_reg <= 1'b0;
    end else begin
      status_peak_set_reg  <= |peak_rise;
      status_stale_set_reg <= |stale_rise;
    end
  end

  assign status_peak_set  = status_peak_set_reg;
  assign status_stale_set = status_stale_set_reg;

endmodule
