  // DROOP AND DVFS HELPERS
  localparam int DV_CPP = NUM_CORES / NUM_PLANES;
  localparam int DV_TICK = 32;
  localparam int DV_HOLD = 4;
  localparam int DV_TIMEOUT = 20;
  localparam int DV_DWELL = 16;
  localparam int DV_EVT_DROOP_HEAVY = 8'h20;

  int dv_vid[16];
  int dv_ratio[16];

  // Commits are seen by the scoreboard through COMMIT_DONE, so the interrupt
  // enable carries that bit alone and the bit is cleared after every commit.
  task automatic dv_commit();
    reg_commit();
    reg_write(REG_STATUS, 32'h1);
  endtask

  function automatic int dv_core_ratio(input int c);
    return int'(m_clk_ratio[c*8+:8]);
  endfunction

  // Point i at VID 0x40 + 6i and ratio 8 + 16i; point 15 covers every ratio.
  task automatic dv_default_table();
    for (int i = 0; i < 16; i++) begin
      dv_vid[i] = 'h40 + 6 * i;
      dv_ratio[i] = (i == 15) ? 255 : 8 + 16 * i;
    end
  endtask

  task automatic dv_random_table();
    int vid;
    int ratio;
    vid = 'h38 + $urandom_range(12);
    ratio = 8 + $urandom_range(8);
    for (int i = 0; i < 16; i++) begin
      dv_vid[i] = vid;
      dv_ratio[i] = ratio;
      vid = (vid + $urandom_range(10) > 255) ? 255 : vid + $urandom_range(10);
      ratio = (ratio + $urandom_range(24) > 255) ? 255 : ratio + $urandom_range(24);
    end
    if ($urandom_range(1)) dv_ratio[15] = 255;
  endtask

  task automatic dv_write_table();
    for (int i = 0; i < 16; i++) reg_write(reg_vf_point(i), {16'd0, 8'(dv_ratio[i]), 8'(dv_vid[i])});
  endtask

  function automatic int dv_need_of(input int ratio);
    for (int i = 0; i < 16; i++) if (dv_ratio[i] >= ratio) return dv_vid[i];
    return dv_vid[15];
  endfunction

  function automatic int dv_ceiling_of(input int vid);
    for (int i = 15; i >= 0; i--) if (dv_vid[i] <= vid) return dv_ratio[i];
    return 8;
  endfunction

  task automatic dv_sw_caps(input int first, input int count, input int ratio);
    for (int c = first; c < first + count; c++) reg_write(reg_sw_cap(c), {18'd0, 6'd32, 8'(ratio)});
  endtask

  task automatic dv_setup(input int tick_cycles = DV_TICK);
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, {16'd1, 16'(tick_cycles)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'(DV_DWELL)});
    reg_write(REG_DVFS_HOLD, DV_HOLD);
    reg_write(REG_DVFS_TIMEOUT, DV_TIMEOUT);
    dv_default_table();
    dv_write_table();
    dv_commit();
  endtask

  task automatic dv_begin();
    sb_start();
    dv_setup();
  endtask

  task automatic dv_read_plane(input int z, output bit [31:0] word);
    reg_read(reg_plane_state(z), word);
  endtask

  // Reads PLANE_STATE while nothing moves and compares it with the model once
  // the model has passed the read.
  task automatic dv_check_plane(input int z, input string why);
    bit [31:0] seen;
    bit [31:0] expected;
    dv_read_plane(z, seen);
    wait_cycles(4);
    expected = sb.model.plane_state_word(z);
    tb_check(seen == expected, $sformatf("%s: plane %0d PLANE_STATE 0x%08h, model 0x%08h", why, z, seen,
                                         expected));
  endtask

  // Waits until every plane is idle with its request low.
  task automatic dv_wait_idle(input int limit, input string why);
    bit idle;
    int waited;
    waited = 0;
    do begin
      bit [31:0] word;
      idle = (m_vr_req === '0);
      for (int z = 0; z < NUM_PLANES; z++) begin
        dv_read_plane(z, word);
        if (word[27:24] != DV_IDLE) idle = 1'b0;
      end
      if (!idle) wait_cycles(16);
      waited += 16 + 3 * NUM_PLANES;
    end while (!idle && waited < limit);
    tb_check(idle, $sformatf("%s: planes not idle after %0d cycles", why, limit));
  endtask

  task automatic dv_wait_state(input int z, input int state, input int limit, input string why);
    bit [31:0] word;
    int waited;
    waited = 0;
    do begin
      dv_read_plane(z, word);
      waited += 3;
    end while (word[27:24] != state && waited < limit);
    tb_check(word[27:24] == state, $sformatf("%s: plane %0d in state %0d, not %0d", why, z, word[27:24],
                                             state));
  endtask

  function automatic bit dv_ratios_at_most(input int first, input int count, input int ratio);
    for (int c = first; c < first + count; c++) if (dv_core_ratio(c) > ratio) return 1'b0;
    return 1'b1;
  endfunction

  task automatic dv_wait_ratio(input int first, input int count, input int ratio, input int limit,
                               input string why);
    int waited;
    bit reached;
    waited = 0;
    do begin
      @(negedge clk);
      reached = 1'b1;
      for (int c = first; c < first + count; c++) if (dv_core_ratio(c) != ratio) reached = 1'b0;
      waited++;
    end while (!reached && waited < limit);
    tb_check(reached, $sformatf("%s: cores %0d..%0d not at ratio %0d after %0d cycles", why, first,
                                first + count - 1, ratio, limit));
  endtask

  // Brings every plane to the top point with every core at 255.
  task automatic dv_raise_all();
    dv_sw_caps(0, NUM_CORES, 255);
    dv_commit();
    dv_wait_ratio(0, NUM_CORES, 255, 4000, "raise to the top point");
    dv_wait_idle(2000, "raise to the top point");
  endtask

  // Status bit as software reads it, cleared afterwards when asked.
  task automatic dv_status(input int bit_index, input bit clear, output bit value);
    bit [31:0] word;
    reg_read(REG_STATUS, word);
    value = word[bit_index];
    if (clear && value) reg_write(REG_STATUS, 32'h1 << bit_index);
  endtask

  task automatic dv_wait_req(input int z, input bit level, input int limit, output int waited);
    waited = 0;
    while (m_vr_req[z] !== level && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Random register writes and commits that leave the droop configuration as
  // it is, for the latency measurements.
  task automatic dv_traffic(input int cycles, input int ctrl);
    longint unsigned stop;
    stop = cycle + cycles;
    while (cycle < stop) begin
      case ($urandom_range(3))
        0: reg_write(reg_sw_cap($urandom_range(NUM_CORES - 1)), {18'd0, 6'd32, 8'(100 + $urandom_range(155))});
        1: reg_write(REG_DROOP_CTRL, ctrl);
        2: dv_commit();
        default: reg_write(REG_IRQ_EN, 32'h1);
      endcase
    end
  endtask

  task automatic dv_droop_ctrl(input int light, input int heavy, input int quiet, output int ctrl);
    ctrl = {16'(quiet), 2'b0, 6'(heavy), 2'b0, 6'(light)};
    reg_write(REG_DROOP_CTRL, ctrl);
  endtask

  // DROOP_LATENCY
  task automatic droop_latency();
    int trials;
    trials = 12;
    dv_begin();
    dv_raise_all();

    for (int t = 0; t < trials; t++) begin
      int light, heavy, quiet, ctrl, core, code, edges;
      bit [31:0] en_word;
      light = 1 + $urandom_range(62);
      heavy = $urandom_range(light);
      quiet = $urandom_range(40);
      dv_droop_ctrl(light, heavy, quiet, ctrl);
      core = $urandom_range(NUM_CORES - 1);
      for (int w = 0; w * 32 < NUM_CORES; w++) begin
        en_word = $urandom();
        if (w == core / 32) en_word[core % 32] = 1'b1;
        if (NUM_CORES - 32 * w < 32) en_word &= (32'h1 << (NUM_CORES - 32 * w)) - 1;
        reg_write(reg_droop_en(w), en_word);
      end
      reg_write(REG_DROOP_CAP, 20 + $urandom_range(200));
      dv_commit();
      code = $urandom_range(light - 1);

      fork
        dv_traffic(120, ctrl);
        begin
          wait_cycles($urandom_range(30));
          @(posedge clk);
          u_droop.set_margin(core, code);
          edges = 0;
          do begin
            @(posedge clk);
            edges++;
            @(negedge clk);
          end while (core_skip[core] !== 1'b1 && edges <= 10);
          tb_measure($sformatf("droop margin %0d below LIGHT %0d to core_skip", code, light), edges, 3);
          tb_check(edges == 3, $sformatf("core %0d skip after %0d cycles, not exactly 3", core, edges));
          wait_cycles($urandom_range(20));
          @(posedge clk);
          u_droop.set_margin(core, 63);
        end
      join
      wait_cycles(quiet + 10);
      tb_check(core_skip === '0, "a skip request still up after the quiet time");
    end
    u_droop.set_all(63);
    sb_finish("droop_latency");
  endtask

  // DROOP_HEAVY
  task automatic droop_heavy();
    int ctrl, edges, core;
    bit value;
    dv_begin();
    dv_raise_all();
    dv_droop_ctrl(20, 10, 30, ctrl);
    reg_write(REG_DROOP_CAP, 40);
    dv_commit();
    dv_status(STS_DROOP_HEAVY, 1'b1, value);
    tb_check(!value, "DROOP_HEAVY set before any heavy droop");

    core = $urandom_range(NUM_CORES - 1);
    @(posedge clk);
    u_droop.set_margin(core, 5);
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
      @(negedge clk);
    end while (dv_core_ratio(core) != 40 && edges <= 10);
    tb_measure("droop margin below HEAVY to the core's ratio", edges, 5);
    tb_check(edges == 5, $sformatf("heavy droop capped core %0d after %0d cycles, not 5", core, edges));

    // light droop keeps the heavy state
    @(posedge clk);
    u_droop.set_margin(core, 15);
    repeat (100) begin
      @(negedge clk);
      if (dv_core_ratio(core) != 40 || core_skip[core] !== 1'b1) begin
        tb_fail("heavy state left while the margin was only below LIGHT");
        break;
      end
    end
    dv_status(STS_DROOP_HEAVY, 1'b1, value);
    tb_check(value, "DROOP_HEAVY not set by a heavy droop");

    // quiet release, then the dwell
    @(posedge clk);
    u_droop.set_margin(core, 20);
    dv_wait_ratio(core, 1, 255, 30 + DV_DWELL + 20, "release after the quiet time");
    dv_check_plane(core / DV_CPP, "heavy droop leaves the plane alone");

    // several cores, random codes around the thresholds
    repeat (300) begin
      u_droop.set_margin($urandom_range(NUM_CORES - 1), $urandom_range(25));
      wait_cycles($urandom_range(6));
      u_droop.set_margin($urandom_range(NUM_CORES - 1), 63);
    end
    u_droop.set_all(63);
    wait_cycles(100);
    sb_finish("droop_heavy");
  endtask

  // DROOP_ENABLE
  task automatic droop_enable();
    int ctrl;
    int core;
    dv_begin();
    dv_raise_all();
    dv_droop_ctrl(30, 20, 8, ctrl);
    reg_write(REG_DROOP_CAP, 50);
    for (int w = 0; w * 32 < NUM_CORES; w++) reg_write(reg_droop_en(w), 32'h0);
    dv_commit();

    // no state while disabled
    u_droop.set_all(2);
    wait_cycles(200);
    tb_check(core_skip === '0, "core_skip with DROOP_EN clear");
    tb_check(dv_ratios_at_most(0, NUM_CORES, 255) && dv_core_ratio(0) == 255,
             "droop cap with DROOP_EN clear");

    // enabling under a deep margin, then clearing in the droop
    for (int t = 0; t < 6; t++) begin
      core = $urandom_range(NUM_CORES - 1);
      reg_write(reg_droop_en(core / 32), 32'h1 << (core % 32));
      dv_commit();
      wait_cycles(20);
      tb_check(core_skip[core] === 1'b1, $sformatf("core %0d no skip after DROOP_EN was set", core));
      reg_write(reg_droop_en(core / 32), 32'h0);
      dv_commit();
      wait_cycles(10);
      tb_check(core_skip === '0, $sformatf("core %0d skip after DROOP_EN was cleared", core));
      dv_wait_ratio(core, 1, 255, DV_DWELL + 20, "droop cap released by DROOP_EN");
    end
    u_droop.set_all(63);
    for (int w = 0; w * 32 < NUM_CORES; w++) reg_write(reg_droop_en(w), 32'hFFFF_FFFF);
    dv_commit();
    wait_cycles(50);
    sb_finish("droop_enable");
  endtask

  // DROOP HISTORY
  // Skip and ratio of one watched core, sampled between edges. The entry of
  // cycle k holds the outputs after edge k. The sampler is started by the
  // tests that read it, not by an always block, because a new static process
  // would reseed the processes declared after it and change the stimulus of
  // the random tests.
  localparam int DV_RING = 4096;

  int dv_watch;
  bit dv_ring_on;
  bit dv_skip_ring[DV_RING];
  int dv_ratio_ring[DV_RING];

  task automatic dv_ring_start(input int core);
    dv_watch = core;
    if (dv_ring_on) return;
    dv_ring_on = 1'b1;
    fork
      forever begin
        @(negedge clk);
        dv_skip_ring[cycle%DV_RING] = core_skip[dv_watch];
        dv_ratio_ring[cycle%DV_RING] = dv_core_ratio(dv_watch);
      end
    join_none
  endtask

  // Edges after from at which the watched skip took value and kept it to the
  // cycle before now, or -1 when it does not hold it then.
  function automatic int dv_skip_edge(input longint unsigned from, input bit value);
    longint unsigned last;
    last = cycle - 1;
    if (last - from >= DV_RING) begin
      tb_fail($sformatf("skip history holds %0d cycles, not the %0d asked for", DV_RING, last - from));
      return -1;
    end
    if (dv_skip_ring[last%DV_RING] != value) return -1;
    for (longint unsigned k = last; k > from; k--)
      if (dv_skip_ring[(k-1)%DV_RING] != value) return int'(k - from);
    return 0;
  endfunction

  function automatic int dv_ratio_edge(input longint unsigned from, input int ratio);
    longint unsigned last;
    last = cycle - 1;
    if (last - from >= DV_RING) begin
      tb_fail($sformatf("ratio history holds %0d cycles, not the %0d asked for", DV_RING, last - from));
      return -1;
    end
    if (dv_ratio_ring[last%DV_RING] != ratio) return -1;
    for (longint unsigned k = last; k > from; k--)
      if (dv_ratio_ring[(k-1)%DV_RING] != ratio) return int'(k - from);
    return 0;
  endfunction

  // Sets a margin just after an edge and returns that edge, so the port
  // register takes the code at the edge after it (edge 1).
  task automatic dv_margin(input int core, input int code, output longint unsigned change);
    @(negedge clk);
    change = cycle + 1;
    @(posedge clk);
    u_droop.set_margin(core, code);
  endtask

  // Commit whose loading edge is read from the COMMIT_DONE interrupt, which
  // rises one edge after the load.
  task automatic dv_commit_edge(output longint unsigned load);
    longint unsigned start;
    start = cycle;
    reg_write(REG_COMMIT, 32'h1);
    do @(negedge clk); while (irq !== 1'b1 && cycle < start + 4 * DV_TICK);
    tb_check(irq === 1'b1, "no COMMIT_DONE interrupt after a commit request");
    load = cycle - 1;
    reg_write(REG_STATUS, 32'h1);
  endtask

  // DROOP_EN words with every core of the build set but the one given
  // (none when core is negative).
  task automatic dv_droop_en_except(input int core);
    for (int w = 0; w * 32 < NUM_CORES; w++) begin
      bit [31:0] word;
      word = (NUM_CORES - 32 * w < 32) ? (32'h1 << (NUM_CORES - 32 * w)) - 1 : 32'hFFFF_FFFF;
      if (core >= 0 && core / 32 == w) word[core%32] = 1'b0;
      reg_write(reg_droop_en(w), word);
    end
  endtask

  // HEAVY DROOP EVENTS
  int dv_log_ptr;

  task automatic dv_log_mark();
    bit [31:0] word;
    reg_read(REG_LOG_STATUS, word);
    dv_log_ptr = word[5:0];
  endtask

  // Cores of the heavy droop events written since the last mark, in log order.
  task automatic dv_log_droop(output int cores[$]);
    bit [31:0] word;
    int next;
    cores.delete();
    wait_cycles(8);
    reg_read(REG_LOG_STATUS, word);
    next = word[5:0];
    while (dv_log_ptr != next) begin
      reg_read(reg_event_log(dv_log_ptr) + 16'd8, word);
      if (word[7:0] == DV_EVT_DROOP_HEAVY) cores.push_back(int'(word[23:16]));
      dv_log_ptr = (dv_log_ptr + 1) % 64;
    end
  endtask

  task automatic dv_check_droop_events(input int first, input int count, input string why);
    int cores[$];
    dv_log_droop(cores);
    tb_check(cores.size() == count, $sformatf("%s: %0d heavy droop events, expected %0d", why, cores.size(),
                                              count));
    foreach (cores[i])
      if (i < count)
        tb_check(cores[i] == first + i, $sformatf("%s: heavy droop event %0d names core %0d, expected %0d", why,
                                                  i, cores[i], first + i));
  endtask

  // DROOP_ENABLE_MID
  // DROOP_EN of a core in a droop is cleared and set again while the margin
  // stays low. Its states end at the edge after the commit loads the active
  // copy and return at that edge when the bit is set again.
  task automatic droop_enable_mid();
    int ctrl;
    bit value;
    dv_begin();
    dv_ring_start(0);
    dv_raise_all();
    dv_droop_ctrl(30, 20, 12, ctrl);
    reg_write(REG_DROOP_CAP, 40);
    dv_commit();
    reg_write(REG_STATUS, 32'h1 << STS_DROOP_HEAVY);
    dv_log_mark();

    for (int t = 0; t < 6; t++) begin
      int core, code, edge_count;
      bit heavy;
      longint unsigned change, load;
      core = $urandom_range(NUM_CORES - 1);
      heavy = (t % 2 == 0);
      code = heavy ? $urandom_range(19) : 20 + $urandom_range(9);
      dv_watch = core;
      dv_margin(core, code, change);
      wait_cycles(30);
      tb_check(dv_skip_edge(change, 1'b1) == 3, $sformatf("core %0d skip not from edge 3 of the droop", core));
      tb_check(dv_core_ratio(core) == (heavy ? 40 : 255),
               $sformatf("core %0d at ratio %0d in a %s droop", core, dv_core_ratio(core), heavy ? "heavy" : "light"));

      // cleared in the droop
      dv_droop_en_except(core);
      dv_commit_edge(load);
      wait_cycles(DV_DWELL + 20);
      edge_count = dv_skip_edge(load, 1'b0);
      tb_check(edge_count == 2, $sformatf("core %0d skip low %0d edges after the commit that cleared DROOP_EN, not 2",
                                          core, edge_count));
      tb_check(dv_core_ratio(core) == 255, $sformatf("core %0d at ratio %0d with DROOP_EN clear", core,
                                                     dv_core_ratio(core)));
      dv_status(STS_DROOP_HEAVY, 1'b1, value);
      tb_check(value == heavy, $sformatf("DROOP_HEAVY %0b after a %s droop", value, heavy ? "heavy" : "light"));
      dv_check_droop_events(core, heavy ? 1 : 0, "droop before DROOP_EN was cleared");

      // set again with the margin still low
      dv_droop_en_except(-1);
      dv_commit_edge(load);
      wait_cycles(20);
      edge_count = dv_skip_edge(load, 1'b1);
      tb_check(edge_count == 2, $sformatf("core %0d skip high %0d edges after the commit that set DROOP_EN, not 2",
                                          core, edge_count));
      if (heavy) begin
        edge_count = dv_ratio_edge(load, 40);
        tb_check(edge_count == 4, $sformatf("core %0d capped %0d edges after DROOP_EN was set, not 4", core,
                                            edge_count));
      end else begin
        tb_check(dv_core_ratio(core) == 255, "light droop capped the ratio after DROOP_EN was set");
      end
      dv_status(STS_DROOP_HEAVY, 1'b1, value);
      tb_check(value == heavy, $sformatf("DROOP_HEAVY %0b after DROOP_EN was set in a %s droop", value,
                                         heavy ? "heavy" : "light"));
      dv_check_droop_events(core, heavy ? 1 : 0, "DROOP_EN set again in the droop");

      // quiet release
      dv_margin(core, 63, change);
      wait_cycles(12 + DV_DWELL + 20);
      tb_check(dv_skip_edge(change, 1'b0) == 14, $sformatf("core %0d skip not released at edge QUIET + 2", core));
      tb_check(dv_core_ratio(core) == 255, $sformatf("core %0d not back at 255 after the release", core));
    end
    u_droop.set_all(63);
    wait_cycles(50);
    sb_finish("droop_enable_mid");
  endtask

  // DROOP_ENABLE_SET
  // A core whose DROOP_EN bit is clear sees a droop code and has neither
  // state. Setting the bit with the code still low starts its states at the
  // edge after the load, so the skip follows at edge 3 of the commit and a
  // heavy droop caps the ratio at edge 5.
  localparam int DV_COMMIT_SKIP = 3;
  localparam int DV_COMMIT_DROOP_RATIO = 5;

  task automatic droop_enable_set();
    int ctrl;
    bit value;
    dv_begin();
    dv_ring_start(0);
    dv_raise_all();
    dv_droop_ctrl(30, 20, 12, ctrl);
    reg_write(REG_DROOP_CAP, 40);
    dv_commit();
    reg_write(REG_STATUS, 32'h1 << STS_DROOP_HEAVY);
    dv_log_mark();

    for (int t = 0; t < 6; t++) begin
      int core, code, latency;
      bit heavy;
      longint unsigned change, load;
      core = $urandom_range(NUM_CORES - 1);
      heavy = (t % 2 == 0);
      code = heavy ? $urandom_range(19) : 20 + $urandom_range(9);
      dv_watch = core;
      dv_droop_en_except(core);
      dv_commit();

      // droop with the bit clear
      dv_margin(core, code, change);
      wait_cycles(30);
      tb_check(dv_skip_edge(change, 1'b0) == 0, $sformatf("core %0d skipped with DROOP_EN clear", core));
      tb_check(dv_ratio_edge(change, 255) == 0, $sformatf("core %0d capped with DROOP_EN clear", core));
      dv_status(STS_DROOP_HEAVY, 1'b0, value);
      tb_check(!value, "DROOP_HEAVY set with DROOP_EN clear");

      // set with the code still low
      dv_droop_en_except(-1);
      dv_commit_edge(load);
      wait_cycles(20);
      latency = dv_skip_edge(load, 1'b1) + 1;
      tb_measure("DROOP_EN set in a droop, commit to core_skip", latency, DV_COMMIT_SKIP);
      tb_check(latency == DV_COMMIT_SKIP, $sformatf("core %0d skip from edge %0d of the commit that set DROOP_EN, not %0d",
                                                    core, latency, DV_COMMIT_SKIP));
      if (heavy) begin
        latency = dv_ratio_edge(load, 40) + 1;
        tb_measure("DROOP_EN set below HEAVY, commit to the core's ratio", latency, DV_COMMIT_DROOP_RATIO);
        tb_check(latency == DV_COMMIT_DROOP_RATIO,
                 $sformatf("core %0d capped from edge %0d of the commit that set DROOP_EN, not %0d", core, latency,
                           DV_COMMIT_DROOP_RATIO));
      end else begin
        tb_check(dv_ratio_edge(load, 255) == 0, "light droop capped the ratio after DROOP_EN was set");
      end
      dv_status(STS_DROOP_HEAVY, 1'b1, value);
      tb_check(value == heavy, $sformatf("DROOP_HEAVY %0b after DROOP_EN was set in a %s droop", value,
                                         heavy ? "heavy" : "light"));
      dv_check_droop_events(core, heavy ? 1 : 0, "DROOP_EN set in a droop");

      // quiet release
      dv_margin(core, 63, change);
      wait_cycles(12 + DV_DWELL + 20);
      tb_check(dv_skip_edge(change, 1'b0) == 14, $sformatf("core %0d skip not released at edge QUIET + 2", core));
      tb_check(dv_core_ratio(core) == 255, $sformatf("core %0d not back at 255 after the release", core));
    end
    sb_finish("droop_enable_set");
  endtask

  // DROOP_QUIET
  // The release comes once the code has been at or above both thresholds for
  // QUIET samples, so core_skip falls at edge QUIET + 2 of the quiet code
  // (QUIET of 0 acting as 1).
  task automatic dv_quiet_trial(input int core, input int quiet, input int code, input int quiet_code);
    int expected, edge_count;
    longint unsigned change;
    expected = ((quiet == 0) ? 1 : quiet) + 2;
    dv_margin(core, code, change);
    wait_cycles(10 + $urandom_range(20));
    dv_margin(core, quiet_code, change);
    if (expected > 200) begin
      // one sample below LIGHT in the middle restarts the count
      wait_cycles(expected / 2);
      tb_check(core_skip[core] === 1'b1, $sformatf("QUIET %0d: skip released in the middle of the count", quiet));
      dv_margin(core, code, change);
      dv_margin(core, quiet_code, change);
      wait_cycles(expected - 8);
    end
    do @(negedge clk); while (core_skip[core] === 1'b1 && cycle < change + expected + 20);
    edge_count = int'(cycle - change);
    tb_check(edge_count == expected, $sformatf("QUIET %0d, quiet code %0d: skip fell at edge %0d, not %0d", quiet,
                                               quiet_code, edge_count, expected));
    tb_info($sformatf("QUIET %0d: core %0d skip fell at edge %0d of the quiet code", quiet, core, edge_count));
    wait_cycles(8);
    tb_check(core_skip[core] === 1'b0, $sformatf("QUIET %0d: skip rose again after the release", quiet));
  endtask

  task automatic droop_quiet();
    int ctrl, core, edge_count;
    longint unsigned change, load;
    dv_begin();
    dv_ring_start(0);
    dv_raise_all();
    reg_write(REG_DROOP_CAP, 40);
    for (int q = 0; q < 4; q++) begin
      int quiet;
      quiet = (q == 0) ? 0 : (q == 1) ? 1 : (q == 2) ? 2 + $urandom_range(40) : 65535;
      dv_droop_ctrl(30, 20, quiet, ctrl);
      dv_commit();
      for (int t = 0; t < ((quiet == 65535) ? 1 : 4); t++) begin
        core = $urandom_range(NUM_CORES - 1);
        // heavy and light droops, released at a code equal to LIGHT and above
        dv_quiet_trial(core, quiet, (t % 2 == 0) ? 10 : 25, (t < 2) ? 30 : 63);
        wait_cycles(DV_DWELL + 20);
        tb_check(dv_core_ratio(core) == 255, $sformatf("core %0d not back at 255 after the release", core));
      end
    end

    // a commit that lowers QUIET in a count ends it at the next edge
    core = $urandom_range(NUM_CORES - 1);
    dv_watch = core;
    dv_margin(core, 10, change);
    wait_cycles(20);
    dv_margin(core, 63, change);
    wait_cycles(200);
    dv_droop_ctrl(30, 20, 1, ctrl);
    dv_commit_edge(load);
    wait_cycles(10);
    edge_count = dv_skip_edge(load, 1'b0);
    tb_check(edge_count == 2, $sformatf("skip low %0d edges after the commit that lowered QUIET, not 2", edge_count));
    u_droop.set_all(63);
    wait_cycles(DV_DWELL + 40);
    sb_finish("droop_quiet");
  endtask

  // DROOP_LIGHT_HEAVY
  // Light to heavy and heavy to light with no quiet gap. A light droop skips
  // without a cap, and a heavy state stays until the quiet release.
  task automatic droop_light_heavy();
    int ctrl, core, edge_count;
    longint unsigned change;
    bit value;
    dv_begin();
    dv_ring_start(0);
    dv_raise_all();
    dv_droop_ctrl(30, 20, 24, ctrl);
    reg_write(REG_DROOP_CAP, 40);
    dv_commit();
    reg_write(REG_STATUS, 32'h1 << STS_DROOP_HEAVY);
    dv_log_mark();

    for (int t = 0; t < 3; t++) begin
      longint unsigned light_at, heavy_at;
      core = $urandom_range(NUM_CORES - 1);
      dv_watch = core;

      // light only, at HEAVY itself
      dv_margin(core, (t == 0) ? 20 : 20 + $urandom_range(9), light_at);
      wait_cycles(200);
      tb_check(dv_skip_edge(light_at, 1'b1) == 3, $sformatf("core %0d light droop: skip not from edge 3", core));
      tb_check(dv_ratio_edge(light_at, 255) == 0, $sformatf("core %0d light droop moved the ratio", core));
      dv_status(STS_DROOP_HEAVY, 1'b0, value);
      tb_check(!value, "DROOP_HEAVY set by a light droop");

      // light to heavy
      dv_margin(core, $urandom_range(19), heavy_at);
      wait_cycles(20);
      edge_count = dv_ratio_edge(heavy_at, 40);
      tb_measure("light to heavy droop, margin to the core's ratio", edge_count, 5);
      tb_check(edge_count == 5, $sformatf("core %0d light to heavy capped at edge %0d, not 5", core, edge_count));
      tb_check(dv_skip_edge(light_at, 1'b1) == 3, $sformatf("core %0d skip dropped between light and heavy", core));
      dv_status(STS_DROOP_HEAVY, 1'b1, value);
      tb_check(value, "DROOP_HEAVY not set by light to heavy");
      dv_check_droop_events(core, 1, "light to heavy");

      // heavy to light stays heavy, and heavy again is no new rise
      dv_margin(core, 20 + $urandom_range(9), change);
      wait_cycles(100);
      tb_check(dv_ratio_edge(heavy_at, 40) == 5, $sformatf("core %0d left the droop cap in a light droop", core));
      tb_check(dv_skip_edge(light_at, 1'b1) == 3, $sformatf("core %0d skip dropped in a light droop", core));
      dv_margin(core, $urandom_range(19), change);
      wait_cycles(30);
      dv_margin(core, 25, change);
      wait_cycles(10);
      tb_check(dv_ratio_edge(heavy_at, 40) == 5, $sformatf("core %0d left the droop cap before the release", core));
      dv_status(STS_DROOP_HEAVY, 1'b0, value);
      tb_check(!value, "DROOP_HEAVY set again while the heavy state held");
      dv_check_droop_events(core, 0, "heavy again before the release");

      // release at LIGHT: both states at once
      dv_margin(core, 30, change);
      wait_cycles(24 + 8);
      tb_check(dv_skip_edge(change, 1'b0) == 26, $sformatf("core %0d skip not released at edge QUIET + 2", core));
      tb_check(dv_ratio_edge(heavy_at, 40) == 5, $sformatf("core %0d droop cap released before the skip", core));
      wait_cycles(DV_DWELL + 20);
      tb_check(dv_core_ratio(core) == 255, $sformatf("core %0d not back at 255 after the release", core));
    end

    // HEAVY above LIGHT: a code between them is a heavy droop
    dv_droop_ctrl(10, 20, 24, ctrl);
    dv_commit();
    core = $urandom_range(NUM_CORES - 1);
    dv_watch = core;
    dv_margin(core, 15, change);
    wait_cycles(20);
    tb_check(dv_skip_edge(change, 1'b1) == 3, "code between LIGHT and HEAVY gave no skip");
    tb_check(dv_ratio_edge(change, 40) == 5, "code between LIGHT and HEAVY gave no droop cap at edge 5");
    dv_check_droop_events(core, 1, "HEAVY above LIGHT");
    u_droop.set_all(63);
    wait_cycles(24 + DV_DWELL + 40);
    sb_finish("droop_light_heavy");
  endtask

  // DROOP_SOLE_WINNER
  // The droop cap alone sets the ratio, with the other sources inactive and
  // then active above it. Inside the droop only the droop slot of the core's
  // residency counters may count, and with an equal software cap both count.
  task automatic dv_read_slots(input int core, output longint unsigned values[9], output longint unsigned edges[9]);
    for (int k = 0; k < 9; k++) begin
      bit [31:0] low_word, high_word;
      reg_read(reg_residency(core, k), low_word);
      edges[k] = apb_drv.last_access_edge;
      reg_read(reg_residency(core, k) + 16'd4, high_word);
      values[k] = {high_word[15:0], low_word};
    end
  endtask

  task automatic dv_sole_window(input int core, input bit [8:0] counting, input string why);
    longint unsigned counts_before[9], counts_after[9], edges_before[9], edges_after[9];
    dv_read_slots(core, counts_before, edges_before);
    wait_cycles(300);
    dv_read_slots(core, counts_after, edges_after);
    for (int k = 0; k < 9; k++) begin
      longint unsigned span, delta;
      span = edges_after[k] - edges_before[k];
      delta = counts_after[k] - counts_before[k];
      if (counting[k])
        tb_check(delta + 2 >= span && delta <= span + 2,
                 $sformatf("%s: core %0d slot %0d counted %0d in %0d cycles", why, core, k, delta, span));
      else
        tb_check(delta == 0, $sformatf("%s: core %0d slot %0d counted %0d cycles", why, core, k, delta));
    end
    tlm_read_core(core);
  endtask

  task automatic droop_sole_winner();
    int ctrl, core, edge_count;
    longint unsigned change;
    dv_begin();
    dv_ring_start(0);
    dv_raise_all();
    dv_droop_ctrl(30, 20, 16, ctrl);
    reg_write(REG_DROOP_CAP, 40);
    dv_commit();

    // every other source inactive
    core = $urandom_range(NUM_CORES - 1);
    dv_watch = core;
    dv_margin(core, 5, change);
    wait_cycles(20);
    edge_count = dv_ratio_edge(change, 40);
    tb_check(edge_count == 5, $sformatf("sole droop capped core %0d at edge %0d, not 5", core, edge_count));
    dv_sole_window(core, 9'h001, "droop alone");
    tb_check(dv_ratio_edge(change, 40) == 5, "sole droop cap left the core during the window");
    dv_margin(core, 63, change);
    wait_cycles(16 + DV_DWELL + 20);
    dv_sole_window(core, 9'h100, "after the droop");

    // software, PROCHOT and VRHOT active above the droop cap
    core = $urandom_range(NUM_CORES - 1);
    dv_watch = core;
    dv_sw_caps(0, NUM_CORES, 200);
    reg_write(REG_CAP_PROCHOT, {18'd0, 6'd32, 8'd150});
    reg_write(REG_CAP_VRHOT, {18'd0, 6'd32, 8'd120});
    dv_commit();
    u_prochot.other_drive(1'b1);
    u_vr.set_vrhot(core / DV_CPP, 1'b1);
    wait_cycles(DV_TICK * (DV_HOLD + 2));
    dv_wait_idle(4000, "VRHOT lowering");
    tb_check(dv_core_ratio(core) == 120, $sformatf("core %0d at %0d under VRHOT", core, dv_core_ratio(core)));
    dv_sole_window(core, 9'h004, "VRHOT below the others");
    dv_margin(core, $urandom_range(19), change);
    wait_cycles(20);
    edge_count = dv_ratio_edge(change, 40);
    tb_check(edge_count == 5, $sformatf("droop below active sources capped core %0d at edge %0d, not 5", core,
                                        edge_count));
    dv_sole_window(core, 9'h001, "droop below the active sources");

    // software cap tied with the droop cap
    reg_write(reg_sw_cap(core), {18'd0, 6'd32, 8'd40});
    dv_commit();
    wait_cycles(10);
    dv_sole_window(core, 9'h021, "software tied with the droop");
    tb_check(dv_core_ratio(core) == 40, "tied caps moved the ratio");

    u_droop.set_all(63);
    u_prochot.other_drive(1'b0);
    u_vr.set_vrhot(core / DV_CPP, 1'b0);
    wait_cycles(200);
    sb_finish("droop_sole_winner");
  endtask

  // DROOP_PLANE
  // Every core of one plane droops in the same cycle. Each skips at edge 3
  // and is capped at edge 5, no other core moves, and the plane's voltage
  // stays, because the need comes from the no-droop desired ratios.
  task automatic droop_plane();
    int ctrl;
    bit stray;
    bit [31:0] state_before, state_after;
    dv_begin();
    dv_ring_start(0);
    dv_raise_all();
    dv_droop_ctrl(30, 20, 40, ctrl);
    reg_write(REG_DROOP_CAP, 40);
    dv_commit();
    reg_write(REG_STATUS, 32'h1 << STS_DROOP_HEAVY);

    for (int t = 0; t < 2; t++) begin
      int z, first;
      int skip_edge[NUM_CORES];
      int ratio_edge[NUM_CORES];
      bit value;
      z = (t == 0) ? NUM_PLANES - 1 : $urandom_range(NUM_PLANES - 1);
      first = z * DV_CPP;
      dv_read_plane(z, state_before);
      dv_log_mark();
      for (int c = 0; c < NUM_CORES; c++) begin
        skip_edge[c] = 0;
        ratio_edge[c] = 0;
      end

      @(posedge clk);
      for (int c = first; c < first + DV_CPP; c++) u_droop.set_margin(c, (t == 0) ? 5 : $urandom_range(19));
      stray = 1'b0;
      for (int n = 1; n <= DV_TICK * DV_HOLD * 4; n++) begin
        @(posedge clk);
        @(negedge clk);
        if (m_vr_req[z] === 1'b1) stray = 1'b1;
        for (int c = 0; c < NUM_CORES; c++) begin
          bit in_plane;
          in_plane = (c >= first && c < first + DV_CPP);
          if (core_skip[c] !== in_plane) skip_edge[c] = n + 1;
          if (dv_core_ratio(c) != (in_plane ? 40 : 255)) ratio_edge[c] = n + 1;
        end
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        bit in_plane;
        in_plane = (c >= first && c < first + DV_CPP);
        tb_check(skip_edge[c] == (in_plane ? 3 : 0), $sformatf("plane %0d droop: core %0d skip settled at edge %0d",
                                                            z, c, skip_edge[c]));
        tb_check(ratio_edge[c] == (in_plane ? 5 : 0), $sformatf("plane %0d droop: core %0d ratio settled at edge %0d",
                                                             z, c, ratio_edge[c]));
      end
      tb_check(!stray, $sformatf("plane %0d request during the droop of every core", z));
      dv_read_plane(z, state_after);
      tb_check(state_after == state_before, $sformatf("plane %0d PLANE_STATE 0x%08h, was 0x%08h", z, state_after,
                                                      state_before));
      dv_status(STS_DROOP_HEAVY, 1'b1, value);
      tb_check(value, "DROOP_HEAVY not set by the plane droop");
      dv_check_droop_events(first, DV_CPP, "plane droop");

      @(posedge clk);
      for (int c = first; c < first + DV_CPP; c++) u_droop.set_margin(c, 63);
      wait_cycles(40 + 4);
      tb_check(core_skip === '0, "a skip still up after the plane's quiet release");
      dv_wait_ratio(first, DV_CPP, 255, DV_DWELL + 20, "plane after the droop");
      dv_check_plane(z, "after the plane droop");
    end

    // a plane droop during a lowering of that plane
    dv_sw_caps(0, DV_CPP, 100);
    dv_commit();
    wait_cycles(DV_TICK * (DV_HOLD - 1));
    @(posedge clk);
    for (int c = 0; c < DV_CPP; c++) u_droop.set_margin(c, 5);
    wait_cycles(DV_TICK * 4);
    tb_check(dv_ratios_at_most(0, DV_CPP, 40), "plane 0 above the droop ratio during the lowering");
    u_droop.set_all(63);
    wait_cycles(DV_TICK * (DV_HOLD + 2));
    dv_wait_idle(4000, "lowering with a plane droop");
    tb_check(u_vr.vid_of(0) == dv_need_of(100), $sformatf("rail at 0x%02h after the lowering, need 0x%02h",
                                                          u_vr.vid_of(0), dv_need_of(100)));
    dv_wait_ratio(0, DV_CPP, 100, 200, "plane 0 after the droop in the lowering");
    dv_check_plane(0, "lowering with a plane droop");
    sb_finish("droop_plane");
  endtask

  // DVFS_BOOT
  // The regulator holds its acknowledge and rests below the boot VID, so the
  // boot waits; point 0 sits at VID 0 to show that only the boot rule keeps
  // the ceiling at the boot ratio.
  task automatic dvfs_boot();
    int waited;
    longint unsigned req_fall;
    longint unsigned ratio_rise;
    bit [31:0] word;
    for (int z = 0; z < NUM_PLANES; z++) begin
      u_vr.set_ack_stuck(z, 1);
      u_vr.set_vid(z, 'h30);
    end
    do_reset(4);
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, {16'd1, 16'(DV_TICK)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'(DV_DWELL)});
    reg_write(REG_DVFS_TIMEOUT, 1000);
    dv_default_table();
    dv_vid[0] = 0;
    dv_ratio[0] = 20;
    dv_ratio[1] = 32;
    dv_write_table();
    dv_commit();

    repeat (200) begin
      @(negedge clk);
      if (m_vr_req !== '0 || !dv_ratios_at_most(0, NUM_CORES, 8)) begin
        tb_fail("boot request or a ratio above the boot ratio while the acknowledge is high");
        break;
      end
    end
    for (int z = 0; z < NUM_PLANES; z++) begin
      dv_read_plane(z, word);
      tb_check(word[27:24] == DV_BOOT_WAIT && word[23:16] == 8,
               $sformatf("plane %0d PLANE_STATE 0x%08h during the boot wait", z, word));
    end

    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_ack_stuck(z, 0);
    dv_wait_req(0, 1'b1, 200, waited);
    tb_check(waited < 200, "no boot request after the acknowledge fell");
    tb_check(m_vr_vid[7:0] == 'h40, $sformatf("boot request for VID 0x%02h", m_vr_vid[7:0]));
    dv_read_plane(0, word);
    tb_check(word[27:24] == DV_BOOT_REQ, $sformatf("PLANE_STATE 0x%08h during the boot request", word));
    while (m_vr_req[0] === 1'b1) begin
      @(negedge clk);
      if (!dv_ratios_at_most(0, DV_CPP, 8)) tb_fail("plane 0 above the boot ratio during the boot handshake");
    end
    req_fall = cycle;
    while (dv_ratios_at_most(0, DV_CPP, 8) && cycle < req_fall + 100) @(negedge clk);
    ratio_rise = cycle;
    tb_check(ratio_rise > req_fall, "ratio rose before the boot handshake completed");
    $display("MEASURE boot request fall to ratio above the boot ratio = %0d cycles (window 1 to 3)",
             ratio_rise - req_fall);
    tb_check(ratio_rise - req_fall >= 1 && ratio_rise - req_fall <= 3,
             $sformatf("ceiling rose %0d cycles after the boot request fell", ratio_rise - req_fall));
    dv_wait_idle(4000, "after the boot");
    for (int z = 0; z < NUM_PLANES; z++) dv_check_plane(z, "after the boot");
    sb_finish("dvfs_boot");
  endtask

  // DVFS_RAISE_LOWER
  task automatic dvfs_raise_lower();
    int waited, low_vid, mid_vid;
    longint unsigned need_drop, req_rise, ack_rise, first_fast;
    bit [31:0] word;
    bit stray;
    dv_begin();
    dv_raise_all();

    // lower: frequency first, after the hold
    low_vid = dv_need_of(40);
    dv_sw_caps(0, NUM_CORES, 40);
    fork
      dv_commit();
      begin
        @(posedge irq);
        need_drop = cycle;
      end
    join
    dv_wait_req(0, 1'b1, DV_TICK * (DV_HOLD + 3), waited);
    req_rise = cycle;
    tb_check(m_vr_req[0] === 1'b1, "no lowering request after the hold");
    tb_check(m_vr_vid[7:0] == low_vid, $sformatf("lowering to 0x%02h, need 0x%02h", m_vr_vid[7:0], low_vid));
    tb_check(dv_ratios_at_most(0, DV_CPP, dv_ceiling_of(low_vid)), "lowering request with a core above the new ceiling");
    tb_check(u_vr.vid_of(0) == dv_vid[15], "rail moved before the lowering request");
    $display("MEASURE lowering hold = %0d cycles (%0d ticks of %0d cycles)", req_rise - need_drop, DV_HOLD,
             DV_TICK);
    tb_check(req_rise - need_drop >= (DV_HOLD - 1) * DV_TICK && req_rise - need_drop <= (DV_HOLD + 1) * DV_TICK + 16,
             $sformatf("lowering request %0d cycles after the need fell", req_rise - need_drop));
    dv_wait_idle(4000, "lowering");
    tb_check(u_vr.vid_of(0) == low_vid, "rail not at the lowered VID");
    for (int z = 0; z < NUM_PLANES; z++) dv_check_plane(z, "after the lowering");

    // raise: voltage first
    dv_sw_caps(0, NUM_CORES, 255);
    dv_commit();
    dv_wait_req(0, 1'b1, 200, waited);
    tb_check(m_vr_vid[7:0] == dv_vid[15], $sformatf("raise to 0x%02h", m_vr_vid[7:0]));
    first_fast = 0;
    ack_rise = 0;
    while (m_vr_req[0] === 1'b1 || first_fast == 0) begin
      @(negedge clk);
      if (m_vr_ack[0] === 1'b1 && ack_rise == 0) ack_rise = cycle;
      if (!dv_ratios_at_most(0, DV_CPP, 40) && first_fast == 0) first_fast = cycle;
      if (cycle > req_rise + 5000) break;
    end
    tb_check(ack_rise != 0 && first_fast > ack_rise,
             $sformatf("plane 0 ratio above 40 at cycle %0d, acknowledge at %0d", first_fast, ack_rise));
    dv_wait_idle(4000, "raise");

    // abandon: a slow core holds the clamp, then the need comes back up
    mid_vid = dv_need_of(120);
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    u_clkgen.set_settle(3000);
    dv_sw_caps(1, 1, 24);
    dv_commit();
    stray = 1'b0;
    fork
      begin
        dv_wait_state(0, DV_CLAMP, DV_TICK * (DV_HOLD + 4), "lowering held by a slow core");
        dv_read_plane(0, word);
        tb_check(word[15:8] == low_vid && word[7:0] == dv_vid[15],
                 $sformatf("PLANE_STATE 0x%08h in the clamp", word));
        dv_sw_caps(0, 1, 120);
        dv_commit();
        wait_cycles(DV_DWELL + 20);
        dv_read_plane(0, word);
        tb_check(word[15:8] == dv_vid[15] && word[27:24] == DV_IDLE,
                 $sformatf("PLANE_STATE 0x%08h after the need came back", word));
      end
      begin
        longint unsigned stop;
        stop = cycle + DV_TICK * (DV_HOLD + 8) + 200;
        while (cycle < stop) begin
          @(negedge clk);
          if (m_vr_req[0] === 1'b1) stray = 1'b1;
        end
      end
    join
    tb_check(!stray, "plane 0 request during the abandoned lowering");
    u_clkgen.set_settle(3);
    wait_cycles(DV_TICK * (DV_HOLD + 2));
    dv_wait_idle(4000, "lowering after the abandon");
    dv_check_plane(0, "lowering to the middle point");
    tb_check(u_vr.vid_of(0) == mid_vid, $sformatf("rail at 0x%02h, not 0x%02h", u_vr.vid_of(0), mid_vid));
    sb_finish("dvfs_raise_lower");
  endtask

  // DVFS_ABANDON
  // A slow core holds a lowering in its clamp. A need that rises above the
  // target abandons it before any request, and a need that rises only to the
  // target does not.
  task automatic dvfs_abandon();
    int top_vid, low_vid, mid_vid, step_vid, waited, rise;
    longint unsigned load;
    bit [31:0] word;
    bit done, stray_req, stray_vid;
    dv_begin();
    dv_raise_all();
    top_vid = dv_vid[15];
    low_vid = dv_need_of(40);
    mid_vid = dv_need_of(120);

    // need above the target
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    u_clkgen.set_settle(3000);
    dv_sw_caps(1, 1, 24);
    dv_commit();
    done = 1'b0;
    stray_req = 1'b0;
    stray_vid = 1'b0;
    fork
      begin
        dv_wait_state(0, DV_CLAMP, DV_TICK * (DV_HOLD + 4), "lowering held by a slow core");
        dv_read_plane(0, word);
        tb_check(word[7:0] == top_vid && word[15:8] == low_vid && word[23:16] == dv_ceiling_of(low_vid),
                 $sformatf("PLANE_STATE 0x%08h in the clamp", word));
        dv_check_plane(0, "clamp before the abandon");
        dv_sw_caps(0, 1, 120);
        dv_commit_edge(load);
        dv_wait_ratio(0, 1, 120, DV_DWELL + 40, "core 0 above the clamp's ceiling after the abandon");
        rise = int'(cycle - load);
        tb_info($sformatf("abandon: core 0 at ratio 120 %0d cycles after the commit, DWELL %0d", rise, DV_DWELL));
        tb_check(rise >= DV_DWELL + 4 && rise <= DV_DWELL + 14,
                 $sformatf("core 0 raised %0d cycles after the commit, outside DWELL + 4 to DWELL + 14", rise));
        dv_read_plane(0, word);
        tb_check(word[27:24] == DV_IDLE && word[15:8] == top_vid && word[7:0] == top_vid &&
                 word[23:16] == dv_ceiling_of(top_vid),
                 $sformatf("PLANE_STATE 0x%08h after the abandon", word));
        done = 1'b1;
      end
      begin
        while (!done) begin
          @(negedge clk);
          if (m_vr_req[0] === 1'b1) stray_req = 1'b1;
          if (m_vr_vid[7:0] !== 8'(top_vid)) stray_vid = 1'b1;
        end
      end
    join
    tb_check(!stray_req, "plane 0 request during the abandoned lowering");
    tb_check(!stray_vid, "abandoned lowering target put on m_vr_vid");
    tb_check(u_vr.vid_of(0) == top_vid, "rail moved in the abandoned lowering");

    // the next lowering goes out once the slow core settles
    u_clkgen.set_settle(3);
    wait_cycles(DV_TICK * (DV_HOLD + 2));
    dv_wait_idle(4000, "lowering after the abandon");
    tb_check(u_vr.vid_of(0) == mid_vid, $sformatf("rail at 0x%02h after the abandon, not 0x%02h", u_vr.vid_of(0),
                                                  mid_vid));
    dv_check_plane(0, "lowering after the abandon");

    // need up to the target only
    dv_raise_all();
    step_vid = dv_need_of(20);
    tb_check(dv_need_of(24) == step_vid, "table gives ratios 20 and 24 different needs");
    dv_sw_caps(0, NUM_CORES, 20);
    dv_commit();
    u_clkgen.set_settle(3000);
    dv_sw_caps(1, 1, 10);
    dv_commit();
    dv_wait_state(0, DV_CLAMP, DV_TICK * (DV_HOLD + 4), "second lowering held by a slow core");
    dv_sw_caps(0, 1, 24);
    dv_commit();
    stray_req = 1'b0;
    repeat (DV_DWELL + 100) begin
      @(negedge clk);
      if (m_vr_req[0] === 1'b1) stray_req = 1'b1;
    end
    tb_check(!stray_req, "lowering request before the slow core settled");
    tb_check(dv_core_ratio(0) == 24, $sformatf("core 0 at %0d in the clamp, cap 24", dv_core_ratio(0)));
    dv_read_plane(0, word);
    tb_check(word[27:24] == DV_CLAMP && word[15:8] == step_vid,
             $sformatf("PLANE_STATE 0x%08h after the need rose to the target", word));
    u_clkgen.set_settle(3);
    dv_wait_req(0, 1'b1, 200, waited);
    tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == step_vid,
             $sformatf("no lowering request to 0x%02h after the slow core settled", step_vid));
    dv_wait_idle(4000, "lowering with the need at the target");
    tb_check(u_vr.vid_of(0) == step_vid, $sformatf("rail at 0x%02h, not 0x%02h", u_vr.vid_of(0), step_vid));
    dv_check_plane(0, "lowering with the need at the target");
    sb_finish("dvfs_abandon");
  endtask

  // DVFS_TIMEOUT
  task automatic dvfs_timeout();
    int waited, low_vid;
    longint unsigned rise;
    bit value;
    bit [31:0] word;
    dv_begin();
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    wait_cycles(DV_TICK * (DV_HOLD + 2));
    dv_wait_idle(3000, "start");
    low_vid = dv_need_of(40);

    // raise with no acknowledge times out
    u_vr.set_ack_stuck(0, 2);
    dv_sw_caps(0, NUM_CORES, 255);
    dv_commit();
    dv_wait_req(0, 1'b1, 200, waited);
    rise = cycle;
    dv_wait_req(0, 1'b0, DV_TICK * (DV_TIMEOUT + 4), waited);
    tb_check(m_vr_req[0] === 1'b0, "raise request did not time out");
    $display("MEASURE raise timeout = %0d cycles (%0d ticks of %0d cycles)", cycle - rise, DV_TIMEOUT, DV_TICK);
    tb_check(cycle - rise >= (DV_TIMEOUT - 1) * DV_TICK && cycle - rise <= (DV_TIMEOUT + 1) * DV_TICK + 8,
             $sformatf("timeout after %0d cycles", cycle - rise));
    wait_cycles(8);
    dv_status(STS_VR_TIMEOUT, 1'b0, value);
    tb_check(value, "VR_TIMEOUT not set by a timeout");
    dv_read_plane(0, word);
    tb_check(word[28] && word[27:24] == DV_FAULT && word[7:0] == low_vid,
             $sformatf("PLANE_STATE 0x%08h after the raise timeout", word));

    // a late acknowledge stays high: no request may take it
    u_vr.set_ack_stuck(0, 1);
    wait_cycles(10);
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    wait_cycles(DV_TICK * (DV_TIMEOUT + 3));
    tb_check(m_vr_req[0] === 1'b0, "request started with the acknowledge stuck high");
    dv_status(STS_VR_TIMEOUT, 1'b0, value);
    tb_check(value, "no timeout while waiting for a stuck acknowledge to fall");
    tb_check(dv_ratios_at_most(0, DV_CPP, dv_ceiling_of(low_vid)), "ceiling rose on a stale acknowledge");
    u_vr.set_ack_stuck(0, 0);
    wait_cycles(10);
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    dv_wait_idle(4000, "raise after the fault cleared");
    dv_check_plane(0, "raise after the fault cleared");
    tb_check(u_vr.vid_of(0) == dv_vid[15], "rail not raised after the fault cleared");

    // lowering that times out with the rail already at the lower VID
    u_vr.set_ack_stuck(0, 2);
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    dv_wait_req(0, 1'b1, DV_TICK * (DV_HOLD + 3), waited);
    dv_wait_req(0, 1'b0, DV_TICK * (DV_TIMEOUT + 4), waited);
    tb_check(u_vr.vid_of(0) == low_vid, $sformatf("rail at 0x%02h after the timed-out lowering", u_vr.vid_of(0)));
    wait_cycles(8);
    dv_read_plane(0, word);
    tb_check(word[7:0] == low_vid && word[15:8] == low_vid && word[28],
             $sformatf("PLANE_STATE 0x%08h after the timed-out lowering", word));
    u_vr.set_ack_stuck(0, 0);
    dv_sw_caps(0, NUM_CORES, 255);
    dv_commit();
    wait_cycles(100);
    tb_check(dv_ratios_at_most(0, DV_CPP, dv_ceiling_of(low_vid)), "ceiling above the rail after the fault");
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    dv_wait_idle(4000, "raise after the lowering fault");
    dv_wait_ratio(0, DV_CPP, 255, 500, "raise after the lowering fault");

    // acknowledge that never falls after a completed handshake
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    dv_wait_req(0, 1'b1, DV_TICK * (DV_HOLD + 3), waited);
    wait (m_vr_ack[0] === 1'b1);
    u_vr.set_ack_stuck(0, 1);
    wait_cycles(DV_TICK * (DV_TIMEOUT + 3));
    dv_status(STS_VR_TIMEOUT, 1'b0, value);
    tb_check(value, "no timeout on an acknowledge that never fell");
    dv_check_plane(0, "release timeout");
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    u_vr.set_ack_stuck(0, 0);
    wait_cycles(10);
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    dv_sw_caps(0, NUM_CORES, 255);
    dv_commit();
    wait_cycles(DV_DWELL + 40);
    dv_wait_idle(4000, "end");
    dv_check_plane(0, "end");
    sb_finish("dvfs_timeout");
  endtask

  // DVFS_RESET_LOAD
  task automatic dvfs_reset_load();
    int waited;
    longint unsigned released;
    dv_begin();
    dv_raise_all();

    // regulator high, slow clock generators
    u_clkgen.set_settle(60);
    do_reset(2);
    released = cycle;
    dv_wait_req(0, 1'b1, 400, waited);
    tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == 'h40, "no boot request after a reset under load");
    tb_check(cycle - released >= 60, $sformatf("boot request %0d cycles after reset, before the cores settled",
                                               cycle - released));
    dv_wait_req(0, 1'b0, 1000, waited);
    tb_check(u_vr.vid_of(0) == 'h40, "rail not at the boot VID after the boot handshake");
    u_clkgen.set_settle(3);
    dv_setup();
    dv_wait_idle(4000, "boot from a high rail");

    // regulator parked below the boot VID
    dv_raise_all();
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vid(z, 'h30);
    @(negedge clk);
    rst_n = 1'b1;
    regs.apply_reset(longint'(cycle));
    dv_setup();
    dv_wait_idle(4000, "boot from a low rail");
    dv_raise_all();

    // short reset with the acknowledge still high
    u_vr.set_ack_drop(40);
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    dv_wait_req(0, 1'b1, DV_TICK * (DV_HOLD + 3), waited);
    wait (m_vr_ack[0] === 1'b1);
    do_reset(1);
    released = cycle;
    dv_wait_req(0, 1'b1, 400, waited);
    tb_check(m_vr_ack[0] === 1'b0 && cycle - released >= 40,
             $sformatf("boot request %0d cycles after a short reset with the acknowledge high", cycle - released));
    u_vr.set_ack_drop(2);
    dv_setup();
    dv_wait_idle(4000, "after the short reset");
    sb_finish("dvfs_reset_load");
  endtask

  // DVFS_DWELL_LOWERING
  // Core 0's raise after its dwell lands at offsets around the tick at which
  // the hold of a lowering expires.
  task automatic dvfs_dwell_lowering();
    int abandoned, completed;
    abandoned = 0;
    completed = 0;
    dv_begin();
    dv_raise_all();
    for (int offset = -8; offset <= 8; offset++) begin
      int dwell;
      int waited;
      int lowered_before;
      dwell = (DV_HOLD - 1) * DV_TICK + offset;
      reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'(dwell)});
      dv_sw_caps(0, NUM_CORES, 40);
      dv_commit();
      lowered_before = sb.model.lowered[0];
      dv_sw_caps(0, 1, 255);
      dv_commit();
      wait_cycles(DV_TICK * (DV_HOLD + 2) + 200);
      dv_wait_idle(4000, $sformatf("dwell offset %0d", offset));
      if (sb.model.lowered[0] != lowered_before) completed++;
      else abandoned++;
      dv_sw_caps(0, NUM_CORES, 255);
      dv_commit();
      dv_wait_ratio(0, NUM_CORES, 255, 4000, "back to the top point");
      dv_wait_idle(2000, "back to the top point");
    end
    $display("MEASURE dwell against lowering: %0d lowerings completed, %0d abandoned", completed, abandoned);
    sb_finish("dvfs_dwell_lowering");
  endtask

  // DVFS_DROOP_LEADING
  task automatic dvfs_droop_leading();
    int ctrl, waited;
    bit stray;
    bit [31:0] state_before, state_after;
    dv_begin();
    dv_raise_all();
    dv_droop_ctrl(30, 20, 16, ctrl);
    reg_write(REG_DROOP_CAP, 24);
    dv_sw_caps(1, DV_CPP - 1, 40);
    dv_commit();
    wait_cycles(20);
    dv_read_plane(0, state_before);

    // heavy droop on the leading core for many hold times
    @(posedge clk);
    u_droop.set_margin(0, 3);
    stray = 1'b0;
    repeat (DV_TICK * DV_HOLD * 4) begin
      @(negedge clk);
      if (m_vr_req[0] === 1'b1) stray = 1'b1;
    end
    tb_check(dv_core_ratio(0) == 24, "leading core not at the droop ratio");
    tb_check(!stray, "heavy droop on the leading core started a plane request");
    dv_read_plane(0, state_after);
    tb_check(state_after[7:0] == state_before[7:0], $sformatf("plane 0 VID moved from 0x%02h to 0x%02h", state_before[7:0],
                                                  state_after[7:0]));
    u_droop.set_margin(0, 63);
    dv_wait_ratio(0, 1, 255, 200, "leading core after the droop");

    // droop during a frequency step
    for (int t = 0; t < 6; t++) begin
      int core;
      int delay;
      core = $urandom_range(DV_CPP - 1);
      dv_sw_caps(0, DV_CPP, 40);
      dv_commit();
      dv_wait_idle(2000, "lowering before the step");
      wait_cycles(DV_TICK * (DV_HOLD + 2));
      dv_wait_idle(4000, "lowering before the step");
      dv_sw_caps(0, DV_CPP, 255);
      dv_commit();
      dv_wait_req(0, 1'b1, 300, waited);
      delay = $urandom_range(3);
      if (t % 2 == 0) begin
        while (dv_core_ratio(core) <= 40) @(posedge clk);
        repeat (delay) @(posedge clk);
      end else begin
        repeat (delay * 20) @(posedge clk);
      end
      u_droop.set_margin(core, $urandom_range(19));
      wait_cycles(40 + $urandom_range(100));
      @(posedge clk);
      u_droop.set_margin(core, 63);
      dv_wait_idle(4000, "raise with a droop");
      dv_wait_ratio(0, DV_CPP, 255, 400, "after the droop in the step");
    end
    sb_finish("dvfs_droop_leading");
  endtask

  // DVFS_CAP_BETWEEN
  task automatic dvfs_cap_between();
    dv_begin();
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    wait_cycles(DV_TICK * (DV_HOLD + 2));
    dv_wait_idle(3000, "start");
    for (int t = 0; t < 6; t++) begin
      int waited;
      int cap;
      bit above;
      cap = 60 + $urandom_range(120);
      u_vr.set_slew(1 + t % 3);
      dv_sw_caps(0, NUM_CORES, 255);
      dv_commit();
      dv_wait_req(0, 1'b1, 300, waited);
      wait_cycles($urandom_range(DV_TICK));
      dv_sw_caps(0, DV_CPP, cap);
      dv_commit();
      wait_cycles(4);
      above = 1'b0;
      repeat (400) begin
        @(negedge clk);
        if (!dv_ratios_at_most(0, DV_CPP, cap)) above = 1'b1;
      end
      tb_check(!above, $sformatf("a plane 0 core above the cap %0d around the raise", cap));
      dv_wait_idle(4000, "after the raise");
      dv_sw_caps(0, NUM_CORES, 40);
      dv_commit();
      wait_cycles(DV_TICK * (DV_HOLD + 2));
      dv_wait_idle(4000, "lowering");
    end
    u_vr.set_slew(2);
    sb_finish("dvfs_cap_between");
  endtask

  // DVFS_TABLE_IN_FLIGHT
  task automatic dvfs_table_in_flight();
    dv_begin();
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    wait_cycles(DV_TICK * (DV_HOLD + 2));
    dv_wait_idle(3000, "start");
    for (int t = 0; t < 8; t++) begin
      int waited;
      if (t % 2 == 0) begin
        dv_sw_caps(0, NUM_CORES, 255);
        dv_commit();
      end else begin
        dv_sw_caps(0, NUM_CORES, 40 + $urandom_range(40));
        dv_commit();
      end
      dv_wait_req(0, 1'b1, DV_TICK * (DV_HOLD + 3), waited);
      wait_cycles($urandom_range(20));
      dv_random_table();
      dv_write_table();
      dv_commit();
      wait_cycles(DV_TICK * (DV_HOLD + 2));
      dv_wait_idle(4000, $sformatf("table commit in flight, trial %0d", t));
    end
    sb_finish("dvfs_table_in_flight");
  endtask

  // DVFS_TABLE_REJECT
  task automatic dvfs_table_reject();
    int kept_vid[16];
    int kept_ratio[16];
    bit value;
    dv_begin();
    dv_default_table();
    dv_ratio[0] = 12;
    dv_write_table();
    dv_commit();
    dv_raise_all();
    kept_vid = dv_vid;
    kept_ratio = dv_ratio;

    for (int t = 0; t < 4; t++) begin
      int i;
      i = 1 + $urandom_range(14);
      dv_random_table();
      dv_ratio[0] = 30;
      if (t % 2 == 0) dv_vid[i] = dv_vid[i-1] - 1;
      else dv_ratio[i] = dv_ratio[i-1] - 1;
      dv_write_table();
      dv_commit();
      dv_status(STS_VF_REJECT, 1'b1, value);
      tb_check(value, $sformatf("non-monotone table at point %0d not refused", i));
      for (int k = 0; k < 16; k++) begin
        bit [31:0] word;
        reg_read(reg_vf_point(k), word);
        tb_check(word == {16'd0, 8'(dv_ratio[k]), 8'(dv_vid[k])}, $sformatf("VF_POINT[%0d] reads 0x%08h", k, word));
      end
      dv_sw_caps(0, NUM_CORES, 20 + $urandom_range(200));
      dv_commit();
      wait_cycles(DV_TICK * (DV_HOLD + 2));
      dv_wait_idle(4000, "after the refused table");
      for (int z = 0; z < NUM_PLANES; z++) dv_check_plane(z, "after the refused table");
    end

    // a monotone table is accepted again; every commit of a refused shadow
    // table sets the bit again, so it is cleared just before this commit
    dv_random_table();
    dv_write_table();
    reg_write(REG_STATUS, 32'h1 << STS_VF_REJECT);
    dv_commit();
    dv_status(STS_VF_REJECT, 1'b1, value);
    tb_check(!value, "monotone table refused");
    if (value)
      for (int k = 0; k < 16; k++) tb_info($sformatf("point %0d VID 0x%02h ratio %0d", k, dv_vid[k], dv_ratio[k]));
    dv_vid = kept_vid;
    dv_ratio = kept_ratio;
    dv_write_table();
    dv_commit();

    // refused table keeps the trip ratio of the accepted one
    dv_ratio[0] = 30;
    dv_ratio[1] = 29;
    dv_write_table();
    reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'd255});
    dv_commit();
    u_sensors.send(0, 470);
    u_sensors.send(1, 470);
    wait_cycles(40);
    tb_check(thermtrip_n === 1'b0, "thermal trip did not latch");
    tb_check(dv_core_ratio(0) == 12 && core_clk_en === '0,
             $sformatf("trip ratio %0d, accepted point 0 holds 12", dv_core_ratio(0)));
    sb_finish("dvfs_table_reject");
  endtask

  // DVFS_RANDOM
  // The run is cut into segments, and each segment takes every plane down to
  // point 0 and back up to point 15 at a random cycle of its first half, with
  // the random traffic around it.
  localparam int DV_SEGMENTS = 4;
  localparam int DV_SEGMENT_CYCLES = 15000;
  localparam int DV_MOVE_LIMIT = 6000;

  // Waits until every plane has counted one more raise (or lowering) than in
  // counts, or a lowering plane is already at the VID of point 0. A fault is
  // cleared as it is seen, so that a slow rail does not stop the plane.
  task automatic dv_wait_moves(input bit raise, input int counts[], input int limit, output bit moved[]);
    int waited;
    bit done;
    bit fault;
    bit [31:0] word;
    moved = new[NUM_PLANES];
    waited = 0;
    do begin
      done = 1'b1;
      for (int z = 0; z < NUM_PLANES; z++) begin
        if (!moved[z]) begin
          moved[z] = raise ? sb.model.raised[z] > counts[z] : sb.model.lowered[z] > counts[z];
          if (!moved[z] && !raise && m_vr_req[z] === 1'b0) begin
            dv_read_plane(z, word);
            moved[z] = word[27:24] == DV_IDLE && int'(word[7:0]) == dv_vid[0];
            waited += 3;
          end
        end
        if (!moved[z]) done = 1'b0;
      end
      if (!done) begin
        dv_status(STS_VR_TIMEOUT, 1'b1, fault);
        wait_cycles(16);
        waited += 22;
      end
    end while (!done && waited < limit);
  endtask

  task automatic dv_scheduled_moves(input int segment, ref bit quiet);
    int counts[];
    bit moved[];
    int waited;
    longint unsigned lower_at;
    counts = new[NUM_PLANES];

    // lowering, table committed with the caps
    lower_at = cycle;
    for (int z = 0; z < NUM_PLANES; z++) counts[z] = sb.model.lowered[z];
    dv_sw_caps(0, NUM_CORES, 8);
    dv_random_table();
    dv_write_table();
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    dv_commit();
    dv_wait_moves(1'b0, counts, DV_MOVE_LIMIT, moved);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(moved[z], $sformatf("segment %0d: plane %0d neither lowered nor at point 0", segment, z));

    // raise, table committed once a request is up
    quiet = 1'b1;
    u_prochot.other_drive(1'b0);
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, 1'b0);
    for (int z = 0; z < NUM_PLANES; z++) counts[z] = sb.model.raised[z];
    dv_sw_caps(0, NUM_CORES, 255);
    dv_commit();
    dv_wait_req(0, 1'b1, DV_MOVE_LIMIT, waited);
    wait_cycles($urandom_range(20));
    dv_random_table();
    dv_write_table();
    dv_commit();
    dv_wait_moves(1'b1, counts, DV_MOVE_LIMIT, moved);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(moved[z], $sformatf("segment %0d: plane %0d did not raise to point 15", segment, z));
    tb_info($sformatf("segment %0d: planes lowered from cycle %0d, raised by cycle %0d", segment, lower_at, cycle));
    quiet = 1'b0;
  endtask

  task automatic dvfs_random();
    int ctrl;
    bit quiet;
    longint unsigned stop;
    dv_begin();
    dv_droop_ctrl(20, 10, 12, ctrl);
    reg_write(REG_DROOP_CAP, 16 + $urandom_range(60));
    reg_write(REG_CAP_PROCHOT, {18'd0, 6'd24, 8'(20 + $urandom_range(60))});
    reg_write(REG_CAP_VRHOT, {18'd0, 6'd28, 8'(20 + $urandom_range(60))});
    reg_write(REG_PIN_CTRL, {16'd0, 8'((1 << NUM_PLANES) - 1), 8'd1});
    reg_write(REG_DVFS_TIMEOUT, 40);
    dv_commit();

    quiet = 1'b0;
    stop = cycle + DV_SEGMENTS * DV_SEGMENT_CYCLES;
    fork
      // plant activity
      begin
        while (cycle < stop) begin
          @(posedge clk);
          case ($urandom_range(40))
            0: u_droop.set_margin($urandom_range(NUM_CORES - 1), $urandom_range(25));
            1, 2: u_droop.set_margin($urandom_range(NUM_CORES - 1), 63);
            3: if (!quiet) u_prochot.other_drive($urandom_range(3) == 0);
            4: if (!quiet) u_vr.set_vrhot($urandom_range(NUM_PLANES - 1), $urandom_range(4) == 0);
            5: u_clkgen.set_settle(2 + $urandom_range(8));
            6: u_vr.set_slew(1 + $urandom_range(3));
            default: ;
          endcase
        end
      end
      // software
      for (int segment = 0; segment < DV_SEGMENTS; segment++) begin
        longint unsigned segment_stop, move_at;
        bit moved;
        segment_stop = cycle + DV_SEGMENT_CYCLES;
        if (segment_stop > stop) segment_stop = stop;
        move_at = cycle + $urandom_range(DV_SEGMENT_CYCLES / 2);
        moved = 1'b0;
        while (cycle < segment_stop || !moved) begin
          if (!moved && cycle >= move_at) begin
            dv_scheduled_moves(segment, quiet);
            moved = 1'b1;
            continue;
          end
          case ($urandom_range(9))
            0: begin
              dv_random_table();
              dv_write_table();
            end
            1, 2, 3: begin
              int first;
              first = $urandom_range(NUM_CORES - 1);
              dv_sw_caps(first, 1 + $urandom_range(NUM_CORES - 1 - first), 8 + $urandom_range(247));
            end
            4: reg_write(REG_RESOLVE_CTRL, {8'd0, 8'($urandom_range(4)), 16'(4 + $urandom_range(60))});
            5: reg_write(REG_DVFS_HOLD, 1 + $urandom_range(5));
            6: reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
            default: wait_cycles($urandom_range(200));
          endcase
          dv_commit();
        end
      end
    join
    u_droop.set_all(63);
    u_prochot.other_drive(1'b0);
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, 1'b0);
    wait_cycles(2000);
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    dv_wait_idle(6000, "end of the random run");
    for (int z = 0; z < NUM_PLANES; z++) begin
      $display("MEASURE plane %0d handshakes: %0d raises, %0d lowerings, %0d timeouts", z,
               sb.model.raised[z], sb.model.lowered[z], sb.model.timeouts[z]);
      tb_check(sb.model.raised[z] + sb.model.lowered[z] > 0, $sformatf("plane %0d never moved", z));
    end
    sb_finish("dvfs_random");
  endtask

  // DVFS_HOLD_COMMIT
  // One plane's need falls while DVFS_HOLD is far above the wait, and a
  // commit then lowers the hold in the middle of the count. The hold is
  // judged at ticks, so the lowering starts at the first tick after the
  // commit at which the count reaches the new hold, and its target is on
  // m_vr_vid 6 cycles and m_vr_req up 7 cycles after that tick.
  localparam int DV_TICK_TO_VID = 6;
  localparam int DV_TICK_TO_REQ = 7;

  task automatic dvfs_hold_commit();
    dv_begin();
    dv_raise_all();

    for (int round = 0; round < 3; round++) begin
      int z, counted, hold, ahead, ratio, low_vid, old_vid;
      longint unsigned need_load, hold_load, tick, vid_cycle, req_cycle;
      z = $urandom_range(NUM_PLANES - 1);
      ratio = 24 + $urandom_range(100);
      low_vid = dv_need_of(ratio);
      old_vid = int'(m_vr_vid[z*8+:8]);
      reg_write(REG_DVFS_HOLD, 1000);
      dv_commit();

      // The caps reach the ratios 4 cycles after their commit and the need VID
      // within a few more, well inside the first tick, which is the first one
      // counted. The tick of the hold commit is counted with the old hold.
      dv_sw_caps(z * DV_CPP, DV_CPP, ratio);
      dv_commit_edge(need_load);
      counted = 4 + $urandom_range(12);
      wait_cycles(DV_TICK * counted - 40);
      tb_check(m_vr_req === '0 && int'(m_vr_vid[z*8+:8]) == old_vid, "lowering started inside the long hold");
      ahead = (round == 0) ? 1 : 1 + $urandom_range(3);
      hold = (round == 0) ? 1 + $urandom_range(counted - 1) : counted + ahead;
      reg_write(REG_DVFS_HOLD, hold);
      dv_commit_edge(hold_load);
      counted = int'(hold_load - need_load) / DV_TICK;
      tick = hold_load - 1 + DV_TICK * ((hold - counted > 1) ? hold - counted : 1);
      tb_info($sformatf("plane %0d: need to VID 0x%02h, %0d ticks counted at the commit of hold %0d, lowering tick %0d",
                        z, low_vid, counted, hold, tick));

      // exact cycles of the VID and the request, sampled between edges
      vid_cycle = 0;
      req_cycle = 0;
      while (req_cycle == 0 && cycle < tick + 200) begin
        @(negedge clk);
        if (vid_cycle == 0 && int'(m_vr_vid[z*8+:8]) != old_vid) vid_cycle = cycle;
        if (m_vr_req[z] === 1'b1) req_cycle = cycle;
      end
      tb_check(int'(m_vr_vid[z*8+:8]) == low_vid,
               $sformatf("plane %0d lowering to VID 0x%02h, need 0x%02h", z, m_vr_vid[z*8+:8], low_vid));
      tb_check(vid_cycle == tick + DV_TICK_TO_VID,
               $sformatf("plane %0d m_vr_vid moved in cycle %0d, specified tick %0d + %0d", z, vid_cycle, tick,
                         DV_TICK_TO_VID));
      tb_check(req_cycle == tick + DV_TICK_TO_REQ,
               $sformatf("plane %0d m_vr_req rose in cycle %0d, specified tick %0d + %0d", z, req_cycle, tick,
                         DV_TICK_TO_REQ));
      for (int other = 0; other < NUM_PLANES; other++)
        if (other != z) tb_check(m_vr_req[other] === 1'b0, $sformatf("plane %0d lowered with its need up", other));
      dv_wait_idle(4000, "lowering after the hold commit");
      tb_check(u_vr.vid_of(z) == low_vid, $sformatf("plane %0d rail at 0x%02h, not 0x%02h", z, u_vr.vid_of(z),
                                                    low_vid));

      // back to the top point
      dv_sw_caps(z * DV_CPP, DV_CPP, 255);
      dv_commit();
      dv_wait_ratio(z * DV_CPP, DV_CPP, 255, 4000, "back to the top point");
      dv_wait_idle(2000, "back to the top point");
    end
    sb_finish("dvfs_hold_commit");
  endtask

  task automatic dispatch_dvfs(input string name, output bit found);
    found = 1'b1;
    case (name)
      "droop_latency": droop_latency();
      "droop_heavy": droop_heavy();
      "droop_enable": droop_enable();
      "droop_enable_mid": droop_enable_mid();
      "droop_enable_set": droop_enable_set();
      "droop_quiet": droop_quiet();
      "droop_light_heavy": droop_light_heavy();
      "droop_sole_winner": droop_sole_winner();
      "droop_plane": droop_plane();
      "droop_quiet_top": droop_quiet_top();
      "dvfs_stray_ack": dvfs_stray_ack();
      "dvfs_boot": dvfs_boot();
      "dvfs_raise_lower": dvfs_raise_lower();
      "dvfs_abandon": dvfs_abandon();
      "dvfs_timeout": dvfs_timeout();
      "dvfs_reset_load": dvfs_reset_load();
      "dvfs_dwell_lowering": dvfs_dwell_lowering();
      "dvfs_droop_leading": dvfs_droop_leading();
      "dvfs_cap_between": dvfs_cap_between();
      "dvfs_table_in_flight": dvfs_table_in_flight();
      "dvfs_table_reject": dvfs_table_reject();
      "dvfs_random": dvfs_random();
      "dvfs_hold_commit": dvfs_hold_commit();
      "dvfs_ack_limit_boot": dvfs_ack_limit_boot();
      "dvfs_ack_limit_raise": dvfs_ack_limit_raise();
      "dvfs_ack_limit_zero": dvfs_ack_limit_zero();
      "dvfs_ack_limit_top": dvfs_ack_limit_top();
      "dvfs_ack_limit_clamp": dvfs_ack_limit_clamp();
      "dvfs_ack_limit_chatter": dvfs_ack_limit_chatter();
      "dvfs_ack_limit_setup": dvfs_ack_limit_setup();
      "dvfs_ack_limit_abandon": dvfs_ack_limit_abandon();
      "dvfs_ack_limit_clear": dvfs_ack_limit_clear();
      "dvfs_ack_limit_clear_last": dvfs_ack_limit_clear_last();
      default: found = 1'b0;
    endcase
  endtask

  // STRAY ACKNOWLEDGE AND QUIET COUNT TOP

  // Request edge after a stray acknowledge fell, with the cycle at which
  // m_vr_vid left the VID it held.
  task automatic dv_stray_release(input int z, input int held_vid, input string why,
                                  output longint unsigned vid_cycle);
    longint unsigned fall;
    vid_cycle = 0;
    u_vr.set_ack_stuck(z, 0);
    while (m_vr_ack[z] !== 1'b0) @(negedge clk);
    fall = cycle;
    while (m_vr_req[z] !== 1'b1 && cycle < fall + 200) begin
      @(negedge clk);
      if (m_vr_vid[z*8+:8] != held_vid && vid_cycle == 0) vid_cycle = cycle;
    end
    tb_check(m_vr_req[z] === 1'b1, $sformatf("%s: no request after the stray acknowledge fell", why));
    tb_check(vid_cycle != 0 && vid_cycle + 1 == cycle,
             $sformatf("%s: m_vr_vid moved at cycle %0d, request at %0d", why, vid_cycle, cycle));
  endtask

  // Watches plane z for the given cycles while a stray acknowledge is high:
  // no request, m_vr_vid held and no core above ratio limit.
  task automatic dv_stray_watch(input int z, input int held_vid, input int limit, input int cycles,
                                input string why);
    bit req_seen, vid_moved, above;
    bit value;
    req_seen = 1'b0;
    vid_moved = 1'b0;
    above = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (m_vr_req[z] !== 1'b0) req_seen = 1'b1;
      if (m_vr_vid[z*8+:8] != held_vid) vid_moved = 1'b1;
      if (!dv_ratios_at_most(z * DV_CPP, DV_CPP, limit)) above = 1'b1;
    end
    tb_check(!req_seen, $sformatf("%s: plane %0d request while the acknowledge was high", why, z));
    tb_check(!vid_moved, $sformatf("%s: plane %0d m_vr_vid left 0x%02h", why, z, held_vid));
    tb_check(!above, $sformatf("%s: plane %0d core above ratio %0d", why, z, limit));
    dv_status(STS_VR_TIMEOUT, 1'b0, value);
    tb_check(!value, $sformatf("%s: VR_TIMEOUT set while a stray acknowledge held the request", why));
  endtask

  // DVFS_STRAY_ACK
  // A boot handshake that times out is retried after the clear. Then a stray
  // acknowledge on plane 0 holds back a raise and a lowering for most of
  // DVFS_TIMEOUT, and each goes out once it falls before the limit.
  task automatic dvfs_stray_ack();
    int waited, low_vid, top_vid;
    longint unsigned vid_cycle, ack_rise;
    bit value;
    bit [31:0] word;

    // boot timeout and retry
    u_vr.set_ack_stuck(0, 2);
    do_reset(4);
    sb_start();
    dv_setup();
    dv_wait_req(0, 1'b1, 2000, waited);
    tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == 'h40, "no boot request on plane 0");
    dv_wait_req(0, 1'b0, DV_TICK * (DV_TIMEOUT + 4) + 500, waited);
    tb_check(m_vr_req[0] === 1'b0, "boot request did not time out");
    wait_cycles(8);
    dv_status(STS_VR_TIMEOUT, 1'b0, value);
    tb_check(value, "VR_TIMEOUT not set by the boot timeout");
    dv_read_plane(0, word);
    tb_check(word[28] && word[27:24] == DV_FAULT && word[7:0] == 0 && word[23:16] == 8,
             $sformatf("PLANE_STATE 0x%08h after the boot timeout", word));
    dv_check_plane(0, "boot timeout");
    tb_check(dv_ratios_at_most(0, DV_CPP, 8), "plane 0 above the boot ratio after the boot timeout");
    u_vr.set_ack_stuck(0, 0);
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    dv_wait_req(0, 1'b1, 2000, waited);
    tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == 'h40,
             $sformatf("boot retry: request %0b for VID 0x%02h", m_vr_req[0], m_vr_vid[7:0]));

    // low point
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    low_vid = dv_need_of(40);
    top_vid = dv_vid[15];
    waited = 0;
    do begin
      wait_cycles(DV_TICK);
      dv_read_plane(0, word);
      waited += DV_TICK;
    end while (!(word[27:24] == DV_IDLE && word[7:0] == low_vid) && waited < 8000);
    dv_wait_idle(4000, "low point");
    dv_read_plane(0, word);
    tb_check(word[7:0] == low_vid, $sformatf("PLANE_STATE 0x%08h at the low point, need 0x%02h", word, low_vid));
    dv_check_plane(0, "low point");

    // raise held by a stray acknowledge
    u_vr.set_ack_stuck(0, 1);
    wait_cycles(8);
    dv_sw_caps(0, NUM_CORES, 255);
    dv_commit();
    dv_stray_watch(0, low_vid, dv_ceiling_of(low_vid), DV_TICK * (DV_TIMEOUT - 6), "raise");
    dv_read_plane(0, word);
    tb_check(word[27:24] == DV_IDLE && word[7:0] == low_vid && word[15:8] == low_vid,
             $sformatf("PLANE_STATE 0x%08h with the raise held", word));
    dv_check_plane(0, "raise held");
    if (NUM_PLANES > 1) begin
      dv_wait_ratio(DV_CPP, DV_CPP, 255, 2000, "plane 1 beside the held raise");
      dv_check_plane(1, "plane 1 beside the held raise");
    end
    dv_stray_release(0, low_vid, "raise", vid_cycle);
    tb_check(m_vr_vid[7:0] == top_vid, $sformatf("raise to 0x%02h, need 0x%02h", m_vr_vid[7:0], top_vid));
    ack_rise = 0;
    while (m_vr_req[0] === 1'b1 && cycle < vid_cycle + 5000) begin
      @(negedge clk);
      if (m_vr_ack[0] === 1'b1 && ack_rise == 0) ack_rise = cycle;
      if (ack_rise == 0 && !dv_ratios_at_most(0, DV_CPP, dv_ceiling_of(low_vid)))
        tb_fail($sformatf("cycle %0d: plane 0 above ratio %0d before the acknowledge", cycle,
                          dv_ceiling_of(low_vid)));
    end
    dv_wait_idle(4000, "raise after the stray acknowledge");
    dv_wait_ratio(0, DV_CPP, 255, 500, "raise after the stray acknowledge");
    tb_check(u_vr.vid_of(0) == top_vid, $sformatf("rail at 0x%02h after the raise", u_vr.vid_of(0)));
    dv_check_plane(0, "raise after the stray acknowledge");

    // lowering held by a stray acknowledge
    u_vr.set_ack_stuck(0, 1);
    wait_cycles(8);
    dv_sw_caps(0, NUM_CORES, 40);
    dv_commit();
    dv_wait_state(0, DV_CLAMP, DV_TICK * (DV_HOLD + 4), "lowering held by a stray acknowledge");
    dv_stray_watch(0, top_vid, dv_ceiling_of(low_vid), DV_TICK * (DV_TIMEOUT - 6), "lowering");
    dv_read_plane(0, word);
    tb_check(word[27:24] == DV_CLAMP && word[7:0] == top_vid && word[15:8] == low_vid &&
             word[23:16] == dv_ceiling_of(low_vid), $sformatf("PLANE_STATE 0x%08h with the lowering held", word));
    dv_check_plane(0, "lowering held");
    dv_stray_release(0, top_vid, "lowering", vid_cycle);
    tb_check(m_vr_vid[7:0] == low_vid, $sformatf("lowering to 0x%02h, need 0x%02h", m_vr_vid[7:0], low_vid));
    dv_wait_idle(4000, "lowering after the stray acknowledge");
    tb_check(u_vr.vid_of(0) == low_vid, $sformatf("rail at 0x%02h after the lowering", u_vr.vid_of(0)));
    dv_check_plane(0, "lowering after the stray acknowledge");
    sb_finish("dvfs_stray_ack");
  endtask

  // DROOP_QUIET_TOP
  // QUIET of 65,535. One core gets an unbroken quiet run and releases at
  // edge QUIET + 2. The other gets a light sample after QUIET - 1 quiet
  // samples, stays skipping and heavy, and releases QUIET + 2 edges after
  // its next quiet code.
  localparam int DV_QUIET_TOP = 65535;

  task automatic droop_quiet_top();
    int ctrl, first, second;
    longint unsigned change, first_quiet, second_quiet, light, retry;
    bit value;
    dv_begin();
    dv_raise_all();
    reg_write(REG_DROOP_CAP, 40);
    dv_droop_ctrl(30, 20, DV_QUIET_TOP, ctrl);
    dv_commit();
    reg_write(REG_STATUS, 32'h1 << STS_DROOP_HEAVY);
    first = $urandom_range(NUM_CORES - 1);
    second = (first + 1 + $urandom_range(NUM_CORES - 2)) % NUM_CORES;

    fork
      dv_margin(first, 10, change);
      dv_margin(second, 10, change);
    join
    wait_cycles(10 + $urandom_range(20));
    tb_check(core_skip[first] === 1'b1 && core_skip[second] === 1'b1, "heavy droop did not skip");
    tb_check(dv_core_ratio(first) == 40 && dv_core_ratio(second) == 40,
             $sformatf("ratios %0d and %0d in the heavy droop", dv_core_ratio(first), dv_core_ratio(second)));
    dv_status(STS_DROOP_HEAVY, 1'b1, value);
    tb_check(value, "DROOP_HEAVY not set");

    fork
      begin
        dv_margin(first, 63, first_quiet);
        while (cycle < first_quiet + DV_QUIET_TOP + 1) begin
          @(negedge clk);
          if (core_skip[first] !== 1'b1 || dv_core_ratio(first) != 40) begin
            tb_fail($sformatf("core %0d released at edge %0d of an unbroken quiet run", first, cycle - first_quiet));
            break;
          end
        end
        @(negedge clk);
        tb_check(cycle - first_quiet == DV_QUIET_TOP + 2 && core_skip[first] === 1'b0,
                 $sformatf("core %0d skip %0b at edge %0d, expected low from edge %0d", first, core_skip[first],
                           cycle - first_quiet, DV_QUIET_TOP + 2));
      end
      begin
        dv_margin(second, 63, second_quiet);
        while (cycle + 2 < second_quiet + DV_QUIET_TOP - 1) @(negedge clk);
        dv_margin(second, 25, light);
        dv_margin(second, 63, retry);
        tb_check(light == second_quiet + DV_QUIET_TOP - 1 && retry == light + 1,
                 $sformatf("light sample at edge %0d of the quiet run, not %0d", light - second_quiet + 1,
                           DV_QUIET_TOP));
        while (cycle < retry + DV_QUIET_TOP + 1) begin
          @(negedge clk);
          if (core_skip[second] !== 1'b1 || dv_core_ratio(second) != 40) begin
            tb_fail($sformatf("core %0d released %0d edges after a quiet run of QUIET - 1 samples", second,
                              cycle - second_quiet));
            break;
          end
        end
        @(negedge clk);
        tb_check(cycle - retry == DV_QUIET_TOP + 2 && core_skip[second] === 1'b0,
                 $sformatf("core %0d skip %0b at edge %0d, expected low from edge %0d", second,
                           core_skip[second], cycle - retry, DV_QUIET_TOP + 2));
      end
    join

    wait_cycles(DV_DWELL + 20);
    tb_check(core_skip === '0, "a skip still up after the quiet release");
    tb_check(dv_core_ratio(first) == 255 && dv_core_ratio(second) == 255,
             $sformatf("ratios %0d and %0d after the release", dv_core_ratio(first), dv_core_ratio(second)));
    sb_finish("droop_quiet_top");
  endtask

  // WAITS FOR A LOW ACKNOWLEDGE
  // The power model is declared with the power tests, so it is named from
  // the top here.
  localparam int DV_LIMIT_TICK = 64;  // above the loops' 40-cycle gap, so every tick runs them
  localparam int DV_EVT_VR_TIMEOUT = 8'h40;
  localparam int DV_TEMP_CODE = 100;
  localparam int DV_TEMP_ERROR = 380 - DV_TEMP_CODE;  // reset TEMP_TARGET less every sensor
  localparam int DV_LOW_RATIO = 40;

  // The synchronized acknowledge of planes first..first+count-1 takes
  // `level` first in cycle `at`. The regulator model drives its pin at the
  // edge after the mode is set, and the synchronizer adds two cycles.
  task automatic dv_ack_edge_at(input int first, input int count, input bit level, input longint unsigned at,
                                input string why);
    do @(negedge clk); while (cycle + 3 < at);
    tb_check(cycle + 3 == at, $sformatf("%s: acknowledge edge for cycle %0d placed at cycle %0d", why, at, cycle + 3));
    for (int z = first; z < first + count; z++) u_vr.set_ack_stuck(z, level ? 1 : 2);
    if (!level) begin
      @(negedge clk);
      for (int z = first; z < first + count; z++) u_vr.set_ack_stuck(z, 0);
    end
  endtask

  // First tick at or after cycle `at`, on the grid of the power model's
  // timebase.
  function automatic longint unsigned dv_tick_from(input longint unsigned at, input int tick_cycles);
    longint offset;
    offset = (longint'(tb_top.pwr_model.last_tick_cycle) - longint'(at)) % tick_cycles;
    if (offset < 0) offset += tick_cycles;
    return at + offset;
  endfunction

  // Timeout events of the event log since the last mark, by plane.
  task automatic dv_log_timeouts(output int planes[$]);
    bit [31:0] word;
    int next;
    planes.delete();
    wait_cycles(8);
    reg_read(REG_LOG_STATUS, word);
    next = word[5:0];
    while (dv_log_ptr != next) begin
      reg_read(reg_event_log(dv_log_ptr) + 16'd8, word);
      if (word[7:0] == DV_EVT_VR_TIMEOUT) planes.push_back(int'(word[23:16]));
      dv_log_ptr = (dv_log_ptr + 1) % 64;
    end
  endtask

  // Fault state at limit + 1, STATUS at limit + 2, irq at limit + 3
  function automatic bit dv_irq_after_limit(input longint unsigned rise, input longint unsigned limit);
    return rise == limit + 3;
  endfunction

  function automatic int dv_boots();
    int total;
    total = 0;
    for (int z = 0; z < NUM_PLANES; z++) total += sb.model.boots[z];
    return total;
  endfunction

  function automatic int dv_wait_limits();
    int total;
    total = 0;
    for (int z = 0; z < NUM_PLANES; z++) total += sb.model.low_wait_timeouts[z];
    return total;
  endfunction

  // Records the first rise of irq while armed until cycle `stop`, or until done is set, and
  // any request of planes first..first+count-1 before cycle req_until.
  task automatic dv_limit_watch(input int first, input int count, input longint unsigned stop,
                                input longint unsigned req_until, ref bit done, ref bit armed,
                                output longint unsigned irq_rise, output longint unsigned req_seen);
    irq_rise = 0;
    req_seen = 0;
    while (cycle < stop && !done) begin
      @(negedge clk);
      if (irq === 1'b1 && irq_rise == 0 && armed) irq_rise = cycle;
      for (int z = first; z < first + count; z++)
        if (m_vr_req[z] !== 1'b0 && req_seen == 0 && cycle < req_until) req_seen = cycle;
    end
  endtask

  // Fault after a wait limit: PLANE_STATE against the model and the given
  // VIDs, VR_TIMEOUT and one timeout event for each plane.
  task automatic dv_check_limit_fault(input int first, input int count, input int vid, input int ceiling,
                                      input string why);
    bit value;
    int planes[$];
    for (int z = first; z < first + count; z++) begin
      bit [31:0] word;
      dv_read_plane(z, word);
      tb_check(word[28] && word[27:24] == DV_FAULT && word[7:0] == vid && word[15:8] == vid &&
               word[23:16] == ceiling,
               $sformatf("%s: plane %0d PLANE_STATE 0x%08h, expected fault with VID 0x%02h and ceiling %0d", why,
                         z, word, vid, ceiling));
      dv_check_plane(z, why);
    end
    dv_status(STS_VR_TIMEOUT, 1'b0, value);
    tb_check(value, $sformatf("%s: VR_TIMEOUT not set", why));
    dv_log_timeouts(planes);
    tb_check(planes.size() == count, $sformatf("%s: %0d timeout events, expected %0d", why, planes.size(), count));
    foreach (planes[i])
      tb_check(i < count && planes[i] == first + i,
               $sformatf("%s: timeout event %0d names plane %0d", why, i, planes[i]));
  endtask

  // DVFS_ACK_LIMIT_BOOT
  // The acknowledge of every plane is high through reset, so the boot wait
  // counts from the first cycle. Its synchronized level falls one tick
  // before the limit, in the cycle of the limit, one cycle after it and one
  // tick after it. The first two boot normally, the others fault, and boot
  // once VR_TIMEOUT is cleared.
  task automatic dvfs_ack_limit_boot();
    int offsets[4] = '{-DV_TICK, 0, 1, DV_TICK};
    foreach (offsets[trial]) begin
      longint unsigned released, commit_at, limit, fall, irq_rise, req_seen;
      int limits_before, boots_before, waited;
      bit fault, done, armed, value;
      string why;
      why = $sformatf("boot wait, acknowledge low from limit %0s %0d", (offsets[trial] < 0) ? "-" : "+",
                      (offsets[trial] < 0) ? -offsets[trial] : offsets[trial]);
      fault = offsets[trial] > 0;

      for (int z = 0; z < NUM_PLANES; z++) u_vr.set_ack_stuck(z, 1);
      do_reset(4);
      released = cycle;
      if (trial == 0) sb_start();
      dv_setup();
      dv_log_mark();
      limits_before = dv_wait_limits();
      boots_before = dv_boots();

      // The commit lands at the first tick, which is the first one counted.
      commit_at = tb_top.pwr_model.last_commit_cycle;
      tb_check(commit_at == released + 424, $sformatf("%s: setup committed %0d cycles after reset", why,
                                                      commit_at - released));
      limit = commit_at + longint'(DV_TIMEOUT - 1) * DV_TICK;
      fall = longint'(limit) + longint'(offsets[trial]);
      reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);
      done = 1'b0;
      armed = 1'b1;
      fork
        dv_limit_watch(0, NUM_PLANES, fall + 8, fall, done, armed, irq_rise, req_seen);
        dv_ack_edge_at(0, NUM_PLANES, 1'b0, fall, why);
      join
      tb_check(req_seen == 0, $sformatf("%s: request at cycle %0d with the acknowledge high", why, req_seen));

      if (fault) begin
        tb_check(dv_wait_limits() == limits_before + NUM_PLANES,
                 $sformatf("%s: model timed out %0d planes", why, dv_wait_limits() - limits_before));
        for (int z = 0; z < NUM_PLANES; z++)
          tb_check(sb.model.low_wait_limit[z] == limit,
                   $sformatf("%s: plane %0d limit in cycle %0d of the model, expected %0d", why, z,
                             sb.model.low_wait_limit[z], limit));
        tb_check(dv_irq_after_limit(irq_rise, limit), $sformatf("%s: irq rose in cycle %0d, limit ran out in cycle %0d", why,
                                                  irq_rise, limit));
        $display("MEASURE boot wait limit: acknowledge low at limit + %0d, limit at reset + %0d cycles, irq at limit + %0d (3)",
                 offsets[trial], limit - released, irq_rise - limit);
        tb_check(dv_ratios_at_most(0, NUM_CORES, 8), $sformatf("%s: a core above the boot ratio", why));
        dv_check_limit_fault(0, NUM_PLANES, 0, 8, why);
        reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
      end else begin
        tb_check(dv_wait_limits() == limits_before, $sformatf("%s: model timed out", why));
        tb_check(irq_rise == 0, $sformatf("%s: irq rose in cycle %0d", why, irq_rise));
        dv_status(STS_VR_TIMEOUT, 1'b0, value);
        tb_check(!value, $sformatf("%s: VR_TIMEOUT set", why));
        $display("MEASURE boot wait limit: acknowledge low at limit - %0d, no timeout, irq low",
                 -offsets[trial]);
      end

      reg_write(REG_IRQ_EN, 32'h1);
      dv_wait_idle(4000, why);
      tb_check(dv_boots() == boots_before + NUM_PLANES,
               $sformatf("%s: %0d boot handshakes completed", why, dv_boots() - boots_before));
      for (int z = 0; z < NUM_PLANES; z++) dv_check_plane(z, why);
    end
    sb_finish("dvfs_ack_limit_boot");
  endtask

  // DVFS_ACK_LIMIT_RAISE
  // VRHOT_N on plane 0 caps its cores at ratio 40 long enough to lower the
  // plane. A stray acknowledge then rises with no raise needed, and stays
  // high through the release, so the raise waits. The temperature loop runs
  // alone with KP 0, KI 1.0 and LOOP_MARGIN 0, with no activity and every
  // sensor at code 100, so a run that tracks sets the next budget to the
  // usable sum A* plus the error scaled by U/N. While plane 0's cores hold
  // h, A* counts them at 255 and the budget stays at C, and once the fault
  // clears h it falls to A plus the scaled error and then to A plus the
  // whole error. With `fast` the count runs at TICK_CYCLES 1 until 40 ticks
  // before the limit, and the limit comes at DV_LIMIT_TICK again.
  task automatic dv_ack_limit_raise(input int timeout, input bit fast, input string name);
    int top_vid, low_vid, low_ratio, limit_ticks, waited, limits_before, ceiling_budget, applied, unheld_held;
    longint unsigned limit, start, irq_rise, req_seen, cap;
    int budget_cycle[$], budget_seen[$];
    int reads;
    bit [31:0] word;
    bit done, armed, value;

    sb_start();
    dv_setup(DV_LIMIT_TICK);
    reg_write(REG_CAP_VRHOT, {18'd0, 6'd32, 8'(DV_LOW_RATIO)});
    reg_write(REG_SENSOR_STALE, 0);
    reg_write(REG_GAIN_TEMP, {16'd256, 16'd0});
    reg_write(REG_LOOP_MARGIN, 0);
    reg_write(REG_PWR_CTRL, {7'd0, 1'b0, 5'd0, 3'd4, 4'd0, 4'd8, 4'd0, 4'd4});
    u_sensors.send_all(DV_TEMP_CODE);
    dv_commit();
    dv_raise_all();
    top_vid = dv_vid[15];
    low_vid = dv_need_of(DV_LOW_RATIO);
    low_ratio = dv_ceiling_of(low_vid);
    limit_ticks = (timeout == 0) ? 1 : timeout;
    ceiling_budget = 255 * NUM_CORES;
    applied = low_ratio * DV_CPP + 255 * (NUM_CORES - DV_CPP);
    unheld_held = NUM_CORES - DV_CPP;

    // lowering under the event
    u_vr.set_vrhot(0, 1'b1);
    waited = 0;
    do begin
      wait_cycles(DV_LIMIT_TICK);
      dv_read_plane(0, word);
      waited += DV_LIMIT_TICK;
    end while (!(word[27:24] == DV_IDLE && word[7:0] == low_vid) && waited < 8000);
    tb_check(word[27:24] == DV_IDLE && word[7:0] == low_vid,
             $sformatf("%s: plane 0 PLANE_STATE 0x%08h under VRHOT_N, expected idle at 0x%02h", name, word, low_vid));
    dv_check_plane(0, $sformatf("%s: lowered", name));

    // The handshakes above and the final raise take longer than one tick, so
    // the limit under test is committed only for the wait.
    reg_write(REG_DVFS_TIMEOUT, timeout);
    dv_commit();

    // stray acknowledge with no raise needed starts no count
    u_vr.set_ack_stuck(0, 1);
    wait_cycles(DV_LIMIT_TICK * ((limit_ticks < 100) ? limit_ticks + 2 : 4));
    dv_status(STS_VR_TIMEOUT, 1'b0, value);
    tb_check(!value && m_vr_req[0] === 1'b0, $sformatf("%s: timeout or request with no raise needed", name));
    dv_check_plane(0, $sformatf("%s: stray acknowledge, no raise needed", name));
    dv_log_mark();
    limits_before = dv_wait_limits();

    // release, the raise waits
    if (!fast) reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);
    u_vr.set_vrhot(0, 1'b0);
    cap = cycle + longint'(limit_ticks) * DV_LIMIT_TICK + 4000;
    done = 1'b0;
    armed = !fast;
    reads = 0;
    fork
      begin
        dv_limit_watch(0, 1, cap, cap, done, armed, irq_rise, req_seen);
      end
      begin
        if (fast) begin
          while (!sb.model.low_wait_on[0] && cycle < cap) @(posedge clk);
          reg_write(REG_TIMEBASE, {16'd1, 16'd1});
          dv_commit();
          while (sb.model.low_wait_ticks[0] + 40 < limit_ticks && sb.model.low_wait_on[0]) @(posedge clk);
          reg_write(REG_TIMEBASE, {16'd1, 16'(DV_LIMIT_TICK)});
          dv_commit();
          reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);
          armed = 1'b1;
        end
        // budget of every tick until four ticks after the limit
        while (cycle < cap) begin
          longint unsigned tick, at;
          int seen;
          tick = tb_top.pwr_model.last_tick_cycle;
          while (tb_top.pwr_model.last_tick_cycle == tick) @(posedge clk);
          tick = tb_top.pwr_model.last_tick_cycle;
          while (cycle < tick + 44) @(posedge clk);
          pwr_read_at(REG_CHIP_BUDGET, seen, at);
          // A* moves a few cycles after the tick of the limit, which leaves
          // that tick alone out of the comparison.
          // The power model is exact from TICK_CYCLES 16 on, so after the
          // fast count its integrators are given 24 ticks to agree again.
          pwr_lost = 1'b0;
          reads++;
          if (!fast || reads > 24) pwr_compare("CHIP_BUDGET", seen, at, 2);
          budget_cycle.push_back(int'(tick));
          budget_seen.push_back(seen);
          if (dv_wait_limits() > limits_before && tick >= sb.model.low_wait_limit[0] + 4 * DV_LIMIT_TICK) break;
        end
        done = 1'b1;
      end
    join
    tb_check(dv_wait_limits() == limits_before + 1, $sformatf("%s: the model saw %0d wait limits", name,
                                                             dv_wait_limits() - limits_before));
    limit = sb.model.low_wait_limit[0];
    start = sb.model.low_wait_start[0];
    tb_check(req_seen == 0, $sformatf("%s: plane 0 request at cycle %0d", name, req_seen));
    tb_check(dv_irq_after_limit(irq_rise, limit), $sformatf("%s: irq rose in cycle %0d, limit ran out in cycle %0d", name,
                                              irq_rise, limit));
    if (!fast)
      tb_check(limit == dv_tick_from(start, DV_LIMIT_TICK) + longint'(limit_ticks - 1) * DV_LIMIT_TICK,
               $sformatf("%s: count from cycle %0d ran out in cycle %0d, not at tick %0d of it", name, start, limit,
                         limit_ticks));
    $display("MEASURE %s: DVFS_TIMEOUT %0d, count from cycle %0d, limit in cycle %0d (%0d cycles), irq at limit + %0d (3)",
             name, timeout, start, limit, limit - start, irq_rise - limit);
    dv_check_limit_fault(0, 1, low_vid, low_ratio, name);
    for (int c = 0; c < DV_CPP; c++)
      tb_check(!sb.model.hold[c], $sformatf("%s: core %0d of the faulted plane keeps h in the model", name, c));
    tb_check(sb.model.hold_records.size() > 0 && sb.model.hold_records[$].unheld == NUM_CORES,
             $sformatf("%s: U of the model's last tick is not N", name));

    // Budgets by the loop rule, run by run. While h holds, A* counts the
    // plane's cores at 255, so A* is C up to the tick of the limit and A
    // from the next one, and U is N only from the second tick after it. A
    // run tracks to A* when A* is below its budget, and integrates
    // otherwise.
    for (int i = 1; i < budget_cycle.size(); i++) begin
      longint unsigned tick;
      int usable, unheld, scaled, expected;
      tick = longint'(budget_cycle[i - 1]);
      if (tick < start || tick > limit + 3 * DV_LIMIT_TICK) continue;
      if (fast && tick < limit - 30 * DV_LIMIT_TICK) continue;
      if (longint'(budget_cycle[i]) != tick + DV_LIMIT_TICK) continue;
      usable = (tick <= limit) ? ceiling_budget : applied;
      unheld = (tick <= limit + DV_LIMIT_TICK) ? unheld_held : NUM_CORES;
      scaled = (DV_TEMP_ERROR * unheld + NUM_CORES / 2) / NUM_CORES;
      expected = (usable < budget_seen[i - 1]) ? usable + scaled : budget_seen[i - 1] + scaled;
      if (expected > ceiling_budget) expected = ceiling_budget;
      tb_check(budget_seen[i] == expected,
               $sformatf("%s: CHIP_BUDGET %0d after the tick at cycle %0d (limit + %0d), expected %0d from %0d, A* %0d, U %0d",
                         name, budget_seen[i], budget_cycle[i], longint'(budget_cycle[i]) - longint'(limit), expected,
                         budget_seen[i - 1], usable, unheld));
      if (tick >= limit)
        $display("MEASURE %s: budget of the tick at limit + %0d = %0d (C %0d, A %0d, U %0d before it)", name,
                 budget_cycle[i] - limit, budget_seen[i], ceiling_budget, applied, unheld);
    end

    // acknowledge low, clear, and a full raise
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_DVFS_TIMEOUT, DV_TIMEOUT);
    dv_commit();
    u_vr.set_ack_stuck(0, 0);
    wait_cycles(10);
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    dv_wait_req(0, 1'b1, 400, waited);
    tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == top_vid,
             $sformatf("%s: raise request %0b for VID 0x%02h after the clear", name, m_vr_req[0], m_vr_vid[7:0]));
    dv_wait_idle(4000, $sformatf("%s: raise after the clear", name));
    dv_wait_ratio(0, DV_CPP, 255, 500, $sformatf("%s: raise after the clear", name));
    tb_check(u_vr.vid_of(0) == top_vid, $sformatf("%s: rail at 0x%02h after the raise", name, u_vr.vid_of(0)));
    dv_check_plane(0, $sformatf("%s: raise after the clear", name));
    dv_status(STS_VR_TIMEOUT, 1'b0, value);
    tb_check(!value, $sformatf("%s: VR_TIMEOUT set again", name));
    sb_finish(name);
  endtask

  // DVFS_ACK_LIMIT_CLAMP
  // A lowering waits in its clamp while the acknowledge is high. First a
  // slow core holds the clamp and the acknowledge rises in a placed cycle,
  // then the acknowledge is already high when the clamp begins and the
  // cores settle while it waits. Both time out at the limit with the
  // lowering's target as the acknowledged VID and the rail untouched.
  task automatic dvfs_ack_limit_clamp();
    int top_vid, low_vid, low_ratio;
    dv_begin();
    dv_raise_all();
    top_vid = dv_vid[15];
    low_vid = dv_need_of(DV_LOW_RATIO);
    low_ratio = dv_ceiling_of(low_vid);

    for (int trial = 0; trial < 2; trial++) begin
      longint unsigned rise, limit, start, irq_rise, req_seen;
      int limits_before, waited;
      bit done, armed, value, vid_moved;
      string why;
      why = (trial == 0) ? "clamp held by a slow core" : "clamp with settled cores";
      limits_before = dv_wait_limits();
      if (trial == 0) begin
        dv_sw_caps(0, NUM_CORES, DV_LOW_RATIO);
        dv_commit();
        u_clkgen.set_settle(3000);
        dv_sw_caps(1, 1, 24);
        dv_commit();
        dv_wait_state(0, DV_CLAMP, DV_TICK * (DV_HOLD + 4), why);
        wait_cycles(DV_TICK + $urandom_range(DV_TICK - 1));
        rise = cycle + 4;
        dv_ack_edge_at(0, 1, 1'b1, rise, why);
      end else begin
        u_vr.set_ack_stuck(0, 1);
        wait_cycles(8);
        dv_sw_caps(0, NUM_CORES, DV_LOW_RATIO);
        dv_commit();
      end
      dv_log_mark();
      reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);
      done = 1'b0;
      armed = 1'b1;
      vid_moved = 1'b0;
      fork
        dv_limit_watch(0, 1, cycle + DV_TICK * (DV_HOLD + DV_TIMEOUT + 8), cycle + DV_TICK * (DV_HOLD + DV_TIMEOUT + 8),
                       done, armed, irq_rise, req_seen);
        while (!done) begin
          @(negedge clk);
          if (m_vr_vid[7:0] != top_vid) vid_moved = 1'b1;
          if (dv_wait_limits() > limits_before && cycle > sb.model.low_wait_limit[0] + 8) done = 1'b1;
        end
      join
      tb_check(dv_wait_limits() == limits_before + 1, $sformatf("%s: the model saw %0d wait limits", why,
                                                               dv_wait_limits() - limits_before));
      limit = sb.model.low_wait_limit[0];
      start = sb.model.low_wait_start[0];
      if (trial == 0)
        tb_check(start == rise, $sformatf("%s: count from cycle %0d, acknowledge high from %0d", why, start, rise));
      tb_check(limit == dv_tick_from(start, DV_TICK) + longint'(DV_TIMEOUT - 1) * DV_TICK,
               $sformatf("%s: count from cycle %0d ran out in cycle %0d, not at tick %0d of it", why, start, limit,
                         DV_TIMEOUT));
      tb_check(dv_irq_after_limit(irq_rise, limit), $sformatf("%s: irq rose in cycle %0d, limit ran out in cycle %0d", why,
                                                irq_rise, limit));
      tb_check(req_seen == 0 && !vid_moved, $sformatf("%s: request at cycle %0d or m_vr_vid moved", why, req_seen));
      $display("MEASURE %s: count from cycle %0d, limit in cycle %0d (%0d cycles), irq at limit + %0d (3)",
               why, start, limit, limit - start, irq_rise - limit);
      dv_check_limit_fault(0, 1, low_vid, low_ratio, why);
      tb_check(u_vr.vid_of(0) == top_vid && dv_ratios_at_most(0, DV_CPP, low_ratio),
               $sformatf("%s: rail at 0x%02h, or a core above ratio %0d", why, u_vr.vid_of(0), low_ratio));

      // clear with the acknowledge low: idle at the target, no request
      u_clkgen.set_settle(3);
      u_vr.set_ack_stuck(0, 0);
      wait_cycles(10);
      reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
      reg_write(REG_IRQ_EN, 32'h1);
      wait_cycles(DV_TICK * 2);
      tb_check(m_vr_req[0] === 1'b0, $sformatf("%s: request after the clear", why));
      dv_wait_idle(2000, why);
      dv_check_plane(0, $sformatf("%s: idle at the target after the clear", why));

      // a raise with a full handshake
      dv_sw_caps(0, NUM_CORES, 255);
      dv_commit();
      dv_wait_req(0, 1'b1, 400, waited);
      tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == top_vid,
               $sformatf("%s: raise request %0b for VID 0x%02h", why, m_vr_req[0], m_vr_vid[7:0]));
      dv_wait_idle(4000, $sformatf("%s: raise", why));
      dv_wait_ratio(0, NUM_CORES, 255, 500, $sformatf("%s: raise", why));
      dv_check_plane(0, $sformatf("%s: raise", why));
      dv_status(STS_VR_TIMEOUT, 1'b0, value);
      tb_check(!value, $sformatf("%s: VR_TIMEOUT set again", why));
    end
    sb_finish("dvfs_ack_limit_clamp");
  endtask

  task automatic dvfs_ack_limit_raise();
    dv_ack_limit_raise(DV_TIMEOUT, 1'b0, "dvfs_ack_limit_raise");
  endtask

  task automatic dvfs_ack_limit_zero();
    dv_ack_limit_raise(0, 1'b0, "dvfs_ack_limit_zero");
  endtask

  task automatic dvfs_ack_limit_top();
    dv_ack_limit_raise(65535, 1'b1, "dvfs_ack_limit_top");
  endtask

  // ACKNOWLEDGE COUNT ACROSS NEED CHANGES
  localparam int DV_NEED_LAG = (NUM_CORES / NUM_PLANES == 8) ? 1 : 2;  // desired ratio to plane need

  // Commit at tick `at` of shadow caps of `ratio` on plane 0, which are
  // written beforehand.
  task automatic dv_plane_caps_at(input int ratio, input longint unsigned at, input string why);
    while (cycle + DV_TICK < at + 4) @(posedge clk);
    reg_commit();
    tb_check(tb_top.pwr_model.last_commit_cycle == at,
             $sformatf("%s: caps of %0d committed in cycle %0d, placed for %0d", why, ratio,
                       tb_top.pwr_model.last_commit_cycle, at));
    reg_write(REG_STATUS, 32'h1);
  endtask

  // Caps plane 0 at DV_LOW_RATIO and waits until it is idle at that point.
  task automatic dv_lower_plane0(input int low_vid, input string why);
    bit [31:0] word;
    int waited;
    dv_sw_caps(0, DV_CPP, DV_LOW_RATIO);
    dv_commit();
    waited = 0;
    do begin
      wait_cycles(DV_TICK);
      dv_read_plane(0, word);
      waited += DV_TICK;
    end while (!(word[27:24] == DV_IDLE && word[7:0] == low_vid) && waited < 8000);
    dv_wait_idle(4000, why);
    dv_read_plane(0, word);
    tb_check(word[27:24] == DV_IDLE && word[7:0] == low_vid,
             $sformatf("%s: plane 0 PLANE_STATE 0x%08h, expected idle at 0x%02h", why, word, low_vid));
    dv_check_plane(0, why);
  endtask

  // Watches plane 0 until done: the first request, the first move of
  // m_vr_vid away from vid and the first core above ratio limit.
  task automatic dv_chatter_watch(input int vid, input int limit, ref bit done, output longint unsigned req_seen,
                                  output longint unsigned vid_moved, output longint unsigned above);
    req_seen = 0;
    vid_moved = 0;
    above = 0;
    while (!done) begin
      @(negedge clk);
      if (m_vr_req[0] !== 1'b0 && req_seen == 0) req_seen = cycle;
      if (m_vr_vid[7:0] != vid && vid_moved == 0) vid_moved = cycle;
      if (!dv_ratios_at_most(0, DV_CPP, limit) && above == 0) above = cycle;
    end
  endtask

  // Waits for the model's next wait limit on plane 0, or for `stop`.
  task automatic dv_await_limit(input int limits_before, input longint unsigned stop, ref bit done);
    while (cycle < stop && !(dv_wait_limits() > limits_before && cycle > sb.model.low_wait_limit[0] + 8))
      @(negedge clk);
    done = 1'b1;
  endtask

  function automatic string dv_tick_list(input int ticks[$]);
    string text;
    text = "";
    foreach (ticks[i]) text = {text, (i == 0) ? "" : " + ", $sformatf("%0d", ticks[i])};
    return text;
  endfunction

  // DVFS_ACK_LIMIT_CHATTER
  // A stray acknowledge stays high on plane 0 while software caps, committed
  // at ticks, move the plane's need above its acknowledged VID and back. In
  // idle the count holds between the raised phases, and in the lowering
  // clamp it holds while the clamp is abandoned and until it starts again,
  // so each limit comes at the tick at which the waiting ticks add up to
  // DVFS_TIMEOUT.
  task automatic dvfs_ack_limit_chatter();
    int top_vid, low_vid, low_ratio, counted, ticks, limits_before, waited;
    int phases[$];
    longint unsigned at, last_start, expected, limit, irq_rise, req_seen, vid_moved, above;
    bit done, armed, value;
    bit [31:0] word;
    string why;

    dv_begin();
    dv_raise_all();
    top_vid = dv_vid[15];
    low_vid = dv_need_of(DV_LOW_RATIO);
    low_ratio = dv_ceiling_of(low_vid);
    dv_lower_plane0(low_vid, "chatter: plane 0 lowered");

    // need chatter in idle
    // The need rises DWELL + 5 or 6 cycles after a commit and falls 6 or 7
    // cycles after one, so a phase from commit to commit counts its ticks
    // after the first commit up to and including the second.
    why = "need chatter in idle";
    u_vr.set_ack_stuck(0, 1);
    wait_cycles(8);
    dv_log_mark();
    limits_before = dv_wait_limits();
    counted = 0;
    at = dv_tick_from(cycle + 3 * DV_TICK, DV_TICK);
    done = 1'b0;
    armed = 1'b0;
    fork
      dv_limit_watch(0, 1, cycle + 200 * DV_TICK, cycle + 200 * DV_TICK, done, armed, irq_rise, req_seen);
      dv_chatter_watch(low_vid, low_ratio, done, req_seen, vid_moved, above);
      begin
        for (int phase = 0; phase < 3; phase++) begin
          ticks = 3 + $urandom_range(2);
          dv_sw_caps(0, DV_CPP, 255);
          dv_plane_caps_at(255, at, why);
          at += longint'(ticks) * DV_TICK;
          dv_sw_caps(0, DV_CPP, DV_LOW_RATIO);
          dv_plane_caps_at(DV_LOW_RATIO, at, why);
          counted += ticks;
          phases.push_back(ticks);
          at += longint'(3 + $urandom_range(2)) * DV_TICK;
        end
        dv_sw_caps(0, DV_CPP, 255);
        dv_plane_caps_at(255, at, why);
        last_start = at;
        expected = at + longint'(DV_TIMEOUT - counted) * DV_TICK;
        reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);
        armed = 1'b1;
        dv_await_limit(limits_before, expected + 4 * DV_TICK, done);
      end
    join
    tb_check(dv_wait_limits() == limits_before + 1, $sformatf("%s: the model saw %0d wait limits", why,
                                                             dv_wait_limits() - limits_before));
    limit = sb.model.low_wait_limit[0];
    tb_check(limit == expected,
             $sformatf("%s: limit in cycle %0d of the model, expected %0d after %0d waiting ticks from the last rise",
                       why, limit, expected, DV_TIMEOUT - counted));
    tb_check(dv_irq_after_limit(irq_rise, limit), $sformatf("%s: irq rose in cycle %0d, limit ran out in cycle %0d",
                                                             why, irq_rise, limit));
    tb_check(req_seen == 0 && vid_moved == 0 && above == 0,
             $sformatf("%s: request at cycle %0d, m_vr_vid moved at %0d, core above ratio %0d at %0d", why,
                       req_seen, vid_moved, low_ratio, above));
    $display("MEASURE %s: waiting ticks %s before the last rise, limit %0d ticks after it (DVFS_TIMEOUT %0d), irq at limit + %0d (3)",
             why, dv_tick_list(phases), (limit - last_start) / DV_TICK, DV_TIMEOUT, irq_rise - limit);
    dv_check_limit_fault(0, 1, low_vid, low_ratio, why);

    // release and a full raise
    reg_write(REG_IRQ_EN, 32'h1);
    u_vr.set_ack_stuck(0, 0);
    wait_cycles(10);
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    dv_wait_req(0, 1'b1, 400, waited);
    tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == top_vid,
             $sformatf("%s: raise request %0b for VID 0x%02h after the clear", why, m_vr_req[0], m_vr_vid[7:0]));
    dv_wait_idle(4000, $sformatf("%s: raise after the clear", why));
    dv_wait_ratio(0, DV_CPP, 255, 500, $sformatf("%s: raise after the clear", why));
    dv_check_plane(0, $sformatf("%s: raise after the clear", why));

    // clamp abandoned and started again
    // A lower need lasts DVFS_HOLD ticks before the clamp, and a commit that
    // raises it abandons the clamp before the next tick.
    why = "clamp abandoned and started again";
    u_vr.set_ack_stuck(0, 1);
    wait_cycles(8);
    dv_log_mark();
    limits_before = dv_wait_limits();
    counted = 0;
    phases.delete();
    at = dv_tick_from(cycle + 3 * DV_TICK, DV_TICK);
    done = 1'b0;
    armed = 1'b0;
    fork
      dv_limit_watch(0, 1, cycle + 200 * DV_TICK, cycle + 200 * DV_TICK, done, armed, irq_rise, req_seen);
      dv_chatter_watch(top_vid, 255, done, req_seen, vid_moved, above);
      begin
        dv_sw_caps(0, DV_CPP, DV_LOW_RATIO);
        for (int phase = 0; phase < 2; phase++) begin
          ticks = 3 + $urandom_range(3);
          dv_plane_caps_at(DV_LOW_RATIO, at, why);
          at += longint'(DV_HOLD) * DV_TICK;
          dv_sw_caps(0, DV_CPP, 255);
          while (cycle < at + 16) @(posedge clk);
          dv_read_plane(0, word);
          tb_check(word[27:24] == DV_CLAMP && word[7:0] == top_vid && word[15:8] == low_vid,
                   $sformatf("%s: PLANE_STATE 0x%08h in clamp %0d", why, word, phase + 1));
          dv_check_plane(0, why);
          at += longint'(ticks) * DV_TICK;
          dv_plane_caps_at(255, at, why);
          counted += ticks;
          phases.push_back(ticks);
          dv_sw_caps(0, DV_CPP, DV_LOW_RATIO);
          while (cycle < at + DV_TICK) @(posedge clk);
          dv_read_plane(0, word);
          tb_check(word[27:24] == DV_IDLE && word[7:0] == top_vid && word[15:8] == top_vid,
                   $sformatf("%s: PLANE_STATE 0x%08h after abandon %0d", why, word, phase + 1));
          dv_check_plane(0, why);
          at += longint'(3 + $urandom_range(1)) * DV_TICK;
        end
        dv_plane_caps_at(DV_LOW_RATIO, at, why);
        last_start = at + longint'(DV_HOLD) * DV_TICK;
        expected = last_start + longint'(DV_TIMEOUT - counted) * DV_TICK;
        reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);
        armed = 1'b1;
        dv_await_limit(limits_before, expected + 4 * DV_TICK, done);
      end
    join
    tb_check(dv_wait_limits() == limits_before + 1, $sformatf("%s: the model saw %0d wait limits", why,
                                                             dv_wait_limits() - limits_before));
    limit = sb.model.low_wait_limit[0];
    tb_check(limit == expected,
             $sformatf("%s: limit in cycle %0d of the model, expected %0d after %0d clamp ticks from the last hold expiry",
                       why, limit, expected, DV_TIMEOUT - counted));
    tb_check(dv_irq_after_limit(irq_rise, limit), $sformatf("%s: irq rose in cycle %0d, limit ran out in cycle %0d",
                                                             why, irq_rise, limit));
    tb_check(req_seen == 0 && vid_moved == 0, $sformatf("%s: request at cycle %0d, m_vr_vid moved at %0d", why,
                                                        req_seen, vid_moved));
    $display("MEASURE %s: clamp ticks %s before the last clamp, limit %0d ticks into it (DVFS_TIMEOUT %0d), irq at limit + %0d (3)",
             why, dv_tick_list(phases), (limit - last_start) / DV_TICK, DV_TIMEOUT, irq_rise - limit);
    dv_check_limit_fault(0, 1, low_vid, low_ratio, why);
    tb_check(u_vr.vid_of(0) == top_vid && dv_ratios_at_most(0, DV_CPP, low_ratio),
             $sformatf("%s: rail at 0x%02h, or a core above ratio %0d", why, u_vr.vid_of(0), low_ratio));

    // clear: idle at the target, then a full raise
    u_vr.set_ack_stuck(0, 0);
    wait_cycles(10);
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    reg_write(REG_IRQ_EN, 32'h1);
    wait_cycles(DV_TICK * 2);
    tb_check(m_vr_req[0] === 1'b0, $sformatf("%s: request after the clear", why));
    dv_wait_idle(2000, why);
    dv_check_plane(0, $sformatf("%s: idle at the target after the clear", why));
    dv_sw_caps(0, DV_CPP, 255);
    dv_commit();
    dv_wait_req(0, 1'b1, 400, waited);
    tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == top_vid,
             $sformatf("%s: raise request %0b for VID 0x%02h", why, m_vr_req[0], m_vr_vid[7:0]));
    dv_wait_idle(4000, $sformatf("%s: raise", why));
    dv_wait_ratio(0, DV_CPP, 255, 500, $sformatf("%s: raise", why));
    dv_check_plane(0, $sformatf("%s: raise", why));
    dv_status(STS_VR_TIMEOUT, 1'b0, value);
    tb_check(!value, $sformatf("%s: VR_TIMEOUT set again", why));
    sb_finish("dvfs_ack_limit_chatter");
  endtask

  // DVFS_ACK_LIMIT_SETUP
  // A raise from idle whose synchronized acknowledge rises in the cycle in
  // which m_vr_vid shows the raise's VID. The need VID rises
  // 4 + (DWELL - 1) + DV_NEED_LAG + 1 cycles after the commit of a higher
  // cap. The specification does not give the setup cycle after it, so the
  // test takes the next cycle and checks it on a first raise with the
  // acknowledge low. The first held-back setup sees its need fall again and
  // the acknowledge fall before the limit, the second is held to the limit.
  localparam int DV_SETUP_LEAD = 4 + (DV_DWELL - 1) + DV_NEED_LAG + 2;

  task automatic dvfs_ack_limit_setup();
    int top_vid, low_vid, low_ratio, lead, limits_before, waited;
    longint unsigned at, setup, moved, fall, req_rise, expected, limit, irq_rise, req_seen, vid_moved, above;
    bit done, armed, value;
    bit [31:0] word;
    string why;

    dv_begin();
    dv_raise_all();
    top_vid = dv_vid[15];
    low_vid = dv_need_of(DV_LOW_RATIO);
    low_ratio = dv_ceiling_of(low_vid);
    dv_lower_plane0(low_vid, "setup: plane 0 lowered");

    // setup cycle of a raise with the acknowledge low
    why = "raise with the acknowledge low";
    at = dv_tick_from(cycle + 3 * DV_TICK, DV_TICK);
    dv_sw_caps(0, DV_CPP, 255);
    dv_plane_caps_at(255, at, why);
    moved = 0;
    while (m_vr_req[0] !== 1'b1 && cycle < at + 4 * DV_TICK) begin
      @(negedge clk);
      if (m_vr_vid[7:0] != low_vid && moved == 0) moved = cycle;
    end
    tb_check(moved != 0 && moved + 1 == cycle && m_vr_vid[7:0] == top_vid,
             $sformatf("%s: m_vr_vid 0x%02h from cycle %0d, request at %0d", why, m_vr_vid[7:0], moved, cycle));
    lead = DV_SETUP_LEAD;
    tb_check(moved == at + lead, $sformatf("%s: setup at commit + %0d, expected + %0d", why, moved - at, lead));
    $display("MEASURE %s: m_vr_vid at commit + %0d (%0d), m_vr_req one cycle later", why, moved - at, lead);
    dv_wait_idle(4000, why);
    dv_wait_ratio(0, DV_CPP, 255, 500, why);
    dv_check_plane(0, why);

    for (int trial = 0; trial < 2; trial++) begin
      why = (trial == 0) ? "held-back setup, acknowledge low before the limit" :
                           "held-back setup, acknowledge high to the limit";
      dv_lower_plane0(low_vid, why);
      dv_log_mark();
      limits_before = dv_wait_limits();

      // The request is decided in the cycle in which m_vr_vid shows the VID,
      // so the synchronized acknowledge rises in that cycle.
      at = dv_tick_from(cycle + 3 * DV_TICK, DV_TICK);
      setup = at + longint'(lead);
      dv_sw_caps(0, DV_CPP, 255);
      fork
        dv_plane_caps_at(255, at, why);
        dv_ack_edge_at(0, 1, 1'b1, setup, why);
      join
      moved = 0;
      while (cycle < setup + 4) begin
        @(negedge clk);
        if (m_vr_vid[7:0] != low_vid && moved == 0) moved = cycle;
        tb_check(m_vr_req[0] === 1'b0, $sformatf("%s: request in cycle %0d", why, cycle));
      end
      tb_check(moved == setup && m_vr_vid[7:0] == top_vid,
               $sformatf("%s: m_vr_vid 0x%02h from cycle %0d, setup placed at %0d", why, m_vr_vid[7:0], moved, setup));
      tb_check(sb.model.setup_held[0], $sformatf("%s: the model holds no setup", why));
      dv_read_plane(0, word);
      tb_check(word[27:24] == DV_IDLE && word[7:0] == low_vid && word[15:8] == low_vid,
               $sformatf("%s: PLANE_STATE 0x%08h with the setup held", why, word));
      dv_check_plane(0, why);

      if (trial == 0) begin
        // need back to the acknowledged VID, then the acknowledge falls
        dv_sw_caps(0, DV_CPP, DV_LOW_RATIO);
        dv_plane_caps_at(DV_LOW_RATIO, at + 4 * DV_TICK, why);
        fall = at + 8 * DV_TICK + DV_TICK / 2;
        done = 1'b0;
        fork
          dv_chatter_watch(top_vid, low_ratio, done, req_seen, vid_moved, above);
          begin
            dv_ack_edge_at(0, 1, 1'b0, fall, why);
            while (m_vr_req[0] !== 1'b1 && cycle < fall + 8) @(negedge clk);
            req_rise = (m_vr_req[0] === 1'b1) ? cycle : 0;
            done = 1'b1;
          end
        join
        tb_check(req_rise == fall + 1 && m_vr_vid[7:0] == top_vid,
                 $sformatf("%s: request in cycle %0d for VID 0x%02h, synchronized acknowledge low from %0d", why,
                           req_rise, m_vr_vid[7:0], fall));
        tb_check(vid_moved == 0 && req_seen == req_rise,
                 $sformatf("%s: m_vr_vid moved at %0d, request first seen at %0d", why, vid_moved, req_seen));
        tb_check(dv_wait_limits() == limits_before, $sformatf("%s: the model timed out", why));
        $display("MEASURE %s: setup at commit + %0d, acknowledge low from tick %0d of the count, request at its first low cycle + %0d",
                 why, lead, 8, req_rise - fall);
        dv_wait_req(0, 1'b0, 4000, waited);
        dv_wait_state(0, DV_IDLE, 200, why);
        dv_read_plane(0, word);
        tb_check(word[7:0] == top_vid, $sformatf("%s: PLANE_STATE 0x%08h after the handshake", why, word));
        dv_check_plane(0, $sformatf("%s: handshake", why));
        tb_check(u_vr.vid_of(0) == top_vid, $sformatf("%s: rail at 0x%02h", why, u_vr.vid_of(0)));
        dv_status(STS_VR_TIMEOUT, 1'b0, value);
        tb_check(!value, $sformatf("%s: VR_TIMEOUT set", why));
      end else begin
        expected = at + longint'(DV_TIMEOUT) * DV_TICK;
        reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);
        done = 1'b0;
        armed = 1'b1;
        fork
          dv_limit_watch(0, 1, expected + 8 * DV_TICK, expected + 8 * DV_TICK, done, armed, irq_rise, req_seen);
          dv_chatter_watch(top_vid, low_ratio, done, req_seen, vid_moved, above);
          dv_await_limit(limits_before, expected + 4 * DV_TICK, done);
        join
        tb_check(dv_wait_limits() == limits_before + 1, $sformatf("%s: the model saw %0d wait limits", why,
                                                                 dv_wait_limits() - limits_before));
        limit = sb.model.low_wait_limit[0];
        tb_check(limit == expected, $sformatf("%s: limit in cycle %0d of the model, expected %0d", why, limit,
                                              expected));
        tb_check(dv_irq_after_limit(irq_rise, limit),
                 $sformatf("%s: irq rose in cycle %0d, limit ran out in cycle %0d", why, irq_rise, limit));
        tb_check(req_seen == 0 && vid_moved == 0 && above == 0,
                 $sformatf("%s: request at %0d, m_vr_vid moved at %0d, core above ratio %0d at %0d", why, req_seen,
                           vid_moved, low_ratio, above));
        $display("MEASURE %s: setup at commit + %0d, limit at commit + %0d ticks, irq at limit + %0d (3)", why,
                 lead, (limit - at) / DV_TICK, irq_rise - limit);
        dv_check_limit_fault(0, 1, low_vid, low_ratio, why);
        tb_check(m_vr_vid[7:0] == top_vid && m_vr_req[0] === 1'b0,
                 $sformatf("%s: m_vr_vid 0x%02h, m_vr_req %0b in the fault", why, m_vr_vid[7:0], m_vr_req[0]));

        // clear and a full raise
        reg_write(REG_IRQ_EN, 32'h1);
        u_vr.set_ack_stuck(0, 0);
        wait_cycles(10);
        reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
        dv_wait_req(0, 1'b1, 400, waited);
        tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == top_vid,
                 $sformatf("%s: raise request %0b for VID 0x%02h after the clear", why, m_vr_req[0], m_vr_vid[7:0]));
        dv_wait_idle(4000, $sformatf("%s: raise after the clear", why));
        dv_wait_ratio(0, DV_CPP, 255, 500, $sformatf("%s: raise after the clear", why));
        dv_check_plane(0, $sformatf("%s: raise after the clear", why));
      end
    end
    sb_finish("dvfs_ack_limit_setup");
  endtask

  // DVFS_ACK_LIMIT_ABANDON
  // DWELL is set so that a commit at tick R that raises the need abandons a
  // clamp at tick R + DV_TICK, since the need VID rises 4 + (DWELL - 1) +
  // DV_NEED_LAG + 1 cycles after the commit. The first clamp reaches
  // DVFS_TIMEOUT - 1 ticks at that tick and is abandoned, and in the second
  // the limit runs out in the cycle of the abandon and wins.
  localparam int DV_ABANDON_DWELL = DV_TICK - 4 - DV_NEED_LAG;

  task automatic dvfs_ack_limit_abandon();
    int top_vid, low_vid, low_ratio, limits_before, waited;
    longint unsigned at, race, limit, irq_rise, req_seen, rise;
    bit done, armed, value, vid_moved;
    bit [31:0] word;
    string why;

    dv_begin();
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'(DV_ABANDON_DWELL)});
    dv_commit();
    dv_raise_all();
    top_vid = dv_vid[15];
    low_vid = dv_need_of(DV_LOW_RATIO);
    low_ratio = dv_ceiling_of(low_vid);

    for (int trial = 0; trial < 2; trial++) begin
      int clamp_ticks;
      clamp_ticks = (trial == 0) ? DV_TIMEOUT - 1 : DV_TIMEOUT;
      why = (trial == 0) ? "abandon one tick before the limit" : "abandon in the cycle of the limit";
      u_vr.set_ack_stuck(0, 1);
      wait_cycles(8);
      dv_log_mark();
      limits_before = dv_wait_limits();

      // clamp from the hold expiry, need raised again at the tick before the race
      at = dv_tick_from(cycle + 3 * DV_TICK, DV_TICK);
      dv_sw_caps(0, DV_CPP, DV_LOW_RATIO);
      dv_plane_caps_at(DV_LOW_RATIO, at, why);
      at += longint'(DV_HOLD) * DV_TICK;
      race = at + longint'(clamp_ticks) * DV_TICK;
      dv_sw_caps(0, DV_CPP, 255);
      while (cycle < at + 16) @(posedge clk);
      dv_read_plane(0, word);
      tb_check(word[27:24] == DV_CLAMP && word[15:8] == low_vid, $sformatf("%s: PLANE_STATE 0x%08h in the clamp",
                                                                          why, word));
      dv_plane_caps_at(255, race - DV_TICK, why);
      if (trial == 1) reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);
      done = 1'b0;
      armed = trial == 1;
      rise = 0;
      vid_moved = 1'b0;
      fork
        dv_limit_watch(0, 1, race + 4 * DV_TICK, race + 4 * DV_TICK, done, armed, irq_rise, req_seen);
        while (cycle < race + 4 * DV_TICK) begin
          @(negedge clk);
          if (m_vr_vid[7:0] != top_vid) vid_moved = 1'b1;
          if (rise == 0 && !dv_ratios_at_most(0, DV_CPP, low_ratio)) rise = cycle;
        end
      join
      tb_check(req_seen == 0 && !vid_moved, $sformatf("%s: request at %0d or m_vr_vid moved", why, req_seen));

      if (trial == 0) begin
        // ceiling register at the abandon + 2, the cores two cycles later
        tb_check(dv_wait_limits() == limits_before, $sformatf("%s: the model timed out", why));
        tb_check(rise == race + 4, $sformatf("%s: plane 0 above ratio %0d from cycle %0d, abandon placed at %0d", why,
                                             low_ratio, rise, race));
        dv_read_plane(0, word);
        tb_check(word[27:24] == DV_IDLE && word[7:0] == top_vid && word[15:8] == top_vid && !word[28],
                 $sformatf("%s: PLANE_STATE 0x%08h after the abandon", why, word));
        dv_check_plane(0, why);
        dv_status(STS_VR_TIMEOUT, 1'b0, value);
        tb_check(!value, $sformatf("%s: VR_TIMEOUT set", why));
        $display("MEASURE %s: clamp of %0d ticks, cores above ratio %0d at abandon + %0d (4), no timeout", why,
                 clamp_ticks, low_ratio, rise - race);
        u_vr.set_ack_stuck(0, 0);
        wait_cycles(DV_TICK);
        tb_check(m_vr_req[0] === 1'b0, $sformatf("%s: request after the acknowledge fell", why));
      end else begin
        tb_check(dv_wait_limits() == limits_before + 1, $sformatf("%s: the model saw %0d wait limits", why,
                                                                 dv_wait_limits() - limits_before));
        limit = sb.model.low_wait_limit[0];
        tb_check(limit == race, $sformatf("%s: limit in cycle %0d of the model, abandon placed at %0d", why, limit,
                                          race));
        tb_check(dv_irq_after_limit(irq_rise, limit),
                 $sformatf("%s: irq rose in cycle %0d, limit ran out in cycle %0d", why, irq_rise, limit));
        tb_check(rise == 0, $sformatf("%s: plane 0 above ratio %0d from cycle %0d", why, low_ratio, rise));
        $display("MEASURE %s: clamp of %0d ticks, limit at abandon + %0d, irq at limit + %0d (3), cores held at ratio %0d",
                 why, clamp_ticks, limit - race, irq_rise - limit, low_ratio);
        dv_check_limit_fault(0, 1, low_vid, low_ratio, why);
        tb_check(u_vr.vid_of(0) == top_vid, $sformatf("%s: rail at 0x%02h", why, u_vr.vid_of(0)));

        // clear and a full raise to the need
        reg_write(REG_IRQ_EN, 32'h1);
        u_vr.set_ack_stuck(0, 0);
        wait_cycles(10);
        reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
        dv_wait_req(0, 1'b1, 400, waited);
        tb_check(m_vr_req[0] === 1'b1 && m_vr_vid[7:0] == top_vid,
                 $sformatf("%s: raise request %0b for VID 0x%02h after the clear", why, m_vr_req[0], m_vr_vid[7:0]));
        dv_wait_idle(4000, $sformatf("%s: raise after the clear", why));
        dv_wait_ratio(0, DV_CPP, 255, 500, $sformatf("%s: raise after the clear", why));
        dv_check_plane(0, $sformatf("%s: raise after the clear", why));
      end
    end
    sb_finish("dvfs_ack_limit_abandon");
  endtask

  // DVFS_ACK_LIMIT_CLEAR
  // Plane 0 faults at a clamp's wait limit, and plane 1's clamp runs out
  // while STATUS.VR_TIMEOUT is still set. A limit in cycle c sets the bit
  // at the edge that ends c + 1, so the clear's access phase is placed in
  // c + 1, where the set wins, and in c and c + 2. An APB read is taken as
  // the register of its access cycle or of the cycle before, and irq gives
  // STATUS of every cycle with one cycle's lag.
  localparam int DV_CLEAR_LAG = 4;  // ticks from plane 0's lowering commit to plane 1's
  localparam int DV_CLEAR_BEFORE = 3;  // reads ahead of the clear
  localparam int DV_CLEAR_AFTER = 12;

  typedef struct {
    bit [15:0] addr;
    longint unsigned at;
    bit [31:0] data;
  } dv_read_record;

  // Expected values around the clear written in cycle `clear` and plane
  // 1's limit in cycle `limit`. A plane that leaves does so in clear + 1 or
  // clear + 2, so clear + 1 takes either value.
  function automatic bit dv_clear_status(input longint unsigned n, input longint unsigned clear,
                                         input longint unsigned limit);
    return n <= clear || (limit + 1 >= clear && n >= limit + 2);
  endfunction

  function automatic bit dv_clear_fault_ok(input int z, input bit seen, input longint unsigned n,
                                           input longint unsigned clear, input longint unsigned limit);
    bit faulted, leaves;
    faulted = (z == 0) || n >= limit + 1;
    leaves = (clear != limit + 1) && (z == 0 || clear >= limit + 2);
    if (!leaves || n <= clear) return seen == faulted;
    return n == clear + 1 || !seen;
  endfunction

  // Back-to-back reads of PLANE_STATE 1 and 0 and STATUS around the clear,
  // which is the transfer whose access phase is in cycle `clear`.
  task automatic dv_clear_stream(input longint unsigned clear, output longint unsigned written,
                                 ref dv_read_record reads[$]);
    bit [15:0] order[3];
    order = '{reg_plane_state(1), reg_plane_state(0), REG_STATUS};
    reads.delete();
    do @(negedge clk); while (cycle + 1 + 2 * DV_CLEAR_BEFORE < clear);
    for (int i = 0; i < DV_CLEAR_BEFORE + 1 + DV_CLEAR_AFTER; i++) begin
      dv_read_record record;
      if (i == DV_CLEAR_BEFORE) begin
        reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
        written = apb_drv.last_access_edge;
        continue;
      end
      record.addr = order[i % 3];
      reg_read(record.addr, record.data);
      record.at = apb_drv.last_access_edge;
      reads.push_back(record);
    end
  endtask

  task automatic dvfs_ack_limit_clear();
    int offsets[3] = '{0, -1, 1};
    int top_vid, low_vid, low_ratio;

    dv_begin();
    dv_raise_all();
    top_vid = dv_vid[15];
    low_vid = dv_need_of(DV_LOW_RATIO);
    low_ratio = dv_ceiling_of(low_vid);

    foreach (offsets[trial]) begin
      longint unsigned at, first_limit, limit, clear, written, irq_rise, req_seen, stop;
      int limits_before, planes[$];
      bit done, armed, value;
      bit [31:0] word;
      dv_read_record reads[$];
      bit irq_seen[longint unsigned];
      bit model_status[longint unsigned];
      bit [1:0][1:0] model_fault[longint unsigned];  // by plane, main and latest timing
      longint unsigned req_cycle, vid_cycle;
      string why;
      why = (offsets[trial] == 0) ? "clear in the cycle of the set" :
            (offsets[trial] < 0) ? "clear one cycle before the set" : "clear one cycle after the set";

      // both clamps under a high acknowledge
      u_vr.set_ack_stuck(0, 1);
      u_vr.set_ack_stuck(1, 1);
      wait_cycles(8);
      dv_log_mark();
      limits_before = dv_wait_limits();
      at = dv_tick_from(cycle + 3 * DV_TICK, DV_TICK);
      dv_sw_caps(0, DV_CPP, DV_LOW_RATIO);
      dv_plane_caps_at(DV_LOW_RATIO, at, why);
      dv_sw_caps(DV_CPP, DV_CPP, DV_LOW_RATIO);
      dv_plane_caps_at(DV_LOW_RATIO, at + DV_CLEAR_LAG * DV_TICK, why);
      reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);

      // plane 0 faults first
      first_limit = at + longint'(DV_HOLD + DV_TIMEOUT) * DV_TICK;
      done = 1'b0;
      armed = 1'b1;
      fork
        dv_limit_watch(0, 2, first_limit + 8 * DV_TICK, first_limit + 8 * DV_TICK, done, armed, irq_rise,
                       req_seen);
        dv_await_limit(limits_before, first_limit + 4 * DV_TICK, done);
      join
      tb_check(dv_wait_limits() == limits_before + 1 && sb.model.low_wait_limit[0] == first_limit,
               $sformatf("%s: plane 0 limit in cycle %0d of the model, expected %0d", why,
                         sb.model.low_wait_limit[0], first_limit));
      tb_check(dv_irq_after_limit(irq_rise, first_limit) && req_seen == 0,
               $sformatf("%s: irq rose in cycle %0d after plane 0's limit in %0d, request at %0d", why, irq_rise,
                         first_limit, req_seen));
      dv_check_limit_fault(0, 1, low_vid, low_ratio, why);
      u_vr.set_ack_stuck(0, 0);

      // clear placed from plane 1's count in the model
      tb_check(sb.model.low_wait_on[1] && sb.model.pl_state[1] == DV_CLAMP,
               $sformatf("%s: plane 1 not counting in its clamp", why));
      limit = dv_tick_from(sb.model.low_wait_start[1], DV_TICK) + longint'(DV_TIMEOUT - 1) * DV_TICK;
      tb_check(limit == first_limit + DV_CLEAR_LAG * DV_TICK,
               $sformatf("%s: plane 1 count from cycle %0d gives limit %0d, commits give %0d", why,
                         sb.model.low_wait_start[1], limit, first_limit + DV_CLEAR_LAG * DV_TICK));
      clear = limit + 1 + longint'(offsets[trial]);
      stop = clear + 2 * DV_CLEAR_AFTER + 8;
      req_cycle = 0;
      vid_cycle = 0;
      fork
        dv_clear_stream(clear, written, reads);
        while (cycle < stop) begin
          @(negedge clk);
          irq_seen[cycle] = irq;
          model_status[sb.model.now] = sb.model.sts_vr_timeout;
          for (int z = 0; z < 2; z++) begin
            model_fault[sb.model.now][z][0] = sb.model.fault_hist[z][0];
            model_fault[sb.model.now][z][1] = sb.model.fault_hist_alt[z][0];
          end
          if (m_vr_req !== '0 && req_cycle == 0) req_cycle = cycle;
          if (vid_cycle == 0)
            for (int z = 0; z < NUM_PLANES; z++) if (m_vr_vid[z*8+:8] != top_vid) vid_cycle = cycle;
        end
      join
      u_vr.set_ack_stuck(1, 0);
      wait_cycles(8);

      // limit, clear and pins
      tb_check(dv_wait_limits() == limits_before + 2 && sb.model.low_wait_limit[1] == limit,
               $sformatf("%s: plane 1 limit in cycle %0d of the model, placed for %0d", why,
                         sb.model.low_wait_limit[1], limit));
      tb_check(written == clear, $sformatf("%s: clear in cycle %0d, placed for %0d", why, written, clear));
      tb_check(req_cycle == 0 && vid_cycle == 0,
               $sformatf("%s: request in cycle %0d, m_vr_vid moved in %0d", why, req_cycle, vid_cycle));

      // irq and the model's STATUS by cycle
      for (longint unsigned n = limit - 4; n < stop - 4; n++) begin
        bit expected;
        expected = dv_clear_status(n - 1, clear, limit);
        tb_check(irq_seen.exists(n) && irq_seen[n] === expected,
                 $sformatf("%s: irq %0b in cycle %0d (limit + %0d), expected %0b", why, irq_seen[n], n, n - limit,
                           expected));
        tb_check(model_status.exists(n - 1) && model_status[n - 1] == dv_clear_status(n, clear, limit),
                 $sformatf("%s: model STATUS.VR_TIMEOUT %0b in cycle %0d (limit + %0d)", why, model_status[n - 1],
                           n, n - limit));
        for (int z = 0; z < 2; z++)
          tb_check(model_fault.exists(n) && dv_clear_fault_ok(z, model_fault[n][z][0], n, clear, limit) &&
                   dv_clear_fault_ok(z, model_fault[n][z][1], n, clear, limit),
                   $sformatf("%s: model fault state %0b/%0b of plane %0d in cycle %0d (limit + %0d)", why,
                             model_fault[n][z][0], model_fault[n][z][1], z, n, n - limit));
      end

      // reads against the specification and the model
      foreach (reads[i]) begin
        longint unsigned r;
        r = reads[i].at;
        if (reads[i].addr == REG_STATUS) begin
          value = reads[i].data[STS_VR_TIMEOUT];
          tb_check(value == dv_clear_status(r, clear, limit) || value == dv_clear_status(r - 1, clear, limit),
                   $sformatf("%s: STATUS.VR_TIMEOUT read %0b in cycle %0d (limit + %0d)", why, value, r,
                             r - limit));
        end else begin
          int z;
          z = (reads[i].addr == reg_plane_state(0)) ? 0 : 1;
          value = reads[i].data[28];
          tb_check(value == (reads[i].data[27:24] == DV_FAULT),
                   $sformatf("%s: plane %0d PLANE_STATE 0x%08h in cycle %0d", why, z, reads[i].data, r));
          tb_check(dv_clear_fault_ok(z, value, r, clear, limit) || dv_clear_fault_ok(z, value, r - 1, clear, limit),
                   $sformatf("%s: plane %0d PLANE_STATE 0x%08h in cycle %0d (limit + %0d, clear + %0d)", why, z,
                             reads[i].data, r, r - limit, r - clear));
          tb_check(value == model_fault[r][z][0] || value == model_fault[r][z][1] ||
                   value == model_fault[r - 1][z][0] || value == model_fault[r - 1][z][1],
                   $sformatf("%s: plane %0d fault flag %0b in cycle %0d, model %0b/%0b", why, z, value, r,
                             model_fault[r][z][0], model_fault[r][z][1]));
        end
      end
      dv_log_timeouts(planes);
      tb_check(planes.size() == 1 && planes[0] == 1,
               $sformatf("%s: %0d timeout events after plane 0's, first for plane %0d", why, planes.size(),
                         (planes.size() > 0) ? planes[0] : -1));

      // planes after the window
      for (int z = 0; z < 2; z++) begin
        bit faulted;
        faulted = dv_clear_fault_ok(z, 1'b1, stop, clear, limit);
        dv_read_plane(z, word);
        tb_check(word[28] == faulted && word[27:24] == (faulted ? DV_FAULT : DV_IDLE) && word[7:0] == low_vid &&
                 word[15:8] == low_vid && word[23:16] == low_ratio,
                 $sformatf("%s: plane %0d PLANE_STATE 0x%08h after the clear, expected %0s at VID 0x%02h", why, z,
                           word, faulted ? "fault" : "idle", low_vid));
        dv_check_plane(z, $sformatf("%s: after the clear", why));
      end
      dv_status(STS_VR_TIMEOUT, 1'b0, value);
      tb_check(value == dv_clear_status(stop, clear, limit), $sformatf("%s: VR_TIMEOUT %0b after the clear", why,
                                                                        value));
      tb_check(irq === value, $sformatf("%s: irq %0b with VR_TIMEOUT %0b", why, irq, value));
      $display("MEASURE %s: plane 0 limit in cycle %0d, plane 1 limit in %0d, clear at limit + %0d, VR_TIMEOUT %0b, %0s after it",
               why, first_limit, limit, clear - limit, value,
               (offsets[trial] == 0) ? "planes 0 and 1 faulted" :
               (offsets[trial] < 0) ? "plane 1 faulted and plane 0 idle" : "planes 0 and 1 idle");

      // a second clear ends every fault
      reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
      wait_cycles(4);
      tb_check(irq === 1'b0, $sformatf("%s: irq still high after the second clear", why));
      reg_write(REG_IRQ_EN, 32'h1);
      for (int z = 0; z < 2; z++) begin
        dv_wait_state(z, DV_IDLE, 200, $sformatf("%s: second clear", why));
        dv_check_plane(z, $sformatf("%s: second clear", why));
      end
      dv_status(STS_VR_TIMEOUT, 1'b0, value);
      tb_check(!value, $sformatf("%s: VR_TIMEOUT set after the second clear", why));

      // back to the top point
      dv_sw_caps(0, 2 * DV_CPP, 255);
      dv_commit();
      dv_wait_ratio(0, 2 * DV_CPP, 255, 4000, $sformatf("%s: raise", why));
      dv_wait_idle(4000, $sformatf("%s: raise", why));
      for (int z = 0; z < 2; z++) dv_check_plane(z, $sformatf("%s: raise", why));
    end
    sb_finish("dvfs_ack_limit_clear");
  endtask

  // DVFS_ACK_LIMIT_CLEAR_LAST
  // Plane 0's clamp runs out in cycle c while it is the only plane that
  // counts, and the clear of STATUS.VR_TIMEOUT is written in c + 1, the
  // cycle of its own set, and in c + 2. A third trial faults every other
  // plane first and writes the clear in c + 1, so plane 0 is the last plane
  // of the build to fault. Plane 0 and the last plane are read around the
  // clear.
  localparam int DV_LAST_LAG = 8;  // ticks from the other planes' commit to plane 0's

  function automatic bit dv_last_status(input longint unsigned n, input longint unsigned clear,
                                        input longint unsigned limit, input bit others);
    return (others && n <= clear) || (n >= limit + 2 && (n <= clear || clear <= limit + 1));
  endfunction

  function automatic bit dv_last_fault_ok(input int z, input bit others, input bit seen, input longint unsigned n,
                                          input longint unsigned clear, input longint unsigned limit);
    bit faulted, leaves;
    if (z != 0 && !others) return !seen;
    faulted = (z != 0) || n >= limit + 1;
    leaves = (clear != limit + 1) && (z != 0 || clear >= limit + 2);
    if (!leaves || n <= clear) return seen == faulted;
    return n == clear + 1 || !seen;
  endfunction

  task automatic dv_last_stream(input longint unsigned clear, output longint unsigned written,
                                ref dv_read_record reads[$]);
    bit [15:0] order[3];
    order = '{reg_plane_state(0), reg_plane_state(NUM_PLANES - 1), REG_STATUS};
    reads.delete();
    do @(negedge clk); while (cycle + 1 + 2 * DV_CLEAR_BEFORE < clear);
    for (int i = 0; i < DV_CLEAR_BEFORE + 1 + DV_CLEAR_AFTER; i++) begin
      dv_read_record record;
      if (i == DV_CLEAR_BEFORE) begin
        reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
        written = apb_drv.last_access_edge;
        continue;
      end
      record.addr = order[i % 3];
      reg_read(record.addr, record.data);
      record.at = apb_drv.last_access_edge;
      reads.push_back(record);
    end
  endtask

  task automatic dvfs_ack_limit_clear_last();
    int offsets[3] = '{0, 1, 0};
    bit with_others[3] = '{0, 0, 1};
    int top_vid, low_vid, low_ratio;

    dv_begin();
    dv_raise_all();
    top_vid = dv_vid[15];
    low_vid = dv_need_of(DV_LOW_RATIO);
    low_ratio = dv_ceiling_of(low_vid);

    foreach (offsets[trial]) begin
      longint unsigned at, commit_at, first_limit, limit, clear, written, stop, req_cycle, vid_cycle;
      int limits_before, planes[$], last;
      bit others, done, value;
      bit [31:0] word;
      dv_read_record reads[$];
      bit irq_seen[longint unsigned];
      bit model_status[longint unsigned];
      bit [1:0] model_fault[longint unsigned][2];  // plane 0 and the last plane, main and latest timing
      string why;
      others = with_others[trial];
      last = NUM_PLANES - 1;
      why = others ? "every other plane faulted, clear in the cycle of plane 0's set" :
            (offsets[trial] == 0) ? "plane 0 alone, clear in the cycle of its set" :
                                    "plane 0 alone, clear one cycle after its set";

      // clamps under a high acknowledge
      for (int z = 0; z < NUM_PLANES; z++) if (z == 0 || others) u_vr.set_ack_stuck(z, 1);
      wait_cycles(8);
      dv_log_mark();
      limits_before = dv_wait_limits();
      if (others) dv_sw_caps(DV_CPP, NUM_CORES - DV_CPP, DV_LOW_RATIO);
      at = dv_tick_from(cycle + 3 * DV_TICK, DV_TICK);
      commit_at = at;
      first_limit = at + longint'(DV_HOLD + DV_TIMEOUT) * DV_TICK;
      if (others) begin
        dv_plane_caps_at(DV_LOW_RATIO, at, why);
        commit_at = at + DV_LAST_LAG * DV_TICK;
      end
      dv_sw_caps(0, DV_CPP, DV_LOW_RATIO);
      dv_plane_caps_at(DV_LOW_RATIO, commit_at, why);
      limit = commit_at + longint'(DV_HOLD + DV_TIMEOUT) * DV_TICK;
      reg_write(REG_IRQ_EN, 32'h1 << STS_VR_TIMEOUT);

      // the other planes fault first
      if (others) begin
        while (cycle < first_limit + 8) @(negedge clk);
        tb_check(dv_wait_limits() == limits_before + NUM_PLANES - 1,
                 $sformatf("%s: %0d wait limits, expected %0d", why, dv_wait_limits() - limits_before,
                           NUM_PLANES - 1));
        for (int z = 1; z < NUM_PLANES; z++)
          tb_check(sb.model.low_wait_limit[z] == first_limit,
                   $sformatf("%s: plane %0d limit in cycle %0d of the model, expected %0d", why, z,
                             sb.model.low_wait_limit[z], first_limit));
        dv_check_limit_fault(1, NUM_PLANES - 1, low_vid, low_ratio, why);
        for (int z = 1; z < NUM_PLANES; z++) u_vr.set_ack_stuck(z, 0);
      end

      // clear placed from plane 0's count in the model
      while (cycle < commit_at + longint'(DV_HOLD + 1) * DV_TICK) @(negedge clk);
      tb_check(sb.model.low_wait_on[0] && sb.model.pl_state[0] == DV_CLAMP,
               $sformatf("%s: plane 0 not counting in its clamp", why));
      tb_check(dv_tick_from(sb.model.low_wait_start[0], DV_TICK) + longint'(DV_TIMEOUT - 1) * DV_TICK == limit,
               $sformatf("%s: plane 0 count from cycle %0d, limit placed for %0d", why, sb.model.low_wait_start[0],
                         limit));
      clear = limit + 1 + longint'(offsets[trial]);
      stop = clear + 2 * DV_CLEAR_AFTER + 8;
      req_cycle = 0;
      vid_cycle = 0;
      fork
        dv_last_stream(clear, written, reads);
        while (cycle < stop) begin
          @(negedge clk);
          irq_seen[cycle] = irq;
          model_status[sb.model.now] = sb.model.sts_vr_timeout;
          model_fault[sb.model.now][0] = {sb.model.fault_hist_alt[0][0], sb.model.fault_hist[0][0]};
          model_fault[sb.model.now][1] = {sb.model.fault_hist_alt[last][0], sb.model.fault_hist[last][0]};
          if (m_vr_req !== '0 && req_cycle == 0) req_cycle = cycle;
          if (vid_cycle == 0)
            for (int z = 0; z < NUM_PLANES; z++) if (m_vr_vid[z*8+:8] != top_vid) vid_cycle = cycle;
        end
      join
      u_vr.set_ack_stuck(0, 0);
      wait_cycles(8);

      // limit, clear and pins
      tb_check(dv_wait_limits() == limits_before + (others ? NUM_PLANES : 1) && sb.model.low_wait_limit[0] == limit,
               $sformatf("%s: plane 0 limit in cycle %0d of the model, placed for %0d", why,
                         sb.model.low_wait_limit[0], limit));
      tb_check(written == clear, $sformatf("%s: clear in cycle %0d, placed for %0d", why, written, clear));
      tb_check(req_cycle == 0 && vid_cycle == 0,
               $sformatf("%s: request in cycle %0d, m_vr_vid moved in %0d", why, req_cycle, vid_cycle));

      // irq and the model by cycle
      for (longint unsigned n = limit - 4; n < stop - 4; n++) begin
        bit expected;
        expected = dv_last_status(n - 1, clear, limit, others);
        tb_check(irq_seen.exists(n) && irq_seen[n] === expected,
                 $sformatf("%s: irq %0b in cycle %0d (limit + %0d), expected %0b", why, irq_seen[n], n, n - limit,
                           expected));
        tb_check(model_status.exists(n - 1) && model_status[n - 1] == dv_last_status(n, clear, limit, others),
                 $sformatf("%s: model STATUS.VR_TIMEOUT %0b in cycle %0d (limit + %0d)", why, model_status[n - 1],
                           n, n - limit));
        for (int k = 0; k < 2; k++)
          tb_check(model_fault.exists(n) &&
                   dv_last_fault_ok(k ? last : 0, others, model_fault[n][k][0], n, clear, limit) &&
                   dv_last_fault_ok(k ? last : 0, others, model_fault[n][k][1], n, clear, limit),
                   $sformatf("%s: model fault state %b of plane %0d in cycle %0d (limit + %0d)", why,
                             model_fault[n][k], k ? last : 0, n, n - limit));
      end

      // reads against the specification and the model
      foreach (reads[i]) begin
        longint unsigned r;
        r = reads[i].at;
        if (reads[i].addr == REG_STATUS) begin
          value = reads[i].data[STS_VR_TIMEOUT];
          tb_check(value == dv_last_status(r, clear, limit, others) ||
                   value == dv_last_status(r - 1, clear, limit, others),
                   $sformatf("%s: STATUS.VR_TIMEOUT read %0b in cycle %0d (limit + %0d)", why, value, r, r - limit));
        end else begin
          int k, z;
          k = (reads[i].addr == reg_plane_state(0)) ? 0 : 1;
          z = k ? last : 0;
          value = reads[i].data[28];
          tb_check(value == (reads[i].data[27:24] == DV_FAULT),
                   $sformatf("%s: plane %0d PLANE_STATE 0x%08h in cycle %0d", why, z, reads[i].data, r));
          tb_check(dv_last_fault_ok(z, others, value, r, clear, limit) ||
                   dv_last_fault_ok(z, others, value, r - 1, clear, limit),
                   $sformatf("%s: plane %0d PLANE_STATE 0x%08h in cycle %0d (limit + %0d, clear + %0d)", why, z,
                             reads[i].data, r, r - limit, r - clear));
          tb_check(value == model_fault[r][k][0] || value == model_fault[r][k][1] ||
                   value == model_fault[r - 1][k][0] || value == model_fault[r - 1][k][1],
                   $sformatf("%s: plane %0d fault flag %0b in cycle %0d, model %b", why, z, value, r,
                             model_fault[r][k]));
        end
      end
      dv_log_timeouts(planes);
      tb_check(planes.size() == 1 && planes[0] == 0,
               $sformatf("%s: %0d timeout events in the window, first for plane %0d", why, planes.size(),
                         (planes.size() > 0) ? planes[0] : -1));

      // planes after the window
      for (int z = 0; z < NUM_PLANES; z++) begin
        bit faulted;
        faulted = dv_last_fault_ok(z, others, 1'b1, stop, clear, limit);
        dv_read_plane(z, word);
        tb_check(word[28] == faulted && (!faulted || word[27:24] == DV_FAULT) &&
                 (z != 0 || faulted || word[27:24] inside {DV_IDLE, DV_RELEASE}),
                 $sformatf("%s: plane %0d PLANE_STATE 0x%08h after the clear, expected %0s", why, z, word,
                           faulted ? "fault" : "no fault"));
        dv_check_plane(z, $sformatf("%s: after the clear", why));
      end
      dv_status(STS_VR_TIMEOUT, 1'b0, value);
      tb_check(value == dv_last_status(stop, clear, limit, others),
               $sformatf("%s: VR_TIMEOUT %0b after the clear", why, value));
      tb_check(irq === value, $sformatf("%s: irq %0b with VR_TIMEOUT %0b", why, irq, value));
      $display("MEASURE %s: plane 0 limit in cycle %0d, clear at limit + %0d, VR_TIMEOUT %0b, plane 0 %0s after it",
               why, limit, clear - limit, value, dv_last_fault_ok(0, others, 1'b1, stop, clear, limit) ?
               "faulted" : "out of its fault");

      // a second clear ends every fault
      reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
      wait_cycles(4);
      tb_check(irq === 1'b0, $sformatf("%s: irq still high after the second clear", why));
      reg_write(REG_IRQ_EN, 32'h1);
      for (int z = 0; z < NUM_PLANES; z++) begin
        dv_wait_state(z, DV_IDLE, 200, $sformatf("%s: second clear", why));
        dv_check_plane(z, $sformatf("%s: second clear", why));
      end
      dv_status(STS_VR_TIMEOUT, 1'b0, value);
      tb_check(!value, $sformatf("%s: VR_TIMEOUT set after the second clear", why));

      // back to the top point
      dv_sw_caps(0, NUM_CORES, 255);
      dv_commit();
      dv_wait_ratio(0, NUM_CORES, 255, 4000, $sformatf("%s: raise", why));
      dv_wait_idle(4000, $sformatf("%s: raise", why));
      for (int z = 0; z < NUM_PLANES; z++) dv_check_plane(z, $sformatf("%s: raise", why));
    end
    sb_finish("dvfs_ack_limit_clear_last");
  endtask
