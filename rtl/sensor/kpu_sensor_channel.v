// One temperature sensor channel, from the toggle pin to the trimmed code and its flags.
module kpu_sensor_channel (
    clk,
    rst_n,
    tick,
    sensor_code,
    sensor_toggle,
    cfg_trim,
    cfg_range_low,
    cfg_range_high,
    cfg_stale_ticks,
    cfg_t0,
    cfg_t0_release,
    cfg_t1,
    cfg_t1_release,
    cfg_trip,
    value,
    valid,
    stale,
    low,
    high,
    warm_set,
    warm_hold,
    hot_set,
    hot_hold,
    trip_vote,
    evt_stale,
    evt_low,
    evt_high
);

  `include "kpu_defs.vh"

  localparam [TEMP_W-1:0] TEMP_FULL_SCALE = {TEMP_W{1'b1}};
  localparam [STALE_W-1:0] STALE_COUNT_MAX = {STALE_W{1'b1}};
  localparam integer SUM_W = TEMP_W + 2;  // sign and carry above the code

  input wire clk;
  input wire rst_n;
  input wire tick;
  input wire [TEMP_W-1:0] sensor_code;
  input wire sensor_toggle;
  input wire [TRIM_W-1:0] cfg_trim;
  input wire [TEMP_W-1:0] cfg_range_low;
  input wire [TEMP_W-1:0] cfg_range_high;
  input wire [STALE_W-1:0] cfg_stale_ticks;
  input wire [TEMP_W-1:0] cfg_t0;
  input wire [TEMP_W-1:0] cfg_t0_release;
  input wire [TEMP_W-1:0] cfg_t1;
  input wire [TEMP_W-1:0] cfg_t1_release;
  input wire [TEMP_W-1:0] cfg_trip;
  output wire [TEMP_W-1:0] value;
  output wire valid;
  output wire stale;
  output wire low;
  output wire high;
  output wire warm_set;
  output wire warm_hold;
  output wire hot_set;
  output wire hot_hold;
  output wire trip_vote;
  output wire evt_stale;
  output wire evt_low;
  output wire evt_high;

  // CAPTURE
  wire sample;
  wire sampled;
  wire [TEMP_W-1:0] code;

  kpu_capture #(
      .CODE_W(TEMP_W)
  ) u_capture (
      .clk      (clk),
      .rst_n    (rst_n),
      .code     (sensor_code),
      .toggle   (sensor_toggle),
      .sample   (sample),
      .sampled  (sampled),
      .code_held(code)
  );

  // TICKS SINCE LAST SAMPLE
  reg [STALE_W-1:0] stale_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_count_reg <= {STALE_W{1'b0}};
    end else if (sample) begin
      stale_count_reg <= {STALE_W{1'b0}};
    end else if (tick && (stale_count_reg != STALE_COUNT_MAX)) begin
      stale_count_reg <= stale_count_reg + 1'b1;
    end
  end

  // TRIM AND RANGE
  wire [SUM_W-1:0] trim_offset;
  wire [SUM_W-1:0] trim_sum;
  wire trim_under;
  wire trim_over;
  wire [TEMP_W-1:0] trimmed;
  wire below_range;
  wire above_range;
  wire [TEMP_W-1:0] clamped;
  wire stale_next;
  wire valid_next;

  assign trim_offset = {{(SUM_W - TRIM_W) {cfg_trim[TRIM_W-1]}}, cfg_trim};
  assign trim_sum = {2'b00, code} + trim_offset;
  assign trim_under = trim_sum[SUM_W-1];
  assign trim_over = !trim_under && trim_sum[TEMP_W];
  assign trimmed = trim_under ? {TEMP_W{1'b0}} : trim_over ? TEMP_FULL_SCALE : trim_sum[TEMP_W-1:0];

  assign below_range = sampled && (trimmed < cfg_range_low);
  assign above_range = sampled && (trimmed > cfg_range_high) && !below_range;
  assign clamped = above_range ? TEMP_FULL_SCALE : trimmed;

  assign stale_next = (cfg_stale_ticks != {STALE_W{1'b0}}) && (stale_count_reg >= cfg_stale_ticks);
  assign valid_next = sampled && !stale_next && !below_range;

  // TRIM STAGE REGISTERS
  reg [TEMP_W-1:0] value_reg;
  reg valid_reg;
  reg stale_reg;
  reg low_reg;
  reg high_reg;
  reg warm_set_reg;
  reg warm_hold_reg;
  reg hot_set_reg;
  reg hot_hold_reg;
  reg trip_vote_reg;
  reg evt_stale_reg;
  reg evt_low_reg;
  reg evt_high_reg;

  // Threshold compares are registered here per sensor so that the zone and
  // chip decisions in the next stage are plain OR trees.
  always @(posedge clk) begin
    if (!rst_n) begin
      value_reg <= {TEMP_W{1'b0}};
      valid_reg <= 1'b0;
      stale_reg <= 1'b0;
      low_reg <= 1'b0;
      high_reg <= 1'b0;
      warm_set_reg <= 1'b0;
      warm_hold_reg <= 1'b0;
      hot_set_reg <= 1'b0;
      hot_hold_reg <= 1'b0;
      trip_vote_reg <= 1'b0;
      evt_stale_reg <= 1'b0;
      evt_low_reg <= 1'b0;
      evt_high_reg <= 1'b0;
    end else begin
      value_reg <= clamped;
      valid_reg <= valid_next;
      stale_reg <= stale_next;
      low_reg <= below_range;
      high_reg <= above_range;
      warm_set_reg <= valid_next && (clamped >= cfg_t0);
      warm_hold_reg <= valid_next && (clamped >= cfg_t0_release);
      hot_set_reg <= valid_next && (clamped >= cfg_t1);
      hot_hold_reg <= valid_next && (clamped >= cfg_t1_release);
      trip_vote_reg <= valid_next && (clamped >= cfg_trip);
      evt_stale_reg <= stale_next && !stale_reg;
      evt_low_reg <= below_range && !low_reg;
      evt_high_reg <= above_range && !high_reg;
    end
  end

  assign value = value_reg;
  assign valid = valid_reg;
  assign stale = stale_reg;
  assign low = low_reg;
  assign high = high_reg;
  assign warm_set = warm_set_reg;
  assign warm_hold = warm_hold_reg;
  assign hot_set = hot_set_reg;
  assign hot_hold = hot_hold_reg;
  assign trip_vote = trip_vote_reg;
  assign evt_stale = evt_stale_reg;
  assign evt_low = evt_low_reg;
  assign evt_high = evt_high_reg;

endmodule
