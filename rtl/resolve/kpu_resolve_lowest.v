// Minimum of a few caps with a flag for every input that equals it, from pairwise compares.
module kpu_resolve_lowest #(
    parameter integer INPUTS  = 4,
    parameter integer VALUE_W = 8
) (
    input  wire [INPUTS*VALUE_W-1:0] values,
    output wire [        INPUTS-1:0] lowest,
    output wire [       VALUE_W-1:0] minimum
);

  `include "kpu_defs.vh"

  genvar left;
  genvar right;

  // PAIRWISE COMPARES
  // Every compare starts from the inputs, so the flags take one compare and
  // an AND, in place of a tree of compares followed by an equality test.
  wire [INPUTS*INPUTS-1:0] at_or_below;  // left at or below right at [left*INPUTS+right]

  generate
    for (left = 0; left < INPUTS; left = left + 1) begin : g_left
      for (right = 0; right < INPUTS; right = right + 1) begin : g_right
        if (left == right) begin : g_self
          assign at_or_below[left*INPUTS+right] = 1'b1;
        end else begin : g_pair
          assign at_or_below[left*INPUTS+right] =
              values[left*VALUE_W+:VALUE_W] <= values[right*VALUE_W+:VALUE_W];
        end
      end

      assign lowest[left] = &at_or_below[left*INPUTS+:INPUTS];
    end
  endgenerate

  // MINIMUM
  // Inputs flagged together are equal, so an OR of the flagged inputs is the
  // minimum without a priority order.
  wire [INPUTS*VALUE_W-1:0] masked;

  generate
    for (left = 0; left < INPUTS; left = left + 1) begin : g_mask
      if (left == 0) begin : g_first
        assign masked[0+:VALUE_W] = {VALUE_W{lowest[0]}} & values[0+:VALUE_W];
      end else begin : g_next
        assign masked[left*VALUE_W+:VALUE_W] = masked[(left-1)*VALUE_W+:VALUE_W] |
            ({VALUE_W{lowest[left]}} & values[left*VALUE_W+:VALUE_W]);
      end
    end
  endgenerate

  assign minimum = masked[(INPUTS-1)*VALUE_W+:VALUE_W];

endmodule
