`timescale 1ns / 1ps

module kpu_droop_model #(
    parameter integer NUM_CORES = 128
) (
    input  logic                   clk,
    output logic [NUM_CORES*6-1:0] droop_margin
);

  initial droop_margin = {NUM_CORES{6'd63}};

  task automatic set_margin(input int core, input int code);
    droop_margin[core*6+:6] <= code[5:0];
  endtask

  task automatic set_all(input int code);
    droop_margin <= {NUM_CORES{code[5:0]}};
  endtask

endmodule
