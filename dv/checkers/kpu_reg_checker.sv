// Bound assertions of the register unit.
module kpu_reg_checker #(
    parameter int NUM_CORES   = 128,
    parameter int NUM_PLANES  = 8,
    parameter int NUM_SENSORS = 64
) (
    input logic clk,
    input logic rst_n,

    // APB4 register bus
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [15:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        irq,

    // timebase and control state
    input logic        tick,
    input logic        interval,
    input logic        commit,
    input logic [63:0] usec,
    input logic        pending,
    input logic [ 7:0] lock,
    input logic [19:0] status,
    input logic [19:0] irq_en,
    input logic [19:0] sts_set,

    // windows
    input logic        win_req,
    input logic [15:0] win_addr,
    input logic        win_ready,

    // active copies
    input logic cfg_prochot_in_en,
    input logic cfg_prochot_out_en,
    input logic cfg_prochot_force,
    input logic [NUM_PLANES-1:0] cfg_vrhot_en,
    input logic [15:0] cfg_prochot_assert_width,
    input logic [15:0] cfg_prochot_deassert_width,
    input logic [15:0] cfg_vrhot_assert_width,
    input logic [15:0] cfg_vrhot_deassert_width,
    input logic [15:0] cfg_prochot_settle,
    input logic [15:0] cfg_brake_assert_width,
    input logic [15:0] cfg_brake_deassert_width,
    input logic cfg_brake_en,
    input logic [7:0] cfg_brake_ratio,
    input logic [5:0] cfg_brake_duty,
    input logic brake_ratio_lowered,
    input logic brake_duty_lowered,
    input logic [9:0] cfg_ramp_period,
    input logic [7:0] cfg_ramp_step,
    input logic [5:0] cfg_ramp_duty_step,
    input logic cfg_trip_en,
    input logic cfg_loss_trip_en,
    input logic [9:0] cfg_t0,
    input logic [9:0] cfg_h0,
    input logic [9:0] cfg_t1,
    input logic [9:0] cfg_h1,
    input logic [9:0] cfg_trip,
    input logic [9:0] cfg_range_low,
    input logic [9:0] cfg_range_high,
    input logic [15:0] cfg_stale_ticks,
    input logic [NUM_SENSORS*8-1:0] cfg_trim,
    input logic [5:0] cfg_droop_light,
    input logic [5:0] cfg_droop_heavy,
    input logic [15:0] cfg_droop_quiet,
    input logic [7:0] cfg_droop_ratio,
    input logic [NUM_CORES-1:0] cfg_droop_en,
    input logic [7:0] cfg_prochot_ratio,
    input logic [5:0] cfg_prochot_duty,
    input logic [7:0] cfg_vrhot_ratio,
    input logic [5:0] cfg_vrhot_duty,
    input logic [7:0] cfg_thermal_ratio,
    input logic [5:0] cfg_thermal_duty,
    input logic [15:0] cfg_dwell,
    input logic [7:0] cfg_hyst,
    input logic [5:0] cfg_slot_cycles,
    input logic [NUM_CORES*8-1:0] cfg_sw_ratio,
    input logic [NUM_CORES*6-1:0] cfg_sw_duty,
    input logic [7:0] cfg_current_ratio,
    input logic [5:0] cfg_current_duty,
    input logic [127:0] cfg_vf_vid,
    input logic [127:0] cfg_vf_ratio,
    input logic [15:0] cfg_dvfs_hold,
    input logic [15:0] cfg_dvfs_timeout,
    input logic [31:0] cfg_pwr_weight,
    input logic [3:0] cfg_short_shift,
    input logic [3:0] cfg_long_shift,
    input logic [2:0] cfg_loop_en,
    input logic cfg_alloc_en,
    input logic [9:0] cfg_leak_temp_base,
    input logic [3:0] cfg_leak_temp_shift,
    input logic [7:0] cfg_leak_vid_base,
    input logic [3:0] cfg_leak_vid_shift,
    input logic [23:0] cfg_pl_sustained,
    input logic [23:0] cfg_pl_burst,
    input logic [9:0] cfg_temp_target,
    input logic [47:0] cfg_kp,
    input logic [47:0] cfg_ki,
    input logic [15:0] cfg_loop_margin,
    input logic [1023:0] cfg_leak_table,
    input logic [NUM_CORES*8-1:0] cfg_core_min,
    input logic [NUM_CORES*8-1:0] cfg_core_max,
    input logic [NUM_CORES*8-1:0] cfg_core_weight,
    input logic [NUM_CORES*2-1:0] cfg_core_class,
    input logic [NUM_PLANES-1:0] cfg_icc_en,
    input logic [3:0] cfg_icc_shift,
    input logic cfg_icc_loop_en,
    input logic [9:0] cfg_icc_limit,
    input logic [9:0] cfg_icc_hyst,
    input logic [9:0] cfg_icc_sustained,
    input logic [15:0] cfg_icc_stale,
    input logic [15:0] cfg_icc_kp,
    input logic [15:0] cfg_icc_ki,
    input logic [7:0] cfg_icc_backoff,
    input logic cfg_residency_en,
    input logic cfg_log_en,
    input logic [9:0] cfg_tick_cycles,
    input logic [9:0] cfg_interval_ticks,

    // shadow copies
    input logic [31:0] timebase_shadow,
    input logic [31:0] pin_ctrl_shadow,
    input logic [31:0] prochot_filter_shadow,
    input logic [31:0] vrhot_filter_shadow,
    input logic [31:0] prochot_settle_shadow,
    input logic [31:0] brake_ctrl_shadow,
    input logic [31:0] brake_filter_shadow,
    input logic [31:0] brake_cap_shadow,
    input logic [31:0] brake_ramp_shadow,
    input logic [31:0] therm_ctrl_shadow,
    input logic [31:0] therm_t0_shadow,
    input logic [31:0] therm_t1_shadow,
    input logic [31:0] therm_trip_shadow,
    input logic [31:0] sensor_range_shadow,
    input logic [31:0] sensor_stale_shadow,
    input logic [31:0] droop_ctrl_shadow,
    input logic [31:0] droop_cap_shadow,
    input logic [31:0] cap_prochot_shadow,
    input logic [31:0] cap_vrhot_shadow,
    input logic [31:0] cap_thermal_shadow,
    input logic [31:0] resolve_ctrl_shadow,
    input logic [31:0] duty_ctrl_shadow,
    input logic [31:0] dvfs_hold_shadow,
    input logic [31:0] dvfs_timeout_shadow,
    input logic [31:0] pwr_weight_shadow,
    input logic [31:0] pwr_ctrl_shadow,
    input logic [31:0] leak_grid_shadow,
    input logic [31:0] pl_sustained_shadow,
    input logic [31:0] pl_burst_shadow,
    input logic [31:0] temp_target_shadow,
    input logic [31:0] gain_sustained_shadow,
    input logic [31:0] gain_burst_shadow,
    input logic [31:0] gain_temp_shadow,
    input logic [31:0] loop_margin_shadow,
    input logic [31:0] telem_ctrl_shadow,
    input logic [31:0] cap_current_shadow,
    input logic [31:0] icc_ctrl_shadow,
    input logic [31:0] icc_peak_shadow,
    input logic [31:0] icc_sustained_shadow,
    input logic [31:0] icc_stale_shadow,
    input logic [31:0] gain_current_shadow,
    input logic [31:0] icc_loop_shadow,
    input logic [NUM_SENSORS*32-1:0] trim_shadow,
    input logic [((NUM_CORES+31)/32)*32-1:0] droop_en_shadow,
    input logic [16*32-1:0] vf_point_shadow,
    input logic [64*32-1:0] leak_table_shadow,
    input logic [NUM_CORES*32-1:0] sw_cap_shadow,
    input logic [NUM_CORES*32-1:0] core_alloc_shadow
);

  `include "kpu_defs.vh"

  genvar item;

  // ACCESS PHASES
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire done = access && s_apb_pready;
  wire write_ok = done && s_apb_pwrite && !s_apb_pslverr;
  wire window_addr = s_apb_paddr >= ADDR_RESIDENCY && s_apb_paddr < ADDR_EVENT_LOG + 16'h0400;
  wire commit_write = write_ok && {s_apb_paddr[15:2], 2'b00} == ADDR_COMMIT &&
      s_apb_pstrb[0] && s_apb_pwdata[0];

  wire [19:0] sts_hw_set = {sts_set[19:1], 1'b0};

  localparam logic [31:0] ICC_CTRL_DEFINED = 32'h0001_0F00 | ((32'h1 << NUM_PLANES) - 32'h1);

  // Lock group of an RWS register, or -1 for every other address.
  function automatic int rws_group(input logic [15:0] byte_addr);
    logic [15:0] a;
    a = {byte_addr[15:2], 2'b00};
    if (a == ADDR_TIMEBASE) return LOCK_TIMEBASE;
    if (a >= ADDR_PIN_CTRL && a <= ADDR_BRAKE_RAMP) return LOCK_PIN;
    if (a >= ADDR_THERM_CTRL && a <= ADDR_SENSOR_STALE) return LOCK_SENSOR;
    if (a >= ADDR_SENSOR_TRIM && a < ADDR_SENSOR_TRIM + 4 * NUM_SENSORS) return LOCK_SENSOR;
    if (a == ADDR_DROOP_CTRL || a == ADDR_DROOP_CAP) return LOCK_DROOP;
    if (a >= ADDR_DROOP_EN && a < ADDR_DROOP_EN + 4 * ((NUM_CORES + 31) / 32)) return LOCK_DROOP;
    if (a >= ADDR_CAP_PROCHOT && a <= ADDR_DUTY_CTRL) return LOCK_RESOLVE;
    if (a == ADDR_CAP_CURRENT) return LOCK_RESOLVE;
    if (a >= ADDR_SW_CAP && a < ADDR_SW_CAP + 4 * NUM_CORES) return LOCK_RESOLVE;
    if (a >= ADDR_VF_POINT && a <= ADDR_DVFS_TIMEOUT) return LOCK_DVFS;
    if (a >= ADDR_PWR_WEIGHT && a <= ADDR_LOOP_MARGIN && a != 16'h090C && a != 16'h091C)
      return LOCK_POWER;
    if (a >= ADDR_LEAK_TABLE && a < ADDR_LEAK_TABLE + 4 * LEAK_POINTS) return LOCK_POWER;
    if (a >= ADDR_CORE_ALLOC && a < ADDR_CORE_ALLOC + 4 * NUM_CORES) return LOCK_POWER;
    if (a >= ADDR_ICC_CTRL && a <= ADDR_ICC_LOOP) return LOCK_POWER;
    if (a == ADDR_TELEM_CTRL) return LOCK_TELEM;
    return -1;
  endfunction

  wire [3:0] write_group = 4'(rws_group(s_apb_paddr));
  wire locked_write = s_apb_pwrite && rws_group(s_apb_paddr) >= 0 && lock[write_group[2:0]];

  // Verible splits sampled-value calls over many lines, so the properties
  // below are laid out by hand.
  // verilog_format: off

  // APB PROTOCOL
  a_reset_quiet : assert property (@(posedge clk)
      !rst_n |-> !s_apb_pready && !s_apb_pslverr && s_apb_prdata == 32'h0)
    else $error("APB response while rst_n is low");

  a_pready_in_access : assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pready |-> access)
    else $error("pready outside an access phase");

  a_pslverr_with_pready : assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> s_apb_pready)
    else $error("pslverr without pready");

  a_prdata_on_read : assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_prdata != 32'h0 |-> done && !s_apb_pwrite)
    else $error("prdata not zero outside a completing read");

  a_zero_wait : assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && setup && !window_addr |=> s_apb_pready)
    else $error("register access took a wait state");

  a_outputs_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_apb_pready, s_apb_pslverr, s_apb_prdata, irq, tick, interval, commit}))
    else $error("unknown value on a register unit output");

  // WINDOWS
  a_win_req_in_read : assert property (@(posedge clk) disable iff (!rst_n)
      win_req |-> access && !s_apb_pwrite)
    else $error("window request outside a read access");

  a_win_req_held : assert property (@(posedge clk) disable iff (!rst_n)
      win_req && !win_ready |=> win_req && $stable(win_addr))
    else $error("window request dropped before win_ready");

  // REGISTER STATE
  a_shadow_only_by_write : assert property (@(posedge clk) disable iff (!rst_n)
      !write_ok |=> $stable({
        timebase_shadow, pin_ctrl_shadow, prochot_filter_shadow, vrhot_filter_shadow,
        prochot_settle_shadow, brake_ctrl_shadow, brake_filter_shadow, brake_cap_shadow,
        brake_ramp_shadow, therm_ctrl_shadow, therm_t0_shadow, therm_t1_shadow, therm_trip_shadow,
        sensor_range_shadow, sensor_stale_shadow, droop_ctrl_shadow, droop_cap_shadow,
        cap_prochot_shadow, cap_vrhot_shadow, cap_thermal_shadow, resolve_ctrl_shadow,
        duty_ctrl_shadow, dvfs_hold_shadow, dvfs_timeout_shadow, pwr_weight_shadow, pwr_ctrl_shadow,
        leak_grid_shadow, pl_sustained_shadow, pl_burst_shadow, temp_target_shadow,
        gain_sustained_shadow, gain_burst_shadow, gain_temp_shadow, loop_margin_shadow,
        telem_ctrl_shadow, trim_shadow, droop_en_shadow, vf_point_shadow, leak_table_shadow,
        sw_cap_shadow, core_alloc_shadow, cap_current_shadow, icc_ctrl_shadow, icc_peak_shadow,
        icc_sustained_shadow, icc_stale_shadow, gain_current_shadow, icc_loop_shadow
      }))
    else $error("shadow copy changed without a completed write");

  a_error_changes_nothing : assert property (@(posedge clk) disable iff (!rst_n)
      done && s_apb_pwrite && s_apb_pslverr |=>
        $stable(lock) && $stable(irq_en) && !$rose(pending))
    else $error("refused write changed state");

  a_locked_write_refused : assert property (@(posedge clk) disable iff (!rst_n)
      done && locked_write |-> s_apb_pslverr)
    else $error("write to a locked group was not refused");

  a_lock_sticky : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (lock & $past(lock)) == $past(lock))
    else $error("LOCK bit cleared");

  a_active_only_at_commit : assert property (@(posedge clk) disable iff (!rst_n)
      !commit |=> $stable({
        cfg_prochot_in_en, cfg_prochot_out_en, cfg_prochot_force, cfg_vrhot_en,
        cfg_prochot_assert_width, cfg_prochot_deassert_width, cfg_vrhot_assert_width,
        cfg_vrhot_deassert_width, cfg_prochot_settle, cfg_brake_assert_width,
        cfg_brake_deassert_width, cfg_brake_en, cfg_brake_ratio, cfg_brake_duty, cfg_ramp_period,
        cfg_ramp_step, cfg_ramp_duty_step, cfg_trip_en, cfg_loss_trip_en, cfg_t0, cfg_h0,
        cfg_t1, cfg_h1, cfg_trip, cfg_range_low, cfg_range_high, cfg_stale_ticks, cfg_trim,
        cfg_droop_light, cfg_droop_heavy, cfg_droop_quiet, cfg_droop_ratio, cfg_droop_en,
        cfg_prochot_ratio, cfg_prochot_duty, cfg_vrhot_ratio, cfg_vrhot_duty, cfg_thermal_ratio,
        cfg_thermal_duty, cfg_dwell, cfg_hyst, cfg_slot_cycles, cfg_sw_ratio, cfg_sw_duty, cfg_vf_vid,
        cfg_vf_ratio, cfg_dvfs_hold, cfg_dvfs_timeout, cfg_pwr_weight, cfg_short_shift,
        cfg_long_shift, cfg_loop_en, cfg_alloc_en, cfg_leak_temp_base, cfg_leak_temp_shift,
        cfg_leak_vid_base, cfg_leak_vid_shift, cfg_pl_sustained, cfg_pl_burst, cfg_temp_target,
        cfg_kp, cfg_ki, cfg_loop_margin, cfg_leak_table, cfg_core_min, cfg_core_max, cfg_core_weight,
        cfg_core_class, cfg_residency_en, cfg_log_en, cfg_tick_cycles, cfg_interval_ticks,
        cfg_current_ratio, cfg_current_duty, cfg_icc_en, cfg_icc_shift, cfg_icc_loop_en,
        cfg_icc_limit, cfg_icc_hyst, cfg_icc_sustained, cfg_icc_stale, cfg_icc_kp, cfg_icc_ki,
        cfg_icc_backoff
      }))
    else $error("active copy changed outside the commit cycle");

  // COMMIT LOADS THE SHADOWS
  a_commit_timebase : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> cfg_tick_cycles == $past(timebase_shadow[9:0])
              && cfg_interval_ticks == $past(timebase_shadow[25:16]))
    else $error("TIMEBASE not loaded at commit");

  a_commit_pin_ctrl : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> {cfg_prochot_force, cfg_prochot_out_en, cfg_prochot_in_en} == $past(pin_ctrl_shadow[2:0])
              && cfg_vrhot_en == $past(pin_ctrl_shadow[8+:NUM_PLANES]))
    else $error("PIN_CTRL not loaded at commit");

  a_commit_brake : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> cfg_brake_en == $past(brake_ctrl_shadow[0])
              && {cfg_brake_deassert_width, cfg_brake_assert_width} == $past(brake_filter_shadow)
              && {cfg_brake_duty, cfg_brake_ratio} == $past(brake_cap_shadow[13:0])
              && {cfg_ramp_duty_step, cfg_ramp_step, cfg_ramp_period}
                 == $past({brake_ramp_shadow[29:16], brake_ramp_shadow[9:0]}))
    else $error("brake registers not loaded at commit");

  // A BRAKE_CAP field is lowered when its shadow, the duty clamped to 32,
  // is below the active copy in the commit cycle.
  a_brake_lowered : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> brake_ratio_lowered == ($past(commit) && $past(brake_cap_shadow[7:0] < cfg_brake_ratio))
            && brake_duty_lowered == ($past(commit) && $past(
                 ((brake_cap_shadow[13:8] > 6'd32) ? 6'd32 : brake_cap_shadow[13:8]) <
                 ((cfg_brake_duty > 6'd32) ? 6'd32 : cfg_brake_duty))))
    else $error("BRAKE_CAP lowered flags disagree with the commit");

  a_commit_therm_t0 : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> cfg_t0 == $past(therm_t0_shadow[9:0])
              && cfg_h0 == $past(therm_t0_shadow[25:16]))
    else $error("THERM_T0 not loaded at commit");

  a_commit_cap_prochot : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> cfg_prochot_ratio == $past(cap_prochot_shadow[7:0])
              && cfg_prochot_duty == $past(cap_prochot_shadow[13:8]))
    else $error("CAP_PROCHOT not loaded at commit");

  a_commit_cap_current : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> {cfg_current_duty, cfg_current_ratio} == $past(cap_current_shadow[13:0]))
    else $error("CAP_CURRENT not loaded at commit");

  a_commit_icc : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> cfg_icc_en == $past(icc_ctrl_shadow[NUM_PLANES-1:0])
              && cfg_icc_shift == $past(icc_ctrl_shadow[11:8])
              && cfg_icc_loop_en == $past(icc_ctrl_shadow[16])
              && {cfg_icc_hyst, cfg_icc_limit} == $past({icc_peak_shadow[25:16], icc_peak_shadow[9:0]})
              && cfg_icc_sustained == $past(icc_sustained_shadow[9:0])
              && cfg_icc_stale == $past(icc_stale_shadow[15:0])
              && {cfg_icc_ki, cfg_icc_kp} == $past(gain_current_shadow)
              && cfg_icc_backoff == $past(icc_loop_shadow[7:0]))
    else $error("current limiter registers not loaded at commit");

  // SHIFT is clamped on the write, so neither copy leaves 2 to 4.
  a_icc_shift_range : assert property (@(posedge clk) disable iff (!rst_n)
      icc_ctrl_shadow[11:8] inside {[ICC_SHIFT_MIN:ICC_SHIFT_MAX]}
      && cfg_icc_shift inside {[ICC_SHIFT_MIN:ICC_SHIFT_MAX]})
    else $error("ICC_CTRL.SHIFT outside its accepted range");

  // EN bits of absent planes are not defined and read 0.
  a_icc_ctrl_defined : assert property (@(posedge clk) disable iff (!rst_n)
      (icc_ctrl_shadow & ~ICC_CTRL_DEFINED) == 32'h0)
    else $error("ICC_CTRL holds an undefined bit");

  a_commit_gains : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> cfg_kp == $past({gain_temp_shadow[15:0], gain_burst_shadow[15:0], gain_sustained_shadow[15:0]})
              && cfg_ki == $past({gain_temp_shadow[31:16], gain_burst_shadow[31:16], gain_sustained_shadow[31:16]}))
    else $error("GAIN registers not loaded at commit");

  a_commit_droop_en : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> cfg_droop_en == $past(droop_en_shadow[NUM_CORES-1:0]))
    else $error("DROOP_EN not loaded at commit");

  for (item = 0; item < NUM_CORES; item++) begin : g_core
    a_commit_sw_cap : assert property (@(posedge clk) disable iff (!rst_n)
        commit |=> cfg_sw_ratio[8*item+:8] == $past(sw_cap_shadow[32*item+:8])
                && cfg_sw_duty[6*item+:6] == $past(sw_cap_shadow[32*item+8+:6]))
      else $error("SW_CAP[%0d] not loaded at commit", item);

    a_commit_core_alloc : assert property (@(posedge clk) disable iff (!rst_n)
        commit |=> {cfg_core_class[2*item+:2], cfg_core_weight[8*item+:8],
                    cfg_core_max[8*item+:8], cfg_core_min[8*item+:8]}
                   == $past(core_alloc_shadow[32*item+:26]))
      else $error("CORE_ALLOC[%0d] not loaded at commit", item);
  end

  for (item = 0; item < 16; item++) begin : g_vf_point
    a_commit_vf_point : assert property (@(posedge clk) disable iff (!rst_n)
        commit |=> {cfg_vf_ratio[8*item+:8], cfg_vf_vid[8*item+:8]} == $past(vf_point_shadow[32*item+:16]))
      else $error("VF_POINT[%0d] not loaded at commit", item);
  end

  // TIMEBASE AND COMMIT
  a_interval_on_tick : assert property (@(posedge clk) disable iff (!rst_n)
      interval |-> tick)
    else $error("interval without tick");

  a_commit_on_interval : assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> interval && pending)
    else $error("commit outside a pending interval");

  a_commit_at_first_interval : assert property (@(posedge clk) disable iff (!rst_n)
      interval && pending |-> commit)
    else $error("pending commit missed an interval");

  // The cycle counter restarts at 0 after a tick, so a tick follows a tick
  // only while the limit in force is 0 or 1.
  a_tick_spacing : assert property (@(posedge clk) disable iff (!rst_n)
      tick |=> tick == (cfg_tick_cycles <= 10'd1))
    else $error("tick spacing does not follow TICK_CYCLES");

  a_pending_clears : assert property (@(posedge clk) disable iff (!rst_n)
      commit && !commit_write |=> !pending)
    else $error("PENDING still set after the commit");

  a_pending_sets : assert property (@(posedge clk) disable iff (!rst_n)
      commit_write |=> pending)
    else $error("COMMIT write did not set PENDING");

  a_commit_done : assert property (@(posedge clk) disable iff (!rst_n)
      commit |=> status[STS_COMMIT_DONE])
    else $error("COMMIT_DONE not set by the commit");

  a_usec_counts_ticks : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> usec == $past(usec) + $past(tick))
    else $error("microsecond counter did not follow tick");

  // STATUS AND INTERRUPT
  a_status_set_wins : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (status & $past(sts_hw_set)) == $past(sts_hw_set))
    else $error("hardware status set lost");

  a_irq_registered_or : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> irq == |$past(status & irq_en))
    else $error("irq is not the registered OR of STATUS and IRQ_EN");

  // verilog_format: on

endmodule

bind kpu_reg kpu_reg_checker #(
    .NUM_CORES  (NUM_CORES),
    .NUM_PLANES (NUM_PLANES),
    .NUM_SENSORS(NUM_SENSORS)
) u_kpu_reg_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .s_apb_psel                (s_apb_psel),
    .s_apb_penable             (s_apb_penable),
    .s_apb_pwrite              (s_apb_pwrite),
    .s_apb_paddr               (s_apb_paddr),
    .s_apb_pwdata              (s_apb_pwdata),
    .s_apb_pstrb               (s_apb_pstrb),
    .s_apb_prdata              (s_apb_prdata),
    .s_apb_pready              (s_apb_pready),
    .s_apb_pslverr             (s_apb_pslverr),
    .irq                       (irq),
    .tick                      (tick),
    .interval                  (interval),
    .commit                    (commit),
    .usec                      (usec),
    .pending                   (pending),
    .lock                      (lock),
    .status                    (status),
    .irq_en                    (irq_en),
    .sts_set                   (sts_set),
    .win_req                   (win_req),
    .win_addr                  (win_addr),
    .win_ready                 (win_ready),
    .cfg_prochot_in_en         (cfg_prochot_in_en),
    .cfg_prochot_out_en        (cfg_prochot_out_en),
    .cfg_prochot_force         (cfg_prochot_force),
    .cfg_vrhot_en              (cfg_vrhot_en),
    .cfg_prochot_assert_width  (cfg_prochot_assert_width),
    .cfg_prochot_deassert_width(cfg_prochot_deassert_width),
    .cfg_vrhot_assert_width    (cfg_vrhot_assert_width),
    .cfg_vrhot_deassert_width  (cfg_vrhot_deassert_width),
    .cfg_prochot_settle        (cfg_prochot_settle),
    .cfg_brake_assert_width    (cfg_brake_assert_width),
    .cfg_brake_deassert_width  (cfg_brake_deassert_width),
    .cfg_brake_en              (cfg_brake_en),
    .cfg_brake_ratio           (cfg_brake_ratio),
    .cfg_brake_duty            (cfg_brake_duty),
    .brake_ratio_lowered       (brake_ratio_lowered),
    .brake_duty_lowered        (brake_duty_lowered),
    .cfg_ramp_period           (cfg_ramp_period),
    .cfg_ramp_step             (cfg_ramp_step),
    .cfg_ramp_duty_step        (cfg_ramp_duty_step),
    .cfg_trip_en               (cfg_trip_en),
    .cfg_loss_trip_en          (cfg_loss_trip_en),
    .cfg_t0                    (cfg_t0),
    .cfg_h0                    (cfg_h0),
    .cfg_t1                    (cfg_t1),
    .cfg_h1                    (cfg_h1),
    .cfg_trip                  (cfg_trip),
    .cfg_range_low             (cfg_range_low),
    .cfg_range_high            (cfg_range_high),
    .cfg_stale_ticks           (cfg_stale_ticks),
    .cfg_trim                  (cfg_trim),
    .cfg_droop_light           (cfg_droop_light),
    .cfg_droop_heavy           (cfg_droop_heavy),
    .cfg_droop_quiet           (cfg_droop_quiet),
    .cfg_droop_ratio           (cfg_droop_ratio),
    .cfg_droop_en              (cfg_droop_en),
    .cfg_prochot_ratio         (cfg_prochot_ratio),
    .cfg_prochot_duty          (cfg_prochot_duty),
    .cfg_vrhot_ratio           (cfg_vrhot_ratio),
    .cfg_vrhot_duty            (cfg_vrhot_duty),
    .cfg_thermal_ratio         (cfg_thermal_ratio),
    .cfg_thermal_duty          (cfg_thermal_duty),
    .cfg_dwell                 (cfg_dwell),
    .cfg_hyst                  (cfg_hyst),
    .cfg_slot_cycles           (cfg_slot_cycles),
    .cfg_sw_ratio              (cfg_sw_ratio),
    .cfg_sw_duty               (cfg_sw_duty),
    .cfg_current_ratio         (cfg_current_ratio),
    .cfg_current_duty          (cfg_current_duty),
    .cfg_vf_vid                (cfg_vf_vid),
    .cfg_vf_ratio              (cfg_vf_ratio),
    .cfg_dvfs_hold             (cfg_dvfs_hold),
    .cfg_dvfs_timeout          (cfg_dvfs_timeout),
    .cfg_pwr_weight            (cfg_pwr_weight),
    .cfg_short_shift           (cfg_short_shift),
    .cfg_long_shift            (cfg_long_shift),
    .cfg_loop_en               (cfg_loop_en),
    .cfg_alloc_en              (cfg_alloc_en),
    .cfg_leak_temp_base        (cfg_leak_temp_base),
    .cfg_leak_temp_shift       (cfg_leak_temp_shift),
    .cfg_leak_vid_base         (cfg_leak_vid_base),
    .cfg_leak_vid_shift        (cfg_leak_vid_shift),
    .cfg_pl_sustained          (cfg_pl_sustained),
    .cfg_pl_burst              (cfg_pl_burst),
    .cfg_temp_target           (cfg_temp_target),
    .cfg_kp                    (cfg_kp),
    .cfg_ki                    (cfg_ki),
    .cfg_loop_margin           (cfg_loop_margin),
    .cfg_leak_table            (cfg_leak_table),
    .cfg_core_min              (cfg_core_min),
    .cfg_core_max              (cfg_core_max),
    .cfg_core_weight           (cfg_core_weight),
    .cfg_core_class            (cfg_core_class),
    .cfg_icc_en                (cfg_icc_en),
    .cfg_icc_shift             (cfg_icc_shift),
    .cfg_icc_loop_en           (cfg_icc_loop_en),
    .cfg_icc_limit             (cfg_icc_limit),
    .cfg_icc_hyst              (cfg_icc_hyst),
    .cfg_icc_sustained         (cfg_icc_sustained),
    .cfg_icc_stale             (cfg_icc_stale),
    .cfg_icc_kp                (cfg_icc_kp),
    .cfg_icc_ki                (cfg_icc_ki),
    .cfg_icc_backoff           (cfg_icc_backoff),
    .cfg_residency_en          (cfg_residency_en),
    .cfg_log_en                (cfg_log_en),
    .cfg_tick_cycles           (cfg_tick_cycles),
    .cfg_interval_ticks        (cfg_interval_ticks),
    .timebase_shadow           (timebase_shadow),
    .pin_ctrl_shadow           (pin_ctrl_shadow),
    .prochot_filter_shadow     (prochot_filter_shadow),
    .vrhot_filter_shadow       (vrhot_filter_shadow),
    .prochot_settle_shadow     (prochot_settle_shadow),
    .brake_ctrl_shadow         (brake_ctrl_shadow),
    .brake_filter_shadow       (brake_filter_shadow),
    .brake_cap_shadow          (brake_cap_shadow),
    .brake_ramp_shadow         (brake_ramp_shadow),
    .therm_ctrl_shadow         (therm_ctrl_shadow),
    .therm_t0_shadow           (therm_t0_shadow),
    .therm_t1_shadow           (therm_t1_shadow),
    .therm_trip_shadow         (therm_trip_shadow),
    .sensor_range_shadow       (sensor_range_shadow),
    .sensor_stale_shadow       (sensor_stale_shadow),
    .droop_ctrl_shadow         (droop_ctrl_shadow),
    .droop_cap_shadow          (droop_cap_shadow),
    .cap_prochot_shadow        (cap_prochot_shadow),
    .cap_vrhot_shadow          (cap_vrhot_shadow),
    .cap_thermal_shadow        (cap_thermal_shadow),
    .resolve_ctrl_shadow       (resolve_ctrl_shadow),
    .duty_ctrl_shadow          (duty_ctrl_shadow),
    .dvfs_hold_shadow          (dvfs_hold_shadow),
    .dvfs_timeout_shadow       (dvfs_timeout_shadow),
    .pwr_weight_shadow         (pwr_weight_shadow),
    .pwr_ctrl_shadow           (pwr_ctrl_shadow),
    .leak_grid_shadow          (leak_grid_shadow),
    .pl_sustained_shadow       (pl_sustained_shadow),
    .pl_burst_shadow           (pl_burst_shadow),
    .temp_target_shadow        (temp_target_shadow),
    .gain_sustained_shadow     (gain_sustained_shadow),
    .gain_burst_shadow         (gain_burst_shadow),
    .gain_temp_shadow          (gain_temp_shadow),
    .loop_margin_shadow        (loop_margin_shadow),
    .telem_ctrl_shadow         (telem_ctrl_shadow),
    .cap_current_shadow        (cap_current_shadow),
    .icc_ctrl_shadow           (icc_ctrl_shadow),
    .icc_peak_shadow           (icc_peak_shadow),
    .icc_sustained_shadow      (icc_sustained_shadow),
    .icc_stale_shadow          (icc_stale_shadow),
    .gain_current_shadow       (gain_current_shadow),
    .icc_loop_shadow           (icc_loop_shadow),
    .trim_shadow               (trim_shadow),
    .droop_en_shadow           (droop_en_shadow),
    .vf_point_shadow           (vf_point_shadow),
    .leak_table_shadow         (leak_table_shadow),
    .sw_cap_shadow             (sw_cap_shadow),
    .core_alloc_shadow         (core_alloc_shadow)
);
