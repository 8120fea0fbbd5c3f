// Tests of the chip group.

  // ALLOCATOR OUTPUT
  // A netlist has no allocator output net, so the cap monitor sees none there.
`ifdef KPU_NETLIST
  wire [NUM_CORES*8-1:0] cr_power_ratio = {(NUM_CORES * 8) {1'bx}};
`else
  wire [NUM_CORES*8-1:0] cr_power_ratio = dut.power_ratio;
`endif

  // CHIP_RANDOM SETTINGS
  localparam int CR_CPP = NUM_CORES / NUM_PLANES;
  localparam int CR_SPZ = NUM_SENSORS / NUM_PLANES;
  // Every allocator run, a commit's included, ends within one tick, so no
  // budget waits for a run.
  localparam int CR_TICK = (NUM_CORES > 16) ? 425 : 256;
  localparam int CR_READ_DELAY = 26;  // cycles after a tick before its readback registers are read
  localparam int CR_BUDGET_DELAY = kpu_power_model::BUDGET_LATENCY + 2;

  // The applied sum that the loops sample at a tick is not tied to a port
  // cycle, and every source here moves the ratios at random. A margin above
  // every ceiling budget keeps the applied sum out of the anti-windup.
  localparam int CR_MARGIN = 65535;

  // Latency bounds of the interface specification, in cycles
  localparam int CR_BOUND_PIN = 8;       // plus the filter width
  localparam int CR_BOUND_SENSOR = 10;
  localparam int CR_BOUND_DROOP = 5;
  localparam int CR_BOUND_COMMIT = 4;
  localparam int CR_BOUND_TABLE_TRIP = 5;  // accepted point 0 while tripped
  localparam int CR_BOUND_TRIP = 3;      // thermtrip_n at 6, the cores by 9
  localparam int CR_BOUND_POWER = 4;     // allocator output through stages 0 to 2

  localparam int CR_PIN_FORCE = 2;  // PIN_CTRL bit
  localparam int CR_OWNER_NONE = 0;
  localparam int CR_OWNER_REGULATOR = 1;
  localparam int CR_OWNER_TABLE = 2;

  // STIMULUS AND SOURCE NAMES
  localparam int CR_K_SOCKET = 0;
  localparam int CR_K_SOCKET_PULSE = 1;
  localparam int CR_K_MODE = 2;
  localparam int CR_K_FORCE = 3;
  localparam int CR_K_VRHOT = 4;
  localparam int CR_K_THERMAL = 5;
  localparam int CR_K_TRIP = 6;
  localparam int CR_K_DROOP_LIGHT = 7;
  localparam int CR_K_DROOP_HEAVY = 8;
  localparam int CR_K_DROOP_STEP = 9;
  localparam int CR_K_WORKLOAD = 10;
  localparam int CR_K_COMMIT = 11;
  localparam int CR_K_TABLE = 12;
  localparam int CR_K_TABLE_IN_FLIGHT = 13;
  localparam int CR_K_TABLE_REFUSED = 14;
  localparam int CR_K_SW_CAP = 15;
  localparam int CR_K_REG_WRITE = 16;
  localparam int CR_K_REG_READ = 17;
  localparam int CR_K_ACK_LATE = 18;
  localparam int CR_K_ACK_LOST = 19;
  localparam int CR_K_ACK_STUCK = 20;
  localparam int CR_K_FAULT_CLEAR = 21;
  localparam int CR_K_RESET = 22;
  localparam int CR_K_FIRST_ACCESS = 23;
  localparam int CR_K_POWER_READ = 24;
  localparam int CR_K_BRAKE = 25;
  localparam int CR_K_BRAKE_PULSE = 26;
  localparam int CR_K_BRAKE_GAP = 27;
  localparam int CR_K_BRAKE_AGAIN = 28;
  localparam int CR_K_BRAKE_CALM = 29;
  localparam int CR_K_BRAKE_COMMIT = 30;
  localparam int CR_K_CALM_COMMIT = 31;
  localparam int CR_KINDS = 32;

  string cr_kind_name[CR_KINDS] = '{
      "second socket assertions", "second socket pulses near the filter width",
      "PROCHOT_N mode commits", "PROCHOT_FORCE commits", "VRHOT_N assertions",
      "thermal RC steps", "thermal trips injected", "light droops", "heavy droops",
      "droops during a frequency step", "workload steps", "commits", "V-F table commits",
      "V-F table commits during a transition", "non-monotone V-F table commits",
      "software cap commits", "random register writes", "register readbacks",
      "late regulator windows", "lost acknowledge windows", "stuck acknowledge windows",
      "VR_TIMEOUT clears", "resets in mid-traffic", "first-cycle accesses after reset",
      "power readbacks", "brakes", "brake pulses near the assert width",
      "brake gaps near the deassert width", "brakes soon after a release", "calm brake releases",
      "random brake register commits", "calm commits"};

  localparam int CR_SRC_SW = 0;
  localparam int CR_SRC_DROOP = 1;
  localparam int CR_SRC_PROCHOT = 2;
  localparam int CR_SRC_VRHOT = 3;
  localparam int CR_SRC_THERMAL = 4;
  localparam int CR_SRC_TRIP = 5;
  localparam int CR_SRC_POWER = 6;
  localparam int CR_SRC_BRAKE = 7;
  localparam int CR_SOURCES = 8;

  string cr_source_name[CR_SOURCES] = '{"software", "droop", "PROCHOT", "VRHOT", "thermal",
                                        "THERMTRIP", "power", "brake"};
  localparam int CR_CAUSES = 9;
  localparam int CR_CAUSE_PROCHOT = 1;
  localparam int CR_CAUSE_VRHOT = 2;
  localparam int CR_CAUSE_THERMAL = 3;
  string cr_cause_name[CR_CAUSES] = '{"droop", "PROCHOT", "VRHOT", "thermal", "power", "software",
                                      "THERMTRIP", "ceiling", "brake"};

  // RUN STATE
  kpu_regmodel cr_regs;  // register map, for field masks and reset values
  bit cr_running = 1'b0;
  bit cr_trip_wanted = 1'b0;
  bit cr_first_tick_loops = 1'b0;
  bit cr_estimator_commits = 1'b0;
  int cr_reset_ticks = 0;  // ticks since the last reset
  int cr_segment_mode = 0;  // PROCHOT_N mode of the next segment, so every mode gets one
  int cr_segments = 4;
  int cr_segment = 0;
  int cr_trip_segment = -1;
  int cr_trip_zone = -1;  // zone held above TRIP, which the RC steps leave alone
  bit cr_trip_done = 1'b0;
  longint unsigned cr_segment_start = 0;
  longint unsigned cr_segment_end = 0;
  int cr_live_segment = -1;  // segment whose setup is done, -1 from a reset to the end of setup
  int cr_hot_segment = -1;   // last segment whose hot spell has started
  longint unsigned cr_cycles;
  longint unsigned cr_count[CR_KINDS];
  int cr_mode_used[4];  // PROCHOT_N modes committed: off, input, output, bidirectional

  // CONFIGURATION AS WRITTEN AND AS COMMITTED
  // Between a COMMIT write and a few cycles after PENDING reads clear either
  // copy may be active, so the bound monitor takes the looser of the two.
  bit [31:0] cr_shadow[bit [15:0]];
  bit [31:0] cr_old[bit [15:0]];
  bit [31:0] cr_new[bit [15:0]];
  bit cr_window = 1'b0;
  longint unsigned cr_window_end = 0;
  int cr_point0_old = BOOT_RATIO;
  int cr_point0_new = BOOT_RATIO;

  // Looser of the two copies, decoded for the monitor
  bit cr_l_in_en;
  bit cr_l_out_en;
  bit cr_l_vrhot_en[NUM_PLANES];
  int cr_l_prochot_w;
  int cr_l_vrhot_w;
  int cr_l_t0;
  int cr_l_t1;
  int cr_l_trim[NUM_SENSORS];
  int cr_l_cap_prochot;
  int cr_l_cap_vrhot;
  int cr_l_cap_thermal;
  int cr_l_heavy;
  int cr_l_droop_ratio;
  bit cr_l_droop_en[NUM_CORES];
  int cr_l_sw[NUM_CORES];
  int cr_l_point0;
  bit cr_l_brake_en;
  int cr_l_brake_w;
  int cr_l_cap_brake;
  int cr_light_now;  // thresholds of the newest commit, for the droop stimulus
  int cr_heavy_now;

  // BOUND MONITOR STATE
  bit cr_monitor_on = 1'b0;
  longint unsigned cr_since_reset = 0;
  int cr_line_run;
  int cr_brake_run;
  int cr_vr_run[NUM_PLANES];
  int cr_margin_run[NUM_CORES];
  int cr_trip_low_run;
  int cr_power_run[NUM_CORES];
  logic [7:0] cr_power_prev[NUM_CORES];
  bit cr_toggle_prev[NUM_SENSORS];
  bit cr_sampled[NUM_SENSORS];
  int cr_code[NUM_SENSORS];
  int cr_code_age[NUM_SENSORS];
  int cr_bound_reports = 0;
  longint unsigned cr_bound_checks = 0;
  longint unsigned cr_bound_active[CR_SOURCES];  // core-cycles with a source's bound in force
  longint unsigned cr_bound_lowest[CR_SOURCES];  // core-cycles in which it was the lowest
  longint unsigned cr_bound_overlap = 0;         // core-cycles with two sources or more
  longint unsigned cr_bound_tight = 0;           // core-cycles at exactly the lowest bound

  // OBSERVED COUNTS
  longint unsigned cr_cause_cycles[CR_CAUSES];  // cycles with the cause set on some core
  longint unsigned cr_cause_rises[CR_CAUSES];
  int cr_cause_prev[NUM_CORES];
  longint unsigned cr_warm_rises = 0;
  longint unsigned cr_hot_rises = 0;
  longint unsigned cr_trips_seen = 0;
  longint unsigned cr_ext_rises = 0;
  longint unsigned cr_drive_rises = 0;
  longint unsigned cr_socket_while_drive_enabled = 0;
  longint unsigned cr_heavy_rises = 0;
  longint unsigned cr_ticks = 0;
  longint unsigned cr_intervals = 0;
  longint unsigned cr_budget_moves = 0;
  longint unsigned cr_floor_ticks = 0;
  longint unsigned cr_cap_switches = 0;
  longint unsigned cr_req_cycles = 0;
  longint unsigned cr_power_compared = 0;
  int cr_power_mismatches = 0;
  longint unsigned cr_last_tick = 0;
  int cr_last_budget = -1;
  bit cr_warm_prev[NUM_PLANES];
  bit cr_hot_prev = 1'b0;
  bit cr_trip_prev = 1'b0;
  bit cr_ext_prev = 1'b0;
  bit cr_oe_prev = 1'b0;
  bit cr_heavy_prev[NUM_CORES];
  bit cr_socket_prev = 1'b0;
  bit cr_table_pending = 1'b0;  // a table commit is requested and not yet seen
  bit [31:0] cr_accepted[16];   // V-F points of the table the sequencers hold
  int cr_ack_owner[NUM_PLANES];  // task holding a plane's acknowledge mode
  int unsigned cr_pwr_commits = 0;

  // BRAKE STATE
  int unsigned cr_brake_state = 1;  // own generator, so the other processes keep their draws
  bit cr_calm = 1'b0;               // other events held off so that a ramp can end
  bit cr_calm_due = 1'b0;           // the calm commit waits for the software
  bit cr_reset_due = 1'b0;          // the software waits for the line to be released
  bit cr_brake_active = 1'b0;       // a brake window runs
  bit cr_regulator_busy = 1'b0;     // a late, lost or stuck acknowledge window runs
  bit cr_table_busy = 1'b0;         // a table commit holds raises
  bit cr_ramp_prev = 1'b0;
  longint unsigned cr_brake_ramps = 0;     // ramps started, from the model's HW_STATE.BRAKE_RAMP
  longint unsigned cr_brake_in_ramp = 0;   // filtered assertions while a ramp runs
  longint unsigned cr_calm_ended = 0;      // calm releases whose ramp ended
  longint unsigned cr_window_cycles = 0;   // cycles of brake windows
  longint unsigned cr_thermal_window_cycles = 0;
  int unsigned cr_brake_base[4];           // model counts at the start of the run

  // HELPERS
  function automatic int cr_max(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int cr_min(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int cr_at_least_one(input int n);
    return (n < 1) ? 1 : n;
  endfunction

  // Waits n cycles, or less once the run has ended.
  task automatic cr_wait(input int n);
    for (int i = 0; i < n && cr_running; i++) @(posedge clk);
  endtask

  // +CHIP_LOG prints every commit and plant event with its cycle.
  bit cr_log_on = 1'b0;

  function automatic void cr_note(input int kind);
    cr_count[kind]++;
    if (cr_log_on) $display("LOG %0d %s", cycle, cr_kind_name[kind]);
  endfunction

  function automatic void cr_log(input string what);
    if (cr_log_on) $display("LOG %0d %s", cycle, what);
  endfunction

  // CONFIGURATION TRACKING
  function automatic void cr_reset_config();
    cr_shadow.delete();
    foreach (cr_regs.regs[i])
      if (cr_regs.regs[i].access == ACC_RWS) cr_shadow[cr_regs.regs[i].addr] = cr_regs.regs[i].reset_value;
    cr_old = cr_shadow;
    cr_new = cr_shadow;
    cr_window = 1'b0;
    cr_point0_old = BOOT_RATIO;
    cr_point0_new = BOOT_RATIO;
    for (int i = 0; i < 16; i++) cr_accepted[i] = cr_shadow[reg_vf_point(i)];
    cr_decode_loose();
  endfunction

  function automatic bit cr_table_is_monotone(input bit [31:0] cfg[bit [15:0]]);
    for (int i = 1; i < 16; i++) begin
      if (cfg[reg_vf_point(i)][7:0] < cfg[reg_vf_point(i-1)][7:0]) return 1'b0;
      if (cfg[reg_vf_point(i)][15:8] < cfg[reg_vf_point(i-1)][15:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int cr_loose_max(input bit [15:0] addr, input int lsb, input int width);
    int a, b;
    a = int'((cr_old[addr] >> lsb) & ((32'd1 << width) - 1));
    b = int'((cr_new[addr] >> lsb) & ((32'd1 << width) - 1));
    return cr_window ? cr_max(a, b) : b;
  endfunction

  function automatic int cr_loose_min(input bit [15:0] addr, input int lsb, input int width);
    int a, b;
    a = int'((cr_old[addr] >> lsb) & ((32'd1 << width) - 1));
    b = int'((cr_new[addr] >> lsb) & ((32'd1 << width) - 1));
    return cr_window ? cr_min(a, b) : b;
  endfunction

  function automatic bit cr_loose_and(input bit [15:0] addr, input int position);
    return cr_new[addr][position] && (!cr_window || cr_old[addr][position]);
  endfunction

  function automatic void cr_decode_loose();
    cr_l_in_en = cr_loose_and(REG_PIN_CTRL, 0);
    cr_l_out_en = cr_loose_and(REG_PIN_CTRL, 1);
    for (int z = 0; z < NUM_PLANES; z++) cr_l_vrhot_en[z] = cr_loose_and(REG_PIN_CTRL, 8 + z);
    cr_l_prochot_w = cr_at_least_one(cr_loose_max(REG_PROCHOT_FILTER, 0, 16));
    cr_l_vrhot_w = cr_at_least_one(cr_loose_max(REG_VRHOT_FILTER, 0, 16));
    cr_l_t0 = cr_loose_max(REG_THERM_T0, 0, 10);
    cr_l_t1 = cr_loose_max(REG_THERM_T1, 0, 10);
    for (int s = 0; s < NUM_SENSORS; s++) begin
      int a, b;
      a = $signed(cr_old[reg_sensor_trim(s)][7:0]);
      b = $signed(cr_new[reg_sensor_trim(s)][7:0]);
      cr_l_trim[s] = cr_window ? cr_min(a, b) : b;
    end
    cr_l_cap_prochot = cr_loose_max(REG_CAP_PROCHOT, 0, 8);
    cr_l_cap_vrhot = cr_loose_max(REG_CAP_VRHOT, 0, 8);
    cr_l_cap_thermal = cr_loose_max(REG_CAP_THERMAL, 0, 8);
    cr_l_heavy = cr_loose_min(REG_DROOP_CTRL, 8, 6);
    cr_l_droop_ratio = cr_loose_max(REG_DROOP_CAP, 0, 8);
    for (int c = 0; c < NUM_CORES; c++) begin
      cr_l_droop_en[c] = cr_loose_and(reg_droop_en(c / 32), c % 32);
      cr_l_sw[c] = cr_loose_max(reg_sw_cap(c), 0, 8);
    end
    cr_l_point0 = cr_window ? cr_max(cr_point0_old, cr_point0_new) : cr_point0_new;
    cr_l_brake_en = cr_loose_and(REG_BRAKE_CTRL, 0);
    cr_l_brake_w = cr_at_least_one(cr_loose_max(REG_BRAKE_FILTER, 0, 16));
    cr_l_cap_brake = cr_loose_max(REG_BRAKE_CAP, 0, 8);
    cr_light_now = cr_new[REG_DROOP_CTRL][5:0];
    cr_heavy_now = cr_new[REG_DROOP_CTRL][13:8];
  endfunction

  // Power limits follow the weights: 1 each after reset, 8 to 24 when the
  // estimator configuration is committed as well.
  function automatic int cr_weight_scale();
    return cr_estimator_commits ? 16 : 1;
  endfunction

  // REGISTER ACCESS
  task automatic cr_write(input bit [15:0] addr, input bit [31:0] data,
                          input bit [3:0] strb = 4'hF);
    bit err;
    kpu_reg_desc desc;
    apb_drv.write(addr, data, strb, err);
    tb_check(!err, $sformatf("write 0x%04h answered pslverr", addr));
    if (cr_shadow.exists(addr)) begin
      bit [31:0] mask;
      desc = cr_regs.find(addr);
      mask = strobe_mask(strb) & desc.mask;
      if (addr == REG_PWR_CTRL && strb[0]) data[3:0] = short_shift_clamp(data[3:0]);
      cr_shadow[addr] = (cr_shadow[addr] & ~mask) | (data & mask);
    end
  endtask

  // Commit as in the other groups: COMMIT_DONE is the only interrupt enable
  // and is cleared after every commit, so the scoreboard sees each one.
  task automatic cr_commit();
    bit [31:0] data;
    int polls;
    while (cr_window) @(posedge clk);
    cr_new = cr_shadow;
    cr_point0_new = cr_table_is_monotone(cr_shadow) ? int'(cr_shadow[reg_vf_point(0)][15:8]) :
                                                      cr_point0_old;
    if (cr_table_is_monotone(cr_shadow))
      for (int i = 0; i < 16; i++) cr_accepted[i] = cr_shadow[reg_vf_point(i)];
    cr_window = 1'b1;
    cr_window_end = '1;
    cr_decode_loose();
    cr_write(REG_COMMIT, 32'h1);
    polls = 0;
    do begin
      reg_read(REG_COMMIT, data);
      polls++;
    end while (data[0] && polls < 4000);
    tb_check(!data[0], "COMMIT.PENDING did not clear");
    cr_window_end = cycle + CR_BOUND_COMMIT + 2;
    if (cr_log_on) begin
      string diff;
      diff = "";
      foreach (cr_new[a]) if (cr_new[a] != cr_old[a]) diff = {diff, $sformatf(" %04h:%08h>%08h", a, cr_old[a], cr_new[a])};
      $display("LOG %0d commit at %0d:%s", cycle, pwr_model.last_commit_cycle, diff);
    end
    reg_write(REG_STATUS, 32'h1 << STS_COMMIT_DONE);
    cr_note(CR_K_COMMIT);
    cr_mode_used[cr_new[REG_PIN_CTRL][1:0]]++;
  endtask

  // V-F TABLES
  // Monotone tables as in the DVFS group; a refused one has one point below
  // the one before it.
  task automatic cr_make_table(input bit monotone, output bit [31:0] points[16]);
    int vid, ratio;
    int point_vid[16];
    int point_ratio[16];
    vid = 'h38 + $urandom_range(12);
    ratio = 8 + $urandom_range(8);
    for (int i = 0; i < 16; i++) begin
      point_vid[i] = vid;
      point_ratio[i] = ratio;
      vid = cr_min(255, vid + $urandom_range(10));
      ratio = cr_min(255, ratio + $urandom_range(24));
    end
    if ($urandom_range(1)) point_ratio[15] = 255;
    if (!monotone) begin
      int i;
      i = 1 + $urandom_range(14);
      if ($urandom_range(1)) begin
        point_vid[i] = point_vid[i-1] - 1;
        for (int k = i + 1; k < 16; k++) point_vid[k] = cr_max(point_vid[k], point_vid[i]);
      end else begin
        point_ratio[i] = point_ratio[i-1] - 1;
        for (int k = i + 1; k < 16; k++) point_ratio[k] = cr_max(point_ratio[k], point_ratio[i]);
      end
    end
    for (int i = 0; i < 16; i++) points[i] = {16'd0, 8'(point_ratio[i]), 8'(point_vid[i])};
  endtask

  task automatic cr_put_table(input bit [31:0] points[16]);
    for (int i = 0; i < 16; i++) cr_write(reg_vf_point(i), points[i]);
  endtask

  task automatic cr_write_table(input bit monotone);
    bit [31:0] points[16];
    cr_make_table(monotone, points);
    cr_put_table(points);
  endtask

  // A plane whose raise or lowering request is up and whose regulator is
  // still at least two steps from the VID, so no acknowledge is on its way.
  function automatic bit cr_request_far(input int z);
    int target;
    target = int'(m_vr_vid[z*8+:8]);
    return m_vr_req[z] === 1'b1 && m_vr_ack[z] === 1'b0 &&
           (u_vr.vid_of(z) > target + 1 || u_vr.vid_of(z) < target - 1);
  endfunction

  // A table commit lands at the next interval boundary, so a request that
  // happens to be up when it is asked for has often ended by then. Every
  // attempt therefore starts the transitions itself. A lead table with each
  // accepted VID raised by 6 is committed first, which lifts every plane's
  // need VID, so each free plane raises at once. The acknowledges of the
  // raising planes are then held back until the table under test has
  // landed, and DVFS_TIMEOUT is kept above two intervals so that no held
  // request times out first. A failed attempt is repeated.
  task automatic cr_table_in_flight();
    localparam int ATTEMPTS = 4;
    bit monotone;
    bit [31:0] points[16];
    bit [31:0] lead[16];
    bit [31:0] status;
    int least_timeout;
    int held;
    int landed_then;

    cr_calm_wait();
    cr_table_busy = 1'b1;
    monotone = cr_count[CR_K_TABLE] % 3 != 0;
    cr_make_table(monotone, points);
    u_vr.set_slew(20 + $urandom_range(20));
    landed_then = cr_count[CR_K_TABLE_IN_FLIGHT];

    for (int attempt = 0; attempt < ATTEMPTS && cr_running; attempt++) begin
      // planes free to request
      reg_read(REG_STATUS, status);
      if (status[STS_VR_TIMEOUT] && !sb.model.brake_busy) begin
        reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
        cr_note(CR_K_FAULT_CLEAR);
      end
      least_timeout = 2 * pwr_model.interval_ticks + 2;
      if (int'(cr_shadow[REG_DVFS_TIMEOUT][15:0]) < least_timeout)
        cr_write(REG_DVFS_TIMEOUT, least_timeout + $urandom_range(2));

      // lead table
      for (int i = 0; i < 16; i++)
        lead[i] = {cr_accepted[i][31:8], 8'(cr_min(255, int'(cr_accepted[i][7:0]) + 6))};
      cr_put_table(lead);
      cr_commit();
      cr_note(CR_K_TABLE);

      // hold the raises
      held = 0;
      for (int waited = 0; waited < 64 && held == 0 && cr_running; waited++) begin
        @(posedge clk);
        for (int z = 0; z < NUM_PLANES; z++) begin
          if (cr_ack_owner[z] == CR_OWNER_NONE && cr_request_far(z)) begin
            cr_ack_owner[z] = CR_OWNER_TABLE;
            u_vr.set_ack_stuck(z, 2);
            cr_log($sformatf("plane %0d acknowledge held for a table commit", z));
            held++;
          end
        end
      end

      // table under test
      cr_put_table(points);
      cr_table_pending = 1'b1;
      cr_commit();
      cr_table_pending = 1'b0;
      for (int z = 0; z < NUM_PLANES; z++) begin
        if (cr_ack_owner[z] == CR_OWNER_TABLE) begin
          u_vr.set_ack_stuck(z, 0);
          cr_ack_owner[z] = CR_OWNER_NONE;
        end
      end
      cr_note(CR_K_TABLE);
      if (!monotone) cr_note(CR_K_TABLE_REFUSED);
      if (cr_count[CR_K_TABLE_IN_FLIGHT] != landed_then) break;
      cr_log("table commit missed the transition, again");
    end
    u_vr.set_slew(1 + $urandom_range(2));
    cr_table_busy = 1'b0;
  endtask

  // SEGMENT SETUP
  task automatic cr_setup_base();
    int t0;
    int mode;
    cr_write(REG_TIMEBASE, {6'd0, 10'((NUM_CORES > 16) ? 1 : 1 + $urandom_range(1)), 6'd0, 10'(CR_TICK)});
    cr_write_table(1'b1);

    // PROCHOT_N, VRHOT_N and the sensors
    mode = cr_segment_mode;
    cr_segment_mode = (cr_segment_mode + 1) % 4;
    cr_write(REG_PIN_CTRL, {16'd0, 8'(($urandom_range(3) == 0) ? $urandom_range(255) : 255), 8'(mode)});
    cr_write(REG_PROCHOT_FILTER, {16'(1 + $urandom_range(30)), 16'(1 + $urandom_range(30))});
    cr_write(REG_VRHOT_FILTER, {16'(1 + $urandom_range(30)), 16'(1 + $urandom_range(30))});
    cr_write(REG_PROCHOT_SETTLE, $urandom_range(100));
    t0 = 364 + $urandom_range(24);
    cr_write(REG_THERM_CTRL, 32'h1);
    cr_write(REG_THERM_T0, {6'd0, 10'(2 + $urandom_range(10)), 6'd0, 10'(t0)});
    cr_write(REG_THERM_T1, {6'd0, 10'(2 + $urandom_range(10)), 6'd0, 10'(t0 + 8 + $urandom_range(20))});
    cr_write(REG_SENSOR_STALE, 0);
    for (int s = 0; s < NUM_SENSORS; s++) cr_write(reg_sensor_trim(s), 32'(8'($urandom_range(12) - 6)));

    // resolver, droop and DVFS
    cr_write(REG_CAP_PROCHOT, {18'd0, 6'(8 + $urandom_range(24)), 8'(16 + $urandom_range(150))});
    cr_write(REG_CAP_VRHOT, {18'd0, 6'(8 + $urandom_range(24)), 8'(16 + $urandom_range(150))});
    cr_write(REG_CAP_THERMAL, {18'd0, 6'(16 + $urandom_range(16)), 8'(16 + $urandom_range(150))});
    cr_write(REG_RESOLVE_CTRL, {8'd0, 8'($urandom_range(3)), 16'(4 + $urandom_range(100))});
    cr_write(REG_DUTY_CTRL, 1 + $urandom_range(3));
    cr_write(REG_DROOP_CTRL, {16'(4 + $urandom_range(30)), 2'd0, 6'(8 + $urandom_range(10)), 2'd0,
                              6'(22 + $urandom_range(12))});
    cr_write(REG_DROOP_CAP, 12 + $urandom_range(60));
    for (int w = 0; w * 32 < NUM_CORES; w++)
      cr_write(reg_droop_en(w), ($urandom_range(3) == 0) ? $urandom() : 32'hFFFF_FFFF);
    cr_write(REG_DVFS_HOLD, 1 + $urandom_range(3));
    cr_write(REG_DVFS_TIMEOUT, 2 + $urandom_range(4));
    for (int c = 0; c < NUM_CORES; c++)
      if ($urandom_range(3) == 0)
        cr_write(reg_sw_cap(c), {18'd0, 6'(16 + $urandom_range(16)), 8'(40 + $urandom_range(215))});

    for (int c = 0; c < NUM_CORES; c++) cr_write(reg_core_alloc(c), cr_random_alloc());
    cr_brake_setup();
  endtask

  task automatic cr_setup_power();
    // leakage follows temperature only, so the VID at a tick
    // does not move the estimate
    if (cr_estimator_commits) begin
      cr_write(REG_PWR_WEIGHT, {8'(8 + $urandom_range(16)), 8'(8 + $urandom_range(16)),
                                8'(8 + $urandom_range(16)), 8'(8 + $urandom_range(16))});
      cr_write(REG_PWR_CTRL, {7'd0, 1'b1, 5'd0, 3'(($urandom_range(3) == 0) ? 1 + $urandom_range(6) : 7),
                              4'd0, 4'(3 + $urandom_range(2)), 4'd0, 4'(1 + $urandom_range(2))});
    end else begin
      cr_write(REG_PWR_CTRL, {7'd0, 1'b1, 5'd0, 3'(($urandom_range(3) == 0) ? 1 + $urandom_range(6) : 7),
                              cr_shadow[REG_PWR_CTRL][15:0]});
    end
    cr_write(REG_LEAK_GRID, {4'd0, 4'd5, 8'd0, 2'd0, 4'd6, 10'd160});
    for (int v = 0; v < 8; v++)
      for (int t = 0; t < 8; t++) cr_write(reg_leak_table(8 * v + t), CR_CPP * (4 + 3 * t) * cr_weight_scale() / 8);
    cr_write(REG_PL_SUSTAINED, (13 + $urandom_range(6)) * NUM_CORES * cr_weight_scale());
    cr_write(REG_PL_BURST, (16 + $urandom_range(6)) * NUM_CORES * cr_weight_scale());
    cr_write(REG_TEMP_TARGET, cr_shadow[REG_THERM_T0][9:0] + $urandom_range(16) - 8);
    cr_write(REG_GAIN_SUSTAINED, {16'(128 + $urandom_range(128)), 16'(400 + $urandom_range(400))});
    cr_write(REG_GAIN_BURST, {16'(8 + $urandom_range(16)), 16'(120 + $urandom_range(200))});
    cr_write(REG_GAIN_TEMP, {16'(64 + $urandom_range(256)), 16'(256 + $urandom_range(1024))});
    cr_write(REG_LOOP_MARGIN, CR_MARGIN);
  endtask

  // The base configuration is committed with every loop still disabled, so
  // each loop holds its integrator at the ceiling at a tick before it is
  // enabled. chip_random_first_tick commits the power configuration alone
  // first instead, early enough to land at the first tick after reset.
  task automatic cr_setup();
    if (cr_first_tick_loops) begin
      cr_setup_power();
      cr_commit();
      tb_info($sformatf("power configuration committed at tick %0d after reset", cr_reset_ticks));
      cr_setup_base();
    end else begin
      cr_setup_base();
      cr_commit();
      cr_setup_power();
    end
    cr_commit();
    cr_align_sensors();
  endtask


  function automatic bit [31:0] cr_random_alloc();
    int low;
    low = $urandom_range(40);
    return {6'd0, 2'($urandom_range(3)), 8'(1 + $urandom_range(30)), 8'(low + 40 + $urandom_range(215 - low)),
            8'(low)};
  endfunction

  // Sensors launch halfway between ticks, so no zone maximum moves next to
  // a tick and the power model's temperatures are exact.
  task automatic cr_align_sensors();
    u_sensors.set_periodic_all(0);
    u_sensors.rc_set_period(CR_TICK);
    while (pwr_model.tick_count != CR_TICK / 2) @(posedge clk);
    u_sensors.rc_enable(1'b1);
  endtask

  // RESET IN MID-TRAFFIC
  // rst_n falls in the access phase of a software cap write, which must be
  // dropped. The first cycle after reset is the setup phase of the
  // interrupt enable write that the scoreboard needs.
  task automatic cr_reset_in_traffic();
    int core;
    bit err;
    bit [31:0] data;
    core = $urandom_range(NUM_CORES - 1);
    @(posedge clk);
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b1;
    apb.paddr <= reg_sw_cap(core);
    apb.pwdata <= {18'd0, 6'd5, 8'd9};
    apb.pstrb <= 4'hF;
    @(posedge clk);
    apb.penable <= 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    cr_live_segment = -1;
    u_sensors.set_periodic_all(0);
    @(posedge clk);
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
    repeat (1 + $urandom_range(6)) @(negedge clk);
    rst_n = 1'b1;
    regs.apply_reset(longint'(cycle));
    cr_reset_config();
    cr_note(CR_K_RESET);
    tb_info($sformatf("reset in mid-traffic released at cycle %0d", cycle));

    apb_drv.write(REG_IRQ_EN, 32'h1, 4'hF, err);
    tb_check(!err && longint'(apb_drv.last_access_edge) == regs.reset_edge + 1,
             $sformatf("first write after reset completed at edge %0d with pslverr %0b, not at %0d",
                       apb_drv.last_access_edge, err, regs.reset_edge + 1));
    cr_note(CR_K_FIRST_ACCESS);
    reg_read(REG_IRQ_EN, data);
    tb_check(data == 32'h1, $sformatf("IRQ_EN reads 0x%08h after the first write after reset", data));
    reg_read(reg_sw_cap(core), data);
    tb_check(data == {18'd0, 6'd32, 8'd255},
             $sformatf("SW_CAP[%0d] reads 0x%08h; the write cut by reset must have no effect", core, data));
  endtask

  // SOFTWARE
  task automatic cr_software();
    longint unsigned start;
    start = cycle;
    for (int seg = 0; seg < cr_segments; seg++) begin
      longint unsigned seg_end;
      if (seg > 0) begin
        cr_brake_stop();
        cr_reset_in_traffic();
      end else begin
        reg_write(REG_IRQ_EN, 32'h1);
      end
      cr_setup();
      seg_end = start + (seg + 1) * (cr_cycles / cr_segments);
      cr_segment = seg;
      cr_segment_start = cycle;
      cr_segment_end = seg_end;
      cr_live_segment = seg;
      // one of each software action in every segment, then random ones
      cr_sw_caps();
      cr_power_read();
      repeat (2) cr_random_write();
      cr_commit();
      cr_table_in_flight();
      cr_force_pulses();
      while (cycle < seg_end) cr_action();
    end
    cr_running = 1'b0;
  endtask

  // Two PROCHOT_FORCE pulses in the segment's mode. The second is set
  // straight after the commit that ends the first.
  task automatic cr_force_pulses();
    bit [31:0] pin;
    repeat (2) begin
      cr_calm_wait();
      pin = cr_shadow[REG_PIN_CTRL];
      pin[CR_PIN_FORCE] = 1'b1;
      cr_write(REG_PIN_CTRL, pin);
      cr_commit();
      cr_note(CR_K_FORCE);
      cr_wait(100 + $urandom_range(500));
      pin[CR_PIN_FORCE] = 1'b0;
      cr_write(REG_PIN_CTRL, pin);
      cr_commit();
    end
  endtask

  task automatic cr_action();
    if (cr_calm_due) cr_calm_commit();
    case ($urandom_range(19))
      0, 1, 2: cr_sw_caps();
      3, 4, 5: begin
        repeat (1 + $urandom_range(3)) cr_random_write();
        cr_commit();
      end
      6: begin
        int mode;
        bit force_on;
        mode = $urandom_range(3);
        force_on = $urandom_range(4) == 0 && !cr_calm;
        cr_write(REG_PIN_CTRL, {cr_shadow[REG_PIN_CTRL][31:8], 5'd0, force_on, 2'(mode)});
        cr_commit();
        cr_note(CR_K_MODE);
        if (force_on) cr_note(CR_K_FORCE);
      end
      7, 8: cr_table_in_flight();
      9, 10: begin
        bit [31:0] data;
        reg_read(REG_STATUS, data);
        if (data[STS_VR_TIMEOUT] && !sb.model.brake_busy) begin
          reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
          cr_note(CR_K_FAULT_CLEAR);
        end
        if (data[STS_VF_REJECT]) reg_write(REG_STATUS, 32'h1 << STS_VF_REJECT);
      end
      11, 12: repeat (1 + $urandom_range(4)) cr_readback();
      13: cr_power_read();
      default: begin
        int idle;
        idle = $urandom_range(400);
        if (!cr_calm && cr_brake_random(2) == 0) begin
          cr_brake_write();
          cr_commit();
          cr_note(CR_K_BRAKE_COMMIT);
        end else begin
          wait_cycles(idle);
        end
      end
    endcase
  endtask

  task automatic cr_sw_caps();
    repeat (1 + $urandom_range(3)) begin
      int c;
      c = $urandom_range(NUM_CORES - 1);
      cr_write(reg_sw_cap(c), ($urandom_range(3) == 0) ? {18'd0, 6'd32, 8'd255} :
               {18'd0, 6'(8 + $urandom_range(30)), 8'(20 + $urandom_range(235))});
    end
    cr_commit();
    cr_note(CR_K_SW_CAP);
  endtask

  // Random writes to registers whose effect the models follow. TIMEBASE,
  // trims, the leakage grid and table and LOOP_MARGIN stay as set up, and
  // LOCK, IRQ_EN and COMMIT are the commit helper's. The weights and the
  // average shifts change only in chip_random_estimator, because the power
  // model and the design disagree on a commit of them at a tick (see the
  // known issues).
  task automatic cr_random_write();
    bit [3:0] strb;
    strb = ($urandom_range(4) == 0) ? 4'($urandom_range(15)) : 4'hF;
    case ($urandom_range(15))
      0: cr_write(REG_PROCHOT_FILTER, {16'(1 + $urandom_range(40)), 16'(1 + $urandom_range(40))}, strb);
      1: cr_write(REG_VRHOT_FILTER, {16'(1 + $urandom_range(40)), 16'(1 + $urandom_range(40))}, strb);
      2: cr_write(REG_PROCHOT_SETTLE, $urandom_range(120), strb);
      3: begin
        int t0;
        t0 = 360 + $urandom_range(30);
        cr_write(REG_THERM_T0, {6'd0, 10'($urandom_range(14)), 6'd0, 10'(t0)});
        cr_write(REG_THERM_T1, {6'd0, 10'($urandom_range(14)), 6'd0, 10'(t0 + $urandom_range(30))});
      end
      4: cr_write(REG_CAP_PROCHOT, {18'd0, 6'($urandom_range(40)), 8'(12 + $urandom_range(200))}, strb);
      5: cr_write(REG_CAP_VRHOT, {18'd0, 6'($urandom_range(40)), 8'(12 + $urandom_range(200))}, strb);
      6: cr_write(REG_CAP_THERMAL, {18'd0, 6'($urandom_range(40)), 8'(12 + $urandom_range(200))}, strb);
      7: cr_write(REG_RESOLVE_CTRL, {8'd0, 8'($urandom_range(4)), 16'($urandom_range(120))}, strb);
      8: cr_write(REG_DUTY_CTRL, $urandom_range(40), strb);
      9: cr_write(REG_DROOP_CTRL, {16'($urandom_range(40)), 2'd0, 6'(6 + $urandom_range(12)), 2'd0,
                                   6'(20 + $urandom_range(14))}, strb);
      10: begin
        cr_write(REG_DROOP_CAP, 12 + $urandom_range(100), strb);
        cr_write(reg_droop_en($urandom_range((NUM_CORES - 1) / 32)), $urandom() | $urandom());
      end
      11: begin
        cr_write(REG_DVFS_HOLD, $urandom_range(5), strb);
        cr_write(REG_DVFS_TIMEOUT, $urandom_range(6), strb);
      end
      12: begin
        cr_write(REG_PL_SUSTAINED, (10 + $urandom_range(9)) * NUM_CORES * cr_weight_scale());
        cr_write(REG_PL_BURST, (13 + $urandom_range(10)) * NUM_CORES * cr_weight_scale());
        cr_write(REG_TEMP_TARGET, 360 + $urandom_range(40));
      end
      13: begin
        bit [31:0] ctrl;
        ctrl = {7'd0, $urandom_range(7) != 0, 5'd0, 3'($urandom_range(7)), 4'd0, 4'(3 + $urandom_range(3)),
                4'd0, 4'($urandom_range(4))};
        if (!cr_estimator_commits) begin
          ctrl[15:0] = cr_shadow[REG_PWR_CTRL][15:0];
          strb = 4'hF;
        end
        cr_write(REG_PWR_CTRL, ctrl, strb);
      end
      14: begin
        case ($urandom_range(3))
          0: cr_write(REG_GAIN_SUSTAINED, {16'($urandom_range(512)), 16'($urandom_range(1000))}, strb);
          1: cr_write(REG_GAIN_BURST, {16'($urandom_range(64)), 16'($urandom_range(400))}, strb);
          2: cr_write(REG_GAIN_TEMP, {16'($urandom_range(512)), 16'($urandom_range(2000))}, strb);
          default:
            if (cr_estimator_commits) cr_write(REG_PWR_WEIGHT, $urandom(), strb);
            else cr_write(REG_LOOP_MARGIN, CR_MARGIN);
        endcase
      end
      default: cr_write(reg_core_alloc($urandom_range(NUM_CORES - 1)), cr_random_alloc(), strb);
    endcase
    cr_note(CR_K_REG_WRITE);
  endtask

  // A shadowed register reads back what was written.
  task automatic cr_readback();
    bit [15:0] addr;
    bit [31:0] data;
    int pick;
    pick = $urandom_range(cr_shadow.num() - 1);
    void'(cr_shadow.first(addr));
    repeat (pick) void'(cr_shadow.next(addr));
    reg_read(addr, data);
    tb_check(data == cr_shadow[addr], $sformatf("register 0x%04h reads 0x%08h, written 0x%08h", addr,
                                                data, cr_shadow[addr]));
    cr_note(CR_K_REG_READ);
  endtask

  // The readback registers after a tick, against the power model's tick.
  // The budget is reported after the averages, so CHIP_BUDGET still holds
  // that of an earlier tick when it is read. It is compared with the last
  // tick reported by the read, and skipped when a tick lies within two
  // cycles of the report.
  task automatic cr_power_read();
    longint unsigned last;
    int values[3];
    longint unsigned at[3];
    kpu_power_tick t, reported, next;
    last = pwr_model.last_tick_cycle;
    while (pwr_model.last_tick_cycle == last) @(posedge clk);
    wait_cycles(CR_READ_DELAY);
    pwr_read_at(REG_PWR_SHORT, values[0], at[0]);
    pwr_read_at(REG_PWR_LONG, values[1], at[1]);
    pwr_read_at(REG_CHIP_BUDGET, values[2], at[2]);
    if (!pwr_model.tick_before(at[0] - CR_READ_DELAY, t)) return;
    if (pwr_model.last_tick_cycle > t.cycle && pwr_model.last_tick_cycle < at[2]) return;
    cr_power_compare("PWR_SHORT", values[0], t.short_avg, t.cycle);
    cr_power_compare("PWR_LONG", values[1], t.long_avg, t.cycle);
    if (pwr_model.tick_before(at[2] - CR_BUDGET_DELAY, reported) &&
        pwr_model.tick_before(at[2] - CR_BUDGET_DELAY + 4, next) && next.cycle == reported.cycle)
      cr_power_compare("CHIP_BUDGET", values[2], reported.budget, reported.cycle);
    cr_note(CR_K_POWER_READ);
  endtask

  function automatic void cr_power_compare(input string what, input int seen, input int expected,
                                           input longint unsigned tick);
    cr_power_compared++;
    tb_checks++;
    if (seen == expected) return;
    cr_power_mismatches++;
    if (cr_power_mismatches <= 10)
      tb_fail($sformatf("%s after the tick at cycle %0d expected %0d, seen %0d", what, tick, expected, seen));
  endfunction

  // SECOND SOCKET
  // Long assertions and pulses around the filter width, at random spacing.
  task automatic cr_socket();
    while (cr_running) begin
      cr_wait(50 + $urandom_range(2500));
      if (!cr_running) break;
      if (cr_calm) continue;
      @(posedge clk);
      u_prochot.other_drive(1'b1);
      if ($urandom_range(2) == 0) begin
        int width;
        width = cr_at_least_one(cr_new[REG_PROCHOT_FILTER][15:0]);
        cr_wait(cr_max(1, width - 1 + $urandom_range(2)));
        cr_note(CR_K_SOCKET_PULSE);
      end else begin
        cr_wait(100 + $urandom_range(3000));
        cr_note(CR_K_SOCKET);
      end
      @(posedge clk);
      u_prochot.other_drive(1'b0);
      cr_log("second socket released");
    end
    u_prochot.other_drive(1'b0);
  endtask

  // VRHOT_N
  task automatic cr_vrhot();
    bit on[NUM_PLANES];
    while (cr_running) begin
      int z;
      cr_wait(100 + $urandom_range(2000));
      z = $urandom_range(NUM_PLANES - 1);
      if (cr_calm) begin
        for (int k = 0; k < NUM_PLANES; k++) on[k] = 1'b0;
        continue;
      end
      on[z] = !on[z];
      @(posedge clk);
      u_vr.set_vrhot(z, on[z]);
      cr_log($sformatf("VRHOT_N plane %0d %s", z, on[z] ? "asserted" : "released"));
      if (on[z]) cr_note(CR_K_VRHOT);
    end
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, 1'b0);
  endtask

  // THERMAL RC DIE
  // Zone powers are stepped so that the temperatures wander across both
  // thresholds, sometimes with a jump. Every segment starts with a jump of
  // one zone to 110 C (code 440), above the highest T1 with the lowest trim
  // and below TRIP with the highest, so that every run crosses both
  // thresholds. The jump is made in the first cycle after the segment's
  // setup, inside its thermal window.
  task automatic cr_thermal();
    int hot_segment;
    hot_segment = -1;
    for (int z = 0; z < NUM_PLANES; z++) begin
      u_sensors.rc_set_params(z, 0.5, 1500.0 + $urandom_range(2000));
      u_sensors.rc_set_temp(z, 85.0 + $urandom_range(15));
    end
    while (cr_running) begin
      int z, pause;
      real target;
      pause = 300 + $urandom_range(2500);
      for (int i = 0; i < pause && cr_running && (cr_live_segment < 0 || cr_live_segment == hot_segment); i++)
        @(posedge clk);
      z = $urandom_range(NUM_PLANES - 1);
      if (cr_live_segment >= 0 && cr_live_segment != hot_segment) begin
        hot_segment = cr_live_segment;
        if (z == cr_trip_zone) z = (z + 1) % NUM_PLANES;
        u_sensors.rc_set_power(z, (110.0 - 40.0) / 0.5);
        u_sensors.rc_set_temp(z, 110.0);
        cr_hot_segment = hot_segment;
        cr_log($sformatf("zone %0d hot spell", z));
        cr_note(CR_K_THERMAL);
        cr_wait(3 * CR_TICK);
        continue;
      end
      if (z == cr_trip_zone || cr_calm) continue;
      target = 86.0 + $urandom_range(22);
      u_sensors.rc_set_power(z, (target - 40.0) / 0.5);
      cr_log($sformatf("zone %0d heads for %0.1f C", z, target));
      if ($urandom_range(3) == 0) u_sensors.rc_set_temp(z, target);
      cr_note(CR_K_THERMAL);
    end
  endtask

  // One zone above TRIP in the middle of the chosen segment of a trip run.
  task automatic cr_trip();
    int z;
    while (cr_running && !(cr_segment == cr_trip_segment && cr_segment_half())) @(posedge clk);
    if (!cr_running) return;
    z = $urandom_range(NUM_PLANES - 1);
    cr_trip_zone = z;
    u_sensors.rc_set_temp(z, 125.0);
    cr_note(CR_K_TRIP);
    cr_wait(2 * CR_TICK);
    u_sensors.rc_set_temp(z, 95.0);
    cr_trip_zone = -1;
    cr_trip_done = 1'b1;
  endtask

  function automatic bit cr_segment_half();
    return cycle > cr_segment_start + cr_cycles / cr_segments / 3;
  endfunction

  // DROOP
  // Margins below LIGHT or HEAVY on random cores; some wait for a core's
  // ratio to move or its plane's request to rise, so they land in a step.
  longint unsigned cr_droop_release[NUM_CORES];

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (cr_droop_release[c] != 0 && cycle >= cr_droop_release[c]) begin
        cr_droop_release[c] = 0;
        u_droop.set_margin(c, 63);
      end
    end
  end

  task automatic cr_droop();
    while (cr_running) begin
      int core, code, hold;
      bit in_step;
      cr_wait(20 + $urandom_range(600));
      if (!cr_running) break;
      core = $urandom_range(NUM_CORES - 1);
      in_step = 1'b0;
      if ($urandom_range(2) == 0) begin
        logic [7:0] ratio_then;
        int waited;
        int z;
        z = core / CR_CPP;
        ratio_then = m_clk_ratio[core*8+:8];
        waited = 0;
        while (cr_running && m_clk_ratio[core*8+:8] === ratio_then && m_vr_req[z] !== 1'b1 && waited < 3000) begin
          @(posedge clk);
          waited++;
        end
        repeat ($urandom_range(3)) @(posedge clk);
        in_step = waited < 3000;
      end
      if ($urandom_range(1)) begin
        code = (cr_heavy_now > 0) ? $urandom_range(cr_heavy_now - 1) : 0;
        cr_note(CR_K_DROOP_HEAVY);
      end else begin
        code = cr_heavy_now + $urandom_range(cr_max(0, cr_light_now - cr_heavy_now - 1));
        cr_note(CR_K_DROOP_LIGHT);
      end
      if (in_step) cr_note(CR_K_DROOP_STEP);
      hold = 1 + $urandom_range(200);
      u_droop.set_margin(core, code);
      cr_log($sformatf("droop core %0d margin %0d for %0d cycles", core, code, hold));
      cr_droop_release[core] = cycle + hold;
    end
  endtask

  // WORKLOAD
  task automatic cr_workload();
    pwr_scaled = 1'b1;
    u_workload.set_scaling(1'b1);
    while (cr_running) begin
      cr_wait(500 + $urandom_range(5000));
      case ($urandom_range(3))
        0: for (int k = 0; k < 4; k++) u_workload.set_demand_all(k, 0);
        1: for (int k = 0; k < 4; k++) u_workload.set_demand_all(k, 10 + $urandom_range(5));
        default:
          for (int c = 0; c < NUM_CORES; c++)
            for (int k = 0; k < 4; k++) u_workload.set_demand(c, k, $urandom_range(15));
      endcase
      cr_note(CR_K_WORKLOAD);
    end
    u_workload.set_scaling(1'b0);
    pwr_scaled = 1'b0;
  endtask

  // REGULATOR AND CLOCK GENERATOR
  // Slow slews make acknowledges late, some past DVFS_TIMEOUT. A lost
  // acknowledge never rises until a timeout, and a stuck one never falls.
  // The lost acknowledge of a segment is looked for as soon as its setup is
  // done, so that it lands in the thermal window and not in a calm ramp.
  task automatic cr_regulator();
    int segment_seen;
    bit lost_due;
    segment_seen = -1;
    lost_due = 1'b0;
    while (cr_running) begin
      int z;
      int pick;
      int pause;
      pause = 300 + $urandom_range(3000);
      for (int i = 0; i < pause && cr_running && (cr_live_segment < 0 || cr_live_segment == segment_seen); i++)
        @(posedge clk);
      if (!cr_running) break;
      z = $urandom_range(NUM_PLANES - 1);
      pick = $urandom_range(5);
      // every segment loses at least one acknowledge
      if (cr_live_segment >= 0 && cr_live_segment != segment_seen) begin
        segment_seen = cr_live_segment;
        lost_due = 1'b1;
      end
      if (lost_due) pick = 1;
      while (cr_calm && cr_running) @(posedge clk);
      cr_regulator_busy = pick <= 2;
      case (pick)
        0: begin
          u_vr.set_slew(10 + $urandom_range(30));
          cr_note(CR_K_ACK_LATE);
          cr_wait(1000 + $urandom_range(3000));
          u_vr.set_slew(1 + $urandom_range(2));
        end
        1: begin
          // the acknowledge of a request that is up, and not yet
          // acknowledged, is lost
          int timeouts_then;
          int waited;
          bit found;
          waited = 0;
          found = 1'b0;
          while (cr_running && !found && waited < 8000) begin
            @(posedge clk);
            waited++;
            for (int k = 0; k < NUM_PLANES; k++)
              if (m_vr_req[k] === 1'b1 && m_vr_ack[k] === 1'b0 && cr_ack_owner[k] == CR_OWNER_NONE) begin
                z = k;
                found = 1'b1;
              end
          end
          if (cr_ack_owner[z] != CR_OWNER_NONE) begin
            cr_regulator_busy = 1'b0;
            continue;
          end
          cr_ack_owner[z] = CR_OWNER_REGULATOR;
          lost_due = 1'b0;
          timeouts_then = sb.model.timeouts[z];
          u_vr.set_ack_stuck(z, 2);
          cr_log($sformatf("plane %0d acknowledge lost", z));
          cr_note(CR_K_ACK_LOST);
          waited = 0;
          while (cr_running && sb.model.timeouts[z] == timeouts_then && waited < 8000) begin
            @(posedge clk);
            waited++;
          end
          u_vr.set_ack_stuck(z, 0);
          cr_ack_owner[z] = CR_OWNER_NONE;
          cr_log($sformatf("plane %0d acknowledge normal", z));
        end
        2: begin
          // The acknowledge sticks only once it is high after a handshake. A
          // spurious rise just before a request is indistinguishable from a
          // real acknowledge behind the synchronizer.
          int waited;
          waited = 0;
          while (cr_running && !(m_vr_ack[z] === 1'b1 && cr_ack_owner[z] == CR_OWNER_NONE) && waited < 8000) begin
            @(posedge clk);
            waited++;
          end
          if (m_vr_ack[z] !== 1'b1 || cr_ack_owner[z] != CR_OWNER_NONE) begin
            cr_regulator_busy = 1'b0;
            continue;
          end
          cr_ack_owner[z] = CR_OWNER_REGULATOR;
          u_vr.set_ack_stuck(z, 1);
          cr_log($sformatf("plane %0d acknowledge stuck high", z));
          cr_note(CR_K_ACK_STUCK);
          cr_wait(200 + $urandom_range(2000));
          u_vr.set_ack_stuck(z, 0);
          cr_ack_owner[z] = CR_OWNER_NONE;
          cr_log($sformatf("plane %0d acknowledge normal", z));
        end
        3: u_vr.set_ack_drop(1 + $urandom_range(20));
        default: u_clkgen.set_settle(2 + $urandom_range(8));
      endcase
      cr_regulator_busy = 1'b0;
    end
    for (int z = 0; z < NUM_PLANES; z++) begin
      u_vr.set_ack_stuck(z, 0);
      cr_ack_owner[z] = CR_OWNER_NONE;
    end
    u_vr.set_slew(2);
    u_vr.set_ack_drop(2);
  endtask

  // POWER BRAKE
  // The brake draws from a generator of its own, so that adding it leaves
  // the draws of the other processes in the same order.
  function automatic int cr_brake_random(input int hi);
    cr_brake_state ^= cr_brake_state << 13;
    cr_brake_state ^= cr_brake_state >> 17;
    cr_brake_state ^= cr_brake_state << 5;
    return int'(cr_brake_state % (hi + 1));
  endfunction

  // The random write rides on the setup's commit, before the segment can
  // have a calm brake, so that every segment commits one.
  task automatic cr_brake_setup();
    cr_write(REG_BRAKE_FILTER, {16'(1 + cr_brake_random(29)), 16'(1 + cr_brake_random(29))});
    cr_brake_fast();
    cr_brake_write();
    cr_note(CR_K_BRAKE_COMMIT);
  endtask

  // EN set, caps of 24 or more and at PERIOD 1 a STEP of 96 or more and a
  // DUTY_STEP of 12 or more, so that a calm ramp ends in three steps.
  task automatic cr_brake_fast();
    cr_write(REG_BRAKE_CTRL, 32'h1);
    cr_write(REG_BRAKE_CAP, {18'd0, 6'(8 + cr_brake_random(23)), 8'(24 + cr_brake_random(95))});
    cr_write(REG_BRAKE_RAMP, {2'd0, 6'(12 + cr_brake_random(7)), 8'(96 + cr_brake_random(63)), 6'd0, 10'd1});
  endtask

  // Made by the software for a calm brake. PROCHOT_FORCE is cleared too,
  // because in the input modes the chip's own drive holds the PROCHOT caps.
  task automatic cr_calm_commit();
    bit [31:0] pin;
    cr_brake_fast();
    pin = cr_shadow[REG_PIN_CTRL];
    pin[CR_PIN_FORCE] = 1'b0;
    cr_write(REG_PIN_CTRL, pin);
    cr_commit();
    cr_note(CR_K_CALM_COMMIT);
    cr_calm_due = 1'b0;
  endtask

  // Software steps that would close the gate wait for the calm to end, and
  // make the calm commit meanwhile.
  task automatic cr_calm_wait();
    while (cr_calm && cr_running) begin
      if (cr_calm_due) cr_calm_commit();
      else @(posedge clk);
    end
  endtask

  task automatic cr_brake_write();
    bit [3:0] strb;
    strb = (cr_brake_random(4) == 0) ? 4'(cr_brake_random(15)) : 4'hF;
    case (cr_brake_random(3))
      0: cr_write(REG_BRAKE_CTRL, (cr_brake_random(3) == 0) ? 32'h0 : 32'h1, strb);
      1: cr_write(REG_BRAKE_FILTER, {16'(1 + cr_brake_random(39)), 16'(1 + cr_brake_random(39))}, strb);
      2: cr_write(REG_BRAKE_CAP, {18'd0, 6'(cr_brake_random(39)), 8'(8 + cr_brake_random(239))}, strb);
      default:
        cr_write(REG_BRAKE_RAMP, {2'd0, 6'(cr_brake_random(12)), 8'(cr_brake_random(160)), 6'd0,
                                  10'(cr_brake_random(3))}, strb);
    endcase
  endtask

  function automatic int cr_brake_assert_width();
    return cr_at_least_one(cr_new[REG_BRAKE_FILTER][15:0]);
  endfunction

  function automatic int cr_brake_deassert_width();
    return cr_at_least_one(cr_new[REG_BRAKE_FILTER][31:16]);
  endfunction

  // SEGMENT SCHEDULE
  // Every segment starts with a thermal window and ends with a brake window.
  // The brake stays idle from the reset through the thermal window, which
  // holds the start of the segment's hot spell, the trip of a trip segment
  // and the first rise of the thermal, PROCHOT and VRHOT causes in the
  // segment, or half of the segment if a cause is late. The calm brake,
  // which holds those sources off, is made only in the brake window. The
  // brake window lasts until the software asks for the reset.
  localparam int CR_BRAKE_QUIET = 64;  // line high before a reset, above every deassert width

  task automatic cr_brake();
    int segment;
    cr_brake_state = $urandom | 32'h1;
    segment = -1;
    while (cr_running) begin
      cr_thermal_window(segment);
      if (!cr_running) break;
      cr_brake_segment();
    end
    u_pwrbrk.hold_high();
  endtask

  // Called by the software before a reset in mid-traffic
  task automatic cr_brake_stop();
    cr_reset_due = 1'b1;
    while (cr_brake_active) @(posedge clk);
    cr_reset_due = 1'b0;
  endtask

  task automatic cr_brake_wait(input int n);
    for (int i = 0; i < n && cr_running && !cr_reset_due; i++) @(posedge clk);
  endtask

  function automatic bit cr_caused_since(input longint unsigned rises[CR_CAUSES]);
    return cr_cause_rises[CR_CAUSE_THERMAL] > rises[CR_CAUSE_THERMAL] &&
           (cr_cause_rises[CR_CAUSE_PROCHOT] > rises[CR_CAUSE_PROCHOT] || !cr_l_in_en) &&
           cr_cause_rises[CR_CAUSE_VRHOT] > rises[CR_CAUSE_VRHOT];
  endfunction

  task automatic cr_thermal_window(inout int segment);
    longint unsigned rises[CR_CAUSES];
    longint unsigned opened, latest;
    bit trip_due;
    while (cr_running && (cr_live_segment < 0 || cr_live_segment == segment)) @(posedge clk);
    if (!cr_running) return;
    segment = cr_live_segment;
    rises = cr_cause_rises;
    opened = cycle;
    latest = cr_segment_start;
    if (cr_segment_end > cr_segment_start) latest += (cr_segment_end - cr_segment_start) / 2;
    trip_due = cr_trip_wanted && segment == cr_trip_segment;
    while (cr_running && cr_live_segment == segment &&
           !(cr_hot_segment == segment && !(trip_due && !cr_trip_done) &&
             (cycle >= latest || cr_caused_since(rises))))
      @(posedge clk);
    cr_thermal_window_cycles += cycle - opened;
    cr_log($sformatf("thermal window of segment %0d closed after %0d cycles", segment, cycle - opened));
  endtask

  // The window opens with a short brake and, soon after its release, a
  // calm brake inside its ramp, whose own ramp should end. A pulse near the
  // assert width follows, and random brakes fill the rest.
  task automatic cr_brake_segment();
    longint unsigned opened;
    opened = cycle;
    cr_brake_active = 1'b1;

    u_pwrbrk.hold_low();
    cr_brake_wait(cr_brake_assert_width() + 50 + cr_brake_random(100));
    u_pwrbrk.hold_high();
    cr_note(CR_K_BRAKE);
    cr_brake_wait(cr_brake_deassert_width() + 20 + cr_brake_random(80));
    if (cr_running && !cr_reset_due) cr_brake_calm();
    if (cr_running && !cr_reset_due) cr_brake_pulse();

    while (cr_running && !cr_reset_due) begin
      cr_brake_wait(50 + cr_brake_random(400));
      if (!cr_running || cr_reset_due) break;
      case (cr_brake_random(5))
        0, 1: cr_brake_pulse();
        2: cr_brake_gap();
        3: cr_brake_again();
        default: cr_brake_long();
      endcase
    end

    u_pwrbrk.hold_high();
    cr_wait(CR_BRAKE_QUIET);
    cr_window_cycles += cycle - opened;
    cr_brake_active = 1'b0;
  endtask

  // A low pulse one cycle shorter or longer than the assert width
  task automatic cr_brake_pulse();
    u_pwrbrk.pulse(1'b0, cr_max(1, cr_brake_assert_width() - 1 + 2 * cr_brake_random(1)));
    cr_note(CR_K_BRAKE_PULSE);
  endtask

  task automatic cr_brake_long();
    u_pwrbrk.hold_low();
    cr_brake_wait(cr_brake_assert_width() + 100 + cr_brake_random(3000));
    u_pwrbrk.hold_high();
    cr_note(CR_K_BRAKE);
  endtask

  // A high gap one cycle either side of the deassert width inside a brake
  task automatic cr_brake_gap();
    u_pwrbrk.hold_low();
    cr_brake_wait(cr_brake_assert_width() + 100 + cr_brake_random(800));
    u_pwrbrk.pulse(1'b1, cr_max(1, cr_brake_deassert_width() - 1 + 2 * cr_brake_random(1)));
    cr_brake_wait(100 + cr_brake_random(800));
    u_pwrbrk.hold_high();
    cr_note(CR_K_BRAKE_GAP);
    cr_note(CR_K_BRAKE);
  endtask

  // A brake, and another one soon after its filtered release
  task automatic cr_brake_again();
    u_pwrbrk.hold_low();
    cr_brake_wait(cr_brake_assert_width() + 100 + cr_brake_random(300));
    u_pwrbrk.hold_high();
    cr_brake_wait(cr_brake_deassert_width() + 20 + cr_brake_random(180));
    if (!cr_running || cr_reset_due) return;
    u_pwrbrk.hold_low();
    cr_brake_wait(cr_brake_assert_width() + 100 + cr_brake_random(600));
    u_pwrbrk.hold_high();
    cr_note(CR_K_BRAKE_AGAIN);
    cr_log("brake again after its release");
  endtask

  // The other events below P or Q close the ramp gate, and in this test one
  // of them is nearly always active. A calm brake stops them for its ramp.
  // The zones are cooled below every T0, PROCHOT_N and VRHOT_N are released,
  // and no new acknowledge window, table hold or PROCHOT_FORCE starts. The
  // software's calm commit restores the fast ramp and clears PROCHOT_FORCE.
  // The line is released once the windows that run have ended and a sensor
  // period has passed since the cooling, or after eight ticks low. The calm
  // ends with the ramp, ten ticks after the release or at the reset, so
  // that the software steps waiting for it are not held for long.
  task automatic cr_brake_calm();
    int unsigned ends_then;
    int waited;
    longint unsigned cooled;
    cr_calm = 1'b1;
    cr_calm_due = 1'b1;
    u_pwrbrk.hold_low();
    u_prochot.other_drive(1'b0);
    for (int z = 0; z < NUM_PLANES; z++) begin
      u_vr.set_vrhot(z, 1'b0);
      if (z == cr_trip_zone) continue;
      u_sensors.rc_set_power(z, (85.0 - 40.0) / 0.5);
      u_sensors.rc_set_temp(z, 85.0);
    end
    cooled = cycle;
    while (cr_running && !cr_reset_due && cycle < cooled + 8 * CR_TICK &&
           (cr_calm_due || cr_regulator_busy || cr_table_busy ||
            cycle < cooled + CR_TICK + cr_brake_assert_width() + 100))
      @(posedge clk);
    cr_brake_wait(cr_brake_random(300));
    ends_then = sb.model.ramp_ends;
    u_pwrbrk.hold_high();
    cr_note(CR_K_BRAKE);
    cr_note(CR_K_BRAKE_CALM);
    cr_log($sformatf("calm release after %0d cycles low", cycle - cooled));
    waited = 0;
    while (cr_running && !cr_reset_due && sb.model.ramp_ends == ends_then && waited < 10 * CR_TICK &&
           (waited < 8 || sb.model.brake_busy)) begin
      @(posedge clk);
      waited++;
    end
    if (sb.model.ramp_ends != ends_then) cr_calm_ended++;
    cr_log($sformatf("calm ramp %0s after %0d cycles, P %0d Q %0d", (sb.model.ramp_ends == ends_then) ?
                     "still running" : "ended", waited, sb.model.present_ratio, sb.model.present_duty));
    cr_calm = 1'b0;
    cr_calm_due = 1'b0;
  endtask

  // BOUND MONITOR
  // Every source that can be proved active from the ports and the committed
  // configuration bounds the core's ratio once its latency bound has passed,
  // and the ratio must be at or below the lowest such bound. The scoreboard
  // checks the exact value; this check holds the specification's bounds
  // without the reference model.
  function automatic void cr_bound_take(input int cap, input int source, inout int bound,
                                        inout int lowest, inout int count);
    if (cap >= 255) return;
    count++;
    cr_bound_active[source]++;
    if (cap < bound) begin
      bound = cap;
      lowest = source;
    end
  endfunction

  function automatic void cr_monitor_clear();
    cr_since_reset = 0;
    cr_line_run = 0;
    cr_brake_run = 0;
    cr_trip_low_run = 0;
    for (int z = 0; z < NUM_PLANES; z++) cr_vr_run[z] = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      cr_margin_run[c] = 0;
      cr_power_run[c] = 0;
      cr_power_prev[c] = 'x;
    end
    for (int s = 0; s < NUM_SENSORS; s++) begin
      cr_sampled[s] = 1'b0;
      cr_code_age[s] = 0;
    end
  endfunction

  function automatic void cr_monitor_sample();
    bit warm[NUM_PLANES];
    bit hot;

    if (rst_n !== 1'b1) begin
      cr_monitor_clear();
      for (int s = 0; s < NUM_SENSORS; s++) cr_toggle_prev[s] = sensor_toggle[s];
      return;
    end
    cr_since_reset++;
    if (cr_window && cycle >= cr_window_end) begin
      cr_window = 1'b0;
      cr_old = cr_new;
      cr_point0_old = cr_point0_new;
      cr_decode_loose();
    end

    // source histories
    cr_line_run = (prochot_n_i === 1'b0) ? cr_line_run + 1 : 0;
    cr_brake_run = (pwrbrk_n_i === 1'b0) ? cr_brake_run + 1 : 0;
    for (int z = 0; z < NUM_PLANES; z++) cr_vr_run[z] = (vrhot_n_i[z] === 1'b0) ? cr_vr_run[z] + 1 : 0;
    cr_trip_low_run = (thermtrip_n === 1'b0) ? cr_trip_low_run + 1 : 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      logic [7:0] p;
      cr_margin_run[c] = (int'(droop_margin[c*6+:6]) < cr_l_heavy) ? cr_margin_run[c] + 1 : 0;
      p = cr_power_ratio[c*8+:8];
      cr_power_run[c] = (p === cr_power_prev[c]) ? cr_power_run[c] + 1 : 0;
      cr_power_prev[c] = p;
    end

    // sensor samples; the toggle levels of the first cycles after reset are not samples
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (cr_since_reset > 3 && sensor_toggle[s] !== cr_toggle_prev[s]) begin
        cr_sampled[s] = 1'b1;
        cr_code[s] = int'(sensor_code[s*10+:10]);
        cr_code_age[s] = 0;
      end else begin
        cr_code_age[s]++;
      end
      cr_toggle_prev[s] = sensor_toggle[s];
    end
    hot = 1'b0;
    for (int z = 0; z < NUM_PLANES; z++) begin
      warm[z] = 1'b0;
      for (int s = z * CR_SPZ; s < (z + 1) * CR_SPZ; s++) begin
        int value;
        if (!cr_sampled[s] || cr_code_age[s] < CR_BOUND_SENSOR) continue;
        value = cr_min(1023, cr_max(0, cr_code[s] + cr_l_trim[s]));
        if (value >= cr_l_t0) warm[z] = 1'b1;
        if (value >= cr_l_t1) hot = 1'b1;
      end
    end
    if (cr_since_reset < 6) return;

    for (int c = 0; c < NUM_CORES; c++) begin
      int z, bound, lowest, count, ratio;
      z = c / CR_CPP;
      bound = 255;
      lowest = -1;
      count = 0;
      cr_bound_take(cr_l_sw[c], CR_SRC_SW, bound, lowest, count);
      if (cr_l_droop_en[c] && cr_margin_run[c] > CR_BOUND_DROOP)
        cr_bound_take(cr_l_droop_ratio, CR_SRC_DROOP, bound, lowest, count);
      if (cr_l_in_en && cr_line_run > cr_l_prochot_w + CR_BOUND_PIN)
        cr_bound_take(cr_l_cap_prochot, CR_SRC_PROCHOT, bound, lowest, count);
      if (cr_l_vrhot_en[z] && cr_vr_run[z] > cr_l_vrhot_w + CR_BOUND_PIN)
        cr_bound_take(cr_l_cap_vrhot, CR_SRC_VRHOT, bound, lowest, count);
      if (warm[z] || hot) cr_bound_take(cr_l_cap_thermal, CR_SRC_THERMAL, bound, lowest, count);
      if (cr_trip_low_run > CR_BOUND_TRIP) cr_bound_take(cr_l_point0, CR_SRC_TRIP, bound, lowest, count);
      if (cr_l_brake_en && cr_brake_run > cr_l_brake_w + CR_BOUND_PIN)
        cr_bound_take(cr_l_cap_brake, CR_SRC_BRAKE, bound, lowest, count);
      if (cr_power_run[c] > CR_BOUND_POWER && !$isunknown(cr_power_prev[c]))
        cr_bound_take(int'(cr_power_prev[c]), CR_SRC_POWER, bound, lowest, count);
      if (count == 0) continue;
      if (count > 1) cr_bound_overlap++;
      cr_bound_lowest[lowest]++;
      cr_bound_checks++;
      tb_checks++;
      ratio = int'(m_clk_ratio[c*8+:8]);
      if (ratio == bound) cr_bound_tight++;
      if ($isunknown(m_clk_ratio[c*8+:8]) || ratio > bound) begin
        cr_bound_reports++;
        if (cr_bound_reports <= 10)
          tb_fail($sformatf("cycle %0d: core %0d ratio %0d above %0d, the cap of the %s source in force",
                            cycle, c, m_clk_ratio[c*8+:8], bound, cr_source_name[lowest]));
      end
    end
  endfunction

  // OBSERVED COUNTS
  function automatic void cr_observe();
    int any_cause;
    if (rst_n !== 1'b1) cr_reset_ticks = 0;
    if (!sb.model.synced) return;
    any_cause = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      int cause;
      int rises;
      cause = sb.model.cause_out[c];
      any_cause |= cause;
      rises = cause & ~cr_cause_prev[c];
      if (rises != 0)
        for (int k = 0; k < CR_CAUSES; k++) if (rises[k]) cr_cause_rises[k]++;
      cr_cause_prev[c] = cause;
      if (sb.model.heavy_state[c] && !cr_heavy_prev[c]) cr_heavy_rises++;
      cr_heavy_prev[c] = sb.model.heavy_state[c];
    end
    for (int k = 0; k < CR_CAUSES; k++) if (any_cause[k]) cr_cause_cycles[k]++;
    if (sb.model.brake_ramp && !cr_ramp_prev) cr_brake_ramps++;
    if ((sb.model.brake_happened & 1) != 0 && cr_ramp_prev) cr_brake_in_ramp++;
    cr_ramp_prev = sb.model.brake_ramp;
    for (int z = 0; z < NUM_PLANES; z++) begin
      if (sb.model.zone_warm[z] && !cr_warm_prev[z]) cr_warm_rises++;
      cr_warm_prev[z] = sb.model.zone_warm[z];
    end
    if (sb.model.hot && !cr_hot_prev) cr_hot_rises++;
    cr_hot_prev = sb.model.hot;
    if (sb.model.trip && !cr_trip_prev) cr_trips_seen++;
    cr_trip_prev = sb.model.trip;
    if (sb.model.p_filt && !cr_ext_prev) cr_ext_rises++;
    cr_ext_prev = sb.model.p_filt;
    if (prochot_n_oe === 1'b1 && !cr_oe_prev) cr_drive_rises++;
    cr_oe_prev = prochot_n_oe === 1'b1;
    if (u_prochot.other_driving() && !cr_socket_prev && cr_l_out_en && prochot_n_oe !== 1'b1)
      cr_socket_while_drive_enabled++;
    cr_socket_prev = u_prochot.other_driving();
    if (m_vr_req != '0) cr_req_cycles++;
    if (pwr_model.last_tick_cycle != cr_last_tick && pwr_model.ticks.size() > 0) begin
      cr_last_tick = pwr_model.last_tick_cycle;
      cr_ticks++;
      cr_reset_ticks++;
      if (pwr_model.ticks[$].interval) cr_intervals++;
      if (pwr_model.ticks[$].floor_hit) cr_floor_ticks++;
      if (pwr_model.ticks[$].budget != cr_last_budget) cr_budget_moves++;
      cr_last_budget = pwr_model.ticks[$].budget;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (cr_power_ratio[c*8+:8] !== cr_power_prev[c] && !$isunknown(cr_power_prev[c])) begin
        cr_cap_switches++;
        break;
      end
    end
    if (pwr_model.commits != cr_pwr_commits) begin
      cr_pwr_commits = pwr_model.commits;
      if (cr_table_pending) begin
        cr_table_pending = 1'b0;
        if (m_vr_req != '0) cr_note(CR_K_TABLE_IN_FLIGHT);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (cr_monitor_on) begin
      cr_observe();
      cr_monitor_sample();
    end
  end

  // SUMMARY
  // What the run exercised, and the least it must have exercised to pass.
  function automatic void cr_require(input bit cond, input string what);
    tb_check(cond, $sformatf("chip_random exercised too little: %s", what));
  endfunction

  // Minimum counts are set for 80,000 cycles and scale with the run.
  function automatic void cr_require_count(input longint unsigned seen, input int at_80k, input string what);
    longint unsigned least;
    least = longint'(at_80k) * cr_cycles / 80_000;
    if (least < 1) least = 1;
    cr_require(seen >= least, $sformatf("%0d %s, fewer than %0d", seen, what, least));
  endfunction

  function automatic void cr_summary();
    int raised, lowered, timeouts;
    raised = 0;
    lowered = 0;
    timeouts = 0;
    for (int z = 0; z < NUM_PLANES; z++) begin
      raised += sb.model.raised[z];
      lowered += sb.model.lowered[z];
      timeouts += sb.model.timeouts[z];
    end
    $display("SUMMARY chip_random: %0d cycles, %0d segments, trip run %0b", cr_cycles, cr_segments, cr_trip_wanted);
    for (int k = 0; k < CR_KINDS; k++) $display("SUMMARY stimulus %-42s %0d", cr_kind_name[k], cr_count[k]);
    $display("SUMMARY PROCHOT_N modes committed: off %0d, input %0d, output %0d, bidirectional %0d",
             cr_mode_used[0], cr_mode_used[1], cr_mode_used[2], cr_mode_used[3]);
    for (int k = 0; k < CR_CAUSES; k++)
      $display("SUMMARY cause %-10s %0d rises, %0d cycles", cr_cause_name[k], cr_cause_rises[k],
               cr_cause_cycles[k]);
    for (int s = 0; s < CR_SOURCES; s++)
      $display("SUMMARY bound %-10s in force %0d core-cycles, lowest %0d", cr_source_name[s],
               cr_bound_active[s], cr_bound_lowest[s]);
    $display("SUMMARY bound checks %0d, with two sources or more %0d, at the bound %0d, violations %0d",
             cr_bound_checks, cr_bound_overlap, cr_bound_tight, cr_bound_reports);
    $display("SUMMARY seen: %0d zone warm, %0d chip hot, %0d trips, %0d external PROCHOT, %0d drives, %0d heavy droops",
             cr_warm_rises, cr_hot_rises, cr_trips_seen, cr_ext_rises, cr_drive_rises, cr_heavy_rises);
    $display("SUMMARY seen: %0d second-socket assertions with the drive enabled and not driving",
             cr_socket_while_drive_enabled);
    $display("SUMMARY DVFS: %0d raises, %0d lowerings, %0d timeouts, %0d cycles with a request up",
             raised, lowered, timeouts, cr_req_cycles);
    $display("SUMMARY brake: %0d assertions, %0d ramps, %0d ramps ended, %0d steps, %0d ramp ticks with the gate closed, %0d assertions during a ramp",
             sb.model.brake_asserts - cr_brake_base[0], cr_brake_ramps, sb.model.ramp_ends - cr_brake_base[1],
             sb.model.ramp_steps - cr_brake_base[2], sb.model.gate_closed_ticks - cr_brake_base[3],
             cr_brake_in_ramp);
    $display("SUMMARY brake: %0d calm ramps ended, %0d cycles of thermal windows, %0d cycles of brake windows",
             cr_calm_ended, cr_thermal_window_cycles, cr_window_cycles);
    $display("SUMMARY power: %0d ticks, %0d intervals, %0d budget moves, %0d floor ticks, %0d cap switches, %0d readbacks compared",
             cr_ticks, cr_intervals, cr_budget_moves, cr_floor_ticks, cr_cap_switches, cr_power_compared);

    cr_require_count(cr_count[CR_K_COMMIT], 15, "commits");
    cr_require_count(cr_count[CR_K_TABLE_IN_FLIGHT], 1, "table commits during a transition");
    cr_require_count(cr_count[CR_K_TABLE_REFUSED], 1, "non-monotone table commits");
    cr_require_count(cr_count[CR_K_SW_CAP], 5, "software cap commits");
    cr_require_count(cr_count[CR_K_REG_WRITE], 10, "random register writes");
    cr_require_count(cr_count[CR_K_POWER_READ], 3, "power readbacks");
    cr_require_count(cr_count[CR_K_SOCKET] + cr_count[CR_K_SOCKET_PULSE], 5, "second-socket assertions");
    cr_require_count(cr_count[CR_K_VRHOT], 5, "VRHOT_N assertions");
    cr_require_count(cr_heavy_rises, 10, "heavy droops");
    cr_require_count(cr_count[CR_K_DROOP_STEP], 3, "droops during a frequency step");
    cr_require_count(cr_count[CR_K_WORKLOAD], 5, "workload steps");
    cr_require_count(cr_ext_rises, 3, "external PROCHOT assertions seen");
    cr_require_count(raised, 10, "raises");
    cr_require_count(lowered, 5, "lowerings");
    cr_require_count(cr_cap_switches, 10, "allocator cap switches");
    cr_require_count(sb.model.brake_asserts - cr_brake_base[0], 3, "brake assertions");
    cr_require_count(sb.model.ramp_ends - cr_brake_base[1], 2, "brake ramps that end");
    cr_require_count(cr_brake_in_ramp, 1, "brake assertions during a ramp");
    cr_require_count(cr_count[CR_K_BRAKE_PULSE], 2, "brake pulses near the assert width");
    cr_require_count(cr_count[CR_K_BRAKE_COMMIT], 2, "brake register commits");
    cr_require(cr_count[CR_K_RESET] >= cr_segments - 1, "a reset in mid-traffic is missing");
    for (int m = 0; m < 4; m++) cr_require(cr_mode_used[m] > 0, $sformatf("PROCHOT_N mode %0d never committed", m));
    cr_require(cr_warm_rises >= 1 && cr_hot_rises >= 1, "no crossing of one of the thresholds");
    cr_require(!cr_trip_wanted || cr_trips_seen >= 1, "no thermal trip in a trip run");
    cr_require(timeouts >= 1, "no regulator timeout");
    cr_require(cr_intervals >= cr_cycles / CR_TICK / 2, $sformatf("fewer than %0d control intervals", cr_cycles / CR_TICK / 2));
    cr_require(cr_bound_overlap > 0, "no core-cycle with two sources in force");
    for (int k = 0; k < CR_CAUSES; k++)
      if (k != 6 || cr_trip_wanted) cr_require(cr_cause_rises[k] > 0, $sformatf("cause %s never seen", cr_cause_name[k]));
  endfunction

  // CHIP_RANDOM
  // chip_random_first_tick commits the power configuration alone at the
  // first tick after each reset, and chip_random_estimator also commits new
  // weights and average shifts at random.
  task automatic chip_random(input string name);
    cr_regs = new(NUM_CORES, NUM_PLANES, NUM_SENSORS);
    cr_cycles = (NUM_CORES > 16) ? 28_000 : 60_000;
    void'($value$plusargs("CHIP_CYCLES=%d", cr_cycles));
    cr_trip_wanted = $test$plusargs("CHIP_TRIP");
    cr_log_on = $test$plusargs("CHIP_LOG");
    cr_segment_mode = $urandom_range(3);
    cr_trip_segment = 1 + $urandom_range(cr_segments - 2);
    cr_reset_config();
    cr_monitor_clear();
    for (int s = 0; s < NUM_SENSORS; s++) cr_toggle_prev[s] = sensor_toggle[s];
    sb_start();
    cr_brake_base = '{sb.model.brake_asserts, sb.model.ramp_ends, sb.model.ramp_steps,
                      sb.model.gate_closed_ticks};
    cr_running = 1'b1;
    cr_monitor_on = 1'b1;
    fork
      cr_software();
      cr_socket();
      cr_vrhot();
      cr_thermal();
      if (cr_trip_wanted) cr_trip();
      cr_droop();
      cr_workload();
      cr_regulator();
      cr_brake();
    join
    u_droop.set_all(63);
    wait_cycles(500);
    cr_monitor_on = 1'b0;
    cr_summary();
    sb_finish(name);
  endtask

  // CHIP_TRIP_TABLE
  // A monotone table with a lower point 0 is committed while the trip holds
  // every core at the old point 0, and the cores must take the new ratio
  // within the commit bound of a lower source cap.
  task automatic chip_trip_table();
    int old_ratio, new_ratio;
    old_ratio = 24 + $urandom_range(40);
    new_ratio = 8 + $urandom_range(old_ratio - 9);
    res_begin(8, old_ratio);
    reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'd255});
    res_commit();
    u_sensors.send(0, 470);
    u_sensors.send(NUM_SENSORS - 1, 470);
    wait_cycles(60);
    tb_check(thermtrip_n === 1'b0, "two sensors above TRIP did not trip");
    tb_check(ratios_are(0, NUM_CORES, old_ratio), $sformatf("cores not at the trip ratio %0d", old_ratio));
    res_vf_table(new_ratio);
    res_commit_measure("table with a lower point 0 during a trip", 0, NUM_CORES, new_ratio, -1,
                       CR_BOUND_TABLE_TRIP, 5);
    sb_finish("chip_trip_table");
  endtask

  // CHIP_FORCE_AFTER_CLEAR
  // PROCHOT_FORCE is written again a few cycles after the read that shows the
  // clearing commit done, and the commit lands a tick later, so the drive it
  // starts has PROCHOT_FORCE as its cause. The chip stays cool throughout.
  task automatic chip_force_after_clear();
    localparam bit [31:0] OUTPUT_ONLY = 32'h2;
    localparam bit [31:0] OUTPUT_FORCE = 32'h6;
    res_begin(200);
    tb_check(prochot_n_oe === 1'b0, "PROCHOT_N driven before any drive was asked for");

    repeat (3) begin
      reg_write(REG_PIN_CTRL, OUTPUT_ONLY);
      res_commit();
      wait_cycles(8);
      tb_check(prochot_n_oe === 1'b0, "PROCHOT_N still driven after PROCHOT_FORCE was cleared");

      // no wait after the commit that clears the force
      reg_write(REG_PIN_CTRL, OUTPUT_ONLY);
      res_commit();
      reg_write(REG_PIN_CTRL, OUTPUT_FORCE);
      res_commit();
      wait_cycles(8);
      tb_check(prochot_n_oe === 1'b1, "PROCHOT_FORCE in output-only mode did not drive");
    end

    reg_write(REG_PIN_CTRL, OUTPUT_ONLY);
    res_commit();
    wait_cycles(8);
    tb_check(prochot_n_oe === 1'b0, "PROCHOT_N still driven after PROCHOT_FORCE was cleared");
    sb_finish("chip_force_after_clear");
  endtask

  // DISPATCH
  task automatic dispatch_chip(input string name, output bit found);
    found = 1'b1;
    case (name)
      "chip_random": chip_random(name);
      "chip_trip_table": chip_trip_table();
      "chip_force_after_clear": chip_force_after_clear();
      "chip_random_first_tick": begin
        cr_first_tick_loops = 1'b1;
        chip_random(name);
      end
      "chip_random_estimator": begin
        cr_estimator_commits = 1'b1;
        chip_random(name);
      end
      // The brake's load tests have no group of their own.
      default: dispatch_brake_load(name, found);
    endcase
  endtask
