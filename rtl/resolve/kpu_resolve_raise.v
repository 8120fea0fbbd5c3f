// Raise rule of one desired value: lower at once, raise after a full dwell.
module kpu_resolve_raise #(
    parameter integer VALUE_W = 8,
    parameter integer COUNT_W = 16
) (
    input wire clk,
    input wire rst_n,

    input wire               enable,
    input wire [VALUE_W-1:0] target,
    input wire [VALUE_W-1:0] desired,
    input wire [VALUE_W-1:0] hyst,
    input wire [COUNT_W-1:0] dwell_last,

    output reg [VALUE_W-1:0] desired_next
);

  `include "kpu_defs.vh"

  reg  [COUNT_W-1:0] count_reg;  // qualifying cycles before this one
  reg  [COUNT_W-1:0] count_next;
  reg  [VALUE_W-1:0] lowest_reg;  // lowest target of those cycles
  reg  [VALUE_W-1:0] lowest_next;

  // QUALIFYING CYCLE
  wire               lower = target < desired;
  wire               above = target > desired;
  wire [VALUE_W-1:0] rise = target - desired;
  // A target with no cap at all always qualifies, so a core near the top
  // of the range is not held below it by the hysteresis.
  wire               uncapped = &target;
  wire               qualify = above && ((rise >= hyst) || uncapped);
  wire               first = count_reg == {COUNT_W{1'b0}};
  wire [VALUE_W-1:0] lowest_seen = (first || (target < lowest_reg)) ? target : lowest_reg;

  // The comparison against the last count lets a lowered dwell take effect
  // on the count in progress, and keeps the count from wrapping.
  wire               dwell_done = count_reg >= dwell_last;

  // NEXT STATE
  always @* begin
    desired_next = desired;
    count_next   = {COUNT_W{1'b0}};
    lowest_next  = lowest_reg;
    if (!enable) begin
      count_next = count_reg;
    end else if (lower) begin
      desired_next = target;
    end else if (qualify) begin
      if (dwell_done) begin
        desired_next = lowest_seen;
      end else begin
        count_next  = count_reg + 1'b1;
        lowest_next = lowest_seen;
      end
    end
  end

  // STATE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg  <= {COUNT_W{1'b0}};
      lowest_reg <= {VALUE_W{1'b1}};
    end else begin
      count_reg  <= count_next;
      lowest_reg <= lowest_next;
    end
  end

endmodule
