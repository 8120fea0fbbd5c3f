// Transaction-level model of the current limiter, with a double-precision
// copy of its sustained loop.

// One cycle of the current limiter's inputs, as they stand at a rising edge.
typedef struct {
  bit         rst_n;
  bit [79:0]  imon;
  bit [7:0]   imon_toggle;
  bit         tick;
  bit [7:0]   en;
  int         shift;
  bit         loop_en;
  int         limit;
  int         hyst;
  int         sustained;
  int         stale_ticks;
  int         kp;
  int         ki;
  int         backoff;
  int         r0;
  int         r15;
  bit [7:0]   held;
  bit [7:0]   raising;
  bit [63:0]  ratio_max;
} kpu_icc_in;

// The current limiter's outputs after a rising edge.
typedef struct {
  bit [7:0]  peak_cap_active;
  int        cap[8];
  bit [7:0]  cap_active;
  bit [7:0]  peak;
  bit [7:0]  valid;
  bit [7:0]  stale;
  int        sample[8];
  int        average[8];
  bit        status_peak_set;
  bit        status_stale_set;
  bit        status_floor_set;
  bit [7:0]  event_peak_assert;
  bit [7:0]  event_peak_release;
  bit [7:0]  event_stale;
  bit        run_busy;
} kpu_icc_out;

// Settings and plane inputs that a run keeps from its first cycle to its end.
typedef struct {
  int       shift;
  bit       loop_en;
  bit [7:0] en;
  int       sustained;
  int       kp, ki;
  int       r0, r15;
  bit [7:0] held;
  bit [7:0] usable;  // valid and not stale
  int       sample[8];
  real      sample_real[8];
} kpu_icc_run;

class kpu_icc_model;

  localparam int MAX_PLANES = 8;
  localparam int STALE_MAX = 65535;
  localparam longint AVG_MAX = (64'd1 << 18) - 1;

  int num_planes;

  // RUN SCHEDULE
  // A tick taken at edge E latches the run's settings at edge E + 1. Plane z
  // has its read-modify-write of the average and integrator at edge
  // E + slot_first + z * slot_stride, and every cap changes at edge
  // E + cap_lag. A tick at E + 1 to E + run_len is dropped.
  int run_len;
  int slot_first;
  int slot_stride;
  int cap_lag;

  // CAPTURE AND STALE STATE
  bit t_sync1[MAX_PLANES];
  bit t_sync2[MAX_PLANES];
  bit t_prev[MAX_PLANES];
  int t_fill;
  int sample_q[MAX_PLANES];
  bit valid_q[MAX_PLANES];
  int stale_count[MAX_PLANES];

  // STATE STAGE
  bit peak_q[MAX_PLANES];
  bit stale_q[MAX_PLANES];

  // SUSTAINED LOOP STATE
  longint avg[MAX_PLANES];       // 10.8
  longint integ[MAX_PLANES];     // 8.8
  longint p_last[MAX_PLANES];
  int out_next[MAX_PLANES];      // result of the run in progress
  bit floor_next;
  bit run_on;
  int run_age;                   // edges since the taken tick
  kpu_icc_run run;

  // DOUBLE-PRECISION COPY
  real avg_real[MAX_PLANES];
  real integ_real[MAX_PLANES];
  real p_last_real[MAX_PLANES];
  real out_real[MAX_PLANES];
  real out_real_next[MAX_PLANES];
  real sample_real[MAX_PLANES];  // what the copy's own plant reports
  bit use_real_samples;

  // COUNTS FOR THE TESTS
  int unsigned ticks_taken;
  int unsigned ticks_dropped;
  int unsigned peak_rises[MAX_PLANES];
  int unsigned floor_hits;
  int unsigned backoffs[MAX_PLANES];
  longint unsigned edges;

  kpu_icc_out out;

  function new(int num_planes, int run_len, int slot_first = 2, int slot_stride = 2,
               int cap_lag = -1);
    this.num_planes = num_planes;
    this.run_len = run_len;
    this.slot_first = slot_first;
    this.slot_stride = slot_stride;
    this.cap_lag = (cap_lag < 0) ? run_len : cap_lag;
    use_real_samples = 1'b0;
    reset();
  endfunction

  // RESET
  function void reset();
    for (int z = 0; z < MAX_PLANES; z++) begin
      t_sync1[z] = 1'b0;
      t_sync2[z] = 1'b0;
      t_prev[z] = 1'b0;
      sample_q[z] = 0;
      valid_q[z] = 1'b0;
      stale_count[z] = 0;
      peak_q[z] = 1'b0;
      stale_q[z] = 1'b0;
      avg[z] = 0;
      integ[z] = 0;
      p_last[z] = 0;
      out_next[z] = 0;
      avg_real[z] = 0.0;
      integ_real[z] = 0.0;
      p_last_real[z] = 0.0;
      out_real[z] = 0.0;
      out_real_next[z] = 0.0;
      out.cap[z] = 0;
      out.sample[z] = 0;
      out.average[z] = 0;
    end
    t_fill = 0;
    floor_next = 1'b0;
    run_on = 1'b0;
    run_age = 0;
    out.peak_cap_active = '0;
    out.cap_active = '0;
    out.peak = '0;
    out.valid = '0;
    out.stale = '0;
    out.status_peak_set = 1'b0;
    out.status_stale_set = 1'b0;
    out.status_floor_set = 1'b0;
    out.event_peak_assert = '0;
    out.event_peak_release = '0;
    out.event_stale = '0;
    out.run_busy = 1'b0;
  endfunction

  function void clear_counts();
    ticks_taken = 0;
    ticks_dropped = 0;
    floor_hits = 0;
    for (int z = 0; z < MAX_PLANES; z++) begin
      peak_rises[z] = 0;
      backoffs[z] = 0;
    end
  endfunction

  // ARITHMETIC HELPERS
  static function longint clampl(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  static function real clampr(real value, real low, real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Arithmetic shift right of a signed value, rounding toward minus infinity.
  static function longint asr(longint value, int amount);
    return value >>> amount;
  endfunction

  function bit loop_on(const ref kpu_icc_in in, input int z);
    return in.loop_en && in.en[z];
  endfunction

  // ONE EDGE
  function void step(const ref kpu_icc_in in);
    bit [7:0] peak_new, stale_new, rise, fall, stale_rise, backoff_due;
    bit take_tick;
    bit floor_now;
    edges++;

    if (!in.rst_n) begin
      reset();
      return;
    end

    out.status_floor_set = 1'b0;

    // STATE STAGE
    // Compares the held sample of the capture stage with the active fields,
    // so a committed LIMIT or HYST acts without a new sample.
    for (int z = 0; z < num_planes; z++) begin
      int release_level;
      release_level = in.limit - in.hyst;
      if (release_level < 0) release_level = 0;
      if (!valid_q[z]) peak_new[z] = 1'b0;
      else if (peak_q[z]) peak_new[z] = sample_q[z] >= release_level;
      else peak_new[z] = sample_q[z] >= in.limit;
      stale_new[z] = (in.stale_ticks != 0) && (stale_count[z] >= in.stale_ticks);
    end
    for (int z = num_planes; z < MAX_PLANES; z++) begin
      peak_new[z] = 1'b0;
      stale_new[z] = 1'b0;
    end
    rise = '0;
    fall = '0;
    stale_rise = '0;
    for (int z = 0; z < num_planes; z++) begin
      rise[z] = peak_new[z] && !peak_q[z];
      fall[z] = !peak_new[z] && peak_q[z];
      stale_rise[z] = stale_new[z] && !stale_q[z];
      if (rise[z]) peak_rises[z]++;
    end

    // RUN START AND DROPPED TICKS
    take_tick = in.tick && !run_on;
    if (in.tick && run_on) ticks_dropped++;

    // SUSTAINED LOOP
    // Disabled planes follow R15 in every cycle, enabled ones move only in
    // their run's slot and at a peak rise.
    for (int z = 0; z < num_planes; z++) begin
      if (!loop_on(in, z)) begin
        integ[z] = longint'(in.r15) << 8;
        p_last[z] = 0;
        integ_real[z] = real'(in.r15);
        p_last_real[z] = 0.0;
      end
    end

    floor_now = 1'b0;
    backoff_due = '0;
    for (int z = 0; z < num_planes; z++) backoff_due[z] = rise[z] && loop_on(in, z);
    if (run_on) begin
      run_age++;
      if (run_age == 1) latch_run(in);
      for (int z = 0; z < num_planes; z++) begin
        if (run_age == slot_first + z * slot_stride) begin
          if (run_plane(z, backoff_due[z], in)) floor_now = 1'b1;
          backoff_due[z] = 1'b0;
        end
      end
    end

    // Back-off outside the plane's slot
    for (int z = 0; z < num_planes; z++)
      if (backoff_due[z]) back_off(z, in);

    if (floor_now) floor_next = 1'b1;
    if (run_on && run_age == cap_lag) begin
      for (int z = 0; z < num_planes; z++) begin
        if (run.loop_en && run.en[z]) begin
          out.cap[z] = out_next[z];
          out_real[z] = out_real_next[z];
        end
      end
      out.status_floor_set = floor_next;
      if (floor_next) floor_hits++;
      floor_next = 1'b0;
    end
    for (int z = 0; z < num_planes; z++) begin
      if (!loop_on(in, z)) begin
        out.cap[z] = in.r15;
        out_real[z] = real'(in.r15);
      end
      out.cap_active[z] = out.cap[z] < in.r15;
    end
    if (run_on && run_age >= run_len) run_on = 1'b0;
    if (take_tick) begin
      run_on = 1'b1;
      run_age = 0;
      ticks_taken++;
    end
    out.run_busy = run_on;

    // CAPTURE STAGE AND STALE COUNT
    // The toggle level found at reset is not a sample, so no edge is taken
    // until every synchronizer stage holds a level from the pin.
    for (int z = 0; z < num_planes; z++) begin
      if (t_fill >= 3 && t_sync2[z] != t_prev[z]) begin
        sample_q[z] = int'(in.imon[z*10+:10]);
        valid_q[z] = 1'b1;
        stale_count[z] = 0;
      end else if (in.tick && stale_count[z] < STALE_MAX) begin
        stale_count[z]++;
      end
      t_prev[z] = t_sync2[z];
      t_sync2[z] = t_sync1[z];
      t_sync1[z] = in.imon_toggle[z];
    end
    if (t_fill < 3) t_fill++;

    // REGISTERED OUTPUTS
    for (int z = 0; z < num_planes; z++) begin
      peak_q[z] = peak_new[z];
      stale_q[z] = stale_new[z];
      out.peak[z] = peak_new[z];
      out.stale[z] = stale_new[z];
      out.peak_cap_active[z] = in.en[z] && (peak_new[z] || stale_new[z]);
      out.valid[z] = valid_q[z];
      out.sample[z] = sample_q[z];
      out.average[z] = int'(avg[z] >> 8);
    end
    out.event_peak_assert = rise;
    out.event_peak_release = fall;
    out.event_stale = stale_rise;
    out.status_peak_set = |out.event_peak_assert;
    out.status_stale_set = |stale_rise;
  endfunction

  function void latch_run(const ref kpu_icc_in in);
    run.shift = in.shift;
    run.loop_en = in.loop_en;
    run.en = in.en;
    run.sustained = in.sustained;
    run.kp = in.kp;
    run.ki = in.ki;
    run.r0 = in.r0;
    run.r15 = in.r15;
    for (int z = 0; z < MAX_PLANES; z++) begin
      run.held[z] = in.held[z] || in.raising[z];
      run.usable[z] = valid_q[z] && !stale_q[z];
      run.sample[z] = sample_q[z];
      run.sample_real[z] = use_real_samples ? sample_real[z] : real'(sample_q[z]);
    end
  endfunction

  // PEAK BACK-OFF
  function void back_off(int z, const ref kpu_icc_in in);
    longint top, lowered;
    top = longint'(in.ratio_max[z*8+:8]) - in.backoff;
    if (top < 0) top = 0;
    lowered = integ[z];
    if ((top << 8) < lowered) lowered = top << 8;
    if (lowered < (longint'(in.r0) << 8)) lowered = longint'(in.r0) << 8;
    integ[z] = lowered;
    if (real'(top) < integ_real[z]) integ_real[z] = real'(top);
    if (integ_real[z] < real'(in.r0)) integ_real[z] = real'(in.r0);
    backoffs[z]++;
  endfunction

  // ONE PLANE'S RUN
  // Returns whether the plane sits at the floor. A peak rise in the same
  // cycle leaves the lower of the run's integrator and the backed-off one.
  function bit run_plane(int z, bit rise, const ref kpu_icc_in in);
    longint err, p, raw, lo, hi;
    real err_r, p_r, raw_r;
    bit at_floor;
    bit loop;
    loop = run.loop_en && run.en[z];
    if (!run.en[z] || !run.usable[z]) begin
      if (loop) begin
        out_next[z] = out.cap[z];
        out_real_next[z] = out_real[z];
      end
      if (rise) back_off(z, in);
      return 1'b0;
    end

    // Average of every enabled plane with a fresh sample
    avg[z] = clampl(avg[z] + asr((longint'(run.sample[z]) << 8) - avg[z], run.shift), 0, AVG_MAX);
    avg_real[z] = avg_real[z] + (run.sample_real[z] - avg_real[z]) / real'(1 << run.shift);
    if (!loop) begin
      if (rise) back_off(z, in);
      return 1'b0;
    end

    // PI with the held rule
    err = longint'(run.sustained) - (avg[z] >> 8);
    p = longint'(run.kp) * err;
    if (run.held[z] && err > 0) p = p_last[z];
    else if (!run.held[z]) p_last[z] = p;
    raw = asr(integ[z] + p, 8);
    at_floor = raw < run.r0;
    out_next[z] = int'(clampl(raw, run.r0, run.r15));
    lo = longint'(run.r0) << 8;
    hi = longint'(run.r15) << 8;
    if (!(run.held[z] && err > 0)) integ[z] = clampl(integ[z] + longint'(run.ki) * err, lo, hi);
    if (rise) back_off(z, in);

    // Same loop in double precision
    err_r = real'(run.sustained) - avg_real[z];
    p_r = real'(run.kp) / 256.0 * err_r;
    if (run.held[z] && err_r > 0.0) p_r = p_last_real[z];
    else if (!run.held[z]) p_last_real[z] = p_r;
    raw_r = integ_real[z] + p_r;
    out_real_next[z] = clampr(raw_r, real'(run.r0), real'(run.r15));
    if (!(run.held[z] && err_r > 0.0))
      integ_real[z] = clampr(integ_real[z] + real'(run.ki) / 256.0 * err_r,
                             real'(run.r0), real'(run.r15));
    return at_floor;
  endfunction

endclass
