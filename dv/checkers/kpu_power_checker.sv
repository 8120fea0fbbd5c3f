// Assertions of the power estimator, bound into every kpu_power.
module kpu_power_checker #(
    parameter integer NUM_CORES  = 128,
    parameter integer NUM_PLANES = 8
) (
    clk,
    rst_n,
    tick,
    activity,
    cfg_pwr_weight,
    cfg_short_shift,
    cfg_long_shift,
    cfg_leak_temp_base,
    cfg_leak_temp_shift,
    cfg_leak_vid_base,
    cfg_leak_vid_shift,
    cfg_leak_table,
    zone_max,
    zone_max_valid,
    plane_vid,
    window_total,
    window_valid,
    leak_total,
    leak_stage_valid,
    row_low_value,
    row_high_value,
    plane_value,
    pwr_short,
    pwr_long,
    pwr_valid,
    pwr_dynamic,
    pwr_leak
);

  // Only part of the shared header is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "kpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LEAK_SUM_W = LEAK_W + $clog2(NUM_PLANES);
  localparam integer PRODUCT_W = LEAK_W + TEMP_W + 2;
  localparam integer LEAK_STAGES = 9;
  localparam integer WINDOW_LATENCY = 6;  // tick cycle to window_valid
  localparam integer UPDATE_LATENCY = 9;  // tick cycle to pwr_valid
  localparam integer MIN_TICK_GAP = (NUM_PLANES + 5 > 8) ? NUM_PLANES + 5 : 8;  // exact from this gap
  localparam longint MAX_CYCLE_SUM = longint'(NUM_CORES) * ACT_CLASSES * 15 * 255;
  localparam longint MAX_WINDOW = MAX_CYCLE_SUM * 1024;
  localparam longint POWER_MAX = (longint'(1) << POWER_W) - 1;

  input wire clk;
  input wire rst_n;
  input wire tick;
  input wire [NUM_CORES*CORE_ACT_W-1:0] activity;
  input wire [ACT_CLASSES*WEIGHT_W-1:0] cfg_pwr_weight;
  input wire [3:0] cfg_short_shift;
  input wire [3:0] cfg_long_shift;
  input wire [TEMP_W-1:0] cfg_leak_temp_base;
  input wire [3:0] cfg_leak_temp_shift;
  input wire [VID_W-1:0] cfg_leak_vid_base;
  input wire [3:0] cfg_leak_vid_shift;
  input wire [LEAK_POINTS*LEAK_W-1:0] cfg_leak_table;
  input wire [NUM_PLANES*TEMP_W-1:0] zone_max;
  input wire [NUM_PLANES-1:0] zone_max_valid;
  input wire [NUM_PLANES*VID_W-1:0] plane_vid;
  input wire [31:0] window_total;
  input wire window_valid;
  input wire [LEAK_SUM_W-1:0] leak_total;
  input wire [LEAK_STAGES-1:0] leak_stage_valid;
  input wire signed [PRODUCT_W-1:0] row_low_value;
  input wire signed [PRODUCT_W-1:0] row_high_value;
  input wire signed [PRODUCT_W-1:0] plane_value;
  input wire [POWER_W-1:0] pwr_short;
  input wire [POWER_W-1:0] pwr_long;
  input wire pwr_valid;
  input wire [POWER_W-1:0] pwr_dynamic;
  input wire [POWER_W-1:0] pwr_leak;

  // BUILD LIMITS
  // The second adder stage sums at most eight groups of sixteen cores, and
  // the 32-bit window total must hold the longest window.
  if (NUM_CORES % 16 != 0 && NUM_CORES > 16) begin : g_bad_groups
    $error("kpu_power: %0d cores do not split into groups of 16", NUM_CORES);
  end
  if (NUM_CORES > 128) begin : g_wide_tree
    $error("kpu_power: more than eight core groups in one adder stage");
  end
  if (MAX_WINDOW >= (longint'(1) << 32)) begin : g_total_overflow
    $error("kpu_power: a window of %0d cores can overflow the 32-bit total", NUM_CORES);
  end

  // CHECK ENABLES
  // The history checks wait one cycle longer than they look back, because
  // the simulator evaluates disable iff on the updated count.
  bit armed;
  int unsigned run_cycles;

  initial begin
    armed = 1'b0;
    run_cycles = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
      run_cycles <= 0;
    end else if (armed && run_cycles < 1000) begin
      run_cycles <= run_cycles + 1;
    end
  end

  wire back_one = armed && (run_cycles >= 2);
  wire back_window = armed && (run_cycles >= WINDOW_LATENCY + 1);
  wire back_update = armed && (run_cycles >= UPDATE_LATENCY + 1);

  // REFERENCE MODEL
  // Unpipelined: every cycle's weighted activity is added in that cycle, and
  // the tick cycle closes the window. Leakage for the next window is formed
  // one cycle after the tick, with the configuration a commit at that tick
  // loads.
  function automatic longint cycle_power(input logic [NUM_CORES*CORE_ACT_W-1:0] act,
                                         input logic [ACT_CLASSES*WEIGHT_W-1:0] weights);
    longint total = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int k = 0; k < ACT_CLASSES; k++) begin
        total += longint'(act[core*CORE_ACT_W+k*ACT_W+:ACT_W]) * longint'(weights[k*WEIGHT_W+:WEIGHT_W]);
      end
    end
    return total;
  endfunction

  function automatic void grid_axis(input int code, input int base, input int shift, output int grid_cell,
                                    output int next, output int fraction);
    int excess = (code > base) ? code - base : 0;
    grid_cell = excess >> shift;
    fraction = excess % (1 << shift);
    if (grid_cell >= 7) begin
      grid_cell = 7;
      fraction = 0;
    end
    next = (grid_cell + 1 > 7) ? 7 : grid_cell + 1;
  endfunction

  function automatic int plane_leak(input int temp, input int vid);
    int col, col_next, temp_fraction, row, row_next, vid_fraction;
    int a, b, c, d, r0, r1;
    grid_axis(temp, int'(cfg_leak_temp_base), int'(cfg_leak_temp_shift), col, col_next, temp_fraction);
    grid_axis(vid, int'(cfg_leak_vid_base), int'(cfg_leak_vid_shift), row, row_next, vid_fraction);
    a = cfg_leak_table[(8*row+col)*LEAK_W+:LEAK_W];
    b = cfg_leak_table[(8*row+col_next)*LEAK_W+:LEAK_W];
    c = cfg_leak_table[(8*row_next+col)*LEAK_W+:LEAK_W];
    d = cfg_leak_table[(8*row_next+col_next)*LEAK_W+:LEAK_W];
    r0 = a + (((b - a) * temp_fraction) >>> cfg_leak_temp_shift);
    r1 = c + (((d - c) * temp_fraction) >>> cfg_leak_temp_shift);
    return r0 + (((r1 - r0) * vid_fraction) >>> cfg_leak_vid_shift);
  endfunction

  typedef struct {
    longint dynamic_total;
    longint leak;
    longint short_int;
    longint long_int;
  } window_t;

  longint ref_running;
  longint ref_leak;
  longint ref_short;
  longint ref_long;
  bit leak_pending;
  bit in_contract;
  int unsigned tick_gap;
  int sample_temp[NUM_PLANES];
  int sample_vid[NUM_PLANES];
  window_t closed_windows[$];
  window_t updates[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_running = 0;
      ref_leak = 0;
      ref_short = 0;
      ref_long = 0;
      leak_pending = 1'b0;
      in_contract = 1'b1;
      tick_gap = MIN_TICK_GAP;
      closed_windows.delete();
      updates.delete();
    end else if (armed) begin
      window_t window;
      longint power;

      if (leak_pending) begin
        ref_leak = 0;
        for (int plane = 0; plane < NUM_PLANES; plane++) begin
          ref_leak += plane_leak(sample_temp[plane], sample_vid[plane]);
        end
        leak_pending = 1'b0;
      end

      ref_running += cycle_power(activity, cfg_pwr_weight);
      if (tick_gap < MIN_TICK_GAP) tick_gap++;

      if (tick) begin
        if (tick_gap < MIN_TICK_GAP) in_contract = 1'b0;
        tick_gap = 0;

        power = (ref_running >> 8) + ref_leak;
        if (power > POWER_MAX) power = POWER_MAX;
        ref_short = ref_short + (((power << 8) - ref_short) >>> cfg_short_shift);
        ref_long = ref_long + (((power << 8) - ref_long) >>> cfg_long_shift);

        window.dynamic_total = ref_running;
        window.leak = ref_leak;
        window.short_int = ref_short >> 8;
        window.long_int = ref_long >> 8;
        closed_windows.push_back(window);
        updates.push_back(window);
        ref_running = 0;

        for (int plane = 0; plane < NUM_PLANES; plane++) begin
          sample_temp[plane] = zone_max_valid[plane] ? int'(zone_max[plane*TEMP_W+:TEMP_W]) : 1023;
          sample_vid[plane] = plane_vid[plane*VID_W+:VID_W];
        end
        leak_pending = 1'b1;
      end
    end
  end

  // WINDOW TOTALS AGAINST THE REFERENCE
  // The averages take the leakage one cycle before the window total, so it
  // must be final by then.
  logic [LEAK_SUM_W-1:0] leak_total_prev;

  always @(posedge clk) begin
    leak_total_prev <= leak_total;
  end

  always @(posedge clk) begin
    if (rst_n && armed && window_valid) begin
      if (closed_windows.size() == 0) begin
        $error("window total with no closed window in the reference");
      end else begin
        window_t expected;
        expected = closed_windows.pop_front();
        a_window_total :
        assert (longint'(window_total) == expected.dynamic_total)
        else $error("window total %0d, expected %0d", window_total, expected.dynamic_total);
        if (in_contract) begin
          a_window_leak :
          assert (longint'(leak_total_prev) == expected.leak && leak_total == leak_total_prev)
          else
            $error(
                "leakage %0d then %0d for the window, expected %0d",
                leak_total_prev,
                leak_total,
                expected.leak
            );
        end
      end
    end
  end

  // AVERAGES AGAINST THE REFERENCE
  always @(posedge clk) begin
    if (rst_n && armed && pwr_valid) begin
      if (updates.size() == 0) begin
        $error("pwr_valid with no window in the reference");
      end else begin
        window_t expected;
        expected = updates.pop_front();
        if (in_contract) begin
          a_short :
          assert (longint'(pwr_short) == expected.short_int)
          else $error("pwr_short %0d, expected %0d", pwr_short, expected.short_int);
          a_long :
          assert (longint'(pwr_long) == expected.long_int)
          else $error("pwr_long %0d, expected %0d", pwr_long, expected.long_int);
          a_window_dynamic :
          assert (longint'(pwr_dynamic) == (expected.dynamic_total >> 8))
          else $error("pwr_dynamic %0d, expected %0d", pwr_dynamic, expected.dynamic_total >> 8);
          a_window_leak_held :
          assert (longint'(pwr_leak) == expected.leak)
          else $error("pwr_leak %0d, expected %0d", pwr_leak, expected.leak);
        end
      end
    end
  end

  // TIMING
  a_window_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !back_window)
      window_valid == $past(tick, WINDOW_LATENCY))
  else $error("window_valid not %0d cycles after the tick", WINDOW_LATENCY);

  a_update_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !back_update)
      pwr_valid == $past(tick, UPDATE_LATENCY))
  else $error("pwr_valid not %0d cycles after the tick", UPDATE_LATENCY);

  a_averages_held :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one)
      !pwr_valid |-> (pwr_short == $past(pwr_short)) && (pwr_long == $past(pwr_long)))
  else $error("an average changed without pwr_valid");

  a_reset_values :
  assert property (@(posedge clk) disable iff (!armed)
      !rst_n |=> (pwr_short == '0) && (pwr_long == '0) && !pwr_valid && !window_valid && (leak_total == '0))
  else $error("power estimator outputs not cleared by reset");

  // INTERPOLATION RANGE
  // Every interpolated value lies between two table entries.
  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one)
      leak_stage_valid[3] |-> (row_low_value >= 0) && (row_low_value <= 65535) && (row_high_value >= 0) && (row_high_value <= 65535))
  else $error("row value out of 0..65535: %0d, %0d", row_low_value, row_high_value);

  a_plane_range :
  assert property (@(posedge clk) disable iff (!rst_n || !back_one)
      leak_stage_valid[7] |-> (plane_value >= 0) && (plane_value <= 65535))
  else $error("plane leakage out of 0..65535: %0d", plane_value);

endmodule

bind kpu_power kpu_power_checker #(
    .NUM_CORES (NUM_CORES),
    .NUM_PLANES(NUM_PLANES)
) u_power_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .tick               (tick),
    .activity           (activity),
    .cfg_pwr_weight     (cfg_pwr_weight),
    .cfg_short_shift    (cfg_short_shift),
    .cfg_long_shift     (cfg_long_shift),
    .cfg_leak_temp_base (cfg_leak_temp_base),
    .cfg_leak_temp_shift(cfg_leak_temp_shift),
    .cfg_leak_vid_base  (cfg_leak_vid_base),
    .cfg_leak_vid_shift (cfg_leak_vid_shift),
    .cfg_leak_table     (cfg_leak_table),
    .zone_max           (zone_max),
    .zone_max_valid     (zone_max_valid),
    .plane_vid          (plane_vid),
    .window_total       (window_total),
    .window_valid       (window_valid),
    .leak_total         (leak_total),
    .leak_stage_valid   (u_leak.stage_valid_reg),
    .row_low_value      (u_leak.row_low_value),
    .row_high_value     (u_leak.row_high_value),
    .plane_value        (u_leak.plane_value),
    .pwr_short          (pwr_short),
    .pwr_long           (pwr_long),
    .pwr_valid          (pwr_valid),
    .pwr_dynamic        (pwr_dynamic),
    .pwr_leak           (pwr_leak)
);
