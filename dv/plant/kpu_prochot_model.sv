`timescale 1ns / 1ps

module kpu_prochot_model (
    input  logic clk,
    input  logic dut_oe,
    output logic line_n
);

  // DRIVERS
  logic other_pull = 1'b0;
  logic pulled_up = 1'b1;
  int rise_cycles = 4;
  int rise_count = 0;
  longint unsigned dut_cycles = 0;

  wire driven = (dut_oe === 1'b1) || other_pull;

  assign line_n = driven ? 1'b0 : pulled_up;

  // PULL-UP RISE
  // The line rises a fixed 0.3 ns after the clock edge that ends the rise time,
  // so the pad receiver never sees it change on a sampling edge.
  always @(posedge clk) begin
    if (driven) begin
      rise_count <= 0;
      pulled_up <= 1'b0;
    end else if (!pulled_up) begin
      if (rise_count + 1 >= rise_cycles) pulled_up <= #0.3 1'b1;
      else rise_count <= rise_count + 1;
    end
  end

  always @(negedge driven) begin
    if (rise_cycles <= 0) pulled_up = 1'b1;
  end

  always @(posedge clk) begin
    if (dut_oe === 1'b1) dut_cycles <= dut_cycles + 1;
  end

  // SECOND SOCKET
  task automatic other_drive(input bit on);
    other_pull <= #0.3 on;
  endtask

  task automatic set_rise_cycles(input int n);
    rise_cycles = n;
  endtask

  function automatic bit other_driving();
    return other_pull;
  endfunction

  function automatic longint unsigned dut_drive_cycles();
    return dut_cycles;
  endfunction

endmodule
