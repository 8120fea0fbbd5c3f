// Register map and register model, typed from the interface specification.

// FIXED OFFSETS
localparam bit [15:0] REG_ID             = 16'h0000;
localparam bit [15:0] REG_BUILD          = 16'h0004;
localparam bit [15:0] REG_COMMIT         = 16'h0008;
localparam bit [15:0] REG_LOCK           = 16'h000C;
localparam bit [15:0] REG_STATUS         = 16'h0010;
localparam bit [15:0] REG_IRQ_EN         = 16'h0014;
localparam bit [15:0] REG_TIMEBASE       = 16'h0018;
localparam bit [15:0] REG_USEC_LO        = 16'h0020;
localparam bit [15:0] REG_USEC_HI        = 16'h0024;
localparam bit [15:0] REG_HW_STATE       = 16'h0028;
localparam bit [15:0] REG_PIN_CTRL       = 16'h0100;
localparam bit [15:0] REG_PROCHOT_FILTER = 16'h0104;
localparam bit [15:0] REG_VRHOT_FILTER   = 16'h0108;
localparam bit [15:0] REG_PROCHOT_SETTLE = 16'h010C;
localparam bit [15:0] REG_BRAKE_CTRL     = 16'h0110;
localparam bit [15:0] REG_BRAKE_FILTER   = 16'h0114;
localparam bit [15:0] REG_BRAKE_CAP      = 16'h0118;
localparam bit [15:0] REG_BRAKE_RAMP     = 16'h011C;
localparam bit [15:0] REG_THERM_CTRL     = 16'h0200;
localparam bit [15:0] REG_THERM_T0       = 16'h0204;
localparam bit [15:0] REG_THERM_T1       = 16'h0208;
localparam bit [15:0] REG_THERM_TRIP     = 16'h020C;
localparam bit [15:0] REG_SENSOR_RANGE   = 16'h0210;
localparam bit [15:0] REG_SENSOR_STALE   = 16'h0214;
localparam bit [15:0] REG_STALE_STS0     = 16'h0220;
localparam bit [15:0] REG_STALE_STS1     = 16'h0224;
localparam bit [15:0] REG_LOW_STS0       = 16'h0228;
localparam bit [15:0] REG_LOW_STS1       = 16'h022C;
localparam bit [15:0] REG_HIGH_STS0      = 16'h0230;
localparam bit [15:0] REG_HIGH_STS1      = 16'h0234;
localparam bit [15:0] REG_CHIP_MAX       = 16'h0520;
localparam bit [15:0] REG_DROOP_CTRL     = 16'h0600;
localparam bit [15:0] REG_DROOP_CAP      = 16'h0604;
localparam bit [15:0] REG_CAP_PROCHOT    = 16'h0700;
localparam bit [15:0] REG_CAP_VRHOT      = 16'h0704;
localparam bit [15:0] REG_CAP_THERMAL    = 16'h0708;
localparam bit [15:0] REG_RESOLVE_CTRL   = 16'h070C;
localparam bit [15:0] REG_DUTY_CTRL      = 16'h0710;
localparam bit [15:0] REG_CAP_CURRENT    = 16'h0714;
localparam bit [15:0] REG_DVFS_HOLD      = 16'h0840;
localparam bit [15:0] REG_DVFS_TIMEOUT   = 16'h0844;
localparam bit [15:0] REG_PWR_WEIGHT     = 16'h0900;
localparam bit [15:0] REG_PWR_CTRL       = 16'h0904;
localparam bit [15:0] REG_LEAK_GRID      = 16'h0908;
localparam bit [15:0] REG_PL_SUSTAINED   = 16'h0910;
localparam bit [15:0] REG_PL_BURST       = 16'h0914;
localparam bit [15:0] REG_TEMP_TARGET    = 16'h0918;
localparam bit [15:0] REG_GAIN_SUSTAINED = 16'h0920;
localparam bit [15:0] REG_GAIN_BURST     = 16'h0924;
localparam bit [15:0] REG_GAIN_TEMP      = 16'h0928;
localparam bit [15:0] REG_LOOP_MARGIN    = 16'h092C;
localparam bit [15:0] REG_PWR_SHORT      = 16'h0930;
localparam bit [15:0] REG_PWR_LONG       = 16'h0934;
localparam bit [15:0] REG_CHIP_BUDGET    = 16'h0938;
localparam bit [15:0] REG_TELEM_CTRL     = 16'h0B00;
localparam bit [15:0] REG_LOG_STATUS     = 16'h0B04;
localparam bit [15:0] REG_LOG_DROPPED    = 16'h0B08;
localparam bit [15:0] REG_ICC_CTRL       = 16'h0C00;
localparam bit [15:0] REG_ICC_PEAK       = 16'h0C04;
localparam bit [15:0] REG_ICC_SUSTAINED  = 16'h0C08;
localparam bit [15:0] REG_ICC_STALE      = 16'h0C0C;
localparam bit [15:0] REG_GAIN_CURRENT   = 16'h0C10;
localparam bit [15:0] REG_ICC_LOOP       = 16'h0C14;

// WINDOWS
localparam bit [15:0] REG_RESIDENCY_BASE = 16'h4000;
localparam bit [15:0] REG_RESIDENCY_LAST = 16'h7FFF;
localparam bit [15:0] REG_EVENT_LOG_BASE = 16'h8000;
localparam bit [15:0] REG_EVENT_LOG_LAST = 16'h83FF;

// TABLE SIZES
localparam int NUM_VF_POINTS   = 16;
localparam int NUM_LEAK_POINTS = 64;

// STATUS BITS
localparam int STS_COMMIT_DONE   = 0;
localparam int STS_PROCHOT_EXT   = 1;
localparam int STS_VRHOT         = 2;
localparam int STS_ZONE_WARM     = 3;
localparam int STS_THERM_HOT     = 4;
localparam int STS_THERMTRIP     = 5;
localparam int STS_SENSOR_STALE  = 6;
localparam int STS_SENSOR_LOW    = 7;
localparam int STS_SENSOR_HIGH   = 8;
localparam int STS_DROOP_HEAVY   = 9;
localparam int STS_POWER_FLOOR   = 10;
localparam int STS_ALLOC_OVERRUN = 11;
localparam int STS_VR_TIMEOUT    = 12;
localparam int STS_VF_REJECT     = 13;
localparam int STS_EVENT_DROP    = 14;
localparam int STS_PROCHOT_DRIVE = 15;
localparam int STS_BRAKE         = 16;
localparam int STS_ICC_PEAK      = 17;
localparam int STS_ICC_STALE     = 18;
localparam int STS_ICC_FLOOR     = 19;

// HW_STATE BITS
localparam int HW_BRAKE      = 5;
localparam int HW_BRAKE_RAMP = 6;
localparam int HW_ICC_PEAK   = 24;  // plane z at bit 24 + z

// LOCK GROUPS
localparam int LOCK_NONE      = -1;
localparam int LOCK_TIMEBASE  = 0;
localparam int LOCK_PIN       = 1;
localparam int LOCK_SENSOR    = 2;
localparam int LOCK_DROOP     = 3;
localparam int LOCK_RESOLVER  = 4;
localparam int LOCK_POWER     = 5;
localparam int LOCK_DVFS      = 6;
localparam int LOCK_TELEMETRY = 7;
localparam int NUM_LOCK_GROUPS = 8;

// INDEXED OFFSETS
function automatic bit [15:0] reg_stale_sts(input int w);
  return 16'h0220 + 16'(4 * w);
endfunction

function automatic bit [15:0] reg_low_sts(input int w);
  return 16'h0228 + 16'(4 * w);
endfunction

function automatic bit [15:0] reg_high_sts(input int w);
  return 16'h0230 + 16'(4 * w);
endfunction

function automatic bit [15:0] reg_sensor_trim(input int s);
  return 16'h0300 + 16'(4 * s);
endfunction

function automatic bit [15:0] reg_sensor_value(input int s);
  return 16'h0400 + 16'(4 * s);
endfunction

function automatic bit [15:0] reg_zone_max(input int z);
  return 16'h0500 + 16'(4 * z);
endfunction

function automatic bit [15:0] reg_droop_en(input int w);
  return 16'h0610 + 16'(4 * w);
endfunction

function automatic bit [15:0] reg_vf_point(input int i);
  return 16'h0800 + 16'(4 * i);
endfunction

function automatic bit [15:0] reg_plane_state(input int z);
  return 16'h0880 + 16'(4 * z);
endfunction

function automatic bit [15:0] reg_leak_table(input int i);
  return 16'h0A00 + 16'(4 * i);
endfunction

function automatic bit [15:0] reg_icc_state(input int z);
  return 16'h0C40 + 16'(4 * z);
endfunction

function automatic bit [15:0] reg_sw_cap(input int n);
  return 16'h1000 + 16'(4 * n);
endfunction

function automatic bit [15:0] reg_core_alloc(input int n);
  return 16'h1200 + 16'(4 * n);
endfunction

function automatic bit [15:0] reg_residency(input int n, input int k);
  return 16'h4000 + 16'(128 * n) + 16'(8 * k);
endfunction

function automatic bit [15:0] reg_event_log(input int e);
  return 16'h8000 + 16'(16 * e);
endfunction

typedef enum int {
  ACC_RO,
  ACC_RW,
  ACC_RWS,
  ACC_W1C,
  ACC_W1S
} kpu_access_e;

// SHORT_SHIFT as the register file stores a write of it
localparam int SHORT_SHIFT_MIN = 4;
localparam int SHORT_SHIFT_MAX = 7;

function automatic bit [3:0] short_shift_clamp(input bit [3:0] value);
  if (value < SHORT_SHIFT_MIN) return 4'(SHORT_SHIFT_MIN);
  if (value > SHORT_SHIFT_MAX) return 4'(SHORT_SHIFT_MAX);
  return value;
endfunction

// ICC_CTRL.SHIFT as the register file stores a write of it
localparam int ICC_SHIFT_MIN = 2;
localparam int ICC_SHIFT_MAX = 4;

function automatic bit [3:0] icc_shift_clamp(input bit [3:0] value);
  if (value < ICC_SHIFT_MIN) return 4'(ICC_SHIFT_MIN);
  if (value > ICC_SHIFT_MAX) return 4'(ICC_SHIFT_MAX);
  return value;
endfunction

function automatic bit [31:0] strobe_mask(input bit [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

// One register of the map with its model state.
class kpu_reg_desc;
  string name;
  int index;  // table index, -1 for a single register
  bit [15:0] addr;
  kpu_access_e access;
  int group;
  bit [31:0] reset_value;
  bit [31:0] mask;  // defined bits
  bit live;  // RO value set by hardware, never predicted
  bit [31:0] hw_bits;  // bits that hardware may set, not predicted

  bit [31:0] value;  // shadow, or the register itself
  bit [31:0] active;

  function new(string name, int index, bit [15:0] addr, kpu_access_e access, int group,
               bit [31:0] reset_value, bit [31:0] mask, bit live);
    this.name = name;
    this.index = index;
    this.addr = addr;
    this.access = access;
    this.group = group;
    this.reset_value = reset_value;
    this.mask = mask;
    this.live = live;
    this.hw_bits = (access == ACC_W1C) ? mask : 32'h0;
    this.value = reset_value;
    this.active = reset_value;
  endfunction

  function string full_name();
    if (index < 0) return name;
    return $sformatf("%s[%0d]", name, index);
  endfunction

  function bit writable();
    return access != ACC_RO;
  endfunction
endclass

class kpu_regmodel;
  int num_cores;
  int num_planes;
  int num_sensors;

  kpu_reg_desc regs[$];
  int by_word[int];  // word address to position in regs

  // CONTROL STATE
  bit [7:0] lock_bits;
  bit pending;
  bit commit_done;  // STATUS.COMMIT_DONE as far as the model knows it
  bit status_quiet;  // no hardware event expected, so other STATUS bits read 0
  longint unsigned commits;
  longint last_commit_edge;

  // TIMEBASE
  longint model_edge;  // last edge applied to the model
  longint reset_edge;  // first edge with rst_n high
  int unsigned tick_count;
  int unsigned interval_count;
  longint unsigned usec;
  bit [31:0] usec_hi_latch;
  bit in_reset;

  // Per-edge history, because a read returns the state of the cycle before
  // its access edge or of the one before that, whichever the register unit
  // uses; the first read that tells them apart fixes the choice.
  localparam int HIST = 8;
  bit hist_pending[HIST];
  bit hist_done[HIST];
  longint unsigned hist_usec[HIST];
  int read_lag;  // 0 until known, then 1 or 2
  bit trace;  // report commits and writes (+REG_TRACE)
  longint boundaries[$];  // recent interval boundaries

  function new(int num_cores, int num_planes, int num_sensors);
    this.num_cores = num_cores;
    this.num_planes = num_planes;
    this.num_sensors = num_sensors;
    build();
    read_lag = 0;
    trace = $test$plusargs("REG_TRACE");
    apply_reset(0);
  endfunction

  // MAP
  function void add(string name, int index, bit [15:0] addr, kpu_access_e access, int group,
                    bit [31:0] reset_value, bit [31:0] mask, bit live = 1'b0);
    kpu_reg_desc desc;
    desc = new(name, index, addr, access, group, reset_value & mask, mask, live);
    if (by_word.exists(int'(addr[15:2]))) $fatal(1, "register map: two registers at 0x%04h", addr);
    by_word[int'(addr[15:2])] = regs.size();
    regs.push_back(desc);
  endfunction

  function void build();
    bit [31:0] build_id;
    bit [31:0] vrhot_en;
    bit [31:0] plane_bits;
    int droop_words;

    build_id = {8'(num_sensors), 8'(num_planes), 16'(num_cores)};
    plane_bits = 32'(((1 << num_planes) - 1) & 8'hFF);
    vrhot_en = plane_bits << 8;
    droop_words = (num_cores + 31) / 32;

    add("ID", -1, REG_ID, ACC_RO, LOCK_NONE, 32'h4B50_0003, 32'hFFFF_FFFF);
    add("BUILD", -1, REG_BUILD, ACC_RO, LOCK_NONE, build_id, 32'hFFFF_FFFF);
    add("COMMIT", -1, REG_COMMIT, ACC_W1S, LOCK_NONE, 32'h0, 32'h0000_0001);
    add("LOCK", -1, REG_LOCK, ACC_W1S, LOCK_NONE, 32'h0, 32'h0000_00FF);
    add("STATUS", -1, REG_STATUS, ACC_W1C, LOCK_NONE, 32'h0, 32'h000F_FFFF);
    add("IRQ_EN", -1, REG_IRQ_EN, ACC_RW, LOCK_NONE, 32'h0, 32'h000F_FFFF);
    add("TIMEBASE", -1, REG_TIMEBASE, ACC_RWS, LOCK_TIMEBASE, {6'd0, 10'd1, 6'd0, 10'd425},
        32'h03FF_03FF);
    add("USEC_LO", -1, REG_USEC_LO, ACC_RO, LOCK_NONE, 32'h0, 32'hFFFF_FFFF);
    add("USEC_HI", -1, REG_USEC_HI, ACC_RO, LOCK_NONE, 32'h0, 32'hFFFF_FFFF);
    add("HW_STATE", -1, REG_HW_STATE, ACC_RO, LOCK_NONE, 32'h0, hw_state_mask(), 1'b1);

    add("PIN_CTRL", -1, REG_PIN_CTRL, ACC_RWS, LOCK_PIN, vrhot_en | 32'h1, vrhot_en | 32'h7);
    add("PROCHOT_FILTER", -1, REG_PROCHOT_FILTER, ACC_RWS, LOCK_PIN, 32'h0004_0004, 32'hFFFF_FFFF);
    add("VRHOT_FILTER", -1, REG_VRHOT_FILTER, ACC_RWS, LOCK_PIN, 32'h0004_0004, 32'hFFFF_FFFF);
    add("PROCHOT_SETTLE", -1, REG_PROCHOT_SETTLE, ACC_RWS, LOCK_PIN, 32'd64, 32'h0000_FFFF);
    add("BRAKE_CTRL", -1, REG_BRAKE_CTRL, ACC_RWS, LOCK_PIN, 32'h1, 32'h0000_0001);
    add("BRAKE_FILTER", -1, REG_BRAKE_FILTER, ACC_RWS, LOCK_PIN, 32'h0004_0004, 32'hFFFF_FFFF);
    add("BRAKE_CAP", -1, REG_BRAKE_CAP, ACC_RWS, LOCK_PIN, {18'd0, 6'd16, 8'd8}, 32'h0000_3FFF);
    add("BRAKE_RAMP", -1, REG_BRAKE_RAMP, ACC_RWS, LOCK_PIN, {2'd0, 6'd2, 8'd8, 6'd0, 10'd10},
        32'h3FFF_03FF);

    add("THERM_CTRL", -1, REG_THERM_CTRL, ACC_RWS, LOCK_SENSOR, 32'h1, 32'h0000_0003);
    add("THERM_T0", -1, REG_THERM_T0, ACC_RWS, LOCK_SENSOR, {6'd0, 10'd8, 6'd0, 10'd380},
        32'h03FF_03FF);
    add("THERM_T1", -1, REG_THERM_T1, ACC_RWS, LOCK_SENSOR, {6'd0, 10'd8, 6'd0, 10'd400},
        32'h03FF_03FF);
    add("THERM_TRIP", -1, REG_THERM_TRIP, ACC_RWS, LOCK_SENSOR, 32'd460, 32'h0000_03FF);
    add("SENSOR_RANGE", -1, REG_SENSOR_RANGE, ACC_RWS, LOCK_SENSOR, {6'd0, 10'd1023, 16'd0},
        32'h03FF_03FF);
    add("SENSOR_STALE", -1, REG_SENSOR_STALE, ACC_RWS, LOCK_SENSOR, 32'd1000, 32'h0000_FFFF);
    for (int w = 0; w < 2; w++) begin
      add("STALE_STS", w, reg_stale_sts(w), ACC_W1C, LOCK_NONE, 32'h0, sensor_word_mask(w));
      add("LOW_STS", w, reg_low_sts(w), ACC_W1C, LOCK_NONE, 32'h0, sensor_word_mask(w));
      add("HIGH_STS", w, reg_high_sts(w), ACC_W1C, LOCK_NONE, 32'h0, sensor_word_mask(w));
    end
    for (int s = 0; s < num_sensors; s++)
      add("SENSOR_TRIM", s, reg_sensor_trim(s), ACC_RWS, LOCK_SENSOR, 32'h0, 32'h0000_00FF);
    for (int s = 0; s < num_sensors; s++)
      add("SENSOR_VALUE", s, reg_sensor_value(s), ACC_RO, LOCK_NONE, 32'h0, 32'h000F_03FF, 1'b1);
    for (int z = 0; z < num_planes; z++)
      add("ZONE_MAX", z, reg_zone_max(z), ACC_RO, LOCK_NONE, 32'h0, 32'h0001_03FF, 1'b1);
    add("CHIP_MAX", -1, REG_CHIP_MAX, ACC_RO, LOCK_NONE, 32'h0, 32'h0001_03FF, 1'b1);

    add("DROOP_CTRL", -1, REG_DROOP_CTRL, ACC_RWS, LOCK_DROOP, {16'd16, 16'h0000}, 32'hFFFF_3F3F);
    add("DROOP_CAP", -1, REG_DROOP_CAP, ACC_RWS, LOCK_DROOP, 32'd8, 32'h0000_00FF);
    for (int w = 0; w < droop_words; w++)
      add("DROOP_EN", w, reg_droop_en(w), ACC_RWS, LOCK_DROOP, core_word_mask(w),
          core_word_mask(w));

    add("CAP_PROCHOT", -1, REG_CAP_PROCHOT, ACC_RWS, LOCK_RESOLVER, {18'd0, 6'd16, 8'd8},
        32'h0000_3FFF);
    add("CAP_VRHOT", -1, REG_CAP_VRHOT, ACC_RWS, LOCK_RESOLVER, {18'd0, 6'd16, 8'd8},
        32'h0000_3FFF);
    add("CAP_THERMAL", -1, REG_CAP_THERMAL, ACC_RWS, LOCK_RESOLVER, {18'd0, 6'd32, 8'd8},
        32'h0000_3FFF);
    add("RESOLVE_CTRL", -1, REG_RESOLVE_CTRL, ACC_RWS, LOCK_RESOLVER, {8'd0, 8'd1, 16'd425},
        32'h00FF_FFFF);
    add("DUTY_CTRL", -1, REG_DUTY_CTRL, ACC_RWS, LOCK_RESOLVER, 32'd1, 32'h0000_003F);
    add("CAP_CURRENT", -1, REG_CAP_CURRENT, ACC_RWS, LOCK_RESOLVER, {18'd0, 6'd16, 8'd8},
        32'h0000_3FFF);

    for (int i = 0; i < NUM_VF_POINTS; i++)
      add("VF_POINT", i, reg_vf_point(i), ACC_RWS, LOCK_DVFS, {16'd0, 8'd8, 8'h40},
          32'h0000_FFFF);
    add("DVFS_HOLD", -1, REG_DVFS_HOLD, ACC_RWS, LOCK_DVFS, 32'd10, 32'h0000_FFFF);
    add("DVFS_TIMEOUT", -1, REG_DVFS_TIMEOUT, ACC_RWS, LOCK_DVFS, 32'd100, 32'h0000_FFFF);
    for (int z = 0; z < num_planes; z++)
      add("PLANE_STATE", z, reg_plane_state(z), ACC_RO, LOCK_NONE, 32'h0, 32'h1FFF_FFFF, 1'b1);

    add("PWR_WEIGHT", -1, REG_PWR_WEIGHT, ACC_RWS, LOCK_POWER, 32'h0101_0101, 32'hFFFF_FFFF);
    add("PWR_CTRL", -1, REG_PWR_CTRL, ACC_RWS, LOCK_POWER, 32'h0000_0804, 32'h0107_0F0F);
    add("LEAK_GRID", -1, REG_LEAK_GRID, ACC_RWS, LOCK_POWER, {4'd0, 4'd5, 8'd0, 2'd0, 4'd7, 10'd0},
        32'h0FFF_3FFF);
    add("PL_SUSTAINED", -1, REG_PL_SUSTAINED, ACC_RWS, LOCK_POWER, 32'h00FF_FFFF, 32'h00FF_FFFF);
    add("PL_BURST", -1, REG_PL_BURST, ACC_RWS, LOCK_POWER, 32'h00FF_FFFF, 32'h00FF_FFFF);
    add("TEMP_TARGET", -1, REG_TEMP_TARGET, ACC_RWS, LOCK_POWER, 32'd380, 32'h0000_03FF);
    add("GAIN_SUSTAINED", -1, REG_GAIN_SUSTAINED, ACC_RWS, LOCK_POWER, 32'h0, 32'hFFFF_FFFF);
    add("GAIN_BURST", -1, REG_GAIN_BURST, ACC_RWS, LOCK_POWER, 32'h0, 32'hFFFF_FFFF);
    add("GAIN_TEMP", -1, REG_GAIN_TEMP, ACC_RWS, LOCK_POWER, 32'h0, 32'hFFFF_FFFF);
    add("LOOP_MARGIN", -1, REG_LOOP_MARGIN, ACC_RWS, LOCK_POWER, 32'h0, 32'h0000_FFFF);
    add("PWR_SHORT", -1, REG_PWR_SHORT, ACC_RO, LOCK_NONE, 32'h0, 32'h00FF_FFFF, 1'b1);
    add("PWR_LONG", -1, REG_PWR_LONG, ACC_RO, LOCK_NONE, 32'h0, 32'h00FF_FFFF, 1'b1);
    add("CHIP_BUDGET", -1, REG_CHIP_BUDGET, ACC_RO, LOCK_NONE, 32'h0, 32'hFFFF_FFFF, 1'b1);
    for (int i = 0; i < NUM_LEAK_POINTS; i++)
      add("LEAK_TABLE", i, reg_leak_table(i), ACC_RWS, LOCK_POWER, 32'h0, 32'h0000_FFFF);

    add("TELEM_CTRL", -1, REG_TELEM_CTRL, ACC_RWS, LOCK_TELEMETRY, 32'h3, 32'h0000_0003);
    add("LOG_STATUS", -1, REG_LOG_STATUS, ACC_RO, LOCK_NONE, 32'h0, 32'h0000_013F, 1'b1);
    add("LOG_DROPPED", -1, REG_LOG_DROPPED, ACC_RO, LOCK_NONE, 32'h0, 32'h0000_FFFF, 1'b1);

    add_icc();

    for (int n = 0; n < num_cores; n++)
      add("SW_CAP", n, reg_sw_cap(n), ACC_RWS, LOCK_RESOLVER, {18'd0, 6'd32, 8'd255},
          32'h0000_3FFF);
    for (int n = 0; n < num_cores; n++)
      add("CORE_ALLOC", n, reg_core_alloc(n), ACC_RWS, LOCK_POWER, {6'd0, 2'd0, 8'd1, 8'd255, 8'd0},
          32'h03FF_FFFF);
  endfunction

  // CURRENT LIMITER
  function void add_icc();
    bit [31:0] planes;
    planes = 32'(((1 << num_planes) - 1) & 8'hFF);
    add("ICC_CTRL", -1, REG_ICC_CTRL, ACC_RWS, LOCK_POWER, 32'h0000_0400, 32'h0001_0F00 | planes);
    add("ICC_PEAK", -1, REG_ICC_PEAK, ACC_RWS, LOCK_POWER, {6'd0, 10'd16, 6'd0, 10'd1023},
        32'h03FF_03FF);
    add("ICC_SUSTAINED", -1, REG_ICC_SUSTAINED, ACC_RWS, LOCK_POWER, 32'd1023, 32'h0000_03FF);
    add("ICC_STALE", -1, REG_ICC_STALE, ACC_RWS, LOCK_POWER, 32'd8, 32'h0000_FFFF);
    add("GAIN_CURRENT", -1, REG_GAIN_CURRENT, ACC_RWS, LOCK_POWER, 32'h0, 32'hFFFF_FFFF);
    add("ICC_LOOP", -1, REG_ICC_LOOP, ACC_RWS, LOCK_POWER, 32'd8, 32'h0000_00FF);
    for (int z = 0; z < num_planes; z++)
      add("ICC_STATE", z, reg_icc_state(z), ACC_RO, LOCK_NONE, 32'h0, 32'hFFFF_DFFF, 1'b1);
  endfunction

  // VRHOT, ZONE_WARM and ICC_PEAK have a bit for each plane of the build.
  function bit [31:0] hw_state_mask();
    bit [31:0] planes;
    planes = 32'(((1 << num_planes) - 1) & 8'hFF);
    return 32'h0000_007F | (planes << 8) | (planes << 16) | (planes << HW_ICC_PEAK);
  endfunction

  // Bits of a per-sensor status word that name a sensor of the build.
  function bit [31:0] sensor_word_mask(input int w);
    bit [31:0] m;
    m = '0;
    for (int b = 0; b < 32; b++) if (32 * w + b < num_sensors) m[b] = 1'b1;
    return m;
  endfunction

  function bit [31:0] core_word_mask(input int w);
    bit [31:0] m;
    m = '0;
    for (int b = 0; b < 32; b++) if (32 * w + b < num_cores) m[b] = 1'b1;
    return m;
  endfunction

  // LOOKUP
  function kpu_reg_desc find(input bit [15:0] addr);
    if (!by_word.exists(int'(addr[15:2]))) return null;
    return regs[by_word[int'(addr[15:2])]];
  endfunction

  function kpu_reg_desc find_name(input string name, input int index = -1);
    foreach (regs[i]) if (regs[i].name == name && regs[i].index == index) return regs[i];
    return null;
  endfunction

  function string reg_name(input bit [15:0] addr);
    kpu_reg_desc desc;
    desc = find(addr);
    if (desc == null) return $sformatf("0x%04h", addr);
    return $sformatf("%s (0x%04h)", desc.full_name(), addr);
  endfunction

  function bit in_window(input bit [15:0] addr);
    return (addr >= REG_RESIDENCY_BASE && addr <= REG_RESIDENCY_LAST) ||
           (addr >= REG_EVENT_LOG_BASE && addr <= REG_EVENT_LOG_LAST);
  endfunction

  // A window address that belongs to the build.
  function bit window_mapped(input bit [15:0] addr);
    if (addr >= REG_EVENT_LOG_BASE && addr <= REG_EVENT_LOG_LAST) return 1'b1;
    if (addr >= REG_RESIDENCY_BASE && addr <= REG_RESIDENCY_LAST)
      return int'(addr - REG_RESIDENCY_BASE) / 128 < num_cores;
    return 1'b0;
  endfunction

  function bit mapped(input bit [15:0] addr);
    return find(addr) != null || window_mapped(addr);
  endfunction

  function bit group_locked(input int group);
    return group >= 0 && lock_bits[group];
  endfunction

  // Whether an access must answer pslverr.
  function bit expect_error(input bit [15:0] addr, input bit write);
    kpu_reg_desc desc;
    desc = find(addr);
    if (desc == null) return write || !window_mapped(addr);
    if (!write) return 1'b0;
    if (desc.access == ACC_RO) return 1'b1;
    return group_locked(desc.group);
  endfunction

  // RESET AND TIMEBASE
  function void apply_reset(input longint first_edge);
    foreach (regs[i]) begin
      regs[i].value = regs[i].reset_value;
      regs[i].active = regs[i].reset_value;
    end
    lock_bits = '0;
    status_quiet = 1'b0;
    pending = 1'b0;
    commit_done = 1'b0;
    commits = 0;
    last_commit_edge = -1;
    tick_count = 0;
    interval_count = 0;
    usec = 0;
    usec_hi_latch = '0;
    boundaries.delete();
    reset_edge = first_edge;
    model_edge = first_edge - 1;
    for (int i = 0; i < HIST; i++) begin
      hist_pending[i] = 1'b0;
      hist_done[i] = 1'b0;
      hist_usec[i] = 0;
    end
  endfunction

  function int unsigned tick_period();
    kpu_reg_desc timebase;
    int unsigned ticks;
    timebase = find(REG_TIMEBASE);
    ticks = timebase.active[9:0];
    return (ticks <= 1) ? 1 : ticks;
  endfunction

  function int unsigned interval_ticks();
    kpu_reg_desc timebase;
    int unsigned ticks;
    timebase = find(REG_TIMEBASE);
    ticks = timebase.active[25:16];
    return (ticks == 0) ? 1 : ticks;
  endfunction

  function void record(input longint edge_index);
    hist_pending[edge_index % HIST] = pending;
    hist_done[edge_index % HIST] = commit_done;
    hist_usec[edge_index % HIST] = usec;
  endfunction

  // One rising edge with rst_n high: the tick strobe is high in the cycle in
  // which the cycle count has reached TICK_CYCLES - 1, and the interval
  // boundary is a tick in which the tick count has reached INTERVAL_TICKS - 1.
  function void step_edge(input longint edge_index);
    bit tick;
    bit boundary;
    tick = tick_count >= tick_period() - 1;
    boundary = tick && (interval_count >= interval_ticks() - 1);
    if (tick) begin
      tick_count = 0;
      usec++;
      interval_count = boundary ? 0 : interval_count + 1;
    end else begin
      tick_count++;
    end
    if (boundary) begin
      boundaries.push_back(edge_index);
      if (boundaries.size() > 64) void'(boundaries.pop_front());
    end
    if (boundary && pending) begin
      foreach (regs[i]) if (regs[i].access == ACC_RWS) regs[i].active = regs[i].value;
      pending = 1'b0;
      commit_done = 1'b1;
      commits++;
      last_commit_edge = edge_index;
      if (trace) tb_info($sformatf("model: commit at edge %0d", edge_index));
    end
    model_edge = edge_index;
    record(edge_index);
  endfunction

  function void advance_to(input longint edge_index);
    while (model_edge < edge_index) step_edge(model_edge + 1);
  endfunction

  // First interval boundary after edge_index, with the active TIMEBASE.
  function longint next_boundary(input longint edge_index);
    int unsigned tc;
    int unsigned ic;
    longint e;
    advance_to(edge_index);
    if (boundaries.size() >= 64 && boundaries[0] > edge_index)
      $fatal(1, "register model: boundary after edge %0d no longer known", edge_index);
    foreach (boundaries[i]) if (boundaries[i] > edge_index) return boundaries[i];
    tc = tick_count;
    ic = interval_count;
    e = model_edge;
    forever begin
      bit tick;
      e++;
      tick = tc >= tick_period() - 1;
      if (tick && ic >= interval_ticks() - 1) return e;
      if (tick) begin
        tc = 0;
        ic++;
      end else begin
        tc++;
      end
    end
  endfunction

  // WRITES
  // Applies a write that completed at edge_index; returns whether it must fail.
  function bit predict_write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                             input longint edge_index);
    kpu_reg_desc desc;
    bit [31:0] bits;
    advance_to(edge_index);
    if (expect_error(addr, 1'b1)) return 1'b1;
    desc = find(addr);
    if (desc == null) return 1'b0;
    bits = data & strobe_mask(strb) & desc.mask;
    if (desc.addr == REG_PWR_CTRL && strb[0]) bits[3:0] = short_shift_clamp(bits[3:0]);
    if (desc.addr == REG_ICC_CTRL && strb[1]) bits[11:8] = icc_shift_clamp(bits[11:8]);
    if (trace)
      tb_info($sformatf("model: %s write 0x%08h strobes %04b at edge %0d", desc.full_name(), data,
                        strb, edge_index));
    case (desc.access)
      ACC_RW, ACC_RWS: desc.value = (desc.value & ~(strobe_mask(strb) & desc.mask)) | bits;
      ACC_W1C: begin
        // A commit that sets COMMIT_DONE at this very edge wins over the clear.
        if (desc.addr == REG_STATUS && last_commit_edge == edge_index)
          bits[STS_COMMIT_DONE] = 1'b0;
        desc.value &= ~bits;
        if (desc.addr == REG_STATUS && bits[STS_COMMIT_DONE]) commit_done = 1'b0;
      end
      ACC_W1S: begin
        desc.value |= bits;
        if (desc.addr == REG_LOCK) lock_bits |= bits[7:0];
        if (desc.addr == REG_COMMIT && bits[0]) pending = 1'b1;
      end
      default: ;
    endcase
    record(edge_index);
    return 1'b0;
  endfunction

  // READS
  // Compares a completed read with the model and reports through tb_check.
  function void check_read(input bit [15:0] addr, input bit [31:0] data, input bit err,
                           input longint edge_index, input string context_name = "");
    kpu_reg_desc desc;
    bit [31:0] expect1;
    bit [31:0] expect2;
    bit [31:0] check_mask;
    string where;

    advance_to(edge_index);
    desc = find(addr);
    where = $sformatf("%s at edge %0d", reg_name(addr), edge_index);
    if (context_name != "") where = {context_name, ": ", where};

    tb_check(err == expect_error(addr, 1'b0),
             $sformatf("%s read pslverr %0b, expected %0b", where, err, !err));
    if (err) return;
    check_undefined(addr, data, where);
    if (desc == null || desc.live) return;

    check_mask = desc.mask & ~desc.hw_bits;
    expect1 = desc.value;
    expect2 = desc.value;
    if (desc.addr == REG_COMMIT) begin
      expect1 = 32'(value_at(edge_index, 1, "pending"));
      expect2 = 32'(value_at(edge_index, 2, "pending"));
    end else if (desc.addr == REG_STATUS) begin
      check_mask = status_quiet ? desc.mask : 32'h1;
      expect1 = 32'(value_at(edge_index, 1, "done"));
      expect2 = 32'(value_at(edge_index, 2, "done"));
    end else if (desc.addr == REG_USEC_LO) begin
      expect1 = 32'(value_at(edge_index, 1, "usec"));
      expect2 = 32'(value_at(edge_index, 2, "usec"));
    end else if (desc.addr == REG_USEC_HI) begin
      expect1 = usec_hi_latch;
      expect2 = usec_hi_latch;
    end

    if ((expect1 & check_mask) == (expect2 & check_mask) || read_lag == 1) begin
      tb_check((data & check_mask) == (expect1 & check_mask),
               $sformatf("%s read 0x%08h, expected 0x%08h (checked bits 0x%08h)", where, data,
                         expect1, check_mask));
    end else if (read_lag == 2) begin
      tb_check((data & check_mask) == (expect2 & check_mask),
               $sformatf("%s read 0x%08h, expected 0x%08h (checked bits 0x%08h)", where, data,
                         expect2, check_mask));
    end else if ((data & check_mask) == (expect1 & check_mask)) begin
      read_lag = 1;
      tb_checks++;
      tb_info("reads return the state of the access cycle");
    end else if ((data & check_mask) == (expect2 & check_mask)) begin
      read_lag = 2;
      tb_checks++;
      tb_info("reads return the state of the setup cycle");
    end else begin
      tb_check(1'b0, $sformatf("%s read 0x%08h, expected 0x%08h or 0x%08h", where, data, expect1,
                               expect2));
    end

    if (desc.addr == REG_USEC_LO) begin
      longint unsigned seen;
      seen = value_at(edge_index, (read_lag == 0) ? 1 : read_lag, "usec");
      usec_hi_latch = seen[63:32];
    end
  endfunction

  // UNDEFINED BITS
  // Bits that a read may return as 1: the defined fields of a register, or
  // of a window word.
  function bit [31:0] defined_bits(input bit [15:0] addr);
    kpu_reg_desc desc;
    desc = find(addr);
    if (desc != null) return desc.mask;
    if (addr >= REG_EVENT_LOG_BASE && addr <= REG_EVENT_LOG_LAST)
      case (addr[3:2])
        2'd2: return 32'h00FF_00FF;  // code and index
        2'd3: return 32'h0;
        default: return 32'hFFFF_FFFF;
      endcase
    if (addr >= REG_RESIDENCY_BASE && addr <= REG_RESIDENCY_LAST) begin
      if (addr[6:3] >= 12) return 32'h0;  // slots 12 to 15
      return addr[2] ? 32'h0000_FFFF : 32'hFFFF_FFFF;
    end
    return 32'h0;
  endfunction

  // Runs on every read that completed without pslverr. Live registers are
  // checked here as well, although their fields are compared elsewhere.
  function void check_undefined(input bit [15:0] addr, input bit [31:0] data,
                                input string where = "");
    bit [31:0] defined;
    defined = defined_bits(addr);
    if (where == "") where = reg_name(addr);
    tb_check((data & ~defined) == 0,
             $sformatf("%s read 0x%08h with undefined bits set (defined 0x%08h)", where, data,
                       defined));
  endfunction

  // Model state after edge (edge_index - lag).
  function longint unsigned value_at(input longint edge_index, input int lag,
                                     input string what);
    longint e;
    if (edge_index < lag || edge_index - lag < reset_edge) return 0;
    e = edge_index - lag;
    if (model_edge - e >= HIST) $fatal(1, "register model history too short");
    case (what)
      "pending": return hist_pending[e % HIST];
      "done": return hist_done[e % HIST];
      default: return hist_usec[e % HIST];
    endcase
  endfunction

  // QUERIES FOR TESTS
  // Registers that a test may write freely: RW and RWS.
  function void writable_data_regs(ref kpu_reg_desc list[$]);
    list.delete();
    foreach (regs[i]) if (regs[i].access inside {ACC_RW, ACC_RWS}) list.push_back(regs[i]);
  endfunction

  function void group_regs(input int group, ref kpu_reg_desc list[$]);
    list.delete();
    foreach (regs[i]) if (regs[i].group == group) list.push_back(regs[i]);
  endfunction
endclass
