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
    output wire [ NUM_CORES*8-1:0] core_cause,
    output wire [NUM_PLANES*8-1:0] plane_need_ratio,
    output wire [   NUM_CORES-1:0] core_settled
);

  `include "kpu_defs.vh"

  localparam integer CORES_PER_PLANE = NUM_CORES / NUM_PLANES;
  localparam integer NEED_GROUPS = (CORES_PER_PLANE + 7) / 8;  // first-stage trees per plane
  localparam integer GROUP_CORES = (CORES_PER_PLANE + NEED_GROUPS - 1) / NEED_GROUPS;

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

  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_plane

      // STAGE 0: CHIP AND PLANE SOURCES
      // Each plane registers its own copy of the chip-wide sources and caps,
      // so every copy drives only the slices of its plane.
      reg               prochot_reg;
      reg               thermal_reg;
      reg               thermtrip_reg;
      reg               vrhot_reg;
      reg [RATIO_W-1:0] ceiling_reg;
      reg [RATIO_W-1:0] prochot_ratio_reg;
      reg [ DUTY_W-1:0] prochot_duty_reg;
      reg [RATIO_W-1:0] vrhot_ratio_reg;
      reg [ DUTY_W-1:0] vrhot_duty_reg;
      reg [RATIO_W-1:0] thermal_ratio_reg;
      reg [ DUTY_W-1:0] thermal_duty_reg;
      reg [RATIO_W-1:0] droop_ratio_reg;
      reg [RATIO_W-1:0] trip_ratio_reg;
      reg [WIDTH_W-1:0] dwell_last_reg;  // dwell minus one, 0 for a dwell of 0
      reg [RATIO_W-1:0] hyst_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          prochot_reg       <= 1'b0;
          thermal_reg       <= 1'b0;
          thermtrip_reg     <= 1'b0;
          vrhot_reg         <= 1'b0;
          ceiling_reg       <= RATIO_MAX;
          prochot_ratio_reg <= RST_CAP_RATIO;
          prochot_duty_reg  <= RST_PROCHOT_DUTY;
          vrhot_ratio_reg   <= RST_CAP_RATIO;
          vrhot_duty_reg    <= RST_VRHOT_DUTY;
          thermal_ratio_reg <= RST_CAP_RATIO;
          thermal_duty_reg  <= RST_THERMAL_DUTY;
          droop_ratio_reg   <= RST_CAP_RATIO;
          trip_ratio_reg    <= BOOT_RATIO;
          dwell_last_reg    <= RST_DWELL - 1'b1;
          hyst_reg          <= RST_HYST_RATIO;
        end else begin
          prochot_reg       <= prochot_ext;
          thermal_reg       <= zone_warm[plane] || therm_hot;
          thermtrip_reg     <= thermtrip;
          vrhot_reg         <= vrhot[plane];
          ceiling_reg       <= plane_ceiling[plane*RATIO_W+:RATIO_W];
          prochot_ratio_reg <= cfg_prochot_ratio;
          prochot_duty_reg  <= clamp_duty(cfg_prochot_duty);
          vrhot_ratio_reg   <= cfg_vrhot_ratio;
          vrhot_duty_reg    <= clamp_duty(cfg_vrhot_duty);
          thermal_ratio_reg <= cfg_thermal_ratio;
          thermal_duty_reg  <= clamp_duty(cfg_thermal_duty);
          droop_ratio_reg   <= cfg_droop_ratio;
          trip_ratio_reg    <= cfg_trip_ratio;
          dwell_last_reg    <= dwell_last;
          hyst_reg          <= cfg_hyst;
        end
      end

      // CORE SLICES
      for (member = 0; member < CORES_PER_PLANE; member = member + 1) begin : g_core
        localparam integer CORE = plane * CORES_PER_PLANE + member;

        kpu_resolve_slice u_slice (
            .clk          (clk),
            .rst_n        (rst_n),
            .stage2_en    (stage2_en),
            .prochot      (prochot_reg),
            .vrhot        (vrhot_reg),
            .thermal      (thermal_reg),
            .thermtrip    (thermtrip_reg),
            .ceiling      (ceiling_reg),
            .prochot_ratio(prochot_ratio_reg),
            .prochot_duty (prochot_duty_reg),
            .vrhot_ratio  (vrhot_ratio_reg),
            .vrhot_duty   (vrhot_duty_reg),
            .thermal_ratio(thermal_ratio_reg),
            .thermal_duty (thermal_duty_reg),
            .droop_ratio  (droop_ratio_reg),
            .trip_ratio   (trip_ratio_reg),
            .dwell_last   (dwell_last_reg),
            .hyst         (hyst_reg),
            .droop_skip   (droop_skip[CORE]),
            .droop_heavy  (droop_heavy[CORE]),
            .power_ratio  (power_ratio[CORE*RATIO_W+:RATIO_W]),
            .sw_ratio     (cfg_sw_ratio[CORE*RATIO_W+:RATIO_W]),
            .sw_duty      (cfg_sw_duty[CORE*DUTY_W+:DUTY_W]),
            .m_clk_ratio  (m_clk_ratio[CORE*RATIO_W+:RATIO_W]),
            .m_clk_ack    (m_clk_ack[CORE]),
            .core_duty    (core_duty[CORE*DUTY_W+:DUTY_W]),
            .core_skip    (core_skip[CORE]),
            .core_cause   (core_cause[CORE*CAUSE_W+:CAUSE_W]),
            .need_ratio   (need_ratio[CORE*RATIO_W+:RATIO_W]),
            .core_settled (core_settled[CORE])
        );
      end
    end
  endgenerate

  // PLANE NEED
  // The maximum over a plane's cores takes one registered stage per tree of
  // at most eight inputs.
  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_need
      wire [NEED_GROUPS*RATIO_W-1:0] group_max;

      for (group = 0; group < NEED_GROUPS; group = group + 1) begin : g_group
        wire [GROUP_CORES*RATIO_W-1:0] members;

        for (member = 0; member < GROUP_CORES; member = member + 1) begin : g_member
          localparam integer INDEX = group * GROUP_CORES + member;
          if (INDEX < CORES_PER_PLANE) begin : g_used
            assign members[member*RATIO_W+:RATIO_W] =
                need_ratio[(plane*CORES_PER_PLANE+INDEX)*RATIO_W+:RATIO_W];
          end else begin : g_unused
            assign members[member*RATIO_W+:RATIO_W] = {RATIO_W{1'b0}};
          end
        end

        kpu_resolve_max #(
            .INPUTS(GROUP_CORES)
        ) u_group_max (
            .values (members),
            .maximum(group_max[group*RATIO_W+:RATIO_W])
        );
      end

      reg [RATIO_W-1:0] need_reg;

      if (NEED_GROUPS == 1) begin : g_one_stage
        always @(posedge clk) begin
          if (!rst_n) begin
            need_reg <= BOOT_RATIO;
          end else begin
            need_reg <= group_max;
          end
        end
      end else begin : g_two_stages
        reg  [NEED_GROUPS*RATIO_W-1:0] group_max_reg;
        wire [            RATIO_W-1:0] plane_max;

        kpu_resolve_max #(
            .INPUTS(NEED_GROUPS)
        ) u_plane_max (
            .values (group_max_reg),
            .maximum(plane_max)
        );

        always @(posedge clk) begin
          if (!rst_n) begin
            group_max_reg <= {NEED_GROUPS{BOOT_RATIO}};
            need_reg      <= BOOT_RATIO;
          end else begin
            group_max_reg <= group_max;
            need_reg      <= plane_max;
          end
        end
      end

      assign plane_need_ratio[plane*RATIO_W+:RATIO_W] = need_reg;
    end
  endgenerate

endmodule
