// APB4 slave: protocol, address decode, access errors and read data.
module kpu_reg_apb #(
    parameter integer NUM_CORES   = 128,
    parameter integer NUM_PLANES  = 8,
    parameter integer NUM_SENSORS = 64
) (
    input wire clk,
    input wire rst_n,

    // APB4 register bus
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    // Address bits [1:0] are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // register writes
    output wire        wr_en,
    output wire [15:0] wr_addr,
    output wire [31:0] wr_data,
    output wire [31:0] wr_mask,
    output wire        usec_lo_read,

    // residency and event-log windows
    output wire        win_req,
    output wire [15:0] win_addr,
    input  wire [31:0] win_rdata,
    input  wire        win_ready,
    input  wire        win_err,

    // control and status registers
    input wire        pending,
    input wire [ 7:0] lock,
    input wire [19:0] status,
    input wire [19:0] irq_en,
    input wire [63:0] stale_sts,
    input wire [63:0] low_sts,
    input wire [63:0] high_sts,
    input wire [31:0] usec_lo,
    input wire [31:0] usec_hi_latched,

    // shadow copies
    input wire [31:0] timebase_shadow,
    input wire [31:0] pin_ctrl_shadow,
    input wire [31:0] prochot_filter_shadow,
    input wire [31:0] vrhot_filter_shadow,
    input wire [31:0] prochot_settle_shadow,
    input wire [31:0] brake_ctrl_shadow,
    input wire [31:0] brake_filter_shadow,
    input wire [31:0] brake_cap_shadow,
    input wire [31:0] brake_ramp_shadow,
    input wire [31:0] therm_ctrl_shadow,
    input wire [31:0] therm_t0_shadow,
    input wire [31:0] therm_t1_shadow,
    input wire [31:0] therm_trip_shadow,
    input wire [31:0] sensor_range_shadow,
    input wire [31:0] sensor_stale_shadow,
    input wire [31:0] droop_ctrl_shadow,
    input wire [31:0] droop_cap_shadow,
    input wire [31:0] cap_prochot_shadow,
    input wire [31:0] cap_vrhot_shadow,
    input wire [31:0] cap_thermal_shadow,
    input wire [31:0] resolve_ctrl_shadow,
    input wire [31:0] duty_ctrl_shadow,
    input wire [31:0] dvfs_hold_shadow,
    input wire [31:0] dvfs_timeout_shadow,
    input wire [31:0] pwr_weight_shadow,
    input wire [31:0] pwr_ctrl_shadow,
    input wire [31:0] leak_grid_shadow,
    input wire [31:0] pl_sustained_shadow,
    input wire [31:0] pl_burst_shadow,
    input wire [31:0] temp_target_shadow,
    input wire [31:0] gain_sustained_shadow,
    input wire [31:0] gain_burst_shadow,
    input wire [31:0] gain_temp_shadow,
    input wire [31:0] loop_margin_shadow,
    input wire [31:0] telem_ctrl_shadow,
    input wire [31:0] cap_current_shadow,
    input wire [31:0] icc_ctrl_shadow,
    input wire [31:0] icc_peak_shadow,
    input wire [31:0] icc_sustained_shadow,
    input wire [31:0] icc_stale_shadow,
    input wire [31:0] gain_current_shadow,
    input wire [31:0] icc_loop_shadow,
    input wire [NUM_SENSORS*32-1:0] trim_shadow,
    input wire [((NUM_CORES+31)/32)*32-1:0] droop_en_shadow,
    input wire [511:0] vf_point_shadow,
    input wire [2047:0] leak_table_shadow,
    input wire [NUM_CORES*32-1:0] sw_cap_shadow,
    input wire [NUM_CORES*32-1:0] core_alloc_shadow,

    // live hardware state
    input wire                      hw_thermtrip,
    input wire                      hw_therm_hot,
    input wire                      hw_prochot_ext,
    input wire                      hw_prochot_drive,
    input wire                      hw_prochot_blank,
    input wire                      hw_brake,
    input wire                      hw_brake_ramp,
    input wire [    NUM_PLANES-1:0] hw_zone_warm,
    input wire [    NUM_PLANES-1:0] hw_vrhot,
    input wire [NUM_SENSORS*10-1:0] sensor_value,
    input wire [   NUM_SENSORS-1:0] sensor_valid,
    input wire [   NUM_SENSORS-1:0] sensor_stale,
    input wire [   NUM_SENSORS-1:0] sensor_low,
    input wire [   NUM_SENSORS-1:0] sensor_high,
    input wire [ NUM_PLANES*10-1:0] zone_max,
    input wire [    NUM_PLANES-1:0] zone_max_valid,
    input wire [               9:0] chip_max,
    input wire                      chip_max_valid,
    input wire [ NUM_PLANES*32-1:0] plane_state,
    input wire [              23:0] pwr_short,
    input wire [              23:0] pwr_long,
    input wire [              31:0] chip_budget,
    input wire [              31:0] log_status,
    input wire [              15:0] log_dropped,
    input wire [ NUM_PLANES*10-1:0] icc_sample,
    input wire [    NUM_PLANES-1:0] icc_valid,
    input wire [    NUM_PLANES-1:0] icc_peak,
    input wire [    NUM_PLANES-1:0] icc_stale,
    input wire [ NUM_PLANES*10-1:0] icc_average,
    input wire [  NUM_PLANES*8-1:0] icc_cap
);

  `include "kpu_defs.vh"

  localparam integer DROOP_WORDS = (NUM_CORES + 31) / 32;
  localparam integer DROOP_INDEX_W = (DROOP_WORDS > 1) ? $clog2(DROOP_WORDS) : 1;
  localparam integer CORE_INDEX_W = index_width(NUM_CORES);
  localparam integer PLANE_INDEX_W = index_width(NUM_PLANES);
  localparam integer SENSOR_INDEX_W = index_width(NUM_SENSORS);
  localparam integer PLANE_FIELD_W = 8;  // ZONE_WARM, VRHOT and ICC_PEAK fields of HW_STATE

  localparam [31:0] BUILD_VALUE = (NUM_SENSORS << 24) | (NUM_PLANES << 16) | NUM_CORES;

  // HW_STATE FIELDS
  localparam integer HW_THERMTRIP_BIT = 0;
  localparam integer HW_THERM_HOT_BIT = 1;
  localparam integer HW_PROCHOT_EXT_BIT = 2;
  localparam integer HW_PROCHOT_DRIVE_BIT = 3;
  localparam integer HW_PROCHOT_BLANK_BIT = 4;
  localparam integer HW_BRAKE_BIT = 5;
  localparam integer HW_BRAKE_RAMP_BIT = 6;
  localparam integer HW_ZONE_WARM_LSB = 8;
  localparam integer HW_VRHOT_LSB = 16;

  // BLOCK ENDS
  // Sums of a 16-bit base and an integer size, truncated to the address width.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  localparam [15:0] TRIM_END = ADDR_SENSOR_TRIM + 4 * NUM_SENSORS;
  localparam [15:0] SENSOR_VALUE_END = ADDR_SENSOR_VALUE + 4 * NUM_SENSORS;
  localparam [15:0] ZONE_MAX_END = ADDR_ZONE_MAX + 4 * NUM_PLANES;
  localparam [15:0] DROOP_EN_END = ADDR_DROOP_EN + 4 * DROOP_WORDS;
  localparam [15:0] VF_POINT_END = ADDR_VF_POINT + 4 * VF_POINTS;
  localparam [15:0] PLANE_STATE_END = ADDR_PLANE_STATE + 4 * NUM_PLANES;
  localparam [15:0] ICC_STATE_END = ADDR_ICC_STATE + 4 * NUM_PLANES;
  localparam [15:0] LEAK_TABLE_END = ADDR_LEAK_TABLE + 4 * LEAK_POINTS;
  localparam [15:0] SW_CAP_END = ADDR_SW_CAP + 4 * NUM_CORES;
  localparam [15:0] CORE_ALLOC_END = ADDR_CORE_ALLOC + 4 * NUM_CORES;
  localparam [15:0] RESIDENCY_END = 16'h8000;
  localparam [15:0] EVENT_LOG_END = ADDR_EVENT_LOG + 16 * LOG_DEPTH;
  localparam [7:0] RESIDENCY_CORE_END = NUM_CORES;
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

  function integer index_width;
    input integer count;
    begin
      index_width = count > 2 ? $clog2(count) : 1;
    end
  endfunction

  genvar item;

  reg resp_reg;  // register access phase, zero wait states
  reg slverr_reg;
  reg [31:0] rdata_reg;
  reg wr_ok_reg;
  reg [15:0] wr_addr_reg;
  reg win_req_reg;
  reg [15:0] win_addr_reg;

  wire [15:0] addr = {s_apb_paddr[15:2], 2'b00};

  // LIVE STATE WORDS
  wire [31:0] hw_state;
  wire [NUM_SENSORS*32-1:0] sensor_value_word;
  wire [NUM_PLANES*32-1:0] zone_max_word;
  wire [PLANE_FIELD_W-1:0] hw_icc_peak;
  wire [NUM_PLANES*32-1:0] icc_state_word;

  assign hw_state[HW_THERMTRIP_BIT] = hw_thermtrip;
  assign hw_state[HW_THERM_HOT_BIT] = hw_therm_hot;
  assign hw_state[HW_PROCHOT_EXT_BIT] = hw_prochot_ext;
  assign hw_state[HW_PROCHOT_DRIVE_BIT] = hw_prochot_drive;
  assign hw_state[HW_PROCHOT_BLANK_BIT] = hw_prochot_blank;
  assign hw_state[HW_BRAKE_BIT] = hw_brake;
  assign hw_state[HW_BRAKE_RAMP_BIT] = hw_brake_ramp;
  assign hw_state[HW_ZONE_WARM_LSB-1:HW_BRAKE_RAMP_BIT+1] = {(HW_ZONE_WARM_LSB - HW_BRAKE_RAMP_BIT - 1) {1'b0}};
  assign hw_state[31:HW_VRHOT_LSB+PLANE_FIELD_W] = {(32 - HW_VRHOT_LSB - PLANE_FIELD_W) {1'b0}};

  generate
    for (item = 0; item < PLANE_FIELD_W; item = item + 1) begin : g_hw_plane
      if (item < NUM_PLANES) begin : g_present
        assign hw_state[HW_ZONE_WARM_LSB+item] = hw_zone_warm[item];
        assign hw_state[HW_VRHOT_LSB+item] = hw_vrhot[item];
        assign hw_icc_peak[item] = icc_peak[item];
      end else begin : g_absent
        assign hw_state[HW_ZONE_WARM_LSB+item] = 1'b0;
        assign hw_state[HW_VRHOT_LSB+item] = 1'b0;
        assign hw_icc_peak[item] = 1'b0;
      end
    end

    for (item = 0; item < NUM_SENSORS; item = item + 1) begin : g_sensor_value
      assign sensor_value_word[32*item+:32] = {
        12'h0,
        sensor_high[item],
        sensor_low[item],
        sensor_stale[item],
        sensor_valid[item],
        6'h0,
        sensor_value[TEMP_W*item+:TEMP_W]
      };
    end

    for (item = 0; item < NUM_PLANES; item = item + 1) begin : g_zone_max
      assign zone_max_word[32*item+:32] = {
        15'h0, zone_max_valid[item], 6'h0, zone_max[TEMP_W*item+:TEMP_W]
      };
    end

    for (item = 0; item < NUM_PLANES; item = item + 1) begin : g_icc_state
      assign icc_state_word[32*item+:32] = {
        icc_cap[RATIO_W*item+:RATIO_W],
        icc_average[IMON_W*item+:IMON_W],
        1'b0,
        icc_stale[item],
        icc_peak[item],
        icc_valid[item],
        icc_sample[IMON_W*item+:IMON_W]
      };
    end
  endgenerate

  // ADDRESS DECODE
  // Decoded in the setup phase so that pready, pslverr and prdata come from
  // flops in the access phase.
  reg map_hit;  // a register or window answers the address
  reg map_writable;
  reg map_locked;  // RWS register of a locked group
  reg map_window;
  reg [31:0] map_rdata;

  wire [CORE_INDEX_W-1:0] core_index = addr[2+:CORE_INDEX_W];
  wire [PLANE_INDEX_W-1:0] plane_index = addr[2+:PLANE_INDEX_W];
  wire [SENSOR_INDEX_W-1:0] sensor_index = addr[2+:SENSOR_INDEX_W];
  // The small build has one DROOP_EN word, so its index is held at 0.
  wire [ DROOP_INDEX_W-1:0] droop_word_index = (DROOP_WORDS > 1) ? addr[2+:DROOP_INDEX_W] :
      {DROOP_INDEX_W{1'b0}};
  wire [3:0] vf_index = addr[5:2];
  wire [5:0] leak_index = addr[7:2];

  // Residency: core n at 0x4000 + 128n.
  wire [6:0] residency_core = addr[13:7];

  always @* begin
    map_hit = 1'b1;
    map_writable = 1'b0;
    map_locked = 1'b0;
    map_window = 1'b0;
    map_rdata = 32'h0;

    case (addr)
      // CONTROL
      ADDR_ID: map_rdata = KPU_ID_VALUE;
      ADDR_BUILD: map_rdata = BUILD_VALUE;
      ADDR_COMMIT: begin
        map_writable = 1'b1;
        map_rdata = {31'h0, pending};
      end
      ADDR_LOCK: begin
        map_writable = 1'b1;
        map_rdata = {{(32 - LOCK_GROUPS) {1'b0}}, lock};
      end
      ADDR_STATUS: begin
        map_writable = 1'b1;
        map_rdata = {{(32 - STATUS_W) {1'b0}}, status};
      end
      ADDR_IRQ_EN: begin
        map_writable = 1'b1;
        map_rdata = {{(32 - STATUS_W) {1'b0}}, irq_en};
      end
      ADDR_TIMEBASE: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_TIMEBASE];
        map_rdata = timebase_shadow;
      end
      ADDR_USEC_LO: map_rdata = usec_lo;
      ADDR_USEC_HI: map_rdata = usec_hi_latched;
      ADDR_HW_STATE: map_rdata = hw_state | {hw_icc_peak, {HW_STATE_ICC_PEAK_LSB{1'b0}}};

      // PIN UNIT
      ADDR_PIN_CTRL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_PIN];
        map_rdata = pin_ctrl_shadow;
      end
      ADDR_PROCHOT_FILTER: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_PIN];
        map_rdata = prochot_filter_shadow;
      end
      ADDR_VRHOT_FILTER: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_PIN];
        map_rdata = vrhot_filter_shadow;
      end
      ADDR_PROCHOT_SETTLE: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_PIN];
        map_rdata = prochot_settle_shadow;
      end
      ADDR_BRAKE_CTRL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_PIN];
        map_rdata = brake_ctrl_shadow;
      end
      ADDR_BRAKE_FILTER: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_PIN];
        map_rdata = brake_filter_shadow;
      end
      ADDR_BRAKE_CAP: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_PIN];
        map_rdata = brake_cap_shadow;
      end
      ADDR_BRAKE_RAMP: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_PIN];
        map_rdata = brake_ramp_shadow;
      end

      // SENSOR UNIT
      ADDR_THERM_CTRL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_SENSOR];
        map_rdata = therm_ctrl_shadow;
      end
      ADDR_THERM_T0: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_SENSOR];
        map_rdata = therm_t0_shadow;
      end
      ADDR_THERM_T1: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_SENSOR];
        map_rdata = therm_t1_shadow;
      end
      ADDR_THERM_TRIP: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_SENSOR];
        map_rdata = therm_trip_shadow;
      end
      ADDR_SENSOR_RANGE: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_SENSOR];
        map_rdata = sensor_range_shadow;
      end
      ADDR_SENSOR_STALE: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_SENSOR];
        map_rdata = sensor_stale_shadow;
      end
      ADDR_STALE_STS0: begin
        map_writable = 1'b1;
        map_rdata = stale_sts[31:0];
      end
      ADDR_STALE_STS1: begin
        map_writable = 1'b1;
        map_rdata = stale_sts[63:32];
      end
      ADDR_LOW_STS0: begin
        map_writable = 1'b1;
        map_rdata = low_sts[31:0];
      end
      ADDR_LOW_STS1: begin
        map_writable = 1'b1;
        map_rdata = low_sts[63:32];
      end
      ADDR_HIGH_STS0: begin
        map_writable = 1'b1;
        map_rdata = high_sts[31:0];
      end
      ADDR_HIGH_STS1: begin
        map_writable = 1'b1;
        map_rdata = high_sts[63:32];
      end
      ADDR_CHIP_MAX: map_rdata = {15'h0, chip_max_valid, 6'h0, chip_max};

      // DROOP UNIT
      ADDR_DROOP_CTRL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_DROOP];
        map_rdata = droop_ctrl_shadow;
      end
      ADDR_DROOP_CAP: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_DROOP];
        map_rdata = droop_cap_shadow;
      end

      // RESOLVER
      ADDR_CAP_PROCHOT: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_RESOLVE];
        map_rdata = cap_prochot_shadow;
      end
      ADDR_CAP_VRHOT: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_RESOLVE];
        map_rdata = cap_vrhot_shadow;
      end
      ADDR_CAP_THERMAL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_RESOLVE];
        map_rdata = cap_thermal_shadow;
      end
      ADDR_RESOLVE_CTRL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_RESOLVE];
        map_rdata = resolve_ctrl_shadow;
      end
      ADDR_DUTY_CTRL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_RESOLVE];
        map_rdata = duty_ctrl_shadow;
      end
      ADDR_CAP_CURRENT: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_RESOLVE];
        map_rdata = cap_current_shadow;
      end

      // DVFS
      ADDR_DVFS_HOLD: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_DVFS];
        map_rdata = dvfs_hold_shadow;
      end
      ADDR_DVFS_TIMEOUT: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_DVFS];
        map_rdata = dvfs_timeout_shadow;
      end

      // POWER
      ADDR_PWR_WEIGHT: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = pwr_weight_shadow;
      end
      ADDR_PWR_CTRL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = pwr_ctrl_shadow;
      end
      ADDR_LEAK_GRID: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = leak_grid_shadow;
      end
      ADDR_PL_SUSTAINED: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = pl_sustained_shadow;
      end
      ADDR_PL_BURST: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = pl_burst_shadow;
      end
      ADDR_TEMP_TARGET: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = temp_target_shadow;
      end
      ADDR_GAIN_SUSTAINED: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = gain_sustained_shadow;
      end
      ADDR_GAIN_BURST: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = gain_burst_shadow;
      end
      ADDR_GAIN_TEMP: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = gain_temp_shadow;
      end
      ADDR_LOOP_MARGIN: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = loop_margin_shadow;
      end
      ADDR_PWR_SHORT: map_rdata = {{(32 - POWER_W) {1'b0}}, pwr_short};
      ADDR_PWR_LONG: map_rdata = {{(32 - POWER_W) {1'b0}}, pwr_long};
      ADDR_CHIP_BUDGET: map_rdata = chip_budget;

      // TELEMETRY
      ADDR_TELEM_CTRL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_TELEM];
        map_rdata = telem_ctrl_shadow;
      end
      ADDR_LOG_STATUS:  map_rdata = log_status;
      ADDR_LOG_DROPPED: map_rdata = {16'h0, log_dropped};

      // CURRENT LIMITER
      ADDR_ICC_CTRL: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = icc_ctrl_shadow;
      end
      ADDR_ICC_PEAK: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = icc_peak_shadow;
      end
      ADDR_ICC_SUSTAINED: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = icc_sustained_shadow;
      end
      ADDR_ICC_STALE: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = icc_stale_shadow;
      end
      ADDR_GAIN_CURRENT: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = gain_current_shadow;
      end
      ADDR_ICC_LOOP: begin
        map_writable = 1'b1;
        map_locked = lock[LOCK_POWER];
        map_rdata = icc_loop_shadow;
      end

      default: begin
        map_hit = 1'b0;

        // INDEXED REGISTERS
        if (addr >= ADDR_SENSOR_TRIM && addr < TRIM_END) begin
          map_hit = 1'b1;
          map_writable = 1'b1;
          map_locked = lock[LOCK_SENSOR];
          map_rdata = trim_shadow[32*sensor_index+:32];
        end
        if (addr >= ADDR_SENSOR_VALUE && addr < SENSOR_VALUE_END) begin
          map_hit   = 1'b1;
          map_rdata = sensor_value_word[32*sensor_index+:32];
        end
        if (addr >= ADDR_ZONE_MAX && addr < ZONE_MAX_END) begin
          map_hit   = 1'b1;
          map_rdata = zone_max_word[32*plane_index+:32];
        end
        if (addr >= ADDR_DROOP_EN && addr < DROOP_EN_END) begin
          map_hit = 1'b1;
          map_writable = 1'b1;
          map_locked = lock[LOCK_DROOP];
          map_rdata = droop_en_shadow[32*droop_word_index+:32];
        end
        if (addr >= ADDR_VF_POINT && addr < VF_POINT_END) begin
          map_hit = 1'b1;
          map_writable = 1'b1;
          map_locked = lock[LOCK_DVFS];
          map_rdata = vf_point_shadow[32*vf_index+:32];
        end
        if (addr >= ADDR_PLANE_STATE && addr < PLANE_STATE_END) begin
          map_hit   = 1'b1;
          map_rdata = plane_state[32*plane_index+:32];
        end
        if (addr >= ADDR_ICC_STATE && addr < ICC_STATE_END) begin
          map_hit   = 1'b1;
          map_rdata = icc_state_word[32*plane_index+:32];
        end
        if (addr >= ADDR_LEAK_TABLE && addr < LEAK_TABLE_END) begin
          map_hit = 1'b1;
          map_writable = 1'b1;
          map_locked = lock[LOCK_POWER];
          map_rdata = leak_table_shadow[32*leak_index+:32];
        end
        if (addr >= ADDR_SW_CAP && addr < SW_CAP_END) begin
          map_hit = 1'b1;
          map_writable = 1'b1;
          map_locked = lock[LOCK_RESOLVE];
          map_rdata = sw_cap_shadow[32*core_index+:32];
        end
        if (addr >= ADDR_CORE_ALLOC && addr < CORE_ALLOC_END) begin
          map_hit = 1'b1;
          map_writable = 1'b1;
          map_locked = lock[LOCK_POWER];
          map_rdata = core_alloc_shadow[32*core_index+:32];
        end

        // WINDOWS
        // Residency reads for absent cores answer an error here without a
        // window request. The telemetry unit answers for the slots.
        if (addr >= ADDR_RESIDENCY && addr < RESIDENCY_END) begin
          map_hit = {1'b0, residency_core} < RESIDENCY_CORE_END;
          map_window = 1'b1;
        end
        if (addr >= ADDR_EVENT_LOG && addr < EVENT_LOG_END) begin
          map_hit = 1'b1;
          map_window = 1'b1;
        end
      end
    endcase
  end

  // TRANSFER CONTROL
  // A transfer is decoded in the first cycle with psel high and nothing
  // pending. That is the setup phase, except for an access phase whose
  // setup fell in reset, which then takes one wait state.
  wire decode = s_apb_psel && !resp_reg && !win_req_reg;
  wire map_error = !map_hit || (s_apb_pwrite && (!map_writable || map_locked));
  wire window_read = map_window && !map_error;
  wire win_done = win_req_reg && win_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_reg <= 1'b0;
      slverr_reg <= 1'b0;
      rdata_reg <= 32'h0;
      wr_ok_reg <= 1'b0;
      wr_addr_reg <= 16'h0;
      win_req_reg <= 1'b0;
      win_addr_reg <= 16'h0;
    end else begin
      resp_reg   <= decode && !window_read;
      slverr_reg <= decode && map_error;
      rdata_reg  <= decode && !s_apb_pwrite && !map_error ? map_rdata : 32'h0;
      wr_ok_reg  <= decode && s_apb_pwrite && !map_error;

      if (decode) begin
        wr_addr_reg <= addr;
      end

      if (decode && window_read) begin
        win_req_reg  <= 1'b1;
        win_addr_reg <= addr;
      end else if (win_done) begin
        win_req_reg <= 1'b0;
      end
    end
  end

  assign usec_lo_read = decode && !s_apb_pwrite && addr == ADDR_USEC_LO;

  // WRITE PORT
  assign wr_en = wr_ok_reg && s_apb_psel && s_apb_penable;
  assign wr_addr = wr_addr_reg;
  assign wr_data = s_apb_pwdata;
  assign wr_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // APB OUTPUTS
  // Gated with rst_n so that nothing completes while reset is low.
  assign s_apb_pready = rst_n && (resp_reg || win_done);
  assign s_apb_pslverr = rst_n && (slverr_reg || (win_done && win_err));
  assign s_apb_prdata = !rst_n ? 32'h0 : win_done ? win_rdata : rdata_reg;

  assign win_req = win_req_reg;
  assign win_addr = win_addr_reg;

endmodule
