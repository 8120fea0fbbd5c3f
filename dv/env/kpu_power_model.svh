// Transaction-level model of the power estimator, loops and allocator.

// One cycle of the inputs that the power path reads, just before a rising edge.
typedef struct {
  logic                         rst_n;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic                         pready;
  logic                         pslverr;
  logic [15:0]                  paddr;
  logic [31:0]                  pwdata;
  logic [3:0]                   pstrb;
  logic [KPU_MAX_CORES*16-1:0]  activity;
  logic [KPU_MAX_CORES*8-1:0]   m_clk_ratio;
  logic [KPU_MAX_CORES-1:0]     core_clk_en;
  logic [KPU_MAX_PLANES*8-1:0]  m_vr_vid;
  logic [KPU_MAX_PLANES-1:0]    m_vr_req;
  logic [KPU_MAX_PLANES-1:0]    m_vr_ack;
  int                           zone_max[KPU_MAX_PLANES];  // -1 without a valid sensor
  int                           chip_max;                  // -1 without a valid sensor
} kpu_power_sample;

// What the model predicts for one tick.
typedef struct {
  longint unsigned cycle;
  bit              interval;
  longint          power;
  int              short_avg;
  int              long_avg;
  int              budget;
  bit              floor_hit;
  bit              ran;        // the loops ran, the tick was not dropped
  longint          ratio_sum;  // E of the window
  longint          cycles;     // N of the window
  longint          dynamic;    // Pd of the window
  longint          leak;       // Lk of the window
  longint          headroom;   // H, or -1 when the loops did not run
  longint          headroom_unclamped;  // Hq
  bit              uncertain;  // an input moved next to the tick, see note_change
  int              usable_sum; // A*
  int              unheld;     // U
  longint          residual;   // d after the tick
  longint          residual_ref;  // Lr after the tick
  int              run_floor;  // F and C of the latest loop run
  int              run_ceiling;
} kpu_power_tick;

// Settings of a loop run, as they are active in the cycle after its tick.
typedef struct {
  bit [2:0] loop_en;
  longint   pl_sustained, pl_burst;
  int       short_shift;
  int       temp_target;
  longint   kp[3], ki[3];
  int       loop_margin;
  longint   floor, ceiling;  // F and C
} kpu_run_settings;

// Loop state that a tick's run changes, so the run can be repeated
typedef struct {
  longint integ[3];
  int     out[3];
  int     pi_out[3];
  longint raw[3];
  int     budget;
  bit     floor_flag;
  longint hq;
  int     headroom;
  real    headroom_real;
  real    integ_real[3];
  real    out_real[3];
  real    pi_out_real[3];
  real    budget_real;
  real    worst_budget_diff;
  real    worst_long_diff;
  longint p_free[3];
  real    p_free_real[3];
} kpu_loop_state;

// An allocation that the power caps must switch to inside a cycle window.
typedef struct {
  int              caps[];
  longint unsigned earliest;
  longint unsigned latest;
  int              budget;
} kpu_cap_expect;

class kpu_power_model;

  localparam int LOOP_SUSTAINED = 0;
  localparam int LOOP_BURST = 1;
  localparam int LOOP_TEMP = 2;
  localparam int BUDGET_BOUND = 42;
  localparam int BUDGET_LATENCY = 40;  // tick to CHIP_BUDGET
  localparam int LOOP_GAP = 41;        // closest tick after a loop run that runs the loops
  localparam longint ALLOWANCE_MAX = (64'd1 << 25) - 1;
  localparam int GUARD = 6;  // cycles around a tick in which an input change is ambiguous
  localparam longint POWER_MAX = (64'd1 << 24) - 1;
  localparam longint BURST_ERROR_MAX = (64'd1 << 15) - 1;
  localparam longint RESIDUAL_MAX = (64'd1 << 32) - 1;
  localparam int HOLD_LAG = 3;  // tick to the step in which the scoreboard's model has its hold state

  int num_cores;
  int num_planes;
  int cores_per_plane;
  int core_shift;  // log2 of NUM_CORES

  bit synced;

  // REGISTER COPIES
  bit [31:0] shadow[bit [15:0]];
  bit [31:0] active[bit [15:0]];
  bit [31:0] wmask[bit [15:0]];
  bit        pending;
  int unsigned commits;

  // DECODED ACTIVE FIELDS
  int tick_cycles, interval_ticks;
  int weight[4];
  int short_shift, long_shift;
  bit [2:0] loop_en;
  bit alloc_en;
  int temp_base, temp_shift, vid_base, vid_shift;
  int leak_table[64];
  longint pl_sustained, pl_burst;
  int temp_target;
  longint kp[3], ki[3];
  int loop_margin;
  int core_min[], core_max[], core_weight[], core_class[];
  int r0;  // ratio of accepted V-F point 0
  int r15;  // ratio of accepted V-F point 15
  int sw_ratio[];  // SW_CAP ratio

  // TIMEBASE
  int tick_count, tick_index;

  // ESTIMATOR
  longint dyn_acc;        // activity sum of the open window
  longint leak_fixed;     // leakage of the open window
  real    leak_real;
  longint short_acc, long_acc;  // 8 fraction bits
  int     pwr_short, pwr_long, prev_short;

  // HEADROOM
  longint ratio_acc;       // E of the open window
  longint cycle_acc;       // N of the open window
  longint window_e, window_n;  // E and N of the window the latest tick closed
  longint last_dynamic;    // Pd of that window
  longint last_leak;       // Lk of that window
  real    last_dynamic_real;
  real    last_leak_real;
  real    window_e_real;   // E for the double-precision copy
  longint hq;              // unclamped headroom of the latest run
  int     headroom;        // H of the latest run
  real    headroom_real;
  longint unsigned last_run_cycle;
  bit     run_seen;        // a loop run since reset
  int unsigned dropped_ticks;

  // LOOPS
  kpu_run_settings run_cfg;  // settings of the latest loop run
  longint integ[3];
  int     out[3];
  int     pi_out[3];    // u, the output before the headroom limit
  longint raw[3];   // unclamped output of the latest run
  longint p_free[3];  // proportional term of the latest run with every core unheld
  real    p_free_real[3];
  int     budget;
  bit     floor_flag;

  // EVENT HOLD
  // Without a source the model runs alone, with every core unheld.
  kpu_refmodel hold_source;
  longint residual, residual_ref;  // d and Lr, 8 fraction bits
  real    residual_real, residual_ref_real;
  int     usable_sum;              // A* of the latest tick
  int     unheld;                  // U of the latest tick
  longint unsigned usable_seen;    // latest move of A* taken from the source
  // A tick whose run waits for its hold state. Its run is made at once with
  // every core unheld and made again from the saved state.
  bit     hold_due;
  longint unsigned hold_cycle;
  bit     hold_interval, hold_ran;
  int     hold_chip, hold_long_shift;
  kpu_loop_state hold_saved;
  int unsigned hold_unsure_ticks;  // ticks left uncertain by the hold state
  int unsigned hold_loop_ticks;    // ticks with the hold state and a loop enabled
  bit     hold_share_failed;
  bit     hold_missing_failed;

  // ALLOCATOR
  int     caps[];          // allocation of the latest run started
  int     run_current[KPU_MAX_PLANES];  // sustained current caps that the latest run read
  int     last_run_budget;
  bit     last_run_valid;
  bit     overrun_seen;
  // Cycles of an allocator run in the build, from its start to its caps.
  int     alloc_cycles = 0;
  // The hook sees a switch of the allocator output one cycle before the
  // interface count gives it (taken from the 22-cycle budget of the previous
  // loop design, whose allocator was the same).
  int     cap_offset = -1;
  bit     alloc_wait;      // a commit came since the last budget report
  bit     late_report;     // a report came in the commit cycle
  bit     run_busy;
  bit     run_pending;     // a new budget waits for the end of the run
  longint unsigned run_finish;  // last cycle of the run in flight
  bit     report_due;      // a loop run has yet to report its budget
  longint unsigned report_at;
  int     report_budget;   // budget of the loop run that has yet to report
  bit     report_unsure;   // that budget comes from a tick whose hold state is uncertain
  int     reported_budget; // CHIP_BUDGET after the latest report
  int unsigned overruns;
  int unsigned discarded_runs;  // runs in flight at a commit
  int     caps_at_commit[];  // allocation in force when the latest commit came
  // A run's caps are published to the scoreboard only in its last cycle,
  // because a commit up to that cycle discards them.
  int     caps_out[];        // caps on the allocator output
  int     run_caps[];        // allocation of the run in flight
  int     run_budget;
  longint unsigned run_start;
  longint unsigned run_switch;   // cycle at which the run's caps switch
  int     discard_offsets[$];    // cycles from a discarded run's start to its commit
  int unsigned discarded_changes;  // discarded runs whose caps differed from those in force

  // DOUBLE-PRECISION COPY
  real    short_real, long_real, prev_short_real;
  real    integ_real[3];
  real    out_real[3];
  real    pi_out_real[3];
  real    budget_real;
  real    worst_budget_diff, worst_long_diff;  // relative, in percent
  bit     compare_real;   // accumulate the worst differences

  // PORT TRACKING
  bit     ack_sync1[KPU_MAX_PLANES], ack_sync2[KPU_MAX_PLANES], ack_prev[KPU_MAX_PLANES];
  int     ack_vid[KPU_MAX_PLANES];
  int     last_temp_view[KPU_MAX_PLANES];
  int     last_chip_view;
  int     last_vid_view[KPU_MAX_PLANES];
  longint last_sum;
  longint unsigned input_change_cycle;  // last cycle a sampled input moved
  longint unsigned last_tick_cycle;
  longint unsigned last_seen_cycle;
  int unsigned uncertain_ticks;
  longint unsigned last_commit_cycle;
  int     applied_sum;  // sum of m_clk_ratio at the latest tick

  // RESULTS
  kpu_power_tick ticks[$];
  kpu_cap_expect cap_events[$];
  int unsigned   max_ticks_kept = 4096;

  function new(int num_cores, int num_planes);
    this.num_cores = num_cores;
    this.num_planes = num_planes;
    cores_per_plane = num_cores / num_planes;
    core_shift = $clog2(num_cores);
    core_min = new[num_cores];
    core_max = new[num_cores];
    core_weight = new[num_cores];
    core_class = new[num_cores];
    sw_ratio = new[num_cores];
    caps = new[num_cores];
    caps_out = new[num_cores];
    run_caps = new[num_cores];
    synced = 1'b0;
    worst_budget_diff = 0.0;
    worst_long_diff = 0.0;
    compare_real = 1'b0;
  endfunction

  // REGISTER MAP
  function void add_reg(bit [15:0] addr, bit [31:0] mask, bit [31:0] reset_value);
    wmask[addr] = mask;
    shadow[addr] = reset_value;
  endfunction

  function void build_map();
    wmask.delete();
    shadow.delete();
    add_reg(REG_TIMEBASE, 32'h03FF_03FF, {16'd1, 16'd425});
    add_reg(REG_PWR_WEIGHT, 32'hFFFF_FFFF, 32'h0101_0101);
    add_reg(REG_PWR_CTRL, 32'h0107_0F0F, {7'd0, 1'b0, 5'd0, 3'd0, 4'd0, 4'd8, 4'd0, 4'd4});
    add_reg(REG_LEAK_GRID, 32'h0FFF_3FFF, {4'd0, 4'd5, 8'd0, 2'd0, 4'd7, 10'd0});
    add_reg(REG_PL_SUSTAINED, 32'h00FF_FFFF, 32'h00FF_FFFF);
    add_reg(REG_PL_BURST, 32'h00FF_FFFF, 32'h00FF_FFFF);
    add_reg(REG_TEMP_TARGET, 32'h0000_03FF, 32'd380);
    add_reg(REG_GAIN_SUSTAINED, 32'hFFFF_FFFF, 32'd0);
    add_reg(REG_GAIN_BURST, 32'hFFFF_FFFF, 32'd0);
    add_reg(REG_GAIN_TEMP, 32'hFFFF_FFFF, 32'd0);
    add_reg(REG_LOOP_MARGIN, 32'h0000_FFFF, 32'd0);
    for (int i = 0; i < 64; i++) add_reg(reg_leak_table(i), 32'h0000_FFFF, 32'd0);
    for (int n = 0; n < num_cores; n++)
      add_reg(reg_core_alloc(n), 32'h03FF_FFFF, {6'd0, 2'd0, 8'd1, 8'd255, 8'd0});
    for (int i = 0; i < 16; i++) add_reg(reg_vf_point(i), 32'h0000_FFFF, {16'd0, 8'd8, 8'h40});
    for (int n = 0; n < num_cores; n++) add_reg(reg_sw_cap(n), 32'h0000_3FFF, {18'd0, 6'd32, 8'd255});
  endfunction

  // The DVFS unit keeps its previous table when the new one is not monotone.
  function bit vf_monotone();
    for (int i = 1; i < 16; i++) begin
      if (active[reg_vf_point(i)][7:0] < active[reg_vf_point(i-1)][7:0]) return 1'b0;
      if (active[reg_vf_point(i)][15:8] < active[reg_vf_point(i-1)][15:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  static function int at_least_one(int n);
    return (n < 1) ? 1 : n;
  endfunction

  function void decode_active(bit at_reset);
    bit [31:0] r;
    r = active[REG_TIMEBASE];
    tick_cycles = at_least_one(r[9:0]);
    interval_ticks = at_least_one(r[25:16]);
    r = active[REG_PWR_WEIGHT];
    for (int k = 0; k < 4; k++) weight[k] = r[8*k+:8];
    r = active[REG_PWR_CTRL];
    short_shift = r[3:0];
    long_shift = r[11:8];
    loop_en = r[18:16];
    alloc_en = r[24];
    r = active[REG_LEAK_GRID];
    temp_base = r[9:0];
    temp_shift = r[13:10];
    vid_base = r[23:16];
    vid_shift = r[27:24];
    for (int i = 0; i < 64; i++) leak_table[i] = active[reg_leak_table(i)][15:0];
    pl_sustained = active[REG_PL_SUSTAINED][23:0];
    pl_burst = active[REG_PL_BURST][23:0];
    temp_target = active[REG_TEMP_TARGET][9:0];
    r = active[REG_GAIN_SUSTAINED];
    kp[LOOP_SUSTAINED] = r[15:0];
    ki[LOOP_SUSTAINED] = r[31:16];
    r = active[REG_GAIN_BURST];
    kp[LOOP_BURST] = r[15:0];
    ki[LOOP_BURST] = r[31:16];
    r = active[REG_GAIN_TEMP];
    kp[LOOP_TEMP] = r[15:0];
    ki[LOOP_TEMP] = r[31:16];
    loop_margin = active[REG_LOOP_MARGIN][15:0];
    for (int n = 0; n < num_cores; n++) begin
      r = active[reg_core_alloc(n)];
      core_min[n] = r[7:0];
      core_max[n] = r[15:8];
      core_weight[n] = r[23:16];
      core_class[n] = r[25:24];
    end
    if (at_reset || vf_monotone()) begin
      r0 = active[reg_vf_point(0)][15:8];
      r15 = active[reg_vf_point(15)][15:8];
    end
    for (int n = 0; n < num_cores; n++) sw_ratio[n] = active[reg_sw_cap(n)][7:0];
  endfunction

  // Sets an active register directly, for runs of the model without ports.
  function void set_active(bit [15:0] addr, bit [31:0] data);
    active[addr] = data & wmask[addr];
    shadow[addr] = active[addr];
    decode_active(1'b0);
    take_run_settings();
  endfunction

  // A loop run keeps these from the cycle after its tick until its
  // integrators are written, so a commit at a dropped tick does not reach it.
  function void take_run_settings();
    run_cfg.loop_en = loop_en;
    run_cfg.pl_sustained = pl_sustained;
    run_cfg.pl_burst = pl_burst;
    run_cfg.short_shift = short_shift;
    run_cfg.temp_target = temp_target;
    run_cfg.kp = kp;
    run_cfg.ki = ki;
    run_cfg.loop_margin = loop_margin;
    run_cfg.floor = floor_budget();
    run_cfg.ceiling = ceiling_budget();
  endfunction

  // RESET
  function void reset_state();
    foreach (run_current[z]) run_current[z] = 255;
    build_map();
    active = shadow;
    decode_active(1'b1);
    take_run_settings();
    pending = 1'b0;
    tick_count = 0;
    tick_index = 0;
    dyn_acc = 0;
    leak_fixed = 0;
    leak_real = 0.0;
    short_acc = 0;
    long_acc = 0;
    pwr_short = 0;
    pwr_long = 0;
    prev_short = 0;
    short_real = 0.0;
    long_real = 0.0;
    prev_short_real = 0.0;
    for (int l = 0; l < 3; l++) begin
      p_free[l] = 0;
      p_free_real[l] = 0.0;
      integ[l] = longint'(ceiling_budget()) << 8;
      out[l] = ceiling_budget();
      pi_out[l] = ceiling_budget();
      raw[l] = ceiling_budget();
      integ_real[l] = real'(ceiling_budget());
      out_real[l] = real'(ceiling_budget());
      pi_out_real[l] = real'(ceiling_budget());
    end
    ratio_acc = 0;
    cycle_acc = 0;
    window_e = 0;
    window_n = 0;
    window_e_real = 0.0;
    last_dynamic = 0;
    last_leak = 0;
    last_dynamic_real = 0.0;
    last_leak_real = 0.0;
    hq = ceiling_budget();
    headroom = ceiling_budget();
    headroom_real = real'(ceiling_budget());
    last_run_cycle = 0;
    run_seen = 1'b0;
    alloc_wait = 1'b0;
    late_report = 1'b0;
    run_busy = 1'b0;
    run_pending = 1'b0;
    run_finish = 0;
    report_due = 1'b0;
    report_at = 0;
    report_budget = 0;
    report_unsure = 1'b0;
    reported_budget = 0;
    overruns = 0;
    discarded_runs = 0;
    discarded_changes = 0;
    discard_offsets.delete();
    run_start = 0;
    run_switch = 0;
    run_budget = 0;
    budget = ceiling_budget();
    budget_real = real'(budget);
    floor_flag = 1'b0;
    residual = 0;
    residual_ref = 0;
    residual_real = 0.0;
    residual_ref_real = 0.0;
    usable_sum = 0;
    unheld = num_cores;
    usable_seen = 0;
    hold_due = 1'b0;
    for (int n = 0; n < num_cores; n++) caps[n] = 255;
    caps_out = caps;
    last_run_valid = 1'b0;
    last_run_budget = 0;
    overrun_seen = 1'b0;
    for (int z = 0; z < KPU_MAX_PLANES; z++) begin
      ack_sync1[z] = 1'b1;
      ack_sync2[z] = 1'b1;
      ack_prev[z] = 1'b1;
      ack_vid[z] = 0;
      last_temp_view[z] = -2;
      last_vid_view[z] = -2;
    end
    last_chip_view = -2;
    last_sum = -1;
    input_change_cycle = 0;
    last_tick_cycle = 0;
    ticks.delete();
    cap_events.delete();
    synced = 1'b1;
  endfunction

  // BUDGET LIMITS
  function int core_floor(int n);
    return (core_min[n] > r0) ? core_min[n] : r0;
  endfunction

  function int core_cap(int n);
    int f;
    f = core_floor(n);
    return (core_max[n] > f) ? core_max[n] : f;
  endfunction

  // Allocator's cap of core n, below its own limits: SW_CAP, point 15 and
  // its plane's sustained current cap as the run read it.
  function int alloc_cap(int n);
    int f, top;
    f = core_floor(n);
    top = (core_max[n] > f) ? core_max[n] : f;
    if (sw_ratio[n] < top) top = sw_ratio[n];
    if (r15 < top) top = r15;
    if (run_current[n / cores_per_plane] < top) top = run_current[n / cores_per_plane];
    return (top > f) ? top : f;
  endfunction

  // Sustained current caps of a cycle, 255 for a plane whose source is not
  // in force or without the scoreboard's model.
  function void current_caps_at(longint unsigned at, output int caps[KPU_MAX_PLANES]);
    for (int z = 0; z < KPU_MAX_PLANES; z++)
      caps[z] = (hold_source != null && z < num_planes) ? hold_source.icc_cap_at(z, at) : 255;
  endfunction

  function bit current_caps_moved(longint unsigned at);
    int caps[KPU_MAX_PLANES];
    current_caps_at(at, caps);
    return caps != run_current;
  endfunction

  function int floor_budget();
    int sum;
    sum = 0;
    for (int n = 0; n < num_cores; n++) sum += core_floor(n);
    return sum;
  endfunction

  function int ceiling_budget();
    int sum;
    sum = 0;
    for (int n = 0; n < num_cores; n++) sum += core_cap(n);
    return sum;
  endfunction

  static function longint clamp(longint v, longint lo, longint hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  static function real clamp_real(real v, real lo, real hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  static function longint sat16(longint v);
    return clamp(v, -32768, 32767);
  endfunction

  // ESTIMATOR
  function longint weighted(logic [15:0] a);
    longint sum;
    sum = 0;
    for (int k = 0; k < 4; k++) sum += longint'(weight[k]) * longint'(a[4*k+:4]);
    return sum;
  endfunction

  // Grid position of a value: row or column, the next one and the fraction.
  static function void grid_pos(int value, int base, int shift, output int idx, output int next,
                                output longint frac);
    int x;
    x = (value > base) ? value - base : 0;
    idx = x >> shift;
    if (idx >= 7) begin
      idx = 7;
      frac = 0;
    end else begin
      frac = x & ((1 << shift) - 1);
    end
    next = (idx < 7) ? idx + 1 : 7;
  endfunction

  function longint leak_of(int temp, int vid);
    int t, t1, v, v1;
    longint ft, fv, a, b, c, d, row0, row1;
    grid_pos(temp, temp_base, temp_shift, t, t1, ft);
    grid_pos(vid, vid_base, vid_shift, v, v1, fv);
    a = leak_table[8*v+t];
    b = leak_table[8*v+t1];
    c = leak_table[8*v1+t];
    d = leak_table[8*v1+t1];
    row0 = a + (((b - a) * ft) >>> temp_shift);
    row1 = c + (((d - c) * ft) >>> temp_shift);
    return row0 + (((row1 - row0) * fv) >>> vid_shift);
  endfunction

  function real leak_of_real(int temp, int vid);
    int t, t1, v, v1;
    longint ft, fv;
    real a, b, c, d, row0, row1;
    grid_pos(temp, temp_base, temp_shift, t, t1, ft);
    grid_pos(vid, vid_base, vid_shift, v, v1, fv);
    a = leak_table[8*v+t];
    b = leak_table[8*v+t1];
    c = leak_table[8*v1+t];
    d = leak_table[8*v1+t1];
    row0 = a + (b - a) * real'(ft) / real'(longint'(1) << temp_shift);
    row1 = c + (d - c) * real'(ft) / real'(longint'(1) << temp_shift);
    return row0 + (row1 - row0) * real'(fv) / real'(longint'(1) << vid_shift);
  endfunction

  // Leakage of the window that a tick opens, from the zone maxima and VIDs
  // sampled at that tick. A zone with no valid sensor counts as 1023.
  function void open_window(int temps[], int vids[]);
    leak_fixed = 0;
    leak_real = 0.0;
    for (int z = 0; z < num_planes; z++) begin
      int t;
      t = (temps[z] < 0) ? 1023 : temps[z];
      leak_fixed += leak_of(t, vids[z]);
      leak_real += leak_of_real(t, vids[z]);
    end
  endfunction

  // Closes a window with its activity sum and returns the chip power.
  function longint close_window(longint dyn_sum);
    longint p;
    real p_real;
    p = (dyn_sum >>> 8) + leak_fixed;
    if (p > POWER_MAX) p = POWER_MAX;
    if (p < 0) p = 0;
    short_acc = short_acc + (((p <<< 8) - short_acc) >>> short_shift);
    long_acc = long_acc + (((p <<< 8) - long_acc) >>> long_shift);
    prev_short = pwr_short;
    pwr_short = int'(short_acc >>> 8);
    pwr_long = int'(long_acc >>> 8);

    p_real = real'(dyn_sum) / 256.0 + leak_real;
    if (p_real > real'(POWER_MAX)) p_real = real'(POWER_MAX);
    prev_short_real = short_real;
    short_real = short_real + (p_real - short_real) / real'(longint'(1) << short_shift);
    long_real = long_real + (p_real - long_real) / real'(longint'(1) << long_shift);
    last_dynamic = dyn_sum >>> 8;
    if (last_dynamic > POWER_MAX) last_dynamic = POWER_MAX;
    last_leak = leak_fixed;
    last_dynamic_real = real'(dyn_sum) / 256.0;
    if (last_dynamic_real > real'(POWER_MAX)) last_dynamic_real = real'(POWER_MAX);
    last_leak_real = leak_real;
    return p;
  endfunction

  // Sets E and N of the window just closed, for runs of the model without
  // ports. The double-precision copy takes its own E.
  function void set_window(longint ratio_sum, longint cycles, real ratio_sum_real);
    window_e = ratio_sum;
    window_n = cycles;
    window_e_real = ratio_sum_real;
  endfunction

  // HEADROOM LIMIT
  // From E, N, Pd and Lk of the window just closed and PWR_SHORT after the
  // tick, with the configuration the loops use.
  function void compute_headroom(longint f, longint c);
    longint q, room;
    real q_real, room_real;
    q = longint'(pwr_short) + ((run_cfg.pl_burst - longint'(pwr_short)) <<< run_cfg.short_shift);
    q = clamp(q, 0, ALLOWANCE_MAX);
    room = (q > last_leak) ? q - last_leak : 0;
    if (last_dynamic == 0 || window_e == 0) hq = c;
    else hq = (window_e * room) / (last_dynamic * window_n);
    headroom = int'(clamp(hq, f, c));

    q_real = short_real + (real'(run_cfg.pl_burst) - short_real) *
             real'(longint'(1) << run_cfg.short_shift);
    q_real = clamp_real(q_real, 0.0, real'(ALLOWANCE_MAX));
    room_real = (q_real > last_leak_real) ? q_real - last_leak_real : 0.0;
    if (last_dynamic_real <= 0.0 || window_e_real <= 0.0) headroom_real = real'(c);
    else headroom_real = clamp_real(window_e_real * room_real /
                                    (last_dynamic_real * real'(window_n)), real'(f), real'(c));
  endfunction

  // BURST ERROR IN BUDGET UNITS
  // The power error times E over D * N, with D the short average less the
  // window's leakage, rounded to the nearest unit. With no power per unit,
  // a positive error saturates and a negative one gives 0.
  static function longint scale_burst_error(longint ep, longint e, longint d, longint n);
    longint magnitude;
    if (ep == 0) return 0;
    if (d <= 0 || e == 0) return (ep > 0) ? BURST_ERROR_MAX : 0;
    magnitude = ((2 * e * ((ep < 0) ? -ep : ep)) / (d * n) + 1) / 2;
    if (magnitude > BURST_ERROR_MAX) magnitude = BURST_ERROR_MAX;
    return (ep < 0) ? -magnitude : magnitude;
  endfunction

  function longint burst_budget_error(longint ep);
    return scale_burst_error(ep, window_e, longint'(pwr_short) - last_leak, window_n);
  endfunction

  function real burst_budget_error_real(real ep);
    real scaled, d;
    d = short_real - last_leak_real;
    if (ep == 0.0) return 0.0;
    if (d <= 0.0 || window_e_real <= 0.0) return (ep > 0.0) ? real'(BURST_ERROR_MAX) : 0.0;
    scaled = ep * window_e_real / (d * real'(window_n));
    return clamp_real(scaled, -real'(BURST_ERROR_MAX), real'(BURST_ERROR_MAX));
  endfunction

  // RESIDUAL OF A THROTTLE EVENT
  // Updated at every tick with U and the LONG_SHIFT k that formed the tick's
  // averages, before the loops read it.
  function void update_residual(int unheld_cores, int k);
    longint level;
    level = longint'(pwr_long) <<< 8;
    if (unheld_cores == num_cores) begin
      residual -= (residual + (longint'(1) << k) - 1) >>> k;
      residual_ref = level + residual;
      if (residual_ref > RESIDUAL_MAX) residual_ref = RESIDUAL_MAX;
      residual_real *= 1.0 - 1.0 / real'(longint'(1) << k);
      residual_ref_real = long_real + residual_real;
    end else begin
      residual = (residual_ref > level) ? residual_ref - level : 0;
      residual_real = (residual_ref_real > long_real) ? residual_ref_real - long_real : 0.0;
    end
  endfunction

  // An error that asks for more acts with the unheld share of the cores,
  // and the sustained loop's only beyond the residual.
  function longint usable_error(int l, longint e, int unheld_cores);
    longint e1;
    if (e <= 0) return e;
    if (l != LOOP_SUSTAINED) return (e * unheld_cores + num_cores / 2) >>> core_shift;
    e1 = e - (residual >>> 8);
    if (e1 < 0) e1 = 0;
    if (unheld_cores == num_cores) return e1;
    return e1 + (((e - e1) * unheld_cores + num_cores / 2) >>> core_shift);
  endfunction

  function real usable_error_real(int l, real e, int unheld_cores);
    real e1, share;
    if (e <= 0.0) return e;
    share = real'(unheld_cores) / real'(num_cores);
    if (l != LOOP_SUSTAINED) return e * share;
    e1 = e - residual_real;
    if (e1 < 0.0) e1 = 0.0;
    return e1 + (e - e1) * share;
  endfunction

  // LOOPS
  // Runs the loops of one tick on the averages just formed. a_sum is the
  // usable sum A* and unheld_cores is U, -1 for all of them. chip_temp is -1
  // when no sensor is valid.
  function void run_loops(bit at_interval, int a_sum, int chip_temp, int unheld_cores = -1);
    longint f, c, e[3], p[3];
    real e_real[3], p_real[3];
    bit upward[3];
    bit ran[3];
    longint lowest;
    real lowest_real;
    int chip;
    longint sp;
    real sp_real;
    int u;

    u = (unheld_cores < 0) ? num_cores : unheld_cores;
    f = run_cfg.floor;
    c = run_cfg.ceiling;
    chip = (chip_temp < 0) ? 1023 : chip_temp;
    sp = 2 * longint'(pwr_short) - longint'(prev_short);
    if (sp < 0) sp = 0;
    sp_real = 2.0 * short_real - prev_short_real;
    if (sp_real < 0.0) sp_real = 0.0;

    e[LOOP_SUSTAINED] = sat16(run_cfg.pl_sustained - pwr_long);
    e[LOOP_BURST] = burst_budget_error(sat16(run_cfg.pl_burst - sp));
    e[LOOP_TEMP] = sat16(run_cfg.temp_target - chip);
    e_real[LOOP_SUSTAINED] = clamp_real(real'(run_cfg.pl_sustained) - long_real, -32768.0,
                                        32767.0);
    e_real[LOOP_BURST] = burst_budget_error_real(clamp_real(real'(run_cfg.pl_burst) - sp_real,
                                                            -32768.0, 32767.0));
    e_real[LOOP_TEMP] = real'(e[LOOP_TEMP]);
    // While a core is held, an upward error keeps the proportional term of
    // the loop's last run with every core unheld.
    for (int l = 0; l < 3; l++) begin
      upward[l] = e[l] > 0;
      e[l] = usable_error(l, e[l], u);
      e_real[l] = usable_error_real(l, e_real[l], u);
    end

    ran[LOOP_SUSTAINED] = at_interval;
    ran[LOOP_BURST] = 1'b1;
    ran[LOOP_TEMP] = at_interval;
    compute_headroom(f, c);

    for (int l = 0; l < 3; l++) begin
      p[l] = 0;
      p_real[l] = 0.0;
      if (!run_cfg.loop_en[l]) begin
        ran[l] = 1'b0;
        p_free[l] = 0;
        p_free_real[l] = 0.0;
        integ[l] = c <<< 8;
        out[l] = int'(c);
        pi_out[l] = int'(c);
        raw[l] = c;
        integ_real[l] = real'(c);
        out_real[l] = real'(c);
        pi_out_real[l] = real'(c);
      end else if (ran[l]) begin
        p[l] = (u < num_cores && upward[l]) ? p_free[l] : run_cfg.kp[l] * e[l];
        if (u == num_cores) p_free[l] = p[l];
        raw[l] = (integ[l] + p[l]) >>> 8;
        pi_out[l] = int'(clamp(raw[l], f, c));
        out[l] = pi_out[l];
        integ[l] = clamp(integ[l] + run_cfg.ki[l] * e[l], f <<< 8, c <<< 8);
        p_real[l] = (u < num_cores && upward[l]) ? p_free_real[l] :
            real'(run_cfg.kp[l]) / 256.0 * e_real[l];
        if (u == num_cores) p_free_real[l] = p_real[l];
        pi_out_real[l] = clamp_real(integ_real[l] + p_real[l], real'(f), real'(c));
        out_real[l] = pi_out_real[l];
        integ_real[l] = clamp_real(integ_real[l] + real'(run_cfg.ki[l]) / 256.0 * e_real[l],
                                   real'(f), real'(c));
        if (l == LOOP_BURST) begin
          if (headroom < out[l]) out[l] = headroom;
          if (headroom_real < out_real[l]) out_real[l] = headroom_real;
        end
      end
    end

    // Chip budget and floor flag
    lowest = c;
    lowest_real = real'(c);
    for (int l = 0; l < 3; l++) begin
      if (run_cfg.loop_en[l] && out[l] < lowest) lowest = out[l];
      if (run_cfg.loop_en[l] && out_real[l] < lowest_real) lowest_real = out_real[l];
    end
    budget = int'(lowest);
    budget_real = lowest_real;
    floor_flag = 1'b0;
    for (int l = 0; l < 3; l++)
      if (run_cfg.loop_en[l] && out[l] == budget && raw[l] < f) floor_flag = 1'b1;

    // Tracking anti-windup
    // The burst loop tracks to min(B + LOOP_MARGIN, H), so the budget stays
    // continuous in H where H stops binding.
    for (int l = 0; l < 3; l++) begin
      bit above, starved;
      longint x, margin;
      if (!ran[l]) continue;
      above = pi_out[l] > budget;
      starved = longint'(a_sum) + run_cfg.loop_margin < budget;
      if (above || starved) begin
        x = (above && starved) ? ((a_sum < budget) ? a_sum : budget) :
            above ? budget : a_sum;
        margin = run_cfg.loop_margin;
        if (l == LOOP_BURST && !starved && headroom - budget < margin) margin = headroom - budget;
        integ[l] = clamp(((x + margin) <<< 8) - p[l] + run_cfg.ki[l] * e[l], f <<< 8, c <<< 8);
      end
      above = pi_out_real[l] > budget_real;
      starved = real'(a_sum + run_cfg.loop_margin) < budget_real;
      if (above || starved) begin
        real xr, margin_real;
        xr = (above && starved) ? ((real'(a_sum) < budget_real) ? real'(a_sum) :
                                   budget_real) : above ? budget_real : real'(a_sum);
        margin_real = real'(run_cfg.loop_margin);
        if (l == LOOP_BURST && !starved && headroom_real - budget_real < margin_real)
          margin_real = headroom_real - budget_real;
        integ_real[l] = clamp_real(xr + margin_real - p_real[l] +
                                   real'(run_cfg.ki[l]) / 256.0 * e_real[l], real'(f), real'(c));
      end
    end

    if (compare_real) begin
      real d;
      if (budget_real > 0.0) begin
        d = 100.0 * ((real'(budget) > budget_real) ? real'(budget) - budget_real :
                     budget_real - real'(budget)) / budget_real;
        if (d > worst_budget_diff) worst_budget_diff = d;
      end
      if (long_real >= 1.0) begin
        d = 100.0 * ((real'(pwr_long) > long_real) ? real'(pwr_long) - long_real :
                     long_real - real'(pwr_long)) / long_real;
        if (d > worst_long_diff) worst_long_diff = d;
      end
    end
  endfunction

  function kpu_loop_state save_loops();
    kpu_loop_state k;
    k.integ = integ;
    k.out = out;
    k.pi_out = pi_out;
    k.raw = raw;
    k.budget = budget;
    k.floor_flag = floor_flag;
    k.hq = hq;
    k.headroom = headroom;
    k.headroom_real = headroom_real;
    k.integ_real = integ_real;
    k.out_real = out_real;
    k.pi_out_real = pi_out_real;
    k.budget_real = budget_real;
    k.worst_budget_diff = worst_budget_diff;
    k.worst_long_diff = worst_long_diff;
    k.p_free = p_free;
    k.p_free_real = p_free_real;
    return k;
  endfunction

  function void restore_loops(kpu_loop_state k);
    integ = k.integ;
    out = k.out;
    pi_out = k.pi_out;
    raw = k.raw;
    budget = k.budget;
    floor_flag = k.floor_flag;
    hq = k.hq;
    headroom = k.headroom;
    headroom_real = k.headroom_real;
    integ_real = k.integ_real;
    out_real = k.out_real;
    pi_out_real = k.pi_out_real;
    budget_real = k.budget_real;
    worst_budget_diff = k.worst_budget_diff;
    worst_long_diff = k.worst_long_diff;
    p_free = k.p_free;
    p_free_real = k.p_free_real;
  endfunction

  // Starts the double-precision copy from the fixed-point state, so that its
  // difference grows only from quantization.
  function void align_real();
    short_real = real'(short_acc) / 256.0;
    long_real = real'(long_acc) / 256.0;
    prev_short_real = real'(prev_short);
    for (int l = 0; l < 3; l++) begin
      integ_real[l] = real'(integ[l]) / 256.0;
      out_real[l] = real'(out[l]);
      pi_out_real[l] = real'(pi_out[l]);
    end
    headroom_real = real'(headroom);
    budget_real = real'(budget);
    worst_budget_diff = 0.0;
    worst_long_diff = 0.0;
  endfunction

  // ALLOCATOR
  function void allocate(int chip_budget, output int result[]);
    int fl[], hd[];
    longint rem;
    result = new[num_cores];
    fl = new[num_cores];
    hd = new[num_cores];
    rem = chip_budget;
    for (int n = 0; n < num_cores; n++) begin
      fl[n] = core_floor(n);
      hd[n] = alloc_cap(n) - fl[n];
      result[n] = fl[n];
      rem -= fl[n];
    end
    if (rem <= 0) return;

    for (int k = 3; k >= 0; k--) begin
      longint total, level, used;
      int share[];
      total = 0;
      for (int n = 0; n < num_cores; n++) if (core_class[n] == k) total += hd[n];
      if (total <= rem) begin
        for (int n = 0; n < num_cores; n++) if (core_class[n] == k) result[n] = fl[n] + hd[n];
        rem -= total;
        continue;
      end

      // Water level by successive approximation from the top bit
      level = 0;
      for (int b = 11; b >= 0; b--) begin
        longint trial;
        trial = level | (longint'(1) << b);
        if (class_share_sum(k, trial, hd) <= rem) level = trial;
      end
      share = new[num_cores];
      used = 0;
      for (int n = 0; n < num_cores; n++) begin
        if (core_class[n] != k) continue;
        share[n] = share_of(level, n, hd[n]);
        used += share[n];
      end
      rem -= used;
      for (int n = 0; n < num_cores; n++) begin
        if (core_class[n] != k) continue;
        result[n] = fl[n] + share[n];
        if (rem > 0 && share[n] < hd[n]) begin
          result[n]++;
          rem--;
        end
      end
      break;
    end
  endfunction

  function int share_of(longint level, int n, int head);
    longint s;
    s = (level * core_weight[n]) >>> 4;
    return (s < head) ? int'(s) : head;
  endfunction

  function longint class_share_sum(int k, longint level, int hd[]);
    longint sum;
    sum = 0;
    for (int n = 0; n < num_cores; n++) if (core_class[n] == k) sum += share_of(level, n, hd[n]);
    return sum;
  endfunction

  // The allocation is formed at the start, and caps holds it from then on.
  function void start_run(longint unsigned now, int chip_budget, longint unsigned switch_at);
    current_caps_at(now + 1, run_current);
    allocate(chip_budget, run_caps);
    caps = run_caps;
    last_run_budget = chip_budget;
    last_run_valid = 1'b1;
    run_budget = chip_budget;
    run_start = now;
    run_switch = switch_at;
  endfunction

  function void push_caps(int next[], int chip_budget, longint unsigned earliest,
                          longint unsigned latest);
    bit same;
    same = 1'b1;
    foreach (next[n]) if (next[n] != caps_out[n]) same = 1'b0;
    if (same) return;
    caps_out = next;
    begin
      kpu_cap_expect ev;
      ev.caps = next;
      ev.earliest = earliest;
      ev.latest = latest;
      ev.budget = chip_budget;
      cap_events.push_back(ev);
    end
  endfunction

  // A commit discards the run in flight, its last cycle included, and any
  // budget that waits for it, and the next report starts the commit's run.
  // A cleared ALLOC_EN lifts every cap from the edge after the commit.
  function void commit_alloc(longint unsigned now, bit alloc_en_before);
    alloc_wait = 1'b1;
    caps_at_commit = caps_out;
    if (run_busy) begin
      bit same;
      same = 1'b1;
      foreach (run_caps[n]) if (run_caps[n] != caps_out[n]) same = 1'b0;
      if (!same) discarded_changes++;
      discarded_runs++;
      discard_offsets.push_back(int'(now - run_start));
      caps = caps_out;
    end
    run_busy = 1'b0;
    run_pending = 1'b0;
    if (alloc_en_before && !alloc_en) begin
      int next[];
      next = new[num_cores];
      foreach (next[n]) next[n] = 255;
      push_caps(next, budget, now, now + 2);
      caps = next;
    end
  endfunction

  // The allocator's start decision in cycle `now`, as the interface
  // specification gives it: a report starts a run when its budget is new or
  // a commit waits, a report in the commit cycle starts it one cycle late,
  // and a new budget during a run waits for the run's last cycle and counts
  // an overrun.
  function void alloc_cycle(longint unsigned now, bit commit_now, bit report_now);
    bit finish, start, wait_commit;
    finish = run_busy && now == run_finish;
    start = 1'b0;
    wait_commit = alloc_wait;
    if (report_now || late_report) alloc_wait = 1'b0;
    if (!commit_now && alloc_en) begin
      if (late_report) start = 1'b1;
      if (report_now) begin
        bit fresh;
        fresh = !last_run_valid || reported_budget != last_run_budget || current_caps_moved(now);
        if (wait_commit || ((!run_busy || finish) && fresh)) start = 1'b1;
        else if (run_busy) begin
          run_pending = fresh;
          if (fresh) begin
            overrun_seen = 1'b1;
            overruns++;
          end
        end
      end
      if (finish && run_pending) start = 1'b1;
    end
    late_report = commit_now && report_now;
    if (finish) begin
      run_busy = 1'b0;
      push_caps(run_caps, run_budget, run_switch, run_switch);
    end
    if (!start) return;

    // The run takes the budget of the latest report.
    run_pending = 1'b0;
    run_busy = 1'b1;
    run_finish = now + alloc_cycles - 1;
    start_run(now, reported_budget, now + alloc_cycles + longint'(cap_offset) + 1);
  endfunction

  // PORT-SIDE HELPERS
  function bit apb_write_done(input kpu_power_sample s);
    return s.psel === 1'b1 && s.penable === 1'b1 && s.pready === 1'b1 &&
           s.pwrite === 1'b1 && s.pslverr === 1'b0;
  endfunction

  static function bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // An input that the tick samples moved now; a tick within GUARD cycles of
  // the move is marked uncertain, because the unit's sampling stage is not
  // part of the port timing.
  function void note_change(longint unsigned now);
    input_change_cycle = now;
    if (ticks.size() > 0 && now - ticks[$].cycle <= GUARD && !ticks[$].uncertain) begin
      ticks[$].uncertain = 1'b1;
      uncertain_ticks++;
    end
  endfunction

  // A move of A* reported by the hold source, a few cycles after its cycle,
  // counts like a move of a sampled input on either side of the tick.
  function void note_change_at(longint unsigned at);
    longint unsigned apart;
    if (at > input_change_cycle) input_change_cycle = at;
    if (ticks.size() == 0 || ticks[$].uncertain) return;
    apart = (at >= ticks[$].cycle) ? at - ticks[$].cycle : ticks[$].cycle - at;
    if (apart <= GUARD) begin
      ticks[$].uncertain = 1'b1;
      uncertain_ticks++;
    end
  endfunction

  // HOLD STATE OF A TICK
  // Repeats the tick's run with its A* and U, and updates the residual.
  function void finish_hold(longint unsigned now);
    kpu_hold_tick h;
    hold_due = 1'b0;
    if (!hold_source.hold_of_tick(hold_cycle, h)) begin
      if (!hold_missing_failed)
        tb_fail($sformatf("cycle %0d: the scoreboard's model has no hold state for the tick at cycle %0d",
                          now, hold_cycle));
      hold_missing_failed = 1'b1;
      h.usable = applied_sum;
      h.unheld = num_cores;
      h.uncertain = 1'b1;
    end
    usable_sum = h.usable;
    unheld = h.unheld;
    update_residual(h.unheld, hold_long_shift);
    if (hold_ran) begin
      restore_loops(hold_saved);
      run_loops(hold_interval, h.usable, hold_chip, h.unheld);
      if (report_due && report_at == hold_cycle + BUDGET_LATENCY) report_budget = budget;
    end
    if (ticks.size() == 0 || ticks[$].cycle != hold_cycle) return;
    if (hold_ran) begin
      ticks[$].budget = budget;
      ticks[$].floor_hit = floor_flag;
      ticks[$].headroom = headroom;
      ticks[$].headroom_unclamped = hq;
    end
    ticks[$].usable_sum = h.usable;
    ticks[$].unheld = h.unheld;
    ticks[$].residual = residual;
    ticks[$].residual_ref = residual_ref;
    if (loop_en != 0) hold_loop_ticks++;
    if (!h.uncertain) return;
    if (hold_ran && report_due && report_at == hold_cycle + BUDGET_LATENCY) report_unsure = 1'b1;
    hold_unsure_ticks++;
    if (hold_unsure_ticks <= 5)
      tb_info($sformatf("tick at cycle %0d: the hold state depends on an open fault flag, so the tick and the allocations it starts are not compared",
                        hold_cycle));
    if (!ticks[$].uncertain) begin
      ticks[$].uncertain = 1'b1;
      uncertain_ticks++;
    end
    if (loop_en != 0 && hold_unsure_ticks > 2 && hold_unsure_ticks * 50 > hold_loop_ticks &&
        !hold_share_failed) begin
      hold_share_failed = 1'b1;
      tb_fail($sformatf("cycle %0d: %0d of %0d ticks left uncertain by the hold state", now,
                        hold_unsure_ticks, hold_loop_ticks));
    end
  endfunction

  // STEP
  // Advances the model over cycle `now`, whose inputs are in s.
  function void step(input kpu_power_sample s, input longint unsigned now);
    bit tick, at_interval, commit_now, alloc_en_before;
    bit [15:0] addr;
    bit [31:0] data, mask;
    longint sum, p;
    int temps[], vids[];
    int window_long_shift;

    if (s.rst_n !== 1'b1) begin
      reset_state();
      return;
    end
    if (!synced) return;

    // HOLD STATE FROM THE SCOREBOARD'S MODEL
    if (hold_source != null) begin
      if (hold_due && now >= hold_cycle + HOLD_LAG) finish_hold(now);
      if (hold_source.usable_moved != usable_seen) begin
        usable_seen = hold_source.usable_moved;
        if (longint'(hold_source.usable_sum) + loop_margin < ceiling_budget()) note_change_at(usable_seen);
      end
    end

    // TIMEBASE AND COMMIT
    tick = (tick_count + 1 >= tick_cycles);
    tick_count = tick ? 0 : tick_count + 1;
    at_interval = 1'b0;
    if (tick) begin
      at_interval = (tick_index + 1 >= interval_ticks);
      tick_index = at_interval ? 0 : tick_index + 1;
    end
    commit_now = at_interval && pending;

    // SAMPLED INPUTS AND THEIR MOVES
    temps = new[num_planes];
    vids = new[num_planes];
    for (int z = 0; z < num_planes; z++) begin
      temps[z] = s.zone_max[z];
      vids[z] = ack_vid[z];
      if (temps[z] != last_temp_view[z] || vids[z] != last_vid_view[z]) note_change(now);
      last_temp_view[z] = temps[z];
      last_vid_view[z] = vids[z];
    end
    if (s.chip_max != last_chip_view) note_change(now);
    last_chip_view = s.chip_max;
    // The tracking sum only matters while it can trigger tracking. With a
    // hold source that is A*, whose moves are taken above.
    sum = 0;
    for (int n = 0; n < num_cores; n++) sum += s.m_clk_ratio[8*n+:8];
    if (hold_source == null && sum != last_sum && longint'(sum) + loop_margin < ceiling_budget())
      note_change(now);
    last_sum = sum;

    last_seen_cycle = now;

    // ACTIVITY AND ENABLED RATIOS OF THIS CYCLE
    for (int n = 0; n < num_cores; n++) begin
      dyn_acc += weighted(s.activity[16*n+:16]);
      if (s.core_clk_en[n] === 1'b1) ratio_acc += s.m_clk_ratio[8*n+:8];
    end
    cycle_acc++;

    // TICK
    // The window closes on the shifts active in the tick's cycle. A commit at
    // the tick loads at the end of that cycle, and the leakage pass and the
    // loops after the tick use the new configuration.
    if (tick) begin
      p = close_window(dyn_acc);
      window_e = ratio_acc;
      window_n = cycle_acc;
      window_e_real = real'(ratio_acc);
      dyn_acc = 0;
      ratio_acc = 0;
      cycle_acc = 0;
    end

    window_long_shift = long_shift;
    alloc_en_before = alloc_en;
    if (commit_now) load_active();

    if (tick) begin
      kpu_power_tick t;
      bit ran;
      open_window(temps, vids);
      applied_sum = int'(sum);

      // A tick inside a loop run is dropped, and the loops keep their outputs.
      ran = !run_seen || (now - last_run_cycle >= LOOP_GAP);
      if (hold_source == null) begin
        usable_sum = applied_sum;
        unheld = num_cores;
        update_residual(num_cores, window_long_shift);
      end else begin
        hold_due = 1'b1;
        hold_cycle = now;
        hold_interval = at_interval;
        hold_ran = ran;
        hold_chip = s.chip_max;
        hold_long_shift = window_long_shift;
        if (ran) hold_saved = save_loops();
      end
      if (ran) begin
        take_run_settings();
        run_loops(at_interval, applied_sum, s.chip_max);
        last_run_cycle = now;
        run_seen = 1'b1;
      end else begin
        dropped_ticks++;
      end
      t.cycle = now;
      t.interval = at_interval;
      t.power = p;
      t.short_avg = pwr_short;
      t.long_avg = pwr_long;
      t.budget = budget;
      t.floor_hit = ran && floor_flag;
      t.ran = ran;
      t.ratio_sum = window_e;
      t.cycles = window_n;
      t.dynamic = last_dynamic;
      t.leak = last_leak;
      t.headroom = ran ? headroom : -1;
      t.headroom_unclamped = hq;
      t.uncertain = (now - input_change_cycle <= GUARD);
      if (t.uncertain) uncertain_ticks++;
      t.usable_sum = usable_sum;
      t.unheld = unheld;
      t.residual = residual;
      t.residual_ref = residual_ref;
      t.run_floor = int'(run_cfg.floor);
      t.run_ceiling = int'(run_cfg.ceiling);
      ticks.push_back(t);
      if (ticks.size() > max_ticks_kept) void'(ticks.pop_front());
      last_tick_cycle = now;

      // The budget of a taken tick is reported 40 cycles later.
      if (ran) begin
        report_due = 1'b1;
        report_at = now + BUDGET_LATENCY;
        report_budget = budget;
        report_unsure = 1'b0;
      end
    end

    // ALLOCATOR
    // A commit starts no run. The next report starts one, also when it comes
    // in the commit cycle, and that run reads the new configuration.
    begin
      bit report_now;
      report_now = report_due && now == report_at;
      if (report_now) begin
        report_due = 1'b0;
        reported_budget = report_budget;
        // Every allocation that this budget can start, or hold back, is
        // left to the scoreboard's model as unchecked.
        if (report_unsure && hold_source != null)
          hold_source.unsure_power_caps(now, now + 2 * alloc_cycles + longint'(cap_offset) + 2);
      end
      if (commit_now) commit_alloc(now, alloc_en_before);
      alloc_cycle(now, commit_now, report_now);
    end

    // REGULATOR ACKNOWLEDGE
    for (int z = 0; z < num_planes; z++) begin
      if (ack_sync2[z] && !ack_prev[z] && s.m_vr_req[z] === 1'b1) ack_vid[z] = s.m_vr_vid[8*z+:8];
      ack_prev[z] = ack_sync2[z];
      ack_sync2[z] = ack_sync1[z];
      ack_sync1[z] = (s.m_vr_ack[z] === 1'b1);
    end

    // REGISTER WRITES
    if (apb_write_done(s)) begin
      addr = {s.paddr[15:2], 2'b00};
      data = s.pwdata;
      mask = strobe_mask(s.pstrb);
      if (addr == REG_COMMIT && data[0] && s.pstrb[0]) pending = 1'b1;
      if (addr == REG_PWR_CTRL && s.pstrb[0]) data[3:0] = short_shift_clamp(data[3:0]);
      if (wmask.exists(addr)) begin
        mask &= wmask[addr];
        shadow[addr] = (shadow[addr] & ~mask) | (data & mask);
      end
    end
  endfunction

  function void load_active();
    last_commit_cycle = last_seen_cycle;
    active = shadow;
    decode_active(1'b0);
    pending = 1'b0;
    commits++;
  endfunction

  // The newest tick at or before a cycle, for reads of the readback registers.
  function bit tick_before(longint unsigned at, output kpu_power_tick t);
    for (int i = ticks.size() - 1; i >= 0; i--) begin
      if (ticks[i].cycle <= at) begin
        t = ticks[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endclass
