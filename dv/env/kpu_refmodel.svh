localparam int KPU_MAX_CORES = 128;
localparam int KPU_MAX_PLANES = 8;
localparam int KPU_MAX_SENSORS = 64;

// One cycle of the block's ports, as seen just before a rising clock edge.
typedef struct {
  logic                         rst_n;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [15:0]                  paddr;
  logic [31:0]                  pwdata;
  logic [3:0]                   pstrb;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;
  logic                         prochot_n_i;
  logic                         prochot_n_oe;
  logic                         pwrbrk_n_i;
  logic                         thermtrip_n;
  logic [KPU_MAX_PLANES-1:0]    vrhot_n_i;
  logic [KPU_MAX_SENSORS*10-1:0] sensor_code;
  logic [KPU_MAX_SENSORS-1:0]   sensor_toggle;
  logic [KPU_MAX_CORES*8-1:0]   m_clk_ratio;
  logic [KPU_MAX_CORES-1:0]     core_clk_en;
  logic [KPU_MAX_CORES-1:0]     core_skip;
  logic [KPU_MAX_CORES-1:0]     m_clk_ack;
  logic [KPU_MAX_CORES*6-1:0]   droop_margin;
  logic [KPU_MAX_PLANES*8-1:0]  m_vr_vid;
  logic [KPU_MAX_PLANES-1:0]    m_vr_req;
  logic [KPU_MAX_PLANES-1:0]    m_vr_ack;
  logic [KPU_MAX_PLANES*10-1:0] vr_imon;
  logic [KPU_MAX_PLANES-1:0]    vr_imon_toggle;
  int                           rail_vid[KPU_MAX_PLANES];  // regulator output, from the plant
  logic [KPU_MAX_CORES*8-1:0]   power_ratio;  // allocator output, for the timing of a switch only
} kpu_port_sample;

localparam int BOOT_RATIO = 8;
localparam int BOOT_VID = 'h40;

// Sequencer states as PLANE_STATE shows them
localparam int DV_BOOT_WAIT = 0;
localparam int DV_BOOT_REQ = 1;
localparam int DV_IDLE = 2;
localparam int DV_RAISE = 3;
localparam int DV_CLAMP = 4;
localparam int DV_LOWER_REQ = 5;
localparam int DV_RELEASE = 6;
localparam int DV_FAULT = 7;

// Safe VID that stands for the boot ceiling, below every table point
localparam int BOOT_CEILING_VID = -1;

// COMMIT LATENCIES
// Exact latencies from a commit cycle to the ports, as the interface
// specification gives them in Latency bounds.
localparam int COMMIT_CAP_RATIO = 4;        // lower SW or source cap
localparam int COMMIT_MODE_RATIO = 5;       // mode or VRHOT_EN that asserts a state
localparam int COMMIT_DRIVE_OE = 2;         // new drive request
localparam int COMMIT_THRESHOLD_RATIO = 6;  // threshold that sets a zone or chip state
localparam int COMMIT_DROOP_EN_SKIP = 3;    // DROOP_EN set in a droop

// Steps of the model from a field it takes to the port, counted as a commit
// latency. A source state taken in a step caps the ratio like a cap committed
// in it, and a threshold passes the zone and chip states one step before.
localparam int MODEL_SOURCE_RATIO = COMMIT_CAP_RATIO;
localparam int MODEL_DRIVE_OE = 2;
localparam int MODEL_THRESHOLD_RATIO = COMMIT_CAP_RATIO + 1;
localparam int MODEL_DROOP_EN_SKIP = 3;

// Steps that each field waits after the commit before the model takes it
localparam int MODE_DELAY = COMMIT_MODE_RATIO - MODEL_SOURCE_RATIO;
localparam int DRIVE_DELAY = COMMIT_DRIVE_OE - MODEL_DRIVE_OE;
localparam int THRESHOLD_DELAY = COMMIT_THRESHOLD_RATIO - MODEL_THRESHOLD_RATIO;
localparam int DROOP_EN_DELAY = COMMIT_DROOP_EN_SKIP - MODEL_DROOP_EN_SKIP;
localparam int FIELD_LINE = 4;  // longest delay plus one

// Committed fields of the pin, sensor and droop units on their way to the model
typedef struct {
  bit in_en, out_en, force_on;
  bit [KPU_MAX_PLANES-1:0] vrhot_en;
  int t0, h0, t1, h1, trip;
  bit [KPU_MAX_CORES-1:0] droop_en;
} kpu_unit_fields;

typedef struct {
  longint unsigned at;  // first step whose ratios use the table
  int vid[16];
  int ratio[16];
} kpu_table_change;

// Usable sum and unheld cores at a tick of the power estimate
typedef struct {
  longint unsigned cycle;
  int usable;     // A*
  int unheld;     // U
  bit uncertain;  // a fault flag left open changes h or w of some core
} kpu_hold_tick;

class kpu_refmodel;

  int num_cores;
  int num_planes;
  int num_sensors;
  int cores_per_plane;
  int sensors_per_zone;

  bit synced;       // a reset has been seen, so every state below is known
  bit config_lost;  // a commit may have happened unseen
  bit checking;     // the scoreboard compares, so the model's own checks report
  bit droop_unit;   // units in the build; a missing one acts as its neutral tie-off
  bit dvfs_unit;
  int need_lag;     // steps from the no-droop desired ratio to the need VID at a tick
  longint unsigned now;  // cycle of the sample being stepped
  longint unsigned step_no;
  int unsigned dvfs_errors;

  // REGISTER COPIES
  bit [31:0] shadow[bit [15:0]];
  bit [31:0] active[bit [15:0]];
  bit [31:0] wmask[bit [15:0]];
  bit        pending;
  bit        status_commit;
  bit [19:0] irq_en;
  int unsigned commits;

  // LOCK GROUPS
  bit [7:0] lock_bits;
  int lock_group[bit [15:0]];  // every RWS register of the build
  bit write_refused;  // the write completing in this step must answer pslverr
  longint unsigned lock_compares;
  int unsigned lock_mismatches;

  // DECODED ACTIVE FIELDS
  int tick_cycles;
  bit prochot_in_en, prochot_out_en, prochot_force;
  bit [KPU_MAX_PLANES-1:0] vrhot_en;
  int prochot_assert_w, prochot_deassert_w;
  int vrhot_assert_w, vrhot_deassert_w;
  int settle;
  bit trip_en, loss_trip_en;
  int t0, h0, t1, h1, trip_level, range_low, range_high, stale_ticks;
  int cmp_t0, cmp_h0, cmp_t1, cmp_h1, cmp_trip;  // thresholds as the model compares them
  int trim[];
  int cap_prochot_ratio, cap_prochot_duty;
  int cap_vrhot_ratio, cap_vrhot_duty;
  int cap_thermal_ratio, cap_thermal_duty;
  int dwell, hyst, slot_cycles;
  int trip_ratio;
  int trip_ratio_q;  // accepted point 0 as the resolver's stage 0 sees it
  int sw_ratio[], sw_duty[];
  int light, heavy, quiet, droop_ratio;
  bit droop_en[];
  int vf_vid[16], vf_ratio[16];  // accepted table
  int old_vid[16], old_ratio[16];  // table before the last accepted commit
  longint unsigned table_step;
  int hold_ticks, timeout_ticks;
  int prev_timeout_ticks;        // limit before the last commit that changed it
  longint unsigned timeout_step; // step of that commit

  // TIMEBASE
  int tick_count;

  // COMMITTED FIELDS IN FLIGHT
  kpu_unit_fields field_line[FIELD_LINE];  // newest first
  bit in_en_q, out_en_q, force_q;
  bit [KPU_MAX_PLANES-1:0] vrhot_en_q;
  bit droop_en_q[];

  // PROCHOT_N
  bit p_sync1, p_sync2, p_filt;
  int p_count;
  bit blank_on;
  int blank_count;
  bit oe;

  // POWER BRAKE
  bit brake_en;
  int brake_assert_w, brake_deassert_w;
  int brake_cap_ratio, brake_cap_duty;
  int ramp_period, ramp_step, ramp_duty_step;
  int gate_lag;                 // cycles from the catch-up bits to the gate
  bit b_sync1, b_sync2, b_filt;
  int b_count;
  int present_ratio, present_duty;  // P and Q
  bit brake_busy;               // in force or ramping
  bit brake_in_force;           // in the last cycle stepped
  bit brake_ramp;               // HW_STATE.BRAKE_RAMP
  int ramp_count;
  bit lower_ratio_due, lower_duty_due;
  bit sts_brake;
  bit gate_hist[8];             // every core caught up, newest first
  bit [3:0] plane_caught[KPU_MAX_PLANES];  // every core of the plane caught up, newest at bit 0
  int present_hist[8];          // P and Q of each cycle, newest first
  bit gate_now;                 // gate of the last cycle stepped
  bit held_below[];             // per plane, another event below P or Q, formed with T
  bit own_below[];              // per core, own cap below P, formed with T
  // Catch-up terms on their way to the gate: bit 0 duty and other events,
  // bit 1 own cap below P, bit 2 ratio
  int gate_pipe1[], gate_pipe2[];
  // Brake happenings of the last cycle stepped, as bits: 0 assert, 1 release,
  // 2 ramp end, 3 ramp step, 4 tick with the gate closed
  int brake_happened;
  int unsigned brake_asserts, brake_releases, ramp_ends, ramp_steps, gate_closed_ticks;

  // VRHOT_N
  bit v_sync1[], v_sync2[], v_filt[];
  int v_count[];

  // SENSORS
  bit t_sync1[], t_sync2[], t_prev[];
  int t_fill;  // toggle stages loaded from the pins since reset
  int code_reg[];
  bit sampled[];
  int stale_count[];
  bit stale[];
  bit sensor_low[];
  bit sensor_high[];
  int value[];
  bit valid[];
  bit zone_warm[];
  bit hot;
  bit trip;
  bit thermtrip_n;

  // RESOLVER AND DUTY MODULATOR, PER CORE
  int t_ratio[], t_duty[];  // target, registered
  int d_ratio[], d_duty[];  // desired
  int r_count[], r_low[];   // ratio dwell
  int u_count[], u_low[];   // duty dwell
  int ratio_out[];
  int duty_out[];
  bit en_out[];
  int slot;                 // slot of core 0
  int slot_count;
  int tn_ratio[], dn_ratio[];  // no-droop target and desired
  int rn_count[], rn_low[];
  int t_cause[], t_cause_d[];  // source bits registered with T
  int cause_out[];
  int ratio_alt[];          // ratio with the plane's next ceiling, while its window is open
  int d_out[];              // desired ratio behind ratio_out
  int power_cap[];

  // EVENT HOLD, PER CORE
  // hold_cap holds the own cap registered with T, with the event flag at bit
  // 9. The pipe carries it with the catch-up compare at bit 8 to the cycle
  // whose m_clk_ratio it is behind.
  int hold_cap[];
  int hold_pipe1[], hold_pipe2[];
  bit hold[], hold_window[];
  bit hold_alt[], window_alt[];  // with the other fault flag while one is open
  bit hold_alt_on[];             // per plane
  // Fault state of the sequencer by cycle, newest at bit 0, in the timing
  // taken and in the latest one that the specification allows
  bit [2:0] fault_hist[], fault_hist_alt[];
  bit fault_next[];
  longint unsigned fault_at[], fault_alt_at[];
  bit hold_tick_last;
  int usable_sum;                // A* of the latest cycle
  longint unsigned usable_moved; // cycle in which A* last changed
  kpu_hold_tick hold_records[$];
  int unsigned hold_tick_count, hold_unsure_count;

  // POWER CAP EXPECTATION
  bit pcap_pending;
  int pcap_next[];
  longint pcap_earliest, pcap_latest;
  bit pcap_reported;
  longint unsigned pcap_unsure_from, pcap_unsure_to;  // switches from a budget left uncertain
  int unsigned pcap_unsure_switches;

  // DROOP
  int margin_reg[];
  bit skip_state[], heavy_state[];
  int quiet_count[];
  bit skip_out[];

  // STATUS BITS KEPT BY THE MODEL
  bit sts_vr_timeout, sts_vf_reject;
  bit sts_vr_timeout_due;  // a wait limit's set, taken in the next cycle

  // DVFS SEQUENCER, PER PLANE
  int pl_state[];
  int ack_vid[], safe_vid[], target_vid[], req_vid[];
  bit boot_done[];
  bit ack_s1[], ack_s2[];
  bit ack_seen[];         // synchronized acknowledge high during this request
  int ack_steps[];        // steps since it was seen high with the request still up
  longint unsigned ack_step[];  // step in which it was first seen high
  int hold_count[];
  int wait_ticks[];
  int clamp_steps[];
  bit clamp_settled[];    // every core settled at the clamp's ceiling since the clamp began
  int due_steps[];
  longint unsigned abandon_step[];
  bit req_q[];
  int vid_q[];
  bit req_reported[];
  int need_hist[KPU_MAX_PLANES][8];  // need VID, newest first
  int need_ratio_hist[KPU_MAX_PLANES][8];  // plane's highest no-droop desired ratio behind it
  int raised[], lowered[], timeouts[], boots[];
  // Acknowledge count of a waiting request
  int low_wait_ticks[];
  bit setup_held[];       // m_vr_vid presented with the request held back
  bit low_wait_on[];      // counting since the last restart
  bit fault_exit_due[];
  longint unsigned low_wait_start[];  // first cycle of the latest count
  longint unsigned low_wait_limit[];  // cycle in which the latest such limit ran out
  int low_wait_timeouts[];
  int settled_vid[];
  // Ceiling as the ratio path sees it, held as the safe VID it comes from, with
  // a window in which either value is taken
  int ceil_cur[], ceil_next[];
  bit ceil_pending[];
  longint unsigned ceil_from[], ceil_to[];
  int ceil_locks;
  // A need that moves near a tick leaves the design's hold decision open, so
  // a second ceiling is also taken for a while.
  int unc_ceil[];
  longint unsigned unc_until[];
  // A later event can replace a pending ceiling before the ports show it,
  // but the design still passes through it, so every such ceiling is also
  // taken until the ports show it or the window closes.
  int passed_ceil[KPU_MAX_PLANES][4];
  int passed_count[KPU_MAX_PLANES];
  int extra_vid[KPU_MAX_PLANES][5];  // ceilings taken besides the present and the next one
  int extra_count[KPU_MAX_PLANES];
  // Table behind the ratio path's ceiling, which follows a commit by a fixed delay
  int path_vid[16], path_ratio[16];
  kpu_table_change table_queue[$];

  // CURRENT LIMITER
  kpu_icc_model icc;
  kpu_icc_out icc_now;          // limiter outputs in the cycle being stepped
  int icc_cap_ratio, icc_cap_duty;  // CAP_CURRENT
  bit [7:0] icc_en;
  int icc_shift, icc_limit, icc_hyst, icc_sustained, icc_stale_ticks, icc_kp, icc_ki, icc_backoff;
  bit icc_loop_en;
  int icc_r0, icc_r15;  // accepted table as the limiter takes it
  int icc_amax[KPU_MAX_PLANES][2];  // highest m_clk_ratio of each plane, newest first
  bit icc_peak_event[KPU_MAX_PLANES];  // peak source in force through its peak state
  bit icc_peak_force[KPU_MAX_PLANES];  // peak source in force
  int icc_own_cap[KPU_MAX_PLANES];     // sustained cap, or CAP_CURRENT of a stale-only peak source
  int icc_own_duty[KPU_MAX_PLANES];    // CAP_CURRENT duty of a stale-only peak source, else 32
  bit sts_icc_peak, sts_icc_stale, sts_icc_floor;
  bit [2:0] sts_icc_due;
  bit [7:0] icc_held;
  bit [7:0] icc_raise_next;  // raise flag of the next cycle
  // Sustained caps by the cycle from which they are in force, for the allocator
  typedef struct {
    longint unsigned from;
    int cap[KPU_MAX_PLANES];
  } kpu_icc_caps;
  kpu_icc_caps icc_cap_log[$];

  // CLOCK GENERATOR PORTS, PREVIOUS SAMPLE
  int ratio_prev[];
  bit cack_prev[];
  longint unsigned ratio_change[];

  function new(int num_cores, int num_planes, int num_sensors);
    this.num_cores = num_cores;
    this.num_planes = num_planes;
    this.num_sensors = num_sensors;
    cores_per_plane = num_cores / num_planes;
    sensors_per_zone = num_sensors / num_planes;
    trim = new[num_sensors];
    sw_ratio = new[num_cores];
    sw_duty = new[num_cores];
    held_below = new[num_planes];
    own_below = new[num_cores];
    gate_pipe1 = new[num_cores];
    gate_pipe2 = new[num_cores];
    gate_lag = 2;
    v_sync1 = new[num_planes];
    v_sync2 = new[num_planes];
    v_filt = new[num_planes];
    v_count = new[num_planes];
    t_sync1 = new[num_sensors];
    t_sync2 = new[num_sensors];
    t_prev = new[num_sensors];
    code_reg = new[num_sensors];
    sampled = new[num_sensors];
    stale_count = new[num_sensors];
    stale = new[num_sensors];
    sensor_low = new[num_sensors];
    sensor_high = new[num_sensors];
    value = new[num_sensors];
    valid = new[num_sensors];
    zone_warm = new[num_planes];
    t_ratio = new[num_cores];
    t_duty = new[num_cores];
    d_ratio = new[num_cores];
    d_duty = new[num_cores];
    r_count = new[num_cores];
    r_low = new[num_cores];
    u_count = new[num_cores];
    u_low = new[num_cores];
    ratio_out = new[num_cores];
    duty_out = new[num_cores];
    en_out = new[num_cores];
    tn_ratio = new[num_cores];
    dn_ratio = new[num_cores];
    rn_count = new[num_cores];
    rn_low = new[num_cores];
    t_cause = new[num_cores];
    t_cause_d = new[num_cores];
    cause_out = new[num_cores];
    ratio_alt = new[num_cores];
    d_out = new[num_cores];
    power_cap = new[num_cores];
    hold_cap = new[num_cores];
    hold_pipe1 = new[num_cores];
    hold_pipe2 = new[num_cores];
    hold = new[num_cores];
    hold_window = new[num_cores];
    hold_alt = new[num_cores];
    window_alt = new[num_cores];
    hold_alt_on = new[num_planes];
    fault_hist = new[num_planes];
    fault_hist_alt = new[num_planes];
    fault_next = new[num_planes];
    fault_at = new[num_planes];
    fault_alt_at = new[num_planes];
    pcap_next = new[num_cores];
    droop_en = new[num_cores];
    droop_en_q = new[num_cores];
    margin_reg = new[num_cores];
    skip_state = new[num_cores];
    heavy_state = new[num_cores];
    quiet_count = new[num_cores];
    skip_out = new[num_cores];
    ratio_prev = new[num_cores];
    cack_prev = new[num_cores];
    ratio_change = new[num_cores];
    pl_state = new[num_planes];
    ack_vid = new[num_planes];
    safe_vid = new[num_planes];
    target_vid = new[num_planes];
    req_vid = new[num_planes];
    boot_done = new[num_planes];
    ack_s1 = new[num_planes];
    ack_s2 = new[num_planes];
    ack_seen = new[num_planes];
    ack_steps = new[num_planes];
    ack_step = new[num_planes];
    hold_count = new[num_planes];
    wait_ticks = new[num_planes];
    clamp_steps = new[num_planes];
    clamp_settled = new[num_planes];
    due_steps = new[num_planes];
    abandon_step = new[num_planes];
    req_q = new[num_planes];
    vid_q = new[num_planes];
    req_reported = new[num_planes];
    raised = new[num_planes];
    lowered = new[num_planes];
    timeouts = new[num_planes];
    boots = new[num_planes];
    low_wait_ticks = new[num_planes];
    fault_exit_due = new[num_planes];
    setup_held = new[num_planes];
    low_wait_on = new[num_planes];
    low_wait_start = new[num_planes];
    low_wait_limit = new[num_planes];
    low_wait_timeouts = new[num_planes];
    settled_vid = new[num_planes];
    ceil_cur = new[num_planes];
    ceil_next = new[num_planes];
    ceil_pending = new[num_planes];
    ceil_from = new[num_planes];
    ceil_to = new[num_planes];
    unc_ceil = new[num_planes];
    unc_until = new[num_planes];
    droop_unit = 1'b1;
    dvfs_unit = 1'b1;
    need_lag = 3;
    for (int z = 0; z < num_planes; z++) settled_vid[z] = 255;
    icc = new(num_planes);
    build_map();
    build_lock_groups();
    synced = 1'b0;
  endfunction

  // REGISTER MAP
  // Only the registers that steer the modelled outputs are kept.
  function void add_reg(bit [15:0] addr, bit [31:0] mask, bit [31:0] reset_value);
    wmask[addr] = mask;
    shadow[addr] = reset_value;
  endfunction

  function void build_map();
    bit [7:0] planes;
    planes = 8'((1 << num_planes) - 1);
    wmask.delete();
    shadow.delete();
    add_reg(REG_TIMEBASE, 32'h03FF_03FF, {16'd1, 16'd425});
    add_reg(REG_PIN_CTRL, 32'h0000_FF07, {16'd0, planes, 8'h01});
    add_reg(REG_PROCHOT_FILTER, 32'hFFFF_FFFF, {16'd4, 16'd4});
    add_reg(REG_VRHOT_FILTER, 32'hFFFF_FFFF, {16'd4, 16'd4});
    add_reg(REG_PROCHOT_SETTLE, 32'h0000_FFFF, 32'd64);
    add_reg(REG_BRAKE_CTRL, 32'h0000_0001, 32'h1);
    add_reg(REG_BRAKE_FILTER, 32'hFFFF_FFFF, {16'd4, 16'd4});
    add_reg(REG_BRAKE_CAP, 32'h0000_3FFF, {18'd0, 6'd16, 8'd8});
    add_reg(REG_BRAKE_RAMP, 32'h3FFF_03FF, {2'd0, 6'd2, 8'd8, 6'd0, 10'd10});
    add_reg(REG_THERM_CTRL, 32'h0000_0003, 32'h1);
    add_reg(REG_THERM_T0, 32'h03FF_03FF, {16'd8, 16'd380});
    add_reg(REG_THERM_T1, 32'h03FF_03FF, {16'd8, 16'd400});
    add_reg(REG_THERM_TRIP, 32'h0000_03FF, 32'd460);
    add_reg(REG_SENSOR_RANGE, 32'h03FF_03FF, {16'd1023, 16'd0});
    add_reg(REG_SENSOR_STALE, 32'h0000_FFFF, 32'd1000);
    for (int s = 0; s < num_sensors; s++) add_reg(reg_sensor_trim(s), 32'h0000_00FF, 32'd0);
    add_reg(REG_CAP_PROCHOT, 32'h0000_3FFF, {18'd0, 6'd16, 8'd8});
    add_reg(REG_CAP_VRHOT, 32'h0000_3FFF, {18'd0, 6'd16, 8'd8});
    add_reg(REG_CAP_THERMAL, 32'h0000_3FFF, {18'd0, 6'd32, 8'd8});
    add_reg(REG_RESOLVE_CTRL, 32'h00FF_FFFF, {8'd0, 8'd1, 16'd425});
    add_reg(REG_DUTY_CTRL, 32'h0000_003F, 32'd1);
    for (int i = 0; i < 16; i++) add_reg(reg_vf_point(i), 32'h0000_FFFF, {16'd0, 8'd8, 8'h40});
    add_reg(REG_DVFS_HOLD, 32'h0000_FFFF, 32'd10);
    add_reg(REG_DVFS_TIMEOUT, 32'h0000_FFFF, 32'd100);
    add_reg(REG_DROOP_CTRL, 32'hFFFF_3F3F, {16'd16, 16'd0});
    add_reg(REG_DROOP_CAP, 32'h0000_00FF, 32'd8);
    for (int w = 0; w * 32 < num_cores; w++) begin
      bit [31:0] cores;
      cores = (num_cores - 32 * w >= 32) ? 32'hFFFF_FFFF : 32'((64'd1 << (num_cores - 32 * w)) - 1);
      add_reg(reg_droop_en(w), cores, cores);
    end
    for (int n = 0; n < num_cores; n++) add_reg(reg_sw_cap(n), 32'h0000_3FFF, {18'd0, 6'd32, 8'd255});
    build_icc_map();
  endfunction

  // LOCK GROUP TABLE
  function void add_group(int group, bit [15:0] addr);
    lock_group[addr] = group;
  endfunction

  // Indexed registers are entered for the build's cores and sensors only,
  // because those beyond answer pslverr as unmapped whatever LOCK holds.
  function void build_lock_groups();
    lock_group.delete();

    // TIMEBASE
    add_group(0, REG_TIMEBASE);

    // PIN, THE BRAKE INCLUDED
    add_group(1, REG_PIN_CTRL);
    add_group(1, REG_PROCHOT_FILTER);
    add_group(1, REG_VRHOT_FILTER);
    add_group(1, REG_PROCHOT_SETTLE);
    add_group(1, REG_BRAKE_CTRL);
    add_group(1, REG_BRAKE_FILTER);
    add_group(1, REG_BRAKE_CAP);
    add_group(1, REG_BRAKE_RAMP);

    // SENSOR
    add_group(2, REG_THERM_CTRL);
    add_group(2, REG_THERM_T0);
    add_group(2, REG_THERM_T1);
    add_group(2, REG_THERM_TRIP);
    add_group(2, REG_SENSOR_RANGE);
    add_group(2, REG_SENSOR_STALE);
    for (int i = 0; i < num_sensors; i++) add_group(2, 16'h0300 + 16'(4 * i));

    // DROOP
    add_group(3, REG_DROOP_CTRL);
    add_group(3, REG_DROOP_CAP);
    for (int w = 0; w * 32 < num_cores; w++) add_group(3, 16'h0610 + 16'(4 * w));

    // RESOLVER
    add_group(4, REG_CAP_PROCHOT);
    add_group(4, REG_CAP_VRHOT);
    add_group(4, REG_CAP_THERMAL);
    add_group(4, REG_RESOLVE_CTRL);
    add_group(4, REG_DUTY_CTRL);
    add_group(4, REG_CAP_CURRENT);
    for (int i = 0; i < num_cores; i++) add_group(4, 16'h1000 + 16'(4 * i));

    // POWER
    add_group(5, REG_PWR_WEIGHT);
    add_group(5, REG_PWR_CTRL);
    add_group(5, REG_LEAK_GRID);
    add_group(5, REG_PL_SUSTAINED);
    add_group(5, REG_PL_BURST);
    add_group(5, REG_TEMP_TARGET);
    add_group(5, REG_GAIN_SUSTAINED);
    add_group(5, REG_GAIN_BURST);
    add_group(5, REG_GAIN_TEMP);
    add_group(5, REG_LOOP_MARGIN);
    for (int i = 0; i < 64; i++) add_group(5, 16'h0A00 + 16'(4 * i));
    for (int i = 0; i < num_cores; i++) add_group(5, 16'h1200 + 16'(4 * i));
    add_group(5, REG_ICC_CTRL);
    add_group(5, REG_ICC_PEAK);
    add_group(5, REG_ICC_SUSTAINED);
    add_group(5, REG_ICC_STALE);
    add_group(5, REG_GAIN_CURRENT);
    add_group(5, REG_ICC_LOOP);

    // DVFS
    for (int i = 0; i < 16; i++) add_group(6, 16'h0800 + 16'(4 * i));
    add_group(6, REG_DVFS_HOLD);
    add_group(6, REG_DVFS_TIMEOUT);

    // TELEMETRY
    add_group(7, REG_TELEM_CTRL);
  endfunction

  function void reset_config();
    build_map();
    active = shadow;
    decode_active(1'b1);
    lock_bits = '0;
    write_refused = 1'b0;
    pending = 1'b0;
    status_commit = 1'b0;
    irq_en = '0;
  endfunction

  static function int duty_clamp(int d);
    return (d > 32) ? 32 : d;
  endfunction

  static function int at_least_one(int n);
    return (n < 1) ? 1 : n;
  endfunction

  // The DVFS unit refuses a table whose points fall in VID or ratio, and then
  // keeps its previous points, so the trip ratio only moves with a monotone table.
  function bit vf_monotone();
    for (int i = 1; i < 16; i++) begin
      if (active[reg_vf_point(i)][7:0] < active[reg_vf_point(i-1)][7:0]) return 1'b0;
      if (active[reg_vf_point(i)][15:8] < active[reg_vf_point(i-1)][15:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void decode_active(bit at_reset);
    bit [31:0] r;
    r = active[REG_TIMEBASE];
    tick_cycles = at_least_one(r[9:0]);
    r = active[REG_PIN_CTRL];
    prochot_in_en = r[0];
    prochot_out_en = r[1];
    prochot_force = r[2];
    vrhot_en = r[15:8];
    r = active[REG_PROCHOT_FILTER];
    prochot_assert_w = at_least_one(r[15:0]);
    prochot_deassert_w = at_least_one(r[31:16]);
    r = active[REG_VRHOT_FILTER];
    vrhot_assert_w = at_least_one(r[15:0]);
    vrhot_deassert_w = at_least_one(r[31:16]);
    settle = active[REG_PROCHOT_SETTLE][15:0];
    brake_en = active[REG_BRAKE_CTRL][0];
    r = active[REG_BRAKE_FILTER];
    brake_assert_w = at_least_one(r[15:0]);
    brake_deassert_w = at_least_one(r[31:16]);
    r = active[REG_BRAKE_CAP];
    brake_cap_ratio = r[7:0];
    brake_cap_duty = duty_clamp(r[13:8]);
    r = active[REG_BRAKE_RAMP];
    ramp_period = at_least_one(r[9:0]);
    ramp_step = at_least_one(r[23:16]);
    ramp_duty_step = at_least_one(r[29:24]);
    r = active[REG_THERM_CTRL];
    trip_en = r[0];
    loss_trip_en = r[1];
    r = active[REG_THERM_T0];
    t0 = r[9:0];
    h0 = r[25:16];
    r = active[REG_THERM_T1];
    t1 = r[9:0];
    h1 = r[25:16];
    trip_level = active[REG_THERM_TRIP][9:0];
    r = active[REG_SENSOR_RANGE];
    range_low = r[9:0];
    range_high = r[25:16];
    stale_ticks = active[REG_SENSOR_STALE][15:0];
    for (int s = 0; s < num_sensors; s++) trim[s] = $signed(active[reg_sensor_trim(s)][7:0]);
    r = active[REG_CAP_PROCHOT];
    cap_prochot_ratio = r[7:0];
    cap_prochot_duty = duty_clamp(r[13:8]);
    r = active[REG_CAP_VRHOT];
    cap_vrhot_ratio = r[7:0];
    cap_vrhot_duty = duty_clamp(r[13:8]);
    r = active[REG_CAP_THERMAL];
    cap_thermal_ratio = r[7:0];
    cap_thermal_duty = duty_clamp(r[13:8]);
    r = active[REG_RESOLVE_CTRL];
    dwell = at_least_one(r[15:0]);
    hyst = r[23:16];
    slot_cycles = active[REG_DUTY_CTRL][5:0];
    slot_cycles = (slot_cycles < 1) ? 1 : (slot_cycles > 32) ? 32 : slot_cycles;
    if (at_reset || vf_monotone()) begin
      old_vid = vf_vid;
      old_ratio = vf_ratio;
      for (int i = 0; i < 16; i++) begin
        vf_vid[i] = active[reg_vf_point(i)][7:0];
        vf_ratio[i] = active[reg_vf_point(i)][15:8];
      end
      if (at_reset) begin
        old_vid = vf_vid;
        old_ratio = vf_ratio;
      end
      table_step = step_no;
    end else begin
      sts_vf_reject = 1'b1;
    end
    trip_ratio = vf_ratio[0];
    hold_ticks = at_least_one(active[REG_DVFS_HOLD][15:0]);
    if (at_reset || at_least_one(active[REG_DVFS_TIMEOUT][15:0]) != timeout_ticks) begin
      prev_timeout_ticks = at_reset ? at_least_one(active[REG_DVFS_TIMEOUT][15:0]) : timeout_ticks;
      timeout_step = step_no;
    end
    timeout_ticks = at_least_one(active[REG_DVFS_TIMEOUT][15:0]);
    r = active[REG_DROOP_CTRL];
    light = r[5:0];
    heavy = r[13:8];
    quiet = at_least_one(r[31:16]);
    droop_ratio = active[REG_DROOP_CAP][7:0];
    for (int c = 0; c < num_cores; c++) droop_en[c] = active[reg_droop_en(c / 32)][c % 32];
    for (int n = 0; n < num_cores; n++) begin
      sw_ratio[n] = active[reg_sw_cap(n)][7:0];
      sw_duty[n] = duty_clamp(active[reg_sw_cap(n)][13:8]);
    end
    decode_icc();
  endfunction

  function kpu_unit_fields unit_fields();
    kpu_unit_fields f;
    f.in_en = prochot_in_en;
    f.out_en = prochot_out_en;
    f.force_on = prochot_force;
    f.vrhot_en = vrhot_en;
    f.t0 = t0;
    f.h0 = h0;
    f.t1 = t1;
    f.h1 = h1;
    f.trip = trip_level;
    f.droop_en = '0;
    for (int c = 0; c < num_cores; c++) f.droop_en[c] = droop_en[c];
    return f;
  endfunction

  // Moves the committed fields one step along, and takes each one that has
  // waited out its delay.
  function void field_step(bit at_reset);
    kpu_unit_fields f;
    for (int k = FIELD_LINE - 1; k > 0; k--) field_line[k] = at_reset ? unit_fields() : field_line[k-1];
    field_line[0] = unit_fields();
    f = field_line[MODE_DELAY];
    in_en_q = f.in_en;
    vrhot_en_q = f.vrhot_en;
    f = field_line[DRIVE_DELAY];
    out_en_q = f.out_en;
    force_q = f.force_on;
    f = field_line[THRESHOLD_DELAY];
    cmp_t0 = f.t0;
    cmp_h0 = f.h0;
    cmp_t1 = f.t1;
    cmp_h1 = f.h1;
    cmp_trip = f.trip;
    f = field_line[DROOP_EN_DELAY];
    for (int c = 0; c < num_cores; c++) droop_en_q[c] = f.droop_en[c];
  endfunction

  // RESET
  function void reset_state();
    reset_config();
    field_step(1'b1);
    tick_count = 0;

    trip_ratio_q = trip_ratio;
    p_sync1 = 1'b1;
    p_sync2 = 1'b1;
    p_filt = 1'b0;
    p_count = 0;
    blank_on = (settle != 0);
    blank_count = 0;
    oe = 1'b0;

    for (int z = 0; z < num_planes; z++) begin
      v_sync1[z] = 1'b1;
      v_sync2[z] = 1'b1;
      v_filt[z] = 1'b0;
      v_count[z] = 0;
      zone_warm[z] = 1'b0;
    end

    for (int s = 0; s < num_sensors; s++) begin
      t_sync1[s] = 1'b0;
      t_sync2[s] = 1'b0;
      t_prev[s] = 1'b0;
      code_reg[s] = 0;
      sampled[s] = 1'b0;
      stale_count[s] = 0;
      stale[s] = 1'b0;
      sensor_low[s] = 1'b0;
      sensor_high[s] = 1'b0;
      value[s] = 0;
      valid[s] = 1'b0;
    end
    t_fill = 0;
    hot = 1'b0;
    trip = 1'b0;
    thermtrip_n = 1'b1;

    for (int c = 0; c < num_cores; c++) begin
      t_ratio[c] = 255;
      t_duty[c] = 32;
      d_ratio[c] = 8;
      d_duty[c] = 32;
      r_count[c] = 0;
      r_low[c] = 255;
      u_count[c] = 0;
      u_low[c] = 32;
      ratio_out[c] = 8;
      duty_out[c] = 32;
      en_out[c] = 1'b1;
    end
    slot = 0;
    slot_count = 0;

    for (int c = 0; c < num_cores; c++) begin
      tn_ratio[c] = 255;
      dn_ratio[c] = 8;
      rn_count[c] = 0;
      rn_low[c] = 255;
      t_cause[c] = 0;
      t_cause_d[c] = 0;
      cause_out[c] = 0;
      ratio_alt[c] = 8;
      d_out[c] = 8;
      power_cap[c] = 255;
      hold_cap[c] = 255;
      hold_pipe1[c] = 0;
      hold_pipe2[c] = 0;
      hold[c] = 1'b0;
      hold_window[c] = 1'b0;
      hold_alt[c] = 1'b0;
      window_alt[c] = 1'b0;
      margin_reg[c] = 63;
      skip_state[c] = 1'b0;
      heavy_state[c] = 1'b0;
      quiet_count[c] = 0;
      skip_out[c] = 1'b0;
      ratio_prev[c] = 8;
      cack_prev[c] = 1'b0;
      ratio_change[c] = step_no;
    end
    pcap_pending = 1'b0;
    pcap_reported = 1'b0;
    pcap_unsure_from = 1;
    pcap_unsure_to = 0;
    sts_vr_timeout = 1'b0;
    sts_vr_timeout_due = 1'b0;
    sts_vf_reject = 1'b0;
    reset_brake();

    for (int z = 0; z < num_planes; z++) begin
      pl_state[z] = DV_BOOT_WAIT;
      ack_vid[z] = 0;
      safe_vid[z] = 0;
      target_vid[z] = 0;
      req_vid[z] = BOOT_VID;
      boot_done[z] = 1'b0;
      ack_s1[z] = 1'b1;
      ack_s2[z] = 1'b1;
      ack_seen[z] = 1'b0;
      ack_steps[z] = 0;
      hold_count[z] = 0;
      wait_ticks[z] = 0;
      clamp_steps[z] = 0;
      clamp_settled[z] = 1'b0;
      due_steps[z] = 0;
      abandon_step[z] = 0;
      req_q[z] = 1'b0;
      vid_q[z] = BOOT_VID;
      req_reported[z] = 1'b0;
      low_wait_ticks[z] = 0;
      setup_held[z] = 1'b0;
      low_wait_on[z] = 1'b0;
      fault_exit_due[z] = 1'b0;
      for (int k = 0; k < 8; k++) begin
        need_hist[z][k] = BOOT_VID;
        need_ratio_hist[z][k] = BOOT_RATIO;
      end
      ceil_cur[z] = BOOT_CEILING_VID;
      ceil_next[z] = ceil_cur[z];
      ceil_pending[z] = 1'b0;
      passed_count[z] = 0;
      extra_count[z] = 0;
      low_seen[z] = 1'b0;
      low_first[z] = 0;
      unc_until[z] = 0;
      vid_moved[z] = 0;
      idle_step[z] = 0;
      hold_alt_on[z] = 1'b0;
      fault_hist[z] = '0;
      fault_hist_alt[z] = '0;
      fault_next[z] = 1'b0;
      fault_at[z] = 0;
      fault_alt_at[z] = 0;
    end
    reset_icc();
    hold_tick_last = 1'b0;
    usable_sum = 0;
    usable_moved = 0;
    hold_records.delete();
    path_vid = vf_vid;
    path_ratio = vf_ratio;
    table_queue.delete();
    synced = 1'b1;
    config_lost = 1'b0;
  endfunction

  // APB WRITES
  // A write lands as the model predicts, whatever pslverr the design gave,
  // so a locked write that the design lets through leaves the shadow as it
  // was and later commits are still predicted from the specified state.
  function bit apb_write_seen(input kpu_port_sample s);
    return s.psel === 1'b1 && s.penable === 1'b1 && s.pready === 1'b1 && s.pwrite === 1'b1;
  endfunction

  function bit apb_write_done(input kpu_port_sample s);
    return apb_write_seen(s) && !write_refused;
  endfunction

  // Compares pslverr of a completed write to LOCK or to a grouped register
  // with the lock model, and takes a LOCK write after the compare, because
  // it holds from the next transfer on.
  function void lock_step(input kpu_port_sample s);
    bit [15:0] addr;
    bit expected;
    write_refused = 1'b0;
    if (!apb_write_seen(s)) return;
    addr = {s.paddr[15:2], 2'b00};
    if (addr == REG_LOCK) expected = 1'b0;
    else if (lock_group.exists(addr)) expected = lock_bits[lock_group[addr]];
    else return;

    lock_compares++;
    tb_checks++;
    if (s.pslverr !== expected) begin
      lock_mismatches++;
      if (lock_mismatches <= 20)
        tb_fail($sformatf("cycle %0d: write 0x%08h strobes %04b to 0x%04h answered pslverr %b, lock model expects %0b (LOCK 0x%02h)",
                          now, s.pwdata, s.pstrb, addr, s.pslverr, expected, lock_bits));
    end
    write_refused = expected;
    if (addr == REG_LOCK && s.pstrb[0]) lock_bits |= s.pwdata[7:0];
  endfunction

  static function bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function bit commit_observable();
    return irq_en == 20'h00001 && !status_commit;
  endfunction

  // STEP
  // Advances the model over cycle n, whose ports are in s, and leaves the
  // predicted outputs of cycle n+1. commit_now is set when the interval
  // boundary fell in cycle n.
  function void step(input kpu_port_sample s, input bit commit_now);
    bit tick;
    bit ext;
    bit vr_active[KPU_MAX_PLANES];
    bit thermal[KPU_MAX_PLANES];
    bit oe_next;
    bit [15:0] addr;
    bit [31:0] data;
    bit [31:0] mask;
    int hot_count;
    int top_seen, top_next;
    bit fault_main[KPU_MAX_PLANES], fault_alt[KPU_MAX_PLANES];
    int usable_total, unheld;
    bit caught_up;
    bit [KPU_MAX_PLANES-1:0] plane_up;

    step_no++;
    brake_happened = 0;
    if (s.rst_n !== 1'b1) begin
      reset_state();
      return;
    end
    if (!synced) return;
    lock_step(s);

    // STATUS CLEARS BY SOFTWARE
    // Applied ahead of this cycle's hardware sets, so a set in the same cycle wins.
    if (apb_write_done(s) && {s.paddr[15:2], 2'b00} == REG_STATUS && s.pstrb[1]) begin
      if (s.pwdata[12]) sts_vr_timeout = 1'b0;
      if (s.pwdata[13]) sts_vf_reject = 1'b0;
    end
    if (apb_write_done(s) && {s.paddr[15:2], 2'b00} == REG_STATUS && s.pstrb[2]) begin
      if (s.pwdata[16]) sts_brake = 1'b0;
      if (s.pwdata[STS_ICC_PEAK]) sts_icc_peak = 1'b0;
      if (s.pwdata[STS_ICC_STALE]) sts_icc_stale = 1'b0;
      if (s.pwdata[STS_ICC_FLOOR]) sts_icc_floor = 1'b0;
    end
    icc_status_step();
    // A wait limit in cycle n shows in STATUS from n + 2, so its set meets a
    // clear written in n + 1, not one in n.
    if (sts_vr_timeout_due) sts_vr_timeout = 1'b1;
    sts_vr_timeout_due = 1'b0;

    power_cap_step(s);
    if (dvfs_unit) rail_check(s);
    for (int z = 0; z < num_planes; z++) begin
      for (int k = passed_count[z] - 1; k >= 0; k--) begin
        if (shows_passed(z, passed_ceil[z][k], s)) begin
          pass_ceiling(z, k);
          break;
        end
      end
      if (ceil_pending[z] && step_no > ceil_to[z]) begin
        ceil_cur[z] = ceil_next[z];
        ceil_pending[z] = 1'b0;
        passed_count[z] = 0;
      end
    end
    // Point 15 behind this sample's ratios, and the one that the own cap
    // takes now, which reaches the sequencer one step before the ceiling path
    top_seen = path_ratio[15];
    while (table_queue.size() > 0 && table_queue[0].at <= step_no) begin
      path_vid = table_queue[0].vid;
      path_ratio = table_queue[0].ratio;
      void'(table_queue.pop_front());
    end
    top_next = (table_queue.size() > 0 && table_queue[0].at <= step_no + 1) ?
        table_queue[0].ratio[15] : path_ratio[15];

    // TIMEBASE
    tick = (tick_count + 1 >= tick_cycles);
    tick_count = tick ? 0 : tick_count + 1;

    // SOURCE STATES OF THIS CYCLE
    ext = in_en_q && (p_filt || blank_on || oe);
    for (int z = 0; z < num_planes; z++) begin
      vr_active[z] = v_filt[z] && vrhot_en_q[z];
      thermal[z] = zone_warm[z] || hot;
    end

    // DVFS SEQUENCER
    // Runs ahead of the resolver, so a ceiling window that opens now already
    // covers this cycle's ratio.
    if (dvfs_unit) dvfs_step(s, tick);

    // FAULT FLAG OF THE CEILING
    // The flag is registered with the ceiling register and reaches h with
    // the ceiling two cycles later. A fault that m_vr_req shows has an exact
    // cycle. A timeout in the release wait and the end of a fault do not,
    // so h and w are also formed with the latest cycle while it may differ.
    for (int z = 0; z < num_planes; z++) begin
      bit state, state_alt;
      state = fault_hist[z][0];
      state_alt = fault_hist_alt[z][0];
      if (now >= fault_at[z]) state = fault_next[z];
      if (now >= fault_alt_at[z]) state_alt = fault_next[z];
      fault_hist[z] = {fault_hist[z][1:0], state};
      fault_hist_alt[z] = {fault_hist_alt[z][1:0], state_alt};
      fault_main[z] = fault_hist[z][2];
      fault_alt[z] = fault_hist_alt[z][2];
      if (fault_hist[z] != fault_hist_alt[z]) hold_alt_on[z] = 1'b1;
    end
    usable_total = 0;
    unheld = 0;
    caught_up = 1'b1;
    plane_up = '1;

    brake_step(tick);

    icc_sources();

    // RESOLVER
    for (int z = 0; z < num_planes; z++) extra_ceilings(z);
    for (int c = 0; c < num_cores; c++) begin
      int z;
      int tr;
      int td;
      int cause;
      bit heavy_on;
      int own, event_ratio, event_duty;
      z = c / cores_per_plane;

      // event hold of this sample's cycle
      // The ceiling is below D exactly when the port shows less than D, and
      // then the port shows the ceiling.
      begin
        int pend, seen;
        bit level;
        pend = hold_pipe2[c];
        seen = int'(s.m_clk_ratio[c*8+:8]);
        level = pend[8] && (seen == d_out[c] || seen >= top_seen);
        hold[c] = pend[9] || (hold[c] && !(level || (pend[8] && fault_main[z])));
        hold_window[c] = hold[c] || (hold_window[c] && !hold_tick_last);
        if (hold_alt_on[z]) begin
          hold_alt[c] = pend[9] || (hold_alt[c] && !(level || (pend[8] && fault_alt[z])));
          window_alt[c] = hold_alt[c] || (window_alt[c] && !hold_tick_last);
        end else begin
          hold_alt[c] = hold[c];
          window_alt[c] = hold_window[c];
        end
        usable_total += hold[c] ? pend[7:0] : seen;
        if (!hold_window[c]) unheld++;
        if (!(gate_pipe2[c][0] && ((gate_pipe2[c][1] && !hold[c]) ||
              (gate_pipe2[c][2] && (seen == d_out[c] || seen >= top_seen || fault_main[z]))))) begin
          caught_up = 1'b0;
          plane_up[z] = 1'b0;
        end
      end

      d_out[c] = d_ratio[c];
      ratio_out[c] = min2(d_ratio[c], ceil_ratio(ceil_cur[z]));
      ratio_alt[c] = (ceil_pending[z] && step_no >= ceil_from[z]) ?
          min2(d_ratio[c], ceil_ratio(ceil_next[z])) : ratio_out[c];
      cause_out[c] = t_cause_d[c];
      if (ceil_ratio(ceil_cur[z]) < d_ratio[c]) cause_out[c] |= 8'h80;
      if (skip_state[c]) cause_out[c] |= 8'h01;
      t_cause_d[c] = t_cause[c];
      en_out[c] = bit_reverse(5'((c + next_slot()) % 32)) < duty_out[c];
      duty_out[c] = d_duty[c];

      raise_rule(t_ratio[c], hyst, d_ratio[c], r_count[c], r_low[c]);
      raise_rule(tn_ratio[c], hyst, dn_ratio[c], rn_count[c], rn_low[c]);
      raise_rule(t_duty[c], 0, d_duty[c], u_count[c], u_low[c]);

      // catch-up compare of the old T with the new D, on its way to h
      // The gate counts the ratio terms as met for a core whose own cap is
      // below P while its h is clear, so a cap that a loop moves below P
      // opens no dwell for it.
      begin
        bit level, ratio_level, duty_level;
        ratio_level = t_ratio[c] <= d_ratio[c] ||
                      (t_ratio[c] < d_ratio[c] + hyst && t_ratio[c] < 255);
        duty_level = t_duty[c] <= d_duty[c];
        level = ratio_level && duty_level;
        hold_pipe2[c] = hold_pipe1[c];
        hold_pipe1[c] = hold_cap[c] | (level ? 256 : 0);
        gate_pipe2[c] = gate_pipe1[c];
        gate_pipe1[c] = (duty_level && !held_below[z]) | (own_below[c] ? 2 : 0) |
                        (ratio_level ? 4 : 0);
      end

      // targets without and with the droop cap
      event_ratio = 255;
      event_duty = 32;
      if (ext) begin
        event_ratio = min2(event_ratio, cap_prochot_ratio);
        event_duty = min2(event_duty, cap_prochot_duty);
      end
      if (vr_active[z]) begin
        event_ratio = min2(event_ratio, cap_vrhot_ratio);
        event_duty = min2(event_duty, cap_vrhot_duty);
      end
      if (thermal[z]) begin
        event_ratio = min2(event_ratio, cap_thermal_ratio);
        event_duty = min2(event_duty, cap_thermal_duty);
      end
      if (trip) begin
        event_ratio = min2(event_ratio, trip_ratio_q);
        event_duty = 0;
      end
      event_ratio = min2(event_ratio, present_ratio);
      event_duty = min2(event_duty, present_duty);
      if (icc_peak_event[z]) begin
        event_ratio = min2(event_ratio, icc_cap_ratio);
        event_duty = min2(event_duty, icc_cap_duty);
      end
      tr = min2(sw_ratio[c], power_cap[c]);
      tr = min2(tr, icc_own_cap[z]);
      own = min2(tr, top_next);
      tr = min2(tr, event_ratio);
      td = min2(sw_duty[c], event_duty);
      if (icc_peak_force[z]) td = min2(td, icc_cap_duty);
      tn_ratio[c] = tr;
      heavy_on = droop_unit && heavy_state[c];
      if (heavy_on) begin
        tr = min2(tr, droop_ratio);
        event_ratio = min2(event_ratio, droop_ratio);
      end
      t_ratio[c] = tr;
      t_duty[c] = td;
      hold_cap[c] = own | ((event_ratio < own || event_duty < min2(sw_duty[c], icc_own_duty[z])) ? 512 : 0);
      own_below[c] = own < present_ratio;

      // cause bits of the sources that set T or the target duty
      cause = 0;
      if (heavy_on && droop_ratio == tr && tr < 255) cause |= 8'h01;
      if (ext && caps_target(cap_prochot_ratio, cap_prochot_duty, tr, td)) cause |= 8'h02;
      if (vr_active[z] && caps_target(cap_vrhot_ratio, cap_vrhot_duty, tr, td)) cause |= 8'h04;
      if (thermal[z] && caps_target(cap_thermal_ratio, cap_thermal_duty, tr, td)) cause |= 8'h08;
      if (power_cap[c] < 255 && power_cap[c] == tr) cause |= 8'h10;
      if (caps_target(sw_ratio[c], sw_duty[c], tr, td)) cause |= 8'h20;
      if (trip && caps_target(trip_ratio_q, 0, tr, td)) cause |= 8'h40;
      if (brake_busy && caps_target(present_ratio, present_duty, tr, td)) cause |= 9'h100;
      if (icc_peak_force[z] && caps_target(icc_cap_ratio, icc_cap_duty, tr, td)) cause |= 10'h200;
      if (icc_now.cap_active[z] && icc_now.cap[z] == tr) cause |= 11'h400;
      t_cause[c] = cause;
    end

    // Other events that hold a plane below P or Q close the gate, compared
    // with the caps that formed this cycle's targets.
    for (int z = 0; z < num_planes; z++) begin
      int low_ratio, low_duty;
      low_ratio = 255;
      low_duty = 32;
      if (ext) begin
        low_ratio = min2(low_ratio, cap_prochot_ratio);
        low_duty = min2(low_duty, cap_prochot_duty);
      end
      if (vr_active[z]) begin
        low_ratio = min2(low_ratio, cap_vrhot_ratio);
        low_duty = min2(low_duty, cap_vrhot_duty);
      end
      if (thermal[z]) begin
        low_ratio = min2(low_ratio, cap_thermal_ratio);
        low_duty = min2(low_duty, cap_thermal_duty);
      end
      if (icc_peak_event[z]) begin
        low_ratio = min2(low_ratio, icc_cap_ratio);
        low_duty = min2(low_duty, icc_cap_duty);
      end
      held_below[z] = low_ratio < present_ratio || low_duty < present_duty;
    end
    for (int k = 7; k > 0; k--) gate_hist[k] = gate_hist[k-1];
    gate_hist[0] = caught_up;
    for (int z = 0; z < num_planes; z++) plane_caught[z] = {plane_caught[z][2:0], plane_up[z]};

    hold_step(tick, usable_total, unheld);
    icc_step(s, tick);

    // DROOP
    for (int c = 0; c < num_cores; c++) begin
      bit below_light, below_heavy;
      skip_out[c] = skip_state[c];
      below_light = margin_reg[c] < light;
      below_heavy = margin_reg[c] < heavy;
      if (!droop_unit || !droop_en_q[c]) begin
        skip_state[c] = 1'b0;
        heavy_state[c] = 1'b0;
        quiet_count[c] = 0;
      end else if (below_light || below_heavy) begin
        skip_state[c] = 1'b1;
        if (below_heavy) heavy_state[c] = 1'b1;
        quiet_count[c] = 0;
      end else if (skip_state[c] || heavy_state[c]) begin
        if (quiet_count[c] + 1 >= quiet) begin
          skip_state[c] = 1'b0;
          heavy_state[c] = 1'b0;
          quiet_count[c] = 0;
        end else begin
          quiet_count[c]++;
        end
      end else begin
        quiet_count[c] = 0;
      end
      margin_reg[c] = int'(s.droop_margin[c*6+:6]);
    end

    // CLOCK GENERATOR PORTS FOR THE NEXT CYCLE
    for (int c = 0; c < num_cores; c++) begin
      if (int'(s.m_clk_ratio[c*8+:8]) != ratio_prev[c]) ratio_change[c] = step_no;
      ratio_prev[c] = int'(s.m_clk_ratio[c*8+:8]);
      cack_prev[c] = s.m_clk_ack[c] === 1'b1;
    end

    // SLOT COUNTER
    if (slot_count + 1 >= slot_cycles) begin
      slot = (slot + 1) % 32;
      slot_count = 0;
    end else begin
      slot_count++;
    end

    // PROCHOT_N DRIVE AND TRIP OUTPUT
    oe_next = out_en_q && (hot || force_q);
    thermtrip_n = !trip;

    // PROCHOT_N FILTER AND BLANKING
    filter_step(!p_sync2, p_filt, p_count, prochot_assert_w, prochot_deassert_w);
    if (oe && !oe_next) begin
      blank_on = (settle != 0);
      blank_count = 0;
    end else if (blank_on) begin
      if (blank_count + 1 >= settle) begin
        blank_on = 1'b0;
        blank_count = 0;
        p_filt = 1'b1;
        p_count = 0;
      end else begin
        blank_count++;
      end
    end
    // The filter keeps tracking the line while the input is disabled, so
    // enabling the input with the line asserted applies the caps at once.
    oe = oe_next;
    p_sync2 = p_sync1;
    p_sync1 = s.prochot_n_i;

    // PWRBRK_N FILTER
    begin
      bit was;
      was = b_filt;
      filter_step(!b_sync2, b_filt, b_count, brake_assert_w, brake_deassert_w);
      if (b_filt && !was) begin
        sts_brake = 1'b1;
        brake_asserts++;
        brake_happened |= 1;
      end
      if (!b_filt && was) begin
        brake_releases++;
        brake_happened |= 2;
      end
      b_sync2 = b_sync1;
      b_sync1 = s.pwrbrk_n_i !== 1'b0;
    end

    // VRHOT_N FILTERS
    for (int z = 0; z < num_planes; z++) begin
      filter_step(!v_sync2[z], v_filt[z], v_count[z], vrhot_assert_w, vrhot_deassert_w);
      v_sync2[z] = v_sync1[z];
      v_sync1[z] = s.vrhot_n_i[z];
    end

    // THERMAL STATE FROM LAST CYCLE'S SENSOR VALUES
    hot_count = 0;
    begin
      bit any_t1, any_h1;
      int rel0, rel1;
      any_t1 = 1'b0;
      any_h1 = 1'b0;
      rel0 = (cmp_t0 > cmp_h0) ? cmp_t0 - cmp_h0 : 0;
      rel1 = (cmp_t1 > cmp_h1) ? cmp_t1 - cmp_h1 : 0;
      for (int z = 0; z < num_planes; z++) begin
        bit any_t0, any_h0, none_valid;
        any_t0 = 1'b0;
        any_h0 = 1'b0;
        none_valid = 1'b1;
        for (int k = 0; k < sensors_per_zone; k++) begin
          int i;
          i = z * sensors_per_zone + k;
          if (valid[i]) begin
            none_valid = 1'b0;
            if (value[i] >= cmp_t0) any_t0 = 1'b1;
            if (value[i] >= rel0) any_h0 = 1'b1;
            if (value[i] >= cmp_t1) any_t1 = 1'b1;
            if (value[i] >= rel1) any_h1 = 1'b1;
            if (value[i] >= cmp_trip) hot_count++;
          end
        end
        zone_warm[z] = zone_warm[z] ? any_h0 : any_t0;
        if (loss_trip_en && none_valid) trip = 1'b1;
      end
      hot = hot ? any_h1 : any_t1;
      if (trip_en && hot_count >= 2) trip = 1'b1;
    end

    // SENSOR VALUES FROM THE CAPTURED CODES
    for (int i = 0; i < num_sensors; i++) begin
      int tv;
      tv = code_reg[i] + trim[i];
      if (tv < 0) tv = 0;
      if (tv > 1023) tv = 1023;
      sensor_low[i] = sampled[i] && tv < range_low;
      sensor_high[i] = sampled[i] && tv > range_high && !sensor_low[i];
      valid[i] = sampled[i] && !stale[i] && !sensor_low[i];
      value[i] = sensor_high[i] ? 1023 : tv;
    end

    // SENSOR CAPTURE AND STALE COUNT
    // The toggle level found at reset is not a sample, so no edge is taken
    // until every stage holds a level from the pin.
    for (int i = 0; i < num_sensors; i++) begin
      if (t_fill >= 3 && t_sync2[i] != t_prev[i]) begin
        code_reg[i] = s.sensor_code[i*10+:10];
        sampled[i] = 1'b1;
        stale_count[i] = 0;
      end else if (sampled[i] && tick && stale_count[i] < 65535) begin
        stale_count[i]++;
      end
      stale[i] = (stale_ticks != 0) && (stale_count[i] >= stale_ticks);
      t_prev[i] = t_sync2[i];
      t_sync2[i] = t_sync1[i];
      t_sync1[i] = s.sensor_toggle[i];
    end
    if (t_fill < 3) t_fill++;

    // REGISTER WRITES AND COMMIT
    // A write in the commit cycle reaches the shadow after the load, and a
    // status clear loses to a status set in the same cycle.
    if (apb_write_done(s)) begin
      addr = {s.paddr[15:2], 2'b00};
      data = s.pwdata;
      mask = strobe_mask(s.pstrb);
      if (addr == REG_STATUS && data[0] && s.pstrb[0]) status_commit = 1'b0;
      if (addr == REG_IRQ_EN) irq_en = (irq_en & ~mask[19:0]) | (data[19:0] & mask[19:0]);
      if (addr == REG_ICC_CTRL && s.pstrb[1]) data[11:8] = icc_shift_clamp(data[11:8]);
    end
    // The table check takes the cycle after a commit, so an accepted point 0
    // reaches the THERMTRIP cap one cycle after a committed cap.
    trip_ratio_q = trip_ratio;
    if (commit_now) begin
      int old_ratio, old_duty;
      old_ratio = brake_cap_ratio;
      old_duty = brake_cap_duty;
      active = shadow;
      decode_active(1'b0);
      lower_ratio_due = brake_cap_ratio < old_ratio;
      lower_duty_due = brake_cap_duty < old_duty;
      pending = 1'b0;
      status_commit = 1'b1;
      commits++;
      // The ceiling register takes an accepted table three cycles after the
      // commit, and m_clk_ratio two cycles after that, whatever else is pending.
      if (table_step == step_no) begin
        kpu_table_change change;
        change.at = step_no + 4;
        change.vid = vf_vid;
        change.ratio = vf_ratio;
        table_queue.push_back(change);
        need_table_change();
      end
    end
    field_step(1'b0);
    if (apb_write_done(s)) begin
      if (addr == REG_COMMIT && data[0] && s.pstrb[0]) pending = 1'b1;
      if (wmask.exists(addr)) begin
        mask &= wmask[addr];
        shadow[addr] = (shadow[addr] & ~mask) | (data & mask);
      end
    end
  endfunction

  // SENSOR_VALUE as a read returns it after the last step
  function bit [31:0] sensor_word(int s);
    return {12'd0, sensor_high[s], sensor_low[s], stale[s], valid[s], 6'd0, 10'(value[s])};
  endfunction

  // CURRENT LIMITER
  function void build_icc_map();
    bit [31:0] planes;
    planes = 32'((1 << num_planes) - 1);
    add_reg(REG_CAP_CURRENT, 32'h0000_3FFF, {18'd0, 6'd16, 8'd8});
    add_reg(REG_ICC_CTRL, 32'h0001_0F00 | planes, 32'h0000_0400);
    add_reg(REG_ICC_PEAK, 32'h03FF_03FF, {6'd0, 10'd16, 6'd0, 10'd1023});
    add_reg(REG_ICC_SUSTAINED, 32'h0000_03FF, 32'd1023);
    add_reg(REG_ICC_STALE, 32'h0000_FFFF, 32'd8);
    add_reg(REG_GAIN_CURRENT, 32'hFFFF_FFFF, 32'h0);
    add_reg(REG_ICC_LOOP, 32'h0000_00FF, 32'd8);
  endfunction

  function void decode_icc();
    bit [31:0] r;
    r = active[REG_CAP_CURRENT];
    icc_cap_ratio = r[7:0];
    icc_cap_duty = duty_clamp(r[13:8]);
    r = active[REG_ICC_CTRL];
    icc_en = r[7:0];
    icc_shift = r[11:8];
    icc_loop_en = r[16];
    r = active[REG_ICC_PEAK];
    icc_limit = r[9:0];
    icc_hyst = r[25:16];
    icc_sustained = active[REG_ICC_SUSTAINED][9:0];
    icc_stale_ticks = active[REG_ICC_STALE][15:0];
    r = active[REG_GAIN_CURRENT];
    icc_kp = r[15:0];
    icc_ki = r[31:16];
    icc_backoff = active[REG_ICC_LOOP][7:0];
  endfunction

  function void reset_icc();
    kpu_icc_in in;
    kpu_icc_caps caps;
    in.rst_n = 1'b0;
    icc.step(in);
    icc_now = icc.out;
    icc_r0 = BOOT_RATIO;
    icc_r15 = BOOT_RATIO;
    for (int z = 0; z < KPU_MAX_PLANES; z++) begin
      icc_amax[z][0] = BOOT_RATIO;
      icc_amax[z][1] = BOOT_RATIO;
      icc_peak_event[z] = 1'b0;
      icc_peak_force[z] = 1'b0;
      icc_own_cap[z] = 255;
      icc_own_duty[z] = 32;
      caps.cap[z] = 255;
    end
    sts_icc_peak = 1'b0;
    sts_icc_stale = 1'b0;
    sts_icc_floor = 1'b0;
    sts_icc_due = '0;
    icc_held = '0;
    icc_raise_next = '0;
    caps.from = now + 1;
    icc_cap_log.delete();
    icc_cap_log.push_back(caps);
  endfunction

  // A set of cycle n shows in STATUS from n + 1, after a clear written in n.
  function void icc_status_step();
    if (sts_icc_due[0]) sts_icc_peak = 1'b1;
    if (sts_icc_due[1]) sts_icc_stale = 1'b1;
    if (sts_icc_due[2]) sts_icc_floor = 1'b1;
    sts_icc_due = '0;
  endfunction

  // Limiter caps in force in the cycle being stepped, as the resolver's
  // stage 0 takes them. The peak source of a stale plane is an own limit of
  // the plane's cores, not a throttle event, whatever its peak state.
  function void icc_sources();
    icc_now = icc.out;
    for (int z = 0; z < num_planes; z++) begin
      icc_peak_force[z] = icc_now.peak_cap_active[z];
      icc_peak_event[z] = icc_now.peak_event[z];
      icc_own_cap[z] = icc_now.cap_active[z] ? icc_now.cap[z] : 255;
      icc_own_duty[z] = 32;
      if (icc_peak_force[z] && !icc_peak_event[z]) begin
        icc_own_cap[z] = min2(icc_own_cap[z], icc_cap_ratio);
        icc_own_duty[z] = icc_cap_duty;
      end
    end
  endfunction

  // Sustained cap of plane z in force in a cycle, 255 while the source is
  // not in force. A cycle beyond the model's last step takes the latest cap.
  function int icc_cap_at(int z, longint unsigned at);
    for (int i = icc_cap_log.size() - 1; i >= 0; i--)
      if (icc_cap_log[i].from <= at) return icc_cap_log[i].cap[z];
    return (icc_cap_log.size() > 0) ? icc_cap_log[0].cap[z] : 255;
  endfunction

  // Steps the limiter over this cycle.
  function void icc_step(input kpu_port_sample s, input bit tick);
    kpu_icc_in in;
    bit [7:0] planes;
    bit [7:0] flags;
    planes = 8'((1 << num_planes) - 1);
    flags = '0;
    in.rst_n = 1'b1;
    in.imon = '0;
    in.imon_toggle = '0;
    for (int z = 0; z < num_planes; z++) begin
      in.imon[z*10+:10] = s.vr_imon[z*10+:10];
      in.imon_toggle[z] = s.vr_imon_toggle[z] === 1'b1;
    end
    in.tick = tick;
    in.en = icc_en & planes;
    in.shift = icc_shift;
    in.loop_en = icc_loop_en;
    in.limit = icc_limit;
    in.hyst = icc_hyst;
    in.sustained = icc_sustained;
    in.stale_ticks = icc_stale_ticks;
    in.kp = icc_kp;
    in.ki = icc_ki;
    in.backoff = icc_backoff;

    // The model loads an accepted table at the end of the commit's step, one
    // step before the table check does, so the run of a commit's tick takes
    // the new R0 and R15 in its cycle 2.
    in.r0 = icc_r0;
    in.r15 = icc_r15;
    icc_r0 = vf_ratio[0];
    icc_r15 = vf_ratio[15];

    // The plane maxima reach the limiter one cycle (small) or two (large)
    // after m_clk_ratio, and the limiter registers them once more for the
    // back-off. They are formed in every cycle, since a back-off in the
    // first cycle of EN takes a maximum from before the commit.
    in.ratio_max = '0;
    for (int z = 0; z < num_planes; z++) begin
      int top;
      in.ratio_max[z*8+:8] = 8'(icc_amax[z][need_lag - 3]);
      top = 0;
      for (int c = z * cores_per_plane; c < (z + 1) * cores_per_plane; c++)
        top = max2(top, int'(s.m_clk_ratio[c*8+:8]));
      icc_amax[z][1] = icc_amax[z][0];
      icc_amax[z][0] = top;
    end

    // The held flag takes h of this cycle, the raise flag the plane need,
    // which is the highest D' one cycle (small) or two (large) before. Both
    // are formed in every cycle, because a sample captured while a plane is
    // disabled keeps its eligibility for the runs after EN is set.
    // The need history and the sequencer's state already hold the need and
    // the ceiling register of the next cycle here, so the raise flag formed
    // from them is registered once.
    in.raising = icc_raise_next;
    in.brake_caught_up = '0;
    in.brake_ratio = present_hist[0] / 64;
    for (int z = 0; z < num_planes; z++) begin
      int need, ceiling;
      flags[z] = 1'b0;
      for (int c = z * cores_per_plane; c < (z + 1) * cores_per_plane; c++)
        if (hold[c]) flags[z] = 1'b1;
      need = need_ratio_hist[z][need_lag - 2];
      ceiling = ceil_value(z);
      icc_raise_next[z] = dvfs_unit && ceiling < need && ceiling < path_ratio[15] &&
                          pl_state[z] != DV_FAULT;

      // caught up under the brake, on P and Q of this cycle and the plane's
      // catch-up bits one cycle (small) or two (large) before
      in.brake_caught_up[z] = present_hist[0] != 255 * 64 + 32 && plane_caught[z][gate_lag - 1];
    end
    in.held = flags;
    icc_held = flags | in.raising;

    icc.step(in);

    sts_icc_due = {icc.out.status_floor_set, icc.out.status_stale_set, icc.out.status_peak_set};
    begin
      kpu_icc_caps caps;
      bit moved;
      moved = 1'b0;
      caps.from = now + 1;
      for (int z = 0; z < KPU_MAX_PLANES; z++) begin
        caps.cap[z] = (z < num_planes && icc.out.cap_active[z]) ? icc.out.cap[z] : 255;
        if (z < num_planes && icc.out.peak_cap_active[z] && !icc.out.peak_event[z])
          caps.cap[z] = min2(caps.cap[z], icc_cap_ratio);
        if (caps.cap[z] != icc_cap_log[$].cap[z]) moved = 1'b1;
      end
      if (moved) begin
        icc_cap_log.push_back(caps);
        if (icc_cap_log.size() > 16) void'(icc_cap_log.pop_front());
      end
    end
  endfunction

  // Readback words as they stand after the last step
  function bit [31:0] icc_state_word(int z);
    return {8'(icc.out.cap[z]), 10'(icc.out.average[z]), 1'b0, icc.out.stale[z],
            icc.out.peak[z], icc.out.valid[z], 10'(icc.out.sample[z])};
  endfunction

  function bit [7:0] icc_hw_state();
    return icc.out.peak & 8'((1 << num_planes) - 1);
  endfunction

  function bit [2:0] icc_status();
    return {sts_icc_floor, sts_icc_stale, sts_icc_peak};
  endfunction

  // POWER BRAKE
  function void reset_brake();
    b_sync1 = 1'b1;
    b_sync2 = 1'b1;
    b_filt = 1'b0;
    b_count = 0;
    present_ratio = 255;
    present_duty = 32;
    brake_busy = 1'b0;
    brake_in_force = 1'b0;
    brake_ramp = 1'b0;
    ramp_count = 0;
    lower_ratio_due = 1'b0;
    lower_duty_due = 1'b0;
    sts_brake = 1'b0;
    gate_now = 1'b0;
    for (int k = 0; k < 8; k++) begin
      gate_hist[k] = 1'b0;
      present_hist[k] = 255 * 64 + 32;
    end
    for (int z = 0; z < KPU_MAX_PLANES; z++) plane_caught[z] = '0;
    for (int z = 0; z < num_planes; z++) held_below[z] = 1'b0;
    for (int c = 0; c < num_cores; c++) begin
      own_below[c] = 1'b0;
      gate_pipe1[c] = 0;
      gate_pipe2[c] = 0;
    end
    brake_happened = 0;
  endfunction

  // The gate of this cycle takes the catch-up bits of gate_lag cycles
  // before, and P and Q unchanged from gate_lag + 2 cycles before.
  function bit brake_gate();
    if (!gate_hist[gate_lag-1]) return 1'b0;
    for (int k = 1; k <= gate_lag + 2; k++) if (present_hist[k] != present_hist[0]) return 1'b0;
    return 1'b1;
  endfunction

  // P and Q of the next cycle, which the targets of this cycle already take.
  function void brake_step(bit tick);
    bit in_force;
    for (int k = 7; k > 0; k--) present_hist[k] = present_hist[k-1];
    present_hist[0] = present_ratio * 64 + present_duty;
    in_force = b_filt && brake_en;
    gate_now = brake_gate();

    if (in_force) begin
      present_ratio = min2(present_ratio, brake_cap_ratio);
      present_duty = min2(present_duty, brake_cap_duty);
      ramp_count = 0;
    end else if (present_ratio < 255 || present_duty < 32) begin
      if (tick && gate_now) begin
        if (ramp_count + 1 >= ramp_period) begin
          ramp_count = 0;
          present_ratio = min2(255, present_ratio + ramp_step);
          present_duty = min2(32, present_duty + ramp_duty_step);
          ramp_steps++;
          brake_happened |= 8;
        end else begin
          ramp_count++;
        end
      end else if (tick) begin
        ramp_count = 0;
        gate_closed_ticks++;
        brake_happened |= 16;
      end
      // a commit's lowering of a BRAKE_CAP field during the ramp
      if (lower_ratio_due) present_ratio = min2(present_ratio, brake_cap_ratio);
      if (lower_duty_due) present_duty = min2(present_duty, brake_cap_duty);
    end
    lower_ratio_due = 1'b0;
    lower_duty_due = 1'b0;

    brake_ramp = !in_force && (present_ratio < 255 || present_duty < 32);
    if (brake_busy && !in_force && !brake_ramp) begin
      ramp_ends++;
      brake_happened |= 4;
    end
    brake_busy = in_force || brake_ramp;
    brake_in_force = in_force;
  endfunction

  static function bit caps_target(int cap_ratio, int cap_duty, int tr, int td);
    return (cap_ratio == tr && tr < 255) || (cap_duty == td && td < 32);
  endfunction

  function void model_error(string msg);
    dvfs_errors++;
    if (checking) tb_fail($sformatf("cycle %0d: %s", now, msg));
  endfunction

  // SHARED API
  // The allocator's caps switch in one cycle inside [earliest, latest]. The
  // cycle is taken from the allocator output, the values from caps[].
  function void expect_power_caps(int caps[], longint earliest, longint latest);
    if (pcap_pending) model_error("a power cap expectation replaces one still pending");
    for (int c = 0; c < num_cores; c++) pcap_next[c] = caps[c];
    pcap_earliest = earliest;
    pcap_latest = latest;
    pcap_pending = 1'b1;
  endfunction

  // The allocator may switch its caps in [from, to] for a budget whose tick
  // the power model could not decide. A switch there is taken as it comes,
  // and counted, in place of being compared.
  function void unsure_power_caps(longint unsigned from, longint unsigned to);
    if (pcap_unsure_to + 1 < from) pcap_unsure_from = from;
    pcap_unsure_to = to;
  endfunction

  function int predicted_cause(int core);
    return cause_out[core];
  endfunction

  function bit [31:0] plane_state_word(int plane);
    return {3'd0, pl_state[plane] == DV_FAULT, 4'(pl_state[plane]), 8'(ceil_value(plane)),
            8'(safe_vid[plane]), 8'(ack_vid[plane])};
  endfunction

  // EVENT HOLD
  localparam int HOLD_TICKS_KEPT = 8;

  // The sequencer's state takes the fault state, or leaves it, from cycle
  // `at`, or at the latest from `latest`.
  function void fault_change(int z, bit fault, longint unsigned at, longint unsigned latest);
    fault_next[z] = fault;
    fault_at[z] = at;
    fault_alt_at[z] = latest;
  endfunction

  // A* and U of a tick, and the end of a plane's second branch once the
  // flag is settled and both branches agree.
  function void hold_step(bit tick, int usable_total, int unheld);
    bit unsure;
    if (usable_total != usable_sum) begin
      usable_sum = usable_total;
      usable_moved = now;
    end
    unsure = config_lost;
    for (int z = 0; z < num_planes; z++) begin
      bit same;
      if (!hold_alt_on[z]) continue;
      same = 1'b1;
      for (int c = z * cores_per_plane; c < (z + 1) * cores_per_plane; c++)
        if (hold_alt[c] != hold[c] || window_alt[c] != hold_window[c]) same = 1'b0;
      if (!same) unsure = 1'b1;
      else if (fault_hist[z] == fault_hist_alt[z] && now >= fault_alt_at[z]) hold_alt_on[z] = 1'b0;
    end
    if (tick) begin
      kpu_hold_tick t;
      t.cycle = now;
      t.usable = usable_total;
      t.unheld = unheld;
      t.uncertain = unsure;
      hold_records.push_back(t);
      if (hold_records.size() > HOLD_TICKS_KEPT) void'(hold_records.pop_front());
      hold_tick_count++;
      if (unsure) hold_unsure_count++;
    end
    hold_tick_last = tick;
  endfunction

  function bit hold_of_tick(longint unsigned cycle, output kpu_hold_tick t);
    foreach (hold_records[i]) begin
      if (hold_records[i].cycle == cycle) begin
        t = hold_records[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // POWER CAPS
  function void power_cap_step(input kpu_port_sample s);
    bit all_old, all_new;
    for (int c = 0; c < num_cores; c++) if ($isunknown(s.power_ratio[c*8+:8])) return;
    all_old = 1'b1;
    all_new = pcap_pending;
    for (int c = 0; c < num_cores; c++) begin
      int seen;
      seen = int'(s.power_ratio[c*8+:8]);
      if (seen != power_cap[c]) all_old = 1'b0;
      if (pcap_pending && seen != pcap_next[c]) all_new = 1'b0;
    end
    if (now >= pcap_unsure_from && now <= pcap_unsure_to) begin
      if (!all_old) begin
        for (int c = 0; c < num_cores; c++) power_cap[c] = int'(s.power_ratio[c*8+:8]);
        pcap_unsure_switches++;
      end
      if (pcap_pending && (!all_old || now >= pcap_latest) && pcap_latest <= pcap_unsure_to)
        pcap_pending = 1'b0;
      return;
    end
    if (all_new) begin
      if (!all_old && now < pcap_earliest)
        model_error($sformatf("power caps switched before cycle %0d", pcap_earliest));
      power_cap = pcap_next;
      pcap_pending = 1'b0;
    end else if (!all_old && !pcap_reported) begin
      pcap_reported = 1'b1;
      model_error(pcap_pending ? "power caps changed, but not all at once to the expected values" :
                                 "power caps changed without an expected allocator run");
    end
    if (pcap_pending && now > pcap_latest) begin
      model_error($sformatf("power caps did not switch by cycle %0d", pcap_latest));
      power_cap = pcap_next;
      pcap_pending = 1'b0;
    end
  endfunction

  // V-F TABLE
  static function int ceiling_in(int vids[16], int ratios[16], int vid);
    for (int i = 15; i >= 0; i--) if (vids[i] <= vid) return ratios[i];
    return BOOT_RATIO;
  endfunction

  function int need_of(int ratio);
    for (int i = 0; i < 16; i++) if (vf_ratio[i] >= ratio) return vf_vid[i];
    return vf_vid[15];
  endfunction

  // The sequencer looks the plane need up in the accepted table when the need
  // reaches it, so from cycle C + 3 after a commit in cycle C the need VID
  // comes from the new table, also for a ratio from before the commit. An
  // entry of the need history is read need_lag steps after it is pushed, so
  // the newest need_lag - 2 entries are looked up again.
  function void need_table_change();
    for (int z = 0; z < num_planes; z++)
      for (int k = 0; k <= need_lag - 3; k++) need_hist[z][k] = need_of(need_ratio_hist[z][k]);
  endfunction

  function int ceil_value(int z);
    if (!dvfs_unit) return 255;
    return ceiling_in(vf_vid, vf_ratio, ceil_vid(z));
  endfunction

  function int ceil_vid(int z);
    return boot_done[z] ? safe_vid[z] : BOOT_CEILING_VID;
  endfunction

  // Ceiling of a safe VID in the table that the ratio path uses
  function int ceil_ratio(int vid);
    if (!dvfs_unit) return 255;
    return ceiling_in(path_vid, path_ratio, vid);
  endfunction

  // The ceiling's new value reaches the ratio path somewhere in [from, to + 1].
  // An exact step n is given as from = n, to = n - 1.
  function void ceiling_event(int z, longint unsigned from, longint unsigned to);
    int value;
    value = ceil_vid(z);
    if (!ceil_pending[z]) begin
      ceil_from[z] = from;
    end else begin
      if (to < ceil_to[z]) to = ceil_to[z];
      if (passed_apart(ceil_next[z], value, ceil_cur[z])) keep_passed(z, ceil_next[z]);
    end
    ceil_to[z] = to;
    ceil_next[z] = value;
    ceil_pending[z] = 1'b1;
  endfunction

  // A replaced ceiling is kept when the ratio path's table, or one queued
  // for it, gives it a ratio apart from both the present and the new ceiling.
  // A table commit can reach the ceiling register while a clamp that is about
  // to be abandoned holds it, so the queued tables count too.
  static function bit apart_in(int vids[16], int ratios[16], int passed, int value, int present);
    int ratio;
    ratio = ceiling_in(vids, ratios, passed);
    return ratio != ceiling_in(vids, ratios, value) && ratio != ceiling_in(vids, ratios, present);
  endfunction

  function bit passed_apart(int passed, int value, int present);
    if (!dvfs_unit) return 1'b0;
    if (apart_in(path_vid, path_ratio, passed, value, present)) return 1'b1;
    foreach (table_queue[i])
      if (apart_in(table_queue[i].vid, table_queue[i].ratio, passed, value, present)) return 1'b1;
    return 1'b0;
  endfunction

  function void lock_ceiling(int z);
    ceil_cur[z] = ceil_next[z];
    ceil_pending[z] = 1'b0;
    passed_count[z] = 0;
    ceil_locks++;
  endfunction

  function void keep_passed(int z, int value);
    if (passed_count[z] > 0 && passed_ceil[z][passed_count[z]-1] == value) return;
    if (passed_count[z] == 4) begin
      for (int k = 0; k < 3; k++) passed_ceil[z][k] = passed_ceil[z][k+1];
      passed_count[z] = 3;
    end
    passed_ceil[z][passed_count[z]] = value;
    passed_count[z]++;
  endfunction

  // The ports have reached replaced ceiling k, so it and the ones before it
  // can no longer appear.
  function void pass_ceiling(int z, int k);
    ceil_cur[z] = passed_ceil[z][k];
    for (int j = 0; j + k + 1 < passed_count[z]; j++) passed_ceil[z][j] = passed_ceil[z][j+k+1];
    passed_count[z] -= k + 1;
    ceil_locks++;
  endfunction

  // Every core of the plane showed the replaced ceiling's ratio in this
  // sample, and at least one of them no other ceiling's.
  function bit shows_passed(int z, int vid, input kpu_port_sample s);
    bit apart;
    apart = 1'b0;
    for (int c = z * cores_per_plane; c < (z + 1) * cores_per_plane; c++) begin
      int seen;
      if ($isunknown(s.m_clk_ratio[c*8+:8])) return 1'b0;
      seen = int'(s.m_clk_ratio[c*8+:8]);
      if (seen != min2(d_out[c], ceil_ratio(vid))) return 1'b0;
      if (seen != ratio_out[c] && seen != ratio_alt[c]) apart = 1'b1;
    end
    return apart;
  endfunction

  // Ceilings taken besides the present and the next one: every replaced
  // ceiling that moves a ratio, and the ceiling of a hold decision left open.
  function void extra_ceilings(int z);
    extra_count[z] = 0;
    for (int k = 0; k < passed_count[z]; k++)
      if (moves_ratio(z, passed_ceil[z][k])) extra_vid[z][extra_count[z]++] = passed_ceil[z][k];
    if (step_no <= unc_until[z]) extra_vid[z][extra_count[z]++] = unc_ceil[z];
  endfunction

  // The ratio seen on a core is explained by one of the extra ceilings.
  function bit extra_explains(int core, int seen);
    int z;
    z = core / cores_per_plane;
    for (int k = 0; k < extra_count[z]; k++)
      if (seen == min2(d_out[core], ceil_ratio(extra_vid[z][k]))) return 1'b1;
    return 1'b0;
  endfunction

  // Some core of the plane would show the ceiling apart from the present and
  // the next one.
  function bit moves_ratio(int z, int value);
    for (int c = z * cores_per_plane; c < (z + 1) * cores_per_plane; c++) begin
      int ratio;
      ratio = min2(d_ratio[c], ceil_ratio(value));
      if (ratio != min2(d_ratio[c], ceil_ratio(ceil_cur[z])) &&
          ratio != min2(d_ratio[c], ceil_ratio(ceil_next[z])))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // PORT SAFETY
  // No core may run above what the accepted table allows at the rail's VID.
  // While a request is up and not acknowledged the rail is slewing, so the
  // VID it last settled at also bounds the ratio.
  int rail_reports;

  function void rail_check(input kpu_port_sample s);
    for (int z = 0; z < num_planes; z++) begin
      int vid;
      int limit;
      if (!(s.m_vr_req[z] === 1'b1 && s.m_vr_ack[z] !== 1'b1)) settled_vid[z] = s.rail_vid[z];
      vid = min2(settled_vid[z], s.rail_vid[z]);
      limit = ceiling_in(vf_vid, vf_ratio, vid);
      // clamp latency after a table is accepted
      if (step_no - table_step <= 6) limit = max2(limit, ceiling_in(old_vid, old_ratio, vid));
      if (config_lost) continue;
      for (int c = z * cores_per_plane; c < (z + 1) * cores_per_plane; c++) begin
        if (int'(s.m_clk_ratio[c*8+:8]) > limit) begin
          rail_reports++;
          if (rail_reports <= 10)
            tb_fail($sformatf("cycle %0d: core %0d ratio %0d above %0d, the table's ratio at rail VID 0x%02h (plane %0d, settled 0x%02h)",
                              now, c, s.m_clk_ratio[c*8+:8], limit, vid, z, settled_vid[z]));
        end
      end
    end
  endfunction

  static function int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Every core of the plane was acknowledged at or below the limit in the
  // last cycle, with its ratio unchanged long enough for that acknowledge to
  // be of the present ratio.
  function bit cores_settled(int z, int limit);
    for (int c = z * cores_per_plane; c < (z + 1) * cores_per_plane; c++)
      if (ratio_prev[c] > limit || !cack_prev[c] || ratio_change[c] + 2 > step_no - 1) return 1'b0;
    return 1'b1;
  endfunction

  function bit ratios_within(int z, int limit, input kpu_port_sample s);
    for (int c = z * cores_per_plane; c < (z + 1) * cores_per_plane; c++)
      if (ratio_prev[c] > limit || int'(s.m_clk_ratio[c*8+:8]) > limit) return 1'b0;
    return 1'b1;
  endfunction

  function bit recent_need(int z, int vid);
    for (int k = 0; k < 8; k++) if (need_hist[z][k] == vid) return 1'b1;
    return 1'b0;
  endfunction

  // DVFS SEQUENCER
  // The model follows the design's request edges and checks each against the
  // rules: what may start a request, its VID, the acknowledge and timeout
  // that may end it. Internal steps with no fixed cycle get windows.
  localparam int ACK_TO_DROP = 4;
  localparam int DUE_LIMIT = 24;

  bit low_seen[KPU_MAX_PLANES];
  longint unsigned vid_moved[KPU_MAX_PLANES];
  longint unsigned low_first[KPU_MAX_PLANES];
  longint unsigned idle_step[KPU_MAX_PLANES];

  function void start_request(int z, int state, int vid);
    pl_state[z] = state;
    req_vid[z] = vid;
    wait_ticks[z] = 0;
    ack_seen[z] = 1'b0;
    ack_steps[z] = 0;
    due_steps[z] = 0;
    req_reported[z] = 1'b0;
  endfunction

  function void enter_fault(int z, longint unsigned at, longint unsigned latest);
    ack_vid[z] = min2(ack_vid[z], req_vid[z]);
    safe_vid[z] = ack_vid[z];
    pl_state[z] = DV_FAULT;
    fault_change(z, 1'b1, at, latest);
    sts_vr_timeout = 1'b1;
    timeouts[z]++;
    low_wait_ticks[z] = 0;
    low_wait_on[z] = 1'b0;
    setup_held[z] = 1'b0;
    ceiling_event(z, step_no, step_no + 2);
  endfunction

  // The plane's acknowledge count. It counts the ticks of a waiting request
  // while the synchronized acknowledge of this cycle is high, holds while no
  // request waits, and restarts while the acknowledge is low and at every
  // fault entry. A waiting request that finds it at the limit takes the
  // plane to its fault state from the next cycle, and 1 is returned.
  function bit low_wait_step(int z, bit tick, bit ack_now, int need_vid);
    bit waiting;
    case (pl_state[z])
      DV_BOOT_WAIT, DV_CLAMP: waiting = 1'b1;
      DV_IDLE: waiting = need_vid > ack_vid[z] || setup_held[z];
      default: waiting = 1'b0;
    endcase
    if (!ack_now) begin
      low_wait_ticks[z] = 0;
      low_wait_on[z] = 1'b0;
    end
    if (!waiting || !ack_now) return 1'b0;
    if (!low_wait_on[z]) low_wait_start[z] = now;
    low_wait_on[z] = 1'b1;
    if (tick) low_wait_ticks[z]++;
    if (low_wait_ticks[z] < timeout_ticks) return 1'b0;

    // The safe VID of this cycle becomes the acknowledged VID, so the
    // ceiling keeps its value. m_vr_vid keeps its value too.
    ack_vid[z] = safe_vid[z];
    pl_state[z] = DV_FAULT;
    low_wait_ticks[z] = 0;
    low_wait_on[z] = 1'b0;
    setup_held[z] = 1'b0;
    due_steps[z] = 0;
    fault_change(z, 1'b1, now + 1, now + 1);
    sts_vr_timeout_due = 1'b1;
    timeouts[z]++;
    low_wait_timeouts[z]++;
    low_wait_limit[z] = now;
    return 1'b1;
  endfunction

  function void dvfs_step(input kpu_port_sample s, input bit tick);
    for (int z = 0; z < num_planes; z++) begin
      int plane_max;
      int need_l;
      int vid;
      bit req, req_rise, req_fall;
      bit ack_out;
      string where;
      where = $sformatf("plane %0d", z);

      // need history from the no-droop desired ratios
      plane_max = 0;
      for (int c = z * cores_per_plane; c < (z + 1) * cores_per_plane; c++)
        plane_max = max2(plane_max, dn_ratio[c]);
      for (int k = 7; k > 0; k--) begin
        need_hist[z][k] = need_hist[z][k-1];
        need_ratio_hist[z][k] = need_ratio_hist[z][k-1];
      end
      need_hist[z][0] = need_of(plane_max);
      need_ratio_hist[z][0] = plane_max;
      need_l = need_hist[z][need_lag];

      req = s.m_vr_req[z] === 1'b1;
      vid = int'(s.m_vr_vid[z*8+:8]);
      req_rise = req && !req_q[z];
      req_fall = !req && req_q[z];
      // the VID leads the request by one cycle, unless the acknowledge holds it back
      if (vid_moved[z] == step_no - 1 && !req_rise) begin
        if (ack_s1[z] || ack_s2[z]) setup_held[z] = 1'b1;
        else model_error($sformatf("%s m_vr_vid moved without a request following", where));
      end
      if (!req_rise && vid != vid_q[z]) begin
        if (req) model_error($sformatf("%s m_vr_vid moved from 0x%02h to 0x%02h during a request", where,
                                       vid_q[z], vid));
        vid_moved[z] = step_no;
      end

      // REQUEST START
      if (req_rise) begin
        if (!low_seen[z] || low_first[z] + 2 > step_no)
          model_error($sformatf("%s request started before the synchronized acknowledge was seen low", where));
        case (pl_state[z])
          DV_BOOT_WAIT: begin
            if (vid != BOOT_VID) model_error($sformatf("%s boot request for VID 0x%02h", where, vid));
            if (!cores_settled(z, BOOT_RATIO))
              model_error($sformatf("%s boot request before every core settled at the boot ratio", where));
            start_request(z, DV_BOOT_REQ, vid);
          end
          DV_IDLE: begin
            if (vid > ack_vid[z]) begin
              // a held-back setup goes out with its own VID
              if (!recent_need(z, vid) && !setup_held[z])
                model_error($sformatf("%s raise to VID 0x%02h, need is 0x%02h", where, vid, need_l));
              if (idle_step[z] + 2 > step_no)
                model_error($sformatf("%s raise before the acknowledge fall was synchronized", where));
              start_request(z, DV_RAISE, vid);
            end else if (vid < ack_vid[z] && (hold_count[z] + 1 >= hold_ticks ||
                         (abandon_step[z] + 8 >= step_no && vid == target_vid[z]))) begin
              // lowering that the model's need placed one tick or a few cycles away
              target_vid[z] = vid;
              safe_vid[z] = vid;
              ceiling_event(z, step_no, step_no);
              if (!cores_settled(z, ceiling_in(vf_vid, vf_ratio, vid)))
                model_error($sformatf("%s lowering request before the cores settled", where));
              start_request(z, DV_LOWER_REQ, vid);
            end else begin
              model_error($sformatf("%s request for VID 0x%02h from idle with ack VID 0x%02h, need 0x%02h, hold %0d",
                                    where, vid, ack_vid[z], need_l, hold_count[z]));
              start_request(z, (vid > ack_vid[z]) ? DV_RAISE : DV_LOWER_REQ, vid);
            end
          end
          DV_CLAMP: begin
            // The clamp's start is only known to a few cycles, so its two-cycle
            // wait is left to the rail check. The design decides on a settle
            // that it sees some cycles before the request, so a core may have
            // moved down since, but never above the ceiling.
            if (vid == target_vid[z]) begin
              if (!(clamp_settled[z] || cores_settled(z, ceil_value(z))) ||
                  !ratios_within(z, ceil_value(z), s))
                model_error($sformatf("%s lowering request before every core settled at ratio %0d or below",
                                      where, ceil_value(z)));
              start_request(z, DV_LOWER_REQ, vid);
            end else if (vid > ack_vid[z] && recent_need(z, vid)) begin
              safe_vid[z] = ack_vid[z];
              ceiling_event(z, step_no, step_no);
              start_request(z, DV_RAISE, vid);
            end else begin
              model_error($sformatf("%s lowering request for VID 0x%02h, target 0x%02h", where, vid,
                                    target_vid[z]));
              start_request(z, DV_LOWER_REQ, vid);
            end
          end
          default: begin
            model_error($sformatf("%s request started in state %0d", where, pl_state[z]));
            start_request(z, (vid > ack_vid[z]) ? DV_RAISE : DV_LOWER_REQ, vid);
          end
        endcase
        low_seen[z] = 1'b0;
        setup_held[z] = 1'b0;
      end

      // REQUEST END
      if (req_fall) begin
        if (pl_state[z] inside {DV_BOOT_REQ, DV_RAISE, DV_LOWER_REQ}) begin
          if (ack_seen[z]) begin
            ack_vid[z] = req_vid[z];
            safe_vid[z] = req_vid[z];
            case (pl_state[z])
              DV_BOOT_REQ: begin
                boot_done[z] = 1'b1;
                boots[z]++;
              end
              DV_RAISE: raised[z]++;
              default: lowered[z]++;
            endcase
            pl_state[z] = DV_RELEASE;
            wait_ticks[z] = 0;
            // exact: ceiling register two cycles after the synchronized acknowledge
            ceiling_event(z, ack_step[z] + 4, ack_step[z] + 3);
          end else begin
            // A timeout that ran out at a commit's tick used the limit of that
            // cycle, which the commit has replaced since.
            int low, high;
            low = timeout_ticks;
            high = timeout_ticks;
            if (step_no - timeout_step <= 2) begin
              low = min2(timeout_ticks, prev_timeout_ticks);
              high = max2(timeout_ticks, prev_timeout_ticks);
            end
            if (wait_ticks[z] + 1 < low || wait_ticks[z] > high + 1)
              model_error($sformatf("%s request dropped without an acknowledge after %0d ticks, timeout %0d",
                                    where, wait_ticks[z], timeout_ticks));
            // the state enters the fault as m_vr_req drops
            enter_fault(z, now, now);
          end
        end else begin
          model_error($sformatf("%s request dropped in state %0d", where, pl_state[z]));
        end
      end

      // ACKNOWLEDGE SYNCHRONIZER
      // The state leaves the release wait on the synchronizer output of this
      // cycle, which is the stage before this sample's shift.
      ack_out = ack_s2[z];
      ack_s2[z] = ack_s1[z];
      ack_s1[z] = s.m_vr_ack[z] === 1'b1;
      if (!ack_s2[z] && !req && !low_seen[z]) begin
        low_seen[z] = 1'b1;
        low_first[z] = step_no;
      end

      // WAIT FOR A LOW ACKNOWLEDGE
      if (low_wait_step(z, tick, ack_out, need_l)) begin
        req_q[z] = req;
        vid_q[z] = vid;
        continue;
      end

      // STATE
      case (pl_state[z])
        DV_BOOT_REQ, DV_RAISE, DV_LOWER_REQ: begin
          if (req && ack_s2[z]) begin
            if (!ack_seen[z]) ack_step[z] = step_no;
            ack_seen[z] = 1'b1;
            ack_steps[z]++;
            if (ack_steps[z] > ACK_TO_DROP && !req_reported[z]) begin
              req_reported[z] = 1'b1;
              model_error($sformatf("%s request still up %0d cycles after the synchronized acknowledge",
                                    where, ack_steps[z]));
            end
          end
          if (tick && !ack_seen[z]) begin
            wait_ticks[z]++;
            // A commit that lowers the limit below the count times out in the
            // next cycle, so a tick right after it is not judged.
            if (req && wait_ticks[z] > timeout_ticks + 1 && step_no - timeout_step > 2 &&
                !req_reported[z]) begin
              req_reported[z] = 1'b1;
              model_error($sformatf("%s no timeout after %0d ticks", where, wait_ticks[z]));
            end
          end
        end
        DV_RELEASE: begin
          if (!ack_out) begin
            pl_state[z] = boot_done[z] ? DV_IDLE : DV_BOOT_WAIT;
            idle_step[z] = step_no;
            hold_count[z] = 0;
            due_steps[z] = 0;
            wait_ticks[z] = 0;
          end else begin
            // A commit that lowers the limit to the count times out in the
            // next cycle, as at a tick, so the count is compared in every cycle.
            if (tick) wait_ticks[z]++;
            if (wait_ticks[z] >= timeout_ticks) enter_fault(z, now + 1, now + 2);
          end
        end
        DV_FAULT: fault_exit_due[z] = 1'b1;
        DV_BOOT_WAIT: begin
          if (ack_s2[z]) begin
            due_steps[z] = 0;
          end else if (cores_settled(z, BOOT_RATIO)) begin
            due_steps[z]++;
            if (due_steps[z] == DUE_LIMIT)
              model_error($sformatf("%s boot request not started %0d cycles after it was due", where,
                                    DUE_LIMIT));
          end
        end
        DV_IDLE: begin
          // Nothing is due while the acknowledge is high, and the wait limit
          // covers that case.
          if (need_l > ack_vid[z] && !ack_s2[z]) begin
            due_steps[z]++;
            if (due_steps[z] == DUE_LIMIT)
              model_error($sformatf("%s raise to 0x%02h not started %0d cycles after it was due", where,
                                    need_l, DUE_LIMIT));
          end else begin
            due_steps[z] = 0;
          end
          // The hold is judged at a tick with the hold in force in that
          // cycle, so a lowered DVFS_HOLD counts from the tick after its commit.
          // No lowering starts while a held-back setup waits.
          if (tick && !setup_held[z]) begin
            int lowest, highest;
            lowest = 255;
            highest = 0;
            for (int k = 0; k < 8; k++) begin
              lowest = min2(lowest, need_hist[z][k]);
              highest = max2(highest, need_hist[z][k]);
            end
            if (need_l < ack_vid[z]) begin
              hold_count[z]++;
              if (hold_count[z] >= hold_ticks) begin
                pl_state[z] = DV_CLAMP;
                target_vid[z] = need_l;
                safe_vid[z] = need_l;
                clamp_steps[z] = 0;
                clamp_settled[z] = 1'b0;
                due_steps[z] = 0;
                ceiling_event(z, step_no, step_no + 6);
                if (highest >= ack_vid[z]) begin
                  unc_ceil[z] = ack_vid[z];
                  unc_until[z] = step_no + 16;
                end
              end
            end else begin
              if (lowest < ack_vid[z] && hold_count[z] + 1 >= hold_ticks) begin
                unc_ceil[z] = lowest;
                unc_until[z] = step_no + 16;
              end
              hold_count[z] = 0;
            end
          end
        end
        DV_CLAMP: begin
          clamp_steps[z]++;
          if (!ratios_within(z, ceil_value(z), s)) clamp_settled[z] = 1'b0;
          else if (cores_settled(z, ceil_value(z))) clamp_settled[z] = 1'b1;
          if (need_l > target_vid[z]) begin
            pl_state[z] = DV_IDLE;
            safe_vid[z] = ack_vid[z];
            abandon_step[z] = step_no;
            idle_step[z] = 0;
            hold_count[z] = 0;
            due_steps[z] = 0;
            ceiling_event(z, step_no, step_no + 16);
          end else if (cores_settled(z, ceil_value(z)) && !ack_s2[z]) begin
            due_steps[z]++;
            if (due_steps[z] == DUE_LIMIT + tick_cycles)
              model_error($sformatf("%s lowering request not started after the cores settled", where));
          end else if (ack_s2[z]) begin
            due_steps[z] = 0;
          end
        end
        default: ;
      endcase

      req_q[z] = req;
      vid_q[z] = vid;
    end

    // A clear that meets a timeout of another plane leaves the bit set, so
    // the fault state is left only once every plane's timeouts of the cycle
    // are known.
    for (int z = 0; z < num_planes; z++) begin
      if (fault_exit_due[z] && !sts_vr_timeout) begin
        pl_state[z] = DV_RELEASE;
        fault_change(z, 1'b0, now + 1, now + 2);
        wait_ticks[z] = 0;
      end
      fault_exit_due[z] = 1'b0;
    end
  endfunction

  function int next_slot();
    return (slot_count + 1 >= slot_cycles) ? (slot + 1) % 32 : slot;
  endfunction

  static function int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  static function int bit_reverse(bit [4:0] v);
    return {v[0], v[1], v[2], v[3], v[4]};
  endfunction

  // Deglitch filter: flips once the line has differed for the width.
  static function void filter_step(bit line, inout bit state, inout int count, input int assert_w,
                                   input int deassert_w);
    int width;
    if (line != state) begin
      width = state ? deassert_w : assert_w;
      if (count + 1 >= width) begin
        state = line;
        count = 0;
      end else begin
        count++;
      end
    end else begin
      count = 0;
    end
  endfunction

  // Raise rule of the specification: a lower target is taken at once, a
  // higher one only after the dwell, as the lowest target seen meanwhile.
  function void raise_rule(int target, int hysteresis, inout int desired, inout int count,
                           inout int lowest);
    if (target < desired) begin
      desired = target;
      count = 0;
    end else if (target > desired && (target >= desired + hysteresis || target == 255)) begin
      lowest = (count == 0) ? target : min2(lowest, target);
      if (count + 1 >= dwell) begin
        desired = lowest;
        count = 0;
      end else begin
        count++;
      end
    end else begin
      count = 0;
    end
  endfunction

endclass
