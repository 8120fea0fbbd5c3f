// Three PI loops on one shared multiplier, chip budget and tracking anti-windup.
module kpu_loop_pi (
    clk,
    rst_n,
    run_active,
    run_phase,
    loop_en,
    loop_ran,
    error,
    cfg_kp,
    cfg_ki,
    cfg_loop_margin,
    floor_sum,
    ceiling_sum,
    applied_margin,
    chip_budget,
    budget_valid,
    evt_power_floor
);

  `include "kpu_defs.vh"

  localparam integer LOOPS = 3;
  localparam integer LOOP_INDEX_W = 2;
  localparam [LOOP_INDEX_W-1:0] LOOP_SUSTAINED = 2'd0;
  localparam [LOOP_INDEX_W-1:0] LOOP_BURST = 2'd1;
  localparam [LOOP_INDEX_W-1:0] LOOP_TEMP = 2'd2;

  localparam integer ERROR_W = 16;
  localparam integer BUDGET_W = 16;
  localparam integer FRAC_W = 8;
  localparam integer INTEG_W = BUDGET_W + FRAC_W;  // never negative once clamped
  localparam integer PROD_W = 32;
  localparam integer WIDE_W = 33;  // signed sums of integrator, product and limits
  localparam integer PHASE_W = 3;

  // RUN PHASES
  // Products leave the multiplier in the order of the phases below. Each
  // output is formed the cycle after its KP product, the tracking values the
  // cycle after the budget, and the three integrators are written together
  // in the last phase.
  localparam [PHASE_W-1:0] PH_KP_TEMP = 3'd0;
  localparam [PHASE_W-1:0] PH_KP_SUSTAINED = 3'd1;
  localparam [PHASE_W-1:0] PH_KP_BURST = 3'd2;
  localparam [PHASE_W-1:0] PH_KI_TEMP = 3'd3;
  localparam [PHASE_W-1:0] PH_KI_SUSTAINED = 3'd4;
  localparam [PHASE_W-1:0] PH_KI_BURST = 3'd5;
  localparam [PHASE_W-1:0] PH_BUDGET = 3'd4;
  localparam [PHASE_W-1:0] PH_TRACK = 3'd5;
  localparam [PHASE_W-1:0] PH_UPDATE = 3'd6;

  input wire clk;
  input wire rst_n;

  // sequencer
  input wire run_active;
  input wire [PHASE_W-1:0] run_phase;
  input wire [LOOPS-1:0] loop_en;
  input wire [LOOPS-1:0] loop_ran;  // enabled and due at this tick

  // errors and gains, loop l at [16l+:16]
  input wire [LOOPS*ERROR_W-1:0] error;
  input wire [LOOPS*GAIN_W-1:0] cfg_kp;
  input wire [LOOPS*GAIN_W-1:0] cfg_ki;
  input wire [GAIN_W-1:0] cfg_loop_margin;

  // budgets
  input wire [BUDGET_W-1:0] floor_sum;
  input wire [BUDGET_W-1:0] ceiling_sum;
  input wire [BUDGET_W:0] applied_margin;  // applied sum plus LOOP_MARGIN

  output wire [BUDGET_W-1:0] chip_budget;
  output wire budget_valid;
  output wire evt_power_floor;

  genvar loop;

  // phase in which the multiplier register holds a loop's KI product
  function [PHASE_W-1:0] ki_ready_phase;
    input [LOOP_INDEX_W-1:0] index;
    begin
      case (index)
        LOOP_SUSTAINED: ki_ready_phase = PH_KI_SUSTAINED + 1'b1;
        LOOP_BURST: ki_ready_phase = PH_KI_BURST + 1'b1;
        default: ki_ready_phase = PH_KI_TEMP + 1'b1;
      endcase
    end
  endfunction

  // LOOP STATE BUSES
  wire [LOOPS*INTEG_W-1:0] integ_bus;
  wire [LOOPS*BUDGET_W-1:0] output_bus;
  wire [LOOPS-1:0] below_bus;  // unclamped output under the floor budget

  reg [BUDGET_W-1:0] budget_reg;
  reg budget_valid_reg;
  reg floor_event_reg;

  // FIXED-POINT LIMITS
  wire signed [WIDE_W-1:0] floor_fixed = {{(WIDE_W - INTEG_W) {1'b0}}, floor_sum, {FRAC_W{1'b0}}};
  wire signed [WIDE_W-1:0] ceiling_fixed = {
    {(WIDE_W - INTEG_W) {1'b0}}, ceiling_sum, {FRAC_W{1'b0}}
  };
  wire signed [WIDE_W-1:0] margin_fixed = {
    {(WIDE_W - INTEG_W) {1'b0}}, cfg_loop_margin, {FRAC_W{1'b0}}
  };
  wire signed [WIDE_W-1:0] applied_margin_fixed = {
    {(WIDE_W - INTEG_W - 1) {1'b0}}, applied_margin, {FRAC_W{1'b0}}
  };

  function [INTEG_W-1:0] clamp_fixed;
    input [INTEG_W-1:0] value;  // low bits of the sum
    input below_floor;
    input above_ceiling;
    input [BUDGET_W-1:0] floor_value;
    input [BUDGET_W-1:0] ceiling_value;
    begin
      if (below_floor) clamp_fixed = {floor_value, {FRAC_W{1'b0}}};
      else if (above_ceiling) clamp_fixed = {ceiling_value, {FRAC_W{1'b0}}};
      else clamp_fixed = value;
    end
  endfunction

  // MULTIPLIER
  // The gain and the one-hot error select are registered one phase ahead, so
  // the multiplier starts from flops. While no run is under way they hold the
  // operands of the first phase of the next run.
  reg  [ GAIN_W-1:0] next_gain;
  reg  [  LOOPS-1:0] next_error_select;
  reg  [ GAIN_W-1:0] gain_reg;
  reg  [  LOOPS-1:0] error_select_reg;
  reg  [ PROD_W-1:0] product_reg;
  wire [PHASE_W-1:0] next_phase = run_active ? run_phase + 1'b1 : PH_KP_TEMP;

  always @(*) begin
    case (next_phase)
      PH_KP_TEMP: next_gain = cfg_kp[LOOP_TEMP*GAIN_W+:GAIN_W];
      PH_KP_SUSTAINED: next_gain = cfg_kp[LOOP_SUSTAINED*GAIN_W+:GAIN_W];
      PH_KP_BURST: next_gain = cfg_kp[LOOP_BURST*GAIN_W+:GAIN_W];
      PH_KI_TEMP: next_gain = cfg_ki[LOOP_TEMP*GAIN_W+:GAIN_W];
      PH_KI_SUSTAINED: next_gain = cfg_ki[LOOP_SUSTAINED*GAIN_W+:GAIN_W];
      PH_KI_BURST: next_gain = cfg_ki[LOOP_BURST*GAIN_W+:GAIN_W];
      default: next_gain = {GAIN_W{1'b0}};
    endcase
  end

  always @(*) begin
    next_error_select = {LOOPS{1'b0}};
    case (next_phase)
      PH_KP_SUSTAINED, PH_KI_SUSTAINED: next_error_select[LOOP_SUSTAINED] = 1'b1;
      PH_KP_BURST, PH_KI_BURST: next_error_select[LOOP_BURST] = 1'b1;
      default: next_error_select[LOOP_TEMP] = 1'b1;
    endcase
  end

  wire [ERROR_W-1:0] mult_error =
      ({ERROR_W{error_select_reg[LOOP_SUSTAINED]}} & error[LOOP_SUSTAINED*ERROR_W+:ERROR_W]) |
      ({ERROR_W{error_select_reg[LOOP_BURST]}} & error[LOOP_BURST*ERROR_W+:ERROR_W]) |
      ({ERROR_W{error_select_reg[LOOP_TEMP]}} & error[LOOP_TEMP*ERROR_W+:ERROR_W]);

  // The product of a 16-bit signed error and a 16-bit unsigned gain always
  // fits in 32 signed bits, so the top bit of the 33-bit result is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W:0] mult_result = $signed(mult_error) * $signed({1'b0, gain_reg});
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    gain_reg         <= next_gain;
    error_select_reg <= next_error_select;
    product_reg      <= mult_result[PROD_W-1:0];
  end

  wire signed [WIDE_W-1:0] product_wide = {
    {(WIDE_W - PROD_W) {product_reg[PROD_W-1]}}, product_reg
  };

  // OUTPUT STAGE
  // One loop per cycle, the cycle after its KP product.
  reg [LOOP_INDEX_W-1:0] out_loop;
  reg out_active;
  reg [INTEG_W-1:0] out_integ;

  always @(*) begin
    out_active = run_active;
    case (run_phase)
      PH_KP_SUSTAINED: begin
        out_loop  = LOOP_TEMP;
        out_integ = integ_bus[LOOP_TEMP*INTEG_W+:INTEG_W];
      end
      PH_KP_BURST: begin
        out_loop  = LOOP_SUSTAINED;
        out_integ = integ_bus[LOOP_SUSTAINED*INTEG_W+:INTEG_W];
      end
      PH_KI_TEMP: begin
        out_loop  = LOOP_BURST;
        out_integ = integ_bus[LOOP_BURST*INTEG_W+:INTEG_W];
      end
      default: begin
        out_loop   = LOOP_TEMP;
        out_integ  = integ_bus[LOOP_TEMP*INTEG_W+:INTEG_W];
        out_active = 1'b0;
      end
    endcase
  end

  wire signed [WIDE_W-1:0] out_integ_wide = {{(WIDE_W - INTEG_W) {1'b0}}, out_integ};
  // Only the whole budget units of the sum are used, and only when it lies
  // between the limits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INTEG_W-1:0] out_sum = out_integ + product_reg[INTEG_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] out_to_floor = out_integ_wide + product_wide - floor_fixed;
  wire signed [WIDE_W-1:0] out_to_ceiling = out_integ_wide + product_wide - ceiling_fixed;
  wire out_below = out_to_floor[WIDE_W-1];
  wire out_above = !out_to_ceiling[WIDE_W-1] && (|out_to_ceiling[WIDE_W-2:FRAC_W]);
  wire [BUDGET_W-1:0] out_value = out_below ? floor_sum :
                                  out_above ? ceiling_sum :
                                  out_sum[FRAC_W+:BUDGET_W];
  wire signed [WIDE_W-1:0] out_margin_less_p = margin_fixed - product_wide;

  // Tracking to the applied sum does not wait for the budget.
  wire signed [WIDE_W-1:0] out_applied_less_p = applied_margin_fixed - product_wide;

  // CHIP BUDGET
  // The lowest output of the enabled loops, or C when none is enabled.
  wire [LOOPS*BUDGET_W-1:0] candidate;
  wire [BUDGET_W-1:0] lowest_first = (candidate[BUDGET_W+:BUDGET_W] < candidate[0+:BUDGET_W]) ?
      candidate[BUDGET_W+:BUDGET_W] : candidate[0+:BUDGET_W];
  wire [BUDGET_W-1:0] lowest = (candidate[2*BUDGET_W+:BUDGET_W] < lowest_first) ?
      candidate[2*BUDGET_W+:BUDGET_W] : lowest_first;
  wire [BUDGET_W-1:0] budget_next = (|loop_en) ? lowest : ceiling_sum;
  wire [LOOPS-1:0] selected_below;

  generate
    for (loop = 0; loop < LOOPS; loop = loop + 1) begin : g_candidate
      assign candidate[loop*BUDGET_W+:BUDGET_W] =
          loop_en[loop] ? output_bus[loop*BUDGET_W+:BUDGET_W] : {BUDGET_W{1'b1}};
      assign selected_below[loop] = loop_en[loop] && below_bus[loop] &&
          (output_bus[loop*BUDGET_W+:BUDGET_W] == lowest);
    end
  endgenerate

  // TRACKING DECISION
  // A plus the margin below B also means A is below B, so the tracking value
  // follows A whenever the applied sum falls short, with or without the
  // first condition.
  wire applied_short = (applied_margin < {1'b0, budget_reg});

  wire signed [WIDE_W-1:0] budget_fixed = {{(WIDE_W - INTEG_W) {1'b0}}, budget_reg, {FRAC_W{1'b0}}};

  generate
    for (loop = 0; loop < LOOPS; loop = loop + 1) begin : g_loop
      reg [INTEG_W-1:0] integ_reg;
      reg [BUDGET_W-1:0] output_reg;
      reg below_reg;
      reg signed [WIDE_W-1:0] margin_less_p_reg;  // (LOOP_MARGIN << 8) - p
      reg signed [WIDE_W-1:0] applied_less_p_reg;  // ((A + LOOP_MARGIN) << 8) - p
      reg signed [WIDE_W-1:0] track_base_reg;  // ((X + LOOP_MARGIN) << 8) - p
      reg track_reg;
      wire [PROD_W-1:0] ki_product;

      // KI PRODUCT
      // The last KI product is still in the multiplier register at the update.
      if (ki_ready_phase(loop) == PH_UPDATE) begin : g_direct
        assign ki_product = product_reg;
      end else begin : g_held
        reg [PROD_W-1:0] ki_product_reg;

        always @(posedge clk) begin
          if (run_active && run_phase == ki_ready_phase(loop)) begin
            ki_product_reg <= product_reg;
          end
        end

        assign ki_product = ki_product_reg;
      end

      // INTEGRATOR UPDATE
      wire signed [WIDE_W-1:0] integ_wide = {{(WIDE_W - INTEG_W) {1'b0}}, integ_reg};
      wire signed [WIDE_W-1:0] ki_wide = {{(WIDE_W - PROD_W) {ki_product[PROD_W-1]}}, ki_product};
      wire [INTEG_W-1:0] integ_sum = integ_reg + ki_product[INTEG_W-1:0];
      wire signed [WIDE_W-1:0] integ_to_floor = integ_wide + ki_wide - floor_fixed;
      wire signed [WIDE_W-1:0] integ_from_ceiling = ceiling_fixed - integ_wide - ki_wide;
      wire [INTEG_W-1:0] integ_next = clamp_fixed(
          integ_sum, integ_to_floor[WIDE_W-1], integ_from_ceiling[WIDE_W-1], floor_sum, ceiling_sum
      );

      // TRACKING
      // The tracking value still integrates this run's error, so a loop held
      // at the operating point takes over once its error asks for less.
      wire signed [WIDE_W-1:0] budget_less_p = budget_fixed + margin_less_p_reg;
      wire signed [WIDE_W:0] track_sum = {track_base_reg[WIDE_W-1], track_base_reg} +
          {ki_wide[WIDE_W-1], ki_wide};
      wire signed [WIDE_W:0] track_to_floor = track_sum - {floor_fixed[WIDE_W-1], floor_fixed};
      wire signed [WIDE_W:0] track_from_ceiling = {ceiling_fixed[WIDE_W-1], ceiling_fixed} -
          track_sum;
      wire [INTEG_W-1:0] track_next = clamp_fixed(
          track_sum[INTEG_W-1:0],
          track_to_floor[WIDE_W],
          track_from_ceiling[WIDE_W],
          floor_sum,
          ceiling_sum
      );

      // DATA CAPTURE
      always @(posedge clk) begin
        if (run_active && out_active && out_loop == loop) begin
          margin_less_p_reg  <= out_margin_less_p;
          applied_less_p_reg <= out_applied_less_p;
        end
        if (run_active && run_phase == PH_TRACK) begin
          track_reg <= (output_reg > budget_reg) || applied_short;
          track_base_reg <= applied_short ? applied_less_p_reg : budget_less_p;
        end
      end

      // LOOP STATE
      always @(posedge clk) begin
        if (!rst_n) begin
          integ_reg  <= {INTEG_W{1'b0}};
          output_reg <= {BUDGET_W{1'b0}};
          below_reg  <= 1'b0;
        end else if (run_active) begin
          if (out_active && out_loop == loop && loop_ran[loop]) begin
            output_reg <= out_value;
            below_reg  <= out_below;
          end

          if (run_phase == PH_UPDATE) begin
            if (!loop_en[loop]) begin
              integ_reg  <= ceiling_fixed[INTEG_W-1:0];
              output_reg <= ceiling_sum;
              below_reg  <= 1'b0;
            end else if (loop_ran[loop]) begin
              integ_reg <= track_reg ? track_next : integ_next;
            end
          end
        end
      end

      assign integ_bus[loop*INTEG_W+:INTEG_W] = integ_reg;
      assign output_bus[loop*BUDGET_W+:BUDGET_W] = output_reg;
      assign below_bus[loop] = below_reg;
    end
  endgenerate

  // BUDGET OUTPUT
  always @(posedge clk) begin
    if (!rst_n) begin
      budget_reg       <= {BUDGET_W{1'b0}};
      budget_valid_reg <= 1'b0;
      floor_event_reg  <= 1'b0;
    end else begin
      budget_valid_reg <= run_active && run_phase == PH_BUDGET;
      floor_event_reg  <= run_active && run_phase == PH_BUDGET && (|selected_below);
      if (run_active && run_phase == PH_BUDGET) begin
        budget_reg <= budget_next;
      end
    end
  end

  assign chip_budget = budget_reg;
  assign budget_valid = budget_valid_reg;
  assign evt_power_floor = floor_event_reg;

endmodule
