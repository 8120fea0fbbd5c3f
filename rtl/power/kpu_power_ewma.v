// Exponential average of the chip power with eight fraction bits.
module kpu_power_ewma (
    input wire clk,
    input wire rst_n,

    input wire [23:0] power,
    input wire        power_valid,
    input wire [ 3:0] shift,

    output wire [23:0] average  // integer part
);

  `include "kpu_defs.vh"

  localparam integer FRACTION_W = 8;
  localparam integer AVERAGE_W = POWER_W + FRACTION_W;

  reg [AVERAGE_W-1:0] average_reg;

  // ERROR STAGE
  reg signed [AVERAGE_W:0] error_reg;
  reg error_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_valid_reg <= 1'b0;
    end else begin
      error_valid_reg <= power_valid;
    end
  end

  always @(posedge clk) begin
    if (power_valid) begin
      error_reg <= $signed({1'b0, power, {FRACTION_W{1'b0}}}) - $signed({1'b0, average_reg});
    end
  end

  // UPDATE STAGE
  // The new average lies between the old one and the target, so the sign
  // bit of the sum is always 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AVERAGE_W:0] average_next = $signed({1'b0, average_reg}) + (error_reg >>> shift);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      average_reg <= {AVERAGE_W{1'b0}};
    end else if (error_valid_reg) begin
      average_reg <= average_next[AVERAGE_W-1:0];
    end
  end

  assign average = average_reg[AVERAGE_W-1:FRACTION_W];

endmodule
