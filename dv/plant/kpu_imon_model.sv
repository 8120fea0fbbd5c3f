`timescale 1ns / 1ps

module kpu_imon_model #(
    parameter integer NUM_PLANES = 8
) (
    input  logic                     clk,
    input  logic [ NUM_PLANES*8-1:0] plane_ratio,
    output logic [NUM_PLANES*10-1:0] vr_imon,
    output logic [   NUM_PLANES-1:0] vr_imon_toggle
);

  localparam int SPACING = 8;       // cycles between toggles of one plane
  localparam real TOGGLE_LAG = 0.2;  // code to toggle, ns
  localparam real EDGE_GUARD = 0.15; // no pin moves this close to a clock edge, ns

  // CURRENT SOURCE
  // A plane reports either the current that the test sets, or, with the
  // plant on, k * ratio * duty + leakage from the ratio and duty that its
  // cores run at.
  real current[NUM_PLANES];
  bit plant_on[NUM_PLANES];
  real plant_k[NUM_PLANES];     // codes per ratio unit
  real plant_leak[NUM_PLANES];  // codes
  real duty[NUM_PLANES];        // applied duty, 0 to 1
  int noise[NUM_PLANES];        // largest code error, either way
  int noise_last[NUM_PLANES];   // error drawn for the latest sample
  bit level_on[NUM_PLANES];     // level kept up to date by the testbench
  real level_in[NUM_PLANES];    // codes, without noise

  // SENDER STATE
  int period[NUM_PLANES];  // cycles, 0 for a sender that only sends on request
  real phase[NUM_PLANES];  // fraction of a cycle added to every period
  int code_sent[NUM_PLANES];
  int samples_sent[NUM_PLANES];
  bit toggle_state[NUM_PLANES];
  realtime last_toggle[NUM_PLANES];
  realtime clk_period = 2.352;
  realtime last_edge = -1.0;
  bit paused = 1'b0;

  // PIN DRIVE
  logic [9:0] code_pin[NUM_PLANES];
  logic toggle_pin[NUM_PLANES];
  int unsigned launches[NUM_PLANES];
  bit [9:0] code_due[NUM_PLANES];

  for (genvar g = 0; g < NUM_PLANES; g++) begin : g_pin
    assign vr_imon[g*10+:10] = code_pin[g];
    assign vr_imon_toggle[g] = toggle_pin[g];

    always @(launches[g]) begin
      code_pin[g] <= code_due[g];
      #(TOGGLE_LAG) toggle_pin[g] <= toggle_state[g];
    end

    // Free-running sender with its own period and phase. A launch that would
    // land next to a clock edge is moved past it, so every pin change falls
    // well inside a cycle and the model samples what the design samples.
    initial begin
      realtime wait_ns;
      forever begin
        if (period[g] == 0 || paused) begin
          #(clk_period);
        end else begin
          wait_ns = (real'(period[g]) + phase[g]) * clk_period;
          #(wait_ns);
          if (period[g] != 0 && !paused) begin
            clear_edges(g);
            if (may_toggle(g)) launch(g, code_now(g));
          end
        end
      end
    end
  end

  initial begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      code_pin[z] = '0;
      toggle_pin[z] = 1'b0;
      code_due[z] = '0;
      launches[z] = 0;
      current[z] = 0.0;
      plant_on[z] = 1'b0;
      plant_k[z] = 2.0;
      plant_leak[z] = 40.0;
      duty[z] = 1.0;
      noise[z] = 0;
      noise_last[z] = 0;
      level_on[z] = 1'b0;
      level_in[z] = 0.0;
      period[z] = 0;
      phase[z] = 0.0;
      code_sent[z] = 0;
      samples_sent[z] = 0;
      toggle_state[z] = 1'b0;
      last_toggle[z] = -1.0e9;
    end
  end

  always @(posedge clk) begin
    if (last_edge >= 0.0) clk_period = $realtime - last_edge;
    last_edge = $realtime;
  end

  // EDGE GUARD
  // Waits until the code and the toggle can both change at least EDGE_GUARD
  // from the nearest edge.
  task automatic clear_edges(input int z);
    real into;
    if (last_edge < 0.0) return;
    into = $realtime - last_edge;
    while (into >= clk_period) into -= clk_period;
    if (into < EDGE_GUARD) #(EDGE_GUARD - into);
    else if (into + TOGGLE_LAG > clk_period - EDGE_GUARD)
      #(clk_period - into + EDGE_GUARD);
  endtask

  // SAMPLE LAUNCH
  function automatic bit may_toggle(input int z);
    return $realtime + TOGGLE_LAG >= last_toggle[z] + (SPACING - 0.1) * clk_period;
  endfunction

  function automatic int clamp_code(input int code);
    if (code < 0) return 0;
    if (code > 1023) return 1023;
    return code;
  endfunction

  function automatic int code_now(input int z);
    real level;
    int code;
    if (level_on[z]) level = level_in[z];
    else if (plant_on[z]) level = plant_k[z] * real'(plane_ratio[z*8+:8]) * duty[z] + plant_leak[z];
    else level = current[z];
    noise_last[z] = (noise[z] > 0) ? int'($urandom_range(2 * noise[z])) - noise[z] : 0;
    code = $rtoi(level + 0.5) + noise_last[z];
    return clamp_code(code);
  endfunction

  function automatic void launch(input int z, input int code);
    code_sent[z] = clamp_code(code);
    code_due[z] = 10'(code_sent[z]);
    toggle_state[z] = ~toggle_state[z];
    last_toggle[z] = $realtime + TOGGLE_LAG;
    samples_sent[z]++;
    launches[z]++;
  endfunction

  // TEST CONTROL
  // One sample now, after the spacing since the last one. A call from a
  // process at a rising edge puts the code and the toggle inside that cycle.
  task automatic send(input int z, input int code);
    while (!may_toggle(z)) @(posedge clk);
    clear_edges(z);
    launch(z, code);
  endtask

  task automatic set_current(input int z, input real level);
    current[z] = level;
  endtask

  task automatic set_plant(input int z, input bit on, input real k, input real leak);
    plant_on[z] = on;
    plant_k[z] = k;
    plant_leak[z] = leak;
  endtask

  // A level that the testbench updates every cycle, taken in place of the
  // plant above while it is on.
  function automatic void set_level(input int z, input bit on, input real codes);
    level_on[z] = on;
    level_in[z] = codes;
  endfunction

  function automatic int launches_of(input int z);
    return int'(launches[z]);
  endfunction

  task automatic set_duty(input int z, input real fraction);
    duty[z] = fraction;
  endtask

  task automatic set_noise(input int z, input int codes);
    noise[z] = codes;
  endtask

  // Period of 64 to 1,024 cycles with a phase fraction below one cycle, or 0
  // to stop the plane's sender.
  task automatic set_period(input int z, input int cycles, input real fraction);
    period[z] = cycles;
    phase[z] = fraction;
  endtask

  task automatic pause(input bit on);
    paused = on;
  endtask

  function automatic int code_of(input int z);
    return code_sent[z];
  endfunction

  function automatic int count_of(input int z);
    return samples_sent[z];
  endfunction

endmodule
