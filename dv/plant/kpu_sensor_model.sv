`timescale 1ns / 1ps

module kpu_sensor_model #(
    parameter integer NUM_SENSORS = 64,
    parameter integer NUM_PLANES  = 8
) (
    input  logic                      clk,
    output logic [NUM_SENSORS*10-1:0] sensor_code,
    output logic [   NUM_SENSORS-1:0] sensor_toggle
);

  localparam integer SPZ = NUM_SENSORS / NUM_PLANES;
  localparam integer SPACING = 8;  // cycles between toggles of one sensor
  localparam real CODE_OFFSET = 0.3;
  localparam real TOGGLE_OFFSET = 0.5;

  // CHANNEL STATE
  int code_sent[NUM_SENSORS];
  int period[NUM_SENSORS];
  int period_count[NUM_SENSORS];
  bit toggle_state[NUM_SENSORS];
  realtime last_toggle[NUM_SENSORS];
  realtime clk_period = 2.352;
  realtime last_edge = -1.0;

  // THERMAL RC STATE
  bit rc_on = 1'b0;
  int rc_period = 32;
  real ambient = 40.0;
  real rc_temp[NUM_PLANES];
  real rc_power[NUM_PLANES];
  real rc_r[NUM_PLANES];    // C per W
  real rc_tau[NUM_PLANES];  // cycles

  // PIN DRIVE
  // Each sensor's pins are driven by a process of its own that waits out the
  // two offsets, and launch only hands the values over. Verilator keeps just
  // the last of the delayed updates that one statement schedules in a time
  // step, which lost every sensor but one when a zone was sent at once.
  bit [9:0] code_due[NUM_SENSORS];
  bit toggle_due[NUM_SENSORS];
  int unsigned launches[NUM_SENSORS];
  logic [9:0] code_pin[NUM_SENSORS];
  logic toggle_pin[NUM_SENSORS];

  for (genvar g = 0; g < NUM_SENSORS; g++) begin : g_pin
    assign sensor_code[g*10+:10] = code_pin[g];
    assign sensor_toggle[g] = toggle_pin[g];

    always @(launches[g]) begin
      #(CODE_OFFSET) code_pin[g] <= code_due[g];
      #(TOGGLE_OFFSET - CODE_OFFSET) toggle_pin[g] <= toggle_due[g];
    end
  end

  initial begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      code_pin[s] = '0;
      toggle_pin[s] = 1'b0;
      code_due[s] = '0;
      toggle_due[s] = 1'b0;
      launches[s] = 0;
      code_sent[s] = 0;
      period[s] = 0;
      period_count[s] = 0;
      toggle_state[s] = 1'b0;
      last_toggle[s] = -1.0e9;
    end
    for (int z = 0; z < NUM_PLANES; z++) begin
      rc_temp[z] = ambient;
      rc_power[z] = 0.0;
      rc_r[z] = 0.5;
      rc_tau[z] = 4000.0;
    end
  end

  always @(posedge clk) begin
    if (last_edge >= 0.0) clk_period = $realtime - last_edge;
    last_edge = $realtime;
  end

  // SAMPLE LAUNCH
  function automatic bit may_toggle(input int s);
    return $realtime + TOGGLE_OFFSET >= last_toggle[s] + (SPACING - 0.1) * clk_period;
  endfunction

  function automatic int clamp_code(input int code);
    if (code < 0) return 0;
    if (code > 1023) return 1023;
    return code;
  endfunction

  // Code first, toggle 0.2 ns later, both driven by the sensor's own process
  // so the caller does not advance time.
  task automatic launch(input int s, input int code);
    bit [9:0] value;
    value = 10'(clamp_code(code));
    code_sent[s] = int'(value);
    toggle_state[s] = ~toggle_state[s];
    last_toggle[s] = $realtime + TOGGLE_OFFSET;
    period_count[s] = 0;
    code_due[s] = value;
    toggle_due[s] = toggle_state[s];
    launches[s]++;
  endtask

  task automatic send(input int s, input int code);
    while (!may_toggle(s)) @(posedge clk);
    launch(s, code);
  endtask

  task automatic send_range(input int first, input int count, input int code);
    bit ready;
    do begin
      ready = 1'b1;
      for (int s = first; s < first + count; s++) if (!may_toggle(s)) ready = 1'b0;
      if (!ready) @(posedge clk);
    end while (!ready);
    for (int s = first; s < first + count; s++) launch(s, code);
  endtask

  task automatic send_zone(input int z, input int code);
    send_range(z * SPZ, SPZ, code);
  endtask

  task automatic send_all(input int code);
    send_range(0, NUM_SENSORS, code);
  endtask

  function automatic int code_of(input int s);
    return code_sent[s];
  endfunction

  // PERIODIC RESEND
  task automatic set_periodic(input int s, input int period_cycles);
    period[s] = (period_cycles > 0) ? period_cycles : 0;
    period_count[s] = 0;
  endtask

  task automatic set_periodic_all(input int period_cycles);
    for (int s = 0; s < NUM_SENSORS; s++) set_periodic(s, period_cycles);
  endtask

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (period[s] > 0) begin
        if (period_count[s] < period[s]) period_count[s]++;
        if (period_count[s] >= period[s] && may_toggle(s))
          launch(s, rc_on ? rc_code_of(s / SPZ) : code_sent[s]);
      end
    end
  end

  // THERMAL RC DIE MODEL
  // Zones are independent first-order RC sections above the ambient.
  function automatic int rc_code_of(input int z);
    return clamp_code($rtoi(rc_temp[z] * 4.0 + 0.5));
  endfunction

  function automatic real rc_temp_of(input int z);
    return rc_temp[z];
  endfunction

  // Sensors that are idle when the model is enabled start at rc_period and
  // send their first sample at the next edge.
  task automatic rc_enable(input bit on);
    rc_on = on;
    if (on) begin
      for (int s = 0; s < NUM_SENSORS; s++) begin
        if (period[s] == 0) begin
          period[s] = rc_period;
          period_count[s] = rc_period;
        end
      end
    end
  endtask

  task automatic rc_set_power(input int z, input real watts);
    rc_power[z] = watts;
  endtask

  task automatic rc_set_temp(input int z, input real celsius);
    rc_temp[z] = celsius;
  endtask

  task automatic rc_set_params(input int z, input real r_c_per_w, input real tau_cycles);
    rc_r[z] = r_c_per_w;
    rc_tau[z] = (tau_cycles < 1.0) ? 1.0 : tau_cycles;
  endtask

  task automatic rc_set_period(input int cycles);
    rc_period = (cycles < SPACING) ? SPACING : cycles;
  endtask

  always @(posedge clk) begin
    if (rc_on) begin
      for (int z = 0; z < NUM_PLANES; z++)
        rc_temp[z] += (rc_power[z] * rc_r[z] + ambient - rc_temp[z]) / rc_tau[z];
    end
  end

endmodule
