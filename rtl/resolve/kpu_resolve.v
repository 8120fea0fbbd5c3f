// Throttle resolver that turns every active cap into each core's ratio, duty and causes.
module kpu_resolve #(
    parameter integer NUM_CORES  = 128,
    parameter integer NUM_PLANES = 8
) (
    input wire clk,
    input wire rst_n,

    // throttle sources
    input wire                    prochot_ext,
    input wire [  NUM_PLANES-1:0] vrhot,
    input wire [  NUM_PLANES-1:0] zone_warm,
    input wire                    therm_hot,
    input wire                    thermtrip,
    input wire [   NUM_CORES-1:0] droop_skip,
    input wire [   NUM_CORES-1:0] droop_heavy,
    input wire [ NUM_CORES*8-1:0] power_ratio,
    input wire [NUM_PLANES*8-1:0] plane_ceiling,
    input wire [  NUM_PLANES-1:0] plane_ceiling_top,
    input wire [NUM_PLANES*8-1:0] plane_top_ratio,
    input wire                    tick,

    // power brake
    input  wire       brake,
    input  wire       cfg_brake_en,
    input  wire [7:0] cfg_brake_ratio,
    input  wire [5:0] cfg_brake_duty,
    input  wire       brake_ratio_lowered,
    input  wire       brake_duty_lowered,
    input  wire [9:0] cfg_ramp_period,
    input  wire [7:0] cfg_ramp_step,
    input  wire [5:0] cfg_ramp_duty_step,
    output wire       brake_ramp,
    output wire       evt_brake_ramp_end,

    // current limiter
    input  wire [  NUM_PLANES-1:0] peak_cap_active,
    input  wire [  NUM_PLANES-1:0] peak_event,
    input  wire [NUM_PLANES*8-1:0] current_cap,
    input  wire [  NUM_PLANES-1:0] current_cap_active,
    input  wire [             7:0] cfg_current_ratio,
    input  wire [             5:0] cfg_current_duty,
    output wire [  NUM_PLANES-1:0] plane_held,
    output wire [NUM_PLANES*8-1:0] plane_ratio_max,
    output wire [  NUM_PLANES-1:0] plane_raising,
    output wire [  NUM_PLANES-1:0] plane_brake_caught_up,

    // clock generator acknowledge
    input wire [NUM_CORES-1:0] m_clk_ack,

    // active configuration
    input wire [            7:0] cfg_prochot_ratio,
    input wire [            5:0] cfg_prochot_duty,
    input wire [            7:0] cfg_vrhot_ratio,
    input wire [            5:0] cfg_vrhot_duty,
    input wire [            7:0] cfg_thermal_ratio,
    input wire [            5:0] cfg_thermal_duty,
    input wire [            7:0] cfg_droop_ratio,
    input wire [            7:0] cfg_trip_ratio,
    input wire [NUM_CORES*8-1:0] cfg_sw_ratio,
    input wire [NUM_CORES*6-1:0] cfg_sw_duty,
    input wire [           15:0] cfg_dwell,
    input wire [            7:0] cfg_hyst,

    // per-core results
    output wire [ NUM_CORES*8-1:0] m_clk_ratio,
    output wire [ NUM_CORES*6-1:0] core_duty,
    output wire [   NUM_CORES-1:0] core_skip,
    output wire [NUM_CORES*11-1:0] core_cause,
    output wire [NUM_PLANES*8-1:0] plane_need_ratio,
    output wire [   NUM_CORES-1:0] core_settled,

    // event hold, per core
    output wire [NUM_CORES*8-1:0] usable_ratio,
    output wire [  NUM_CORES-1:0] core_window,

    // brake ratio cap P, for the current limiter's runs
    output wire [7:0] present_ratio
);

  `include "kpu_defs.vh"
  `include "kpu_resolve_min.vh"

  localparam integer CORES_PER_PLANE = NUM_CORES / NUM_PLANES;
  localparam integer NEED_GROUPS = (CORES_PER_PLANE + 7) / 8;  // first-stage trees per plane
  localparam integer GROUP_CORES = (CORES_PER_PLANE + NEED_GROUPS - 1) / NEED_GROUPS;
  localparam integer GATE_DEPTH = (NEED_GROUPS == 1) ? 2 : 3;  // AND stages after the core bits

  genvar plane;
  genvar group;
  genvar member;

  function [DUTY_W-1:0] clamp_duty;
    input [DUTY_W-1:0] duty;
    begin
      clamp_duty = (duty > DUTY_FULL) ? DUTY_FULL : duty;
    end
  endfunction

  // PIPELINE FILL
  // Stage 2 waits until stage 1 holds a target computed from sampled
  // inputs, so the stage registers' reset values never count towards a dwell.
  reg  [1:0] fill_reg;
  wire       stage2_en = fill_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= 2'b00;
    end else begin
      fill_reg <= {fill_reg[0], 1'b1};
    end
  end

  wire [WIDTH_W-1:0] dwell_last = (cfg_dwell == {WIDTH_W{1'b0}}) ? {WIDTH_W{1'b0}} : cfg_dwell - 1'b1;
  wire [NUM_CORES*RATIO_W-1:0] need_ratio;

  // CHIP-WIDE CAPS IN FORCE
  wire [RATIO_W-1:0] prochot_cap = prochot_ext ? cfg_prochot_ratio : RATIO_MAX;
  wire [RATIO_W-1:0] trip_cap = thermtrip ? cfg_trip_ratio : RATIO_MAX;
  wire [DUTY_W-1:0] prochot_duty_cap = prochot_ext ? clamp_duty(cfg_prochot_duty) : DUTY_FULL;
  wire [DUTY_W-1:0] vrhot_duty = clamp_duty(cfg_vrhot_duty);
  wire [DUTY_W-1:0] thermal_duty = clamp_duty(cfg_thermal_duty);
  wire [DUTY_W-1:0] trip_duty_cap = thermtrip ? {DUTY_W{1'b0}} : DUTY_FULL;
  wire [DUTY_W-1:0] current_duty = clamp_duty(cfg_current_duty);

  // POWER BRAKE
  // Stage 0 takes the next P and Q, so a load at an assertion or a commit
  // costs no cycle and the brake keeps the latency of PROCHOT.
  wire [RATIO_W-1:0] brake_ratio_hold;
  wire [DUTY_W-1:0] brake_duty_hold;
  wire [RATIO_W-1:0] brake_ratio_step;
  wire [DUTY_W-1:0] brake_duty_step;
  wire brake_boundary;
  wire [RATIO_W-1:0] brake_ratio;
  wire [DUTY_W-1:0] brake_duty;
  wire [NUM_PLANES-1:0] plane_caught_up;

  kpu_resolve_brake #(
      .NUM_PLANES(NUM_PLANES),
      .GATE_DEPTH(GATE_DEPTH)
  ) u_brake (
      .clk               (clk),
      .rst_n             (rst_n),
      .tick              (tick),
      .brake             (brake),
      .cfg_brake_en      (cfg_brake_en),
      .cfg_brake_ratio   (cfg_brake_ratio),
      .cfg_brake_duty    (cfg_brake_duty),
      .ratio_lowered     (brake_ratio_lowered),
      .duty_lowered      (brake_duty_lowered),
      .cfg_ramp_period   (cfg_ramp_period),
      .cfg_ramp_step     (cfg_ramp_step),
      .cfg_ramp_duty_step(cfg_ramp_duty_step),
      .plane_caught_up   (plane_caught_up),
      .brake_ratio_hold  (brake_ratio_hold),
      .brake_duty_hold   (brake_duty_hold),
      .brake_ratio_step  (brake_ratio_step),
      .brake_duty_step   (brake_duty_step),
      .brake_boundary    (brake_boundary),
      .brake_ratio       (brake_ratio),
      .brake_duty        (brake_duty),
      .brake_ramp        (brake_ramp),
      .evt_ramp_end      (evt_brake_ramp_end)
  );

  wire [ NUM_CORES-1:0] core_caught_up;
  wire [ NUM_CORES-1:0] core_hold;
  wire [NUM_PLANES-1:0] plane_event_below;  // stage 1, other events below P or Q

  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_plane

      // STAGE 0: SHARED CAPS
      // The lowest of the chip and plane caps, and which of them set it, are
      // registered per plane. A slice then compares four ratios in stage 1
      // in place of ten, and each copy drives only the slices of its plane.
      // The brake's next caps come through its ramp adder, so they meet the
      // minimum of the other caps at the last level.
      wire thermal_on = zone_warm[plane] || therm_hot;
      wire [RATIO_W-1:0] current_ratio_cap =
          current_cap_active[plane] ? current_cap[plane*RATIO_W+:RATIO_W] : RATIO_MAX;

      // The current peak is an event only through the peak state. In force by
      // the stale flag alone it is an own limit of the plane's cores.
      wire stale_only = peak_cap_active[plane] && !peak_event[plane];
      wire [RATIO_W-1:0] stale_ratio_cap = stale_only ? cfg_current_ratio : RATIO_MAX;
      wire [DUTY_W-1:0] stale_duty_cap = stale_only ? current_duty : DUTY_FULL;
      wire [RATIO_W-1:0] peak_event_ratio = peak_event[plane] ? cfg_current_ratio : RATIO_MAX;
      wire [DUTY_W-1:0] peak_event_duty = peak_event[plane] ? current_duty : DUTY_FULL;
      wire [SHARED_SOURCES*RATIO_W-1:0] shared_caps;
      wire [SHARED_DUTY_SOURCES*DUTY_W-1:0] shared_duty_caps;
      wire [SHARED_SOURCES-1:0] ratio_low;
      wire [SHARED_DUTY_SOURCES-1:0] duty_low;
      wire [RATIO_W-1:0] ratio_min;
      wire [DUTY_W-1:0] duty_min;
      wire [SHARED_SOURCES-1:0] ratio_capped;
      wire [SHARED_DUTY_SOURCES-1:0] duty_capped;

      assign shared_caps[SHARED_PROCHOT*RATIO_W+:RATIO_W] = prochot_cap;
      assign shared_caps[SHARED_VRHOT*RATIO_W+:RATIO_W] =
          vrhot[plane] ? cfg_vrhot_ratio : RATIO_MAX;
      assign shared_caps[SHARED_THERMAL*RATIO_W+:RATIO_W] =
          thermal_on ? cfg_thermal_ratio : RATIO_MAX;
      assign shared_caps[SHARED_THERMTRIP*RATIO_W+:RATIO_W] = trip_cap;
      assign shared_caps[SHARED_BRAKE*RATIO_W+:RATIO_W] = brake_ratio_hold;
      assign shared_caps[SHARED_CURRENT_PEAK*RATIO_W+:RATIO_W] =
          peak_cap_active[plane] ? cfg_current_ratio : RATIO_MAX;
      assign shared_caps[SHARED_CURRENT*RATIO_W+:RATIO_W] = current_ratio_cap;

      assign shared_duty_caps[SHARED_PROCHOT*DUTY_W+:DUTY_W] = prochot_duty_cap;
      assign shared_duty_caps[SHARED_VRHOT*DUTY_W+:DUTY_W] = vrhot[plane] ? vrhot_duty : DUTY_FULL;
      assign shared_duty_caps[SHARED_THERMAL*DUTY_W+:DUTY_W] =
          thermal_on ? thermal_duty : DUTY_FULL;
      assign shared_duty_caps[SHARED_THERMTRIP*DUTY_W+:DUTY_W] = trip_duty_cap;
      assign shared_duty_caps[SHARED_BRAKE*DUTY_W+:DUTY_W] = brake_duty_hold;
      assign shared_duty_caps[SHARED_CURRENT_PEAK*DUTY_W+:DUTY_W] =
          peak_cap_active[plane] ? current_duty : DUTY_FULL;

      // The tick reaches the brake's caps late, so the minimum is formed for
      // the caps with and without a ramp step, and the boundary selects last.
      wire [SHARED_SOURCES*RATIO_W-1:0] step_caps;
      wire [SHARED_DUTY_SOURCES*DUTY_W-1:0] step_duty_caps;
      wire [SHARED_SOURCES-1:0] hold_ratio_low;
      wire [SHARED_SOURCES-1:0] step_ratio_low;
      wire [SHARED_DUTY_SOURCES-1:0] hold_duty_low;
      wire [SHARED_DUTY_SOURCES-1:0] step_duty_low;
      wire [RATIO_W-1:0] hold_ratio_min;
      wire [RATIO_W-1:0] step_ratio_min;
      wire [DUTY_W-1:0] hold_duty_min;
      wire [DUTY_W-1:0] step_duty_min;
      wire [SHARED_SOURCES-1:0] hold_ratio_capped;
      wire [SHARED_SOURCES-1:0] step_ratio_capped;
      wire [SHARED_DUTY_SOURCES-1:0] hold_duty_capped;
      wire [SHARED_DUTY_SOURCES-1:0] step_duty_capped;

      for (member = 0; member < SHARED_SOURCES; member = member + 1) begin : g_shared
        if (member == SHARED_BRAKE) begin : g_brake
          assign step_caps[member*RATIO_W+:RATIO_W] = brake_ratio_step;
        end else begin : g_other
          assign step_caps[member*RATIO_W+:RATIO_W] = shared_caps[member*RATIO_W+:RATIO_W];
        end
        assign hold_ratio_capped[member] = shared_caps[member*RATIO_W+:RATIO_W] != RATIO_MAX;
        assign step_ratio_capped[member] = step_caps[member*RATIO_W+:RATIO_W] != RATIO_MAX;
      end

      for (member = 0; member < SHARED_DUTY_SOURCES; member = member + 1) begin : g_shared_duty
        if (member == SHARED_BRAKE) begin : g_brake
          assign step_duty_caps[member*DUTY_W+:DUTY_W] = brake_duty_step;
        end else begin : g_other
          assign step_duty_caps[member*DUTY_W+:DUTY_W] = shared_duty_caps[member*DUTY_W+:DUTY_W];
        end
        assign hold_duty_capped[member] = shared_duty_caps[member*DUTY_W+:DUTY_W] != DUTY_FULL;
        assign step_duty_capped[member] = step_duty_caps[member*DUTY_W+:DUTY_W] != DUTY_FULL;
      end

      kpu_resolve_lowest #(
          .INPUTS (SHARED_SOURCES),
          .VALUE_W(RATIO_W),
          .LATE   (SHARED_BRAKE)
      ) u_hold_ratio (
          .values (shared_caps),
          .lowest (hold_ratio_low),
          .minimum(hold_ratio_min)
      );

      kpu_resolve_lowest #(
          .INPUTS (SHARED_SOURCES),
          .VALUE_W(RATIO_W),
          .LATE   (SHARED_BRAKE)
      ) u_step_ratio (
          .values (step_caps),
          .lowest (step_ratio_low),
          .minimum(step_ratio_min)
      );

      kpu_resolve_lowest #(
          .INPUTS (SHARED_DUTY_SOURCES),
          .VALUE_W(DUTY_W),
          .LATE   (SHARED_BRAKE)
      ) u_hold_duty (
          .values (shared_duty_caps),
          .lowest (hold_duty_low),
          .minimum(hold_duty_min)
      );

      kpu_resolve_lowest #(
          .INPUTS (SHARED_DUTY_SOURCES),
          .VALUE_W(DUTY_W),
          .LATE   (SHARED_BRAKE)
      ) u_step_duty (
          .values (step_duty_caps),
          .lowest (step_duty_low),
          .minimum(step_duty_min)
      );

      assign ratio_low = brake_boundary ? step_ratio_low : hold_ratio_low;
      assign ratio_min = brake_boundary ? step_ratio_min : hold_ratio_min;
      assign ratio_capped = brake_boundary ? step_ratio_capped : hold_ratio_capped;
      assign duty_low = brake_boundary ? step_duty_low : hold_duty_low;
      assign duty_min = brake_boundary ? step_duty_min : hold_duty_min;
      assign duty_capped = brake_boundary ? step_duty_capped : hold_duty_capped;

      reg [RATIO_W-1:0] shared_ratio_reg;
      reg [SHARED_SOURCES-1:0] shared_ratio_cause_reg;  // at the shared ratio and below 255
      reg [RATIO_W-1:0] brake_ratio_reg;  // P behind the shared ratio, for the ramp gate
      reg [DUTY_W-1:0] shared_duty_reg;
      reg [SHARED_DUTY_SOURCES-1:0] shared_duty_cause_reg;  // at the shared duty and below 32
      reg [RATIO_W-1:0] ceiling_reg;
      reg ceiling_top_reg;
      reg [RATIO_W-1:0] top_cap_reg;  // own ratio limits of the plane
      reg [DUTY_W-1:0] own_duty_cap_reg;  // own duty limit of the plane
      reg [RATIO_W-1:0] droop_ratio_reg;
      reg [WIDTH_W-1:0] dwell_last_reg;  // dwell minus one, 0 for a dwell of 0
      reg [RATIO_W-1:0] hyst_reg;

      // STAGE 0: OTHER EVENTS AGAINST THE BRAKE
      // The ramp gate waits while PROCHOT, VRHOT, a thermal cap or a current
      // peak in force by the peak state holds the plane below P or Q.
      // THERMTRIP, the droop cap and a stale-only peak stay out of it.
      wire [RATIO_W-1:0] event_ratio_min = min_ratio(
          min_ratio(
              shared_caps[SHARED_PROCHOT*RATIO_W+:RATIO_W],
              shared_caps[SHARED_VRHOT*RATIO_W+:RATIO_W]
          ),
          min_ratio(
              shared_caps[SHARED_THERMAL*RATIO_W+:RATIO_W], peak_event_ratio)
      );
      wire [DUTY_W-1:0] event_duty_min = min_duty(
          min_duty(
              shared_duty_caps[SHARED_PROCHOT*DUTY_W+:DUTY_W],
              shared_duty_caps[SHARED_VRHOT*DUTY_W+:DUTY_W]
          ),
          min_duty(
              shared_duty_caps[SHARED_THERMAL*DUTY_W+:DUTY_W], peak_event_duty)
      );
      reg [RATIO_W-1:0] event_ratio_reg;
      reg [DUTY_W-1:0] event_duty_reg;
      reg event_below_reg;  // stage 1, beside the targets

      always @(posedge clk) begin
        if (!rst_n) begin
          event_ratio_reg <= RATIO_MAX;
          event_duty_reg  <= DUTY_FULL;
          event_below_reg <= 1'b0;
        end else begin
          event_ratio_reg <= event_ratio_min;
          event_duty_reg  <= event_duty_min;
          event_below_reg <= (event_ratio_reg < brake_ratio) || (event_duty_reg < brake_duty);
        end
      end

      assign plane_event_below[plane] = event_below_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          shared_ratio_reg       <= RATIO_MAX;
          shared_ratio_cause_reg <= {SHARED_SOURCES{1'b0}};
          brake_ratio_reg        <= RATIO_MAX;
          shared_duty_reg        <= DUTY_FULL;
          shared_duty_cause_reg  <= {SHARED_DUTY_SOURCES{1'b0}};
          ceiling_reg            <= RATIO_MAX;
          ceiling_top_reg        <= 1'b1;
          top_cap_reg            <= BOOT_RATIO;
          own_duty_cap_reg       <= DUTY_FULL;
          droop_ratio_reg        <= RST_CAP_RATIO;
          dwell_last_reg         <= RST_DWELL - 1'b1;
          hyst_reg               <= RST_HYST_RATIO;
        end else begin
          shared_ratio_reg <= ratio_min;
          shared_ratio_cause_reg <= ratio_low & ratio_capped;
          brake_ratio_reg <= brake_boundary ? brake_ratio_step : brake_ratio_hold;
          shared_duty_reg <= duty_min;
          shared_duty_cause_reg <= duty_low & duty_capped;
          ceiling_reg <= plane_ceiling[plane*RATIO_W+:RATIO_W];
          ceiling_top_reg <= plane_ceiling_top[plane];
          top_cap_reg <= min_ratio(
              plane_top_ratio[plane*RATIO_W+:RATIO_W], min_ratio(current_ratio_cap, stale_ratio_cap)
          );
          own_duty_cap_reg <= stale_duty_cap;
          droop_ratio_reg <= cfg_droop_ratio;
          dwell_last_reg <= dwell_last;
          hyst_reg <= cfg_hyst;
        end
      end

      // CORE SLICES
      for (member = 0; member < CORES_PER_PLANE; member = member + 1) begin : g_core
        localparam integer CORE = plane * CORES_PER_PLANE + member;

        kpu_resolve_slice u_slice (
            .clk               (clk),
            .rst_n             (rst_n),
            .stage2_en         (stage2_en),
            .shared_ratio      (shared_ratio_reg),
            .shared_ratio_cause(shared_ratio_cause_reg),
            .shared_duty       (shared_duty_reg),
            .shared_duty_cause (shared_duty_cause_reg),
            .event_below_brake (plane_event_below[plane]),
            .brake_ratio       (brake_ratio_reg),
            .ceiling           (ceiling_reg),
            .ceiling_top       (ceiling_top_reg),
            .top_cap           (top_cap_reg),
            .own_duty_cap      (own_duty_cap_reg),
            .tick              (tick),
            .droop_ratio       (droop_ratio_reg),
            .dwell_last        (dwell_last_reg),
            .hyst              (hyst_reg),
            .droop_skip        (droop_skip[CORE]),
            .droop_heavy       (droop_heavy[CORE]),
            .power_ratio       (power_ratio[CORE*RATIO_W+:RATIO_W]),
            .sw_ratio          (cfg_sw_ratio[CORE*RATIO_W+:RATIO_W]),
            .sw_duty           (cfg_sw_duty[CORE*DUTY_W+:DUTY_W]),
            .m_clk_ratio       (m_clk_ratio[CORE*RATIO_W+:RATIO_W]),
            .m_clk_ack         (m_clk_ack[CORE]),
            .core_duty         (core_duty[CORE*DUTY_W+:DUTY_W]),
            .core_skip         (core_skip[CORE]),
            .core_cause        (core_cause[CORE*CAUSE_W+:CAUSE_W]),
            .need_ratio        (need_ratio[CORE*RATIO_W+:RATIO_W]),
            .core_settled      (core_settled[CORE]),
            .core_hold         (core_hold[CORE]),
            .usable_ratio      (usable_ratio[CORE*RATIO_W+:RATIO_W]),
            .core_window       (core_window[CORE]),
            .core_caught_up    (core_caught_up[CORE])
        );
      end
    end
  endgenerate

  // PLANE NEED AND HIGHEST APPLIED RATIO
  // Each maximum over a plane's cores takes one registered stage per tree of
  // at most eight inputs.
  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_need
      wire [NEED_GROUPS*RATIO_W-1:0] group_max;
      wire [NEED_GROUPS*RATIO_W-1:0] group_applied_max;

      for (group = 0; group < NEED_GROUPS; group = group + 1) begin : g_group
        wire [GROUP_CORES*RATIO_W-1:0] members;
        wire [GROUP_CORES*RATIO_W-1:0] applied;

        for (member = 0; member < GROUP_CORES; member = member + 1) begin : g_member
          localparam integer INDEX = group * GROUP_CORES + member;
          if (INDEX < CORES_PER_PLANE) begin : g_used
            assign members[member*RATIO_W+:RATIO_W] =
                need_ratio[(plane*CORES_PER_PLANE+INDEX)*RATIO_W+:RATIO_W];
            assign applied[member*RATIO_W+:RATIO_W] =
                m_clk_ratio[(plane*CORES_PER_PLANE+INDEX)*RATIO_W+:RATIO_W];
          end else begin : g_unused
            assign members[member*RATIO_W+:RATIO_W] = {RATIO_W{1'b0}};
            assign applied[member*RATIO_W+:RATIO_W] = {RATIO_W{1'b0}};
          end
        end

        kpu_resolve_max #(
            .INPUTS(GROUP_CORES)
        ) u_group_max (
            .values (members),
            .maximum(group_max[group*RATIO_W+:RATIO_W])
        );

        kpu_resolve_max #(
            .INPUTS(GROUP_CORES)
        ) u_group_applied_max (
            .values (applied),
            .maximum(group_applied_max[group*RATIO_W+:RATIO_W])
        );
      end

      reg [RATIO_W-1:0] need_reg;
      reg [RATIO_W-1:0] applied_max_reg;

      if (NEED_GROUPS == 1) begin : g_one_stage
        always @(posedge clk) begin
          if (!rst_n) begin
            need_reg        <= BOOT_RATIO;
            applied_max_reg <= BOOT_RATIO;
          end else begin
            need_reg        <= group_max;
            applied_max_reg <= group_applied_max;
          end
        end
      end else begin : g_two_stages
        reg  [NEED_GROUPS*RATIO_W-1:0] group_max_reg;
        reg  [NEED_GROUPS*RATIO_W-1:0] group_applied_max_reg;
        wire [            RATIO_W-1:0] plane_max;
        wire [            RATIO_W-1:0] plane_applied_max;

        kpu_resolve_max #(
            .INPUTS(NEED_GROUPS)
        ) u_plane_max (
            .values (group_max_reg),
            .maximum(plane_max)
        );

        kpu_resolve_max #(
            .INPUTS(NEED_GROUPS)
        ) u_plane_applied_max (
            .values (group_applied_max_reg),
            .maximum(plane_applied_max)
        );

        always @(posedge clk) begin
          if (!rst_n) begin
            group_max_reg         <= {NEED_GROUPS{BOOT_RATIO}};
            group_applied_max_reg <= {NEED_GROUPS{BOOT_RATIO}};
            need_reg              <= BOOT_RATIO;
            applied_max_reg       <= BOOT_RATIO;
          end else begin
            group_max_reg         <= group_max;
            group_applied_max_reg <= group_applied_max;
            need_reg              <= plane_max;
            applied_max_reg       <= plane_applied_max;
          end
        end
      end

      assign plane_need_ratio[plane*RATIO_W+:RATIO_W] = need_reg;
      assign plane_ratio_max[plane*RATIO_W+:RATIO_W] = applied_max_reg;

      // LIMITER HOLD
      // Both flags are left unregistered, so the limiter sees the hold bits
      // and the sequencer's ceiling register of the cycle in which it takes
      // them.
      assign plane_held[plane] = |core_hold[plane*CORES_PER_PLANE+:CORES_PER_PLANE];
      assign plane_raising[plane] =
          (plane_ceiling[plane*RATIO_W+:RATIO_W] < need_reg) && !plane_ceiling_top[plane];
    end
  endgenerate

  // RAMP GATE
  // The catch-up bits are reduced in the stages of the plane need, and the
  // brake takes the AND over the planes in one more.
  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_gate
      wire [NEED_GROUPS-1:0] group_caught_up;

      for (group = 0; group < NEED_GROUPS; group = group + 1) begin : g_group
        localparam integer FIRST = plane * CORES_PER_PLANE + group * GROUP_CORES;
        localparam integer REMAINING = CORES_PER_PLANE - group * GROUP_CORES;
        localparam integer MEMBERS = (REMAINING < GROUP_CORES) ? REMAINING : GROUP_CORES;

        assign group_caught_up[group] = &core_caught_up[FIRST+:MEMBERS];
      end

      reg plane_reg;

      if (NEED_GROUPS == 1) begin : g_one_stage
        always @(posedge clk) begin
          if (!rst_n) begin
            plane_reg <= 1'b0;
          end else begin
            plane_reg <= group_caught_up[0];
          end
        end
      end else begin : g_two_stages
        reg [NEED_GROUPS-1:0] group_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            group_reg <= {NEED_GROUPS{1'b0}};
            plane_reg <= 1'b0;
          end else begin
            group_reg <= group_caught_up;
            plane_reg <= &group_reg;
          end
        end
      end

      assign plane_caught_up[plane] = plane_reg;

      // CAUGHT UP UNDER THE BRAKE
      // The limiter reads the plane's register beside P and Q of the same
      // cycle, so it sees the catch-up bits one cycle before the gate does.
      assign plane_brake_caught_up[plane] =
          plane_reg && ((brake_ratio < RATIO_MAX) || (brake_duty < DUTY_FULL));
    end
  endgenerate

  assign present_ratio = brake_ratio;

endmodule
