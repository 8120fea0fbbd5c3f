// Proof harness for the DVFS sequencer with two planes of two cores.
module kpu_dvfs_formal #(
    parameter integer PLANES = 2
) (
    input wire clk,
    input wire rst_n,
    input wire tick,
    input wire commit,

    input wire [127:0] cfg_vf_vid,
    input wire [127:0] cfg_vf_ratio,
    input wire [ 15:0] cfg_dvfs_hold,
    input wire [ 15:0] cfg_dvfs_timeout,
    input wire         sts_vr_timeout,

    input wire [ 8*PLANES-1:0] plane_need_ratio,
    input wire [16*PLANES-1:0] core_desired,
    input wire [ 2*PLANES-1:0] core_settled,
    input wire [   PLANES-1:0] m_vr_ack
);

  localparam integer CORES = 2 * PLANES;
  localparam integer POINTS = 16;
  localparam [7:0] BOOT_RATIO = 8'd8;
  localparam [7:0] RATIO_MAX = 8'hFF;

  genvar core;
  genvar plane;
  genvar member;

  wire [16*PLANES-1:0] m_clk_ratio;
  wire [ 8*PLANES-1:0] m_vr_vid;
  wire [   PLANES-1:0] m_vr_req;
  wire [ 8*PLANES-1:0] plane_ceiling;
  wire [ 8*PLANES-1:0] plane_vid;

  kpu_dvfs #(
      .NUM_CORES (CORES),
      .NUM_PLANES(PLANES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .commit          (commit),
      .cfg_vf_vid      (cfg_vf_vid),
      .cfg_vf_ratio    (cfg_vf_ratio),
      .cfg_dvfs_hold   (cfg_dvfs_hold),
      .cfg_dvfs_timeout(cfg_dvfs_timeout),
      .sts_vr_timeout  (sts_vr_timeout),
      .plane_need_ratio(plane_need_ratio),
      .core_settled    (core_settled),
      .m_clk_ratio     (m_clk_ratio),
      .m_vr_vid        (m_vr_vid),
      .m_vr_req        (m_vr_req),
      .m_vr_ack        (m_vr_ack),
      .plane_ceiling   (plane_ceiling),
      .plane_ceiling_top(),
      .plane_top_ratio (),
      .plane_vid       (plane_vid),
      .plane_state     (),
      .floor_ratio     (),
      .point15_ratio   (),
      .evt_vf_reject   (),
      .evt_vr_timeout  (),
      .evt_dvfs_raised (),
      .evt_dvfs_lowered()
  );

  // RESET IN THE FIRST CYCLE
  reg       first = 1'b1;
  reg       rst_n_prev;
  reg [2:0] run;  // cycles since reset, saturating

  always @(posedge clk) begin
    first      <= 1'b0;
    rst_n_prev <= rst_n;
    if (!rst_n) run <= 3'd0;
    else if (run != 3'd7) run <= run + 3'd1;
  end

  always @(*) if (first) assume (!rst_n);

`ifdef CHECK_RATIO
  // SMALL V-F TABLES
  // Tables of four distinct points, VIDs on a grid of 0x40 and ratios below
  // 16, keep the lookups within reach of the solver. A commit may come in
  // any cycle.
  integer point;

  always @(*) begin
    for (point = 0; point < POINTS; point = point + 1) begin
      assume (cfg_vf_vid[8*point+:6] == 6'd0 && cfg_vf_ratio[8*point+4+:4] == 4'd0);
      if (point > 3) begin
        assume (cfg_vf_vid[8*point+:8] == cfg_vf_vid[24+:8]);
        assume (cfg_vf_ratio[8*point+:8] == cfg_vf_ratio[24+:8]);
      end
    end
  end
`endif

  // ACKNOWLEDGE SYNCHRONIZER MODEL
  reg [PLANES-1:0] ack_meta;
  reg [PLANES-1:0] vr_ack;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_meta <= {PLANES{1'b1}};
      vr_ack   <= {PLANES{1'b1}};
    end else begin
      ack_meta <= m_vr_ack;
      vr_ack   <= ack_meta;
    end
  end

  // ACCEPTED TABLE
  // A commit is checked in the next cycle, and a monotone table is loaded
  // at its end. table_moved marks the first cycle of a different table.
  wire    [127:0] table_vid = dut.table_vid;
  wire    [127:0] table_ratio = dut.table_ratio;
  reg             check_pending;
  reg             monotone;
  reg             table_moved;
  integer         step;

  always @(*) begin
    monotone = 1'b1;
    for (step = 1; step < POINTS; step = step + 1) begin
      if (cfg_vf_vid[8*step+:8] < cfg_vf_vid[8*(step-1)+:8]) monotone = 1'b0;
      if (cfg_vf_ratio[8*step+:8] < cfg_vf_ratio[8*(step-1)+:8]) monotone = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_pending <= 1'b0;
      table_moved   <= 1'b0;
    end else begin
      check_pending <= commit;
      table_moved   <= check_pending && monotone &&
          (cfg_vf_vid != table_vid || cfg_vf_ratio != table_ratio);
    end
  end

  // RESOLVER CLAMP MODEL
  // The ceiling is registered at the resolver input and applied with the
  // desired ratio one stage later. D holds at the boot ratio for the two
  // cycles after reset, and a core reports settled only once its ratio has
  // held for four samples.
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      reg  [7:0] ceiling_in;
      reg  [7:0] ratio;
      reg  [7:0] ratio_prev1;
      reg  [7:0] ratio_prev2;
      reg  [7:0] ratio_prev3;
      wire [7:0] desired = (run < 3'd2) ? BOOT_RATIO : core_desired[8*core+:8];

      always @(posedge clk) begin
        if (!rst_n) begin
          ceiling_in <= RATIO_MAX;
          ratio      <= BOOT_RATIO;
        end else begin
          ceiling_in <= plane_ceiling[8*(core/2)+:8];
          ratio      <= (desired < ceiling_in) ? desired : ceiling_in;
        end
        ratio_prev1 <= ratio;
        ratio_prev2 <= ratio_prev1;
        ratio_prev3 <= ratio_prev2;
      end

      always @(*) begin
        if (core_settled[core]) begin
          assume (run >= 3'd3);
          assume (ratio == ratio_prev1 && ratio == ratio_prev2 && ratio == ratio_prev3);
        end
      end

      assign m_clk_ratio[8*core+:8] = ratio;

      // Until the generator settles, the core may still run at any ratio
      // presented since it last settled, or at any ratio after reset.
      reg [7:0] running_reg;
      wire [7:0] running = core_settled[core] ? ratio : (running_reg > ratio) ? running_reg : ratio;

      always @(posedge clk) running_reg <= rst_n ? running : RATIO_MAX;
    end
  endgenerate

`ifdef CHECK_RATIO
  // The accepted table keeps the form of the committed ones.
  always @(*) begin
    if (!first) begin
      for (point = 0; point < POINTS; point = point + 1) begin
        assert (table_vid[8*point+:6] == 6'd0 && table_ratio[8*point+4+:4] == 4'd0);
        if (point > 3) begin
          assert (table_vid[8*point+:8] == table_vid[24+:8]);
          assert (table_ratio[8*point+:8] == table_ratio[24+:8]);
        end
        if (point > 0) begin
          assert (table_vid[8*point+:8] >= table_vid[8*(point-1)+:8]);
          assert (table_ratio[8*point+:8] >= table_ratio[8*(point-1)+:8]);
        end
      end
    end
  end
`endif

  // ACCEPTED TABLE AGE
  reg [1:0] table_age_reg;
  wire [1:0] table_age = table_moved ? 2'd0 : table_age_reg;  // cycles since it changed, saturating

  always @(posedge clk) begin
    if (!rst_n) table_age_reg <= 2'd3;
    else if (table_moved) table_age_reg <= 2'd1;
    else if (table_age_reg != 2'd3) table_age_reg <= table_age_reg + 2'd1;
  end

  // Ratio of the highest accepted point at or below vid, or the boot ratio.
  function [7:0] ratio_at;
    input [7:0] vid;
    integer point;
    begin
      ratio_at = BOOT_RATIO;
      for (point = 0; point < POINTS; point = point + 1) begin
        if (table_vid[8*point+:8] <= vid) ratio_at = table_ratio[8*point+:8];
      end
    end
  endfunction

  // PER PLANE
  generate
    for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_plane
      wire       req = m_vr_req[plane];
      wire [7:0] vid = m_vr_vid[8*plane+:8];
      reg        req_prev;
      reg        ack_prev;
      reg  [7:0] vid_prev;

      always @(posedge clk) begin
        req_prev <= rst_n && req;
        ack_prev <= vr_ack[plane];
        vid_prev <= vid;
      end

      // HANDSHAKE MODEL
      // An acknowledge seen with the request high completes the handshake.
      // A request that drops without one timed out and keeps the lower VID.
      reg booted_reg;
      reg [7:0] ack_vid_reg;
      wire done = req_prev && ack_prev;
      wire booted = booted_reg || done;
      wire [7:0] ack_vid = done ? vid_prev :
          (req_prev && !req && vid_prev < ack_vid_reg) ? vid_prev : ack_vid_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          booted_reg  <= 1'b0;
          ack_vid_reg <= 8'h00;
        end else begin
          booted_reg  <= booted;
          ack_vid_reg <= ack_vid;
        end
      end

      // Lowest VID the regulator may sit at, counting a request in flight
      // from the cycle it rises. The boot ratio is safe at any VID.
      wire [7:0] volt_floor = (req && vid < ack_vid) ? vid : ack_vid;
      wire [7:0] volt_ratio = ratio_at(volt_floor);
      wire [7:0] volt_limit = (booted && volt_ratio > BOOT_RATIO) ? volt_ratio : BOOT_RATIO;

      wire       checking = rst_n && rst_n_prev;

`ifdef CHECK_HANDSHAKE
      // The regulator raises its acknowledge only to answer a request, but
      // may hold it high from before reset.
      reg ack_pin_prev;

      always @(posedge clk) ack_pin_prev <= m_vr_ack[plane];

      always @(*) if (!first && m_vr_ack[plane] && !ack_pin_prev) assume (req);

      always @(*) begin
        if (checking && req && !req_prev) assert (!ack_prev && !vr_ack[plane]);
        if (checking && req && req_prev) assert (vid == vid_prev);
      end
`endif

`ifdef CHECK_VID_LEAD
      always @(*) begin
        if (checking && req && !req_prev) assert (vid == vid_prev);
      end
`endif

`ifdef CHECK_RATIO
      // A request that can take the rail down: the boot request, whose start
      // is unknown, or one below the acknowledged VID. It goes out when its
      // VID is put on m_vr_vid, so a table accepted from then on is in flight.
      // The boot request is judged against the boot ratio, whatever the table.
      wire falls = checking && req && !req_prev && (!booted || vid < ack_vid);
      reg  in_flight_reg;
      wire in_flight = table_moved || (in_flight_reg && vid == vid_prev);

      always @(posedge clk) in_flight_reg <= rst_n && in_flight;

      // SEQUENCER INVARIANTS
      // Each holds in every reachable state, so the induction step may
      // assume them on the cycles before the one it checks.
      localparam [2:0] BOOT_WAIT = 3'd0;
      localparam [2:0] BOOT_REQ = 3'd1;
      localparam [2:0] IDLE = 3'd2;
      localparam [2:0] RAISE = 3'd3;
      localparam [2:0] LOWER_CLAMP = 3'd4;
      localparam [2:0] LOWER_REQ = 3'd5;

      wire [2:0] state = dut.g_plane[plane].u_plane.state_reg;
      wire       setup = dut.g_plane[plane].u_plane.setup_reg;
      wire [7:0] safe_vid = dut.g_plane[plane].u_plane.safe_vid_reg;
      wire [7:0] target_vid = dut.g_plane[plane].u_plane.target_vid_reg;
      wire [7:0] ceiling = plane_ceiling[8*plane+:8];
      wire       lowering = state == LOWER_CLAMP || state == LOWER_REQ;
      wire       lowering_out = state == LOWER_REQ || (state == LOWER_CLAMP && setup);

      // A wait for a low acknowledge that runs out in the lowering clamp sets
      // the acknowledged VID to the target with no handshake, while the rail
      // may still be at the old VID and a core that never settles may still
      // run above the target's ratio. The rail checks below cannot hold
      // through that, so the proof leaves the clamp's timeout out. Timeouts
      // in the boot wait and in idle keep the acknowledged VID and stay in.
      always @(*) begin
        if (!first && state == LOWER_CLAMP) assume (!dut.g_plane[plane].u_plane.wait_up);
      end

      always @(*) begin
        if (!first) begin
          assert (vr_ack[plane] == dut.vr_ack[plane]);
          assert (ack_meta[plane] == dut.u_ack_sync.meta_reg[plane]);
          assert (check_pending == dut.u_table.check_reg);
          assert (booted == dut.g_plane[plane].u_plane.booted_reg);
          assert (ack_vid == plane_vid[8*plane+:8]);
          assert (req == (state == BOOT_REQ || state == RAISE || state == LOWER_REQ));
          if (setup) assert (state == BOOT_WAIT || state == IDLE || state == LOWER_CLAMP);
          if (!booted) assert (ack_vid == 8'h00 && ceiling == BOOT_RATIO);
          if (!booted) assert (state != IDLE && !lowering && state != RAISE);
          if (state == BOOT_WAIT || state == BOOT_REQ) assert (!booted);
          if (!lowering_out) assert (vid >= ack_vid);
          if (lowering) assert (safe_vid == target_vid && target_vid < ack_vid);
          else assert (safe_vid == ack_vid);
          if (lowering_out) assert (vid == target_vid);
        end
      end

      for (member = 0; member < 2; member = member + 1) begin : g_member
        localparam integer CORE = 2 * plane + member;

        wire [7:0] ratio = m_clk_ratio[8*CORE+:8];
        wire [7:0] running = g_core[CORE].running;

        // A table that lowers the ratio at the present VID is met by the clamp
        // at once, but a core that has not settled since may still run at its
        // old ratio until it does.
        reg stale_reg;
        wire stale = table_moved || (stale_reg && !(core_settled[CORE] && table_age == 2'd3));

        always @(posedge clk) stale_reg <= rst_n ? stale : 1'b0;

        // A lowering or boot request that has gone out holds its cores at or
        // below the ceiling, which is steady until the table moves.
        wire [7:0] ceiling_in = g_core[CORE].ceiling_in;

        always @(*) begin
          if (!first && rst_n_prev &&
              ((lowering_out && (!in_flight || !stale)) || (state == BOOT_WAIT && setup))) begin
            assert (ceiling_in == ceiling);
            assert (ratio <= ceiling);
            assert (running <= ceiling);
          end
        end

        always @(*) begin
          if (checking && run >= 3'd3 && table_age == 2'd3) assert (ratio <= volt_limit);
          if (checking && (booted || req) && table_age == 2'd3 && !stale)
            assert (running <= volt_limit);
          if (falls && (!booted || !in_flight)) assert (running <= volt_limit);
        end
      end
`endif
    end
  endgenerate

endmodule
