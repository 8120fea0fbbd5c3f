class kpu_scoreboard;

  kpu_refmodel model;
  kpu_power_model power;  // gives the commit cycle while the interrupt cannot

  bit enabled;               // compare outputs, not only track them
  int unsigned max_reports = 20;
  longint unsigned compares;
  longint unsigned mismatches;
  longint unsigned cycle;     // cycle of the newest sample
  bit blind_reported;

  // The model runs two cycles behind the ports, because a commit is only
  // known from the interrupt that follows it.
  kpu_port_sample window[$];

  longint unsigned trace_from = 1;  // +SB_TRACE=first:last prints core 0's model state
  longint unsigned trace_to = 0;
  longint unsigned plane_from = 1;  // +SB_PLANE_TRACE=first:last prints the sequencer state
  longint unsigned plane_to = 0;

  function new(int num_cores, int num_planes, int num_sensors);
    string range;
    model = new(num_cores, num_planes, num_sensors);
    enabled = 1'b0;
    if ($value$plusargs("SB_TRACE=%s", range)) void'($sscanf(range, "%d:%d", trace_from, trace_to));
    if ($value$plusargs("SB_PLANE_TRACE=%s", range)) void'($sscanf(range, "%d:%d", plane_from, plane_to));
  endfunction

  // Counts run on over a reset inside a test, when start is called again.
  function void start();
    if (!enabled) begin
      compares = 0;
      mismatches = 0;
      blind_reported = 1'b0;
    end
    enabled = 1'b1;
  endfunction

  function void stop();
    enabled = 1'b0;
  endfunction

  // CLOCKED HOOK
  function void sample(input kpu_port_sample s, input longint unsigned now);
    bit commit_now;
    cycle = now;
    window.push_back(s);
    if (window.size() < 3) return;

    commit_now = find_commit(window[0], window[1], window[2], now - 2);
    model.now = now - 2;
    model.checking = enabled;
    model.step(window[0], commit_now);
    void'(window.pop_front());
    if (now - 1 >= trace_from && now - 1 <= trace_to) trace(window[0], now - 1);
    if (now - 1 >= plane_from && now - 1 <= plane_to) plane_trace(window[0], now - 1);
    if (enabled && model.synced) compare(window[0], now - 1);
  endfunction

  // COMMIT DETECTION
  // A commit in cycle n sets COMMIT_DONE at the edge ending it, and the
  // registered interrupt follows one cycle later. While the interrupt cannot
  // show it, the power model's own commit cycle is taken.
  function bit find_commit(input kpu_port_sample now_s, input kpu_port_sample next_s,
                           input kpu_port_sample after_s, input longint unsigned at);
    bit rise;
    if (!model.synced || now_s.rst_n !== 1'b1 || next_s.rst_n !== 1'b1) return 1'b0;
    rise = (after_s.irq === 1'b1) && (next_s.irq === 1'b0);
    if (model.pending && !model.commit_observable()) begin
      if (power != null && power.synced) return power.commits > 0 && power.last_commit_cycle == at;
      model.config_lost = 1'b1;
      return 1'b0;
    end
    // A write to IRQ_EN that the model has not stepped yet can raise irq on
    // another status bit, so such a rise tells nothing about a commit.
    if (rise && model.irq_en == 16'h0001 && !model.pending && !irq_en_write(now_s)
        && !irq_en_write(next_s)) begin
      if (enabled)
        tb_fail($sformatf("cycle %0d: COMMIT_DONE interrupt without a commit request", cycle));
      return 1'b0;
    end
    return rise && model.pending;
  endfunction

  function bit irq_en_write(input kpu_port_sample s);
    return s.psel === 1'b1 && s.penable === 1'b1 && s.pwrite === 1'b1 && s.pready === 1'b1
        && s.paddr[15:2] == REG_IRQ_EN[15:2];
  endfunction

  // COMPARE
  function void compare(input kpu_port_sample s, input longint unsigned at);
    if (model.config_lost) begin
      if (!blind_reported)
        tb_fail($sformatf("cycle %0d: a commit was requested while COMMIT_DONE could not raise irq, so the active configuration is unknown",
                          at));
      blind_reported = 1'b1;
      return;
    end
    for (int c = 0; c < model.num_cores; c++) begin
      check_ratio(c, at, s.m_clk_ratio[c*8+:8]);
      check_value("core_clk_en", c, at, model.en_out[c], s.core_clk_en[c]);
      check_value("core_skip", c, at, model.skip_out[c], s.core_skip[c]);
    end
    check_value("prochot_n_oe", -1, at, model.oe, s.prochot_n_oe);
    check_value("thermtrip_n", -1, at, model.thermtrip_n, s.thermtrip_n);
  endfunction

  // Inside a ceiling window either ceiling is taken, and a ratio that only
  // the new one explains locks the plane to it. The model's extra ceilings
  // are taken as well.
  function void check_ratio(int core, longint unsigned at, logic [7:0] seen);
    int alt;
    alt = model.ratio_alt[core];
    if (!$isunknown(seen) && alt != model.ratio_out[core] && int'(seen) == alt) begin
      model.lock_ceiling(core / model.cores_per_plane);
      model.ratio_out[core] = alt;
    end
    if (!$isunknown(seen) && model.extra_explains(core, int'(seen))) begin
      compares++;
      tb_checks++;
      return;
    end
    check_value("m_clk_ratio", core, at, model.ratio_out[core], seen);
  endfunction

  function void check_value(string port, int core, longint unsigned at, int expected,
                            logic [7:0] seen);
    string where;
    compares++;
    tb_checks++;
    if (!$isunknown(seen) && int'(seen) == expected) return;
    mismatches++;
    if (mismatches > max_reports) return;
    where = (core < 0) ? port : $sformatf("core %0d %s", core, port);
    tb_fail($sformatf("cycle %0d: %s expected %0d, seen %0d", at, where, expected, seen));
  endfunction

  function void trace(input kpu_port_sample s, input longint unsigned at);
    $display("TRACE %0d rst %0b line %0b ext(f%0b b%0b oe%0b) vr %0b warm %0b hot %0b trip %0b T %0d/%0d D %0d/%0d cnt %0d pred %0d/%0b dut %0d/%0b irq %0b pend %0b",
             at, s.rst_n, s.prochot_n_i, model.p_filt, model.blank_on, model.oe, model.v_filt[0],
             model.zone_warm[0], model.hot, model.trip, model.t_ratio[0], model.t_duty[0],
             model.d_ratio[0], model.d_duty[0], model.r_count[0], model.ratio_out[0],
             model.en_out[0], s.m_clk_ratio[7:0], s.core_clk_en[0], s.irq, model.pending);
  endfunction

  // One line per plane; ceilings are shown as the safe VIDs they come from,
  // and each core as predicted/alternative/desired/seen ratio.
  function void plane_trace(input kpu_port_sample s, input longint unsigned at);
    for (int z = 0; z < model.num_planes; z++) begin
      string ratios;
      ratios = "";
      for (int c = z * model.cores_per_plane; c < (z + 1) * model.cores_per_plane; c++)
        ratios = {ratios, $sformatf(" %0d/%0d/%0d/%0d", model.ratio_out[c], model.ratio_alt[c],
                                    model.d_out[c], s.m_clk_ratio[c*8+:8])};
      $display("PLANE %0d z%0d state %0d ack %02h safe %02h target %02h hold %0d/%0d need %02h",
               at, z, model.pl_state[z], model.ack_vid[z], model.safe_vid[z], model.target_vid[z],
               model.hold_count[z], model.hold_ticks, model.need_hist[z][model.need_lag],
               " req %0b vid %02h ack %0b/%0b ceiling %02h>%02h window %0b [%0d,%0d] extra %0d |%s",
               s.m_vr_req[z], s.m_vr_vid[z*8+:8], s.m_vr_ack[z], model.ack_s2[z],
               8'(model.ceil_cur[z]), 8'(model.ceil_next[z]), model.ceil_pending[z],
               model.ceil_from[z], model.ceil_to[z], model.extra_count[z], ratios);
    end
  endfunction

  // END OF TEST
  function void report(string test);
    if (!enabled) return;
    if (compares == 0) tb_fail($sformatf("%s: the scoreboard compared nothing", test));
    if (mismatches > max_reports)
      tb_fail($sformatf("%s: %0d further scoreboard mismatches not listed", test, mismatches - max_reports));
    tb_info($sformatf("scoreboard: %0d comparisons, %0d mismatches, %0d commits seen, %0d ceiling windows locked",
                      compares, mismatches, model.commits, model.ceil_locks));
    if (model.dvfs_errors != 0)
      tb_info($sformatf("scoreboard: %0d sequencer rule violations", model.dvfs_errors));
  endfunction

endclass
