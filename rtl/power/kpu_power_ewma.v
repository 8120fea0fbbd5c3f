// Exponential average of the chip power with eight fraction bits.
module kpu_power_ewma (
    input wire clk,
    input wire rst_n,

    input wire [23:0] dynamic_power,   // D >> 8 of the closed window
    input wire [23:0] leak_power,      // leakage of the same window, held
    input wire        power_overflow,  // their sum exceeds 24 bits
    input wire        power_valid,
    input wire [ 3:0] shift,

    output wire [23:0] average  // integer part
);

  `include "kpu_defs.vh"

  localparam integer FRACTION_W = 8;
  localparam integer AVERAGE_W = POWER_W + FRACTION_W;
  localparam [POWER_W-1:0] POWER_FULL = {POWER_W{1'b1}};

  reg [AVERAGE_W-1:0] average_reg;

  // OFFSETS
  // Both are refreshed every cycle from the held leakage and average, which
  // are stable for many cycles before a window closes, so the error stage
  // needs only one add.
  wire [AVERAGE_W-1:0] leak_scaled = {leak_power, {FRACTION_W{1'b0}}};
  wire [AVERAGE_W-1:0] full_scaled = {POWER_FULL, {FRACTION_W{1'b0}}};

  reg signed [AVERAGE_W:0] leak_offset_reg;  // (leak << 8) - S
  reg signed [AVERAGE_W:0] full_offset_reg;  // (POWER_FULL << 8) - S

  always @(posedge clk) begin
    leak_offset_reg <= $signed({1'b0, leak_scaled}) - $signed({1'b0, average_reg});
    full_offset_reg <= $signed({1'b0, full_scaled}) - $signed({1'b0, average_reg});
  end

  // ERROR STAGE
  // (P << 8) - S lies within the 33-bit signed range, so the sum wraps to
  // the exact error.
  wire [AVERAGE_W-1:0] dynamic_scaled = {dynamic_power, {FRACTION_W{1'b0}}};
  wire signed [AVERAGE_W:0] sum_error = $signed({1'b0, dynamic_scaled}) + leak_offset_reg;

  reg signed [AVERAGE_W:0] error_reg;
  reg error_valid_reg;

  always @(posedge clk) begin
    if (power_valid) begin
      error_reg <= power_overflow ? full_offset_reg : sum_error;
    end
  end

  // STEP STAGE
  // The step is 0 outside the update, so the average register adds it in
  // every cycle and no enable sits in front of its carry chain.
  wire signed [AVERAGE_W:0] step_next = error_reg >>> shift;
  reg signed  [AVERAGE_W:0] step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_valid_reg <= 1'b0;
      step_reg <= {(AVERAGE_W + 1) {1'b0}};
    end else begin
      error_valid_reg <= power_valid;
      step_reg <= error_valid_reg ? step_next : {(AVERAGE_W + 1) {1'b0}};
    end
  end

  // UPDATE STAGE
  // The new average lies between the old one and the target, so the sign
  // bit of the sum is always 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AVERAGE_W:0] average_next = $signed({1'b0, average_reg}) + step_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      average_reg <= {AVERAGE_W{1'b0}};
    end else begin
      average_reg <= average_next[AVERAGE_W-1:0];
    end
  end

  assign average = average_reg[AVERAGE_W-1:FRACTION_W];

endmodule
