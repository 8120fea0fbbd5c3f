// Temperature sensor unit, from the sensor pins to the zone and chip thermal state.
module kpu_sensor #(
    parameter integer NUM_SENSORS = 64,
    parameter integer NUM_PLANES  = 8
) (
    clk,
    rst_n,
    tick,
    sensor_code,
    sensor_toggle,
    cfg_trip_en,
    cfg_loss_trip_en,
    cfg_t0,
    cfg_h0,
    cfg_t1,
    cfg_h1,
    cfg_trip,
    cfg_range_low,
    cfg_range_high,
    cfg_stale_ticks,
    cfg_trim,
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

  `include "kpu_defs.vh"

  localparam integer SENSORS_PER_ZONE = NUM_SENSORS / NUM_PLANES;

  input wire clk;
  input wire rst_n;
  input wire tick;

  // sensor channels
  input wire [NUM_SENSORS*TEMP_W-1:0] sensor_code;
  input wire [NUM_SENSORS-1:0] sensor_toggle;

  // active configuration
  input wire cfg_trip_en;
  input wire cfg_loss_trip_en;
  input wire [TEMP_W-1:0] cfg_t0;
  input wire [TEMP_W-1:0] cfg_h0;
  input wire [TEMP_W-1:0] cfg_t1;
  input wire [TEMP_W-1:0] cfg_h1;
  input wire [TEMP_W-1:0] cfg_trip;
  input wire [TEMP_W-1:0] cfg_range_low;
  input wire [TEMP_W-1:0] cfg_range_high;
  input wire [STALE_W-1:0] cfg_stale_ticks;
  input wire [NUM_SENSORS*TRIM_W-1:0] cfg_trim;

  // thermal state
  output wire [NUM_PLANES-1:0] zone_warm;
  output wire therm_hot;
  output wire thermtrip;
  output wire thermtrip_n;

  // maxima and per-sensor readings
  output wire [NUM_PLANES*TEMP_W-1:0] zone_max;
  output wire [NUM_PLANES-1:0] zone_max_valid;
  output wire [TEMP_W-1:0] chip_max;
  output wire chip_max_valid;
  output wire [NUM_SENSORS*TEMP_W-1:0] sensor_value;
  output wire [NUM_SENSORS-1:0] sensor_valid;
  output wire [NUM_SENSORS-1:0] sensor_stale;
  output wire [NUM_SENSORS-1:0] sensor_low;
  output wire [NUM_SENSORS-1:0] sensor_high;

  // event pulses
  output wire [NUM_PLANES-1:0] evt_zone_warm;
  output wire [NUM_PLANES-1:0] evt_zone_cool;
  output wire evt_hot_on;
  output wire evt_hot_off;
  output wire evt_thermtrip;
  output wire [NUM_SENSORS-1:0] evt_sensor_stale;
  output wire [NUM_SENSORS-1:0] evt_sensor_low;
  output wire [NUM_SENSORS-1:0] evt_sensor_high;

  genvar sensor;
  genvar zone;

  // RELEASE THRESHOLDS
  wire [TEMP_W-1:0] t0_release;
  wire [TEMP_W-1:0] t1_release;

  assign t0_release = (cfg_h0 > cfg_t0) ? {TEMP_W{1'b0}} : (cfg_t0 - cfg_h0);
  assign t1_release = (cfg_h1 > cfg_t1) ? {TEMP_W{1'b0}} : (cfg_t1 - cfg_h1);

  // SENSOR CHANNELS
  wire [NUM_SENSORS-1:0] warm_set;
  wire [NUM_SENSORS-1:0] warm_hold;
  wire [NUM_SENSORS-1:0] hot_set;
  wire [NUM_SENSORS-1:0] hot_hold;
  wire [NUM_SENSORS-1:0] trip_vote;

  generate
    for (sensor = 0; sensor < NUM_SENSORS; sensor = sensor + 1) begin : g_channel
      kpu_sensor_channel u_channel (
          .clk            (clk),
          .rst_n          (rst_n),
          .tick           (tick),
          .sensor_code    (sensor_code[sensor*TEMP_W+:TEMP_W]),
          .sensor_toggle  (sensor_toggle[sensor]),
          .cfg_trim       (cfg_trim[sensor*TRIM_W+:TRIM_W]),
          .cfg_range_low  (cfg_range_low),
          .cfg_range_high (cfg_range_high),
          .cfg_stale_ticks(cfg_stale_ticks),
          .cfg_t0         (cfg_t0),
          .cfg_t0_release (t0_release),
          .cfg_t1         (cfg_t1),
          .cfg_t1_release (t1_release),
          .cfg_trip       (cfg_trip),
          .value          (sensor_value[sensor*TEMP_W+:TEMP_W]),
          .valid          (sensor_valid[sensor]),
          .stale          (sensor_stale[sensor]),
          .low            (sensor_low[sensor]),
          .high           (sensor_high[sensor]),
          .warm_set       (warm_set[sensor]),
          .warm_hold      (warm_hold[sensor]),
          .hot_set        (hot_set[sensor]),
          .hot_hold       (hot_hold[sensor]),
          .trip_vote      (trip_vote[sensor]),
          .evt_stale      (evt_sensor_stale[sensor]),
          .evt_low        (evt_sensor_low[sensor]),
          .evt_high       (evt_sensor_high[sensor])
      );
    end
  endgenerate

  // ZONE STATE AND MAXIMA
  reg [NUM_PLANES-1:0] zone_warm_reg;
  reg [NUM_PLANES-1:0] evt_zone_warm_reg;
  reg [NUM_PLANES-1:0] evt_zone_cool_reg;
  reg [NUM_PLANES*TEMP_W-1:0] zone_max_reg;
  reg [NUM_PLANES-1:0] zone_max_valid_reg;
  wire [NUM_PLANES-1:0] zone_warm_next;
  wire [NUM_PLANES-1:0] zone_lost;
  wire [NUM_PLANES*TEMP_W-1:0] zone_max_next;
  wire [NUM_PLANES-1:0] zone_max_valid_next;

  generate
    for (zone = 0; zone < NUM_PLANES; zone = zone + 1) begin : g_zone
      localparam integer FIRST = zone * SENSORS_PER_ZONE;

      assign zone_warm_next[zone] = (|warm_set[FIRST+:SENSORS_PER_ZONE]) ||
                                    (zone_warm_reg[zone] && (|warm_hold[FIRST+:SENSORS_PER_ZONE]));
      assign zone_lost[zone] = ~|sensor_valid[FIRST+:SENSORS_PER_ZONE];

      kpu_sensor_max #(
          .NUM_INPUTS(SENSORS_PER_ZONE)
      ) u_zone_max (
          .in_value (sensor_value[FIRST*TEMP_W+:SENSORS_PER_ZONE*TEMP_W]),
          .in_valid (sensor_valid[FIRST+:SENSORS_PER_ZONE]),
          .max_value(zone_max_next[zone*TEMP_W+:TEMP_W]),
          .max_valid(zone_max_valid_next[zone])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      zone_warm_reg <= {NUM_PLANES{1'b0}};
      evt_zone_warm_reg <= {NUM_PLANES{1'b0}};
      evt_zone_cool_reg <= {NUM_PLANES{1'b0}};
      zone_max_reg <= {NUM_PLANES * TEMP_W{1'b0}};
      zone_max_valid_reg <= {NUM_PLANES{1'b0}};
    end else begin
      zone_warm_reg <= zone_warm_next;
      evt_zone_warm_reg <= zone_warm_next & ~zone_warm_reg;
      evt_zone_cool_reg <= ~zone_warm_next & zone_warm_reg;
      zone_max_reg <= zone_max_next;
      zone_max_valid_reg <= zone_max_valid_next;
    end
  end

  // CHIP HOT AND THERMTRIP
  reg  therm_hot_reg;
  reg  thermtrip_reg;
  reg  thermtrip_n_reg;
  reg  evt_hot_on_reg;
  reg  evt_hot_off_reg;
  reg  evt_thermtrip_reg;
  wire therm_hot_next;
  wire trip_two_votes;
  wire trip_request;
  wire thermtrip_next;

  kpu_sensor_vote #(
      .NUM_INPUTS(NUM_SENSORS)
  ) u_trip_vote (
      .votes    (trip_vote),
      .two_votes(trip_two_votes)
  );

  assign therm_hot_next = (|hot_set) || (therm_hot_reg && (|hot_hold));
  assign trip_request   = (cfg_trip_en && trip_two_votes) || (cfg_loss_trip_en && (|zone_lost));
  assign thermtrip_next = thermtrip_reg || trip_request;

  always @(posedge clk) begin
    if (!rst_n) begin
      therm_hot_reg <= 1'b0;
      thermtrip_reg <= 1'b0;
      thermtrip_n_reg <= 1'b1;
      evt_hot_on_reg <= 1'b0;
      evt_hot_off_reg <= 1'b0;
      evt_thermtrip_reg <= 1'b0;
    end else begin
      therm_hot_reg <= therm_hot_next;
      thermtrip_reg <= thermtrip_next;
      thermtrip_n_reg <= !thermtrip_reg;
      evt_hot_on_reg <= therm_hot_next && !therm_hot_reg;
      evt_hot_off_reg <= !therm_hot_next && therm_hot_reg;
      evt_thermtrip_reg <= thermtrip_next && !thermtrip_reg;
    end
  end

  // CHIP MAXIMUM
  reg [TEMP_W-1:0] chip_max_reg;
  reg chip_max_valid_reg;
  wire [TEMP_W-1:0] chip_max_next;
  wire chip_max_valid_next;

  kpu_sensor_max #(
      .NUM_INPUTS(NUM_PLANES)
  ) u_chip_max (
      .in_value (zone_max_reg),
      .in_valid (zone_max_valid_reg),
      .max_value(chip_max_next),
      .max_valid(chip_max_valid_next)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      chip_max_reg <= {TEMP_W{1'b0}};
      chip_max_valid_reg <= 1'b0;
    end else begin
      chip_max_reg <= chip_max_next;
      chip_max_valid_reg <= chip_max_valid_next;
    end
  end

  // OUTPUTS
  assign zone_warm = zone_warm_reg;
  assign therm_hot = therm_hot_reg;
  assign thermtrip = thermtrip_reg;
  assign thermtrip_n = thermtrip_n_reg;
  assign zone_max = zone_max_reg;
  assign zone_max_valid = zone_max_valid_reg;
  assign chip_max = chip_max_reg;
  assign chip_max_valid = chip_max_valid_reg;
  assign evt_zone_warm = evt_zone_warm_reg;
  assign evt_zone_cool = evt_zone_cool_reg;
  assign evt_hot_on = evt_hot_on_reg;
  assign evt_hot_off = evt_hot_off_reg;
  assign evt_thermtrip = evt_thermtrip_reg;

endmodule
