  // RESOLVER HELPERS
  localparam bit [7:0] RES_PLANES = 8'((1 << NUM_PLANES) - 1);
  localparam int RES_PIN_IN = 1;
  localparam int RES_PIN_OUT = 2;
  localparam int RES_PIN_BIDIR = 3;
  localparam int RES_PIN_FORCE = 4;
  localparam bit [7:0] RES_BOOT_VID = 8'h40;
  localparam int RES_PLANE_IDLE = 2;

  // Commits are seen by the scoreboard through COMMIT_DONE, so the interrupt
  // enable carries that bit alone and the bit is cleared after every commit.
  task automatic res_commit();
    reg_commit();
    reg_write(REG_STATUS, 32'h1);
  endtask

  // Every point sits at the boot VID, so no plane ever asks the regulator for
  // another VID and the ceiling stays out of the measured latencies. Point 0
  // carries the THERMTRIP ratio and the others allow 255.
  task automatic res_vf_table(input int trip_ratio);
    for (int i = 0; i < 16; i++)
      reg_write(reg_vf_point(i), {16'd0, (i == 0) ? 8'(trip_ratio) : 8'd255, RES_BOOT_VID});
  endtask

  // Polls PLANE_STATE until every plane has finished its boot handshake and
  // opened its ceiling to the top of the committed table.
  task automatic res_wait_boot(input int limit);
    longint unsigned stop;
    bit [31:0] word;
    bit booted;
    stop = cycle + limit;
    do begin
      booted = (m_vr_req === '0);
      for (int z = 0; z < NUM_PLANES; z++) begin
        reg_read(reg_plane_state(z), word);
        if (word[7:0] != RES_BOOT_VID || word[23:16] != 8'd255 || word[27:24] != RES_PLANE_IDLE ||
            word[28])
          booted = 1'b0;
      end
    end while (!booted && cycle < stop);
    tb_check(booted, $sformatf("boot handshake not complete after %0d cycles: last PLANE_STATE 0x%08h",
                               limit, word));
  endtask

  task automatic res_begin(input int tick_cycles = 8, input int trip_ratio = 8);
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, {16'd1, 16'(tick_cycles)});
    res_vf_table(trip_ratio);
    res_commit();
    res_wait_boot(1000);
  endtask

  task automatic res_pin_ctrl(input int mode);
    reg_write(REG_PIN_CTRL, {16'd0, RES_PLANES, 8'(mode)});
  endtask

  task automatic res_resolve_ctrl(input int dwell, input int hyst);
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'(hyst), 16'(dwell)});
  endtask

  task automatic res_sw_cap_all(input int ratio, input int duty);
    for (int c = 0; c < NUM_CORES; c++) reg_write(reg_sw_cap(c), {18'd0, 6'(duty), 8'(ratio)});
  endtask

  function automatic bit ratios_are(input int first, input int count, input int ratio);
    for (int c = first; c < first + count; c++)
      if (m_clk_ratio[c*8+:8] !== 8'(ratio)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit enables_are(input int first, input int count, input bit value);
    for (int c = first; c < first + count; c++)
      if (core_clk_en[c] !== value) return 1'b0;
    return 1'b1;
  endfunction

  // Edges from now until the cores show the ratio; limit + 1 when they never do.
  task automatic res_count_ratio(input int first, input int count, input int ratio,
                                 input int limit, output int edges);
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
      @(negedge clk);
    end while (!ratios_are(first, count, ratio) && edges <= limit);
  endtask

  task automatic res_count_enable(input int first, input int count, input bit value,
                                  input int limit, output int edges);
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
      @(negedge clk);
    end while (!enables_are(first, count, value) && edges <= limit);
  endtask

  task automatic res_wait_ratio_all(input int ratio, input int limit);
    int edges;
    res_count_ratio(0, NUM_CORES, ratio, limit, edges);
    tb_check(edges <= limit, $sformatf("cores did not reach ratio %0d in %0d cycles", ratio, limit));
  endtask

  // Holds for n cycles and checks that no core moved off the ratio.
  task automatic res_hold_ratio(input int ratio, input int n, input string why);
    bit held;
    held = 1'b1;
    repeat (n) begin
      @(negedge clk);
      if (!ratios_are(0, NUM_CORES, ratio)) held = 1'b0;
    end
    tb_check(held, $sformatf("%s: a core left ratio %0d", why, ratio));
  endtask

  // Measures both outputs of every core from the edge after a line change.
  task automatic res_measure_both(input string what, input int ratio, input bit enable,
                                  input int width);
    int ratio_edges;
    int enable_edges;
    fork
      res_count_ratio(0, NUM_CORES, ratio, width + 20, ratio_edges);
      res_count_enable(0, NUM_CORES, enable, width + 20, enable_edges);
    join
    tb_measure($sformatf("%s W=%0d ratio", what, width), ratio_edges, width + 8);
    tb_measure($sformatf("%s W=%0d enable", what, width), enable_edges, width + 8);
  endtask

  // Counts edges from the COMMIT_DONE interrupt until the cores show the
  // ratio, and adds the two edges from the commit cycle to the interrupt.
  // A count of 0 skips the ratio, and a negative core the enable.
  task automatic res_commit_measure(input string what, input int first, input int count,
                                    input int ratio, input int enable_core, input int bound_ratio,
                                    input int bound_enable);
    int ratio_edges;
    int enable_edges;
    fork
      res_commit();
      begin
        @(posedge irq);
        fork
          if (count > 0) res_count_ratio(first, count, ratio, 64, ratio_edges);
          if (enable_core >= 0) res_count_enable(enable_core, 1, 1'b0, 64, enable_edges);
        join
      end
    join
    if (count > 0) tb_measure($sformatf("%s commit to ratio", what), ratio_edges + 2, bound_ratio);
    if (enable_core >= 0)
      tb_measure($sformatf("%s commit to enable", what), enable_edges + 2, bound_enable);
  endtask

  // RES_PROCHOT_PATH
  task automatic res_prochot_path();
    int widths[3];
    int modes[2];
    widths = '{1, 1000, 2 + $urandom_range(62)};
    modes = '{RES_PIN_IN, RES_PIN_BIDIR};

    res_begin();
    res_resolve_ctrl(1, 1);
    reg_write(REG_CAP_PROCHOT, {18'd0, 6'd0, 8'd20});
    res_commit();
    res_wait_ratio_all(255, 2000);

    foreach (modes[m]) begin
      foreach (widths[i]) begin
        int assert_w;
        int deassert_w;
        assert_w = widths[i];
        deassert_w = widths[$urandom_range(2)];
        res_pin_ctrl(modes[m]);
        reg_write(REG_PROCHOT_FILTER, {16'(deassert_w), 16'(assert_w)});
        res_commit();
        wait_cycles($urandom_range(20));

        // ASSERT
        @(posedge clk);
        u_prochot.other_drive(1'b1);
        res_measure_both($sformatf("mode %0d prochot assert", modes[m]), 20, 1'b0, assert_w);
        wait_cycles($urandom_range(50));

        // RELEASE
        @(posedge clk);
        u_prochot.other_drive(1'b0);
        @(posedge prochot_n_i);
        res_measure_both($sformatf("mode %0d prochot release", modes[m]), 255, 1'b1, deassert_w);
        wait_cycles(10);

        // PULSES AROUND THE WIDTH
        if (assert_w >= 2 && assert_w <= 64) begin
          u_prochot.set_rise_cycles(0);
          @(posedge clk);
          u_prochot.other_drive(1'b1);
          repeat (assert_w - 1) @(posedge clk);
          u_prochot.other_drive(1'b0);
          res_hold_ratio(255, assert_w + 12, "pulse one cycle shorter than the width");

          @(posedge clk);
          u_prochot.other_drive(1'b1);
          repeat (assert_w + 1) @(posedge clk);
          u_prochot.other_drive(1'b0);
          res_wait_ratio_all(20, 20);
          res_wait_ratio_all(255, deassert_w + 20);
          u_prochot.set_rise_cycles(4);
        end
      end
    end

    // OUTPUT-ONLY MODE IGNORES THE LINE
    res_pin_ctrl(RES_PIN_OUT);
    res_commit();
    @(posedge clk);
    u_prochot.other_drive(1'b1);
    res_hold_ratio(255, 200, "external PROCHOT_N in output-only mode");
    u_prochot.other_drive(1'b0);
    wait_cycles(20);

    // OWN DRIVE, BLANKING AND RELEASE
    reg_write(REG_PROCHOT_SETTLE, 32'd40);
    reg_write(REG_PROCHOT_FILTER, {16'd4, 16'd4});
    res_pin_ctrl(RES_PIN_BIDIR | RES_PIN_FORCE);
    res_commit();
    wait_cycles(10);
    tb_check(prochot_n_oe === 1'b1, "PROCHOT_FORCE in bidirectional mode does not drive");
    tb_check(ratios_are(0, NUM_CORES, 20), "own drive does not apply the PROCHOT cap");
    res_pin_ctrl(RES_PIN_BIDIR);
    res_commit();
    res_hold_ratio(20, 30, "release-blanking window");
    res_wait_ratio_all(255, 200);
    sb_finish("res_prochot_path");
  endtask

  // RES_SW_CAPS
  task automatic res_sw_caps();
    int ratio[];
    int duty[];
    ratio = new[NUM_CORES];
    duty = new[NUM_CORES];

    res_begin();
    res_resolve_ctrl(16, 1);
    res_commit();
    res_wait_ratio_all(255, 1000);

    for (int round = 0; round < 6; round++) begin
      // LOWER CAPS, ONE PER CORE
      for (int c = 0; c < NUM_CORES; c++) begin
        ratio[c] = 8 + $urandom_range(200);
        duty[c] = (c == round % NUM_CORES) ? 0 : $urandom_range(40);
        reg_write(reg_sw_cap(c), {18'd0, 6'(duty[c]), 8'(ratio[c])});
      end
      res_commit_measure($sformatf("round %0d sw cap", round), round % NUM_CORES, 1,
                         ratio[round % NUM_CORES], round % NUM_CORES, 4, 5);
      wait_cycles(5);
      for (int c = 0; c < NUM_CORES; c++)
        tb_check(m_clk_ratio[c*8+:8] == 8'(ratio[c]),
                 $sformatf("core %0d ratio %0d after its cap %0d", c, m_clk_ratio[c*8+:8], ratio[c]));
      wait_cycles($urandom_range(300));

      // RAISE BACK AFTER THE DWELL
      res_sw_cap_all(255, 32);
      res_commit();
      res_wait_ratio_all(255, 200);
    end
    sb_finish("res_sw_caps");
  endtask

  // RES_DWELL
  task automatic res_dwell();
    int dwell;
    int hyst;
    int start;
    int edges;
    int targets[5];
    int moving;
    dwell = 400 + $urandom_range(100);
    moving = (NUM_CORES < 4) ? NUM_CORES : 4;
    hyst = 3;

    res_begin(8);
    res_resolve_ctrl(dwell, hyst);
    res_sw_cap_all(100, 20);
    res_commit();
    res_wait_ratio_all(100, 2 * dwell);

    // RAISE SMALLER THAN HYST
    res_sw_cap_all(100 + hyst - 1, 20);
    res_commit();
    res_hold_ratio(100, 3 * dwell, "raise below the hysteresis");

    // RAISE AFTER THE DWELL
    res_sw_cap_all(160, 32);
    fork
      res_commit();
      begin
        @(posedge irq);
        res_count_ratio(0, NUM_CORES, 160, 2 * dwell, edges);
      end
    join
    tb_check(edges + 2 >= dwell, $sformatf("raise after %0d cycles, dwell %0d", edges + 2, dwell));
    tb_measure("dwell raise", edges + 2, dwell + 4);

    // LOWER AT ONCE DURING A DWELL
    res_sw_cap_all(200, 32);
    res_commit();
    wait_cycles(dwell / 3);
    res_sw_cap_all(120, 10);
    res_commit_measure("lower during a dwell", 0, NUM_CORES, 120, -1, 4, 5);

    // MOVING TARGET ABOVE D + HYST
    // A few cores get a new cap at every commit, well inside one dwell; their
    // first raise must land one dwell after the first commit, on the lowest
    // target seen.
    targets = '{170, 140, 190, 150, 200};
    start = int'(cycle);
    foreach (targets[i]) begin
      for (int c = 0; c < moving; c++) reg_write(reg_sw_cap(c), {18'd0, 6'd32, 8'(targets[i])});
      res_commit();
      if (i == 0) start = int'(cycle);
    end
    tb_check(int'(cycle) - start < dwell, "moving-target commits spanned more than one dwell");
    res_count_ratio(0, moving, 140, 2 * dwell, edges);
    tb_check(edges <= 2 * dwell, "moving target: no raise to the lowest target seen");
    tb_check(int'(cycle) - start <= dwell + 20,
             $sformatf("moving target restarted the dwell: raise %0d cycles after the first commit",
                       int'(cycle) - start));
    res_count_ratio(0, moving, 200, 2 * dwell, edges);
    tb_check(edges <= 2 * dwell, "moving target: no second raise");
    sb_finish("res_dwell");
  endtask

  // DUTY_FRAME
  // Records two frames of every core and checks the count, the bit-reversed
  // order and the stagger by c mod 32 slots.
  task automatic duty_check_frames(input int duty, input int slot_cycles);
    int frame;
    int d;
    bit en[][];
    bit found;
    frame = 32 * slot_cycles;
    d = (duty > 32) ? 32 : duty;
    en = new[NUM_CORES];
    foreach (en[c]) en[c] = new[2 * frame];
    for (int n = 0; n < 2 * frame; n++) begin
      @(negedge clk);
      for (int c = 0; c < NUM_CORES; c++) en[c][n] = core_clk_en[c];
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      int count;
      count = 0;
      for (int n = 0; n < frame; n++) count += en[c][n];
      tb_check(count == d * slot_cycles,
               $sformatf("duty %0d k %0d core %0d: %0d enabled cycles in a frame", duty, slot_cycles,
                         c, count));
      if (c > 0) begin
        bit same;
        same = 1'b1;
        for (int n = 0; n < frame; n++)
          if (en[c][n] != en[0][(n + (c % 32) * slot_cycles) % (2 * frame)]) same = 1'b0;
        tb_check(same, $sformatf("duty %0d core %0d not staggered by %0d slots", duty, c, c % 32));
      end
    end

    found = 1'b0;
    for (int phase = 0; phase < frame && !found; phase++) begin
      bit match;
      match = 1'b1;
      for (int n = 0; n < frame && match; n++) begin
        int s;
        s = ((n + phase) / slot_cycles) % 32;
        if (en[0][n] != ({s[0], s[1], s[2], s[3], s[4]} < d)) match = 1'b0;
      end
      found = match;
    end
    tb_check(found, $sformatf("duty %0d k %0d: core 0 pattern is not the bit-reversed order", duty,
                              slot_cycles));
  endtask

  task automatic duty_frame();
    int k;
    int duties[$];
    res_begin(8);
    res_resolve_ctrl(1, 1);
    res_commit();
    for (int d = 0; d <= 32; d++) duties.push_back(d);
    duties.push_back(40);
    duties.push_back(63);
    duties.shuffle();

    foreach (duties[i]) begin
      k = 1 + $urandom_range(3);
      reg_write(REG_DUTY_CTRL, k);
      res_sw_cap_all(255, duties[i]);
      res_commit();
      wait_cycles(8);
      duty_check_frames(duties[i], k);
    end

    // IMMEDIATE DECREASE
    res_sw_cap_all(255, 32);
    res_commit();
    wait_cycles(10);
    res_sw_cap_all(255, 0);
    res_commit_measure("duty 0", 0, 0, 255, 0, 4, 5);
    tb_check(enables_are(0, NUM_CORES, 1'b0), "duty 0 leaves a core enabled");

    // SLOT_CYCLES CHANGE MID-FRAME
    res_sw_cap_all(255, 11);
    reg_write(REG_DUTY_CTRL, 7);
    res_commit();
    wait_cycles(32 * 7 / 2 + $urandom_range(20));
    reg_write(REG_DUTY_CTRL, 2);
    res_commit();
    wait_cycles(2);
    duty_check_frames(11, 2);
    reg_write(REG_DUTY_CTRL, 5);
    res_commit();
    duty_check_frames(11, 5);
    reg_write(REG_DUTY_CTRL, 0);
    res_commit();
    duty_check_frames(11, 1);
    sb_finish("duty_frame");
  endtask

  // RES_THERMTRIP
  task automatic res_thermtrip();
    int edges;
    int sensor_a;
    int sensor_b;
    int trip_ratio;
    bit held;
    sensor_a = $urandom_range(NUM_SENSORS - 1);
    sensor_b = (sensor_a + 1 + $urandom_range(NUM_SENSORS - 2)) % NUM_SENSORS;
    trip_ratio = 8 + $urandom_range(120);

    res_begin(8, trip_ratio);
    res_resolve_ctrl(4, 1);
    // The tripping codes also warm their zones, so the thermal cap is kept
    // above the trip ratio to leave the trip cap as the one seen.
    reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'(trip_ratio + 1 + $urandom_range(60))});
    res_commit();
    u_sensors.send_all(300);
    res_wait_ratio_all(255, 1000);

    // ONE SENSOR ABOVE TRIP IS NOT ENOUGH
    u_sensors.send(sensor_a, 470);
    wait_cycles(30);
    tb_check(thermtrip_n === 1'b1, "one sensor above TRIP tripped");
    u_sensors.send(sensor_a, 300);
    wait_cycles(10);

    // TWO SENSORS TRIP
    u_sensors.send(sensor_a, 465);
    wait_cycles(10);
    u_sensors.send(sensor_b, 500);
    begin
      logic old;
      old = sensor_toggle[sensor_b];
      wait (sensor_toggle[sensor_b] !== old);
    end
    fork
      begin
        int trip_edges;
        trip_edges = 0;
        do begin
          @(posedge clk);
          trip_edges++;
          @(negedge clk);
        end while (thermtrip_n !== 1'b0 && trip_edges <= 20);
        tb_measure("sensor toggle to thermtrip_n", trip_edges, 8);
      end
      begin
        res_count_enable(0, NUM_CORES, 1'b0, 20, edges);
        tb_measure("sensor toggle to every enable low", edges, 10);
      end
    join
    wait_cycles(4);
    tb_check(ratios_are(0, NUM_CORES, trip_ratio),
             $sformatf("trip ratio is not VF_POINT[0].RATIO (%0d)", trip_ratio));

    // LATCH HOLDS WITH COOL SENSORS
    u_sensors.send_all(200);
    held = 1'b1;
    repeat (500) begin
      @(negedge clk);
      if (thermtrip_n !== 1'b0 || !enables_are(0, NUM_CORES, 1'b0) ||
          !ratios_are(0, NUM_CORES, trip_ratio))
        held = 1'b0;
    end
    tb_check(held, "thermal trip released before reset");

    // ONLY RESET CLEARS IT
    do_reset(4);
    @(negedge clk);
    tb_check(thermtrip_n === 1'b1, "thermtrip_n not high after reset");
    tb_check(enables_are(0, NUM_CORES, 1'b1), "core_clk_en not high after reset");

    // LOSS OF A ZONE TRIPS WHEN ENABLED
    res_begin(8, trip_ratio);
    u_sensors.set_periodic_all(16);
    wait_cycles(40);
    reg_write(REG_SENSOR_STALE, 4);
    reg_write(REG_THERM_CTRL, 32'h3);
    res_commit();
    wait_cycles(100);
    tb_check(thermtrip_n === 1'b1, "loss trip with every zone reporting");
    for (int s = 0; s < NUM_SENSORS / NUM_PLANES; s++) u_sensors.set_periodic(s, 0);
    edges = 0;
    while (thermtrip_n !== 1'b0 && edges < 200) begin
      @(negedge clk);
      edges++;
    end
    tb_check(thermtrip_n === 1'b0, "zone 0 went stale without a loss trip");
    u_sensors.set_periodic_all(0);
    sb_finish("res_thermtrip");
  endtask

  // RES_OVERLAP_RANDOM
  task automatic res_overlap_random();
    int events;
    bit line_on;
    bit force_on;
    bit vr_on[];
    vr_on = new[NUM_PLANES];
    events = 120 + $urandom_range(60);

    res_begin(8);
    reg_write(REG_PROCHOT_FILTER, {16'(1 + $urandom_range(30)), 16'(1 + $urandom_range(30))});
    reg_write(REG_VRHOT_FILTER, {16'(1 + $urandom_range(30)), 16'(1 + $urandom_range(30))});
    reg_write(REG_PROCHOT_SETTLE, $urandom_range(80));
    res_pin_ctrl(RES_PIN_BIDIR);
    res_resolve_ctrl(1 + $urandom_range(200), $urandom_range(4));
    reg_write(REG_DUTY_CTRL, 1 + $urandom_range(3));
    res_commit();
    u_sensors.send_all(300);
    line_on = 1'b0;
    force_on = 1'b0;

    repeat (events) begin
      case ($urandom_range(7))
        0: begin
          line_on = !line_on;
          @(posedge clk);
          u_prochot.other_drive(line_on);
        end
        1, 2: begin
          int z;
          z = $urandom_range(NUM_PLANES - 1);
          vr_on[z] = !vr_on[z];
          @(posedge clk);
          u_vr.set_vrhot(z, vr_on[z]);
        end
        3: begin
          int levels[6];
          levels = '{300, 374, 378, 385, 395, 410};
          u_sensors.send_zone($urandom_range(NUM_PLANES - 1), levels[$urandom_range(5)]);
        end
        4: begin
          repeat (1 + $urandom_range(4))
            reg_write(reg_sw_cap($urandom_range(NUM_CORES - 1)),
                      {18'd0, 6'($urandom_range(40)), ($urandom_range(3) == 0) ? 8'd255 : 8'(8 + $urandom_range(190))});
          res_commit();
        end
        5: begin
          reg_write(REG_CAP_PROCHOT, {18'd0, 6'($urandom_range(40)), 8'(8 + $urandom_range(190))});
          reg_write(REG_CAP_VRHOT, {18'd0, 6'($urandom_range(40)), 8'(8 + $urandom_range(190))});
          reg_write(REG_CAP_THERMAL, {18'd0, 6'($urandom_range(40)), 8'(8 + $urandom_range(190))});
          res_commit();
        end
        6: begin
          force_on = !force_on;
          res_pin_ctrl(force_on ? (RES_PIN_BIDIR | RES_PIN_FORCE) : RES_PIN_BIDIR);
          res_commit();
        end
        default: ;
      endcase
      wait_cycles(1 + $urandom_range(300));
    end

    // THERMTRIP NEAR THE END
    u_sensors.send(0, 480);
    u_sensors.send(NUM_SENSORS - 1, 480);
    wait_cycles(40);
    tb_check(thermtrip_n === 1'b0, "two sensors above TRIP did not trip");
    tb_check(enables_are(0, NUM_CORES, 1'b0), "an enable stayed high after the trip");
    u_prochot.other_drive(1'b0);
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, 1'b0);
    wait_cycles(200);
    sb_finish("res_overlap_random");
  endtask

  // RES_RESET_TRAFFIC
  task automatic res_reset_traffic();
    for (int round = 0; round < 4; round++) begin
      res_begin(8);
      res_resolve_ctrl(1 + $urandom_range(20), 1);
      reg_write(REG_CAP_PROCHOT, {18'd0, 6'($urandom_range(32)), 8'(8 + $urandom_range(100))});
      res_sw_cap_all(8 + $urandom_range(200), $urandom_range(32));
      res_commit();
      u_sensors.send_all(390 + $urandom_range(20));
      if (round % 2) u_prochot.other_drive(1'b1);
      u_vr.set_vrhot(round % NUM_PLANES, 1'b1);
      wait_cycles(50 + $urandom_range(400));

      @(negedge clk);
      rst_n = 1'b0;
      repeat (1 + $urandom_range(5)) @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      @(negedge clk);
      tb_check(ratios_are(0, NUM_CORES, 8), "ratio not at the boot value after reset");
      tb_check(enables_are(0, NUM_CORES, 1'b1), "enable not high after reset");
      tb_check(prochot_n_oe === 1'b0 && thermtrip_n === 1'b1, "pins not at reset values");
      u_prochot.other_drive(1'b0);
      u_vr.set_vrhot(round % NUM_PLANES, 1'b0);
      wait_cycles(100 + $urandom_range(300));
    end
    sb_finish("res_reset_traffic");
  endtask

  // DISPATCH
  task automatic dispatch_resolve(input string name, output bit found);
    found = 1'b1;
    case (name)
      "res_prochot_path": res_prochot_path();
      "res_sw_caps": res_sw_caps();
      "res_dwell": res_dwell();
      "res_thermtrip": res_thermtrip();
      "res_overlap_random": res_overlap_random();
      "res_reset_traffic": res_reset_traffic();
      "duty_frame": duty_frame();
      default: found = 1'b0;
    endcase
  endtask
