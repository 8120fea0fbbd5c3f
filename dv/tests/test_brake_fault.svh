  // BRAKE RELEASE WITH LOWERED PLANES AND REGULATOR FAULTS

  localparam int FLT_CPP = NUM_CORES / NUM_PLANES;
  localparam int FLT_TICK = 16;
  localparam int FLT_TOP = 16 + 15 * 15;  // ratio of point 15
  localparam int FLT_FLOOR = 16;          // ratio of point 0
  localparam int FLT_STEP = 2;
  localparam int FLT_HYST = 1;
  localparam int FLT_SPAN = 15;           // ratio span of one V-F point
  localparam int FLT_SLEW = 12;           // regulator cycles per VID step
  localparam int FLT_TIMEOUT = 200;       // DVFS_TIMEOUT in ticks
  localparam int FLT_BRAKE_TICKS = 400;
  localparam int FLT_RAMP_LIMIT = 400_000;

  // RISE MONITOR
  // Largest one-cycle rise per plane of the ratio at the port, of the ratio
  // the clock generator runs at once settled, and of the model's ratio.
  bit flt_watching = 1'b0;
  int flt_prev_port[NUM_CORES];
  int flt_prev_clock[NUM_CORES];
  int flt_prev_model[NUM_CORES];
  int flt_rise_port[NUM_PLANES];
  int flt_rise_clock[NUM_PLANES];
  int flt_rise_model[NUM_PLANES];
  longint unsigned flt_rise_at[NUM_PLANES];
  int flt_req_rises[NUM_PLANES];
  logic [NUM_PLANES-1:0] flt_req_prev = '0;

  // The monitor is forked from the test, so the tests of the other groups
  // keep the process seeds they had.
  bit flt_monitor_on = 1'b0;

  task automatic flt_monitor();
    forever begin
      @(negedge clk);
      if (!flt_watching) continue;
      for (int c = 0; c < NUM_CORES; c++) begin
        int z, port, clock, model;
        z = c / FLT_CPP;
        port = int'(m_clk_ratio[c*8+:8]);
        clock = u_clkgen.ratio_of(c);
        model = sb.model.ratio_out[c];
        if (port - flt_prev_port[c] > flt_rise_port[z]) begin
          flt_rise_port[z] = port - flt_prev_port[c];
          flt_rise_at[z] = cycle;
        end
        if (clock - flt_prev_clock[c] > flt_rise_clock[z]) flt_rise_clock[z] = clock - flt_prev_clock[c];
        if (model - flt_prev_model[c] > flt_rise_model[z]) flt_rise_model[z] = model - flt_prev_model[c];
        flt_prev_port[c] = port;
        flt_prev_clock[c] = clock;
        flt_prev_model[c] = model;
      end
      for (int z = 0; z < NUM_PLANES; z++)
        if (m_vr_req[z] === 1'b1 && flt_req_prev[z] !== 1'b1) flt_req_rises[z]++;
      flt_req_prev = m_vr_req;
    end
  endtask

  task automatic flt_watch();
    if (!flt_monitor_on) begin
      flt_monitor_on = 1'b1;
      fork
        flt_monitor();
      join_none
    end
    @(negedge clk);
    for (int c = 0; c < NUM_CORES; c++) begin
      flt_prev_port[c] = int'(m_clk_ratio[c*8+:8]);
      flt_prev_clock[c] = u_clkgen.ratio_of(c);
      flt_prev_model[c] = sb.model.ratio_out[c];
    end
    for (int z = 0; z < NUM_PLANES; z++) begin
      flt_rise_port[z] = 0;
      flt_rise_clock[z] = 0;
      flt_rise_model[z] = 0;
      flt_rise_at[z] = 0;
      flt_req_rises[z] = 0;
    end
    flt_req_prev = m_vr_req;
    flt_watching = 1'b1;
  endtask

  // The model runs two cycles behind the ports, so it is followed a little
  // longer before the window closes.
  task automatic flt_unwatch();
    wait_cycles(4);
    flt_watching = 1'b0;
  endtask

  // Largest rise over the planes whose bit is set in the mask, of the port
  // (0), the clock generator (1) or the model (2).
  function automatic int flt_largest(input int kind, input bit [NUM_PLANES-1:0] planes);
    int largest;
    largest = 0;
    for (int z = 0; z < NUM_PLANES; z++) begin
      if (!planes[z]) continue;
      case (kind)
        0: largest = brk_max(largest, flt_rise_port[z]);
        1: largest = brk_max(largest, flt_rise_clock[z]);
        default: largest = brk_max(largest, flt_rise_model[z]);
      endcase
    end
    return largest;
  endfunction

  // SETUP
  task automatic flt_begin();
    brk_begin(FLT_TICK, 425);
    u_vr.set_slew(FLT_SLEW);
    reg_write(REG_BRAKE_RAMP, brk_ramp(1, FLT_STEP, 4));
    reg_write(REG_DVFS_HOLD, 32'd1);
    reg_write(REG_DVFS_TIMEOUT, 32'(FLT_TIMEOUT));
    brk_commit();
  endtask

  // Holds the brake for FLT_BRAKE_TICKS, long enough for the hold, the
  // clamp, a full lowering at the slew and a timeout of the request.
  task automatic flt_brake(input string why);
    u_pwrbrk.hold_low();
    brk_wait_ratio(8, 40, why);
    wait_cycles(FLT_BRAKE_TICKS * FLT_TICK);
  endtask

  // Every plane at point 0 and idle, in the design and in the model.
  task automatic flt_check_lowered(input string why);
    bit [31:0] word;
    for (int z = 0; z < NUM_PLANES; z++) begin
      reg_read(reg_plane_state(z), word);
      tb_check(word[7:0] == 8'h40 && word[23:16] == 8'(FLT_FLOOR) && word[27:24] == 4'(DV_IDLE),
               $sformatf("%s: plane %0d PLANE_STATE 0x%08h, lowered to point 0 expected", why, z, word));
      dv_check_plane(z, why);
    end
  endtask

  task automatic flt_check_faulted(input int z, input string why);
    bit [31:0] word;
    reg_read(reg_plane_state(z), word);
    tb_check(word[27:24] == 4'(DV_FAULT) && word[28],
             $sformatf("%s: plane %0d PLANE_STATE 0x%08h, fault state expected", why, z, word));
    dv_check_plane(z, why);
  endtask

  task automatic flt_wait_ramp_end(input string why);
    int waited;
    waited = 0;
    while (sb.model.brake_busy && waited <= FLT_RAMP_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    tb_check(!sb.model.brake_busy, $sformatf("%s: ramp still running after %0d cycles, %s", why,
                                             FLT_RAMP_LIMIT, brk_state_text()));
    wait_cycles(64);
  endtask

  function automatic bit flt_plane_at(input int z, input int ratio);
    for (int c = z * FLT_CPP; c < (z + 1) * FLT_CPP; c++)
      if (m_clk_ratio[c*8+:8] !== 8'(ratio)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit flt_all_out_of_fault();
    for (int z = 0; z < NUM_PLANES; z++) if (sb.model.pl_state[z] == DV_FAULT) return 1'b0;
    return 1'b1;
  endfunction

  task automatic flt_clear_timeout();
    bit [31:0] data;
    reg_read(REG_STATUS, data);
    tb_check(data[STS_VR_TIMEOUT], "no STATUS.VR_TIMEOUT set to clear");
    reg_write(REG_STATUS, 32'h1 << STS_VR_TIMEOUT);
    reg_read(REG_STATUS, data);
    tb_check(!data[STS_VR_TIMEOUT], "STATUS.VR_TIMEOUT still set after its clear");
  endtask

  // BRAKE_RELEASE_LOWERED
  task automatic brake_release_lowered();
    int largest, clock_largest, model_largest;
    flt_begin();

    flt_brake("long brake");
    flt_check_lowered("end of the brake");

    flt_watch();
    u_pwrbrk.hold_high();
    brk_wait_idle(FLT_TOP, FLT_RAMP_LIMIT, "ramp from point 0");
    flt_unwatch();

    largest = flt_largest(0, '1);
    clock_largest = flt_largest(1, '1);
    model_largest = flt_largest(2, '1);
    tb_info($sformatf("largest rise: port %0d, clock generator %0d, model %0d, %0d ramp steps",
                      largest, clock_largest, model_largest, sb.model.ramp_steps));
    tb_measure("brake release from point 0, largest ratio rise", largest, FLT_STEP + FLT_HYST - 1,
               "ratio units");
    tb_measure("brake release from point 0, largest applied clock rise", clock_largest,
               FLT_STEP + FLT_HYST - 1, "ratio units");
    tb_check(largest == model_largest,
             $sformatf("largest rise %0d, model %0d", largest, model_largest));
    tb_check(largest < brk_max(FLT_STEP, FLT_SPAN), "largest rise not below one point's span");
    sb_finish("brake_release_lowered");
  endtask

  // BRAKE_RAMP_FAULT
  task automatic flt_raise_timeout_case();
    int rise_after;
    flt_brake("brake before the raise timeout");
    flt_check_lowered("brake before the raise timeout");

    // PLANE 0 NEVER ACKNOWLEDGES THE RAISE
    u_vr.set_ack_stuck(0, 2);
    flt_watch();
    u_pwrbrk.hold_high();
    flt_wait_ramp_end("ramp with plane 0 faulted");
    flt_unwatch();
    flt_check_faulted(0, "end of the ramp, plane 0");
    tb_check(flt_plane_at(0, FLT_FLOOR), "plane 0's cores not at the fault's ceiling at the ramp's end");
    for (int z = 1; z < NUM_PLANES; z++)
      tb_check(flt_plane_at(z, FLT_TOP), $sformatf("plane %0d's cores not at the top after the ramp", z));
    tb_measure("brake ramp with plane 0 faulted, largest ratio rise", flt_largest(0, '1),
               FLT_STEP + FLT_HYST - 1, "ratio units");

    // CLEAR AFTER THE RAMP
    u_vr.set_ack_stuck(0, 0);
    wait_cycles(20);
    flt_watch();
    flt_clear_timeout();
    brk_wait_idle(FLT_TOP, 20_000, "plane 0 after the clear");
    flt_unwatch();
    rise_after = flt_largest(0, NUM_PLANES'(1));
    tb_check(rise_after == flt_largest(2, NUM_PLANES'(1)),
             $sformatf("plane 0's rise after the clear %0d, model %0d", rise_after,
                       flt_largest(2, NUM_PLANES'(1))));
    tb_check(flt_req_rises[0] == 1,
             $sformatf("plane 0 took %0d handshakes after the clear, one expected", flt_req_rises[0]));
    tb_measure("brake ramp fault, plane 0's rise at the clear", rise_after, FLT_TOP - FLT_FLOOR,
               "ratio units");
  endtask

  task automatic flt_stuck_high_case();
    longint unsigned req_fall, model_fault, seen_fault;
    bit [31:0] word;
    int steps_at_fault;
    flt_brake("brake before the stuck acknowledge");
    flt_check_lowered("brake before the stuck acknowledge");

    // PLANE 1 HOLDS ITS ACKNOWLEDGE AFTER A RAISE
    flt_watch();
    u_pwrbrk.hold_high();
    @(posedge m_vr_req[1]);
    @(negedge m_vr_req[1]);
    u_vr.set_ack_stuck(1, 1);
    req_fall = cycle;
    tb_info($sformatf("plane 1's raise completed at cycle %0d, %s", req_fall, brk_state_text()));
    do begin
      reg_read(reg_plane_state(1), word);
    end while (word[27:24] != 4'(DV_FAULT) && cycle < req_fall + 2 * FLT_TIMEOUT * FLT_TICK);
    seen_fault = cycle;
    while (sb.model.pl_state[1] != DV_FAULT && cycle < seen_fault + 20) @(negedge clk);
    model_fault = sb.model.now;
    steps_at_fault = sb.model.ramp_steps;
    tb_info($sformatf("plane 1 faulted in cycle %0d (model) and read so at %0d, %0d cycles after its request fell",
                      model_fault, seen_fault, model_fault - req_fall));
    tb_check(word[27:24] == 4'(DV_FAULT), "plane 1 did not fault with its acknowledge held high");
    tb_check(seen_fault + 8 >= model_fault && seen_fault <= model_fault + 8,
             $sformatf("plane 1's fault read at cycle %0d, model at %0d", seen_fault, model_fault));
    tb_measure("brake ramp, plane 1 acknowledge held high to its fault",
               (model_fault - req_fall + FLT_TICK - 1) / FLT_TICK, FLT_TIMEOUT, "ticks");
    tb_check(model_fault - req_fall > (FLT_TIMEOUT - 1) * FLT_TICK,
             $sformatf("plane 1 faulted %0d cycles after its request fell", model_fault - req_fall));

    // THE RAMP GOES ON
    flt_wait_ramp_end("ramp with plane 1 faulted");
    flt_unwatch();
    tb_check(sb.model.ramp_steps > steps_at_fault, "no ramp step after plane 1's fault");
    flt_check_faulted(1, "end of the ramp, plane 1");
    for (int z = 0; z < NUM_PLANES; z++)
      if (z != 1)
        tb_check(flt_plane_at(z, FLT_TOP), $sformatf("plane %0d's cores not at the top after the ramp", z));
    tb_measure("brake ramp with plane 1 faulted, other planes' largest ratio rise",
               flt_largest(0, ~NUM_PLANES'(2)), FLT_STEP + FLT_HYST - 1, "ratio units");

    u_vr.set_ack_stuck(1, 0);
    wait_cycles(20);
    flt_watch();
    flt_clear_timeout();
    brk_wait_idle(FLT_TOP, 20_000, "plane 1 after the clear");
    flt_unwatch();
    tb_check(flt_largest(0, NUM_PLANES'(2)) == flt_largest(2, NUM_PLANES'(2)),
             $sformatf("plane 1's rise after the clear %0d, model %0d", flt_largest(0, NUM_PLANES'(2)),
                       flt_largest(2, NUM_PLANES'(2))));
  endtask

  task automatic brake_ramp_fault();
    flt_begin();
    flt_raise_timeout_case();
    flt_stuck_high_case();
    sb_finish("brake_ramp_fault");
  endtask

  // BRAKE_FAULT_RECOVERY
  task automatic flt_brake_all_faulted(input string why);
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_ack_stuck(z, 2);
    flt_brake(why);
    for (int z = 0; z < NUM_PLANES; z++) flt_check_faulted(z, why);
    u_pwrbrk.hold_high();
    flt_wait_ramp_end(why);
    for (int z = 0; z < NUM_PLANES; z++) flt_check_faulted(z, {why, ", end of the ramp"});
    tb_check(brk_ratios_are(FLT_FLOOR), $sformatf("%s: cores not at the fault's ceiling", why));
    for (int z = 0; z < NUM_PLANES; z++) u_vr.set_ack_stuck(z, 0);
    wait_cycles(20);
  endtask

  task automatic brake_fault_recovery();
    int ceiling[NUM_PLANES];
    int cap;
    bit [31:0] word;
    int waited;
    int largest;
    flt_begin();

    // RECOVERY ORDER
    flt_brake_all_faulted("brake with every lowering timed out");
    flt_watch();
    for (int z = 0; z < NUM_PLANES; z++) begin
      reg_read(reg_plane_state(z), word);
      ceiling[z] = int'(word[23:16]);
      for (int c = z * FLT_CPP; c < (z + 1) * FLT_CPP; c++) reg_write(reg_sw_cap(c), brk_cap(ceiling[z], 32));
    end
    brk_commit();
    flt_clear_timeout();
    waited = 0;
    while (!flt_all_out_of_fault() && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    tb_check(flt_all_out_of_fault(), "a plane stayed in its fault state after the clear");
    cap = FLT_FLOOR;
    while (cap < 255) begin
      cap = brk_min(255, cap + FLT_STEP);
      for (int z = 0; z < NUM_PLANES; z++)
        for (int c = z * FLT_CPP; c < (z + 1) * FLT_CPP; c++)
          reg_write(reg_sw_cap(c), brk_cap(brk_max(cap, ceiling[z]), 32));
      brk_commit();
      brk_wait_ratio(brk_min(cap, FLT_TOP), 20_000, $sformatf("SW_CAP raised to %0d", cap));
    end
    brk_wait_idle(FLT_TOP, 20_000, "recovery order");
    flt_unwatch();
    largest = flt_largest(0, '1);
    tb_info($sformatf("recovery order: largest rise at cycle %0d, %0d handshakes on plane 0",
                      flt_rise_at[0], flt_req_rises[0]));
    tb_measure("brake fault recovery order, largest ratio rise", largest, FLT_STEP + FLT_HYST - 1,
               "ratio units");
    tb_measure("brake fault recovery order, largest applied clock rise", flt_largest(1, '1),
               FLT_STEP + FLT_HYST - 1, "ratio units");

    // CLEAR ALONE
    flt_brake_all_faulted("second brake with every lowering timed out");
    flt_watch();
    flt_clear_timeout();
    brk_wait_idle(FLT_TOP, 20_000, "clear alone");
    flt_unwatch();
    largest = flt_largest(0, '1);
    for (int z = 0; z < NUM_PLANES; z++)
      tb_check(flt_req_rises[z] == 1,
               $sformatf("clear alone: plane %0d took %0d handshakes, one expected", z, flt_req_rises[z]));
    tb_check(largest == flt_largest(2, '1),
             $sformatf("clear alone: largest rise %0d, model %0d", largest, flt_largest(2, '1)));
    tb_measure("brake fault clear alone, largest ratio rise", largest, flt_largest(2, '1), "ratio units");
    sb_finish("brake_fault_recovery");
  endtask
