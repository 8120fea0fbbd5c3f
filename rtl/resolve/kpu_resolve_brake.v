// Power brake present caps, release ramp and ramp gate.
module kpu_resolve_brake #(
    parameter integer NUM_PLANES = 8,
    parameter integer GATE_DEPTH = 2   // plane AND stages behind the gate bits
) (
    input wire clk,
    input wire rst_n,
    input wire tick,

    // filtered PWRBRK_N state and active configuration
    input wire       brake,
    input wire       cfg_brake_en,
    input wire [7:0] cfg_brake_ratio,
    input wire [5:0] cfg_brake_duty,
    input wire       ratio_lowered,
    input wire       duty_lowered,
    input wire [9:0] cfg_ramp_period,
    input wire [7:0] cfg_ramp_step,
    input wire [5:0] cfg_ramp_duty_step,

    // every core of each plane caught up, GATE_DEPTH - 1 cycles late
    input wire [NUM_PLANES-1:0] plane_caught_up,

    // present caps P and Q
    output reg  [7:0] brake_ratio_hold,  // next P without a step
    output reg  [5:0] brake_duty_hold,
    output wire [7:0] brake_ratio_step,  // next P at a period boundary
    output wire [5:0] brake_duty_step,
    output wire       brake_boundary,
    output wire [7:0] brake_ratio,
    output wire [5:0] brake_duty,

    output wire brake_ramp,
    output wire evt_ramp_end
);

  `include "kpu_defs.vh"
  `include "kpu_resolve_min.vh"

  localparam integer HOLD_OFF_W = 3;
  // A gate bit is formed from the caps two cycles behind it, and the AND of
  // the planes takes GATE_DEPTH more.
  localparam integer HOLD_OFF_CYCLES = GATE_DEPTH + 2;
  localparam [HOLD_OFF_W-1:0] HOLD_OFF = HOLD_OFF_CYCLES[HOLD_OFF_W-1:0];

  reg [RATIO_W-1:0] ratio_reg;
  reg [DUTY_W-1:0] duty_reg;
  reg busy_reg;  // in force or ramping in the cycle before
  reg ramp_reg;
  reg ramp_end_reg;
  reg [RAMP_PERIOD_W-1:0] count_reg;  // open ticks since the last step
  reg [RAMP_PERIOD_W-1:0] count_next;
  reg gate_reg;
  reg [HOLD_OFF_W-1:0] hold_off_reg;

  // STATE
  wire in_force = brake && cfg_brake_en;
  wire ramping = busy_reg && !in_force;
  wire at_rest = (ratio_reg == RATIO_MAX) && (duty_reg == DUTY_FULL);
  wire [DUTY_W-1:0] cap_duty = (cfg_brake_duty > DUTY_FULL) ? DUTY_FULL : cfg_brake_duty;

  // PERIOD BOUNDARY
  // A period of 0 acts as 1, because the run of open ticks is at least 1.
  wire gate_open = gate_reg && (hold_off_reg == {HOLD_OFF_W{1'b0}});
  wire [RAMP_PERIOD_W:0] run = {1'b0, count_reg} + 1'b1;
  wire period_done = run >= {1'b0, cfg_ramp_period};
  wire boundary = ramping && tick && gate_open && period_done;

  // STEPPED CAPS
  wire [RATIO_W-1:0] ratio_step = (cfg_ramp_step == {RATIO_W{1'b0}}) ? 8'd1 : cfg_ramp_step;
  wire [DUTY_W-1:0] duty_step = (cfg_ramp_duty_step == {DUTY_W{1'b0}}) ? 6'd1 : cfg_ramp_duty_step;
  wire [RATIO_W:0] ratio_sum = {1'b0, ratio_reg} + {1'b0, ratio_step};
  wire [DUTY_W:0] duty_sum = {1'b0, duty_reg} + {1'b0, duty_step};
  wire [RATIO_W-1:0] ratio_stepped = ratio_sum[RATIO_W] ? RATIO_MAX : ratio_sum[RATIO_W-1:0];
  wire [DUTY_W-1:0] duty_stepped = (duty_sum > {1'b0, DUTY_FULL}) ? DUTY_FULL : duty_sum[DUTY_W-1:0];

  // PRESENT CAPS
  // Every candidate is formed from registers, so the tick only selects
  // among them on the way to stage 0. A lowered field is dropped while P
  // and Q are at rest, so a commit that meets the end of a ramp never
  // brakes an idle chip.
  wire [RATIO_W-1:0] ratio_capped = min_ratio(ratio_reg, cfg_brake_ratio);
  wire [RATIO_W-1:0] ratio_stepped_capped = min_ratio(ratio_stepped, cfg_brake_ratio);
  wire [DUTY_W-1:0] duty_capped = min_duty(duty_reg, cap_duty);
  wire [DUTY_W-1:0] duty_stepped_capped = min_duty(duty_stepped, cap_duty);
  wire ratio_lower = ratio_lowered && !at_rest;
  wire duty_lower = duty_lowered && !at_rest;

  always @* begin
    brake_ratio_hold = ratio_reg;
    brake_duty_hold  = duty_reg;
    if (in_force) begin
      brake_ratio_hold = ratio_capped;
      brake_duty_hold  = duty_capped;
    end else if (ramping) begin
      brake_ratio_hold = ratio_lower ? ratio_capped : ratio_reg;
      brake_duty_hold  = duty_lower ? duty_capped : duty_reg;
    end
  end

  // A boundary only comes while ramping, so the stepped caps need no other
  // term. Stage 0 forms its minimum for both and lets the tick select last.
  assign brake_ratio_step = ratio_lower ? ratio_stepped_capped : ratio_stepped;
  assign brake_duty_step = duty_lower ? duty_stepped_capped : duty_stepped;
  assign brake_boundary = boundary;
  wire [RATIO_W-1:0] brake_ratio_next = boundary ? brake_ratio_step : brake_ratio_hold;
  wire [DUTY_W-1:0] brake_duty_next = boundary ? brake_duty_step : brake_duty_hold;

  wire ramp_done = (brake_ratio_next == RATIO_MAX) && (brake_duty_next == DUTY_FULL);
  wire ramp_next = ramping && !ramp_done;

  // PERIOD COUNT
  // A tick with the gate closed starts the count again.
  always @* begin
    count_next = count_reg;
    if (!ramping) begin
      count_next = {RAMP_PERIOD_W{1'b0}};
    end else if (tick) begin
      if (!gate_open || period_done) begin
        count_next = {RAMP_PERIOD_W{1'b0}};
      end else begin
        count_next = run[RAMP_PERIOD_W-1:0];
      end
    end
  end

  // GATE HOLD-OFF
  // The hold-off keeps a tick from being judged on gate bits formed before a
  // change of P or Q reached the targets.
  wire caps_change = (brake_ratio_next != ratio_reg) || (brake_duty_next != duty_reg);

  // STATE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      ratio_reg    <= RATIO_MAX;
      duty_reg     <= DUTY_FULL;
      busy_reg     <= 1'b0;
      ramp_reg     <= 1'b0;
      ramp_end_reg <= 1'b0;
      count_reg    <= {RAMP_PERIOD_W{1'b0}};
      gate_reg     <= 1'b0;
      hold_off_reg <= {HOLD_OFF_W{1'b0}};
    end else begin
      ratio_reg    <= brake_ratio_next;
      duty_reg     <= brake_duty_next;
      busy_reg     <= in_force || ramp_next;
      ramp_reg     <= ramp_next;
      ramp_end_reg <= ramping && ramp_done;
      count_reg    <= count_next;
      gate_reg     <= &plane_caught_up;
      if (caps_change) begin
        hold_off_reg <= HOLD_OFF;
      end else if (hold_off_reg != {HOLD_OFF_W{1'b0}}) begin
        hold_off_reg <= hold_off_reg - 1'b1;
      end
    end
  end

  assign brake_ratio  = ratio_reg;
  assign brake_duty   = duty_reg;
  assign brake_ramp   = ramp_reg;
  assign evt_ramp_end = ramp_end_reg;

endmodule
