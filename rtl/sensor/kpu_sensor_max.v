// Maximum of the valid temperatures among a few inputs, as a balanced compare tree.
module kpu_sensor_max #(
    parameter integer NUM_INPUTS = 8
) (
    in_value,
    in_valid,
    max_value,
    max_valid
);

  `include "kpu_defs.vh"

  // LEAF COUNT
  function integer leaf_count;
    input integer count;
    begin
      leaf_count = 1;
      while (leaf_count < count) leaf_count = leaf_count * 2;
    end
  endfunction

  localparam integer LEAVES = leaf_count(NUM_INPUTS);
  localparam integer NODES = 2 * LEAVES;  // heap order, root at 1

  input wire [NUM_INPUTS*TEMP_W-1:0] in_value;
  input wire [NUM_INPUTS-1:0] in_valid;
  output wire [TEMP_W-1:0] max_value;
  output wire max_valid;

  genvar leaf;
  genvar node;

  wire [NODES*TEMP_W-1:TEMP_W] node_value;

  // Invalid inputs enter as 0, which never wins over a valid code.
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      if (leaf < NUM_INPUTS) begin : g_input
        assign node_value[(LEAVES+leaf)*TEMP_W+:TEMP_W] =
            in_valid[leaf] ? in_value[leaf*TEMP_W+:TEMP_W] : {TEMP_W{1'b0}};
      end else begin : g_pad
        assign node_value[(LEAVES+leaf)*TEMP_W+:TEMP_W] = {TEMP_W{1'b0}};
      end
    end

    for (node = 1; node < LEAVES; node = node + 1) begin : g_node
      wire [TEMP_W-1:0] left_value = node_value[(2*node)*TEMP_W+:TEMP_W];
      wire [TEMP_W-1:0] right_value = node_value[(2*node+1)*TEMP_W+:TEMP_W];

      assign node_value[node*TEMP_W+:TEMP_W] = (right_value > left_value) ? right_value : left_value;
    end
  endgenerate

  assign max_value = node_value[TEMP_W+:TEMP_W];
  assign max_valid = |in_valid;

endmodule
