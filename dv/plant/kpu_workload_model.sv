`timescale 1ns / 1ps

module kpu_workload_model #(
    parameter integer NUM_CORES = 128
) (
    input  logic                    clk,
    output logic [NUM_CORES*16-1:0] activity
);

  initial activity = '0;

  task automatic set_activity(input int core, input int class_index, input int value);
    activity[core*16+class_index*4+:4] <= value[3:0];
  endtask

  task automatic set_all(input int value);
    activity <= {(NUM_CORES * 4) {value[3:0]}};
  endtask

endmodule
