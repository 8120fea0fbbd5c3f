// Assertions on the DVFS sequencer: table acceptance, regulator handshake and ratio safety.
module kpu_dvfs_checker #(
    parameter int NUM_CORES  = 128,
    parameter int NUM_PLANES = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     tick,
    input logic                     commit,
    input logic [            127:0] cfg_vf_vid,
    input logic [            127:0] cfg_vf_ratio,
    input logic [             15:0] cfg_dvfs_timeout,
    input logic [ NUM_PLANES*8-1:0] plane_need_ratio,
    input logic [    NUM_CORES-1:0] core_settled,
    input logic [  NUM_CORES*8-1:0] m_clk_ratio,
    input logic [ NUM_PLANES*8-1:0] m_vr_vid,
    input logic [   NUM_PLANES-1:0] m_vr_req,
    input logic [   NUM_PLANES-1:0] vr_ack,
    input logic [ NUM_PLANES*8-1:0] plane_ceiling,
    input logic [   NUM_PLANES-1:0] plane_ceiling_top,
    input logic [ NUM_PLANES*8-1:0] plane_top_ratio,
    input logic [ NUM_PLANES*8-1:0] plane_vid,
    input logic [NUM_PLANES*32-1:0] plane_state,
    input logic [              7:0] floor_ratio,
    input logic                     evt_vf_reject,
    input logic [   NUM_PLANES-1:0] evt_vr_timeout,
    input logic [   NUM_PLANES-1:0] evt_dvfs_raised,
    input logic [   NUM_PLANES-1:0] evt_dvfs_lowered
);

  localparam int Points = 16;
  localparam int CoresPerPlane = NUM_CORES / NUM_PLANES;
  localparam logic [7:0] BootRatio = 8'd8;
  localparam logic [7:0] BootVid = 8'h40;
  localparam logic [3:0] StateBootWait = 4'd0;
  localparam logic [3:0] StateIdle = 4'd2;
  localparam logic [3:0] StateLowerClamp = 4'd4;
  localparam logic [3:0] StateLowerReq = 4'd5;
  localparam logic [3:0] StateRelease = 4'd6;
  localparam logic [3:0] StateFault = 4'd7;
  localparam int ClampLatency = 2;  // ceiling register to m_clk_ratio

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  // The simulator takes disable iff from current values, so every check
  // that looks back across cycles is also gated on the sampled rst_n.
  logic [2:0] run;

  always_ff @(posedge clk) begin
    if (!rst_n) run <= '0;
    else if (run != '1) run <= run + 1'b1;
  end

  // ACCEPTED TABLE MODEL
  // The active copy changes at the end of the commit cycle and is checked
  // in the cycle after it.
  logic [127:0] table_vid, table_ratio;
  logic check_pending, table_monotone;
  logic [2:0] table_age;  // cycles since the model table changed, saturating

  always_comb begin
    table_monotone = 1'b1;
    for (int i = 1; i < Points; i++) begin
      if (cfg_vf_vid[8*i+:8] < cfg_vf_vid[8*(i-1)+:8]) table_monotone = 1'b0;
      if (cfg_vf_ratio[8*i+:8] < cfg_vf_ratio[8*(i-1)+:8]) table_monotone = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_pending <= 1'b0;
      table_vid     <= {Points{BootVid}};
      table_ratio   <= {Points{BootRatio}};
      table_age     <= '1;
    end else begin
      check_pending <= commit;
      if (check_pending && table_monotone &&
          (cfg_vf_vid != table_vid || cfg_vf_ratio != table_ratio)) begin
        table_vid   <= cfg_vf_vid;
        table_ratio <= cfg_vf_ratio;
        table_age   <= '0;
      end else if (table_age != '1) begin
        table_age <= table_age + 1'b1;
      end
    end
  end

  // Ratio of the highest point whose VID is at or below vid, or the boot
  // ratio when no point is.
  function automatic logic [7:0] ratio_at(input logic [7:0] vid);
    ratio_at = BootRatio;
    for (int i = 0; i < Points; i++) begin
      if (table_vid[8*i+:8] <= vid) ratio_at = table_ratio[8*i+:8];
    end
  endfunction

  // VID of the lowest point whose ratio covers ratio, or of point 15 when
  // none does.
  function automatic logic [7:0] need_at(input logic [7:0] ratio);
    need_at = table_vid[8*(Points-1)+:8];
    for (int i = Points - 1; i >= 0; i--) begin
      if (table_ratio[8*i+:8] >= ratio) need_at = table_vid[8*i+:8];
    end
  endfunction

  // Every wait for the acknowledge runs out at DVFS_TIMEOUT ticks, 0 acting as 1.
  logic [15:0] wait_limit;

  assign wait_limit = (cfg_dvfs_timeout == '0) ? 16'd1 : cfg_dvfs_timeout;

  a_reject_event :
  assert property (rst_n && run >= 1 |-> evt_vf_reject == $past(check_pending && !table_monotone))
  else $error("evt_vf_reject disagrees with the table check");

  // The synchronizer resets to 1, so a stale high acknowledge from before
  // reset is never mistaken for the answer to the boot request.
  a_ack_sync_reset :
  assert property (rst_n && run == '0 |-> &vr_ack)
  else $error("acknowledge synchronizer did not reset high");

  // The point 15 ratio and the flag that the ceiling cannot rise are
  // registered with the ceiling, one cycle after the model table.
  logic [7:0] table_top_prev;

  always_ff @(posedge clk) begin
    table_top_prev <= table_ratio[8*(Points-1)+:8];
  end

  a_top_ratio :
  assert property (rst_n && run >= 1 |-> plane_top_ratio == {NUM_PLANES{table_top_prev}})
  else $error("point 15 ratio to the resolver differs from the table's %0d", table_top_prev);

  a_floor_ratio :
  assert property (floor_ratio == table_ratio[7:0])
  else $error("floor_ratio %0d, accepted point 0 ratio %0d", floor_ratio, table_ratio[7:0]);

  // PER-PLANE SIGNALS IN TEMPORAL CHECKS
  // $past, $rose, $stable, $changed and |=> only read ports and signals at
  // module scope. Verilator 5.052 takes wrong sampled values of a signal
  // declared inside a generate block for every iteration after the first.
  logic [NUM_PLANES-1:0] ack_seen_low;

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
    logic req, ack, booted;
    logic [7:0] vid, ceiling, ack_vid, safe_vid, ack_model, volt_floor, limit;
    logic [3:0] state;
    logic fault;

    assign req      = m_vr_req[plane];
    assign ack      = vr_ack[plane];
    assign vid      = m_vr_vid[8*plane+:8];
    assign ceiling  = plane_ceiling[8*plane+:8];
    assign ack_vid  = plane_state[32*plane+:8];
    assign safe_vid = plane_state[32*plane+8+:8];
    assign state    = plane_state[32*plane+24+:4];
    assign fault    = plane_state[32*plane+28];

    // HANDSHAKE MODEL
    // An acknowledge with the request high completes the handshake. A
    // request that drops without it timed out, which keeps the lower VID.
    // ack_model is where the rail may be, so a timeout with no request leaves
    // it alone. ack_expected is the sequencer's acknowledged VID, which such a
    // timeout sets to the safe VID of the cycle before.
    logic req_prev, ack_prev, booted_prev;
    logic [7:0] vid_prev, ack_model_prev, ack_expected, ack_expected_prev, safe_vid_prev;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_prev            <= 1'b0;
        ack_prev            <= 1'b1;
        vid_prev            <= BootVid;
        booted_prev         <= 1'b0;
        ack_model_prev      <= 8'h00;
        ack_expected_prev   <= 8'h00;
        safe_vid_prev       <= 8'h00;
        ack_seen_low[plane] <= 1'b0;
      end else begin
        req_prev       <= req;
        ack_prev       <= ack;
        vid_prev       <= vid;
        booted_prev    <= booted;
        ack_model_prev <= ack_model;
        ack_expected_prev <= ack_expected;
        safe_vid_prev <= safe_vid;
        if (req) ack_seen_low[plane] <= 1'b0;
        else if (!ack) ack_seen_low[plane] <= 1'b1;
      end
    end

    always_comb begin
      booted       = booted_prev;
      ack_model    = ack_model_prev;
      ack_expected = ack_expected_prev;
      if (req_prev && ack_prev) begin
        booted       = 1'b1;
        ack_model    = vid_prev;
        ack_expected = vid_prev;
      end else if (req_prev && !req) begin
        if (vid_prev < ack_model_prev) ack_model = vid_prev;
        if (vid_prev < ack_expected_prev) ack_expected = vid_prev;
      end else if (evt_vr_timeout[plane]) begin
        ack_expected = safe_vid_prev;
      end
    end

    // Lowest VID the regulator may be at: the request in flight counts
    // from the cycle it rises.
    assign volt_floor = (req && vid < ack_model) ? vid : ack_model;
    assign limit = booted ? ratio_at(safe_vid) : BootRatio;

    // The boot ratio is safe at any VID, so it bounds the limit from below.
    logic [7:0] volt_ratio, volt_limit;

    assign volt_ratio = ratio_at(volt_floor);
    assign volt_limit = (booted && volt_ratio > BootRatio) ? volt_ratio : BootRatio;

    // RATIO SAFETY
    // limit is the ceiling due one cycle after the safe VID, and the clamp
    // reaches m_clk_ratio two cycles after the ceiling register.
    logic [7:0] limit_prev1, limit_prev2, limit_prev3;

    always_ff @(posedge clk) begin
      limit_prev1 <= limit;
      limit_prev2 <= limit_prev1;
      limit_prev3 <= limit_prev2;
    end

    a_ceiling_value :
    assert property (rst_n && run >= 1 |-> ceiling == limit_prev1)
    else
      $error("plane %0d: ceiling %0d, table allows %0d at safe VID", plane, ceiling, limit_prev1);

    a_ceiling_top :
    assert property (plane_ceiling_top[plane] ==
        (ceiling >= plane_top_ratio[8*plane+:8] || state == StateFault))
    else
      $error(
          "plane %0d: top flag %0d with ceiling %0d, point 15 %0d, state %0d",
          plane,
          plane_ceiling_top[plane],
          ceiling,
          plane_top_ratio[8*plane+:8],
          state
      );

    a_boot_ceiling :
    assert property (!booted |-> ceiling == BootRatio)
    else $error("plane %0d: ceiling %0d before the boot handshake", plane, ceiling);

    a_safe_vid :
    assert property (safe_vid <= ack_vid &&
        (state == StateLowerClamp || state == StateLowerReq || safe_vid == ack_vid))
    else
      $error(
          "plane %0d: safe VID %0d, acknowledged %0d, state %0d", plane, safe_vid, ack_vid, state
      );

    a_ack_vid :
    assert property (ack_vid == ack_expected && plane_vid[8*plane+:8] == ack_expected)
    else $error("plane %0d: acknowledged VID %0d, expected %0d", plane, ack_vid, ack_expected);

    a_fault_flag :
    assert property (fault == (state == StateFault))
    else $error("plane %0d: fault flag %0d in state %0d", plane, fault, state);

    // REGULATOR HANDSHAKE
    a_vid_stable :
    assert property (m_vr_req[plane] |=> !m_vr_req[plane] || $stable(m_vr_vid[8*plane+:8]))
    else $error("plane %0d: m_vr_vid changed while m_vr_req was high", plane);

    // The VID goes out one cycle ahead of the request, which follows once the
    // synchronized acknowledge is low.
    a_vid_setup :
    assert property ($rose(
        m_vr_req[plane]
    ) |-> $stable(
        m_vr_vid[8*plane+:8]
    ) && $past(
        !m_vr_req[plane]
    ))
    else $error("plane %0d: m_vr_vid did not lead m_vr_req by a cycle", plane);

    a_vid_with_request :
    assert property (rst_n && run >= 1 && $changed(
        m_vr_vid[8*plane+:8]
    ) |-> !m_vr_req[plane] ##1 ($rose(
        m_vr_req[plane]
    ) || $past(
        vr_ack[plane]
    )))
    else $error("plane %0d: m_vr_vid changed without a request in the next cycle", plane);

    a_request_ack_low :
    assert property (rst_n && run >= 2 && $rose(m_vr_req[plane]) |-> $past(!vr_ack[plane]))
    else $error("plane %0d: request decided with the acknowledge high", plane);

    a_request_after_release :
    assert property ($rose(m_vr_req[plane]) |-> $past(ack_seen_low[plane] || !vr_ack[plane]))
    else $error("plane %0d: request before the acknowledge was seen low", plane);

    // A lowering is decided, with its target on m_vr_vid, only once the
    // ceiling has held long enough for the core check two samples back to
    // see it at m_clk_ratio. The request rises a cycle after the decision.
    logic lowering_start;

    assign lowering_start = req && !req_prev && booted && vid < ack_expected;

    logic [7:0] ceiling_back[1:5];  // ceiling one to five cycles back

    always_ff @(posedge clk) begin
      ceiling_back[1] <= ceiling;
      for (int back = 2; back <= 5; back++) ceiling_back[back] <= ceiling_back[back-1];
    end

    a_lowering_ceiling_held :
    assert property (lowering_start |-> ceiling_back[1] == ceiling_back[2] &&
        ceiling_back[1] == ceiling_back[3] && ceiling_back[1] == ceiling_back[4] &&
        ceiling_back[1] == ceiling_back[5])
    else $error("plane %0d: lowering request while the ceiling was moving", plane);

    // A request that can take the rail down goes out when its VID is put on
    // m_vr_vid, so a table accepted from then on is in flight.
    logic falls, in_flight, in_flight_reg;

    assign falls = run >= 1 && req && !req_prev && (!booted || vid < ack_model);
    assign in_flight = table_age == '0 || (in_flight_reg && vid == vid_prev);

    always_ff @(posedge clk) in_flight_reg <= rst_n && in_flight;

    a_done_events :
    assert property (evt_dvfs_raised[plane] || evt_dvfs_lowered[plane] |-> $past(
        m_vr_req[plane] && vr_ack[plane]
    ))
    else $error("plane %0d: raise or lowering event without a handshake", plane);

    a_timeout_event :
    assert property (evt_vr_timeout[plane] |-> fault)
    else $error("plane %0d: timeout event outside the fault state", plane);

    // WAIT LIMITS
    // A handshake phase counts from the edge of m_vr_req and the release
    // wait from its first cycle. The count before a request counts while a
    // request waits, holds while none does, and restarts while the
    // acknowledge is low and in the fault state. The need VID is looked up
    // here from the plane need, one cycle behind it as in the sequencer.
    logic [7:0] need_vid;
    logic [3:0] state_prev;
    logic setup_held, setup_held_reg, low_wait;
    logic phase_blocked, phase_expired, ack_expired;
    logic phase_expired_reg, ack_expired_reg;
    int unsigned phase_ticks, phase_ticks_reg, ack_ticks, ack_ticks_reg;

    // A setup cycle shows as a move of m_vr_vid with no request. One that
    // presents the VID already on m_vr_vid is not seen, which only makes the
    // count below shorter than the sequencer's.
    assign setup_held = (run >= 1 && !req && vid != vid_prev) || (setup_held_reg && state == state_prev);
    assign low_wait = !req && (state == StateBootWait || state == StateLowerClamp ||
        (state == StateIdle && (need_vid > ack_vid || setup_held)));

    assign phase_blocked = (req && !ack) || (!req && state == StateRelease && ack);
    assign phase_ticks = ((state == state_prev) ? phase_ticks_reg : 0) + tick;
    assign phase_expired = phase_blocked && phase_ticks >= wait_limit;

    assign ack_ticks = !ack ? 0 : low_wait ? ack_ticks_reg + tick : ack_ticks_reg;
    assign ack_expired = low_wait && ack && ack_ticks >= wait_limit;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        need_vid          <= BootVid;
        state_prev        <= StateBootWait;
        setup_held_reg    <= 1'b0;
        phase_ticks_reg   <= 0;
        ack_ticks_reg     <= 0;
        phase_expired_reg <= 1'b0;
        ack_expired_reg   <= 1'b0;
      end else begin
        need_vid          <= need_at(plane_need_ratio[8*plane+:8]);
        state_prev        <= state;
        setup_held_reg    <= setup_held && ack;
        phase_ticks_reg   <= phase_ticks;
        ack_ticks_reg     <= (ack_expired || state == StateFault) ? 0 : ack_ticks;
        phase_expired_reg <= phase_expired;
        ack_expired_reg   <= ack_expired;
      end
    end

    a_phase_limit :
    assert property (rst_n && phase_expired_reg |-> state == StateFault && !req && evt_vr_timeout[plane])
    else $error("plane %0d: handshake wait for the acknowledge outlasted DVFS_TIMEOUT", plane);

    a_low_ack_limit :
    assert property (rst_n && ack_expired_reg |-> state == StateFault && !req && evt_vr_timeout[plane])
    else $error("plane %0d: request held back by a high acknowledge beyond DVFS_TIMEOUT", plane);

    // CORES OF THE PLANE
    for (genvar member = 0; member < CoresPerPlane; member++) begin : g_core
      localparam int Core = plane * CoresPerPlane + member;

      logic [7:0] ratio, ratio_prev1, ratio_prev2, ratio_prev3;
      logic settled_prev1, settled_prev2, settled_prev3;

      assign ratio = m_clk_ratio[8*Core+:8];

      // RUNNING RATIO
      // Until it settles, a core may still run at any ratio presented since
      // it last settled. A core that has not settled since the table moved is
      // judged only when the rail goes down.
      logic [7:0] running, running_reg;
      logic stale, stale_reg;

      assign running = core_settled[Core] ? ratio : (running_reg > ratio) ? running_reg : ratio;
      assign stale   = table_age == '0 || (stale_reg && !(core_settled[Core] && table_age >= 3));

      always_ff @(posedge clk) begin
        running_reg <= rst_n ? running : 8'hFF;
        stale_reg   <= rst_n && stale;
      end

      a_running_at_voltage :
      assert property (rst_n && run >= 1 && (booted || req) && table_age >= 3 && !stale
          |-> running <= volt_limit)
      else
        $error(
            "core %0d: may run at %0d, above %0d allowed at VID %0d",
            Core,
            running,
            volt_limit,
            volt_floor
        );

      a_lowering_running :
      assert property (rst_n && falls && (!booted || !in_flight) |-> running <= volt_limit)
      else
        $error(
            "core %0d: rail lowered to VID %0d while it may run at %0d", Core, volt_floor, running
        );

      always_ff @(posedge clk) begin
        ratio_prev1   <= ratio;
        ratio_prev2   <= ratio_prev1;
        ratio_prev3   <= ratio_prev2;
        settled_prev1 <= core_settled[Core];
        settled_prev2 <= settled_prev1;
        settled_prev3 <= settled_prev2;
      end

      a_ratio_under_ceiling :
      assert property (rst_n && run >= ClampLatency + 1 |-> ratio <= limit_prev3)
      else
        $error("core %0d: ratio %0d above %0d allowed at the safe VID", Core, ratio, limit_prev3);

      a_ratio_at_voltage :
      assert property (rst_n && run >= 3 && table_age >= 3 |-> ratio <= volt_limit)
      else
        $error(
            "core %0d: ratio %0d above %0d allowed at VID %0d", Core, ratio, volt_limit, volt_floor
        );

      a_lowering_settled :
      assert property (lowering_start |-> settled_prev3 && ratio_prev3 <= ceiling_back[1])
      else
        $error(
            "core %0d: lowering request before the core settled under the ceiling %0d",
            Core,
            ceiling_back[1]
        );

      a_lowering_under_target :
      assert property (lowering_start && table_age >= 4 |-> ratio_prev3 <= ratio_at(vid))
      else
        $error("core %0d: lowering request before the core settled under %0d", Core, ratio_at(vid));
    end
  end

endmodule

bind kpu_dvfs kpu_dvfs_checker #(
    .NUM_CORES (NUM_CORES),
    .NUM_PLANES(NUM_PLANES)
) u_dvfs_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tick            (tick),
    .commit          (commit),
    .cfg_vf_vid      (cfg_vf_vid),
    .cfg_vf_ratio    (cfg_vf_ratio),
    .cfg_dvfs_timeout(cfg_dvfs_timeout),
    .plane_need_ratio(plane_need_ratio),
    .core_settled    (core_settled),
    .m_clk_ratio     (m_clk_ratio),
    .m_vr_vid        (m_vr_vid),
    .m_vr_req        (m_vr_req),
    .vr_ack          (vr_ack),
    .plane_ceiling   (plane_ceiling),
    .plane_ceiling_top(plane_ceiling_top),
    .plane_top_ratio (plane_top_ratio),
    .plane_vid       (plane_vid),
    .plane_state     (plane_state),
    .floor_ratio     (floor_ratio),
    .evt_vf_reject   (evt_vf_reject),
    .evt_vr_timeout  (evt_vr_timeout),
    .evt_dvfs_raised (evt_dvfs_raised),
    .evt_dvfs_lowered(evt_dvfs_lowered)
);
