// Burst error in budget units from the short average's power per unit of enabled ratio.
module kpu_loop_scale #(
    parameter integer NUM_CORES = 128
) (
    clk,
    rst_n,
    unheld_count,
    start,
    pwr_short,
    pwr_leak,
    predict,
    pl_burst,
    energy,
    count,
    burst_error,
    burst_held
);

  `include "kpu_defs.vh"

  localparam integer ERROR_W = 16;
  localparam integer ENERGY_W = 25;
  localparam integer COUNT_W = TICK_W;
  localparam integer PREDICT_W = POWER_W + 1;
  localparam integer DIFF_W = POWER_W + 3;
  localparam integer MAGNITUDE_W = 16;  // |ep| is at most 2^15
  localparam integer PART_W = 13;  // low part of E
  localparam integer BYTE_W = 8;
  localparam integer PRODUCT_W = ENERGY_W + MAGNITUDE_W - 1;  // E * |ep| is below 2^40
  localparam integer DIVISOR_W = POWER_W + COUNT_W;
  localparam integer QUOTIENT_W = 16;  // twice the quotient, for the rounding
  localparam integer LOW_BITS_W = QUOTIENT_W - 1;  // product bits that enter the divider
  localparam integer TOP_W = PRODUCT_W - LOW_BITS_W;
  localparam integer PHASE_W = 5;

  localparam [MAGNITUDE_W-1:0] POSITIVE_MAX = 16'd32767;
  localparam [MAGNITUDE_W-1:0] NEGATIVE_MAX = 16'd32768;
  localparam [ERROR_W-1:0] ERROR_MAX = 16'd32767;

  // scaling of a positive eb by U / N
  localparam integer CORE_SHIFT = $clog2(NUM_CORES);
  localparam integer UNHELD_W = CORE_SHIFT + 1;
  localparam integer SCALED_W = MAGNITUDE_W - 1 + CORE_SHIFT;
  localparam integer HALF_CORES = NUM_CORES / 2;
  localparam [SCALED_W-1:0] CORES_HALF = HALF_CORES[SCALED_W-1:0];

  // PHASES
  // Counted from the cycle after the start, each named by the result
  // registered at its end.
  localparam [PHASE_W-1:0] PH_IDLE = 5'd0;
  localparam [PHASE_W-1:0] PH_MAGNITUDE = 5'd1;  // sign and saturated |ep|
  localparam [PHASE_W-1:0] PH_PARTIAL = 5'd2;  // four partial products
  localparam [PHASE_W-1:0] PH_PAIRS = 5'd3;  // partial products added in pairs
  localparam [PHASE_W-1:0] PH_PRODUCT = 5'd4;  // E * |ep|
  localparam [PHASE_W-1:0] PH_CHECK = 5'd5;  // quotient saturation
  localparam [PHASE_W-1:0] PH_DIVIDE_FIRST = 5'd6;
  localparam [PHASE_W-1:0] PH_DIVIDE_LAST = 5'd21;  // sixteen quotient bits
  localparam [PHASE_W-1:0] PH_ROUND = 5'd22;  // quotient plus one
  localparam [PHASE_W-1:0] PH_SIGN = 5'd23;  // eb

  input wire clk;
  input wire rst_n;
  input wire [UNHELD_W-1:0] unheld_count;  // U of the run, held through it
  input wire start;

  // averages taken at the start, window and prediction from the cycle after
  input wire [POWER_W-1:0] pwr_short;
  input wire [POWER_W-1:0] pwr_leak;
  input wire [PREDICT_W-1:0] predict;  // Sp
  input wire [POWER_W-1:0] pl_burst;
  input wire [ENERGY_W-1:0] energy;  // E
  input wire [COUNT_W-1:0] count;  // N

  output wire [ERROR_W-1:0] burst_error;  // e', a positive eb scaled by U / N
  output wire burst_held;  // eb above 0 with U below N

  // SEQUENCE
  reg [PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PH_IDLE;
    end else if (start) begin
      phase_reg <= PH_MAGNITUDE;
    end else if (phase_reg == PH_SIGN) begin
      phase_reg <= PH_IDLE;
    end else if (phase_reg != PH_IDLE) begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  // CAPTURE
  reg [POWER_W-1:0] short_reg;
  reg [POWER_W-1:0] leak_reg;

  always @(posedge clk) begin
    if (start) begin
      short_reg <= pwr_short;
      leak_reg  <= pwr_leak;
    end
  end

  // SIGN AND MAGNITUDE
  // Both differences are formed side by side, so no negate follows the
  // subtract.
  wire signed [DIFF_W-1:0] above = {3'b000, pl_burst} - {2'b00, predict};
  wire signed [DIFF_W-1:0] below = {2'b00, predict} - {3'b000, pl_burst};
  wire negative = above[DIFF_W-1];
  wire above_high = |above[DIFF_W-2:MAGNITUDE_W-1];
  wire below_high = (|below[DIFF_W-2:MAGNITUDE_W]) ||
      (below[MAGNITUDE_W-1] && (|below[MAGNITUDE_W-2:0]));

  // D is the short average less the window's leakage, 0 when it is not
  // above it.
  wire [POWER_W:0] dynamic_difference = {1'b0, short_reg} - {1'b0, leak_reg};

  reg negative_reg;
  reg [MAGNITUDE_W-1:0] magnitude_reg;
  reg [ENERGY_W-1:0] energy_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [POWER_W-1:0] dynamic_reg;  // D
  reg energy_zero_reg;

  always @(posedge clk) begin
    if (phase_reg == PH_MAGNITUDE) begin
      negative_reg    <= negative;
      magnitude_reg   <= negative ? (below_high ? NEGATIVE_MAX : below[MAGNITUDE_W-1:0]) :
                                    (above_high ? POSITIVE_MAX : above[MAGNITUDE_W-1:0]);
      energy_reg      <= energy;
      count_reg       <= count;
      dynamic_reg     <= dynamic_difference[POWER_W] ? {POWER_W{1'b0}} :
                                                       dynamic_difference[POWER_W-1:0];
      energy_zero_reg <= (energy == {ENERGY_W{1'b0}});
    end
  end

  // DIVISOR
  // D * N from bytes of D, added in two stages as in the headroom limit.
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
  reg [DIVISOR_W-1:0] divisor_reg;  // D * N
  reg empty_reg;  // D or E is 0

  always @(posedge clk) begin
    if (phase_reg == PH_PARTIAL) begin
      divisor_byte0_reg <= divisor_byte0;
      divisor_byte1_reg <= divisor_byte1;
      divisor_byte2_reg <= divisor_byte2;
      empty_reg <= energy_zero_reg || (dynamic_reg == {POWER_W{1'b0}});
    end
    if (phase_reg == PH_PAIRS) begin
      divisor_low_reg <= {
        {1'b0, divisor_byte1_reg} + {{(BYTE_W + 1) {1'b0}}, divisor_byte0_reg[BYTE_W+:COUNT_W]},
        divisor_byte0_reg[BYTE_W-1:0]
      };
      divisor_top_reg <= divisor_byte2_reg;
    end
    if (phase_reg == PH_PRODUCT) begin
      divisor_reg <= {
        divisor_top_reg + {{(BYTE_PRODUCT_W - (DIVISOR_LOW_W - 2 * BYTE_W)) {1'b0}},
                           divisor_low_reg[DIVISOR_LOW_W-1:2*BYTE_W]},
        divisor_low_reg[2*BYTE_W-1:0]
      };
    end
  end

  // PRODUCT
  // E is split at bit 13 and |ep| into bytes, so no partial product is
  // wider than 13 by 8.
  localparam integer ENERGY_HIGH_W = ENERGY_W - PART_W;
  localparam integer LOW_PART_W = PART_W + BYTE_W;
  localparam integer HIGH_PART_W = ENERGY_HIGH_W + BYTE_W;
  localparam integer LOW_PAIR_W = PART_W + MAGNITUDE_W;
  localparam integer HIGH_PAIR_W = ENERGY_HIGH_W + MAGNITUDE_W;
  localparam integer UPPER_W = PRODUCT_W - PART_W;

  wire [LOW_PART_W-1:0] low_low = energy_reg[PART_W-1:0] * magnitude_reg[BYTE_W-1:0];
  wire [LOW_PART_W-1:0] low_high = energy_reg[PART_W-1:0] * magnitude_reg[MAGNITUDE_W-1:BYTE_W];
  wire [HIGH_PART_W-1:0] high_low = energy_reg[ENERGY_W-1:PART_W] * magnitude_reg[BYTE_W-1:0];
  wire [HIGH_PART_W-1:0] high_high = energy_reg[ENERGY_W-1:PART_W] *
      magnitude_reg[MAGNITUDE_W-1:BYTE_W];

  reg [LOW_PART_W-1:0] low_low_reg;
  reg [LOW_PART_W-1:0] low_high_reg;
  reg [HIGH_PART_W-1:0] high_low_reg;
  reg [HIGH_PART_W-1:0] high_high_reg;
  reg [LOW_PAIR_W-1:0] low_pair_reg;  // E[12:0] * |ep|
  reg [HIGH_PAIR_W-1:0] high_pair_reg;  // E[24:13] * |ep|
  reg [PRODUCT_W-1:0] product_reg;

  // The sums hold products below 2^29, 2^28 and 2^40, so their top bits are
  // always 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_PAIR_W:0] low_pair = {{(LOW_PAIR_W + 1 - LOW_PART_W) {1'b0}}, low_low_reg} +
      {1'b0, low_high_reg, {BYTE_W{1'b0}}};
  wire [HIGH_PAIR_W:0] high_pair = {{(HIGH_PAIR_W + 1 - HIGH_PART_W) {1'b0}}, high_low_reg} +
      {1'b0, high_high_reg, {BYTE_W{1'b0}}};
  wire [UPPER_W:0] upper = {{(UPPER_W + 1 - HIGH_PAIR_W) {1'b0}}, high_pair_reg} +
      {{(UPPER_W + 1 - (LOW_PAIR_W - PART_W)) {1'b0}}, low_pair_reg[LOW_PAIR_W-1:PART_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (phase_reg == PH_PARTIAL) begin
      low_low_reg   <= low_low;
      low_high_reg  <= low_high;
      high_low_reg  <= high_low;
      high_high_reg <= high_high;
    end
    if (phase_reg == PH_PAIRS) begin
      low_pair_reg  <= low_pair[LOW_PAIR_W-1:0];
      high_pair_reg <= high_pair[HIGH_PAIR_W-1:0];
    end
    if (phase_reg == PH_PRODUCT) begin
      product_reg <= {upper[UPPER_W-1:0], low_pair_reg[PART_W-1:0]};
    end
  end

  // SATURATION CHECK
  // The divider forms twice the quotient. A result of 2^16 or more
  // saturates, and below it the top of the product starts the remainder.
  wire [TOP_W-1:0] product_top = product_reg[PRODUCT_W-1:LOW_BITS_W];

  reg saturated_reg;
  reg [DIVISOR_W-1:0] remainder_reg;
  reg [QUOTIENT_W-1:0] quotient_reg;  // dividend bits still to enter, then quotient bits

  // DIVIDER
  // Restoring, one bit per cycle, with the trial subtract split at bit 17
  // and its upper half formed for both borrows, as in the headroom limit.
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
      saturated_reg <= {{(DIVISOR_W - TOP_W) {1'b0}}, product_top} >= divisor_reg;
      remainder_reg <= {{(DIVISOR_W - TOP_W) {1'b0}}, product_top};
      quotient_reg  <= {product_reg[LOW_BITS_W-1:0], 1'b0};
    end else if (dividing) begin
      remainder_reg <= trial_fits ? trial_difference : trial[DIVISOR_W-1:0];
      quotient_reg  <= {quotient_reg[QUOTIENT_W-2:0], trial_fits};
    end
  end

  // ROUNDING
  // Half of twice the quotient plus one is the quotient rounded to the
  // nearest unit.
  reg [QUOTIENT_W:0] rounded_reg;

  always @(posedge clk) begin
    if (phase_reg == PH_ROUND) begin
      rounded_reg <= {1'b0, quotient_reg} + 1'b1;
    end
  end

  // HELD SHARE
  // A positive eb is scaled by U / N. Its rounded magnitude is the halved
  // quotient plus the quotient's low bit, so the product is taken from the
  // halved quotient beside the rounding, in two partial products of its low
  // byte and upper seven bits, and the low bit joins the half unit of the
  // rounding as a third addend. U is at most N, so below N it fits in the
  // low bits, and U of N passes the magnitude through unscaled. The
  // saturated magnitude has its own scaled value. U is copied here, because
  // synthesis times fan-out before it buffers.
  localparam integer HALF_LOW_W = 8;
  localparam integer HALF_HIGH_W = QUOTIENT_W - 1 - HALF_LOW_W;

  reg [CORE_SHIFT-1:0] unheld_part_reg;
  reg unheld_full_reg;
  reg [HALF_LOW_W+CORE_SHIFT-1:0] half_low_reg;
  reg [HALF_HIGH_W+CORE_SHIFT-1:0] half_high_reg;
  reg [SCALED_W-1:0] round_addend_reg;

  // Both sums are below 2^22, and their low bits are the fraction that the
  // rounding drops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SCALED_W-1:0] max_scaled_reg;  // 32767 U + N / 2
  wire [    SCALED_W-1:0] scaled_sum = {{(SCALED_W - HALF_LOW_W - CORE_SHIFT) {1'b0}}, half_low_reg} +
      {half_high_reg, {HALF_LOW_W{1'b0}}} + round_addend_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [SCALED_W-1:0] unheld_wide = {{(MAGNITUDE_W - 1) {1'b0}}, unheld_part_reg};
  wire [SCALED_W-1:0] max_product = {unheld_part_reg, {(MAGNITUDE_W - 1) {1'b0}}} - unheld_wide;

  always @(posedge clk) begin
    unheld_part_reg <= unheld_count[CORE_SHIFT-1:0];
    unheld_full_reg <= unheld_count[CORE_SHIFT];
    max_scaled_reg  <= max_product + CORES_HALF;
    if (phase_reg == PH_ROUND) begin
      half_low_reg     <= quotient_reg[HALF_LOW_W:1] * unheld_part_reg;
      half_high_reg    <= quotient_reg[QUOTIENT_W-1:HALF_LOW_W+1] * unheld_part_reg;
      round_addend_reg <= (quotient_reg[0] ? unheld_wide : {SCALED_W{1'b0}}) + CORES_HALF;
    end
  end

  // SIGN
  // With no power per unit a positive error saturates and a negative one
  // gives 0.
  wire error_zero = (magnitude_reg == {MAGNITUDE_W{1'b0}}) || (empty_reg && negative_reg);
  wire error_max = empty_reg || saturated_reg || rounded_reg[QUOTIENT_W];
  wire [ERROR_W-1:0] magnitude_out = error_zero ? {ERROR_W{1'b0}} :
      error_max ? ERROR_MAX : rounded_reg[QUOTIENT_W:1];
  wire [ERROR_W-1:0] positive_scaled = error_max ? {1'b0, max_scaled_reg[CORE_SHIFT+:ERROR_W-1]} :
      {1'b0, scaled_sum[CORE_SHIFT+:ERROR_W-1]};
  wire [ERROR_W-1:0] positive_out = (error_zero || unheld_full_reg) ? magnitude_out :
      positive_scaled;

  // A run with U below N and eb above 0 keeps the proportional term of the
  // last run with U of N, so that choice is registered with e'.
  reg [ERROR_W-1:0] error_reg;
  reg held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_reg <= {ERROR_W{1'b0}};
      held_reg  <= 1'b0;
    end else if (phase_reg == PH_SIGN) begin
      error_reg <= negative_reg ? ({ERROR_W{1'b0}} - magnitude_out) : positive_out;
      held_reg  <= !negative_reg && (|magnitude_out) && !unheld_full_reg;
    end
  end

  assign burst_error = error_reg;
  assign burst_held  = held_reg;

endmodule
