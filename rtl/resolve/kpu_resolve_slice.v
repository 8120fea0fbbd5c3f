// One core's slice of the throttle resolver, from its input registers to its clock controls.
module kpu_resolve_slice (
    input wire clk,
    input wire rst_n,

    // chip and plane sources, already in stage 0
    input wire        stage2_en,
    input wire [ 7:0] shared_ratio,        // lowest chip and plane ratio cap
    input wire [ 6:0] shared_ratio_cause,  // shared sources at it, by their index
    input wire [ 5:0] shared_duty,
    input wire [ 5:0] shared_duty_cause,
    input wire        event_below_brake,   // stage 1, for the ramp gate
    input wire [ 7:0] brake_ratio,         // P behind shared_ratio
    input wire [ 7:0] ceiling,
    input wire        ceiling_top,         // the plane's ceiling cannot rise
    input wire [ 7:0] top_cap,             // own ratio limits of the plane
    input wire [ 5:0] own_duty_cap,        // own duty limit of the plane
    input wire        tick,
    input wire [ 7:0] droop_ratio,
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

    output wire [ 5:0] core_duty,
    output wire        core_skip,
    output wire [10:0] core_cause,
    output wire [ 7:0] need_ratio,
    output wire        core_settled,

    // event hold
    output wire       core_hold,
    output wire [7:0] usable_ratio,
    output wire       core_window,

    // ramp gate
    output wire core_caught_up
);

  `include "kpu_defs.vh"
  `include "kpu_resolve_min.vh"

  localparam integer IGNORE_W = 2;
  localparam [IGNORE_W-1:0] IGNORE_CYCLES = 2'd2;
  localparam integer SOURCES = 7;  // every cause below the ceiling

  // stage 1 ratio inputs
  localparam integer RATIO_INPUTS = 4;
  localparam integer INPUT_SHARED = 0;
  localparam integer INPUT_DROOP = 1;
  localparam integer INPUT_POWER = 2;
  localparam integer INPUT_SOFTWARE = 3;

  // stage 1 duty inputs
  localparam integer DUTY_INPUTS = 2;
  localparam integer DUTY_SHARED = 0;
  localparam integer DUTY_SOFTWARE = 1;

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

  // STAGE 1: TARGETS
  wire [             RATIO_W-1:0] droop_cap = heavy_reg ? droop_ratio : RATIO_MAX;
  wire [RATIO_INPUTS*RATIO_W-1:0] ratio_inputs;
  wire [        RATIO_INPUTS-1:0] ratio_low;
  wire [             RATIO_W-1:0] target_ratio_next;
  wire [  DUTY_INPUTS*DUTY_W-1:0] duty_inputs;
  wire [         DUTY_INPUTS-1:0] duty_low;
  wire [              DUTY_W-1:0] target_duty_next;

  assign ratio_inputs[INPUT_SHARED*RATIO_W+:RATIO_W] = shared_ratio;
  assign ratio_inputs[INPUT_DROOP*RATIO_W+:RATIO_W] = droop_cap;
  assign ratio_inputs[INPUT_POWER*RATIO_W+:RATIO_W] = power_ratio_reg;
  assign ratio_inputs[INPUT_SOFTWARE*RATIO_W+:RATIO_W] = sw_ratio_reg;

  assign duty_inputs[DUTY_SHARED*DUTY_W+:DUTY_W] = shared_duty;
  assign duty_inputs[DUTY_SOFTWARE*DUTY_W+:DUTY_W] = sw_duty_reg;

  kpu_resolve_lowest #(
      .INPUTS (RATIO_INPUTS),
      .VALUE_W(RATIO_W)
  ) u_ratio_lowest (
      .values (ratio_inputs),
      .lowest (ratio_low),
      .minimum(target_ratio_next)
  );

  kpu_resolve_lowest #(
      .INPUTS (DUTY_INPUTS),
      .VALUE_W(DUTY_W)
  ) u_duty_lowest (
      .values (duty_inputs),
      .lowest (duty_low),
      .minimum(target_duty_next)
  );

  wire [RATIO_W-1:0] nodroop_target_next = min_ratio(
      shared_ratio, min_ratio(power_ratio_reg, sw_ratio_reg)
  );

  // STAGE 1: EVENT FLAG
  // The own cap is what the core would run at without a throttle event. It
  // is never above the plane's current caps that are own limits, so the
  // shared minimum, which also holds those caps, is below it only through an
  // event. The own duty works the same way.
  wire [RATIO_W-1:0] own_cap_next = min_ratio(top_cap, min_ratio(power_ratio_reg, sw_ratio_reg));
  wire [DUTY_W-1:0] own_duty_next = min_duty(own_duty_cap, sw_duty_reg);
  wire event_next = (shared_ratio < own_cap_next) || (droop_cap < own_cap_next) ||
      (shared_duty < own_duty_next);
  wire own_below_brake_next = own_cap_next < brake_ratio;

  // STAGE 1: SOURCES AT THE TARGET
  // An input at the minimum and below 255 (or 32) is at a capped target.
  wire [SOURCES-1:0] source_cause_next;

  assign source_cause_next[CAUSE_DROOP] = ratio_low[INPUT_DROOP] && (droop_cap != RATIO_MAX);
  assign source_cause_next[CAUSE_PROCHOT] =
      (ratio_low[INPUT_SHARED] && shared_ratio_cause[SHARED_PROCHOT]) ||
      (duty_low[DUTY_SHARED] && shared_duty_cause[SHARED_PROCHOT]);
  assign source_cause_next[CAUSE_VRHOT] =
      (ratio_low[INPUT_SHARED] && shared_ratio_cause[SHARED_VRHOT]) ||
      (duty_low[DUTY_SHARED] && shared_duty_cause[SHARED_VRHOT]);
  assign source_cause_next[CAUSE_THERMAL] =
      (ratio_low[INPUT_SHARED] && shared_ratio_cause[SHARED_THERMAL]) ||
      (duty_low[DUTY_SHARED] && shared_duty_cause[SHARED_THERMAL]);
  assign source_cause_next[CAUSE_POWER] = ratio_low[INPUT_POWER] && (power_ratio_reg != RATIO_MAX);
  assign source_cause_next[CAUSE_SOFTWARE] =
      (ratio_low[INPUT_SOFTWARE] && (sw_ratio_reg != RATIO_MAX)) ||
      (duty_low[DUTY_SOFTWARE] && (sw_duty_reg != DUTY_FULL));
  assign source_cause_next[CAUSE_THERMTRIP] =
      (ratio_low[INPUT_SHARED] && shared_ratio_cause[SHARED_THERMTRIP]) ||
      (duty_low[DUTY_SHARED] && shared_duty_cause[SHARED_THERMTRIP]);
  wire brake_cause_next =
      (ratio_low[INPUT_SHARED] && shared_ratio_cause[SHARED_BRAKE]) ||
      (duty_low[DUTY_SHARED] && shared_duty_cause[SHARED_BRAKE]);
  wire peak_cause_next =
      (ratio_low[INPUT_SHARED] && shared_ratio_cause[SHARED_CURRENT_PEAK]) ||
      (duty_low[DUTY_SHARED] && shared_duty_cause[SHARED_CURRENT_PEAK]);
  wire current_cause_next = ratio_low[INPUT_SHARED] && shared_ratio_cause[SHARED_CURRENT];

  reg [RATIO_W-1:0] target_ratio_reg;
  reg [RATIO_W-1:0] nodroop_target_reg;
  reg [ DUTY_W-1:0] target_duty_reg;
  reg [SOURCES-1:0] source_cause_reg;
  reg               brake_cause_reg;
  reg               peak_cause_reg;
  reg               current_cause_reg;
  reg [RATIO_W-1:0] own_cap_reg;
  reg               own_below_brake_reg;
  reg               event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      target_ratio_reg    <= BOOT_RATIO;
      nodroop_target_reg  <= BOOT_RATIO;
      target_duty_reg     <= DUTY_FULL;
      source_cause_reg    <= {SOURCES{1'b0}};
      brake_cause_reg     <= 1'b0;
      peak_cause_reg      <= 1'b0;
      current_cause_reg   <= 1'b0;
      own_cap_reg         <= BOOT_RATIO;
      own_below_brake_reg <= 1'b0;
      event_reg           <= 1'b0;
    end else begin
      target_ratio_reg    <= target_ratio_next;
      nodroop_target_reg  <= nodroop_target_next;
      target_duty_reg     <= target_duty_next;
      source_cause_reg    <= source_cause_next;
      brake_cause_reg     <= brake_cause_next;
      peak_cause_reg      <= peak_cause_next;
      current_cause_reg   <= current_cause_next;
      own_cap_reg         <= own_cap_next;
      own_below_brake_reg <= own_below_brake_next;
      event_reg           <= event_next;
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
  assign cause_next[CAUSE_BRAKE] = brake_cause_reg;
  assign cause_next[CAUSE_CURRENT_PEAK] = peak_cause_reg;
  assign cause_next[CAUSE_CURRENT] = current_cause_reg;

  // STAGE 2: EVENT HOLD
  reg hold_reg;
  reg window_reg;  // hold seen since the last tick
  reg [RATIO_W-1:0] usable_reg;
  reg caught_up_reg;

  // The core has caught up when its target no longer counts towards a
  // raise of the next D, its duty target is met, and the ceiling either
  // lets D through or can rise no further.
  wire [RATIO_W-1:0] rise_left = target_ratio_reg - desired_ratio_next;
  wire ratio_pending = (target_ratio_reg > desired_ratio_next) &&
      ((rise_left >= hyst) || (&target_ratio_reg));
  wire duty_pending = target_duty_reg > desired_duty_next;
  wire ratio_caught_up = !ratio_pending && (!ceiling_below || ceiling_top);
  wire caught_up = ratio_caught_up && !duty_pending;
  wire hold_next = event_reg || (hold_reg && !caught_up);
  wire window_next = hold_next || (window_reg && !tick);
  wire [RATIO_W-1:0] usable_next = hold_next ? own_cap_reg : m_clk_ratio_next;

  // STAGE 2: RAMP GATE
  // The brake holds every core while it is active, so the gate takes the
  // catch-up test without the event term of h. A step cannot lift a core
  // whose own cap is below P, so its ratio terms are waived, but only with
  // h clear, because a core still rising after an event must be waited on.
  wire caught_up_next = (ratio_caught_up || (own_below_brake_reg && !hold_next)) &&
      !duty_pending && !event_below_brake;

  reg [RATIO_W-1:0] m_clk_ratio_reg;
  reg [CAUSE_W-1:0] cause_reg;
  reg skip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      desired_ratio_reg <= BOOT_RATIO;
      nodroop_ratio_reg <= BOOT_RATIO;
      desired_duty_reg  <= DUTY_FULL;
      m_clk_ratio_reg   <= BOOT_RATIO;
      cause_reg         <= {CAUSE_W{1'b0}};
      skip_reg          <= 1'b0;
      hold_reg          <= 1'b0;
      window_reg        <= 1'b0;
      usable_reg        <= BOOT_RATIO;
      caught_up_reg     <= 1'b0;
    end else begin
      desired_ratio_reg <= desired_ratio_next;
      nodroop_ratio_reg <= nodroop_ratio_next;
      desired_duty_reg  <= desired_duty_next;
      m_clk_ratio_reg   <= m_clk_ratio_next;
      cause_reg         <= cause_next;
      skip_reg          <= droop_skip;
      hold_reg          <= hold_next;
      window_reg        <= window_next;
      usable_reg        <= usable_next;
      caught_up_reg     <= caught_up_next;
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
  assign core_hold    = hold_reg;
  assign usable_ratio = usable_reg;
  assign core_window  = window_reg;
  assign core_caught_up = caught_up_reg;

endmodule
