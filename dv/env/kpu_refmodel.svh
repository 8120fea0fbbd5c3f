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
  logic                         thermtrip_n;
  logic [KPU_MAX_PLANES-1:0]    vrhot_n_i;
  logic [KPU_MAX_SENSORS*10-1:0] sensor_code;
  logic [KPU_MAX_SENSORS-1:0]   sensor_toggle;
  logic [KPU_MAX_CORES*8-1:0]   m_clk_ratio;
  logic [KPU_MAX_CORES-1:0]     core_clk_en;
  logic [KPU_MAX_CORES-1:0]     core_skip;
} kpu_port_sample;

class kpu_refmodel;

  int num_cores;
  int num_planes;
  int num_sensors;
  int cores_per_plane;
  int sensors_per_zone;

  bit synced;       // a reset has been seen, so every state below is known
  bit config_lost;  // a commit may have happened unseen

  // REGISTER COPIES
  bit [31:0] shadow[bit [15:0]];
  bit [31:0] active[bit [15:0]];
  bit [31:0] wmask[bit [15:0]];
  bit        pending;
  bit        status_commit;
  bit [15:0] irq_en;
  int unsigned commits;

  // DECODED ACTIVE FIELDS
  int tick_cycles;
  bit prochot_in_en, prochot_out_en, prochot_force;
  bit [KPU_MAX_PLANES-1:0] vrhot_en;
  int prochot_assert_w, prochot_deassert_w;
  int vrhot_assert_w, vrhot_deassert_w;
  int settle;
  bit trip_en, loss_trip_en;
  int t0, h0, t1, h1, trip_level, range_low, range_high, stale_ticks;
  int trim[];
  int cap_prochot_ratio, cap_prochot_duty;
  int cap_vrhot_ratio, cap_vrhot_duty;
  int cap_thermal_ratio, cap_thermal_duty;
  int dwell, hyst, slot_cycles;
  int trip_ratio;
  int sw_ratio[], sw_duty[];

  // TIMEBASE
  int tick_count;

  // PROCHOT_N
  bit p_sync1, p_sync2, p_filt;
  int p_count;
  bit blank_on;
  int blank_count;
  bit oe;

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

  function new(int num_cores, int num_planes, int num_sensors);
    this.num_cores = num_cores;
    this.num_planes = num_planes;
    this.num_sensors = num_sensors;
    cores_per_plane = num_cores / num_planes;
    sensors_per_zone = num_sensors / num_planes;
    trim = new[num_sensors];
    sw_ratio = new[num_cores];
    sw_duty = new[num_cores];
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
    build_map();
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
    for (int n = 0; n < num_cores; n++) add_reg(reg_sw_cap(n), 32'h0000_3FFF, {18'd0, 6'd32, 8'd255});
  endfunction

  function void reset_config();
    build_map();
    active = shadow;
    decode_active(1'b1);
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
    if (at_reset || vf_monotone()) trip_ratio = active[reg_vf_point(0)][15:8];
    for (int n = 0; n < num_cores; n++) begin
      sw_ratio[n] = active[reg_sw_cap(n)][7:0];
      sw_duty[n] = duty_clamp(active[reg_sw_cap(n)][13:8]);
    end
  endfunction

  // RESET
  function void reset_state();
    reset_config();
    tick_count = 0;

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
    synced = 1'b1;
    config_lost = 1'b0;
  endfunction

  // APB WRITES
  function bit apb_write_done(input kpu_port_sample s);
    return s.psel === 1'b1 && s.penable === 1'b1 && s.pready === 1'b1 &&
           s.pwrite === 1'b1 && s.pslverr === 1'b0;
  endfunction

  static function bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function bit commit_observable();
    return irq_en == 16'h0001 && !status_commit;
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

    if (s.rst_n !== 1'b1) begin
      reset_state();
      return;
    end
    if (!synced) return;

    // TIMEBASE
    tick = (tick_count + 1 >= tick_cycles);
    tick_count = tick ? 0 : tick_count + 1;

    // SOURCE STATES OF THIS CYCLE
    ext = prochot_in_en && (p_filt || blank_on || oe);
    for (int z = 0; z < num_planes; z++) begin
      vr_active[z] = v_filt[z] && vrhot_en[z];
      thermal[z] = zone_warm[z] || hot;
    end

    // RESOLVER
    for (int c = 0; c < num_cores; c++) begin
      int z;
      int tr;
      int td;
      z = c / cores_per_plane;

      ratio_out[c] = d_ratio[c];
      en_out[c] = bit_reverse(5'((c + next_slot()) % 32)) < duty_out[c];
      duty_out[c] = d_duty[c];

      raise_rule(t_ratio[c], hyst, d_ratio[c], r_count[c], r_low[c]);
      raise_rule(t_duty[c], 0, d_duty[c], u_count[c], u_low[c]);

      tr = sw_ratio[c];
      td = sw_duty[c];
      if (ext) begin
        tr = min2(tr, cap_prochot_ratio);
        td = min2(td, cap_prochot_duty);
      end
      if (vr_active[z]) begin
        tr = min2(tr, cap_vrhot_ratio);
        td = min2(td, cap_vrhot_duty);
      end
      if (thermal[z]) begin
        tr = min2(tr, cap_thermal_ratio);
        td = min2(td, cap_thermal_duty);
      end
      if (trip) begin
        tr = min2(tr, trip_ratio);
        td = 0;
      end
      t_ratio[c] = tr;
      t_duty[c] = td;
    end

    // SLOT COUNTER
    if (slot_count + 1 >= slot_cycles) begin
      slot = (slot + 1) % 32;
      slot_count = 0;
    end else begin
      slot_count++;
    end

    // PROCHOT_N DRIVE AND TRIP OUTPUT
    oe_next = prochot_out_en && (hot || prochot_force);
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
    // The filter is held released while the input is off, so enabling the
    // input never finds a stale asserted state.
    if (!prochot_in_en) begin
      p_filt = 1'b0;
      p_count = 0;
    end
    oe = oe_next;
    p_sync2 = p_sync1;
    p_sync1 = s.prochot_n_i;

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
      rel0 = (t0 > h0) ? t0 - h0 : 0;
      rel1 = (t1 > h1) ? t1 - h1 : 0;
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
            if (value[i] >= t0) any_t0 = 1'b1;
            if (value[i] >= rel0) any_h0 = 1'b1;
            if (value[i] >= t1) any_t1 = 1'b1;
            if (value[i] >= rel1) any_h1 = 1'b1;
            if (value[i] >= trip_level) hot_count++;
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
      valid[i] = sampled[i] && !stale[i] && tv >= range_low;
      value[i] = (tv > range_high) ? 1023 : tv;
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
      if (addr == REG_IRQ_EN) irq_en = (irq_en & ~mask[15:0]) | (data[15:0] & mask[15:0]);
    end
    if (commit_now) begin
      active = shadow;
      decode_active(1'b0);
      pending = 1'b0;
      status_commit = 1'b1;
      commits++;
    end
    if (apb_write_done(s)) begin
      if (addr == REG_COMMIT && data[0] && s.pstrb[0]) pending = 1'b1;
      if (wmask.exists(addr)) begin
        mask &= wmask[addr];
        shadow[addr] = (shadow[addr] & ~mask) | (data & mask);
      end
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
