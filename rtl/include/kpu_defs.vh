// Shared widths, register map, field positions, cause and event codes.
//
// Included inside the body of every kpu_ module, so that each module sees the
// same names as local parameters. Each module uses only part of the header.

/* verilator lint_off UNUSEDPARAM */

// WIDTHS
localparam integer RATIO_W = 8;
localparam integer DUTY_W = 6;
localparam integer VID_W = 8;
localparam integer TEMP_W = 10;
localparam integer TRIM_W = 8;
localparam integer MARGIN_W = 6;
localparam integer ACT_W = 4;
localparam integer ACT_CLASSES = 4;
localparam integer CORE_ACT_W = ACT_W * ACT_CLASSES;
localparam integer WIDTH_W = 16;  // filter, settle, dwell and quiet counts
localparam integer TICK_W = 10;
localparam integer INTERVAL_W = 10;
localparam integer STALE_W = 16;
localparam integer SLOT_W = 6;
localparam integer CLASS_W = 2;
localparam integer WEIGHT_W = 8;
localparam integer POWER_W = 24;
localparam integer GAIN_W = 16;
localparam integer EVENT_W = 8;
localparam integer INDEX_W = 8;
localparam integer USEC_W = 64;
localparam integer RESIDENCY_W = 48;
localparam integer VF_POINTS = 16;
localparam integer VF_INDEX_W = 4;
localparam integer LEAK_POINTS = 64;
localparam integer LEAK_W = 16;
localparam integer LOG_DEPTH = 64;
localparam integer LOCK_GROUPS = 8;
localparam integer STATUS_W = 20;
localparam integer RAMP_PERIOD_W = 10;
localparam integer IMON_W = 10;  // regulator current code
localparam integer ICC_SHIFT_W = 4;
localparam integer ICC_AVERAGE_W = 18;  // 8 fraction bits
localparam integer ICC_ERROR_W = 11;
localparam integer ICC_PLANES_W = 8;  // ICC_CTRL.EN, one bit per plane

// FIXED VALUES
localparam [RATIO_W-1:0] RATIO_MAX = 8'hFF;  // no cap
localparam [DUTY_W-1:0] DUTY_FULL = 6'd32;
localparam [RATIO_W-1:0] BOOT_RATIO = 8'd8;
localparam [VID_W-1:0] BOOT_VID = 8'h40;
localparam [31:0] KPU_ID_VALUE = 32'h4B50_0003;  // revision 3

// PROCHOT_N MODE BITS
localparam integer PIN_IN_EN_BIT = 0;
localparam integer PIN_OUT_EN_BIT = 1;
localparam integer PIN_FORCE_BIT = 2;

// CAUSE BITS
localparam integer CAUSE_W = 11;
localparam integer CAUSE_DROOP = 0;
localparam integer CAUSE_PROCHOT = 1;
localparam integer CAUSE_VRHOT = 2;
localparam integer CAUSE_THERMAL = 3;
localparam integer CAUSE_POWER = 4;
localparam integer CAUSE_SOFTWARE = 5;
localparam integer CAUSE_THERMTRIP = 6;
localparam integer CAUSE_CEILING = 7;
localparam integer CAUSE_BRAKE = 8;
localparam integer CAUSE_CURRENT_PEAK = 9;
localparam integer CAUSE_CURRENT = 10;

// RESOLVER SHARED SOURCES
// Stage 0 merges these chip and plane caps per plane, in index order. A new
// source takes the next free index and moves the count up.
localparam integer SHARED_PROCHOT = 0;
localparam integer SHARED_VRHOT = 1;
localparam integer SHARED_THERMAL = 2;
localparam integer SHARED_THERMTRIP = 3;
localparam integer SHARED_BRAKE = 4;
localparam integer SHARED_CURRENT_PEAK = 5;
localparam integer SHARED_CURRENT = 6;
localparam integer SHARED_SOURCES = SHARED_CURRENT + 1;
localparam integer SHARED_DUTY_SOURCES = SHARED_CURRENT;  // the current source has no duty cap

// RESIDENCY SLOTS
// Slots 0 to 7 follow cause bits 0 to 7, and the bits above them come after
// the unthrottled slot.
localparam integer RESIDENCY_SLOTS = 12;
localparam integer SLOT_UNTHROTTLED = 8;
localparam integer SLOT_BRAKE = 9;
localparam integer SLOT_CURRENT_PEAK = 10;
localparam integer SLOT_CURRENT = 11;

// LOCK GROUPS
localparam integer LOCK_TIMEBASE = 0;
localparam integer LOCK_PIN = 1;
localparam integer LOCK_SENSOR = 2;
localparam integer LOCK_DROOP = 3;
localparam integer LOCK_RESOLVE = 4;
localparam integer LOCK_POWER = 5;
localparam integer LOCK_DVFS = 6;
localparam integer LOCK_TELEM = 7;

// STATUS BITS
localparam integer STS_COMMIT_DONE = 0;
localparam integer STS_PROCHOT_EXT = 1;
localparam integer STS_VRHOT = 2;
localparam integer STS_ZONE_WARM = 3;
localparam integer STS_THERM_HOT = 4;
localparam integer STS_THERMTRIP = 5;
localparam integer STS_SENSOR_STALE = 6;
localparam integer STS_SENSOR_LOW = 7;
localparam integer STS_SENSOR_HIGH = 8;
localparam integer STS_DROOP_HEAVY = 9;
localparam integer STS_POWER_FLOOR = 10;
localparam integer STS_ALLOC_OVERRUN = 11;
localparam integer STS_VR_TIMEOUT = 12;
localparam integer STS_VF_REJECT = 13;
localparam integer STS_EVENT_DROP = 14;
localparam integer STS_PROCHOT_DRIVE = 15;
localparam integer STS_BRAKE = 16;
localparam integer STS_ICC_PEAK = 17;
localparam integer STS_ICC_STALE = 18;
localparam integer STS_ICC_FLOOR = 19;

// EVENT CODES
localparam [EVENT_W-1:0] EVT_PROCHOT_ASSERT = 8'h01;
localparam [EVENT_W-1:0] EVT_PROCHOT_RELEASE = 8'h02;
localparam [EVENT_W-1:0] EVT_PROCHOT_DRIVE_ON = 8'h03;
localparam [EVENT_W-1:0] EVT_PROCHOT_DRIVE_OFF = 8'h04;
localparam [EVENT_W-1:0] EVT_VRHOT_ASSERT = 8'h05;
localparam [EVENT_W-1:0] EVT_VRHOT_RELEASE = 8'h06;
localparam [EVENT_W-1:0] EVT_BRAKE_ASSERT = 8'h07;
localparam [EVENT_W-1:0] EVT_BRAKE_RELEASE = 8'h08;
localparam [EVENT_W-1:0] EVT_BRAKE_RAMP_END = 8'h09;
localparam [EVENT_W-1:0] EVT_ZONE_WARM = 8'h10;
localparam [EVENT_W-1:0] EVT_ZONE_COOL = 8'h11;
localparam [EVENT_W-1:0] EVT_THERM_HOT_ON = 8'h12;
localparam [EVENT_W-1:0] EVT_THERM_HOT_OFF = 8'h13;
localparam [EVENT_W-1:0] EVT_THERMTRIP = 8'h14;
localparam [EVENT_W-1:0] EVT_SENSOR_STALE = 8'h15;
localparam [EVENT_W-1:0] EVT_SENSOR_LOW = 8'h16;
localparam [EVENT_W-1:0] EVT_SENSOR_HIGH = 8'h17;
localparam [EVENT_W-1:0] EVT_DROOP_HEAVY = 8'h20;
localparam [EVENT_W-1:0] EVT_POWER_FLOOR = 8'h30;
localparam [EVENT_W-1:0] EVT_ALLOC_OVERRUN = 8'h31;
localparam [EVENT_W-1:0] EVT_VR_TIMEOUT = 8'h40;
localparam [EVENT_W-1:0] EVT_VF_REJECT = 8'h41;
localparam [EVENT_W-1:0] EVT_DVFS_RAISED = 8'h42;
localparam [EVENT_W-1:0] EVT_DVFS_LOWERED = 8'h43;
localparam [EVENT_W-1:0] EVT_COMMIT = 8'h50;
localparam [EVENT_W-1:0] EVT_ICC_PEAK_ASSERT = 8'h60;
localparam [EVENT_W-1:0] EVT_ICC_PEAK_RELEASE = 8'h61;
localparam [EVENT_W-1:0] EVT_ICC_STALE = 8'h62;

// REGISTER MAP (byte addresses)
localparam [15:0] ADDR_ID = 16'h0000;
localparam [15:0] ADDR_BUILD = 16'h0004;
localparam [15:0] ADDR_COMMIT = 16'h0008;
localparam [15:0] ADDR_LOCK = 16'h000C;
localparam [15:0] ADDR_STATUS = 16'h0010;
localparam [15:0] ADDR_IRQ_EN = 16'h0014;
localparam [15:0] ADDR_TIMEBASE = 16'h0018;
localparam [15:0] ADDR_USEC_LO = 16'h0020;
localparam [15:0] ADDR_USEC_HI = 16'h0024;
localparam [15:0] ADDR_HW_STATE = 16'h0028;

localparam [15:0] ADDR_PIN_CTRL = 16'h0100;
localparam [15:0] ADDR_PROCHOT_FILTER = 16'h0104;
localparam [15:0] ADDR_VRHOT_FILTER = 16'h0108;
localparam [15:0] ADDR_PROCHOT_SETTLE = 16'h010C;
localparam [15:0] ADDR_BRAKE_CTRL = 16'h0110;
localparam [15:0] ADDR_BRAKE_FILTER = 16'h0114;
localparam [15:0] ADDR_BRAKE_CAP = 16'h0118;
localparam [15:0] ADDR_BRAKE_RAMP = 16'h011C;

localparam [15:0] ADDR_THERM_CTRL = 16'h0200;
localparam [15:0] ADDR_THERM_T0 = 16'h0204;
localparam [15:0] ADDR_THERM_T1 = 16'h0208;
localparam [15:0] ADDR_THERM_TRIP = 16'h020C;
localparam [15:0] ADDR_SENSOR_RANGE = 16'h0210;
localparam [15:0] ADDR_SENSOR_STALE = 16'h0214;
localparam [15:0] ADDR_STALE_STS0 = 16'h0220;
localparam [15:0] ADDR_STALE_STS1 = 16'h0224;
localparam [15:0] ADDR_LOW_STS0 = 16'h0228;
localparam [15:0] ADDR_LOW_STS1 = 16'h022C;
localparam [15:0] ADDR_HIGH_STS0 = 16'h0230;
localparam [15:0] ADDR_HIGH_STS1 = 16'h0234;
localparam [15:0] ADDR_SENSOR_TRIM = 16'h0300;  // + 4 * sensor
localparam [15:0] ADDR_SENSOR_VALUE = 16'h0400;  // + 4 * sensor
localparam [15:0] ADDR_ZONE_MAX = 16'h0500;  // + 4 * zone
localparam [15:0] ADDR_CHIP_MAX = 16'h0520;

localparam [15:0] ADDR_DROOP_CTRL = 16'h0600;
localparam [15:0] ADDR_DROOP_CAP = 16'h0604;
localparam [15:0] ADDR_DROOP_EN = 16'h0610;  // + 4 * word

localparam [15:0] ADDR_CAP_PROCHOT = 16'h0700;
localparam [15:0] ADDR_CAP_VRHOT = 16'h0704;
localparam [15:0] ADDR_CAP_THERMAL = 16'h0708;
localparam [15:0] ADDR_RESOLVE_CTRL = 16'h070C;
localparam [15:0] ADDR_DUTY_CTRL = 16'h0710;
localparam [15:0] ADDR_CAP_CURRENT = 16'h0714;

localparam [15:0] ADDR_VF_POINT = 16'h0800;  // + 4 * point
localparam [15:0] ADDR_DVFS_HOLD = 16'h0840;
localparam [15:0] ADDR_DVFS_TIMEOUT = 16'h0844;
localparam [15:0] ADDR_PLANE_STATE = 16'h0880;  // + 4 * plane

localparam [15:0] ADDR_PWR_WEIGHT = 16'h0900;
localparam [15:0] ADDR_PWR_CTRL = 16'h0904;
localparam [15:0] ADDR_LEAK_GRID = 16'h0908;
localparam [15:0] ADDR_PL_SUSTAINED = 16'h0910;
localparam [15:0] ADDR_PL_BURST = 16'h0914;
localparam [15:0] ADDR_TEMP_TARGET = 16'h0918;
localparam [15:0] ADDR_GAIN_SUSTAINED = 16'h0920;
localparam [15:0] ADDR_GAIN_BURST = 16'h0924;
localparam [15:0] ADDR_GAIN_TEMP = 16'h0928;
localparam [15:0] ADDR_LOOP_MARGIN = 16'h092C;
localparam [15:0] ADDR_PWR_SHORT = 16'h0930;
localparam [15:0] ADDR_PWR_LONG = 16'h0934;
localparam [15:0] ADDR_CHIP_BUDGET = 16'h0938;
localparam [15:0] ADDR_LEAK_TABLE = 16'h0A00;  // + 4 * entry

localparam [15:0] ADDR_TELEM_CTRL = 16'h0B00;
localparam [15:0] ADDR_LOG_STATUS = 16'h0B04;
localparam [15:0] ADDR_LOG_DROPPED = 16'h0B08;

localparam [15:0] ADDR_ICC_CTRL = 16'h0C00;
localparam [15:0] ADDR_ICC_PEAK = 16'h0C04;
localparam [15:0] ADDR_ICC_SUSTAINED = 16'h0C08;
localparam [15:0] ADDR_ICC_STALE = 16'h0C0C;
localparam [15:0] ADDR_GAIN_CURRENT = 16'h0C10;
localparam [15:0] ADDR_ICC_LOOP = 16'h0C14;
localparam [15:0] ADDR_ICC_STATE = 16'h0C40;  // + 4 * plane

localparam [15:0] ADDR_SW_CAP = 16'h1000;  // + 4 * core
localparam [15:0] ADDR_CORE_ALLOC = 16'h1200;  // + 4 * core
localparam [15:0] ADDR_RESIDENCY = 16'h4000;  // + 128 * core + 8 * slot
localparam [15:0] ADDR_EVENT_LOG = 16'h8000;  // + 16 * entry

// REGISTER FIELDS
localparam integer PIN_VRHOT_EN_LSB = 8;
localparam integer FILTER_DEASSERT_LSB = 16;
localparam integer HYST_LSB = 16;
localparam integer RANGE_HIGH_LSB = 16;
localparam integer INTERVAL_LSB = 16;
localparam integer CAP_DUTY_LSB = 8;
localparam integer DROOP_HEAVY_LSB = 8;
localparam integer DROOP_QUIET_LSB = 16;
localparam integer RESOLVE_HYST_LSB = 16;
localparam integer VF_RATIO_LSB = 8;
localparam integer VALUE_VALID_BIT = 16;
localparam integer VALUE_STALE_BIT = 17;
localparam integer VALUE_LOW_BIT = 18;
localparam integer VALUE_HIGH_BIT = 19;
localparam integer BRAKE_EN_BIT = 0;
localparam integer RAMP_STEP_LSB = 16;
localparam integer RAMP_DUTY_STEP_LSB = 24;
localparam integer HW_STATE_ICC_PEAK_LSB = 24;
localparam integer ICC_EN_LSB = 0;
localparam integer ICC_SHIFT_LSB = 8;
localparam integer ICC_LOOP_EN_BIT = 16;
localparam integer ICC_HYST_LSB = 16;
localparam integer ICC_KI_LSB = 16;
localparam integer ICC_STATE_VALID_BIT = 10;
localparam integer ICC_STATE_PEAK_BIT = 11;
localparam integer ICC_STATE_STALE_BIT = 12;
localparam integer ICC_STATE_AVERAGE_LSB = 14;
localparam integer ICC_STATE_CAP_LSB = 24;

// ACCEPTED SHORT_SHIFT
// Writes outside the range store its nearest end, the windows of the burst
// limit.
localparam integer SHORT_SHIFT_W = 4;
localparam [SHORT_SHIFT_W-1:0] SHORT_SHIFT_MIN = 4'd4;
localparam [SHORT_SHIFT_W-1:0] SHORT_SHIFT_MAX = 4'd7;

// ACCEPTED ICC_CTRL.SHIFT
// Writes outside the range store its nearest end, the windows for which the
// current loop's settling is worked out.
localparam [ICC_SHIFT_W-1:0] ICC_SHIFT_MIN = 4'd2;
localparam [ICC_SHIFT_W-1:0] ICC_SHIFT_MAX = 4'd4;

// REGISTER RESET VALUES
localparam [TICK_W-1:0] RST_TICK_CYCLES = 10'd425;
localparam [INTERVAL_W-1:0] RST_INTERVAL_TICKS = 10'd1;
localparam [WIDTH_W-1:0] RST_FILTER_WIDTH = 16'd4;
localparam [WIDTH_W-1:0] RST_SETTLE = 16'd64;
localparam [TEMP_W-1:0] RST_T0 = 10'd380;  // 95 C
localparam [TEMP_W-1:0] RST_T1 = 10'd400;  // 100 C
localparam [TEMP_W-1:0] RST_HYST = 10'd8;  // 2 C
localparam [TEMP_W-1:0] RST_TRIP = 10'd460;  // 115 C
localparam [TEMP_W-1:0] RST_RANGE_LOW = 10'd0;
localparam [TEMP_W-1:0] RST_RANGE_HIGH = 10'd1023;
localparam [STALE_W-1:0] RST_STALE_TICKS = 16'd1000;
localparam [WIDTH_W-1:0] RST_DROOP_QUIET = 16'd16;
localparam [RATIO_W-1:0] RST_CAP_RATIO = BOOT_RATIO;
localparam [DUTY_W-1:0] RST_PROCHOT_DUTY = 6'd16;
localparam [DUTY_W-1:0] RST_VRHOT_DUTY = 6'd16;
localparam [DUTY_W-1:0] RST_THERMAL_DUTY = 6'd32;
localparam [WIDTH_W-1:0] RST_DWELL = 16'd425;
localparam [RATIO_W-1:0] RST_HYST_RATIO = 8'd1;
localparam [SLOT_W-1:0] RST_SLOT_CYCLES = 6'd1;
localparam [WIDTH_W-1:0] RST_DVFS_HOLD = 16'd10;
localparam [WIDTH_W-1:0] RST_DVFS_TIMEOUT = 16'd100;
localparam [WEIGHT_W-1:0] RST_CORE_WEIGHT = 8'd1;
localparam [SHORT_SHIFT_W-1:0] RST_SHORT_SHIFT = 4'd4;
localparam [0:0] RST_BRAKE_EN = 1'b1;
localparam [RATIO_W-1:0] RST_BRAKE_RATIO = BOOT_RATIO;
localparam [DUTY_W-1:0] RST_BRAKE_DUTY = 6'd16;
localparam [RAMP_PERIOD_W-1:0] RST_RAMP_PERIOD = 10'd10;
localparam [RATIO_W-1:0] RST_RAMP_STEP = 8'd8;
localparam [DUTY_W-1:0] RST_RAMP_DUTY_STEP = 6'd2;
localparam [RATIO_W-1:0] RST_CURRENT_RATIO = BOOT_RATIO;
localparam [DUTY_W-1:0] RST_CURRENT_DUTY = 6'd16;
localparam [ICC_SHIFT_W-1:0] RST_ICC_SHIFT = 4'd4;
localparam [IMON_W-1:0] RST_ICC_LIMIT = 10'd1023;
localparam [IMON_W-1:0] RST_ICC_HYST = 10'd16;
localparam [IMON_W-1:0] RST_ICC_SUSTAINED = 10'd1023;
localparam [STALE_W-1:0] RST_ICC_STALE = 16'd8;
localparam [RATIO_W-1:0] RST_ICC_BACKOFF = 8'd8;

/* verilator lint_on UNUSEDPARAM */
