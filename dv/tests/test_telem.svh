  // TELEMETRY CONSTANTS
  localparam int TLM_SLOTS = 9;
  localparam int TLM_COUNTED = 12;       // slots 9 to 11 count the brake and both current sources
  localparam int TLM_HIST = 512;         // cycles of cause and timebase history
  localparam int TLM_STAMP_SLACK = 6;    // cycles before an event and after its modelled write
  localparam int TLM_MATCH_AHEAD = 24;   // expected entries searched for a log entry
  localparam int TLM_LOG_DEPTH = 64;
  localparam int TLM_SENSOR_PERIOD = 48;
  localparam bit [7:0] TLM_PLANES = 8'((1 << NUM_PLANES) - 1);

  localparam int EV_PROCHOT_ASSERT = 8'h01;
  localparam int EV_PROCHOT_RELEASE = 8'h02;
  localparam int EV_DRIVE_ON = 8'h03;
  localparam int EV_DRIVE_OFF = 8'h04;
  localparam int EV_VRHOT_ASSERT = 8'h05;
  localparam int EV_VRHOT_RELEASE = 8'h06;
  localparam int EV_ZONE_WARM = 8'h10;
  localparam int EV_ZONE_COOL = 8'h11;
  localparam int EV_HOT_ON = 8'h12;
  localparam int EV_HOT_OFF = 8'h13;
  localparam int EV_THERMTRIP = 8'h14;
  localparam int EV_SENSOR_STALE = 8'h15;
  localparam int EV_SENSOR_LOW = 8'h16;
  localparam int EV_SENSOR_HIGH = 8'h17;
  localparam int EV_COMMIT = 8'h50;
  localparam int EV_ICC_PEAK_ASSERT = 8'h60;
  localparam int EV_ICC_PEAK_RELEASE = 8'h61;
  localparam int EV_ICC_STALE = 8'h62;

  typedef struct {
    int code;
    int index;
    longint fired;
    longint written;
    longint unsigned stamp_low;
    longint unsigned stamp_high;
  } tlm_entry_t;

  // TRACKING STATE
  // The scoreboard's model is stepped at every rising edge; the tracker below
  // runs at the falling edge and turns its cause vectors and source states
  // into the residency counts and the event log the design must show.
  bit tlm_valid = 1'b0;
  longint tlm_last_step = -1;
  longint tlm_known = -1;  // last cycle whose counts are known
  bit tlm_rst_ring[TLM_HIST];

  // The model's cause vector after stepping over cycle k is the registered
  // cause of cycle k + 1, so it is counted in that cycle together with the
  // RESIDENCY_EN of that cycle.
  bit [10:0] tlm_cause_ring[TLM_HIST][NUM_CORES];
  bit tlm_en_ring[TLM_HIST];
  longint unsigned tlm_usec_ring[TLM_HIST];
  longint unsigned tlm_count[NUM_CORES][TLM_COUNTED];
  longint unsigned tlm_last_read[NUM_CORES][TLM_COUNTED];
  longint unsigned tlm_usec;
  longint unsigned tlm_commits_seen;

  // TELEM_CTRL copies
  bit tlm_res_shadow, tlm_log_shadow;
  bit tlm_res_en, tlm_log_en;

  // event sources as last seen
  bit tlm_prev_ext, tlm_prev_oe, tlm_prev_hot, tlm_prev_trip;
  bit tlm_prev_vfilt[NUM_PLANES];
  bit tlm_prev_warm[NUM_PLANES];
  bit tlm_prev_stale[NUM_SENSORS];
  bit tlm_prev_low[NUM_SENSORS];
  bit tlm_prev_high[NUM_SENSORS];
  bit [7:0] tlm_prev_icc_peak, tlm_prev_icc_stale;

  // event log model
  longint tlm_pend_fired[int];  // key code * 256 + index
  tlm_entry_t tlm_exp[$];
  longint unsigned tlm_fired;
  longint unsigned tlm_written;
  int tlm_queued;  // entries modelled since the log was last read
  longint tlm_burst_from;  // first write of the latest run of writes
  longint tlm_last_write;
  longint unsigned tlm_stamped_usec;  // count given to the range by the last walk
  int unsigned tlm_dropped;
  bit [7:0] tlm_fired_codes[$];  // codes seen, for the coverage summary

  // design side of the log
  longint unsigned tlm_dut_total;
  int tlm_dut_ptr;
  int tlm_max_wait;
  int tlm_window_reads;

  // EVENT SOURCE SNAPSHOTS
  function automatic bit tlm_sensor_low(int s);
    int tv;
    tv = sb.model.code_reg[s] + sb.model.trim[s];
    tv = (tv < 0) ? 0 : (tv > 1023) ? 1023 : tv;
    return sb.model.sampled[s] && tv < sb.model.range_low;
  endfunction

  function automatic bit tlm_sensor_high(int s);
    int tv;
    tv = sb.model.code_reg[s] + sb.model.trim[s];
    tv = (tv < 0) ? 0 : (tv > 1023) ? 1023 : tv;
    return sb.model.sampled[s] && tv > sb.model.range_high && tv >= sb.model.range_low;
  endfunction

  // PROCHOT as the resolver sees it, held asserted while driving and blanking
  function automatic bit tlm_prochot_ext();
    kpu_refmodel m;
    m = sb.model;
    return m.prochot_in_en && (m.p_filt || m.blank_on || m.oe);
  endfunction

  function automatic void tlm_take_events();
    kpu_refmodel m;
    m = sb.model;
    tlm_prev_ext = tlm_prochot_ext();
    tlm_prev_oe = m.oe;
    tlm_prev_hot = m.hot;
    tlm_prev_trip = m.trip;
    for (int z = 0; z < NUM_PLANES; z++) begin
      tlm_prev_vfilt[z] = m.v_filt[z];
      tlm_prev_warm[z] = m.zone_warm[z];
    end
    tlm_prev_icc_peak = m.icc.out.peak;
    tlm_prev_icc_stale = m.icc.out.stale;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      tlm_prev_stale[s] = m.stale[s];
      tlm_prev_low[s] = tlm_sensor_low(s);
      tlm_prev_high[s] = tlm_sensor_high(s);
    end
  endfunction

  function automatic bit tlm_slot_hit(bit [10:0] cause, int k);
    if (k < 8) return cause[k];
    if (k == 8) return cause == 11'd0;
    return cause[k-1];
  endfunction

  // EVENT LOG MODEL
  // A source that fires while pending, also in the cycle its entry is
  // written, is dropped; the others become pending after this cycle's write.
  int tlm_new_keys[$];

  function automatic void tlm_fire(int code, int index, longint at, bit log_en);
    int key;
    if (!log_en) return;
    key = code * 256 + index;
    tlm_fired++;
    tlm_fired_codes.push_back(8'(code));
    if (tlm_pend_fired.exists(key)) begin
      if (tlm_dropped < 65535) tlm_dropped++;
      return;
    end
    tlm_new_keys.push_back(key);
  endfunction

  function automatic void tlm_log_write(longint at);
    int key;
    tlm_entry_t e;
    if (tlm_pend_fired.size() == 0) return;
    void'(tlm_pend_fired.first(key));
    e.code = key / 256;
    e.index = key % 256;
    e.fired = tlm_pend_fired[key];
    e.written = at;
    e.stamp_low =
        tlm_usec_ring[((e.fired > TLM_STAMP_SLACK) ? e.fired - TLM_STAMP_SLACK : 0) % TLM_HIST];
    e.stamp_high = tlm_usec;
    if (at - tlm_last_write > TLM_STAMP_SLACK) tlm_burst_from = at;
    tlm_last_write = at;
    tlm_pend_fired.delete(key);
    tlm_exp.push_back(e);
    tlm_written++;
    tlm_queued++;
  endfunction

  // Stamps are accepted up to TLM_STAMP_SLACK cycles after the modelled
  // write, and within a run of writes up to that long after its last write.
  // Sources reach the log with latencies of their own, so events that fire
  // a cycle or two apart can be written in another order than modelled.
  //
  // An entry is written with the current count, and the range only loses
  // entries at its old end, so a walk under an unchanged count changes
  // nothing and is left out. Walking every cycle made a long run of writes
  // quadratic, which Verilator's queues could not finish.
  function automatic void tlm_stamp_close(longint at);
    bit in_burst;
    if (tlm_usec == tlm_stamped_usec) return;
    tlm_stamped_usec = tlm_usec;
    in_burst = at - tlm_last_write <= TLM_STAMP_SLACK;
    for (int i = tlm_exp.size() - 1; i >= 0; i--) begin
      if (tlm_exp[i].written < at - TLM_STAMP_SLACK &&
          !(in_burst && tlm_exp[i].written >= tlm_burst_from)) break;
      tlm_exp[i].stamp_high = tlm_usec;
    end
  endfunction

  function automatic void tlm_events(longint at, bit commit_seen, bit commit_log_en);
    kpu_refmodel m;
    bit ext;
    m = sb.model;

    // PIN EVENTS
    // The filter's own changes under the drive and the blanking window are
    // not events, because the external state stays asserted through them.
    ext = tlm_prochot_ext();
    if (ext && !tlm_prev_ext) tlm_fire(EV_PROCHOT_ASSERT, 0, at, tlm_log_en);
    if (!ext && tlm_prev_ext) tlm_fire(EV_PROCHOT_RELEASE, 0, at, tlm_log_en);
    if (m.oe && !tlm_prev_oe) tlm_fire(EV_DRIVE_ON, 0, at, tlm_log_en);
    if (!m.oe && tlm_prev_oe) tlm_fire(EV_DRIVE_OFF, 0, at, tlm_log_en);
    for (int z = 0; z < NUM_PLANES; z++) begin
      if (m.v_filt[z] && !tlm_prev_vfilt[z]) tlm_fire(EV_VRHOT_ASSERT, z, at, tlm_log_en);
      if (!m.v_filt[z] && tlm_prev_vfilt[z]) tlm_fire(EV_VRHOT_RELEASE, z, at, tlm_log_en);
    end

    // SENSOR EVENTS
    for (int z = 0; z < NUM_PLANES; z++) begin
      if (m.zone_warm[z] && !tlm_prev_warm[z]) tlm_fire(EV_ZONE_WARM, z, at, tlm_log_en);
      if (!m.zone_warm[z] && tlm_prev_warm[z]) tlm_fire(EV_ZONE_COOL, z, at, tlm_log_en);
    end
    if (m.hot && !tlm_prev_hot) tlm_fire(EV_HOT_ON, 0, at, tlm_log_en);
    if (!m.hot && tlm_prev_hot) tlm_fire(EV_HOT_OFF, 0, at, tlm_log_en);
    if (m.trip && !tlm_prev_trip) tlm_fire(EV_THERMTRIP, 0, at, tlm_log_en);
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (m.stale[s] && !tlm_prev_stale[s]) tlm_fire(EV_SENSOR_STALE, s, at, tlm_log_en);
      if (tlm_sensor_low(s) && !tlm_prev_low[s]) tlm_fire(EV_SENSOR_LOW, s, at, tlm_log_en);
      if (tlm_sensor_high(s) && !tlm_prev_high[s]) tlm_fire(EV_SENSOR_HIGH, s, at, tlm_log_en);
    end

    // CURRENT LIMITER EVENTS
    for (int z = 0; z < NUM_PLANES; z++) begin
      if (m.icc.out.peak[z] && !tlm_prev_icc_peak[z]) tlm_fire(EV_ICC_PEAK_ASSERT, z, at, tlm_log_en);
      if (!m.icc.out.peak[z] && tlm_prev_icc_peak[z]) tlm_fire(EV_ICC_PEAK_RELEASE, z, at, tlm_log_en);
      if (m.icc.out.stale[z] && !tlm_prev_icc_stale[z]) tlm_fire(EV_ICC_STALE, z, at, tlm_log_en);
    end

    // COMMIT
    // The commit is captured under the LOG_EN in force before it, so the
    // commit that clears LOG_EN is logged and the one that sets it is not.
    if (commit_seen) tlm_fire(EV_COMMIT, 0, at, commit_log_en);
  endfunction

  // RESET OF THE TRACKER
  function automatic void tlm_reset(longint at);
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int k = 0; k < TLM_COUNTED; k++) begin
        tlm_count[c][k] = 0;
        tlm_last_read[c][k] = 0;
      end
    end
    for (int i = 0; i < TLM_HIST; i++) begin
      tlm_en_ring[i] = 1'b0;
      tlm_usec_ring[i] = 0;
    end
    tlm_res_shadow = 1'b1;
    tlm_log_shadow = 1'b1;
    tlm_res_en = 1'b1;
    tlm_log_en = 1'b1;
    tlm_usec = 0;
    tlm_stamped_usec = 0;
    tlm_commits_seen = sb.model.commits;
    tlm_pend_fired.delete();
    tlm_new_keys.delete();
    tlm_exp.delete();
    tlm_fired = 0;
    tlm_written = 0;
    tlm_queued = 0;
    tlm_burst_from = 0;
    tlm_last_write = at - TLM_HIST;
    tlm_dropped = 0;
    tlm_dut_total = 0;
    tlm_dut_ptr = 0;
    tlm_take_events();

    // The first cycle after the reset edge counts as unthrottled.
    for (int c = 0; c < NUM_CORES; c++) begin
      tlm_cause_ring[(at + 1) % TLM_HIST][c] = '0;
      tlm_count[c][8] = 1;
    end
    tlm_en_ring[(at + 1) % TLM_HIST] = 1'b1;
    tlm_known = at + 1;
    tlm_valid = 1'b1;
  endfunction

  // ONE MODEL STEP
  // The model has just stepped over cycle k, so the cause vectors, counts,
  // stamps and events of cycle k + 1 are final.
  function automatic void tlm_track(longint k);
    bit commit_seen;
    bit commit_log_en;
    longint t;

    if (!sb.model.synced) begin
      tlm_valid = 1'b0;
      return;
    end
    if (tlm_rst_ring[k % TLM_HIST] !== 1'b1) begin
      tlm_reset(k);
      return;
    end
    if (!tlm_valid) return;
    t = k + 1;

    // COMMIT OF TELEM_CTRL
    commit_seen = sb.model.commits != tlm_commits_seen;
    tlm_commits_seen = sb.model.commits;
    commit_log_en = tlm_log_en;
    if (commit_seen) begin
      tlm_res_en = tlm_res_shadow;
      tlm_log_en = tlm_log_shadow;
    end

    // CAUSES AND COUNTS
    for (int c = 0; c < NUM_CORES; c++) begin
      bit [10:0] now_cause;
      now_cause = 11'(sb.model.predicted_cause(c));
      tlm_cause_ring[t % TLM_HIST][c] = now_cause;
      if (tlm_res_en)
        for (int s = 0; s < TLM_COUNTED; s++) if (tlm_slot_hit(now_cause, s)) tlm_count[c][s]++;
    end
    tlm_en_ring[t % TLM_HIST] = tlm_res_en;

    // TIMEBASE
    if (sb.model.tick_count == 0) tlm_usec++;
    tlm_usec_ring[t % TLM_HIST] = tlm_usec;

    // EVENT LOG
    tlm_events(t, commit_seen, commit_log_en);
    tlm_log_write(t);
    foreach (tlm_new_keys[i]) begin
      int key;
      key = tlm_new_keys[i];
      tlm_pend_fired[key] = t;
    end
    tlm_new_keys.delete();
    tlm_stamp_close(t);

    tlm_take_events();
    tlm_known = t;
  endfunction

  always @(posedge clk) tlm_rst_ring[cycle % TLM_HIST] = rst_n;

  always @(negedge clk) begin
    if (sb.cycle >= 2 && longint'(sb.cycle) - 2 != tlm_last_step) begin
      tlm_last_step = longint'(sb.cycle) - 2;
      tlm_track(tlm_last_step);
    end
  end

  // COUNT AT A PAST CYCLE
  function automatic longint unsigned tlm_count_at(int c, int k, longint at);
    longint unsigned v;
    v = tlm_count[c][k];
    for (longint u = tlm_known; u > at; u--)
      if (tlm_en_ring[u % TLM_HIST] && tlm_slot_hit(tlm_cause_ring[u % TLM_HIST][c], k)) v--;
    return v;
  endfunction

  // SETUP
  task automatic tlm_commit();
    reg_commit();
    reg_write(REG_STATUS, 32'h1);
  endtask

  task automatic tlm_ctrl(input bit residency, input bit log);
    reg_write(REG_TELEM_CTRL, {30'd0, log, residency});
    tlm_res_shadow = residency;
    tlm_log_shadow = log;
  endtask

  task automatic tlm_sw_caps(input int first, input int count, input int ratio, input int duty);
    for (int c = first; c < first + count; c++)
      reg_write(reg_sw_cap(c), {18'd0, 6'(duty), 8'(ratio)});
  endtask

  // Fast ticks, a dwell of a few cycles and sensors sampled from the start,
  // so that no sensor goes stale unseen and commits land within a few cycles.
  // The cores are held at the boot ratio until a V-F table with every ratio
  // at the boot VID is in, so that no core waits below the voltage ceiling.
  task automatic tlm_begin(input int tick_cycles = 4);
    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, {16'd1, 16'(tick_cycles)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd4});
    for (int i = 0; i < 16; i++) reg_write(reg_vf_point(i), {16'd0, 8'd255, 8'h40});
    tlm_sw_caps(0, NUM_CORES, 8, 32);
    u_prochot.set_rise_cycles(0);
    u_sensors.send_all(300);
    u_sensors.set_periodic_all(TLM_SENSOR_PERIOD);
    tlm_commit();
    wait_cycles(200);
    tlm_sw_caps(0, NUM_CORES, 255, 32);
    tlm_commit();
    wait_cycles(100);
  endtask

  // RESIDENCY READS
  // The low word read gives the access window; the pair must hold a count
  // from that window and never fall below an earlier read.
  task automatic tlm_read_counter(input int c, input int k, input bit check = 1'b1,
                                  output longint unsigned value);
    bit [31:0] low_word;
    bit [31:0] high_word;
    bit err;
    longint first;
    longint last;
    longint unsigned lowest;
    longint unsigned highest;

    apb_drv.read(reg_residency(c, k), low_word, err);
    last = longint'(apb_drv.last_access_edge);
    first = last - apb_drv.last_wait_states - 1;
    tlm_note_wait(apb_drv.last_wait_states);
    tb_check(!err, $sformatf("residency core %0d slot %0d low word answered pslverr", c, k));
    apb_drv.read(reg_residency(c, k) + 4, high_word, err);
    tlm_note_wait(apb_drv.last_wait_states);
    tb_check(!err, $sformatf("residency core %0d slot %0d high word answered pslverr", c, k));
    tb_check(high_word[31:16] == 16'd0,
             $sformatf("residency core %0d slot %0d high word 0x%08h has bits above 47", c, k,
                       high_word));
    value = {high_word[15:0], low_word};
    if (!check) return;

    while (tlm_known < last) @(negedge clk);
    tb_check(tlm_valid && !sb.model.config_lost, "residency model not tracking the design");
    if (k >= TLM_COUNTED) begin
      tb_check(value == 0, $sformatf("core %0d slot %0d reads %0d, expected 0", c, k, value));
      return;
    end
    tb_check(tlm_known - first < TLM_HIST - 4, "residency history too short for the access");
    lowest = tlm_count_at(c, k, first - 1);
    highest = tlm_count_at(c, k, last);
    tb_check(value >= lowest && value <= highest,
             $sformatf("core %0d slot %0d read %0d in cycles %0d-%0d, expected %0d to %0d", c,
                       k, value, first, last, lowest, highest));
    tb_check(value >= tlm_last_read[c][k],
             $sformatf("core %0d slot %0d read %0d after an earlier read of %0d", c, k, value,
                       tlm_last_read[c][k]));
    if (value > tlm_last_read[c][k]) tlm_last_read[c][k] = value;
  endtask

  function automatic void tlm_note_wait(int wait_states);
    tlm_window_reads++;
    if (wait_states > tlm_max_wait) tlm_max_wait = wait_states;
  endfunction

  task automatic tlm_read_core(input int c);
    longint unsigned value;
    for (int k = 0; k < TLM_SLOTS; k++) tlm_read_counter(c, k, 1'b1, value);
  endtask

  task automatic tlm_read_some(input int reads);
    longint unsigned value;
    repeat (reads) tlm_read_counter($urandom_range(NUM_CORES - 1), $urandom_range(TLM_SLOTS - 1),
                                    1'b1, value);
  endtask

  // The access phase of a window read, pready cycle included.
  function automatic void tlm_report_wait();
    tb_check(tlm_window_reads > 0, "no window read was made");
    tb_measure("window read access cycles", tlm_max_wait + 1, 8);
  endfunction

  // EVENT LOG CHECK
  task automatic tlm_read_entry(input int e, output bit [31:0] words[4]);
    bit err;
    for (int w = 0; w < 4; w++) begin
      apb_drv.read(reg_event_log(e) + 16'(4 * w), words[w], err);
      tlm_note_wait(apb_drv.last_wait_states);
      tb_check(!err, $sformatf("event log entry %0d word %0d answered pslverr", e, w));
    end
  endtask

  function automatic string tlm_entry_name(int code, int index);
    return $sformatf("event 0x%02h index %0d", code, index);
  endfunction

  // Matches one logged entry against the model's writes, in order, allowing a
  // few cycles of difference between units. Same-code events of one cycle
  // must be in index order.
  function automatic void tlm_match(input int e, input bit [31:0] words[4]);
    int code;
    int index;
    longint unsigned stamp;
    int found;
    code = words[2][7:0];
    index = words[2][23:16];
    stamp = {words[1], words[0]};
    tb_check(words[2][31:24] == 0 && words[2][15:8] == 0 && words[3] == 0,
             $sformatf("log entry %0d has undefined bits set: 0x%08h 0x%08h", e, words[2],
                       words[3]));
    found = -1;
    for (int i = 0; i < tlm_exp.size() && i < TLM_MATCH_AHEAD; i++) begin
      if (tlm_exp[i].code == code && tlm_exp[i].index == index) begin
        found = i;
        break;
      end
    end
    tb_check(found >= 0, $sformatf("log entry %0d holds %s, which the model does not expect next (next %s)",
                                   e, tlm_entry_name(code, index),
                                   (tlm_exp.size() > 0) ?
                                   tlm_entry_name(tlm_exp[0].code, tlm_exp[0].index) : "none"));
    if (found < 0) return;
    for (int i = 0; i < found; i++)
      if (tlm_exp[i].code == code && tlm_exp[i].fired == tlm_exp[found].fired &&
          tlm_exp[i].index < index)
        tb_fail($sformatf("log entry %0d holds %s ahead of index %0d of the same cycle", e,
                          tlm_entry_name(code, index), tlm_exp[i].index));
    tb_check(stamp >= tlm_exp[found].stamp_low && stamp <= tlm_exp[found].stamp_high,
             $sformatf("log entry %0d (%s) stamped %0d, expected %0d to %0d", e,
                       tlm_entry_name(code, index), stamp, tlm_exp[found].stamp_low,
                       tlm_exp[found].stamp_high));
    tlm_exp.delete(found);
  endfunction

  // Reads LOG_STATUS, LOG_DROPPED and every entry written since the last
  // check. The log must be quiet, so call it some cycles after the stimulus.
  task automatic tlm_check_log(input string where, input bit exact_drops = 1'b1);
    bit [31:0] status;
    bit [31:0] dropped;
    bit [31:0] words[4];
    int delta;

    wait_cycles(TLM_STAMP_SLACK + 8);
    // Entries beyond the ring's depth overwrite ones not yet read, so the
    // stimulus between two checks must stay below it.
    tb_check(tlm_queued <= TLM_LOG_DEPTH,
             $sformatf("%s: %0d entries modelled since the last check, more than the ring holds",
                       where, tlm_queued));
    tlm_queued = 0;
    reg_read(REG_LOG_STATUS, status);
    tb_check((status & ~32'h13F) == 0, $sformatf("%s: LOG_STATUS 0x%08h has undefined bits", where,
                                                status));
    delta = (int'(status[5:0]) - tlm_dut_ptr + 64) % 64;
    tlm_dut_ptr = status[5:0];
    for (longint unsigned i = tlm_dut_total; i < tlm_dut_total + delta; i++) begin
      tlm_read_entry(int'(i % 64), words);
      tlm_match(int'(i % 64), words);
    end
    tlm_dut_total += delta;
    tb_check(status[8] == (tlm_dut_total >= 64),
             $sformatf("%s: LOG_STATUS wrap bit %0b after %0d entries", where, status[8],
                       tlm_dut_total));

    wait_cycles(2);
    foreach (tlm_exp[i])
      if (tlm_exp[i].written < tlm_known - 16)
        tb_fail($sformatf("%s: %s fired at cycle %0d is missing from the log", where,
                          tlm_entry_name(tlm_exp[i].code, tlm_exp[i].index), tlm_exp[i].fired));
    while (tlm_exp.size() > 0 && tlm_exp[0].written < tlm_known - 16) void'(tlm_exp.pop_front());

    reg_read(REG_LOG_DROPPED, dropped);
    if (exact_drops)
      tb_check(dropped == tlm_dropped, $sformatf("%s: LOG_DROPPED %0d, expected %0d", where,
                                                 dropped, tlm_dropped));
  endtask

  // Starts the log comparison afresh from what the design shows, after a
  // stretch in which only totals were compared.
  task automatic tlm_resync_log();
    bit [31:0] status;
    reg_read(REG_LOG_STATUS, status);
    tlm_dut_total += (int'(status[5:0]) - tlm_dut_ptr + 64) % 64;
    tlm_dut_ptr = status[5:0];
    tlm_exp.delete();
    tlm_queued = 0;
  endtask

  // Entries from the pointer to the end of the ring have never been written.
  task automatic tlm_check_unwritten(input string where);
    bit [31:0] words[4];
    if (tlm_dut_total >= 64) return;
    for (int e = int'(tlm_dut_total); e < 64; e++) begin
      tlm_read_entry(e, words);
      tb_check(words[0] == 0 && words[1] == 0 && words[2] == 0 && words[3] == 0,
               $sformatf("%s: unwritten log entry %0d reads %08h %08h %08h %08h", where, e,
                         words[0], words[1], words[2], words[3]));
    end
  endtask

  // TELEM_RESIDENCY
  // Directed phases in which the cause of each core is known: unthrottled,
  // software ratio and duty caps, PROCHOT alone and tied with software, VRHOT
  // on one plane, a warm zone, and counting stopped by RESIDENCY_EN.
  task automatic telem_residency();
    int half;
    longint unsigned frozen[TLM_SLOTS];
    longint unsigned value;
    half = NUM_CORES / 2;

    tlm_begin();
    reg_write(REG_CAP_PROCHOT, {18'd0, 6'd32, 8'd12});
    reg_write(REG_CAP_VRHOT, {18'd0, 6'd24, 8'd255});
    reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'd30});
    tlm_commit();

    // UNTHROTTLED
    wait_cycles(500);
    tlm_read_core(0);
    tlm_read_core(NUM_CORES - 1);
    tlm_read_some(20);

    // SOFTWARE CAPS
    tlm_sw_caps(0, half, 40, 32);
    tlm_sw_caps(half, half, 255, 20);
    tlm_commit();
    wait_cycles(400);
    tlm_read_core(1);
    tlm_read_core(NUM_CORES - 2);
    tlm_read_some(20);

    // PROCHOT, ALONE ON THE DUTY-CAPPED HALF AND BELOW THE SOFTWARE RATIO
    @(posedge clk);
    u_prochot.other_drive(1'b1);
    wait_cycles(600);
    tlm_read_core(0);
    tlm_read_core(half);
    tlm_read_some(20);

    // TIE WITH THE SOFTWARE CAP
    tlm_sw_caps(0, 2, 12, 32);
    tlm_commit();
    wait_cycles(300);
    tlm_read_core(0);
    tlm_read_core(1);
    @(posedge clk);
    u_prochot.other_drive(1'b0);
    wait_cycles(300);

    // VRHOT ON PLANE 0, DUTY CAP ONLY
    @(posedge clk);
    u_vr.set_vrhot(0, 1'b1);
    wait_cycles(400);
    tlm_read_core(0);
    tlm_read_core(half);
    tlm_read_some(10);
    @(posedge clk);
    u_vr.set_vrhot(0, 1'b0);
    wait_cycles(100);

    // WARM ZONE
    u_sensors.send_zone(NUM_PLANES - 1, 390);
    wait_cycles(400);
    tlm_read_core(NUM_CORES - 1);
    tlm_read_core(0);
    u_sensors.send_zone(NUM_PLANES - 1, 300);
    wait_cycles(200);

    // RESIDENCY_EN CLEAR FREEZES EVERY COUNT
    tlm_ctrl(1'b0, 1'b1);
    tlm_commit();
    wait_cycles(20);
    for (int k = 0; k < TLM_SLOTS; k++) tlm_read_counter(3, k, 1'b1, frozen[k]);
    wait_cycles(500);
    for (int k = 0; k < TLM_SLOTS; k++) begin
      tlm_read_counter(3, k, 1'b1, value);
      tb_check(value == frozen[k], $sformatf("core 3 slot %0d moved from %0d to %0d while RESIDENCY_EN is clear",
                                             k, frozen[k], value));
    end
    tlm_ctrl(1'b1, 1'b1);
    tlm_commit();
    wait_cycles(300);
    for (int c = 0; c < NUM_CORES; c += (NUM_CORES / 8)) tlm_read_core(c);
    tlm_read_some(40);

    // COUNTS AFTER A RESET
    do_reset(6);
    wait_cycles(3);
    tlm_read_core(0);
    tlm_read_some(10);
    tlm_report_wait();
    sb_finish("telem_residency");
  endtask

  // TELEM_READ_RACE
  // Causes flip every few cycles while one counter is read back to back, then
  // every counter is read in turn against the fold sweep.
  task automatic telem_read_race();
    longint unsigned value;
    bit stop;
    tlm_begin();
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd1});
    reg_write(REG_PROCHOT_FILTER, {16'd1, 16'd1});
    reg_write(REG_CAP_PROCHOT, {18'd0, 6'd20, 8'd16});
    tlm_sw_caps(0, NUM_CORES, 30, 32);
    tlm_commit();
    wait_cycles(200);
    apb_drv.idle_min = 0;
    apb_drv.idle_max = 0;
    stop = 1'b0;

    fork
      begin
        while (!stop) begin
          @(posedge clk);
          u_prochot.other_drive($urandom_range(1));
          if ($urandom_range(15) == 0) @(posedge clk) u_vr.set_vrhot($urandom_range(NUM_PLANES - 1), $urandom_range(1));
        end
        u_prochot.other_drive(1'b0);
      end
      begin
        for (int k = 0; k < TLM_SLOTS; k++) repeat (40) tlm_read_counter(0, k, 1'b1, value);
        repeat (200) tlm_read_counter(0, 1, 1'b1, value);
        repeat (200) tlm_read_counter(0, 5, 1'b1, value);
        repeat (4) for (int c = 0; c < NUM_CORES; c++) tlm_read_counter(c, 1 + 4 * (c % 2), 1'b1, value);
        for (int c = 0; c < NUM_CORES; c++) tlm_read_core(c);
        stop = 1'b1;
      end
    join
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, 1'b0);
    tlm_report_wait();
    sb_finish("telem_read_race");
  endtask

  // TELEM_LOG
  task automatic tlm_prochot_pulse(input int high_cycles);
    @(posedge clk);
    u_prochot.other_drive(1'b1);
    wait_cycles(high_cycles);
    @(posedge clk);
    u_prochot.other_drive(1'b0);
  endtask

  task automatic telem_log();
    bit [31:0] status;
    bit [31:0] dropped;
    longint unsigned fired_before;
    longint unsigned total_before;
    int unsigned dut_dropped_before;

    tlm_begin();
    reg_write(REG_SENSOR_STALE, 32'd40);
    reg_write(REG_THERM_CTRL, 32'h0);
    tlm_commit();
    reg_write(REG_STATUS, 32'hFFFF);
    tlm_check_log("after reset");
    tlm_check_unwritten("after reset");

    // PROCHOT AND VRHOT
    tlm_prochot_pulse(40);
    wait_cycles(40);
    tlm_check_log("PROCHOT pulse");
    for (int z = 0; z < NUM_PLANES; z++) begin
      @(posedge clk);
      u_vr.set_vrhot(z, 1'b1);
      wait_cycles(30);
      @(posedge clk);
      u_vr.set_vrhot(z, 1'b0);
      wait_cycles(30);
    end
    tlm_check_log("VRHOT per plane");

    // OWN DRIVE
    reg_write(REG_PIN_CTRL, {16'd0, TLM_PLANES, 8'h7});
    reg_write(REG_PROCHOT_SETTLE, 32'd20);
    tlm_commit();
    wait_cycles(60);
    reg_write(REG_PIN_CTRL, {16'd0, TLM_PLANES, 8'h3});
    tlm_commit();
    wait_cycles(100);
    tlm_check_log("own drive");

    // ZONES, CHIP HOT, SENSOR RANGE
    u_sensors.send_zone(0, 390);
    wait_cycles(60);
    u_sensors.send_zone(0, 300);
    wait_cycles(60);
    tlm_check_log("zone 0 warm and cool");
    u_sensors.send_all(410);
    wait_cycles(80);
    u_sensors.send_all(300);
    wait_cycles(80);
    tlm_check_log("every zone and the chip hot");
    reg_write(REG_SENSOR_RANGE, {6'd0, 10'd900, 6'd0, 10'd100});
    tlm_commit();
    u_sensors.send(1, 50);
    wait_cycles(60);
    tlm_check_log("sensor low");
    // One zone at a time, because every sensor of the large build going high
    // at once gives more entries than the ring holds.
    for (int z = 0; z < NUM_PLANES; z++) begin
      u_sensors.send_zone(z, 950);
      wait_cycles(60);
      tlm_check_log($sformatf("sensor high in zone %0d", z));
    end
    u_sensors.send_all(300);
    wait_cycles(60);
    tlm_check_log("sensor low and high");

    // STALE
    u_sensors.set_periodic(NUM_SENSORS - 1, 0);
    wait_cycles(4 * 40 + 100);
    u_sensors.set_periodic(NUM_SENSORS - 1, TLM_SENSOR_PERIOD);
    u_sensors.send(NUM_SENSORS - 1, 300);
    wait_cycles(60);
    tlm_check_log("stale sensor");

    // WRAP
    for (int round = 0; round < 10 && tlm_dut_total < 70; round++) begin
      repeat (8) begin
        tlm_prochot_pulse(8);
        wait_cycles(12);
      end
      tlm_check_log("wrap");
    end
    tb_check(tlm_dut_total >= 70, $sformatf("only %0d entries logged, the ring did not wrap",
                                            tlm_dut_total));

    // DROPS
    // Every filter width 1 and lines that flip every cycle give more events
    // than one write per cycle can take, so only totals are compared.
    reg_write(REG_PROCHOT_FILTER, {16'd1, 16'd1});
    reg_write(REG_VRHOT_FILTER, {16'd1, 16'd1});
    tlm_commit();
    tlm_check_log("filters at width 1");
    reg_write(REG_STATUS, 32'hFFFF);
    reg_read(REG_STATUS, status);
    tb_check(!status[STS_EVENT_DROP], "STATUS.EVENT_DROP set before any drop");
    reg_read(REG_LOG_DROPPED, dropped);
    dut_dropped_before = dropped;
    fired_before = tlm_fired;
    total_before = tlm_dut_total;
    repeat (30) begin
      @(posedge clk);
      u_prochot.other_drive(!u_prochot.other_driving());
      for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, u_prochot.other_driving());
    end
    u_prochot.other_drive(1'b0);
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, 1'b0);
    wait_cycles(100);
    tlm_resync_log();
    reg_read(REG_LOG_DROPPED, dropped);
    reg_read(REG_STATUS, status);
    tb_check(dropped > dut_dropped_before, "no event was dropped in the burst");
    tb_check(status[STS_EVENT_DROP], "STATUS.EVENT_DROP clear after a drop");
    tb_check(tlm_dut_total - total_before + (dropped - dut_dropped_before) ==
             tlm_fired - fired_before,
             $sformatf("burst: %0d logged and %0d dropped, but %0d events fired",
                       tlm_dut_total - total_before, dropped - dut_dropped_before,
                       tlm_fired - fired_before));
    tlm_dropped = dropped;
    tlm_prochot_pulse(10);
    wait_cycles(30);
    tlm_check_log("after the burst");

    // LOG_EN CLEAR
    tlm_ctrl(1'b1, 1'b0);
    tlm_commit();
    tlm_prochot_pulse(10);
    wait_cycles(30);
    u_sensors.send_zone(0, 390);
    wait_cycles(60);
    u_sensors.send_zone(0, 300);
    wait_cycles(60);
    tlm_check_log("LOG_EN clear");
    tlm_ctrl(1'b1, 1'b1);
    tlm_commit();
    tlm_prochot_pulse(10);
    wait_cycles(30);
    tlm_check_log("LOG_EN set again");

    // THERMTRIP LAST
    reg_write(REG_THERM_CTRL, 32'h1);
    tlm_commit();
    u_sensors.send_all(470);
    wait_cycles(100);
    tlm_check_log("THERMTRIP");
    tlm_report_wait();
    tlm_log_coverage();
    sb_finish("telem_log");
  endtask

  // TELEM_DROP_SATURATE
  // Lines flipping every cycle drop about one event per plane and cycle, so
  // the count passes 65,535 and must stay there.
  task automatic telem_drop_saturate();
    bit [31:0] dropped;
    bit [31:0] status;
    int cycles;

    tlm_begin();
    reg_write(REG_PROCHOT_FILTER, {16'd1, 16'd1});
    reg_write(REG_VRHOT_FILTER, {16'd1, 16'd1});
    tlm_commit();
    cycles = 3 * 65536 / (2 * NUM_PLANES);
    for (int round = 0; round < 2; round++) begin
      if (round == 1) cycles = 2000;
      repeat (cycles) begin
        @(posedge clk);
        u_prochot.other_drive(!u_prochot.other_driving());
        for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, u_prochot.other_driving());
      end
      u_prochot.other_drive(1'b0);
      for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, 1'b0);
      wait_cycles(100);
      tb_check(tlm_fired > 65535 + tlm_written, $sformatf("only %0d events fired", tlm_fired));
      reg_read(REG_LOG_DROPPED, dropped);
      tb_check(dropped == 32'd65535, $sformatf("LOG_DROPPED reads %0d after %0d modelled drops",
                                               dropped, tlm_dropped));
      reg_read(REG_STATUS, status);
      tb_check(status[STS_EVENT_DROP], "STATUS.EVENT_DROP clear after drops");
    end
    sb_finish("telem_drop_saturate");
  endtask

  // TELEM_CARRY
  localparam int TLM_LOAD_CORE = NUM_CORES - 1;
  localparam int TLM_LOAD_SLOT = TLM_SLOTS - 1;
  localparam int TLM_LOAD_PRE = 19;  // below the small build's 5-bit pre-counter limit
  localparam int TLM_CARRY_TICK = 100;

  // The count is loaded while RESIDENCY_EN is clear and a sweep has emptied
  // every pre-counter, so the count does not move. The RAM word is written on
  // four falling edges in a row because a fold already in flight writes the
  // old word back. The pre-counter, being 0, can be loaded once at any edge.
  // The fold checker's own count takes the same values at the same edges.
  task automatic tlm_load_count(input longint unsigned value);
    longint unsigned stored;
    stored = value - TLM_LOAD_PRE;
`ifdef KPU_NETLIST
    tb_fail("a residency count cannot be loaded in a netlist");
`else
    repeat (4) begin
      @(negedge clk);
`ifdef KPU_SMALL
      dut.u_telem.u_residency.g_bank[TLM_LOAD_SLOT].u_ram.g_flops.mem_reg[TLM_LOAD_CORE] =
          stored[47:0];
`else
      dut.u_telem.u_residency.g_bank[TLM_LOAD_SLOT].u_ram.g_macro.g_row[0].g_col[0].g_128.u_macro.mem_reg[TLM_LOAD_CORE] =
          {16'd0, stored[47:0]};
`endif
      dut.u_telem.u_telem_checker.shadow[TLM_LOAD_CORE][TLM_LOAD_SLOT] = stored[47:0];
    end
    dut.u_telem.u_residency.g_core[TLM_LOAD_CORE].g_slot[TLM_LOAD_SLOT].count_reg = TLM_LOAD_PRE;
    dut.u_telem.u_telem_checker.shadow[TLM_LOAD_CORE][TLM_LOAD_SLOT] = value[47:0];
`endif
    tlm_count[TLM_LOAD_CORE][TLM_LOAD_SLOT] = value;
  endtask

  // The microsecond counter is loaded mid-way between two ticks, so the
  // tracker, which runs two cycles behind, takes the same step at once.
  task automatic tlm_load_usec(input longint unsigned value);
    longint unsigned step;
    do @(negedge clk);
    while (sb.model.tick_count < TLM_CARRY_TICK / 4 || sb.model.tick_count > TLM_CARRY_TICK / 2);
    usec_load(value);
    step = value - tlm_usec;
    tlm_usec += step;
    for (int i = 0; i < TLM_HIST; i++) tlm_usec_ring[i] += step;
  endtask

  task automatic telem_carry();
    longint unsigned start;
    longint unsigned value;
    longint unsigned first_entry;
    bit [31:0] words[4];
    int below;
    int above;

    tlm_begin(TLM_CARRY_TICK);

    // RESIDENCY ACROSS THE LOW WORD
    tlm_ctrl(1'b0, 1'b1);
    tlm_commit();
    wait_cycles(400);
    start = 64'h1_0000_0000 - 64'd700;
    tlm_load_count(start);
    wait_cycles(400);
    tlm_read_counter(TLM_LOAD_CORE, TLM_LOAD_SLOT, 1'b1, value);
    tb_check(value == start, $sformatf("core %0d slot %0d reads %0d after a load of %0d",
                                       TLM_LOAD_CORE, TLM_LOAD_SLOT, value, start));
    tlm_ctrl(1'b1, 1'b1);
    tlm_commit();
    apb_drv.idle_min = 0;
    apb_drv.idle_max = 2;
    below = 0;
    above = 0;
    for (int i = 0; i < 600 && above < 40; i++) begin
      tlm_read_counter(TLM_LOAD_CORE, TLM_LOAD_SLOT, 1'b1, value);
      if (value[47:32] == 0) below++;
      else above++;
    end
    tb_info($sformatf("residency core %0d slot %0d: %0d reads below 2^32 and %0d above",
                      TLM_LOAD_CORE, TLM_LOAD_SLOT, below, above));
    tb_check(below >= 10 && above >= 40,
             $sformatf("%0d residency reads below 2^32 and %0d above", below, above));
    tb_check(tlm_count[TLM_LOAD_CORE][TLM_LOAD_SLOT] >> 32 == 1,
             $sformatf("modelled count %0d is not just above 2^32",
                       tlm_count[TLM_LOAD_CORE][TLM_LOAD_SLOT]));
    apb_drv.idle_min = 0;
    apb_drv.idle_max = 0;
    tlm_read_core(TLM_LOAD_CORE);
    tlm_read_core(0);

    // EVENT STAMPS ACROSS THE MICROSECOND CARRY
    // PROCHOT pulses every 60 cycles from three ticks before the carry.
    tlm_check_log("before the carry");
    start = 64'h0000_0007_FFFF_FFFD;
    tlm_load_usec(start);
    first_entry = tlm_dut_total;
    wait_cycles(20);
    repeat (12) begin
      tlm_prochot_pulse(8);
      wait_cycles(50);
    end
    tlm_check_log("across the microsecond carry");
    below = 0;
    above = 0;
    for (longint unsigned i = first_entry; i < tlm_dut_total; i++) begin
      tlm_read_entry(int'(i % TLM_LOG_DEPTH), words);
      if (words[1] == start[63:32]) below++;
      else if (words[1] == start[63:32] + 1) above++;
      else tb_fail($sformatf("log entry %0d stamped 0x%08h_%08h", i % TLM_LOG_DEPTH, words[1],
                             words[0]));
    end
    tb_info($sformatf("log: %0d entries stamped with high word %0d and %0d with %0d", below,
                      start[63:32], above, start[63:32] + 1));
    tb_check(below > 0 && above > 0,
             $sformatf("%0d entries stamped before the carry and %0d after it", below, above));
    tlm_report_wait();
    sb_finish("telem_carry");
  endtask

  function automatic void tlm_log_coverage();
    int codes[int];
    string seen;
    foreach (tlm_fired_codes[i]) codes[int'(tlm_fired_codes[i])] = 1;
    seen = "";
    foreach (codes[c]) seen = {seen, $sformatf(" 0x%02h", c)};
    tb_info($sformatf("event codes fired:%s", seen));
  endfunction

  // TELEM_WINDOWS
  task automatic telem_windows();
    bit [31:0] data;
    bit [31:0] words[4];
    bit [31:0] again[4];
    bit err;
    longint unsigned value;
    longint unsigned after;

    tlm_begin();
    tlm_check_log("after reset");
    tlm_check_unwritten("after reset");

    // SLOTS 9 TO 15 AND THE HIGH WORDS
    for (int i = 0; i < 40; i++) begin
      int c;
      int k;
      c = $urandom_range(NUM_CORES - 1);
      k = $urandom_range(15, TLM_SLOTS);
      tlm_read_counter(c, k, 1'b1, value);
    end

    // THE HIGH WORD LATCH SERVES ANY HIGH WORD
    apb_drv.read(reg_residency(0, 8), data, err);
    tb_check(!err, "residency read answered pslverr");
    apb_drv.read(reg_residency(NUM_CORES - 1, 15) + 4, data, err);
    tb_check(!err && data == 0, $sformatf("high word after a low read of slot 8 reads 0x%08h", data));

    // WRITES ARE REFUSED
    for (int i = 0; i < 20; i++) begin
      bit [15:0] addr;
      int c;
      int k;
      c = $urandom_range(NUM_CORES - 1);
      k = $urandom_range(TLM_SLOTS - 1);
      addr = reg_residency(c, k) + 16'(4 * $urandom_range(1));
      apb_drv.write(addr, $urandom(), 4'hF, err);
      tb_check(err, $sformatf("write to residency 0x%04h was not refused", addr));
      tlm_read_counter(c, k, 1'b1, value);
    end
    tlm_prochot_pulse(20);
    wait_cycles(30);
    tlm_check_log("one pulse");
    for (int e = 0; e < 3; e++) begin
      int entry;
      entry = (int'(tlm_dut_total) - 1 - e + 64) % 64;
      tlm_read_entry(entry, words);
      for (int w = 0; w < 4; w++) begin
        apb_drv.write(reg_event_log(entry) + 16'(4 * w), $urandom(), 4'hF, err);
        tb_check(err, $sformatf("write to log entry %0d word %0d was not refused", entry, w));
      end
      tlm_read_entry(entry, again);
      for (int w = 0; w < 4; w++)
        tb_check(again[w] == words[w], $sformatf("log entry %0d word %0d changed from 0x%08h to 0x%08h by a write",
                                                 entry, w, words[w], again[w]));
    end
    tlm_check_unwritten("after refused writes");

    // CORES BEYOND THE BUILD
    if (NUM_CORES < 128) begin
      apb_drv.read(reg_residency(NUM_CORES, 0), data, err);
      tb_check(err, "read of a residency counter beyond the build was not refused");
    end

    // WAIT STATES UNDER IDLE GAPS
    apb_drv.idle_min = 0;
    apb_drv.idle_max = 3;
    tlm_read_some(200);
    for (int e = 0; e < 64; e++) begin
      tlm_read_entry(e, words);
      if (e >= int'(tlm_dut_total))
        tb_check(words[2] == 0, $sformatf("unwritten entry %0d reads code word 0x%08h", e, words[2]));
    end
    tlm_read_counter(0, 8, 1'b1, value);
    wait_cycles(50);
    tlm_read_counter(0, 8, 1'b1, after);
    tb_check(after > value, "the unthrottled count of core 0 does not advance");
    tlm_report_wait();
    sb_finish("telem_windows");
  endtask

  // TELEM_RANDOM
  // Random caps, PROCHOT and VRHOT pulses, sensor codes around both
  // thresholds, commits and telemetry enables, with residency and log reads
  // in between and the scoreboard on.
  task automatic telem_random();
    int ops;
    longint unsigned value;
    ops = 120;
    void'($value$plusargs("TELEM_OPS=%d", ops));

    tlm_begin();
    reg_write(REG_PROCHOT_FILTER, {16'd2, 16'd3});
    reg_write(REG_CAP_PROCHOT, {18'd0, 6'd16, 8'd20});
    reg_write(REG_CAP_VRHOT, {18'd0, 6'd24, 8'd30});
    reg_write(REG_CAP_THERMAL, {18'd0, 6'd32, 8'd20});
    tlm_commit();
    tlm_check_log("start");

    for (int op = 0; op < ops; op++) begin
      case ($urandom_range(9))
        0: begin
          int first;
          int count;
          first = $urandom_range(NUM_CORES - 1);
          count = $urandom_range(NUM_CORES - first, 1);
          if (count > 16) count = 16;
          tlm_sw_caps(first, count, $urandom_range(1) ? 20 : $urandom_range(255, 10),
                      $urandom_range(1) ? 32 : $urandom_range(32, 8));
          tlm_commit();
        end
        1: tlm_prochot_pulse($urandom_range(80, 4));
        2: begin
          int z;
          z = $urandom_range(NUM_PLANES - 1);
          @(posedge clk);
          u_vr.set_vrhot(z, 1'b1);
          wait_cycles($urandom_range(100, 10));
          @(posedge clk);
          u_vr.set_vrhot(z, 1'b0);
        end
        3: u_sensors.send_zone($urandom_range(NUM_PLANES - 1), $urandom_range(420, 360));
        4: u_sensors.send_all(300);
        5: begin
          reg_write(REG_RESOLVE_CTRL, {8'd0, 8'($urandom_range(3)), 16'($urandom_range(40, 1))});
          tlm_commit();
        end
        6: begin
          tlm_ctrl($urandom_range(3) != 0, $urandom_range(3) != 0);
          tlm_commit();
        end
        7: tlm_read_some($urandom_range(12, 1));
        8: tlm_read_core($urandom_range(NUM_CORES - 1));
        default: wait_cycles($urandom_range(200));
      endcase
      if (op % 10 == 9) begin
        wait_cycles(60);
        tlm_check_log($sformatf("random step %0d", op));
      end
    end

    u_prochot.other_drive(1'b0);
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_vrhot(z, 1'b0);
    u_sensors.send_all(300);
    tlm_ctrl(1'b1, 1'b1);
    tlm_commit();
    wait_cycles(100);
    tlm_check_log("end");
    for (int c = 0; c < NUM_CORES; c += (NUM_CORES / 4)) tlm_read_core(c);
    tlm_report_wait();
    sb_finish("telem_random");
  endtask

  task automatic dispatch_telem(input string name, output bit found);
    found = 1'b1;
    case (name)
      "telem_residency": telem_residency();
      "telem_read_race": telem_read_race();
      "telem_log": telem_log();
      "telem_windows": telem_windows();
      "telem_random": telem_random();
      "telem_drop_saturate": telem_drop_saturate();
      "telem_carry": telem_carry();
      default: found = 1'b0;
    endcase
  endtask
