`timescale 1ns / 1ps

module kpu_pwrbrk_model (
    input  logic clk,
    output logic line_n
);

  // Each change lands at a random phase after the rising edge that the
  // calling task waited for, kept clear of both edges' sampling instants.
  // The synchronizer therefore sees a level for exactly the cycles asked for.
  localparam real PERIOD_NS = 2.352;
  localparam real EDGE_GUARD_NS = 0.15;

  // PIN
  logic pin = 1'b1;
  logic due = 1'b1;
  real phase_ns = 0.3;
  int unsigned updates = 0;

  assign line_n = pin;

  always @(updates) begin
    #(phase_ns);
    pin = due;
  end

  // COUNTS
  longint unsigned falls = 0;
  longint unsigned low_cycles = 0;

  always @(posedge clk) if (pin === 1'b0) low_cycles <= low_cycles + 1;

  function automatic real random_phase();
    return EDGE_GUARD_NS + (PERIOD_NS - 2.0 * EDGE_GUARD_NS) * real'($urandom_range(0, 1000)) / 1000.0;
  endfunction

  // DRIVE
  // Every task returns at the rising edge before its last change, so the
  // next edge is edge 1 of that change.
  task automatic set_level(input bit high);
    @(posedge clk);
    if (due && !high) falls++;
    due = high;
    phase_ns = random_phase();
    updates++;
  endtask

  task automatic hold_low();
    set_level(1'b0);
  endtask

  task automatic hold_high();
    set_level(1'b1);
  endtask

  // A low pulse of exactly `cycles` samples, or a high one during a brake.
  task automatic pulse(input bit high, input int cycles);
    set_level(high);
    repeat (cycles - 1) @(posedge clk);
    set_level(!high);
  endtask

  function automatic bit level();
    return due;
  endfunction

endmodule
