// Minimum of a few caps with a flag for every input that equals it, from pairwise compares.
module kpu_resolve_lowest #(
    parameter integer INPUTS  = 4,
    parameter integer VALUE_W = 8,
    parameter integer LATE    = INPUTS  // input that joins at the last level, INPUTS for none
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
  // The late input takes no part here.
  wire [INPUTS-1:0] early_lowest;

  generate
    for (left = 0; left < INPUTS; left = left + 1) begin : g_left
      if (left == LATE) begin : g_late
        assign early_lowest[left] = 1'b0;
      end else begin : g_early
        wire [INPUTS-1:0] at_or_below;  // left at or below each right

        for (right = 0; right < INPUTS; right = right + 1) begin : g_right
          if (right == left || right == LATE) begin : g_self
            assign at_or_below[right] = 1'b1;
          end else begin : g_pair
            assign at_or_below[right] =
                values[left*VALUE_W+:VALUE_W] <= values[right*VALUE_W+:VALUE_W];
          end
        end

        assign early_lowest[left] = &at_or_below;
      end
    end
  endgenerate

  // MINIMUM
  // Inputs flagged together are equal, so an OR of the flagged inputs is the
  // minimum without a priority order.
  wire [INPUTS*VALUE_W-1:0] masked;
  wire [VALUE_W-1:0] early_minimum;

  generate
    for (left = 0; left < INPUTS; left = left + 1) begin : g_mask
      if (left == 0) begin : g_first
        assign masked[0+:VALUE_W] = {VALUE_W{early_lowest[0]}} & values[0+:VALUE_W];
      end else begin : g_next
        assign masked[left*VALUE_W+:VALUE_W] = masked[(left-1)*VALUE_W+:VALUE_W] |
            ({VALUE_W{early_lowest[left]}} & values[left*VALUE_W+:VALUE_W]);
      end
    end
  endgenerate

  assign early_minimum = masked[(INPUTS-1)*VALUE_W+:VALUE_W];

  // LATE INPUT
  // A late input meets the others' minimum in one compare each way, so a
  // path that arrives late passes a single compare and select.
  generate
    if (LATE < INPUTS) begin : g_late_input
      wire [VALUE_W-1:0] late_value = values[LATE*VALUE_W+:VALUE_W];
      wire late_at_or_below = late_value <= early_minimum;
      wire early_at_or_below = early_minimum <= late_value;

      for (left = 0; left < INPUTS; left = left + 1) begin : g_flag
        if (left == LATE) begin : g_late
          assign lowest[left] = late_at_or_below;
        end else begin : g_early
          assign lowest[left] = early_lowest[left] && early_at_or_below;
        end
      end

      assign minimum = late_at_or_below ? late_value : early_minimum;
    end else begin : g_no_late
      assign lowest  = early_lowest;
      assign minimum = early_minimum;
    end
  endgenerate

endmodule
