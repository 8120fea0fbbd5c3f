`timescale 1ns / 1ps

module kpu_workload_model #(
    parameter integer NUM_CORES = 128
) (
    input  logic                    clk,
    output logic [NUM_CORES*16-1:0] activity
);

  // SCALED WORKLOAD STATE
  // A core's demand is its activity per class at ratio 255 with its clock
  // enabled. While scaling is on, the activity follows the core's ratio and
  // enable, so power falls when the PCU caps the core.
  bit scaling = 1'b0;
  int demand[NUM_CORES][4];
  int residue[NUM_CORES][4];
  int speed_ratio[NUM_CORES];
  bit speed_en[NUM_CORES];
  longint unsigned emitted[NUM_CORES];  // activity increments put out since clear

  // ACTIVITY PINS
  // Each core and class has a nibble of its own behind the port. Verilator
  // 5.052 loses all but a few of the updates to a wide vector that takes
  // indexed non-blocking writes from this clocked loop and from the tasks
  // below, which left the large build's cores nearly idle.
  logic [3:0] nibble[NUM_CORES*4];

  for (genvar g = 0; g < NUM_CORES * 4; g++) begin : g_nibble
    assign activity[g*4+:4] = nibble[g];
  end

  initial begin
    for (int i = 0; i < NUM_CORES * 4; i++) nibble[i] = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      speed_ratio[c] = 255;
      speed_en[c] = 1'b1;
      emitted[c] = 0;
      for (int k = 0; k < 4; k++) begin
        demand[c][k]  = 0;
        residue[c][k] = 0;
      end
    end
  end

  task automatic set_activity(input int core, input int class_index, input int value);
    nibble[core*4+class_index] <= value[3:0];
  endtask

  task automatic set_all(input int value);
    for (int i = 0; i < NUM_CORES * 4; i++) nibble[i] <= value[3:0];
  endtask

  // STEPPED WORKLOADS
  task automatic set_demand(input int core, input int class_index, input int value);
    demand[core][class_index] = (value < 0) ? 0 : (value > 15) ? 15 : value;
  endtask

  task automatic set_demand_all(input int class_index, input int value);
    for (int c = 0; c < NUM_CORES; c++) set_demand(c, class_index, value);
  endtask

  task automatic set_scaling(input bit on);
    scaling = on;
    if (!on) for (int i = 0; i < NUM_CORES * 4; i++) nibble[i] <= '0;
  endtask

  // Ratio and enable of every core in the cycle that ends at the next edge.
  function automatic void set_speed(input logic [NUM_CORES*8-1:0] ratio,
                                    input logic [NUM_CORES-1:0] enable);
    for (int c = 0; c < NUM_CORES; c++) begin
      speed_ratio[c] = int'(ratio[c*8+:8]);
      speed_en[c] = (enable[c] === 1'b1);
    end
  endfunction

  function automatic longint unsigned emitted_of(input int core);
    return emitted[core];
  endfunction

  task automatic clear_emitted();
    for (int c = 0; c < NUM_CORES; c++) emitted[c] = 0;
  endtask

  always @(posedge clk) begin
    if (scaling) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int k = 0; k < 4; k++) begin
          int value;
          value = 0;
          if (speed_en[c]) begin
            residue[c][k] += demand[c][k] * speed_ratio[c];
            value = residue[c][k] / 255;
            residue[c][k] -= value * 255;
          end
          if (value > 15) value = 15;
          emitted[c] += value;
          nibble[c*4+k] <= value[3:0];
        end
      end
    end
  end

endmodule
