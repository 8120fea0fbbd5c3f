// One core's slice of the throttle resolver, from its input registers to its clock controls.
module kpu_resolve_slice (
    input wire clk,
    input wire rst_n,

    // chip and plane sources, already in stage 0
    input wire        stage2_en,
    input wire        prochot,
    input wire        vrhot,
    input wire        thermal,
    input wire        thermtrip,
    input wire [ 7:0] ceiling,
    input wire [ 7:0] prochot_ratio,
    input wire [ 5:0] prochot_duty,
    input wire [ 7:0] vrhot_ratio,
    input wire [ 5:0] vrhot_duty,
    input wire [ 7:0] thermal_ratio,
    input wire [ 5:0] thermal_duty,
    input wire [ 7:0] droop_ratio,
    input wire [ 7:0] trip_ratio,
    input wire [15:0] dwell_last,
    input wire [ 7:0] hyst,

    // core sources
    input wire       droop_skip,
    input wire       droop_heavy,
    input wire [7:0] power_ratio,
    input wire [7:0] sw_ratio,
    input wire [5:0] sw_duty,

    // clock generator
    output wire [7:0] m_clk_ratio,
    input  wire       m_clk_ack,

    output wire [5:0] core_duty,
    output wire       core_skip,
    output wire [7:0] core_cause,
    output wire [7:0] need_ratio,
    output wire       core_settled
);

  `include "kpu_defs.vh"

  localparam integer IGNORE_W = 2;
  localparam [IGNORE_W-1:0] IGNORE_CYCLES = 2'd2;
  localparam integer SOURCES = 7;  // every cause but the ceiling

  function [RATIO_W-1:0] min_ratio;
    input [RATIO_W-1:0] left;
    input [RATIO_W-1:0] right;
    begin
      min_ratio = (left < right) ? left : right;
    end
  endfunction

  function [DUTY_W-1:0] min_duty;
    input [DUTY_W-1:0] left;
    input [DUTY_W-1:0] right;
    begin
      min_duty = (left < right) ? left : right;
    end
  endfunction

  // STAGE 0: CORE SOURCES
  reg               heavy_reg;
  reg [RATIO_W-1:0] power_ratio_reg;
  reg [RATIO_W-1:0] sw_ratio_reg;
  reg [ DUTY_W-1:0] sw_duty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      heavy_reg       <= 1'b0;
      power_ratio_reg <= RATIO_MAX;
      sw_ratio_reg    <= RATIO_MAX;
      sw_duty_reg     <= DUTY_FULL;
    end else begin
      heavy_reg       <= droop_heavy;
      power_ratio_reg <= power_ratio;
      sw_ratio_reg    <= sw_ratio;
      sw_duty_reg     <= (sw_duty > DUTY_FULL) ? DUTY_FULL : sw_duty;
    end
  end

  // STAGE 1: CAPS IN FORCE
  wire [RATIO_W-1:0] droop_cap = heavy_reg ? droop_ratio : RATIO_MAX;
  wire [RATIO_W-1:0] prochot_cap = prochot ? prochot_ratio : RATIO_MAX;
  wire [RATIO_W-1:0] vrhot_cap = vrhot ? vrhot_ratio : RATIO_MAX;
  wire [RATIO_W-1:0] thermal_cap = thermal ? thermal_ratio : RATIO_MAX;
  wire [RATIO_W-1:0] trip_cap = thermtrip ? trip_ratio : RATIO_MAX;

  wire [DUTY_W-1:0] prochot_duty_cap = prochot ? prochot_duty : DUTY_FULL;
  wire [DUTY_W-1:0] vrhot_duty_cap = vrhot ? vrhot_duty : DUTY_FULL;
  wire [DUTY_W-1:0] thermal_duty_cap = thermal ? thermal_duty : DUTY_FULL;
  wire [DUTY_W-1:0] trip_duty_cap = thermtrip ? {DUTY_W{1'b0}} : DUTY_FULL;

  // STAGE 1: TARGETS
  // Both ratio trees are three levels deep and share their first pairs, so
  // the cause comparisons behind them still fit in the cycle.
  wire [RATIO_W-1:0] plane_min = min_ratio(vrhot_cap, thermal_cap);
  wire [RATIO_W-1:0] core_min = min_ratio(power_ratio_reg, sw_ratio_reg);
  wire [RATIO_W-1:0] limit_min = min_ratio(core_min, trip_cap);
  wire [RATIO_W-1:0] droop_prochot_min = min_ratio(droop_cap, prochot_cap);
  wire [RATIO_W-1:0] prochot_plane_min = min_ratio(prochot_cap, plane_min);
  wire [RATIO_W-1:0] target_ratio_next = min_ratio(
      min_ratio(droop_prochot_min, plane_min), limit_min
  );
  wire [RATIO_W-1:0] nodroop_target_next = min_ratio(prochot_plane_min, limit_min);

  wire [DUTY_W-1:0] pin_duty_min = min_duty(prochot_duty_cap, vrhot_duty_cap);
  wire [DUTY_W-1:0] limit_duty_min = min_duty(sw_duty_reg, trip_duty_cap);
  wire [DUTY_W-1:0] target_duty_next = min_duty(
      min_duty(pin_duty_min, thermal_duty_cap), limit_duty_min
  );

  // STAGE 1: SOURCES AT THE TARGET
  wire ratio_capped = target_ratio_next != RATIO_MAX;
  wire duty_capped = target_duty_next != DUTY_FULL;
  wire [SOURCES-1:0] source_cause_next;

  assign source_cause_next[CAUSE_DROOP] = ratio_capped && (droop_cap == target_ratio_next);
  assign source_cause_next[CAUSE_PROCHOT] =
      (ratio_capped && (prochot_cap == target_ratio_next)) ||
      (duty_capped && (prochot_duty_cap == target_duty_next));
  assign source_cause_next[CAUSE_VRHOT] =
      (ratio_capped && (vrhot_cap == target_ratio_next)) ||
      (duty_capped && (vrhot_duty_cap == target_duty_next));
  assign source_cause_next[CAUSE_THERMAL] =
      (ratio_capped && (thermal_cap == target_ratio_next)) ||
      (duty_capped && (thermal_duty_cap == target_duty_next));
  assign source_cause_next[CAUSE_POWER] = ratio_capped && (power_ratio_reg == target_ratio_next);
  assign source_cause_next[CAUSE_SOFTWARE] =
      (ratio_capped && (sw_ratio_reg == target_ratio_next)) ||
      (duty_capped && (sw_duty_reg == target_duty_next));
  assign source_cause_next[CAUSE_THERMTRIP] =
      (ratio_capped && (trip_cap == target_ratio_next)) ||
      (duty_capped && (trip_duty_cap == target_duty_next));

  reg [RATIO_W-1:0] target_ratio_reg;
  reg [RATIO_W-1:0] nodroop_target_reg;
  reg [ DUTY_W-1:0] target_duty_reg;
  reg [SOURCES-1:0] source_cause_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      target_ratio_reg   <= BOOT_RATIO;
      nodroop_target_reg <= BOOT_RATIO;
      target_duty_reg    <= DUTY_FULL;
      source_cause_reg   <= {SOURCES{1'b0}};
    end else begin
      target_ratio_reg   <= target_ratio_next;
      nodroop_target_reg <= nodroop_target_next;
      target_duty_reg    <= target_duty_next;
      source_cause_reg   <= source_cause_next;
    end
  end

  // STAGE 2: DESIRED VALUES
  reg  [RATIO_W-1:0] desired_ratio_reg;
  reg  [RATIO_W-1:0] nodroop_ratio_reg;
  reg  [ DUTY_W-1:0] desired_duty_reg;
  wire [RATIO_W-1:0] desired_ratio_next;
  wire [RATIO_W-1:0] nodroop_ratio_next;
  wire [ DUTY_W-1:0] desired_duty_next;

  kpu_resolve_raise #(
      .VALUE_W(RATIO_W),
      .COUNT_W(WIDTH_W)
  ) u_ratio_raise (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (stage2_en),
      .target      (target_ratio_reg),
      .desired     (desired_ratio_reg),
      .hyst        (hyst),
      .dwell_last  (dwell_last),
      .desired_next(desired_ratio_next)
  );

  kpu_resolve_raise #(
      .VALUE_W(RATIO_W),
      .COUNT_W(WIDTH_W)
  ) u_nodroop_raise (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (stage2_en),
      .target      (nodroop_target_reg),
      .desired     (nodroop_ratio_reg),
      .hyst        (hyst),
      .dwell_last  (dwell_last),
      .desired_next(nodroop_ratio_next)
  );

  kpu_resolve_raise #(
      .VALUE_W(DUTY_W),
      .COUNT_W(WIDTH_W)
  ) u_duty_raise (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (stage2_en),
      .target      (target_duty_reg),
      .desired     (desired_duty_reg),
      .hyst        ({DUTY_W{1'b0}}),
      .dwell_last  (dwell_last),
      .desired_next(desired_duty_next)
  );

  // STAGE 2: APPLIED RATIO AND CAUSES
  wire               ceiling_below = ceiling < desired_ratio_next;
  wire [RATIO_W-1:0] m_clk_ratio_next = ceiling_below ? ceiling : desired_ratio_next;
  wire [CAUSE_W-1:0] cause_next;

  assign cause_next[CAUSE_DROOP] = source_cause_reg[CAUSE_DROOP] || droop_skip;
  assign cause_next[CAUSE_THERMTRIP:CAUSE_PROCHOT] = source_cause_reg[CAUSE_THERMTRIP:CAUSE_PROCHOT];
  assign cause_next[CAUSE_CEILING] = ceiling_below;

  reg [RATIO_W-1:0] m_clk_ratio_reg;
  reg [CAUSE_W-1:0] cause_reg;
  reg               skip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      desired_ratio_reg <= BOOT_RATIO;
      nodroop_ratio_reg <= BOOT_RATIO;
      desired_duty_reg  <= DUTY_FULL;
      m_clk_ratio_reg   <= BOOT_RATIO;
      cause_reg         <= {CAUSE_W{1'b0}};
      skip_reg          <= 1'b0;
    end else begin
      desired_ratio_reg <= desired_ratio_next;
      nodroop_ratio_reg <= nodroop_ratio_next;
      desired_duty_reg  <= desired_duty_next;
      m_clk_ratio_reg   <= m_clk_ratio_next;
      cause_reg         <= cause_next;
      skip_reg          <= droop_skip;
    end
  end

  // CLOCK GENERATOR ACKNOWLEDGE
  // The window is loaded in the cycle the new ratio is registered, and the
  // acknowledge sampled in that same cycle belongs to the old ratio.
  reg  [IGNORE_W-1:0] ignore_reg;
  reg                 settled_reg;
  wire                ratio_change = m_clk_ratio_next != m_clk_ratio_reg;
  wire                ignore_over = ignore_reg == {IGNORE_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ignore_reg  <= IGNORE_CYCLES;
      settled_reg <= 1'b0;
    end else begin
      if (ratio_change) begin
        ignore_reg <= IGNORE_CYCLES;
      end else if (!ignore_over) begin
        ignore_reg <= ignore_reg - 1'b1;
      end
      settled_reg <= m_clk_ack && ignore_over && !ratio_change;
    end
  end

  assign m_clk_ratio  = m_clk_ratio_reg;
  assign core_duty    = desired_duty_reg;
  assign core_skip    = skip_reg;
  assign core_cause   = cause_reg;
  assign need_ratio   = nodroop_ratio_reg;
  assign core_settled = settled_reg;

endmodule
