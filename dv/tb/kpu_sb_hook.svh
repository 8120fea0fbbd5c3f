  // SCOREBOARD HOOK
  // The model tracks every test from the first reset; comparisons are on only
  // in tests that call sb_start, and +SCOREBOARD=off keeps them off.
  kpu_scoreboard sb = new(NUM_CORES, NUM_PLANES, NUM_SENSORS);

  // Units whose outputs the top still ties to neutral values are modelled as
  // absent. +DROOP_UNIT=0|1 and +DVFS_UNIT=0|1 override the build's setting.
  localparam bit DROOP_IN_BUILD = 1'b1;
  localparam bit DVFS_IN_BUILD = 1'b1;

  // The large build registers the plane need once more on its way to the
  // sequencer.
`ifdef KPU_SMALL
  localparam int NEED_LAG = 3;
`else
  localparam int NEED_LAG = 4;
`endif

  // The power model repeats each tick's loop run with the usable sum and the
  // unheld cores that this model forms two cycles later, and gives this
  // model the commits that the interrupt does not show.
  initial begin
    tb_top.pwr_model.hold_source = sb.model;
    sb.power = tb_top.pwr_model;
  end

  final begin
    tb_info($sformatf("lock model: %0d writes to LOCK and grouped registers compared, %0d mismatches",
                      sb.model.lock_compares, sb.model.lock_mismatches));
    if (tb_top.pwr_model.hold_loop_ticks != 0)
      tb_info($sformatf("hold state: %0d of %0d ticks with a loop enabled left uncertain",
                        tb_top.pwr_model.hold_unsure_ticks, tb_top.pwr_model.hold_loop_ticks));
    if (sb.model.pcap_unsure_switches != 0)
      tb_info($sformatf("power caps: %0d switches after a budget left uncertain by the hold state taken without a compare",
                        sb.model.pcap_unsure_switches));
  end

  initial begin
    int on;
    sb.model.droop_unit = DROOP_IN_BUILD;
    sb.model.dvfs_unit = DVFS_IN_BUILD;
    sb.model.need_lag = NEED_LAG;
    sb.model.gate_lag = NEED_LAG - 1;
    if ($value$plusargs("DROOP_UNIT=%d", on)) sb.model.droop_unit = on != 0;
    if ($value$plusargs("DVFS_UNIT=%d", on)) sb.model.dvfs_unit = on != 0;
  end

  always @(posedge clk) begin
    kpu_port_sample s;
    s.rst_n = rst_n;
    s.psel = apb.psel;
    s.penable = apb.penable;
    s.pwrite = apb.pwrite;
    s.paddr = apb.paddr;
    s.pwdata = apb.pwdata;
    s.pstrb = apb.pstrb;
    s.pready = apb.pready;
    s.pslverr = apb.pslverr;
    s.irq = irq;
    s.prochot_n_i = prochot_n_i;
    s.prochot_n_oe = prochot_n_oe;
    s.pwrbrk_n_i = pwrbrk_n_i;
    s.thermtrip_n = thermtrip_n;
    s.vrhot_n_i = '1;
    s.vrhot_n_i[NUM_PLANES-1:0] = vrhot_n_i;
    s.sensor_code = '0;
    s.sensor_code[NUM_SENSORS*10-1:0] = sensor_code;
    s.sensor_toggle = '0;
    s.sensor_toggle[NUM_SENSORS-1:0] = sensor_toggle;
    s.m_clk_ratio = '0;
    s.m_clk_ratio[NUM_CORES*8-1:0] = m_clk_ratio;
    s.core_clk_en = '0;
    s.core_clk_en[NUM_CORES-1:0] = core_clk_en;
    s.core_skip = '0;
    s.core_skip[NUM_CORES-1:0] = core_skip;
    s.m_clk_ack = '0;
    s.m_clk_ack[NUM_CORES-1:0] = m_clk_ack;
    s.droop_margin = '1;
    s.droop_margin[NUM_CORES*6-1:0] = droop_margin;
    s.m_vr_vid = '0;
    s.m_vr_vid[NUM_PLANES*8-1:0] = m_vr_vid;
    s.m_vr_req = '0;
    s.m_vr_req[NUM_PLANES-1:0] = m_vr_req;
    s.m_vr_ack = '0;
    s.m_vr_ack[NUM_PLANES-1:0] = m_vr_ack;
    s.vr_imon = '0;
    s.vr_imon[NUM_PLANES*10-1:0] = vr_imon;
    s.vr_imon_toggle = '0;
    s.vr_imon_toggle[NUM_PLANES-1:0] = vr_imon_toggle;
    for (int z = 0; z < KPU_MAX_PLANES; z++) s.rail_vid[z] = (z < NUM_PLANES) ? u_vr.vid_of(z) : 0;
    // The allocator output gives only the cycle of a cap switch; the values
    // checked come from the model's expectation. A netlist has no such net,
    // and an unknown value turns the model's timing check of the switch off.
`ifdef KPU_NETLIST
    s.power_ratio = 'x;
`else
    s.power_ratio = '1;
    s.power_ratio[NUM_CORES*8-1:0] = dut.power_ratio;
`endif
    sb.sample(s, cycle);
  end

  task automatic sb_start();
    string mode;
    if ($value$plusargs("SCOREBOARD=%s", mode) && mode == "off") begin
      tb_info("scoreboard comparisons switched off by plusarg");
      return;
    end
    sb.start();
  endtask

  // Lets the model run past the last stimulus before its counts are read.
  task automatic sb_finish(input string test);
    repeat (4) @(posedge clk);
    sb.report(test);
    sb.stop();
  endtask
