  // CURRENT LIMITER AT THE TOP
  localparam int ICC_TICK = 100;
  localparam int ICC_TOP_RATIO = 16 + 15 * 15;  // point 15 of the table below
  localparam int ICC_CAP_RATIO = 40;
  localparam int ICC_CAP_DUTY = 8;
  localparam int ICC_LIMIT = 500;
  localparam int ICC_LOW_CODE = 200;
  localparam int ICC_HIGH_CODE = 600;
  localparam int ICC_PEAK_BOUND = 10;  // toggle to the ratio of every core of the plane
  localparam bit [31:0] ICC_STATE_COMPARED = 32'hFF00_3FFF;  // all but AVERAGE

  task automatic icc_vf_table();
    for (int i = 0; i < 16; i++)
      reg_write(reg_vf_point(i), {16'd0, 8'(16 + 15 * i), 8'(8'h40 + 8 * i)});
  endtask

  task automatic icc_commit();
    reg_commit();
    reg_write(REG_STATUS, 32'h1);
  endtask

  function automatic bit icc_plane_at(input int z, input int ratio);
    for (int c = z * CORES_PER_PLANE; c < (z + 1) * CORES_PER_PLANE; c++)
      if (m_clk_ratio[c*8+:8] !== 8'(ratio)) return 1'b0;
    return 1'b1;
  endfunction

  task automatic icc_wait_plane(input int z, input int ratio, input int limit, input string why,
                                output int waited);
    waited = 0;
    while (!icc_plane_at(z, ratio) && waited <= limit) begin
      @(negedge clk);
      waited++;
    end
    tb_check(icc_plane_at(z, ratio),
             $sformatf("%s: plane %0d not at ratio %0d after %0d cycles", why, z, ratio, limit));
  endtask

  // ICC_STATE, HW_STATE.ICC_PEAK and STATUS bits 17 to 19 against the model,
  // read where none of them moves. The average moves at every run, so it
  // may take the model's value from before or after the read.
  task automatic icc_check_state(input int z, input string why);
    bit [31:0] data, expected, earlier;
    wait_cycles(4);
    earlier = sb.model.icc_state_word(z);
    reg_read(reg_icc_state(z), data);
    wait_cycles(4);
    expected = sb.model.icc_state_word(z);
    tb_check((data & ICC_STATE_COMPARED) == (expected & ICC_STATE_COMPARED),
             $sformatf("%s: ICC_STATE[%0d] 0x%08h, model 0x%08h (AVERAGE apart)", why, z,
                       data, expected));
    tb_check(data[23:14] == earlier[23:14] || data[23:14] == expected[23:14],
             $sformatf("%s: ICC_STATE[%0d].AVERAGE %0d, model %0d before the read and %0d after",
                       why, z, data[23:14], earlier[23:14], expected[23:14]));
    reg_read(REG_HW_STATE, data);
    tb_check(data[31:24] == sb.model.icc_hw_state(),
             $sformatf("%s: HW_STATE.ICC_PEAK 0x%02h, model 0x%02h", why, data[31:24],
                       sb.model.icc_hw_state()));
    reg_read(REG_STATUS, data);
    tb_check(data[19:17] == sb.model.icc_status(),
             $sformatf("%s: STATUS bits 19 to 17 %03b, model %03b", why, data[19:17],
                       sb.model.icc_status()));
  endtask

  // ICC_PEAK_TRIP
  // A sample at or above LIMIT on plane 0 caps its cores at CAP_CURRENT
  // within the bound, the scoreboard compares every cycle of the trip and
  // the release with the model, and a plane whose regulator stops reporting
  // is capped as an own limit once it is stale.
  task automatic icc_peak_trip();
    longint unsigned sent;
    int waited;

    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, {16'd1, 16'(ICC_TICK)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd100});
    icc_vf_table();
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon_force(z, ICC_LOW_CODE);
      imon_set_period(z, 300 + 37 * z, 0.3);
    end
    reg_write(REG_CAP_CURRENT, {18'd0, 6'(ICC_CAP_DUTY), 8'(ICC_CAP_RATIO)});
    reg_write(REG_ICC_PEAK, {6'd0, 10'd16, 6'd0, 10'(ICC_LIMIT)});
    reg_write(REG_ICC_STALE, 32'd40);
    reg_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'd4, 8'((1 << NUM_PLANES) - 1)});
    icc_commit();
    icc_wait_plane(0, ICC_TOP_RATIO, 40000, "boot to the top point", waited);
    icc_wait_plane(NUM_PLANES - 1, ICC_TOP_RATIO, 4000, "boot to the top point", waited);
    icc_check_state(0, "before the trip");
    reg_write(REG_STATUS, 32'h000E_0000);

    // TRIP
    imon_force(0, ICC_HIGH_CODE);
    imon_send(0, ICC_HIGH_CODE);
    sent = cycle;
    icc_wait_plane(0, ICC_CAP_RATIO, 40, "peak trip", waited);
    tb_check(cycle - sent <= ICC_PEAK_BOUND,
             $sformatf("peak trip: plane 0 capped %0d cycles after the toggle, bound %0d",
                       cycle - sent, ICC_PEAK_BOUND));
    tb_check(icc_plane_at(1, ICC_TOP_RATIO), "peak trip: plane 1 left the top point");
    wait_cycles(2000);
    icc_check_state(0, "during the trip");

    // RELEASE
    imon_force(0, ICC_LOW_CODE);
    imon_send(0, ICC_LOW_CODE);
    icc_wait_plane(0, ICC_TOP_RATIO, 4000, "release", waited);
    wait_cycles(500);
    icc_check_state(0, "after the release");

    // STALE PLANE
    imon_set_period(NUM_PLANES - 1, 0, 0.0);
    icc_wait_plane(NUM_PLANES - 1, ICC_CAP_RATIO, 45 * ICC_TICK, "stale plane", waited);
    wait_cycles(500);
    icc_check_state(NUM_PLANES - 1, "stale plane");
    imon_set_period(NUM_PLANES - 1, 333, 0.6);
    icc_wait_plane(NUM_PLANES - 1, ICC_TOP_RATIO, 4000, "stale plane reporting again", waited);
    icc_check_state(NUM_PLANES - 1, "stale plane reporting again");
    sb_finish("icc_peak_trip");
  endtask

  // CYCLE-EXACT OBSERVATION
  // Cycles are numbered as the scoreboard numbers its samples: a value read
  // at a rising edge, before the edge's updates, is that of cycle `cycle`.
  // A toggle first read in cycle c changed before edge 1 of its path, the
  // edge ending cycle c, so an output that takes N edges shows from c + N.
  longint icc_toggle_at[NUM_PLANES];
  bit icc_toggle_seen[NUM_PLANES];

  initial foreach (icc_toggle_seen[z]) icc_toggle_seen[z] = 1'b0;

  always @(posedge clk)
    for (int z = 0; z < NUM_PLANES; z++)
      if (vr_imon_toggle[z] !== icc_toggle_seen[z]) begin
        icc_toggle_seen[z] = vr_imon_toggle[z];
        icc_toggle_at[z] = longint'(cycle);
      end

  function automatic bit icc_plane_enables(input int z, input bit all_low);
    for (int c = z * CORES_PER_PLANE; c < (z + 1) * CORES_PER_PLANE; c++) begin
      if (all_low && core_clk_en[c] !== 1'b0) return 1'b0;
      if (!all_low && core_clk_en[c] === 1'b0) return 1'b1;
    end
    return all_low;
  endfunction

  // First cycle in which every core of plane z shows the ratio, and first
  // in which every enable is low (all_low) or any enable is low. Every core
  // outside plane z must keep the ratio and enable it had at the call.
  task automatic icc_watch(input int z, input int ratio, input bit all_low, input int limit,
                           input string why, output longint ratio_at, output longint enable_at);
    bit [NUM_CORES*8-1:0] other_ratio;
    bit [NUM_CORES-1:0] other_enable;
    bit moved;
    other_ratio = m_clk_ratio;
    other_enable = core_clk_en;
    ratio_at = -1;
    enable_at = -1;
    moved = 1'b0;
    repeat (limit) begin
      @(posedge clk);
      if (ratio_at < 0 && icc_plane_at(z, ratio)) ratio_at = longint'(cycle);
      if (enable_at < 0 && icc_plane_enables(z, all_low)) enable_at = longint'(cycle);
      for (int c = 0; c < NUM_CORES; c++)
        if (c / CORES_PER_PLANE != z && !moved &&
            (m_clk_ratio[c*8+:8] !== other_ratio[c*8+:8] || core_clk_en[c] !== other_enable[c])) begin
          moved = 1'b1;
          tb_fail($sformatf("%s: core %0d of plane %0d moved in cycle %0d", why, c,
                            c / CORES_PER_PLANE, cycle));
        end
      if (ratio_at >= 0 && enable_at >= 0) break;
    end
    tb_check(ratio_at >= 0, $sformatf("%s: plane %0d never at ratio %0d", why, z, ratio));
    tb_check(enable_at >= 0, $sformatf("%s: plane %0d enables never cut", why, z));
  endtask

  // Commit request whose boundary is returned; COMMIT_DONE is cleared after it.
  task automatic icc_commit_at(output longint boundary);
    checked_write(REG_COMMIT, 32'h1);
    boundary = regs.next_boundary(longint'(apb_drv.last_access_edge));
  endtask

  task automatic icc_commit_done(input longint boundary);
    wait_edge(boundary + 8);
    checked_write(REG_STATUS, 32'h1);
  endtask

  task automatic icc_commit_wait();
    longint boundary;
    icc_commit_at(boundary);
    icc_commit_done(boundary);
  endtask

  // A read whose setup phase is cycle `setup`.
  task automatic icc_read_in(input longint setup, input bit [15:0] addr, output bit [31:0] data);
    bit err;
    while (longint'(cycle) < setup - 1) @(posedge clk);
    apb_drv.read(addr, data, err);
    tb_check(!err && longint'(apb_drv.last_access_edge) == setup + 1,
             $sformatf("read of 0x%04h: pslverr %0b, access cycle %0d, meant for %0d", addr, err,
                       apb_drv.last_access_edge, setup + 1));
  endtask

  // ICC_PEAK_LATENCY
  // A code at or above LIMIT on one plane caps that plane's ratio and duty
  // within the bound, idle, during register writes, at a commit, during a
  // regulator handshake, during a brake ramp and during limiter and
  // allocator runs.
  localparam int ICC_LAT_TICK = 100;
  localparam int ICC_LAT_TOP = 241;  // point 15 of icc_vf_split
  localparam int ICC_LAT_MID = 100;  // SW_CAP that lowers the plane's VID

  int icc_worst_ratio;
  int icc_worst_enable;

  // Same ratios as icc_vf_table, with two VIDs, so that a lowering to
  // ICC_LAT_MID moves the regulator.
  task automatic icc_vf_split();
    for (int i = 0; i < 16; i++)
      checked_write(reg_vf_point(i), {16'd0, 8'(16 + 15 * i), 8'((i < 8) ? 8'h40 : 8'h44)});
  endtask

  task automatic icc_trip(input int z, input string why, input int back_to);
    longint ratio_at, enable_at;
    int ratio_cycles, enable_cycles, waited;
    imon_force(z, ICC_HIGH_CODE);
    imon_send(z, ICC_HIGH_CODE);
    icc_watch(z, ICC_CAP_RATIO, 1'b1, 40, why, ratio_at, enable_at);
    ratio_cycles = int'(ratio_at - icc_toggle_at[z]);
    enable_cycles = int'(enable_at - icc_toggle_at[z]);
    tb_info($sformatf("%s: plane %0d ratio after %0d cycles, enables after %0d", why, z,
                      ratio_cycles, enable_cycles));
    tb_check(ratio_cycles <= ICC_PEAK_BOUND && enable_cycles <= ICC_PEAK_BOUND,
             $sformatf("%s: plane %0d capped after %0d (ratio) and %0d (enable) cycles, bound %0d",
                       why, z, ratio_cycles, enable_cycles, ICC_PEAK_BOUND));
    if (ratio_cycles > icc_worst_ratio) icc_worst_ratio = ratio_cycles;
    if (enable_cycles > icc_worst_enable) icc_worst_enable = enable_cycles;
    wait_cycles(30);
    imon_force(z, ICC_LOW_CODE);
    imon_send(z, ICC_LOW_CODE);
    if (back_to > 0) icc_wait_plane(z, back_to, 3000, {why, ", release"}, waited);
  endtask

  task automatic icc_peak_latency();
    longint boundary, tick;
    bit [31:0] data;
    int waited, z;

    sb_start();
    icc_worst_ratio = 0;
    icc_worst_enable = 0;
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'(ICC_LAT_TICK)});
    checked_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd50});
    checked_write(REG_DVFS_HOLD, 32'd2);
    icc_vf_split();
    for (int p = 0; p < NUM_PLANES; p++) begin
      imon_set_period(p, 0, 0.0);
      imon_force(p, ICC_LOW_CODE);
      imon_send(p, ICC_LOW_CODE);
    end
    checked_write(REG_CAP_CURRENT, {18'd0, 6'd0, 8'(ICC_CAP_RATIO)});
    checked_write(REG_ICC_PEAK, {6'd0, 10'd16, 6'd0, 10'(ICC_LIMIT)});
    checked_write(REG_ICC_STALE, 32'd0);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'd4, 8'((1 << NUM_PLANES) - 1)});
    checked_write(REG_BRAKE_CAP, {18'd0, 6'd32, 8'(ICC_LAT_MID)});
    checked_write(REG_BRAKE_RAMP, {2'd0, 6'd2, 8'd40, 6'd0, 10'd1});
    icc_commit_wait();
    for (int p = 0; p < NUM_PLANES; p++)
      icc_wait_plane(p, ICC_LAT_TOP, 20000, "boot to the top point", waited);

    // IDLE
    icc_trip(0, "idle", ICC_LAT_TOP);

    // REGISTER WRITES
    z = NUM_PLANES - 1;
    fork
      repeat (20) reg_write(REG_ICC_SUSTAINED, 32'($urandom_range(1023)));
      begin
        wait_cycles(7);
        icc_trip(z, "during register writes", 0);
      end
    join
    checked_write(REG_ICC_SUSTAINED, 32'd1023);
    icc_wait_plane(z, ICC_LAT_TOP, 3000, "after register writes", waited);

    // AT A COMMIT
    // The toggle comes two cycles before the boundary, so the commit edge
    // is edge 3 of the path.
    checked_write(REG_ICC_LOOP, 32'd8);
    icc_commit_at(boundary);
    wait_edge(boundary - 3);
    icc_trip(0, "at a commit", ICC_LAT_TOP);
    checked_write(REG_STATUS, 32'h1);

    // DVFS TRANSITION
    u_vr.set_slew(40);
    for (int c = 0; c < CORES_PER_PLANE; c++)
      checked_write(reg_sw_cap(c), {18'd0, 6'd32, 8'(ICC_LAT_MID)});
    icc_commit_wait();
    waited = 0;
    while (m_vr_req[0] !== 1'b1 && waited < 20 * ICC_LAT_TICK) begin
      @(posedge clk);
      waited++;
    end
    tb_check(m_vr_req[0] === 1'b1, "no regulator lowering on plane 0");
    wait_cycles(3);
    icc_trip(0, "during a regulator handshake", 0);
    tb_check(m_vr_req[0] === 1'b1, "regulator handshake ended inside the trip");
    for (int c = 0; c < CORES_PER_PLANE; c++) checked_write(reg_sw_cap(c), {18'd0, 6'd32, 8'd255});
    icc_commit_wait();
    icc_wait_plane(0, ICC_LAT_TOP, 20000, "raise after the handshake", waited);
    u_vr.set_slew(2);

    // BRAKE RAMP
    u_pwrbrk.hold_low();
    wait_cycles(300);
    u_pwrbrk.hold_high();
    waited = 0;
    do begin
      reg_read(REG_HW_STATE, data);
      waited++;
    end while (!data[6] && waited < 100);
    tb_check(data[6], "no brake ramp after the release");
    icc_trip(z, "during a brake ramp", 0);
    waited = 0;
    do begin
      wait_cycles(50);
      reg_read(REG_HW_STATE, data);
      waited++;
    end while (data[6] && waited < 400);
    tb_check(!data[6], "brake ramp never ended");
    icc_wait_plane(z, ICC_LAT_TOP, 3000, "after the brake ramp", waited);
    checked_write(REG_STATUS, 32'h0001_0000);

    // LIMITER RUN
    // Gains of 0 leave the output at R15 until the trip's back-off lowers
    // it, and clearing LOOP_EN returns it to R15 at the next run.
    checked_write(REG_ICC_CTRL, {15'd0, 1'b1, 4'd0, 4'd4, 8'((1 << NUM_PLANES) - 1)});
    icc_commit_wait();
    tick = regs.next_boundary(longint'(cycle) + 2);
    wait_edge(tick);
    icc_trip(0, "during a limiter run", 0);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'd4, 8'((1 << NUM_PLANES) - 1)});
    icc_commit_wait();
    icc_wait_plane(0, ICC_LAT_TOP, 3000, "after the limiter run", waited);

    // ALLOCATOR RUN
    // The run starts at the power loops' report in cycle 40 after the tick.
    checked_write(REG_PWR_CTRL, {7'd0, 1'b1, 5'd0, 3'd0, 4'd0, 4'd8, 4'd4});
    icc_commit_wait();
    tick = regs.next_boundary(longint'(cycle) + 2);
    wait_edge(tick + 41);
    icc_trip(z, "during an allocator run", ICC_LAT_TOP);

    tb_measure("current peak toggle to plane ratio, worst of 7 conditions", icc_worst_ratio,
               ICC_PEAK_BOUND);
    tb_measure("current peak toggle to plane enable, worst of 7 conditions", icc_worst_enable,
               ICC_PEAK_BOUND);
    sb_finish("icc_peak_latency");
  endtask

  // ICC_HYSTERESIS
  // Samples at LIMIT - 1, LIMIT, LIMIT - HYST and one below, then a HYST
  // above LIMIT, then commits that move LIMIT and HYST across the held
  // sample, with the state change at edge 2 and the caps at edges 5 and 6.
  localparam int ICC_HYST = 16;

  task automatic icc_expect_peak(input int z, input bit peak, input string why);
    bit [31:0] data;
    wait_cycles(12);
    reg_read(REG_HW_STATE, data);
    tb_check(data[24+z] == peak, $sformatf("%s: HW_STATE.ICC_PEAK bit %0d reads %0b", why, z,
                                           data[24+z]));
    reg_read(reg_icc_state(z), data);
    tb_check(data[11] == peak, $sformatf("%s: ICC_STATE[%0d].PEAK reads %0b", why, z, data[11]));
  endtask

  task automatic icc_send_code(input int z, input int code);
    imon_force(z, code);
    imon_send(z, code);
  endtask

  task automatic icc_hysteresis();
    longint boundary, ratio_at, enable_at;
    bit [31:0] data;
    int waited, z;

    sb_start();
    z = NUM_PLANES - 1;
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'd50});
    checked_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd20});
    for (int p = 0; p < NUM_PLANES; p++) imon_set_period(p, 0, 0.0);
    icc_send_code(z, ICC_LOW_CODE);
    checked_write(REG_CAP_CURRENT, {18'd0, 6'd0, 8'd4});
    checked_write(REG_ICC_PEAK, {6'd0, 10'(ICC_HYST), 6'd0, 10'(ICC_LIMIT)});
    checked_write(REG_ICC_STALE, 32'd0);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'd4, 8'(1 << z)});
    icc_commit_wait();

    // SAMPLES AROUND THE LIMIT
    icc_send_code(z, ICC_LIMIT - 1);
    icc_expect_peak(z, 1'b0, "sample at LIMIT - 1");
    tb_check(icc_plane_at(z, BOOT_RATIO), "sample at LIMIT - 1 capped the plane");
    icc_send_code(z, ICC_LIMIT);
    icc_expect_peak(z, 1'b1, "sample at LIMIT");
    tb_check(icc_plane_at(z, 4), "sample at LIMIT did not cap the plane");
    icc_send_code(z, ICC_LIMIT - ICC_HYST);
    wait_cycles(100);
    icc_expect_peak(z, 1'b1, "sample at LIMIT - HYST");
    tb_check(icc_plane_at(z, 4), "sample at LIMIT - HYST released the plane");
    icc_send_code(z, ICC_LIMIT - ICC_HYST - 1);
    icc_expect_peak(z, 1'b0, "sample below LIMIT - HYST");
    icc_wait_plane(z, BOOT_RATIO, 200, "release below LIMIT - HYST", waited);

    // HYST ABOVE LIMIT
    // The release level saturates at 0, which no sample is below.
    checked_write(REG_ICC_PEAK, {6'd0, 10'(ICC_LIMIT + 100), 6'd0, 10'(ICC_LIMIT)});
    icc_commit_wait();
    icc_send_code(z, ICC_LIMIT + 1);
    icc_expect_peak(z, 1'b1, "HYST above LIMIT, sample above LIMIT");
    icc_send_code(z, 0);
    wait_cycles(100);
    icc_expect_peak(z, 1'b1, "HYST above LIMIT, sample 0");
    tb_check(icc_plane_at(z, 4), "HYST above LIMIT: sample 0 released the plane");

    // A commit that raises the release level above the held sample clears
    // the state at edge 2, so a read set up in cycle b + 1 still sees it.
    checked_write(REG_ICC_PEAK, {6'd0, 10'(ICC_HYST), 6'd0, 10'(ICC_LIMIT)});
    icc_commit_at(boundary);
    icc_read_in(boundary + 1, REG_HW_STATE, data);
    tb_check(data[24+z], $sformatf("release commit: peak state gone in cycle %0d, before edge 2",
                                   boundary + 1));
    icc_read_in(boundary + 3, reg_icc_state(z), data);
    tb_check(!data[11], $sformatf("release commit: peak state still set in cycle %0d",
                                  boundary + 3));
    icc_commit_done(boundary);
    icc_wait_plane(z, BOOT_RATIO, 200, "release commit", waited);

    // COMMIT LOWERING LIMIT BELOW THE HELD SAMPLE
    icc_send_code(z, 300);
    wait_cycles(20);
    checked_write(REG_ICC_PEAK, {6'd0, 10'(ICC_HYST), 6'd0, 10'd299});
    icc_commit_at(boundary);
    fork
      icc_watch(z, 4, 1'b1, int'(boundary - longint'(cycle)) + 30, "LIMIT commit", ratio_at,
                enable_at);
      begin
        icc_read_in(boundary + 1, REG_HW_STATE, data);
        tb_check(!data[24+z], $sformatf("LIMIT commit: peak state set in cycle %0d, before edge 2",
                                        boundary + 1));
        icc_read_in(boundary + 3, REG_HW_STATE, data);
        tb_check(data[24+z], $sformatf("LIMIT commit: peak state clear in cycle %0d",
                                       boundary + 3));
      end
    join
    tb_check(ratio_at == boundary + 5 && enable_at == boundary + 6,
             $sformatf("LIMIT commit at cycle %0d: ratio capped in cycle %0d, enables in %0d, expected %0d and %0d",
                       boundary, ratio_at, enable_at, boundary + 5, boundary + 6));
    icc_commit_done(boundary);
    icc_check_state(z, "after the LIMIT commit");
    sb_finish("icc_hysteresis");
  endtask

  // ICC_STALE
  // From reset with every regulator silent: nothing is capped while EN is
  // clear, the stale flags rise after ICC_STALE ticks with STATUS, irq and
  // event 0x62, an enabled plane fails safe in the stated cycle, a sample
  // ends the stale state, and each plane enabled alone is capped alone.
  localparam int ICC_RESET_TICK = 425;
  localparam int ICC_RESET_STALE = 8;

  task automatic icc_stale();
    longint flag_at, ratio_at, enable_at, boundary;
    bit [31:0] data;
    bit irq_seen[2];
    int waited, z;

    sb_start();
    z = NUM_PLANES - 1;
    for (int p = 0; p < NUM_PLANES; p++) begin
      imon_set_period(p, 0, 0.0);
      imon_force(p, ICC_LOW_CODE);
    end
    // Timebase cycle 0 is the cycle that ends at the first edge with rst_n
    // high, and the stale count reaches ICC_STALE at the end of tick
    // ICC_STALE, in cycle ICC_STALE * TICK_CYCLES - 1.
    flag_at = regs.reset_edge + ICC_RESET_STALE * ICC_RESET_TICK + 1;
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_CAP_CURRENT, {18'd0, 6'd0, 8'd4});
    checked_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'd4, 8'(1 << z)});
    icc_commit_wait();
    checked_write(REG_IRQ_EN, 32'h0004_0000);

    // NOTHING CAPPED BEFORE THE STALE FLAG
    tb_check(longint'(cycle) < flag_at - 40, "setup ran past the stale flag");
    wait_edge(flag_at - 20);
    for (int p = 0; p < NUM_PLANES; p++)
      tb_check(icc_plane_at(p, BOOT_RATIO) && icc_plane_enables(p, 1'b0) == 1'b0,
               $sformatf("plane %0d capped before its stale flag", p));
    fork
      icc_watch(z, 4, 1'b1, 40, "stale plane", ratio_at, enable_at);
      begin
        icc_read_in(flag_at - 1, reg_icc_state(0), data);
        tb_check(!data[12] && !data[10] && data[9:0] == 0,
                 $sformatf("ICC_STATE[0] 0x%08h in cycle %0d, before the stale flag", data,
                           flag_at - 1));
        icc_read_in(flag_at + 1, REG_STATUS, data);
        tb_check(data[STS_ICC_STALE], $sformatf("STATUS.ICC_STALE clear in cycle %0d", flag_at + 1));
      end
      begin
        wait_edge(flag_at + 1);
        irq_seen[0] = irq;
        @(posedge clk);
        irq_seen[1] = irq;
      end
    join
    tb_check(ratio_at == flag_at + 3 && enable_at == flag_at + 4,
             $sformatf("stale plane %0d capped in cycles %0d (ratio) and %0d (enable), expected %0d and %0d",
                       z, ratio_at, enable_at, flag_at + 3, flag_at + 4));
    tb_check(irq_seen[0] === 1'b0 && irq_seen[1] === 1'b1,
             $sformatf("irq %0b in cycle %0d and %0b in cycle %0d, expected 0 then 1", irq_seen[0],
                       flag_at + 1, irq_seen[1], flag_at + 2));
    for (int p = 0; p < NUM_PLANES - 1; p++)
      tb_check(icc_plane_at(p, BOOT_RATIO), $sformatf("stale plane %0d capped with EN clear", p));
    for (int p = 0; p < NUM_PLANES; p++) icc_check_state(p, "stale after reset");
    tlm_check_log("stale after reset");
    checked_write(REG_STATUS, 32'h0004_0000);
    wait_cycles(2);
    tb_check(!irq, "irq still high after STATUS.ICC_STALE was cleared");
    checked_write(REG_IRQ_EN, 32'h1);

    // A SAMPLE ENDS THE STALE STATE
    imon_send(z, ICC_LOW_CODE);
    icc_watch(z, 4, 1'b1, 1, "sample on the stale plane", ratio_at, enable_at);
    icc_wait_plane(z, BOOT_RATIO, 1000, "sample on the stale plane", waited);
    icc_check_state(z, "sample on the stale plane");

    // EACH PLANE ENABLED ALONE
    // Every plane is stale again by now or will be, and ICC_STALE of 1
    // makes each one stale from the next tick on.
    checked_write(REG_ICC_STALE, 32'd1);
    checked_write(REG_ICC_CTRL, 32'h0000_0400);
    icc_commit_wait();
    wait_cycles(2 * ICC_RESET_TICK);
    for (int p = 0; p < NUM_PLANES; p++) begin
      checked_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'd4, 8'(1 << p)});
      icc_commit_at(boundary);
      icc_watch(p, 4, 1'b1, int'(boundary - longint'(cycle)) + 30, "plane enabled alone",
                ratio_at, enable_at);
      tb_check(ratio_at == boundary + 5 && enable_at == boundary + 6,
               $sformatf("EN commit of plane %0d at cycle %0d: capped in cycles %0d and %0d, expected %0d and %0d",
                         p, boundary, ratio_at, enable_at, boundary + 5, boundary + 6));
      icc_commit_done(boundary);
      checked_write(REG_ICC_CTRL, 32'h0000_0400);
      icc_commit_wait();
      icc_wait_plane(p, BOOT_RATIO, 1000, "plane disabled", waited);
    end
    tlm_check_log("planes enabled alone");
    sb_finish("icc_stale");
  endtask

  // ICC_COMMIT_LATENCY
  // The CAP_CURRENT rows (ratio at edge 4, enable at 5) on a stale plane
  // whose current peak is in force, and the LIMIT row (5 and 6) on a
  // plane with a held sample.
  task automatic icc_commit_latency();
    longint boundary, ratio_at, enable_at;
    int waited, z;

    sb_start();
    z = NUM_PLANES - 1;
    for (int p = 0; p < NUM_PLANES; p++) imon_set_period(p, 0, 0.0);
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'd50});
    checked_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd20});
    checked_write(REG_CAP_CURRENT, {18'd0, 6'd16, 8'd6});
    checked_write(REG_ICC_STALE, 32'd4);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'd4, 8'(1 << z)});
    icc_commit_wait();
    icc_wait_plane(z, 6, 1000, "stale plane", waited);

    // CAP_CURRENT ROWS
    checked_write(REG_CAP_CURRENT, {18'd0, 6'd0, 8'd4});
    icc_commit_at(boundary);
    icc_watch(z, 4, 1'b1, int'(boundary - longint'(cycle)) + 30, "CAP_CURRENT commit", ratio_at,
              enable_at);
    tb_check(ratio_at == boundary + 4 && enable_at == boundary + 5,
             $sformatf("CAP_CURRENT commit at cycle %0d: capped in cycles %0d and %0d, expected %0d and %0d",
                       boundary, ratio_at, enable_at, boundary + 4, boundary + 5));
    icc_commit_done(boundary);

    // LIMIT ROW
    // Plane 0 reports on time, so only its peak state can cap it.
    imon_force(0, 300);
    imon_set_period(0, 90, 0.4);
    wait_cycles(200);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'd4, 8'((1 << z) | 1)});
    icc_commit_wait();
    tb_check(icc_plane_at(0, BOOT_RATIO), "plane 0 capped below LIMIT");
    checked_write(REG_ICC_PEAK, {6'd0, 10'd16, 6'd0, 10'd300});
    icc_commit_at(boundary);
    icc_watch(0, 4, 1'b1, int'(boundary - longint'(cycle)) + 30, "LIMIT commit", ratio_at,
              enable_at);
    tb_check(ratio_at == boundary + 5 && enable_at == boundary + 6,
             $sformatf("LIMIT commit at cycle %0d: capped in cycles %0d and %0d, expected %0d and %0d",
                       boundary, ratio_at, enable_at, boundary + 5, boundary + 6));
    icc_commit_done(boundary);
    icc_check_state(0, "after the LIMIT commit");
    sb_finish("icc_commit_latency");
  endtask

  // ICC_LOCKS
  // The power group refuses every limiter register, the resolver group
  // refuses CAP_CURRENT, and a commit after the refused writes changes
  // nothing.
  task automatic icc_locks();
    bit [15:0] power_regs[7];
    bit [31:0] held, now_value;
    bit err;

    sb_start();
    power_regs = '{REG_ICC_CTRL, REG_ICC_PEAK, REG_ICC_SUSTAINED, REG_ICC_STALE,
                   REG_GAIN_CURRENT, REG_ICC_LOOP, REG_CAP_CURRENT};
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'd50});
    foreach (power_regs[i]) checked_write(power_regs[i], $urandom() & 32'h0000_3F0F);
    checked_write(REG_ICC_STALE, 32'd0);
    icc_commit_wait();

    checked_write(REG_LOCK, 32'h20);
    foreach (power_regs[i]) begin
      reg_read(power_regs[i], held);
      apb_drv.write(power_regs[i], ~held, 4'hF, err);
      void'(regs.predict_write(power_regs[i], ~held, 4'hF, longint'(apb_drv.last_access_edge)));
      reg_read(power_regs[i], now_value);
      if (power_regs[i] == REG_CAP_CURRENT) begin
        tb_check(!err && now_value != held, "CAP_CURRENT refused with only the power group locked");
        checked_write(power_regs[i], held);
      end else begin
        tb_check(err && now_value == held,
                 $sformatf("locked power group: write to 0x%04h answered pslverr %0b, 0x%08h became 0x%08h",
                           power_regs[i], err, held, now_value));
      end
    end
    checked_write(REG_LOCK, 32'h10);
    reg_read(REG_CAP_CURRENT, held);
    apb_drv.write(REG_CAP_CURRENT, ~held, 4'hF, err);
    void'(regs.predict_write(REG_CAP_CURRENT, ~held, 4'hF, longint'(apb_drv.last_access_edge)));
    reg_read(REG_CAP_CURRENT, now_value);
    tb_check(err && now_value == held,
             $sformatf("locked resolver group: CAP_CURRENT write answered pslverr %0b, 0x%08h became 0x%08h",
                       err, held, now_value));
    icc_commit_wait();
    foreach (power_regs[i]) checked_read(power_regs[i], now_value);
    wait_cycles(200);
    sb_finish("icc_locks");
  endtask

  // ICC_RESET
  // Reset in mid-peak, in mid-run and with the telemetry toggling through
  // it, each followed by limiter accesses from the first cycle after reset.
  task automatic icc_after_reset(input string why);
    bit [31:0] data;
    checked_write(REG_ICC_PEAK, {6'd0, 10'd20, 6'd0, 10'd600});
    checked_read(REG_ICC_PEAK, data);
    for (int p = 0; p < NUM_PLANES; p++) begin
      reg_read(reg_icc_state(p), data);
      tb_check(data[12:10] == 3'b000 && data[23:14] == 0 && data[31:24] == BOOT_RATIO &&
               (data[9:0] == 0 || data[10]),
               $sformatf("%s: ICC_STATE[%0d] 0x%08h", why, p, data));
      tb_check(icc_plane_at(p, BOOT_RATIO),
               $sformatf("%s: plane %0d not at the boot ratio", why, p));
    end
    reg_read(REG_HW_STATE, data);
    tb_check(data[31:24] == 0, $sformatf("%s: HW_STATE 0x%08h", why, data));
    reg_read(REG_STATUS, data);
    tb_check(data[19:17] == 0, $sformatf("%s: STATUS 0x%08h", why, data));
  endtask

  task automatic icc_reset_setup();
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'd40});
    checked_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd20});
    checked_write(REG_CAP_CURRENT, {18'd0, 6'd0, 8'd4});
    checked_write(REG_ICC_PEAK, {6'd0, 10'd16, 6'd0, 10'(ICC_LIMIT)});
    checked_write(REG_GAIN_CURRENT, {16'd64, 16'd256});
    checked_write(REG_ICC_SUSTAINED, 32'd100);
    checked_write(REG_ICC_STALE, 32'd0);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b1, 4'd0, 4'd4, 8'((1 << NUM_PLANES) - 1)});
    icc_commit_wait();
  endtask

  task automatic icc_reset();
    longint tick;
    int waited;

    sb_start();
    for (int p = 0; p < NUM_PLANES; p++) imon_set_period(p, 0, 0.0);
    icc_reset_setup();

    // MID-PEAK
    icc_send_code(0, ICC_HIGH_CODE);
    icc_wait_plane(0, 4, 20, "trip before reset", waited);
    wait_cycles(5);
    do_reset(3);
    icc_after_reset("reset in mid-peak");
    icc_check_state(0, "reset in mid-peak");

    // MID-RUN
    icc_reset_setup();
    icc_send_code(0, 200);
    wait_cycles(200);
    tick = regs.next_boundary(longint'(cycle) + 2);
    wait_edge(tick + 4);
    do_reset(2);
    icc_after_reset("reset in mid-run");
    icc_check_state(0, "reset in mid-run");

    // TELEMETRY TOGGLING THROUGH RESET
    icc_reset_setup();
    for (int p = 0; p < NUM_PLANES; p++) begin
      imon_force(p, 100 + 50 * p);
      imon_set_period(p, 64, 0.1 * p);
    end
    wait_cycles(300);
    do_reset(40);
    icc_after_reset("reset with telemetry toggling");
    wait_cycles(300);
    for (int p = 0; p < NUM_PLANES; p++) icc_check_state(p, "telemetry after reset");
    sb_finish("icc_reset");
  endtask

  // ICC_TELEMETRY
  // Residency slots 10 and 11, the limiter's events with their plane index,
  // STATUS bits 17 and 18 through IRQ_EN, HW_STATE, ICC_STATE and ID.
  task automatic icc_telemetry();
    longint unsigned value;
    bit [31:0] data;
    bit seen[3];
    int waited, z;

    sb_start();
    z = NUM_PLANES - 1;
    reg_read(REG_ID, data);
    tb_check(data == 32'h4B50_0003 && data[15:0] == 16'd3,
             $sformatf("ID 0x%08h, revision 3 expected", data));
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'd50});
    checked_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd20});
    for (int i = 0; i < 16; i++)
      checked_write(reg_vf_point(i), {16'd0, 8'(16 + 15 * i), 8'h40});
    u_sensors.send_all(300);
    u_sensors.set_periodic_all(TLM_SENSOR_PERIOD);
    for (int p = 0; p < NUM_PLANES; p++) begin
      imon_force(p, 150);
      imon_set_period(p, 200 + 10 * p, 0.3);
    end
    imon_set_period(z, 0, 0.0);
    icc_send_code(z, ICC_LOW_CODE);
    checked_write(REG_CAP_CURRENT, {18'd0, 6'd16, 8'(ICC_CAP_RATIO)});
    checked_write(REG_ICC_PEAK, {6'd0, 10'd16, 6'd0, 10'(ICC_LIMIT)});
    checked_write(REG_ICC_STALE, 32'd20);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b1, 4'd0, 4'd4, 8'(1 << z)});
    icc_commit_wait();
    wait_cycles(500);
    tlm_check_log("before the peak");

    // PEAK ON THE LAST PLANE
    // Gains of 0 leave the loop's output where the trip's back-off puts it,
    // BACKOFF below the applied ratio, so the current source holds the
    // plane there after the release.
    icc_send_code(z, ICC_HIGH_CODE);
    wait_cycles(400);
    for (int p = 0; p < NUM_PLANES; p++) icc_check_state(p, "peak on the last plane");
    icc_send_code(z, ICC_LOW_CODE);
    icc_wait_plane(z, ICC_TOP_RATIO - 8, 2000, "back-off after the release", waited);
    wait_cycles(300);
    tlm_check_log("peak and release");

    // STALE LAST PLANE
    wait_cycles(25 * 50);
    icc_check_state(z, "stale last plane");
    tlm_check_log("stale last plane");

    // STATUS AND INTERRUPTS
    reg_read(REG_STATUS, data);
    tb_check(data[18:17] == 2'b11, $sformatf("STATUS 0x%08h, bits 18 and 17 expected set", data));
    for (int b = 0; b < 2; b++) begin
      checked_write(REG_IRQ_EN, 32'(1 << (17 + b)));
      wait_cycles(2);
      seen[0] = irq;
      checked_write(REG_STATUS, 32'(1 << (17 + b)));
      wait_cycles(2);
      seen[1] = irq;
      tb_check(seen[0] === 1'b1 && seen[1] === 1'b0,
               $sformatf("STATUS bit %0d through IRQ_EN: irq %0b while set, %0b after the clear",
                         17 + b, seen[0], seen[1]));
    end
    checked_write(REG_IRQ_EN, 32'h1);

    // RESIDENCY
    for (int p = 0; p < NUM_PLANES; p += (NUM_PLANES > 2) ? NUM_PLANES - 1 : 1) begin
      for (int k = 9; k < 13; k++)
        tlm_read_counter(p * CORES_PER_PLANE, k, 1'b1, value);
      tlm_read_counter(p * CORES_PER_PLANE + 1, 10, 1'b1, value);
    end
    tlm_read_counter(z * CORES_PER_PLANE, 11, 1'b1, value);
    tb_check(value > 0, $sformatf("slot 11 of core %0d counted nothing under the sustained cap",
                                  z * CORES_PER_PLANE));
    tlm_read_counter(z * CORES_PER_PLANE, 10, 1'b1, value);
    tb_check(value > 0, $sformatf("slot 10 of core %0d counted nothing under the peak",
                                  z * CORES_PER_PLANE));
    seen = '{0, 0, 0};
    foreach (tlm_fired_codes[i])
      if (tlm_fired_codes[i] >= 8'h60 && tlm_fired_codes[i] <= 8'h62)
        seen[tlm_fired_codes[i] - 8'h60] = 1'b1;
    tb_check(seen[0] && seen[1] && seen[2], "events 0x60 to 0x62 did not all fire");
    sb_finish("icc_telemetry");
  endtask

  // ICC_TOP_ELIGIBLE
  // Every plane reports on request at tick + 60, and each run's average is
  // read after its write and followed through the average's formula from the
  // bounds that the reads leave. A PROCHOT_N pulse after one capture makes
  // the next sample ineligible, although that sample is captured once the
  // cores are back, and the sample after it is taken again.
  localparam int ELIG_TICK = 100;
  localparam int ELIG_SHIFT = 2;
  localparam int ELIG_SEND = 60;        // cycle of a tick at which codes are sent
  localparam int ELIG_READ = 25;        // cycle of a tick at which averages are read
  localparam int ELIG_PULSE = 60;       // PROCHOT_N low, cycles
  localparam int ELIG_QUIET = 100;      // cycles every core must be back before the capture
  localparam int ELIG_LAST = 20;

  bit elig_watching = 1'b0;
  longint unsigned elig_moved_at = 0;   // last cycle with a core off the top point or disabled
  bit elig_capped = 1'b0;

  // A child of the test, so that the static processes keep their seeds.
  task automatic elig_monitor();
    while (elig_watching) begin
      @(posedge clk);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (m_clk_ratio[c*8+:8] !== 8'(ICC_TOP_RATIO) || core_clk_en[c] !== 1'b1)
          elig_moved_at = cycle;
        if (m_clk_ratio[c*8+:8] === 8'd8) elig_capped = 1'b1;
      end
    end
  endtask

  function automatic longint elig_next(input longint average, input int sample);
    return average + (((longint'(sample) <<< 8) - average) >>> ELIG_SHIFT);
  endfunction

  task automatic icc_top_eligible();
    longint unsigned first;
    longint low[NUM_PLANES], high[NUM_PLANES];
    int sample, waited;
    bit eligible, chained;
    bit [31:0] data;

    sb_start();
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon_set_period(z, 0, 0.0);
      imon_force(z, ICC_LOW_CODE);
    end
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'(ELIG_TICK)});
    checked_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd50});
    checked_write(REG_DVFS_HOLD, 32'd60000);
    icc_vf_table();
    checked_write(REG_ICC_STALE, 32'd0);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'(ELIG_SHIFT), 8'((1 << NUM_PLANES) - 1)});
    icc_commit_wait();
    for (int z = 0; z < NUM_PLANES; z++)
      icc_wait_plane(z, ICC_TOP_RATIO, 40000, "boot to the top point", waited);
    elig_moved_at = cycle;
    elig_capped = 1'b0;
    elig_watching = 1'b1;
    fork
      elig_monitor();
    join_none

    // TICK SCHEDULE
    // The read at tick n shows run n, which takes the sample sent at tick
    // n - 1. Samples: 200 twice, 400 with no hold since the last capture,
    // 300 followed by the pulse, 800 after it and 500 with no hold.
    first = longint'(regs.next_boundary(longint'(cycle) + 2));
    sample = 0;
    eligible = 1'b0;
    chained = 1'b0;
    for (int n = 0; n <= ELIG_LAST; n++) begin
      longint unsigned tick;
      int code;
      tick = first + longint'(n) * ELIG_TICK;

      // RUN N
      wait_edge(tick + ELIG_READ);
      if (n >= 2) begin
        for (int z = 0; z < NUM_PLANES; z++) begin
          longint unsigned setup;
          int average;
          reg_read(reg_icc_state(z), data);
          setup = longint'(apb_drv.last_access_edge) - 1;
          tb_check(setup >= tick + 3 + 2 * z && setup + 20 < tick + ELIG_TICK,
                   $sformatf("tick %0d: ICC_STATE[%0d] read in cycle %0d, outside run %0d's window",
                             n, z, setup, n));
          average = int'(data[23:14]);
          if (chained) begin
            if (eligible) begin
              low[z] = elig_next(low[z], sample);
              high[z] = elig_next(high[z], sample);
            end
            tb_check(average >= int'(low[z] >>> 8) && average <= int'(high[z] >>> 8),
                     $sformatf("run %0d, plane %0d: AVERAGE %0d, %0d to %0d expected from sample %0d (%s)",
                               n, z, average, low[z] >>> 8, high[z] >>> 8, sample,
                               eligible ? "eligible" : "not eligible"));
          end
          // The read narrows the bounds, and a read outside them restarts them.
          if (!chained || average < int'(low[z] >>> 8) || average > int'(high[z] >>> 8)) begin
            low[z] = longint'(average) <<< 8;
            high[z] = low[z] + 255;
          end else begin
            if (low[z] < (longint'(average) <<< 8)) low[z] = longint'(average) <<< 8;
            if (high[z] > (longint'(average) <<< 8) + 255) high[z] = (longint'(average) <<< 8) + 255;
          end
        end
        chained = 1'b1;
      end

      // SAMPLE FOR RUN N + 1
      code = -1;
      case (n)
        0, 1: code = 200;
        5: code = 400;
        9: code = 300;
        13: code = 800;
        16: code = 500;
        default: code = -1;
      endcase
      if (code < 0) continue;
      wait_edge(tick + ELIG_SEND);
      if (n == 13) begin
        tb_check(elig_capped, "PROCHOT_N did not cap the cores");
        tb_check(cycle >= elig_moved_at + ELIG_QUIET,
                 $sformatf("cores moved in cycle %0d, less than %0d cycles before the capture in %0d",
                           elig_moved_at, ELIG_QUIET, cycle));
      end
      for (int z = 0; z < NUM_PLANES; z++) icc_send_code(z, code);
      // The first sample's interval starts at reset and spans the PROCHOT
      // blanking window, so its run is not checked.
      sample = code;
      eligible = n != 13;
      if (n == 0) chained = 1'b0;
      if (n == 9) begin
        wait_cycles(15);
        u_prochot.other_drive(1'b1);
        wait_cycles(ELIG_PULSE);
        u_prochot.other_drive(1'b0);
      end
    end
    elig_watching = 1'b0;
    @(posedge clk);
    for (int z = 0; z < NUM_PLANES; z++) icc_check_state(z, "after the last run");
    tb_info($sformatf("icc_top_eligible ran %0d cycles", cycle));
    sb_finish("icc_top_eligible");
  endtask

  // ICC_BRAKE_NO_WINDUP
  // Every plane's loop binds on a plant of 40 codes plus g per ratio unit,
  // with KP 0 so that the output is the integrator's ratio. A brake to P 60
  // holds every core, and so every plane, whose runs must then leave the cap
  // and AVERAGE alone, also with ICC_SUSTAINED raised far above the average
  // so that a run with the full formulas would wind the cap up. In the ramp
  // a plane stays held while P is below its cap, and after that its cap
  // follows P up to P - 1 and no further. In a second brake g steps so that
  // the current at P is above ICC_SUSTAINED, and the cap and AVERAGE must
  // again stay.
  localparam int WINDUP_TICK = 100;
  localparam int WINDUP_R15 = 240;
  localparam int WINDUP_SUSTAINED = 490;
  localparam int WINDUP_RAISED = 800;   // ICC_SUSTAINED committed under the brake
  localparam int WINDUP_LEAK = 40;
  localparam real WINDUP_G = 3.0;       // binds near ratio 150
  localparam real WINDUP_G_HIGH = 10.0; // 640 codes at P
  localparam int WINDUP_P = 60;
  localparam int WINDUP_STEP = 16;
  localparam int WINDUP_KI = 32;
  localparam int WINDUP_ACTIVITY = 24;  // nibble sum of a core, out of 60
  localparam int WINDUP_SETTLE_TICKS = 50;
  localparam int WINDUP_BRAKE_RUNS = 10;

  task automatic windup_set_g(input real g);
    for (int z = 0; z < NUM_PLANES; z++)
      imon_set_plant(z, g * 60.0 / real'(WINDUP_ACTIVITY), real'(WINDUP_LEAK));
  endtask

  function automatic int windup_plane_top(input int z);
    int top;
    top = 0;
    for (int c = z * CORES_PER_PLANE; c < (z + 1) * CORES_PER_PLANE; c++)
      if (int'(m_clk_ratio[c*8+:8]) > top) top = int'(m_clk_ratio[c*8+:8]);
    return top;
  endfunction

  task automatic windup_read_states(output bit [31:0] states[NUM_PLANES]);
    for (int z = 0; z < NUM_PLANES; z++) reg_read(reg_icc_state(z), states[z]);
  endtask

  // Returns at cycle 30 of the next tick, after every run's writes.
  task automatic windup_after_run();
    longint unsigned tick;
    tick = longint'(regs.next_boundary(longint'(cycle) + 2));
    wait_edge(tick + 30);
  endtask

  task automatic windup_sustained(input int limit);
    checked_write(REG_ICC_SUSTAINED, limit);
    icc_commit_wait();
  endtask

  task automatic icc_brake_no_windup();
    int earlier[NUM_PLANES];
    bit [31:0] states[NUM_PLANES], held[NUM_PLANES];
    bit [31:0] data;
    bit rose[NUM_PLANES];
    bit free;
    int held_checks, bound_checks, runs, present, bound;

    sb_start();
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'(WINDUP_TICK)});
    checked_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd100});
    for (int i = 0; i < 16; i++) begin
      int ratio;
      ratio = 20 + (WINDUP_R15 - 20) * i / 15;
      checked_write(reg_vf_point(i), {16'd0, 8'(ratio), 8'((ratio >= 80) ? BOOT_VID : 'h38 + i)});
    end
    checked_write(REG_DVFS_HOLD, 32'd60000);
    checked_write(REG_BRAKE_CAP, {18'd0, 6'd32, 8'(WINDUP_P)});
    checked_write(REG_BRAKE_RAMP, {2'd0, 6'd4, 8'(WINDUP_STEP), 6'd0, 10'd2});
    for (int c = 0; c < NUM_CORES; c++)
      for (int k = 0; k < 4; k++) u_workload.set_activity(c, k, WINDUP_ACTIVITY / 4);
    windup_set_g(WINDUP_G);
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon_set_noise(z, 0);
      imon_set_period(z, 80 + 2 * z, real'($urandom_range(999)) / 1000.0);
    end
    checked_write(REG_CAP_CURRENT, {18'd0, 6'd16, 8'd60});
    checked_write(REG_ICC_LOOP, 32'd8);
    checked_write(REG_ICC_STALE, 32'd4);
    checked_write(REG_GAIN_CURRENT, {16'(WINDUP_KI), 16'd0});
    checked_write(REG_ICC_SUSTAINED, WINDUP_SUSTAINED);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b1, 4'd0, 4'd2, 8'((1 << NUM_PLANES) - 1)});
    icc_commit_wait();
    wait_cycles(WINDUP_SETTLE_TICKS * WINDUP_TICK);

    // BOUND LOOPS
    windup_after_run();
    windup_read_states(states);
    for (int z = 0; z < NUM_PLANES; z++) begin
      earlier[z] = int'(states[z][31:24]);
      tb_check(earlier[z] < WINDUP_R15 && earlier[z] >= WINDUP_P + 3 * WINDUP_STEP,
               $sformatf("plane %0d cap %0d before the brake, bound well above P expected", z,
                         earlier[z]));
      tb_check(icc_plane_at(z, earlier[z]),
               $sformatf("plane %0d cores not at their cap %0d", z, earlier[z]));
    end
    tb_info($sformatf("caps before the brake: plane 0 %0d (average %0d), last plane %0d", earlier[0],
                      states[0][23:14], earlier[NUM_PLANES-1]));

    // BRAKE, THEN AN ERROR THAT ASKS FOR MORE
    // The brake holds every core below its cap, so every plane is held, and
    // each run must leave its cap and AVERAGE as the first read under the
    // brake shows them.
    u_pwrbrk.hold_low();
    wait_cycles(3 * WINDUP_TICK);
    windup_after_run();
    windup_read_states(held);
    for (int z = 0; z < NUM_PLANES; z++) begin
      tb_check(icc_plane_at(z, WINDUP_P), $sformatf("plane %0d not at P under the brake", z));
      tb_check(int'(held[z][31:24]) <= earlier[z],
               $sformatf("plane %0d cap %0d under the brake, above %0d before it", z,
                         held[z][31:24], earlier[z]));
    end
    windup_sustained(WINDUP_RAISED);
    for (int n = 0; n < WINDUP_BRAKE_RUNS; n++) begin
      windup_after_run();
      windup_read_states(states);
      for (int z = 0; z < NUM_PLANES; z++)
        tb_check(states[z][31:14] == held[z][31:14],
                 $sformatf("brake run %0d: plane %0d cap %0d and AVERAGE %0d, %0d and %0d held", n, z,
                           states[z][31:24], states[z][23:14], held[z][31:24], held[z][23:14]));
    end

    // RAMP
    // P is the reference model's, read after the run, which is P of the
    // run's cycle 1 because steps come only at ticks. While P is below a
    // plane's held cap the brake still holds its cores, so cap and AVERAGE
    // stay. Once P has passed it the run regulates on its positive error, and
    // the cap may rise, but never above the larger of the held cap and P - 1.
    u_pwrbrk.hold_high();
    held_checks = 0;
    bound_checks = 0;
    runs = 0;
    for (int z = 0; z < NUM_PLANES; z++) rose[z] = 1'b0;
    do begin
      windup_after_run();
      runs++;
      present = sb.model.present_ratio;
      windup_read_states(states);
      if (present < 255) begin
        for (int z = 0; z < NUM_PLANES; z++) begin
          if (present < int'(held[z][31:24])) begin
            held_checks++;
            tb_check(states[z][31:14] == held[z][31:14],
                     $sformatf("ramp run %0d, P %0d: plane %0d cap %0d and AVERAGE %0d, %0d and %0d held",
                               runs, present, z, states[z][31:24], states[z][23:14], held[z][31:24],
                               held[z][23:14]));
          end else begin
            bound = brk_max(int'(held[z][31:24]), present - 1);
            bound_checks++;
            tb_check(int'(states[z][31:24]) <= bound,
                     $sformatf("ramp run %0d, P %0d: plane %0d cap %0d above %0d (held cap %0d)", runs,
                               present, z, states[z][31:24], bound, held[z][31:24]));
            if (states[z][31:24] > held[z][31:24]) rose[z] = 1'b1;
          end
        end
      end
    end while (present < 255 && runs < 200);
    reg_read(REG_HW_STATE, data);
    tb_check(present == 255 && !data[HW_BRAKE_RAMP], "the first ramp did not end");
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(rose[z], $sformatf("plane %0d cap never rose above %0d held once P had passed it", z,
                                  held[z][31:24]));
    tb_info($sformatf("ramp of %0d runs: %0d caps checked as held, %0d against the bound below P",
                      runs, held_checks, bound_checks));

    // FREE LOOP AFTER THE RAMP
    // At R15 the plant gives 760 codes, below ICC_SUSTAINED 800, so every
    // loop climbs to R15 at 34 units a run.
    runs = 0;
    do begin
      windup_after_run();
      runs++;
      windup_read_states(states);
      free = 1'b1;
      for (int z = 0; z < NUM_PLANES; z++)
        if (int'(states[z][31:24]) != WINDUP_R15) free = 1'b0;
    end while (!free && runs < 40);
    tb_check(free, $sformatf("caps not at R15 %0d runs after the ramp (plane 0 at %0d)", runs,
                             states[0][31:24]));

    // SECOND BRAKE, CURRENT AT P ABOVE ICC_SUSTAINED
    windup_sustained(WINDUP_SUSTAINED);
    u_pwrbrk.hold_low();
    wait_cycles(3 * WINDUP_TICK);
    windup_after_run();
    windup_read_states(held);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(icc_plane_at(z, WINDUP_P), $sformatf("plane %0d not at P in the second brake", z));
    windup_set_g(WINDUP_G_HIGH);
    for (int n = 0; n < WINDUP_BRAKE_RUNS; n++) begin
      windup_after_run();
      windup_read_states(states);
      for (int z = 0; z < NUM_PLANES; z++)
        tb_check(states[z][31:14] == held[z][31:14],
                 $sformatf("run %0d of the load step: plane %0d cap %0d and AVERAGE %0d, %0d and %0d held (sample %0d)",
                           n, z, states[z][31:24], states[z][23:14], held[z][31:24], held[z][23:14],
                           states[z][9:0]));
    end
    reg_read(REG_HW_STATE, data);
    tb_check(data[HW_BRAKE], "the brake left force before the last run");
    tb_check(int'(states[0][9:0]) > WINDUP_SUSTAINED,
             $sformatf("plane 0 sample %0d not above ICC_SUSTAINED at P", states[0][9:0]));
    u_pwrbrk.hold_high();
    wait_cycles(4 * WINDUP_TICK);
    tb_info($sformatf("icc_brake_no_windup ran %0d cycles", cycle));
    sb_finish("icc_brake_no_windup");
  endtask

  // ICC_BRAKE_BACKOFF_AT_P
  // The brake holds every core at P 136 with its loop enabled at gains of
  // 0. A code above LIMIT on every plane, whose previous capture came before
  // the brake, trips the peak limit with the cores caught up at P, so each
  // plane backs off to P - BACKOFF, shown in ICC_STATE.CAP from the cycle
  // after the peak state's rise. The cores then stay at their current cap
  // below P, and the ramp steps at every PERIOD-th tick.
  localparam int BACKOFF_TICK = 100;
  localparam int BACKOFF_P = 136;
  localparam int BACKOFF_UNITS = 8;
  localparam int BACKOFF_PERIOD = 2;
  localparam int BACKOFF_STEP = 16;

  task automatic icc_brake_backoff_at_p();
    longint unsigned tick, sent, first;
    bit [31:0] data;
    int waited, steps, end_tick;
    bit ended;

    sb_start();
    for (int z = 0; z < NUM_PLANES; z++) imon_set_period(z, 0, 0.0);
    checked_write(REG_IRQ_EN, 32'h1);
    checked_write(REG_TIMEBASE, {16'd1, 16'(BACKOFF_TICK)});
    checked_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd50});
    checked_write(REG_DVFS_HOLD, 32'd60000);
    icc_vf_table();
    checked_write(REG_CAP_CURRENT, {18'd0, 6'(ICC_CAP_DUTY), 8'(ICC_CAP_RATIO)});
    checked_write(REG_ICC_PEAK, {6'd0, 10'd16, 6'd0, 10'(ICC_LIMIT)});
    checked_write(REG_ICC_LOOP, BACKOFF_UNITS);
    checked_write(REG_ICC_STALE, 32'd0);
    checked_write(REG_GAIN_CURRENT, 32'd0);
    checked_write(REG_ICC_CTRL, {15'd0, 1'b1, 4'd0, 4'd4, 8'((1 << NUM_PLANES) - 1)});
    checked_write(REG_BRAKE_CAP, {18'd0, 6'd32, 8'(BACKOFF_P)});
    checked_write(REG_BRAKE_RAMP, {2'd0, 6'd4, 8'(BACKOFF_STEP), 6'd0, 10'(BACKOFF_PERIOD)});
    icc_commit_wait();
    for (int z = 0; z < NUM_PLANES; z++) icc_send_code(z, ICC_LOW_CODE);
    for (int z = 0; z < NUM_PLANES; z++)
      icc_wait_plane(z, ICC_TOP_RATIO, 40000, "boot to the top point", waited);
    wait_cycles(3 * BACKOFF_TICK);
    for (int z = 0; z < NUM_PLANES; z++) begin
      reg_read(reg_icc_state(z), data);
      tb_check(data[31:24] == ICC_TOP_RATIO && data[10],
               $sformatf("ICC_STATE[%0d] 0x%08h before the brake, CAP R15 and a valid sample expected",
                         z, data));
    end

    // BRAKE, CORES CAUGHT UP AT P
    u_pwrbrk.hold_low();
    for (int z = 0; z < NUM_PLANES; z++)
      icc_wait_plane(z, BACKOFF_P, 100, "brake", waited);
    wait_cycles(4 * BACKOFF_TICK);

    // TRIP AT P
    // The toggle comes at tick + 40, after every run's writes.
    tick = longint'(regs.next_boundary(longint'(cycle) + 2));
    wait_edge(tick + 40);
    sent = cycle;
    for (int z = 0; z < NUM_PLANES; z++) icc_send_code(z, ICC_HIGH_CODE);
    wait_cycles(2);
    tb_check(longint'(icc_toggle_at[0]) >= longint'(sent) && icc_toggle_at[0] <= sent + 2,
             $sformatf("plane 0 toggle seen in cycle %0d, sent in %0d", icc_toggle_at[0], sent));
    // Peak state from edge 4, the back-off in that cycle, CAP from edge 5.
    icc_read_in(icc_toggle_at[0] + 5, reg_icc_state(0), data);
    tb_check(data[31:24] == BACKOFF_P - BACKOFF_UNITS,
             $sformatf("ICC_STATE[0].CAP %0d in cycle %0d (edge 5 of the trip), %0d expected",
                       data[31:24], icc_toggle_at[0] + 5, BACKOFF_P - BACKOFF_UNITS));
    wait_cycles(30);
    for (int z = 0; z < NUM_PLANES; z++) begin
      reg_read(reg_icc_state(z), data);
      tb_check(data[31:24] == BACKOFF_P - BACKOFF_UNITS && data[11],
               $sformatf("ICC_STATE[%0d] 0x%08h after the trip, CAP %0d and PEAK expected", z, data,
                         BACKOFF_P - BACKOFF_UNITS));
      tb_check(icc_plane_at(z, ICC_CAP_RATIO), $sformatf("plane %0d not at CAP_CURRENT", z));
    end
    for (int z = 0; z < NUM_PLANES; z++) icc_check_state(z, "after the trip at P");

    // RELEASE TO THE BACKED-OFF CAP
    wait_cycles(3 * BACKOFF_TICK);
    for (int z = 0; z < NUM_PLANES; z++) icc_send_code(z, ICC_LOW_CODE);
    for (int z = 0; z < NUM_PLANES; z++)
      icc_wait_plane(z, BACKOFF_P - BACKOFF_UNITS, 2000, "return to the backed-off cap", waited);
    wait_cycles(4 * BACKOFF_TICK);

    // RAMP
    // Every core sits below P by its current cap, so the gate is open at
    // every tick and the ramp ends at tick PERIOD * steps.
    steps = brk_steps_needed(BACKOFF_P, 32, BACKOFF_STEP, 4);
    tick = longint'(regs.next_boundary(longint'(cycle) + 2));
    wait_edge(tick + 10);
    u_pwrbrk.hold_high();
    first = tick + BACKOFF_TICK;
    ended = 1'b0;
    end_tick = 0;
    for (int k = 1; k <= 4 * steps * BACKOFF_PERIOD && !ended; k++) begin
      wait_edge(first + longint'(k - 1) * BACKOFF_TICK + 3);
      reg_read(REG_HW_STATE, data);
      if (!data[HW_BRAKE_RAMP]) begin
        ended = 1'b1;
        end_tick = k;
      end
      for (int z = 0; z < NUM_PLANES; z++)
        tb_check(icc_plane_at(z, BACKOFF_P - BACKOFF_UNITS),
                 $sformatf("ramp tick %0d: plane %0d left its backed-off cap", k, z));
    end
    tb_check(ended && end_tick == steps * BACKOFF_PERIOD,
             $sformatf("ramp ended at tick %0d, %0d expected (%0d steps of PERIOD %0d)", end_tick,
                       steps * BACKOFF_PERIOD, steps, BACKOFF_PERIOD));
    $display("MEASURE icc_brake_backoff_at_p ramp after the back-off = %0d ticks (bound %0d)",
             end_tick, steps * BACKOFF_PERIOD);
    for (int z = 0; z < NUM_PLANES; z++) icc_check_state(z, "after the ramp");
    tb_info($sformatf("icc_brake_backoff_at_p ran %0d cycles", cycle));
    sb_finish("icc_brake_backoff_at_p");
  endtask

  task automatic dispatch_icc_top(input string name, output bit found);
    found = 1'b1;
    case (name)
      "icc_peak_trip": icc_peak_trip();
      "icc_peak_latency": icc_peak_latency();
      "icc_hysteresis": icc_hysteresis();
      "icc_stale": icc_stale();
      "icc_commit_latency": icc_commit_latency();
      "icc_locks": icc_locks();
      "icc_reset": icc_reset();
      "icc_telemetry": icc_telemetry();
      "icc_top_eligible": icc_top_eligible();
      "icc_brake_no_windup": icc_brake_no_windup();
      "icc_brake_backoff_at_p": icc_brake_backoff_at_p();
      default: found = 1'b0;
    endcase
  endtask
