// Headroom limit of the burst loop from the enabled ratios, the window power and a radix-2 divider.
module kpu_loop_headroom #(
    parameter integer NUM_CORES = 128
) (
    clk,
    rst_n,
    tick,
    m_clk_ratio,
    core_clk_en,
    start,
    pwr_short,
    pwr_dynamic,
    pwr_leak,
    pl_burst,
    short_shift,
    floor_sum,
    ceiling_sum,
    window_energy,
    window_count,
    headroom
);

  `include "kpu_defs.vh"

  localparam integer BUDGET_W = 16;
  localparam integer ENERGY_W = 25;  // E of a 1023-cycle window of 128 cores at ratio 255
  localparam integer COUNT_W = TICK_W;
  localparam integer SHIFT_W = 4;
  localparam integer DIFF_W = POWER_W + 1;
  localparam integer SHIFTED_W = DIFF_W + 15;
  localparam integer ALLOW_W = 25;
  localparam integer ALLOW_SUM_W = ALLOW_W + 2;
  localparam integer PART_W = 13;  // low part of every product operand
  localparam integer DIVIDEND_W = ENERGY_W + ALLOW_W;
  localparam integer DIVISOR_W = POWER_W + COUNT_W;
  localparam integer QUOTIENT_W = 15;  // C is below 2^15
  localparam integer TOP_W = DIVIDEND_W - QUOTIENT_W;
  localparam integer PHASE_W = 5;

  localparam [ALLOW_W-1:0] ALLOW_MAX = {ALLOW_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // PHASES
  // Counted from the cycle after the start. Each phase names the result
  // registered at its end.
  localparam [PHASE_W-1:0] PH_IDLE = 5'd0;
  localparam [PHASE_W-1:0] PH_SHIFT = 5'd1;  // shifted difference, partial products of Pd * N
  localparam [PHASE_W-1:0] PH_ALLOWANCE = 5'd2;  // Q, Pd * N
  localparam [PHASE_W-1:0] PH_NET = 5'd3;  // max(0, Q - Lk)
  localparam [PHASE_W-1:0] PH_PARTIAL = 5'd5;  // partial products of E * (Q - Lk)
  localparam [PHASE_W-1:0] PH_MIDDLE = 5'd6;  // middle partial products added
  localparam [PHASE_W-1:0] PH_LOWER = 5'd7;  // product up to bit 38, and its carry
  localparam [PHASE_W-1:0] PH_PRODUCT = 5'd8;  // E * (Q - Lk)
  localparam [PHASE_W-1:0] PH_CHECK = 5'd9;  // quotient saturation
  localparam [PHASE_W-1:0] PH_DIVIDE_FIRST = 5'd10;
  localparam [PHASE_W-1:0] PH_DIVIDE_LAST = 5'd24;  // fifteen quotient bits
  localparam [PHASE_W-1:0] PH_CLAMP = 5'd25;

  // pipeline stages of kpu_loop_sum, eight inputs per stage
  function integer sum_stages;
    input integer count;
    integer left;
    begin
      sum_stages = 0;
      left = count;
      while (left > 1 || sum_stages == 0) begin
        left = (left + 7) / 8;
        sum_stages = sum_stages + 1;
      end
    end
  endfunction

  localparam integer SUM_STAGES = sum_stages(NUM_CORES);

  input wire clk;
  input wire rst_n;
  input wire tick;

  // applied ratios and clock enables
  input wire [NUM_CORES*RATIO_W-1:0] m_clk_ratio;
  input wire [NUM_CORES-1:0] core_clk_en;

  // power estimate of the window, taken at the start
  input wire start;
  input wire [POWER_W-1:0] pwr_short;
  input wire [POWER_W-1:0] pwr_dynamic;
  input wire [POWER_W-1:0] pwr_leak;

  // settings of the run
  input wire [POWER_W-1:0] pl_burst;
  input wire [SHIFT_W-1:0] short_shift;
  input wire [BUDGET_W-1:0] floor_sum;
  input wire [BUDGET_W-1:0] ceiling_sum;

  output wire [ENERGY_W-1:0] window_energy;  // E and N taken at the start
  output wire [COUNT_W-1:0] window_count;
  output wire [BUDGET_W-1:0] headroom;

  genvar core;

  // ENABLED RATIO SUM
  wire [NUM_CORES*RATIO_W-1:0] enabled_ratio;
  wire [BUDGET_W-1:0] cycle_sum;

  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      assign enabled_ratio[core*RATIO_W+:RATIO_W] =
          {RATIO_W{core_clk_en[core]}} & m_clk_ratio[core*RATIO_W+:RATIO_W];
    end
  endgenerate

  kpu_loop_sum #(
      .NUM_INPUTS(NUM_CORES),
      .INPUT_W   (RATIO_W),
      .SUM_W     (BUDGET_W)
  ) u_enabled_sum (
      .clk   (clk),
      .values(enabled_ratio),
      .sum   (cycle_sum)
  );

  // WINDOW BOUNDARY
  // The tick travels beside its cycle's sum, so the tick cycle closes the
  // window as in the power estimate. Stages fill after reset before they
  // count.
  reg  [SUM_STAGES-1:0] stage_valid_reg;
  reg  [SUM_STAGES-1:0] stage_last_reg;
  wire [  SUM_STAGES:0] valid_chain = {stage_valid_reg, 1'b1};
  wire [  SUM_STAGES:0] last_chain = {stage_last_reg, tick};

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {SUM_STAGES{1'b0}};
      stage_last_reg  <= {SUM_STAGES{1'b0}};
    end else begin
      stage_valid_reg <= valid_chain[SUM_STAGES-1:0];
      stage_last_reg  <= last_chain[SUM_STAGES-1:0];
    end
  end

  wire cycle_valid = valid_chain[SUM_STAGES];
  wire cycle_last = last_chain[SUM_STAGES];

  // WINDOW SUMS
  // The timebase closes a window within 1023 cycles, so E needs no
  // saturation. The cycle count saturates all the same.
  reg [ENERGY_W-1:0] energy_acc_reg;
  reg [COUNT_W-1:0] count_acc_reg;
  reg [ENERGY_W-1:0] window_energy_reg;
  reg [COUNT_W-1:0] window_count_reg;

  wire [ENERGY_W-1:0] energy_total = energy_acc_reg + {{(ENERGY_W - BUDGET_W) {1'b0}}, cycle_sum};
  wire [COUNT_W-1:0] count_total = (count_acc_reg == COUNT_MAX) ? COUNT_MAX : count_acc_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      energy_acc_reg <= {ENERGY_W{1'b0}};
      count_acc_reg  <= {COUNT_W{1'b0}};
    end else if (cycle_valid) begin
      energy_acc_reg <= cycle_last ? {ENERGY_W{1'b0}} : energy_total;
      count_acc_reg  <= cycle_last ? {COUNT_W{1'b0}} : count_total;
    end
  end

  always @(posedge clk) begin
    if (cycle_valid && cycle_last) begin
      window_energy_reg <= energy_total;
      window_count_reg  <= count_total;
    end
  end

  // SEQUENCE
  reg [PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PH_IDLE;
    end else if (start) begin
      phase_reg <= PH_SHIFT;
    end else if (phase_reg == PH_CLAMP) begin
      phase_reg <= PH_IDLE;
    end else if (phase_reg != PH_IDLE) begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  // CAPTURE
  reg [POWER_W-1:0] short_reg;
  reg signed [DIFF_W-1:0] difference_reg;  // PL_BURST - S
  reg [SHIFT_W-1:0] shift_reg;
  reg [POWER_W-1:0] dynamic_reg;
  reg [POWER_W-1:0] leak_reg;
  reg [ENERGY_W-1:0] energy_reg;
  reg [COUNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (start) begin
      short_reg      <= pwr_short;
      difference_reg <= {1'b0, pl_burst} - {1'b0, pwr_short};
      shift_reg      <= short_shift;
      dynamic_reg    <= pwr_dynamic;
      leak_reg       <= pwr_leak;
      energy_reg     <= window_energy_reg;
      count_reg      <= window_count_reg;
    end
  end

  // ALLOWANCE
  // The shifted difference is compared with the range of Q in its own
  // stage, so the add that follows needs only 27 bits.
  wire signed [SHIFTED_W-1:0] difference_wide = {
    {(SHIFTED_W - DIFF_W) {difference_reg[DIFF_W-1]}}, difference_reg
  };
  wire signed [SHIFTED_W-1:0] shifted = difference_wide <<< shift_reg;

  reg [ALLOW_W:0] shifted_reg;  // shifted difference within the range of Q
  reg shifted_high_reg;  // 2^25 or more
  reg shifted_low_reg;  // below -2^25

  always @(posedge clk) begin
    if (phase_reg == PH_SHIFT) begin
      shifted_reg      <= shifted[ALLOW_W:0];
      shifted_high_reg <= !shifted[SHIFTED_W-1] && (|shifted[SHIFTED_W-2:ALLOW_W]);
      shifted_low_reg  <= shifted[SHIFTED_W-1] && !(&shifted[SHIFTED_W-2:ALLOW_W]);
    end
  end

  wire signed [ALLOW_SUM_W-1:0] allowance_sum = {shifted_reg[ALLOW_W], shifted_reg} +
      {{(ALLOW_SUM_W - POWER_W) {1'b0}}, short_reg};
  wire allowance_negative = allowance_sum[ALLOW_SUM_W-1];
  wire allowance_over = allowance_sum[ALLOW_SUM_W-2];

  reg [ALLOW_W-1:0] allowance_reg;

  always @(posedge clk) begin
    if (phase_reg == PH_ALLOWANCE) begin
      if (shifted_high_reg) begin
        allowance_reg <= ALLOW_MAX;
      end else if (shifted_low_reg || allowance_negative) begin
        allowance_reg <= {ALLOW_W{1'b0}};
      end else if (allowance_over) begin
        allowance_reg <= ALLOW_MAX;
      end else begin
        allowance_reg <= allowance_sum[ALLOW_W-1:0];
      end
    end
  end

  // NET ALLOWANCE
  wire [ALLOW_W:0] net_difference = {1'b0, allowance_reg} -
      {{(ALLOW_W + 1 - POWER_W) {1'b0}}, leak_reg};

  reg [ALLOW_W-1:0] net_reg;

  always @(posedge clk) begin
    if (phase_reg == PH_NET) begin
      net_reg <= net_difference[ALLOW_W] ? {ALLOW_W{1'b0}} : net_difference[ALLOW_W-1:0];
    end
  end

  // DIVISOR
  // Pd is taken in bytes, and the three products are added in two stages.
  localparam integer BYTE_W = 8;
  localparam integer BYTE_PRODUCT_W = BYTE_W + COUNT_W;
  localparam integer DIVISOR_LOW_W = 2 * BYTE_W + COUNT_W + 1;  // bytes 0 and 1 times N

  wire [BYTE_PRODUCT_W-1:0] divisor_byte0 = dynamic_reg[0+:BYTE_W] * count_reg;
  wire [BYTE_PRODUCT_W-1:0] divisor_byte1 = dynamic_reg[BYTE_W+:BYTE_W] * count_reg;
  wire [BYTE_PRODUCT_W-1:0] divisor_byte2 = dynamic_reg[2*BYTE_W+:BYTE_W] * count_reg;

  reg [BYTE_PRODUCT_W-1:0] divisor_byte0_reg;
  reg [BYTE_PRODUCT_W-1:0] divisor_byte1_reg;
  reg [BYTE_PRODUCT_W-1:0] divisor_byte2_reg;
  reg [DIVISOR_LOW_W-1:0] divisor_low_reg;
  reg [BYTE_PRODUCT_W-1:0] divisor_top_reg;  // byte 2 times N, held
  reg [DIVISOR_W-1:0] divisor_reg;  // Pd * N

  always @(posedge clk) begin
    if (phase_reg == PH_SHIFT) begin
      divisor_byte0_reg <= divisor_byte0;
      divisor_byte1_reg <= divisor_byte1;
      divisor_byte2_reg <= divisor_byte2;
    end
    if (phase_reg == PH_ALLOWANCE) begin
      divisor_low_reg <= {
        {1'b0, divisor_byte1_reg} + {{(BYTE_W + 1) {1'b0}}, divisor_byte0_reg[BYTE_W+:COUNT_W]},
        divisor_byte0_reg[BYTE_W-1:0]
      };
      divisor_top_reg <= divisor_byte2_reg;
    end
    if (phase_reg == PH_NET) begin
      divisor_reg <= {
        divisor_top_reg + {{(BYTE_PRODUCT_W - (DIVISOR_LOW_W - 2 * BYTE_W)) {1'b0}},
                           divisor_low_reg[DIVISOR_LOW_W-1:2*BYTE_W]},
        divisor_low_reg[2*BYTE_W-1:0]
      };
    end
  end

  // DIVIDEND
  // E and the net allowance are split at bit 13. The outer products sit
  // side by side, and the middle sum is added to them in two stages with a
  // carry between, so no add is wider than 27 bits.
  localparam integer ENERGY_HIGH_W = ENERGY_W - PART_W;
  localparam integer NET_HIGH_W = ALLOW_W - PART_W;
  localparam integer LOW_LOW_W = 2 * PART_W;
  localparam integer LOW_HIGH_W = PART_W + NET_HIGH_W;
  localparam integer HIGH_LOW_W = ENERGY_HIGH_W + PART_W;
  localparam integer HIGH_HIGH_W = ENERGY_HIGH_W + NET_HIGH_W;
  localparam integer MIDDLE_W = LOW_HIGH_W + 1;
  localparam integer OUTER_W = HIGH_HIGH_W + LOW_LOW_W;
  localparam integer LOWER_W = PART_W + MIDDLE_W;  // bits that the middle sum reaches
  localparam integer UPPER_W = DIVIDEND_W - LOWER_W;

  // Each operand is kept twice, so that every bit drives the rows of one
  // multiplier only. Synthesis times fan-out before any buffering, and with
  // one copy the 13 by 13 product missed the cycle. The copies follow their
  // originals a cycle later, which the phase after PH_NET allows for.
  reg [ENERGY_W-1:0] energy_copy_reg;
  reg [ ALLOW_W-1:0] net_copy_reg;

  always @(posedge clk) begin
    energy_copy_reg <= energy_reg;
    net_copy_reg    <= net_reg;
  end

  // The 13 by 13 product is split once more, in halves of the net
  // allowance's low part, and the halves are added with the middle sum.
  localparam integer HALF_LOW_W = 7;
  localparam integer HALF_HIGH_W = PART_W - HALF_LOW_W;
  localparam integer LOW_HALF_W = PART_W + HALF_LOW_W;
  localparam integer HIGH_HALF_W = PART_W + HALF_HIGH_W;

  wire [LOW_HALF_W-1:0] low_low_half0 = energy_reg[PART_W-1:0] * net_reg[HALF_LOW_W-1:0];
  wire [HIGH_HALF_W-1:0] low_low_half1 = energy_reg[PART_W-1:0] * net_reg[PART_W-1:HALF_LOW_W];
  wire [LOW_HIGH_W-1:0] low_high = energy_copy_reg[PART_W-1:0] * net_reg[ALLOW_W-1:PART_W];
  wire [HIGH_LOW_W-1:0] high_low = energy_reg[ENERGY_W-1:PART_W] * net_copy_reg[PART_W-1:0];
  wire [HIGH_HIGH_W-1:0] high_high = energy_copy_reg[ENERGY_W-1:PART_W] *
      net_copy_reg[ALLOW_W-1:PART_W];

  reg [LOW_HALF_W-1:0] low_low_half0_reg;
  reg [HIGH_HALF_W-1:0] low_low_half1_reg;
  reg [LOW_HIGH_W-1:0] low_high_reg;
  reg [HIGH_LOW_W-1:0] high_low_reg;
  reg [HIGH_HIGH_W-1:0] high_high_reg;
  reg [MIDDLE_W-1:0] middle_reg;
  reg [OUTER_W-1:0] outer_reg;  // outer products side by side
  reg [LOWER_W-1:0] lower_reg;  // product up to bit 38
  reg lower_carry_reg;
  reg [UPPER_W-1:0] upper_reg;  // outer products above bit 38
  reg [DIVIDEND_W-1:0] dividend_reg;  // E * (Q - Lk)

  wire [LOW_LOW_W-HALF_LOW_W-1:0] low_low_upper = low_low_half1_reg +
      {{(LOW_LOW_W - LOW_HALF_W) {1'b0}}, low_low_half0_reg[LOW_HALF_W-1:HALF_LOW_W]};
  wire [MIDDLE_W:0] lower_sum = {1'b0, outer_reg[LOWER_W-1:PART_W]} + {1'b0, middle_reg};

  always @(posedge clk) begin
    if (phase_reg == PH_PARTIAL) begin
      low_low_half0_reg <= low_low_half0;
      low_low_half1_reg <= low_low_half1;
      low_high_reg <= low_high;
      high_low_reg <= high_low;
      high_high_reg <= high_high;
    end
    if (phase_reg == PH_MIDDLE) begin
      middle_reg <= {1'b0, low_high_reg} + {1'b0, high_low_reg};
      outer_reg  <= {high_high_reg, low_low_upper, low_low_half0_reg[HALF_LOW_W-1:0]};
    end
    if (phase_reg == PH_LOWER) begin
      lower_reg       <= {lower_sum[MIDDLE_W-1:0], outer_reg[PART_W-1:0]};
      lower_carry_reg <= lower_sum[MIDDLE_W];
      upper_reg       <= outer_reg[OUTER_W-1:LOWER_W];
    end
    if (phase_reg == PH_PRODUCT) begin
      dividend_reg <= {upper_reg + {{(UPPER_W - 1) {1'b0}}, lower_carry_reg}, lower_reg};
    end
  end

  // SATURATION CHECK
  // A quotient of 2^15 or more is above any C. Below it, the top of the
  // dividend is less than the divisor and starts the remainder.
  wire [TOP_W-1:0] dividend_top = dividend_reg[DIVIDEND_W-1:QUOTIENT_W];

  reg saturated_reg;
  reg empty_reg;  // Pd or E is 0
  reg [DIVISOR_W-1:0] remainder_reg;
  reg [QUOTIENT_W-1:0] quotient_reg;  // dividend bits still to enter, then quotient bits

  // DIVIDER
  // Restoring, one quotient bit per cycle. The 35-bit trial subtract is
  // split at bit 17, and its upper half is formed for both borrows from the
  // lower half, because one 35-bit chain and the remainder select do not fit
  // a cycle at the slow corner.
  localparam integer TRIAL_LOW_W = 17;
  localparam integer TRIAL_HIGH_W = DIVISOR_W + 1 - TRIAL_LOW_W;

  wire [DIVISOR_W:0] trial = {remainder_reg, quotient_reg[QUOTIENT_W-1]};
  wire [TRIAL_HIGH_W-1:0] trial_high = trial[DIVISOR_W:TRIAL_LOW_W];
  wire [TRIAL_HIGH_W-1:0] divisor_high_part = {1'b0, divisor_reg[DIVISOR_W-1:TRIAL_LOW_W]};
  wire [TRIAL_LOW_W:0] trial_low_difference = {1'b0, trial[TRIAL_LOW_W-1:0]} -
      {1'b0, divisor_reg[TRIAL_LOW_W-1:0]};
  wire [TRIAL_HIGH_W:0] trial_high_difference = {1'b0, trial_high} - {1'b0, divisor_high_part};
  wire [TRIAL_HIGH_W:0] trial_high_borrowed = {1'b0, trial_high} + {1'b1, ~divisor_high_part};
  wire low_borrow = trial_low_difference[TRIAL_LOW_W];
  wire [TRIAL_HIGH_W:0] trial_high_result = low_borrow ? trial_high_borrowed :
      trial_high_difference;
  wire trial_fits = !trial_high_result[TRIAL_HIGH_W];
  wire [DIVISOR_W-1:0] trial_difference = {
    trial_high_result[TRIAL_HIGH_W-2:0], trial_low_difference[TRIAL_LOW_W-1:0]
  };
  wire dividing = (phase_reg >= PH_DIVIDE_FIRST) && (phase_reg <= PH_DIVIDE_LAST);

  always @(posedge clk) begin
    if (phase_reg == PH_CHECK) begin
      saturated_reg <= dividend_top >= {{(TOP_W - DIVISOR_W) {1'b0}}, divisor_reg};
      empty_reg     <= (dynamic_reg == {POWER_W{1'b0}}) || (energy_reg == {ENERGY_W{1'b0}});
      remainder_reg <= dividend_top[DIVISOR_W-1:0];
      quotient_reg  <= dividend_reg[QUOTIENT_W-1:0];
    end else if (dividing) begin
      remainder_reg <= trial_fits ? trial_difference : trial[DIVISOR_W-1:0];
      quotient_reg  <= {quotient_reg[QUOTIENT_W-2:0], trial_fits};
    end
  end

  // CLAMP
  // H = min(C, max(F, Hq)), and C when Pd or E is 0. The limit reads all
  // ones until the first computation after reset, so it does not cut.
  wire [BUDGET_W-1:0] quotient = {{(BUDGET_W - QUOTIENT_W) {1'b0}}, quotient_reg};
  wire headroom_at_ceiling = empty_reg || saturated_reg || (quotient > ceiling_sum);

  reg [BUDGET_W-1:0] headroom_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      headroom_reg <= {BUDGET_W{1'b1}};
    end else if (phase_reg == PH_CLAMP) begin
      headroom_reg <= headroom_at_ceiling ? ceiling_sum :
                      (quotient < floor_sum) ? floor_sum : quotient;
    end
  end

  assign headroom = headroom_reg;
  assign window_energy = energy_reg;
  assign window_count = count_reg;

endmodule
