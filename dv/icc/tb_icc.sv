// Unit testbench of the current limiter.
`timescale 1ns / 1ps

module tb_icc;
  import kpu_icc_tb_pkg::*;

  // BUILD
`ifdef KPU_SMALL
  localparam integer NUM_PLANES = 2;
`else
  localparam integer NUM_PLANES = 8;
`endif
  localparam integer RUN_LEN = 2 * NUM_PLANES + 6;
  localparam real CLK_HALF_NS = 1.176;  // 425 MHz
  localparam int PEAK_EDGE = 4;         // toggle change to peak_cap_active
  localparam int COMMIT_EDGE = 2;       // field change to peak state

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #(CLK_HALF_NS) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic                     tick = 1'b0;
  logic [NUM_PLANES-1:0]    icc_en = '0;
  logic [3:0]               icc_shift = 4'd4;
  logic                     icc_loop_en = 1'b0;
  logic [9:0]               icc_limit = 10'd1023;
  logic [9:0]               icc_hyst = 10'd16;
  logic [9:0]               icc_sustained = 10'd1023;
  logic [15:0]              icc_stale_ticks = 16'd8;
  logic [15:0]              icc_kp = '0;
  logic [15:0]              icc_ki = '0;
  logic [7:0]               icc_backoff = 8'd8;
  logic [7:0]               point0_ratio = 8'd40;
  logic [7:0]               point15_ratio = 8'd250;
  logic [NUM_PLANES-1:0]    plane_held = '0;
  logic [NUM_PLANES-1:0]    plane_raising = '0;
  logic [NUM_PLANES-1:0]    plane_brake_caught_up = '0;
  logic [7:0]               present_ratio = 8'd255;
  logic [NUM_PLANES*8-1:0]  plane_ratio_max = '0;

  wire [NUM_PLANES*10-1:0]  vr_imon;
  wire [NUM_PLANES-1:0]     vr_imon_toggle;
  wire [NUM_PLANES-1:0]     peak_cap_active;
  wire [NUM_PLANES-1:0]     peak_event;
  wire [NUM_PLANES*8-1:0]   current_cap;
  wire [NUM_PLANES-1:0]     current_cap_active;
  wire [NUM_PLANES-1:0]     peak_state;
  wire [NUM_PLANES-1:0]     imon_valid;
  wire [NUM_PLANES-1:0]     imon_stale;
  wire [NUM_PLANES*10-1:0]  imon_sample;
  wire [NUM_PLANES*10-1:0]  imon_average;
  wire                      status_peak_set;
  wire                      status_stale_set;
  wire                      status_floor_set;
  wire [NUM_PLANES-1:0]     event_peak_assert;
  wire [NUM_PLANES-1:0]     event_peak_release;
  wire [NUM_PLANES-1:0]     event_stale;
  wire                      run_busy;

  // DUT
  kpu_icc #(
      .NUM_PLANES(NUM_PLANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .vr_imon           (vr_imon),
      .vr_imon_toggle    (vr_imon_toggle),
      .tick              (tick),
      .icc_en            (icc_en),
      .icc_shift         (icc_shift),
      .icc_loop_en       (icc_loop_en),
      .icc_limit         (icc_limit),
      .icc_hyst          (icc_hyst),
      .icc_sustained     (icc_sustained),
      .icc_stale_ticks   (icc_stale_ticks),
      .icc_kp            (icc_kp),
      .icc_ki            (icc_ki),
      .icc_backoff       (icc_backoff),
      .point0_ratio      (point0_ratio),
      .point15_ratio     (point15_ratio),
      .plane_held        (plane_held),
      .plane_raising     (plane_raising),
      .plane_brake_caught_up(plane_brake_caught_up),
      .present_ratio     (present_ratio),
      .plane_ratio_max   (plane_ratio_max),
      .peak_cap_active   (peak_cap_active),
      .peak_event        (peak_event),
      .current_cap       (current_cap),
      .current_cap_active(current_cap_active),
      .peak_state        (peak_state),
      .imon_valid        (imon_valid),
      .imon_stale        (imon_stale),
      .imon_sample       (imon_sample),
      .imon_average      (imon_average),
      .status_peak_set   (status_peak_set),
      .status_stale_set  (status_stale_set),
      .status_floor_set  (status_floor_set),
      .event_peak_assert (event_peak_assert),
      .event_peak_release(event_peak_release),
      .event_stale       (event_stale),
      .run_busy          (run_busy)
  );

  // CURRENT TELEMETRY
  kpu_imon_model #(
      .NUM_PLANES(NUM_PLANES)
  ) imon (
      .clk           (clk),
      .plane_ratio   (plane_ratio_max),
      .vr_imon       (vr_imon),
      .vr_imon_toggle(vr_imon_toggle)
  );

  // TICK
  // Same phase as the timebase: the counter is 0 in the first cycle out of
  // reset and the tick is high in the cycle in which it reaches
  // TICK_CYCLES - 1.
  int tick_cycles = 425;
  bit tick_on = 1'b1;
  int tick_counter = 0;
  longint unsigned ticks_driven = 0;

  always @(posedge clk) begin
    if (!rst_n || !tick_on) begin
      tick_counter <= 0;
      tick <= 1'b0;
    end else if (tick_counter + 1 >= tick_cycles) begin
      tick_counter <= 0;
      tick <= 1'b1;
      ticks_driven <= ticks_driven + 1;
    end else begin
      tick_counter <= tick_counter + 1;
      tick <= 1'b0;
    end
  end

  // RESOLVER STAND-IN
  // With the stand-in on, each plane runs as one core behind the resolver's
  // three stages: the target is the lowest of the demand and the caps in
  // force, a lower target applies at once and a higher one after DWELL
  // cycles (raise rule, HYST 1), and the duty follows CAP_CURRENT.DUTY by
  // the same rule without hysteresis. The peak source in force through the
  // stale flag alone is an own limit of the core, and through the peak
  // state an event. The plane is held from a binding event cap until its
  // ratio has caught up with the target without it. The brake's ratio cap
  // P is one more event, and the plane has caught up under it while P is
  // below 255, the core has caught up with its target and the current peak
  // does not hold it below P. Otherwise the test drives the plane's highest
  // ratio and its flags, and whether the brake is below its top. Each
  // captured sample is marked eligible here when the held and raise flags
  // were clear and the plane not stale in every cycle after the previous
  // capture, or after reset, up to its own, so that a test can see what it
  // has set up.
  bit resolver_on = 1'b0;
  int dwell = 425;
  int demand[NUM_PLANES];
  int cap_ratio = 8;  // CAP_CURRENT.RATIO
  int cap_duty = 16;  // CAP_CURRENT.DUTY
  int brake_cap = 255;  // P
  int ratio_drive[NUM_PLANES];
  int target[NUM_PLANES];
  int target_duty[NUM_PLANES];
  int own[NUM_PLANES];
  int desired[NUM_PLANES];
  int desired_duty[NUM_PLANES];
  int dwell_count[NUM_PLANES];
  int dwell_low[NUM_PLANES];
  int duty_count[NUM_PLANES];
  int duty_low[NUM_PLANES];
  bit event_hold[NUM_PLANES];
  bit [NUM_PLANES-1:0] held_force = '0;
  bit [NUM_PLANES-1:0] caught_up_force = '0;
  int present_force = 255;  // P without the resolver's stand-in
  bit [NUM_PLANES-1:0] toggle_one = '0;
  bit [NUM_PLANES-1:0] toggle_two = '0;
  bit [NUM_PLANES-1:0] toggle_three = '0;
  int prime_cycles = 0;  // cycles since reset, up to the synchronizer's depth
  bit [NUM_PLANES-1:0] flag_free = '1;  // flags clear and not stale since the last capture
  bit [NUM_PLANES-1:0] eligible_bit = '0;  // of the held sample
  bit [NUM_PLANES-1:0] backed_flag = '0;  // back-off since the last eligible capture

  // Raising, or held and not caught up under the brake, as the flags stand
  function automatic bit backoff_barred(input int z);
    return plane_raising[z] === 1'b1 ||
        (plane_held[z] === 1'b1 && plane_brake_caught_up[z] !== 1'b1);
  endfunction

  // Held plane or stale, as the flags stand
  function automatic bit plane_flagged(input int z);
    return plane_raising[z] === 1'b1 || plane_held[z] === 1'b1 || imon_stale[z] === 1'b1;
  endfunction

  initial begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      demand[z] = 255;
      ratio_drive[z] = 200;
      target[z] = 255;
      target_duty[z] = 32;
      own[z] = 255;
      desired[z] = 200;
      desired_duty[z] = 32;
      dwell_count[z] = 0;
      dwell_low[z] = 255;
      duty_count[z] = 0;
      duty_low[z] = 32;
      event_hold[z] = 1'b0;
    end
  end

  always @(posedge clk) begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      int t, o, d;
      bit caught_up;
      // stage 0: caps of the cycle
      o = demand[z];
      if (current_cap_active[z] && int'(current_cap[z*8+:8]) < o) o = int'(current_cap[z*8+:8]);
      if (peak_cap_active[z] && !peak_event[z] && cap_ratio < o) o = cap_ratio;
      t = o;
      if (peak_event[z] && cap_ratio < t) t = cap_ratio;
      if (brake_cap < t) t = brake_cap;
      d = (peak_cap_active[z] && cap_duty < 32) ? cap_duty : 32;

      // stage 1: raise rule on the targets of stage 0
      if (target[z] < desired[z]) begin
        desired[z] = target[z];
        dwell_count[z] = 0;
        dwell_low[z] = 255;
      end else if (target[z] > desired[z]) begin
        dwell_count[z]++;
        if (target[z] < dwell_low[z]) dwell_low[z] = target[z];
        if (dwell_count[z] >= dwell) begin
          desired[z] = dwell_low[z];
          dwell_count[z] = 0;
          dwell_low[z] = 255;
        end
      end else begin
        dwell_count[z] = 0;
        dwell_low[z] = 255;
      end
      if (target_duty[z] < desired_duty[z]) begin
        desired_duty[z] = target_duty[z];
        duty_count[z] = 0;
        duty_low[z] = 32;
      end else if (target_duty[z] > desired_duty[z]) begin
        duty_count[z]++;
        if (target_duty[z] < duty_low[z]) duty_low[z] = target_duty[z];
        if (duty_count[z] >= dwell) begin
          desired_duty[z] = duty_low[z];
          duty_count[z] = 0;
          duty_low[z] = 32;
        end
      end else begin
        duty_count[z] = 0;
        duty_low[z] = 32;
      end
      if (target[z] < own[z]) event_hold[z] = 1'b1;
      else if (desired[z] >= own[z] && desired_duty[z] >= target_duty[z]) event_hold[z] = 1'b0;
      caught_up = brake_cap < 255 && desired[z] >= target[z] &&
          desired_duty[z] >= target_duty[z] &&
          !(peak_event[z] && (cap_ratio < brake_cap || cap_duty < 32));
      target[z] = t;
      target_duty[z] = d;
      own[z] = o;

      // stage 2: the applied ratio and the plane's flags
      if (resolver_on) begin
        plane_ratio_max[z*8+:8] <= 8'(desired[z]);
        plane_held[z] <= event_hold[z] || held_force[z];
        plane_brake_caught_up[z] <= caught_up;
        imon.set_duty(z, real'(desired_duty[z]) / 32.0);
      end else begin
        plane_ratio_max[z*8+:8] <= 8'(ratio_drive[z]);
        plane_held[z] <= held_force[z];
        plane_brake_caught_up[z] <= caught_up_force[z];
      end

      // eligibility, from the toggle of the pin and the flags of this cycle,
      // and the back-off flag, whose set wins over an eligible capture
      if (!rst_n) begin
        flag_free[z] = 1'b1;
        eligible_bit[z] = 1'b0;
        backed_flag[z] = 1'b0;
      end else if (prime_cycles >= 3 && toggle_two[z] != toggle_three[z]) begin
        eligible_bit[z] = flag_free[z] && !plane_flagged(z);
        flag_free[z] = 1'b1;
        if (eligible_bit[z]) backed_flag[z] = 1'b0;
      end else begin
        flag_free[z] = flag_free[z] && !plane_flagged(z);
      end
      if (rst_n && event_peak_assert[z] === 1'b1 && icc_en[z] === 1'b1 && icc_loop_en === 1'b1 &&
          imon_stale[z] !== 1'b1 && !backoff_barred(z))
        backed_flag[z] = 1'b1;
      toggle_three[z] = rst_n ? toggle_two[z] : 1'b0;
      toggle_two[z] = rst_n ? toggle_one[z] : 1'b0;
      toggle_one[z] = rst_n ? vr_imon_toggle[z] : 1'b0;
    end
    prime_cycles = !rst_n ? 0 : (prime_cycles < 3) ? prime_cycles + 1 : 3;
    present_ratio <= 8'(resolver_on ? brake_cap : present_force);
  end

  // SCOREBOARD
  // The model steps at every rising edge on the inputs as they stand there,
  // and the design's outputs are compared at the falling edge.
  kpu_icc_model model;
  bit sb_armed = 1'b0;
  bit sb_stop = 1'b0;
  string test_name;

  function automatic kpu_icc_in sample_inputs();
    kpu_icc_in in;
    in.rst_n = rst_n;
    in.imon = '0;
    in.imon_toggle = '0;
    in.ratio_max = '0;
    in.en = '0;
    in.held = '0;
    in.raising = '0;
    in.imon[NUM_PLANES*10-1:0] = vr_imon;
    in.imon_toggle[NUM_PLANES-1:0] = vr_imon_toggle;
    in.tick = tick;
    in.en[NUM_PLANES-1:0] = icc_en;
    in.shift = int'(icc_shift);
    in.loop_en = icc_loop_en;
    in.limit = int'(icc_limit);
    in.hyst = int'(icc_hyst);
    in.sustained = int'(icc_sustained);
    in.stale_ticks = int'(icc_stale_ticks);
    in.kp = int'(icc_kp);
    in.ki = int'(icc_ki);
    in.backoff = int'(icc_backoff);
    in.r0 = int'(point0_ratio);
    in.r15 = int'(point15_ratio);
    in.held[NUM_PLANES-1:0] = plane_held;
    in.raising[NUM_PLANES-1:0] = plane_raising;
    in.brake_caught_up[NUM_PLANES-1:0] = plane_brake_caught_up;
    in.brake_ratio = int'(present_ratio);
    in.ratio_max[NUM_PLANES*8-1:0] = plane_ratio_max;
    return in;
  endfunction

  always @(posedge clk) begin
    kpu_icc_in in;
    if (model != null) begin
      in = sample_inputs();
      model.step(in);
      if (!in.rst_n) sb_armed <= 1'b1;
    end
  end

  task automatic mismatch(input int plane, input string name, input longint expected,
                          input longint seen);
    if (sb_stop) return;
    sb_stop = 1'b1;
    tb_fail($sformatf("cycle %0d plane %0d %s: expected %0d, seen %0d",
                      cycle, plane, name, expected, seen));
    tb_summary(test_name);
    $finish;
  endtask

  task automatic compare_bit(input int plane, input string name, input bit expected,
                             input logic seen);
    if (seen !== expected) mismatch(plane, name, expected, seen);
  endtask

  task automatic compare_int(input int plane, input string name, input int expected,
                             input logic [9:0] seen);
    if ($isunknown(seen) || int'(seen) != expected) mismatch(plane, name, expected, seen);
  endtask

  always @(negedge clk) begin
    if (sb_armed && model != null) begin
      tb_checks++;
      for (int z = 0; z < NUM_PLANES; z++) begin
        compare_bit(z, "peak_cap_active", model.out.peak_cap_active[z], peak_cap_active[z]);
        compare_bit(z, "peak_event", model.out.peak_event[z], peak_event[z]);
        compare_int(z, "current_cap", model.out.cap[z], {2'b00, current_cap[z*8+:8]});
        compare_bit(z, "current_cap_active", model.out.cap_active[z], current_cap_active[z]);
        compare_bit(z, "peak_state", model.out.peak[z], peak_state[z]);
        compare_bit(z, "imon_valid", model.out.valid[z], imon_valid[z]);
        compare_bit(z, "imon_stale", model.out.stale[z], imon_stale[z]);
        compare_int(z, "imon_sample", model.out.sample[z], imon_sample[z*10+:10]);
        compare_int(z, "imon_average", model.out.average[z], imon_average[z*10+:10]);
        compare_bit(z, "event_peak_assert", model.out.event_peak_assert[z], event_peak_assert[z]);
        compare_bit(z, "event_peak_release", model.out.event_peak_release[z],
                    event_peak_release[z]);
        compare_bit(z, "event_stale", model.out.event_stale[z], event_stale[z]);
      end
      compare_bit(-1, "status_peak_set", model.out.status_peak_set, status_peak_set);
      compare_bit(-1, "status_stale_set", model.out.status_stale_set, status_stale_set);
      compare_bit(-1, "status_floor_set", model.out.status_floor_set, status_floor_set);
      compare_bit(-1, "run_busy", model.out.run_busy, run_busy);
    end
  end

  // EVENT COUNTS SEEN ON THE DESIGN
  int unsigned seen_peak_asserts[NUM_PLANES];
  int unsigned seen_floor_pulses = 0;
  int unsigned seen_runs = 0;
  logic run_busy_q = 1'b0;

  initial for (int z = 0; z < NUM_PLANES; z++) seen_peak_asserts[z] = 0;

  always @(negedge clk) begin
    if (sb_armed && rst_n) begin
      for (int z = 0; z < NUM_PLANES; z++) if (event_peak_assert[z] === 1'b1) seen_peak_asserts[z]++;
      if (status_floor_set === 1'b1) seen_floor_pulses++;
      if (run_busy === 1'b1 && run_busy_q !== 1'b1) seen_runs++;
    end
    run_busy_q = run_busy;
  end

  // HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(input int n);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(n);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Waits for n taken ticks and the end of the last one's run.
  task automatic wait_runs(input int n);
    int unsigned target;
    target = model.ticks_taken + n;
    while (model.ticks_taken < target) @(posedge clk);
    wait_cycles(RUN_LEN + 2);
  endtask

  function automatic int cap_of(input int z);
    return int'(current_cap[z*8+:8]);
  endfunction

  function automatic bit [NUM_PLANES-1:0] all_planes();
    return '1;
  endfunction

`include "icc_tests.svh"

  // WATCHDOG
  longint unsigned max_cycles = 3_000_000;

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      tb_fail($sformatf("cycle watchdog expired after %0d cycles", cycle));
      tb_summary(test_name);
      $finish;
    end
  end

  // MAIN
  initial begin
    bit found;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      tb_fail("no +TEST=name given");
      $display("TEST FAILED");
      $finish;
    end
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    model = new(NUM_PLANES);
    model.clear_counts();
    do_reset(4);
    dispatch(test_name, found);
    if (!found) tb_fail($sformatf("unknown test %s", test_name));
    wait_cycles(4);
    tb_summary(test_name);
    $finish;
  end

endmodule
