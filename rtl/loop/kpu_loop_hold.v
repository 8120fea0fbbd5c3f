// Held-core count, long-average residual and error scaling of the hold during throttle events.
module kpu_loop_hold #(
    parameter integer NUM_CORES = 128
) (
    clk,
    rst_n,
    tick,
    tick_sampled,
    run_sampled,
    core_window,
    cfg_long_shift,
    pwr_valid,
    pwr_long,
    sustained_start,
    sustained_error,
    temp_start,
    temp_error,
    unheld_count,
    sustained_written,
    sustained_scaled,
    sustained_held,
    temp_scaled,
    temp_held
);

  `include "kpu_defs.vh"

  localparam integer ERROR_W = 16;
  localparam integer COUNT_SHIFT = (NUM_CORES <= 1) ? 0 : $clog2(NUM_CORES);
  localparam integer COUNT_W = COUNT_SHIFT + 1;
  localparam integer FIXED_W = 32;  // d and Lr, 8 fraction bits
  localparam integer EXCESS_W = FIXED_W - 8;  // d >> 8
  localparam integer GAP_W = EXCESS_W + 1;  // e - (d >> 8) for a positive e
  localparam integer MAGNITUDE_W = ERROR_W - 1;  // a positive error
  localparam integer PRODUCT_W = MAGNITUDE_W + COUNT_SHIFT;

  localparam [COUNT_W-1:0] COUNT_FULL = NUM_CORES[COUNT_W-1:0];
  localparam integer HALF_CORES = NUM_CORES / 2;
  localparam [PRODUCT_W-1:0] COUNT_HALF = HALF_CORES[PRODUCT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire tick;
  input wire tick_sampled;  // tick delayed by the sum pipeline
  input wire run_sampled;  // the same, for a tick that the loops took
  input wire [NUM_CORES-1:0] core_window;
  input wire [3:0] cfg_long_shift;

  // long average
  input wire pwr_valid;
  input wire [POWER_W-1:0] pwr_long;

  // errors of the run
  input wire sustained_start;
  input wire [ERROR_W-1:0] sustained_error;
  input wire temp_start;
  input wire [ERROR_W-1:0] temp_error;

  output wire [COUNT_W-1:0] unheld_count;  // U of the run
  output wire sustained_written;
  output wire [ERROR_W-1:0] sustained_scaled;
  output wire sustained_held;  // e above 0 with U below N
  output wire [ERROR_W-1:0] temp_scaled;
  output wire temp_held;

  // The shifts and rounding below divide by NUM_CORES.
  generate
    if ((1 << COUNT_SHIFT) != NUM_CORES) begin : g_cores_not_power_of_two
      kpu_loop_hold_needs_power_of_two_cores u_size_check ();
    end
  endgenerate

  // UNHELD CORES
  wire [COUNT_W-1:0] window_sum;

  kpu_loop_sum #(
      .NUM_INPUTS(NUM_CORES),
      .INPUT_W   (1),
      .SUM_W     (COUNT_W)
  ) u_window_sum (
      .clk   (clk),
      .values(~core_window),
      .sum   (window_sum)
  );

  reg [COUNT_W-1:0] tick_count_reg;  // U of the latest tick
  reg [COUNT_W-1:0] run_count_reg;  // U of the run's tick
  reg [3:0] long_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_count_reg <= COUNT_FULL;
      run_count_reg  <= COUNT_FULL;
      long_shift_reg <= 4'd0;
    end else begin
      if (tick_sampled) begin
        tick_count_reg <= window_sum;
      end
      if (run_sampled) begin
        run_count_reg <= window_sum;
      end
      if (tick) begin
        long_shift_reg <= cfg_long_shift;
      end
    end
  end

  wire                   tick_full = tick_count_reg == COUNT_FULL;
  wire                   run_full = run_count_reg[COUNT_SHIFT];

  // U is at most N, so below N it fits in the low bits, and the products
  // take those alone. U of N passes the error through unscaled.
  wire [COUNT_SHIFT-1:0] run_part = run_count_reg[COUNT_SHIFT-1:0];

  // RESIDUAL
  // The decay step, d shifted down by k and rounded up, is registered at
  // every cycle. d and k are both still for many cycles before the averages
  // arrive, so the update itself is one subtract.
  reg  [    FIXED_W-1:0] residual_reg;  // d
  reg  [    FIXED_W-1:0] reference_reg;  // Lr
  reg  [    FIXED_W-1:0] decay_reg;
  reg  [    FIXED_W-1:0] long_fixed_reg;
  reg                    refer_reg;  // Lr follows at the next edge

  wire [    FIXED_W-1:0] residual_shifted = residual_reg >> long_shift_reg;
  wire [    FIXED_W-1:0] shifted_out = residual_reg & ~({FIXED_W{1'b1}} << long_shift_reg);
  wire [    FIXED_W-1:0] long_fixed = {pwr_long, 8'h00};
  wire [      FIXED_W:0] below_reference = {1'b0, reference_reg} - {1'b0, long_fixed};
  wire [    FIXED_W-1:0] residual_decayed = residual_reg - decay_reg;
  wire [      FIXED_W:0] reference_sum = {1'b0, long_fixed_reg} + {1'b0, residual_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      residual_reg   <= {FIXED_W{1'b0}};
      reference_reg  <= {FIXED_W{1'b0}};
      decay_reg      <= {FIXED_W{1'b0}};
      long_fixed_reg <= {FIXED_W{1'b0}};
      refer_reg      <= 1'b0;
    end else begin
      decay_reg <= residual_shifted + {{(FIXED_W - 1) {1'b0}}, |shifted_out};
      refer_reg <= pwr_valid && tick_full;
      if (pwr_valid) begin
        long_fixed_reg <= long_fixed;
        if (tick_full) begin
          residual_reg <= residual_decayed;
        end else begin
          residual_reg <= below_reference[FIXED_W] ? {FIXED_W{1'b0}} : below_reference[FIXED_W-1:0];
        end
      end
      if (refer_reg) begin
        reference_reg <= reference_sum[FIXED_W] ? {FIXED_W{1'b1}} : reference_sum[FIXED_W-1:0];
      end
    end
  end

  // PARTIAL PRODUCTS
  // A positive error times U is formed from its low byte and its upper
  // seven bits, added with the half unit of the rounding one cycle later.
  // Each multiplier has its own copy of U, because synthesis times fan-out
  // before it buffers.
  localparam integer BYTE_W = 8;
  localparam integer UPPER_W = MAGNITUDE_W - BYTE_W;
  localparam integer LOW_PRODUCT_W = BYTE_W + COUNT_SHIFT;
  localparam integer HIGH_PRODUCT_W = UPPER_W + COUNT_SHIFT;

  reg [COUNT_SHIFT-1:0] sustained_count_reg;
  reg [COUNT_SHIFT-1:0] temp_count_reg;

  always @(posedge clk) begin
    sustained_count_reg <= run_part;
    temp_count_reg      <= run_part;
  end

  // SUSTAINED ERROR
  // e1 = max(0, e - (d >> 8)) and the part of e above it, min(e, d >> 8),
  // come from one subtract in the cycle after the averages, once d is
  // written. The part is scaled by U / N.
  reg [4:0] sustained_stage_reg;
  reg [ERROR_W-1:0] sustained_raw_reg;
  reg [ERROR_W-1:0] sustained_kept_reg;  // e1
  reg [MAGNITUDE_W-1:0] sustained_part_reg;  // e - e1
  reg [LOW_PRODUCT_W-1:0] sustained_low_reg;
  reg [HIGH_PRODUCT_W-1:0] sustained_high_reg;
  reg [ERROR_W-1:0] sustained_scaled_reg;
  reg sustained_held_reg;

  // The rounded product is below 2^22, and its low bits are the fraction
  // that the rounding drops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] sustained_rounded_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire sustained_up = !sustained_raw_reg[ERROR_W-1] && (sustained_raw_reg != {ERROR_W{1'b0}});
  wire [GAP_W-1:0] sustained_gap = {{(GAP_W - ERROR_W) {1'b0}}, sustained_raw_reg} -
      {1'b0, residual_reg[FIXED_W-1:8]};
  wire sustained_gap_up = !sustained_gap[GAP_W-1] && (sustained_gap != {GAP_W{1'b0}});
  wire [ERROR_W-1:0] sustained_share = {1'b0, sustained_rounded_reg[COUNT_SHIFT+:MAGNITUDE_W]};

  always @(posedge clk) begin
    if (!rst_n) begin
      sustained_stage_reg <= 5'b00000;
    end else begin
      sustained_stage_reg <= {sustained_stage_reg[3:0], sustained_start};
    end
  end

  always @(posedge clk) begin
    if (sustained_start) begin
      sustained_raw_reg <= sustained_error;
    end
    if (sustained_stage_reg[0]) begin
      sustained_kept_reg <= sustained_gap_up ? sustained_gap[ERROR_W-1:0] : {ERROR_W{1'b0}};
      sustained_part_reg <= sustained_gap_up ? residual_reg[8+:MAGNITUDE_W] :
                                               sustained_raw_reg[MAGNITUDE_W-1:0];
    end
    if (sustained_stage_reg[1]) begin
      sustained_low_reg  <= sustained_part_reg[BYTE_W-1:0] * sustained_count_reg;
      sustained_high_reg <= sustained_part_reg[MAGNITUDE_W-1:BYTE_W] * sustained_count_reg;
    end
    if (sustained_stage_reg[2]) begin
      sustained_rounded_reg <= {{(PRODUCT_W - LOW_PRODUCT_W) {1'b0}}, sustained_low_reg} +
          {sustained_high_reg, {BYTE_W{1'b0}}} + COUNT_HALF;
    end
    if (sustained_stage_reg[3]) begin
      sustained_scaled_reg <= !sustained_up ? sustained_raw_reg :
                              run_full ? sustained_kept_reg :
                              sustained_kept_reg + sustained_share;
    end
  end

  // TEMPERATURE ERROR
  // Taken three cycles before the error register is written, so the scaled
  // value is a slice of a register in the write cycle.
  reg [1:0] temp_stage_reg;
  reg [ERROR_W-1:0] temp_raw_reg;
  reg temp_held_reg;
  reg [LOW_PRODUCT_W-1:0] temp_low_reg;
  reg [HIGH_PRODUCT_W-1:0] temp_high_reg;

  // The low bits of the rounded product are its dropped fraction.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] temp_rounded_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire temp_up = !temp_raw_reg[ERROR_W-1] && (temp_raw_reg != {ERROR_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      temp_stage_reg <= 2'b00;
    end else begin
      temp_stage_reg <= {temp_stage_reg[0], temp_start};
    end
  end

  always @(posedge clk) begin
    if (temp_start) begin
      temp_raw_reg <= temp_error;
    end
    if (temp_stage_reg[0]) begin
      temp_low_reg  <= temp_raw_reg[BYTE_W-1:0] * temp_count_reg;
      temp_high_reg <= temp_raw_reg[MAGNITUDE_W-1:BYTE_W] * temp_count_reg;
    end
    if (temp_stage_reg[1]) begin
      temp_rounded_reg <= {{(PRODUCT_W - LOW_PRODUCT_W) {1'b0}}, temp_low_reg} +
          {temp_high_reg, {BYTE_W{1'b0}}} + COUNT_HALF;
    end
  end

  // HELD PROPORTIONAL TERMS
  // An upward error with U below N keeps the proportional term of the
  // loop's last run with U of N. Each choice is registered with its error.
  always @(posedge clk) begin
    if (!rst_n) begin
      sustained_held_reg <= 1'b0;
      temp_held_reg      <= 1'b0;
    end else begin
      if (sustained_stage_reg[3]) begin
        sustained_held_reg <= sustained_up && !run_full;
      end
      if (temp_stage_reg[1]) begin
        temp_held_reg <= temp_up && !run_full;
      end
    end
  end

  assign unheld_count = run_count_reg;
  assign sustained_written = sustained_stage_reg[4];
  assign sustained_scaled = sustained_scaled_reg;
  assign sustained_held = sustained_held_reg;
  assign temp_scaled = (temp_up && !run_full) ?
      {1'b0, temp_rounded_reg[COUNT_SHIFT+:MAGNITUDE_W]} : temp_raw_reg;
  assign temp_held = temp_held_reg;

endmodule
