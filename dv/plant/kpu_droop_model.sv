`timescale 1ns / 1ps

module kpu_droop_model #(
    parameter integer NUM_CORES = 128
) (
    input  logic                   clk,
    output logic [NUM_CORES*6-1:0] droop_margin
);

  // MARGIN PINS
  // Each core's margin has a variable of its own behind the port. Verilator
  // 5.052 loses indexed non-blocking writes to one wide vector when several
  // come from different calls in one time step.
  logic [5:0] margin[NUM_CORES];

  for (genvar g = 0; g < NUM_CORES; g++) begin : g_margin
    assign droop_margin[g*6+:6] = margin[g];
  end

  initial for (int c = 0; c < NUM_CORES; c++) margin[c] = 6'd63;

  task automatic set_margin(input int core, input int code);
    margin[core] <= code[5:0];
  endtask

  task automatic set_all(input int code);
    for (int c = 0; c < NUM_CORES; c++) margin[c] <= code[5:0];
  endtask

endmodule
