// Deglitch filter that follows a line once it has held a new level long enough.
module kpu_filter #(
    parameter integer COUNT_W = 16
) (
    input wire clk,
    input wire rst_n,

    input wire               line_asserted,
    input wire               hold,
    input wire [COUNT_W-1:0] cfg_assert_width,
    input wire [COUNT_W-1:0] cfg_deassert_width,

    output wire state,
    output reg  state_next
);

  `include "kpu_defs.vh"

  reg                state_reg;
  reg  [COUNT_W-1:0] count_reg;  // differing samples before this one
  reg  [COUNT_W-1:0] count_next;

  // WIDTH OF THE PENDING CHANGE
  wire [COUNT_W-1:0] width = state_reg ? cfg_deassert_width : cfg_assert_width;
  wire [  COUNT_W:0] run = {1'b0, count_reg} + 1'b1;
  wire               differ = line_asserted != state_reg;

  // A width of 0 acts as 1 because run is never below 1. The count stops as
  // soon as run reaches the width, so it cannot wrap, and a width lowered
  // below the count in progress flips the state on the next sample.
  wire               reached = run >= {1'b0, width};

  // NEXT STATE
  always @* begin
    state_next = state_reg;
    count_next = {COUNT_W{1'b0}};
    if (hold) begin
      state_next = 1'b1;
    end else if (differ) begin
      if (reached) begin
        state_next = ~state_reg;
      end else begin
        count_next = run[COUNT_W-1:0];
      end
    end
  end

  // STATE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      state_reg <= state_next;
      count_reg <= count_next;
    end
  end

  assign state = state_reg;

endmodule
