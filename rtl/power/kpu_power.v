// Power estimator: dynamic and leakage power per tick window and their two averages.
module kpu_power #(
    parameter integer NUM_CORES  = 128,
    parameter integer NUM_PLANES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire tick,

    // core activity
    input wire [NUM_CORES*16-1:0] activity,

    // active configuration
    input wire [  31:0] cfg_pwr_weight,
    input wire [   3:0] cfg_short_shift,
    input wire [   3:0] cfg_long_shift,
    input wire [   9:0] cfg_leak_temp_base,
    input wire [   3:0] cfg_leak_temp_shift,
    input wire [   7:0] cfg_leak_vid_base,
    input wire [   3:0] cfg_leak_vid_shift,
    input wire [1023:0] cfg_leak_table,

    // zone temperatures and acknowledged VIDs
    input wire [NUM_PLANES*10-1:0] zone_max,
    input wire [   NUM_PLANES-1:0] zone_max_valid,
    input wire [ NUM_PLANES*8-1:0] plane_vid,

    // averages
    output wire [23:0] pwr_short,
    output wire [23:0] pwr_long,
    output wire        pwr_valid,

    // dynamic term and leakage of the window, valid with the averages
    output wire [23:0] pwr_dynamic,
    output wire [23:0] pwr_leak
);

  `include "kpu_defs.vh"

  localparam integer TOTAL_W = 32;
  localparam integer FRACTION_W = 8;
  localparam integer LEAK_SUM_W = LEAK_W + $clog2(NUM_PLANES);

  // DYNAMIC POWER
  // The eight fraction bits of D are dropped from the dynamic term.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TOTAL_W-1:0] window_total;
  /* verilator lint_on UNUSEDSIGNAL */
  wire window_valid;

  kpu_power_dynamic #(
      .NUM_CORES(NUM_CORES)
  ) u_dynamic (
      .clk           (clk),
      .rst_n         (rst_n),
      .tick          (tick),
      .activity      (activity),
      .cfg_pwr_weight(cfg_pwr_weight),
      .window_total  (window_total),
      .window_valid  (window_valid)
  );

  // LEAKAGE
  wire [LEAK_SUM_W-1:0] leak_total;

  kpu_power_leak #(
      .NUM_PLANES(NUM_PLANES)
  ) u_leak (
      .clk                (clk),
      .rst_n              (rst_n),
      .tick               (tick),
      .zone_max           (zone_max),
      .zone_max_valid     (zone_max_valid),
      .plane_vid          (plane_vid),
      .cfg_leak_temp_base (cfg_leak_temp_base),
      .cfg_leak_temp_shift(cfg_leak_temp_shift),
      .cfg_leak_vid_base  (cfg_leak_vid_base),
      .cfg_leak_vid_shift (cfg_leak_vid_shift),
      .cfg_leak_table     (cfg_leak_table),
      .leak_total         (leak_total)
  );

  // WINDOW SHIFTS
  // Taken in the tick cycle, before a commit at that tick loads new values,
  // so a window is averaged with the shifts that were active during it.
  reg [3:0] short_shift_reg;
  reg [3:0] long_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      short_shift_reg <= 4'd0;
      long_shift_reg  <= 4'd0;
    end else if (tick) begin
      short_shift_reg <= cfg_short_shift;
      long_shift_reg  <= cfg_long_shift;
    end
  end

  // CHIP POWER
  // The leakage of a window settles long before its dynamic total arrives,
  // so the overflow threshold is registered ahead and the saturating sum
  // folds into the first stage of the averages.
  wire [POWER_W-1:0] dynamic_power = window_total[TOTAL_W-1:FRACTION_W];
  wire [POWER_W-1:0] leak_power = {{(POWER_W - LEAK_SUM_W) {1'b0}}, leak_total};

  reg  [  POWER_W:0] headroom_reg;  // 2^24 minus the leakage

  always @(posedge clk) begin
    headroom_reg <= {1'b1, {POWER_W{1'b0}}} - {1'b0, leak_power};
  end

  wire power_overflow = {1'b0, dynamic_power} >= headroom_reg;

  // WINDOW TERMS
  // The leakage pass of the next window starts at the same tick, so the
  // window's leakage is kept here for the loops.
  reg [POWER_W-1:0] window_leak_reg;

  always @(posedge clk) begin
    if (window_valid) begin
      window_leak_reg <= leak_power;
    end
  end

  // AVERAGES
  kpu_power_ewma u_short (
      .clk           (clk),
      .rst_n         (rst_n),
      .dynamic_power (dynamic_power),
      .leak_power    (leak_power),
      .power_overflow(power_overflow),
      .power_valid   (window_valid),
      .shift         (short_shift_reg),
      .average       (pwr_short)
  );

  kpu_power_ewma u_long (
      .clk           (clk),
      .rst_n         (rst_n),
      .dynamic_power (dynamic_power),
      .leak_power    (leak_power),
      .power_overflow(power_overflow),
      .power_valid   (window_valid),
      .shift         (long_shift_reg),
      .average       (pwr_long)
  );

  // UPDATE PULSE
  // Matches the three stages of the averages.
  reg [2:0] update_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      update_reg <= 3'b000;
    end else begin
      update_reg <= {update_reg[1:0], window_valid};
    end
  end

  assign pwr_valid = update_reg[2];
  assign pwr_dynamic = dynamic_power;
  assign pwr_leak = window_leak_reg;

endmodule
