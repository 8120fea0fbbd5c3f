// Assertions of the temperature sensor unit, bound into every kpu_sensor.
module kpu_sensor_checker #(
    parameter integer NUM_SENSORS = 64,
    parameter integer NUM_PLANES  = 8
) (
    clk,
    rst_n,
    cfg_trip_en,
    cfg_loss_trip_en,
    cfg_t0,
    cfg_h0,
    cfg_t1,
    cfg_h1,
    cfg_trip,
    zone_warm,
    therm_hot,
    thermtrip,
    thermtrip_n,
    zone_max,
    zone_max_valid,
    chip_max,
    chip_max_valid,
    sensor_value,
    sensor_valid,
    sensor_stale,
    sensor_low,
    sensor_high,
    evt_zone_warm,
    evt_zone_cool,
    evt_hot_on,
    evt_hot_off,
    evt_thermtrip,
    evt_sensor_stale,
    evt_sensor_low,
    evt_sensor_high
);

  // Only part of the shared header is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "kpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SENSORS_PER_ZONE = NUM_SENSORS / NUM_PLANES;
  localparam integer MAX_TREE_INPUTS = 8;
  localparam [TEMP_W-1:0] TEMP_FULL_SCALE = {TEMP_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire cfg_trip_en;
  input wire cfg_loss_trip_en;
  input wire [TEMP_W-1:0] cfg_t0;
  input wire [TEMP_W-1:0] cfg_h0;
  input wire [TEMP_W-1:0] cfg_t1;
  input wire [TEMP_W-1:0] cfg_h1;
  input wire [TEMP_W-1:0] cfg_trip;
  input wire [NUM_PLANES-1:0] zone_warm;
  input wire therm_hot;
  input wire thermtrip;
  input wire thermtrip_n;
  input wire [NUM_PLANES*TEMP_W-1:0] zone_max;
  input wire [NUM_PLANES-1:0] zone_max_valid;
  input wire [TEMP_W-1:0] chip_max;
  input wire chip_max_valid;
  input wire [NUM_SENSORS*TEMP_W-1:0] sensor_value;
  input wire [NUM_SENSORS-1:0] sensor_valid;
  input wire [NUM_SENSORS-1:0] sensor_stale;
  input wire [NUM_SENSORS-1:0] sensor_low;
  input wire [NUM_SENSORS-1:0] sensor_high;
  input wire [NUM_PLANES-1:0] evt_zone_warm;
  input wire [NUM_PLANES-1:0] evt_zone_cool;
  input wire evt_hot_on;
  input wire evt_hot_off;
  input wire evt_thermtrip;
  input wire [NUM_SENSORS-1:0] evt_sensor_stale;
  input wire [NUM_SENSORS-1:0] evt_sensor_low;
  input wire [NUM_SENSORS-1:0] evt_sensor_high;

  // BUILD LIMITS
  // The zone and chip maxima are single-stage trees, so a wider build must
  // split them before it can close timing.
  if (NUM_SENSORS % NUM_PLANES != 0) begin : g_bad_zone_split
    $error("kpu_sensor: %0d sensors do not divide into %0d zones", NUM_SENSORS, NUM_PLANES);
  end
  if (SENSORS_PER_ZONE > MAX_TREE_INPUTS || NUM_PLANES > MAX_TREE_INPUTS) begin : g_wide_tree
    $error("kpu_sensor: maximum tree wider than %0d inputs", MAX_TREE_INPUTS);
  end

  // CHECK ENABLES
  // Checks start once a reset has been seen. Those that look back one or two
  // cycles also wait until that many cycles have passed out of reset.
  bit armed;
  bit [1:0] run_cycles;

  initial begin
    armed = 1'b0;
    run_cycles = 2'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
      run_cycles <= 2'd0;
    end else if (armed && run_cycles != 2'd3) begin
      run_cycles <= run_cycles + 2'd1;
    end
  end

  // One cycle later than the history needs, because the simulator evaluates
  // disable iff on the updated count in the cycle the count moves.
  wire back_one = armed && (run_cycles >= 2'd2);
  wire back_two = armed && (run_cycles >= 2'd3);

  // THRESHOLDS OF THE TRIM STAGE
  // Per-sensor compares are registered with the readings, so a threshold
  // loaded at commit meets readings one cycle later than the enables do.
  logic [TEMP_W-1:0] trim_t0;
  logic [TEMP_W-1:0] trim_h0;
  logic [TEMP_W-1:0] trim_t1;
  logic [TEMP_W-1:0] trim_h1;
  logic [TEMP_W-1:0] trim_trip;

  always @(posedge clk) begin
    trim_t0   <= cfg_t0;
    trim_h0   <= cfg_h0;
    trim_t1   <= cfg_t1;
    trim_h1   <= cfg_h1;
    trim_trip <= cfg_trip;
  end

  // REFERENCE FROM THE SENSOR READINGS
  logic [TEMP_W-1:0] t0_release;
  logic [TEMP_W-1:0] t1_release;
  logic [NUM_PLANES-1:0] ref_zone_set;
  logic [NUM_PLANES-1:0] ref_zone_hold;
  logic [NUM_PLANES-1:0] ref_zone_lost;
  logic [NUM_PLANES*TEMP_W-1:0] ref_zone_max;
  logic [NUM_PLANES-1:0] ref_zone_valid;
  logic ref_hot_set;
  logic ref_hot_hold;
  logic [TEMP_W-1:0] ref_chip_max;
  logic ref_chip_valid;
  int unsigned ref_trip_votes;
  logic ref_trip_cause;

  always_comb begin
    logic [TEMP_W-1:0] reading;
    int zone;

    t0_release = (trim_h0 > trim_t0) ? '0 : trim_t0 - trim_h0;
    t1_release = (trim_h1 > trim_t1) ? '0 : trim_t1 - trim_h1;
    ref_zone_set = '0;
    ref_zone_hold = '0;
    ref_zone_lost = '1;
    ref_zone_max = '0;
    ref_zone_valid = '0;
    ref_hot_set = 1'b0;
    ref_hot_hold = 1'b0;
    ref_chip_max = '0;
    ref_chip_valid = 1'b0;
    ref_trip_votes = 0;

    for (int s = 0; s < NUM_SENSORS; s++) begin
      reading = sensor_value[s*TEMP_W+:TEMP_W];
      zone = s / SENSORS_PER_ZONE;
      if (sensor_valid[s]) begin
        ref_zone_lost[zone]  = 1'b0;
        ref_zone_valid[zone] = 1'b1;
        if (reading >= trim_t0) ref_zone_set[zone] = 1'b1;
        if (reading >= t0_release) ref_zone_hold[zone] = 1'b1;
        if (reading >= trim_t1) ref_hot_set = 1'b1;
        if (reading >= t1_release) ref_hot_hold = 1'b1;
        if (reading >= trim_trip) ref_trip_votes++;
        if (reading > ref_zone_max[zone*TEMP_W+:TEMP_W])
          ref_zone_max[zone*TEMP_W+:TEMP_W] = reading;
        if (reading > ref_chip_max) ref_chip_max = reading;
        ref_chip_valid = 1'b1;
      end
    end

    ref_trip_cause = (cfg_trip_en && ref_trip_votes >= 2) || (cfg_loss_trip_en && |ref_zone_lost);
  end

  // THERMTRIP
  a_thermtrip_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) thermtrip |=> thermtrip)
  else $error("thermtrip fell without a reset");

  a_thermtrip_pin :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one) thermtrip_n == !$past(
      thermtrip
  ))
  else $error("thermtrip_n is not the inverse of the latch one cycle earlier");

  a_thermtrip_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> thermtrip_n && !thermtrip)
  else $error("thermtrip not clear after reset");

  a_thermtrip_sets :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one) $past(
      ref_trip_cause
  ) |-> thermtrip)
  else $error("thermtrip did not latch on a trip condition");

  a_thermtrip_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one) thermtrip && !$past(
      thermtrip
  ) |-> $past(
      ref_trip_cause
  ))
  else $error("thermtrip latched with no trip condition");

  // CHIP HOT
  a_hot_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one) therm_hot |-> $past(
      ref_hot_hold
  ))
  else $error("therm_hot high with no valid sensor at T1 - H1 or above");

  a_hot_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one) therm_hot == ($past(
      ref_hot_set
  ) || ($past(
      therm_hot
  ) && $past(
      ref_hot_hold
  ))))
  else $error("therm_hot does not follow the threshold 1 rule");

  // ZONES
  a_zone_warm_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one) zone_warm == ($past(
      ref_zone_set
  ) | ($past(
      zone_warm
  ) & $past(
      ref_zone_hold
  ))))
  else $error("zone_warm does not follow the threshold 0 rule");

  a_zone_max :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one) zone_max == $past(
      ref_zone_max
  ) && zone_max_valid == $past(
      ref_zone_valid
  ))
  else $error("zone maximum is not the maximum of the valid sensors");

  a_chip_max :
  assert property (@(posedge clk) disable iff (!rst_n || !back_two) chip_max == $past(
      ref_chip_max, 2
  ) && chip_max_valid == $past(
      ref_chip_valid, 2
  ))
  else $error("chip maximum is not the maximum of the valid sensors");

  // EVENT PULSES
  a_evt_zone :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one)
      evt_zone_warm == (zone_warm & ~$past(
      zone_warm
  )) && evt_zone_cool == (~zone_warm & $past(
      zone_warm
  )))
  else $error("zone event does not match a zone_warm edge");

  a_evt_chip :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one)
      evt_hot_on == (therm_hot && !$past(
      therm_hot
  )) && evt_hot_off == (!therm_hot && $past(
      therm_hot
  )) && evt_thermtrip == (thermtrip && !$past(
      thermtrip
  )))
  else $error("chip event does not match an edge of its state");

  a_evt_sensor :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one)
      evt_sensor_stale == (sensor_stale & ~$past(
      sensor_stale
  )) && evt_sensor_low == (sensor_low & ~$past(
      sensor_low
  )) && evt_sensor_high == (sensor_high & ~$past(
      sensor_high
  )))
  else $error("sensor event does not match a flag edge");

  // SENSOR FLAGS
  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_sensor
    a_high_stays_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        sensor_high[s] && !sensor_stale[s] |->
        sensor_valid[s] && sensor_value[s*TEMP_W+:TEMP_W] == TEMP_FULL_SCALE)
    else $error("sensor %0d above range is not valid at full scale", s);

    a_low_over_high :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        sensor_low[s] |-> !sensor_high[s])
    else $error("sensor %0d flagged both low and high", s);

    a_invalid_when_flagged :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        sensor_stale[s] || sensor_low[s] |-> !sensor_valid[s])
    else $error("sensor %0d valid while stale or low", s);
  end

endmodule

bind kpu_sensor kpu_sensor_checker #(
    .NUM_SENSORS(NUM_SENSORS),
    .NUM_PLANES (NUM_PLANES)
) u_sensor_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_trip_en     (cfg_trip_en),
    .cfg_loss_trip_en(cfg_loss_trip_en),
    .cfg_t0          (cfg_t0),
    .cfg_h0          (cfg_h0),
    .cfg_t1          (cfg_t1),
    .cfg_h1          (cfg_h1),
    .cfg_trip        (cfg_trip),
    .zone_warm       (zone_warm),
    .therm_hot       (therm_hot),
    .thermtrip       (thermtrip),
    .thermtrip_n     (thermtrip_n),
    .zone_max        (zone_max),
    .zone_max_valid  (zone_max_valid),
    .chip_max        (chip_max),
    .chip_max_valid  (chip_max_valid),
    .sensor_value    (sensor_value),
    .sensor_valid    (sensor_valid),
    .sensor_stale    (sensor_stale),
    .sensor_low      (sensor_low),
    .sensor_high     (sensor_high),
    .evt_zone_warm   (evt_zone_warm),
    .evt_zone_cool   (evt_zone_cool),
    .evt_hot_on      (evt_hot_on),
    .evt_hot_off     (evt_hot_off),
    .evt_thermtrip   (evt_thermtrip),
    .evt_sensor_stale(evt_sensor_stale),
    .evt_sensor_low  (evt_sensor_low),
    .evt_sensor_high (evt_sensor_high)
);
