// Assertions of the current limiter unit, bound into kpu_icc.
module kpu_icc_checker #(
    parameter int NUM_PLANES = 8,
    parameter int IntegWidth = 16  // 8.8 integrator
) (
    input logic clk,
    input logic rst_n,
    input logic tick,

    input logic [  NUM_PLANES-1:0] vr_imon_toggle,
    input logic [  NUM_PLANES-1:0] icc_en,
    input logic                    icc_loop_en,
    input logic [             7:0] icc_backoff,
    input logic [             7:0] point0_ratio,
    input logic [             7:0] point15_ratio,
    input logic [  NUM_PLANES-1:0] plane_held,
    input logic [  NUM_PLANES-1:0] plane_raising,
    input logic [  NUM_PLANES-1:0] plane_brake_caught_up,
    input logic [             7:0] present_ratio,
    input logic [NUM_PLANES*8-1:0] plane_ratio_max,

    input logic [  NUM_PLANES-1:0] peak_cap_active,
    input logic [  NUM_PLANES-1:0] peak_event,
    input logic [NUM_PLANES*8-1:0] current_cap,
    input logic [  NUM_PLANES-1:0] current_cap_active,
    input logic [  NUM_PLANES-1:0] peak_state,
    input logic [  NUM_PLANES-1:0] imon_valid,
    input logic [  NUM_PLANES-1:0] imon_stale,
    input logic                    status_peak_set,
    input logic                    status_stale_set,
    input logic                    status_floor_set,
    input logic [  NUM_PLANES-1:0] event_peak_assert,
    input logic [  NUM_PLANES-1:0] event_peak_release,
    input logic [  NUM_PLANES-1:0] event_stale,
    input logic                    run_busy,

    // sequencer and plane state
    input logic                               run_start,
    input logic [             NUM_PLANES-1:0] eligible,
    input logic [             NUM_PLANES-1:0] backoff_flag,
    input logic [NUM_PLANES*IntegWidth-1:0] integ
);

  localparam int RunLength = 2 * NUM_PLANES + 6;
  localparam int Idle = RunLength + 1;  // a tick this far after the last taken one is taken

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HELD PLANE
  // A back-off also acts on a held plane caught up under the brake
  logic [NUM_PLANES-1:0] hold;
  logic [NUM_PLANES-1:0] backoff_hold;

  assign hold = plane_held | plane_raising;
  assign backoff_hold = plane_raising | (plane_held & ~plane_brake_caught_up);

  // CYCLES SINCE RESET
  logic [1:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) settled <= '0;
    else if (settled != '1) settled <= settled + 1'b1;
  end

  // TICKS TAKEN
  // Cycles since the last taken tick, from the ports alone.
  int since_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) since_taken <= Idle;
    else if (tick && since_taken >= Idle) since_taken <= 1;
    else if (since_taken < Idle) since_taken <= since_taken + 1;
  end

  a_busy_window :
  assert property (run_busy == (since_taken < Idle))
  else $error("run_busy %b, %0d cycles after the last taken tick", run_busy, since_taken);

  a_start_idle :
  assert property (run_start |-> !run_busy)
  else $error("a run started while one was in progress");

  a_start_taken :
  assert property (run_start == (tick && since_taken >= Idle))
  else $error("run start %b at a tick %0d cycles after the last taken one", run_start, since_taken);

  a_busy_length :
  assert property (run_start |=> run_busy [* RunLength] ##1 !run_busy)
  else $error("run_busy not high for exactly %0d cycles after a start", RunLength);

  a_busy_has_start :
  assert property (settled == '1 && $rose(run_busy) |-> $past(run_start))
  else $error("run_busy rose without a taken tick");

  // SETTINGS OF THE RUN
  // The run copies its settings in the cycle after its tick, and R0 and R15
  // one cycle later, as the accepted table lags the active registers. An
  // enabled loop of a valid plane that is not held runs, a disabled one
  // goes to R15, and every other output is frozen. A loop that the run
  // before found disabled, or with no run since reset, goes to R15 when it
  // does not run. While P is below 255 a running plane's results are
  // bounded by the larger of P - 1 and their values at its integrator read.
  logic [NUM_PLANES-1:0] loop_on;
  logic [NUM_PLANES-1:0] run_loop;
  logic [NUM_PLANES-1:0] run_bounded;
  logic [NUM_PLANES-1:0] run_backed;  // error limited to min(e, 0)
  logic [NUM_PLANES-1:0] run_fresh;  // starts from R15
  logic [7:0] run_limit;  // P - 1, or 0 for P of 0
  logic [NUM_PLANES-1:0] run_reset;
  logic [NUM_PLANES-1:0] loop_ran;
  logic [7:0] run_floor;
  logic [7:0] run_ceiling;
  logic run_seen;

  assign loop_on = icc_en & {NUM_PLANES{icc_loop_en}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_seen <= 1'b0;
      loop_ran <= '0;
    end else if (since_taken == 1) begin
      run_seen <= 1'b1;
      run_loop <= loop_on & imon_valid & ~hold;
      run_bounded <= loop_on & imon_valid & ~hold & {NUM_PLANES{present_ratio != 8'd255}};
      run_fresh <= ~loop_ran;
      run_limit <= (present_ratio == 8'd0) ? 8'd0 : present_ratio - 8'd1;
      run_reset <= ~loop_on | (~loop_ran & ~(loop_on & imon_valid & ~hold));
      loop_ran <= loop_on;
    end
  end

  // R0 and R15 of the reset table stand until the first run's cycle 2.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_floor   <= 8'd8;
      run_ceiling <= 8'd8;
    end else if (since_taken == 2) begin
      run_floor   <= point0_ratio;
      run_ceiling <= point15_ratio;
    end
  end

  // CAPTURE
  // Edges 1 and 2 synchronize the toggle and edge 3 captures the code. The
  // first toggle level after reset only fills the synchronizer.
  logic [NUM_PLANES-1:0] toggle_one;
  logic [NUM_PLANES-1:0] toggle_two;
  logic [NUM_PLANES-1:0] toggle_three;
  logic [NUM_PLANES-1:0] capture;  // code captured at the end of this cycle

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      toggle_one   <= '0;
      toggle_two   <= '0;
      toggle_three <= '0;
    end else begin
      toggle_one   <= vr_imon_toggle;
      toggle_two   <= toggle_one;
      toggle_three <= toggle_two;
    end
  end

  assign capture = (settled == '1) ? toggle_two ^ toggle_three : '0;

  // ELIGIBILITY
  // Set on a sample when the held and raise flags were clear and the plane
  // not stale in every cycle after the previous capture, or after reset, up
  // to and including its own.
  logic [NUM_PLANES-1:0] flagged;
  logic [NUM_PLANES-1:0] flag_free;  // no flag since the last capture
  logic [NUM_PLANES-1:0] eligible_model;

  assign flagged = hold | imon_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_free      <= '1;
      eligible_model <= '0;
    end else begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (capture[plane]) begin
          eligible_model[plane] <= flag_free[plane] && !flagged[plane];
          flag_free[plane]      <= 1'b1;
        end else if (flagged[plane]) begin
          flag_free[plane] <= 1'b0;
        end
      end
    end
  end

  a_eligible :
  assert property (eligible == eligible_model)
  else $error("eligibility %b, expected %b over the capture intervals", eligible, eligible_model);

  // BACK-OFF
  // A back-off is due in the first cycle of a peak state on a plane whose
  // loop is enabled, that is neither stale nor raising, and whose held flag
  // is clear or whose cores have caught up under the brake. Its window in a run
  // runs from the plane's integrator read in cycle 6 + 2z to the last cycle.
  logic [NUM_PLANES-1:0] backoff;
  logic [NUM_PLANES-1:0] backoff_prev;
  logic [NUM_PLANES-1:0] backoff_window;
  logic [7:0] ceiling_prev;  // R15 that a back-off judges against

  assign backoff = event_peak_assert & loop_on & ~imon_stale & ~backoff_hold;

  // BACK-OFF FLAG
  // Set at the end of a back-off's cycle and cleared at the end of the next
  // eligible capture's, the set winning. A run takes it in its cycle 1.
  logic [NUM_PLANES-1:0] flag_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_model <= '0;
    end else begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (backoff[plane]) flag_model[plane] <= 1'b1;
        else if (capture[plane] && flag_free[plane] && !flagged[plane])
          flag_model[plane] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (since_taken == 1) run_backed <= flag_model;
  end

  a_backoff_flag :
  assert property (backoff_flag == flag_model)
  else $error("back-off flags %b, expected %b", backoff_flag, flag_model);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backoff_prev   <= '0;
      backoff_window <= '0;
    end else begin
      backoff_prev <= backoff;
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (since_taken == 1) backoff_window[plane] <= 1'b0;
        else if (backoff[plane] && since_taken >= 6 + 2 * plane && since_taken <= RunLength)
          backoff_window[plane] <= 1'b1;
      end
    end
    ceiling_prev <= run_ceiling;
  end

  // CAPS
  // Every cap is written in the last cycle of the run and shows in the next.
  // A back-off lowers its plane's cap at once, and a run's write after a
  // back-off in the window keeps the lower of the two.
  logic commit;
  logic [NUM_PLANES*8-1:0] cap_prev;
  logic [NUM_PLANES-1:0] active_prev;
  logic [NUM_PLANES-1:0] en_prev;

  always_ff @(posedge clk) begin
    commit      <= rst_n && run_seen && since_taken == RunLength;
    cap_prev    <= current_cap;
    active_prev <= current_cap_active;
    en_prev     <= icc_en;
  end

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
    wire  [7:0] cap = current_cap[8*plane+:8];
    wire  [7:0] cap_before = cap_prev[8*plane+:8];
    wire  [8:0] lowered = {1'b0, plane_ratio_max[8*plane+:8]} - {1'b0, icc_backoff};
    wire  [7:0] lowered_floor = lowered[8] ? 8'd0 : lowered[7:0];
    logic [7:0] lowered_prev;  // max(0, Amax - BACKOFF) that a back-off takes
    logic [7:0] bound;  // max(R0, lowered_prev) of the cycle before
    logic [IntegWidth-1:0] read_integ;  // I that the run read in cycle 6 + 2z
    logic [7:0] read_output;  // u beside it, or R15 for a run from R15
    logic integ_written;  // cycle after the run's integrator write

    // A back-off takes Amax and BACKOFF of the cycle before its own.
    always_ff @(posedge clk) begin
      lowered_prev <= lowered_floor;
      bound <= (lowered_prev > run_floor) ? lowered_prev : run_floor;
      if (since_taken == 6 + 2 * plane) begin
        read_integ  <= integ[IntegWidth*plane+:IntegWidth];
        read_output <= run_fresh[plane] ? run_ceiling : cap;
      end
      integ_written <= rst_n && run_seen && since_taken == 8 + 2 * plane;
    end

    // Bound below P
    wire [IntegWidth-1:0] limit_fixed = {run_limit, 8'd0};
    wire [IntegWidth-1:0] integ_bound = (read_integ > limit_fixed) ? read_integ : limit_fixed;
    wire [7:0] output_bound = (read_output > run_limit) ? read_output : run_limit;
    wire [IntegWidth-1:0] integ_now = integ[IntegWidth*plane+:IntegWidth];

    wire changed = (cap != cap_before) || (current_cap_active[plane] != active_prev[plane]);

    a_cap_change_cycle :
    assert property (settled == '1 && changed |-> commit || backoff_prev[plane])
    else $error("plane %0d cap changed outside a run's last cycle and a back-off", plane);

    a_cap_range :
    assert property (commit && run_loop[plane] && !backoff_window[plane] && run_floor <= run_ceiling
                     |-> cap >= run_floor && cap <= run_ceiling)
    else $error("plane %0d cap %0d outside the run's R0 and R15", plane, cap);

    a_cap_bound :
    assert property (commit && run_bounded[plane] |-> cap <= output_bound)
    else $error("plane %0d run below P, cap %0d above its bound %0d", plane, cap, output_bound);

    a_integ_bound :
    assert property (integ_written && run_bounded[plane] |-> integ_now <= integ_bound)
    else $error("plane %0d run below P, I %0d above its bound %0d", plane, integ_now,
                integ_bound);

    // Error limited to min(e, 0)
    // With e at most 0 neither term raises I or u above the integrator
    // read, except where R0 lifts them.
    wire [IntegWidth-1:0] floor_fixed = {run_floor, 8'd0};
    wire [IntegWidth-1:0] integ_held = (read_integ > floor_fixed) ? read_integ : floor_fixed;
    wire [7:0] output_held = (read_integ[IntegWidth-1:8] > run_floor) ?
        read_integ[IntegWidth-1:8] : run_floor;

    a_cap_backed_run :
    assert property (commit && run_loop[plane] && run_backed[plane] && run_floor <= run_ceiling
                     |-> cap <= output_held)
    else $error("plane %0d run with its back-off flag set raised the cap to %0d over %0d", plane,
                cap, output_held);

    a_integ_backed_run :
    assert property (integ_written && run_loop[plane] && run_backed[plane]
                     |-> integ_now <= integ_held)
    else $error("plane %0d run with its back-off flag set raised I to %0d over %0d", plane,
                integ_now, integ_held);

    a_cap_reset :
    assert property (commit && run_reset[plane] && !backoff_window[plane] |-> cap == run_ceiling)
    else $error("plane %0d loop disabled or new, cap %0d is not R15", plane, cap);

    a_cap_reset_backoff :
    assert property (commit && run_reset[plane] && backoff_window[plane] |-> cap <= run_ceiling)
    else $error("plane %0d loop disabled or new, cap %0d above R15 after a back-off", plane, cap);

    a_cap_frozen :
    assert property (commit && !run_loop[plane] && !run_reset[plane] && !backoff_prev[plane]
                     |-> cap == cap_before)
    else $error("plane %0d cap moved on an invalid or held plane", plane);

    a_cap_backed_window :
    assert property (commit && backoff_window[plane] |-> cap <= cap_before)
    else $error("plane %0d cap %0d rose at a run after a back-off in its window", plane, cap);

    a_cap_active :
    assert property (commit |-> current_cap_active[plane] == (cap < run_ceiling))
    else $error("plane %0d cap %0d active flag against R15 wrong", plane, cap);

    a_backoff_lowers :
    assert property (backoff_prev[plane] |-> cap <= cap_before && cap <= bound)
    else $error("plane %0d back-off cap %0d, was %0d, bound %0d", plane, cap, cap_before, bound);

    a_backoff_active :
    assert property (backoff_prev[plane] && !commit
                     |-> current_cap_active[plane] == (cap < ceiling_prev))
    else $error("plane %0d back-off left cap %0d with a wrong active flag", plane, cap);
  end

  a_floor_at_commit :
  assert property (status_floor_set |-> commit)
  else $error("status_floor_set outside the last cycle of a run");

  // PEAK SOURCE
  a_peak_source :
  assert property (settled == '1 |-> peak_cap_active == (en_prev & (peak_state | imon_stale)))
  else $error("peak_cap_active %b with peak %b, stale %b", peak_cap_active, peak_state, imon_stale);

  a_peak_event :
  assert property (settled == '1 |-> peak_event == (en_prev & peak_state & ~imon_stale))
  else $error("peak_event %b with peak %b, stale %b", peak_event, peak_state, imon_stale);

  // A plane has had a sample once it has been valid.
  logic [NUM_PLANES-1:0] sampled;

  always_ff @(posedge clk) begin
    if (!rst_n) sampled <= '0;
    else sampled <= sampled | imon_valid;
  end

  a_peak_sampled :
  assert property ((peak_state & ~(sampled | imon_valid)) == '0)
  else $error("peak state set on a plane with no sample since reset");

  a_valid_stale :
  assert property ((imon_valid & imon_stale) == '0)
  else $error("plane valid and stale together");

  // EVENTS AND STATUS
  a_peak_assert :
  assert property (settled == '1 |-> event_peak_assert == (peak_state & ~$past(peak_state)))
  else $error("peak assert events %b do not follow the peak state", event_peak_assert);

  a_peak_release :
  assert property (settled == '1 |-> event_peak_release == (~peak_state & $past(peak_state)))
  else $error("peak release events %b do not follow the peak state", event_peak_release);

  a_stale_event :
  assert property (settled == '1 |-> event_stale == (imon_stale & ~$past(imon_stale)))
  else $error("stale events %b do not follow the stale flags", event_stale);

  a_status_peak :
  assert property (status_peak_set == (|event_peak_assert))
  else $error("status_peak_set %b with peak assert events %b", status_peak_set, event_peak_assert);

  a_status_stale :
  assert property (status_stale_set == (|event_stale))
  else $error("status_stale_set %b with stale events %b", status_stale_set, event_stale);

endmodule

bind kpu_icc kpu_icc_checker #(
    .NUM_PLANES(NUM_PLANES)
) u_icc_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tick                 (tick),
    .vr_imon_toggle       (vr_imon_toggle),
    .icc_en               (icc_en),
    .icc_loop_en          (icc_loop_en),
    .icc_backoff          (icc_backoff),
    .point0_ratio         (point0_ratio),
    .point15_ratio        (point15_ratio),
    .plane_held           (plane_held),
    .plane_raising        (plane_raising),
    .plane_brake_caught_up(plane_brake_caught_up),
    .present_ratio        (present_ratio),
    .plane_ratio_max      (plane_ratio_max),
    .peak_cap_active      (peak_cap_active),
    .peak_event           (peak_event),
    .current_cap          (current_cap),
    .current_cap_active   (current_cap_active),
    .peak_state           (peak_state),
    .imon_valid           (imon_valid),
    .imon_stale           (imon_stale),
    .status_peak_set      (status_peak_set),
    .status_stale_set     (status_stale_set),
    .status_floor_set     (status_floor_set),
    .event_peak_assert    (event_peak_assert),
    .event_peak_release   (event_peak_release),
    .event_stale          (event_stale),
    .run_busy             (run_busy),
    .run_start            (u_loop.run_start),
    .eligible             (plane_eligible),
    .backoff_flag         (backoff_flag),
    .integ                (u_loop.integ_bus)
);
