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
  bit [7:0]   brake_caught_up;  // caught up under the brake
  int         brake_ratio;      // P
  bit [63:0]  ratio_max;
} kpu_icc_in;

// The current limiter's outputs after a rising edge.
typedef struct {
  bit [7:0]  peak_cap_active;
  bit [7:0]  peak_event;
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

// Settings and plane flags that a run copies in its cycle 1, and the table
// ratios that it copies in cycle 2.
typedef struct {
  int       shift;
  bit       loop_en;
  bit [7:0] en;
  int       sustained;
  int       kp, ki;
  int       r0, r15;
  int       brake_ratio;  // P
  bit [7:0] held;       // held plane
  bit [7:0] backed;     // back-off flag
  bit [7:0] valid;
  bit [7:0] stale;
  bit [7:0] eligible;
  int       sample[8];
  real      sample_real[8];
} kpu_icc_run;

class kpu_icc_model;

  localparam int MAX_PLANES = 8;
  localparam int STALE_MAX = 65535;
  localparam longint AVG_MAX = (64'd1 << 18) - 1;
  localparam int RESET_RATIO = 8;  // R15 of the reset table

  // Rows of the run table
  localparam int ROW_OFF = 0;     // loop not enabled
  localparam int ROW_FROZEN = 1;  // enabled loop, invalid or stale
  localparam int ROW_HELD = 2;
  localparam int ROW_RUN = 3;

  int num_planes;
  int run_len;  // RL, 2 * NUM_PLANES + 6

  // CAPTURE AND STALE STATE
  bit t_sync1[MAX_PLANES];
  bit t_sync2[MAX_PLANES];
  bit t_prev[MAX_PLANES];
  int t_fill;
  int sample_q[MAX_PLANES];
  bit sampled_q[MAX_PLANES];
  bit eligible_q[MAX_PLANES];
  bit free_interval[MAX_PLANES];  // no hold, raise or stale flag since the last capture
  int stale_count[MAX_PLANES];

  // STATE STAGE
  bit peak_q[MAX_PLANES];
  bit stale_q[MAX_PLANES];
  bit rise_q[MAX_PLANES];  // the peak state was clear in the cycle before

  // BACK-OFF INPUTS OF THE CYCLE BEFORE
  int amax_q[MAX_PLANES];
  int backoff_q;
  bit backoff_flag[MAX_PLANES];  // no eligible capture since the last back-off

  // SUSTAINED LOOP STATE
  longint avg[MAX_PLANES];     // 10.8
  longint integ[MAX_PLANES];   // 8.8
  int r0_latest;
  bit run_on;
  int run_age;                 // cycle of the run, the tick cycle being 0
  kpu_icc_run run;
  int row[MAX_PLANES];
  longint result[MAX_PLANES];  // integrator that the run writes
  int u_next[MAX_PLANES];
  bit backoff_seen[MAX_PLANES];
  bit backoff_unread[MAX_PLANES];  // back-off since the run's integrator read
  bit writes[MAX_PLANES];          // the run writes the integrator and u
  bit after_off[MAX_PLANES];       // the last run found the loop not enabled
  int u_r15;                       // R15 of the last run that judged u
  bit floor_next;

  // DOUBLE-PRECISION COPY
  real avg_real[MAX_PLANES];
  real integ_real[MAX_PLANES];
  real result_real[MAX_PLANES];
  real out_real[MAX_PLANES];
  real u_real_next[MAX_PLANES];
  real sample_real[MAX_PLANES];  // what the copy's own plant reports
  bit use_real_samples;

  // COUNTS FOR THE TESTS
  int unsigned ticks_taken;
  int unsigned ticks_dropped;
  int unsigned peak_rises[MAX_PLANES];
  int unsigned floor_hits;
  int unsigned backoffs[MAX_PLANES];
  int unsigned runs_done;

  kpu_icc_out out;

  function new(int num_planes);
    this.num_planes = num_planes;
    run_len = 2 * num_planes + 6;
    use_real_samples = 1'b0;
    for (int z = 0; z < MAX_PLANES; z++) sample_real[z] = 0.0;
    clear_counts();
    reset();
  endfunction

  // RESET
  function void reset();
    for (int z = 0; z < MAX_PLANES; z++) begin
      t_sync1[z] = 1'b0;
      t_sync2[z] = 1'b0;
      t_prev[z] = 1'b0;
      sample_q[z] = 0;
      sampled_q[z] = 1'b0;
      eligible_q[z] = 1'b0;
      free_interval[z] = 1'b1;
      stale_count[z] = 0;
      peak_q[z] = 1'b0;
      stale_q[z] = 1'b0;
      rise_q[z] = 1'b0;
      amax_q[z] = 0;
      backoff_flag[z] = 1'b0;
      avg[z] = 0;
      integ[z] = longint'(RESET_RATIO) << 8;
      row[z] = ROW_FROZEN;
      result[z] = 0;
      u_next[z] = RESET_RATIO;
      backoff_seen[z] = 1'b0;
      backoff_unread[z] = 1'b0;
      writes[z] = 1'b0;
      after_off[z] = 1'b1;
      avg_real[z] = 0.0;
      integ_real[z] = real'(RESET_RATIO);
      result_real[z] = 0.0;
      out_real[z] = real'(RESET_RATIO);
      u_real_next[z] = real'(RESET_RATIO);
      out.cap[z] = RESET_RATIO;
      out.sample[z] = 0;
      out.average[z] = 0;
    end
    t_fill = 0;
    backoff_q = 0;
    r0_latest = RESET_RATIO;
    u_r15 = RESET_RATIO;
    run_on = 1'b0;
    run_age = 0;
    floor_next = 1'b0;
    out.peak_cap_active = '0;
    out.peak_event = '0;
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
    runs_done = 0;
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

  // ONE EDGE
  // Takes the inputs of cycle k with the registers of cycle k, and leaves
  // the registers and outputs of cycle k + 1.
  function void step(const ref kpu_icc_in in);
    bit [7:0] peak_new, stale_new, rise, fall, stale_rise;
    bit [7:0] held_plane;
    bit [7:0] backed_now;
    bit take_tick;

    if (!in.rst_n) begin
      reset();
      return;
    end

    held_plane = in.held | in.raising;

    // STATE STAGE
    peak_new = '0;
    stale_new = '0;
    for (int z = 0; z < num_planes; z++) begin
      int release_level;
      release_level = in.limit - in.hyst;
      if (release_level < 0) release_level = 0;
      if (!sampled_q[z]) peak_new[z] = 1'b0;
      else if (sample_q[z] >= in.limit) peak_new[z] = 1'b1;
      else if (sample_q[z] < release_level) peak_new[z] = 1'b0;
      else peak_new[z] = peak_q[z];
      stale_new[z] = (in.stale_ticks != 0) && (stale_count[z] >= in.stale_ticks);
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

    // RUN STEPS
    take_tick = in.tick && !run_on;
    if (in.tick && run_on) ticks_dropped++;
    if (run_on) begin
      run_age++;
      run_cycle(in, held_plane);
    end

    // PEAK BACK-OFF
    // In the first cycle with the peak state set, on the integrator of
    // that cycle, unless the plane is raising or held in that cycle. A plane
    // caught up under the brake still backs off. The ceiling takes Amax and
    // BACKOFF as they were one cycle earlier.
    backed_now = '0;
    for (int z = 0; z < num_planes; z++)
      if (rise_q[z] && in.en[z] && in.loop_en && !stale_q[z] && !in.raising[z] &&
          (!in.held[z] || in.brake_caught_up[z])) begin
        back_off(z);
        backed_now[z] = 1'b1;
      end
    for (int z = 0; z < num_planes; z++) amax_q[z] = int'(in.ratio_max[z*8+:8]);
    backoff_q = in.backoff;

    // INTEGRATOR WRITE AND OUTPUTS OF THE RUN
    if (run_on) begin
      for (int z = 0; z < num_planes; z++) begin
        if (run_age == 8 + 2 * z && writes[z]) begin
          if (!(backoff_seen[z] && integ[z] < result[z])) integ[z] = result[z];
          if (!(backoff_seen[z] && integ_real[z] < result_real[z])) integ_real[z] = result_real[z];
        end
        if (run_age == 8 + 2 * z) backoff_seen[z] = 1'b0;
      end
      if (run_age == run_len) begin
        for (int z = 0; z < num_planes; z++) begin
          if (writes[z]) begin
            if (!(backoff_unread[z] && out.cap[z] < u_next[z])) out.cap[z] = u_next[z];
            if (!(backoff_unread[z] && out_real[z] < u_real_next[z]))
              out_real[z] = u_real_next[z];
          end
          out.cap_active[z] = out.cap[z] < run.r15;
          backoff_unread[z] = 1'b0;
          after_off[z] = row[z] == ROW_OFF;
        end
        out.status_floor_set = floor_next;
        if (floor_next) floor_hits++;
        floor_next = 1'b0;
        run_on = 1'b0;
        runs_done++;
      end else begin
        out.status_floor_set = 1'b0;
      end
    end else begin
      out.status_floor_set = 1'b0;
    end
    if (take_tick) begin
      run_on = 1'b1;
      run_age = 0;
      ticks_taken++;
    end
    out.run_busy = run_on;

    // CAPTURE STAGE AND STALE COUNT
    // The toggle level found at reset is not a sample, so no edge is taken
    // until every synchronizer stage holds a level from the pin.
    // Eligibility takes every cycle from the one after the previous capture
    // (the first after reset) up to the capture. An eligible capture clears
    // the back-off flag, but a back-off in the same cycle sets it.
    for (int z = 0; z < num_planes; z++) begin
      bit sampled_before, free_through;
      sampled_before = sampled_q[z];
      free_through = free_interval[z] && !held_plane[z] && !stale_q[z];
      if (t_fill >= 3 && t_sync2[z] != t_prev[z]) begin
        sample_q[z] = int'(in.imon[z*10+:10]);
        sampled_q[z] = 1'b1;
        eligible_q[z] = free_through;
        if (free_through && !backed_now[z]) backoff_flag[z] = 1'b0;
        free_interval[z] = 1'b1;
        stale_count[z] = 0;
      end else begin
        free_interval[z] = free_through;
        if (in.tick && stale_count[z] < STALE_MAX) stale_count[z]++;
      end
      t_prev[z] = t_sync2[z];
      t_sync2[z] = t_sync1[z];
      t_sync1[z] = in.imon_toggle[z];
      out.valid[z] = sampled_before && !stale_new[z];
      out.sample[z] = sample_q[z];
    end
    if (t_fill < 3) t_fill++;

    // REGISTERED STATE AND PULSES
    for (int z = 0; z < num_planes; z++) begin
      peak_q[z] = peak_new[z];
      stale_q[z] = stale_new[z];
      rise_q[z] = rise[z];
      out.peak[z] = peak_new[z];
      out.stale[z] = stale_new[z];
      out.peak_cap_active[z] = in.en[z] && (peak_new[z] || stale_new[z]);
      out.peak_event[z] = in.en[z] && peak_new[z] && !stale_new[z];
    end
    out.event_peak_assert = rise;
    out.event_peak_release = fall;
    out.event_stale = stale_rise;
    out.status_peak_set = |rise;
    out.status_stale_set = |stale_rise;
  endfunction

  // ONE CYCLE OF A RUN
  function void run_cycle(const ref kpu_icc_in in, input bit [7:0] held_plane);
    if (run_age == 1) begin
      run.shift = in.shift;
      run.loop_en = in.loop_en;
      run.en = in.en;
      run.sustained = in.sustained;
      run.kp = in.kp;
      run.ki = in.ki;
      run.brake_ratio = in.brake_ratio;
      for (int z = 0; z < MAX_PLANES; z++) begin
        run.held[z] = held_plane[z];
        run.backed[z] = backoff_flag[z];
        run.valid[z] = out.valid[z];
        run.stale[z] = stale_q[z];
        run.eligible[z] = eligible_q[z];
        run.sample[z] = sample_q[z];
        run.sample_real[z] = use_real_samples ? sample_real[z] : real'(sample_q[z]);
      end
      for (int z = 0; z < num_planes; z++) begin
        if (!(run.loop_en && run.en[z])) row[z] = ROW_OFF;
        else if (!run.valid[z]) row[z] = ROW_FROZEN;
        else if (run.held[z]) row[z] = ROW_HELD;
        else row[z] = ROW_RUN;
        writes[z] = 1'b0;
      end
    end
    if (run_age == 2) begin
      run.r0 = in.r0;
      run.r15 = in.r15;
    end

    // A back-off takes R0 and R15 of this run from its cycle 3.
    if (run_age == 3) begin
      r0_latest = run.r0;
      u_r15 = run.r15;
    end
    for (int z = 0; z < num_planes; z++) begin
      if (run_age == 2 + 2 * z) average_write(z);
      if (run_age == 6 + 2 * z) integrator_read(z);
    end
  endfunction

  // Average of plane z, written at the end of cycle 2 + 2z.
  function void average_write(int z);
    bit take;
    take = run.eligible[z] && ((row[z] == ROW_OFF && run.en[z] && run.valid[z]) ||
                               row[z] == ROW_HELD || row[z] == ROW_RUN);
    if (!take) return;
    avg[z] = clampl(avg[z] + (((longint'(run.sample[z]) << 8) - avg[z]) >>> run.shift),
                    0, AVG_MAX);
    avg_real[z] = avg_real[z] + (run.sample_real[z] - avg_real[z]) / real'(1 << run.shift);
    out.average[z] = int'(avg[z] >> 8);
  endfunction

  // PI of plane z on the integrator of cycle 6 + 2z.
  function void integrator_read(int z);
    longint err, p, raw, u_before, top;
    real err_r, raw_r, u_before_r, top_r;
    int below_p;
    // A run of a loop that was not enabled at the last run, or the first
    // run since reset, starts from this run's R15, and a held or frozen one
    // stays there.
    if (row[z] == ROW_OFF || (after_off[z] && row[z] != ROW_RUN)) begin
      writes[z] = 1'b1;
      result[z] = longint'(run.r15) << 8;
      u_next[z] = run.r15;
      result_real[z] = real'(run.r15);
      u_real_next[z] = real'(run.r15);
      return;
    end
    if (row[z] != ROW_RUN) return;

    writes[z] = 1'b1;
    u_before = out.cap[z];
    u_before_r = out_real[z];
    if (after_off[z]) begin
      integ[z] = longint'(run.r15) << 8;
      integ_real[z] = real'(run.r15);
      u_before = run.r15;
      u_before_r = real'(run.r15);
    end

    // A run that took the back-off flag may lower the cap but not raise it.
    err = longint'(run.sustained) - (avg[z] >> 8);
    if (run.backed[z] && err > 0) err = 0;
    p = longint'(run.kp) * err;
    raw = (integ[z] + p) >>> 8;
    if (raw < run.r0) floor_next = 1'b1;
    u_next[z] = int'(clampl(raw, run.r0, run.r15));
    result[z] = clampl(integ[z] + longint'(run.ki) * err, longint'(run.r0) << 8,
                       longint'(run.r15) << 8);

    // Same loop in double precision
    err_r = real'(run.sustained) - avg_real[z];
    if (run.backed[z] && err_r > 0.0) err_r = 0.0;
    raw_r = integ_real[z] + real'(run.kp) / 256.0 * err_r;
    u_real_next[z] = clampr(raw_r, real'(run.r0), real'(run.r15));
    result_real[z] = clampr(integ_real[z] + real'(run.ki) / 256.0 * err_r, real'(run.r0),
                            real'(run.r15));

    // Bound below P
    // While P is below 255 a run may not lift u or I from below P to P or
    // above, but it keeps any value it started from. P - 1 is 0 for a P of 0.
    if (run.brake_ratio < 255) begin
      below_p = run.brake_ratio > 0 ? run.brake_ratio - 1 : 0;
      top = below_p;
      if (u_before > top) top = u_before;
      if (u_next[z] > top) u_next[z] = int'(top);
      top = longint'(below_p) << 8;
      if (integ[z] > top) top = integ[z];
      if (result[z] > top) result[z] = top;

      top_r = real'(below_p);
      if (u_before_r > top_r) top_r = u_before_r;
      if (u_real_next[z] > top_r) u_real_next[z] = top_r;
      top_r = real'(below_p);
      if (integ_real[z] > top_r) top_r = integ_real[z];
      if (result_real[z] > top_r) result_real[z] = top_r;
    end
  endfunction

  // PEAK BACK-OFF
  function void back_off(int z);
    longint top, lowered;
    top = longint'(amax_q[z]) - backoff_q;
    if (top < 0) top = 0;
    lowered = integ[z];
    if ((top << 8) < lowered) lowered = top << 8;
    if (lowered < (longint'(r0_latest) << 8)) lowered = longint'(r0_latest) << 8;
    integ[z] = lowered;
    if (real'(top) < integ_real[z]) integ_real[z] = real'(top);
    if (integ_real[z] < real'(r0_latest)) integ_real[z] = real'(r0_latest);
    if (run_on && run_age >= 6 + 2 * z && run_age <= 8 + 2 * z) backoff_seen[z] = 1'b1;
    if (run_on && run_age >= 6 + 2 * z) backoff_unread[z] = 1'b1;
    backoff_flag[z] = 1'b1;

    // The output follows at once, judged against the last run's R15.
    if ((lowered >>> 8) < out.cap[z]) out.cap[z] = int'(lowered >>> 8);
    if (integ_real[z] < out_real[z]) out_real[z] = integ_real[z];
    out.cap_active[z] = out.cap[z] < u_r15;
    backoffs[z]++;
  endfunction

endclass
