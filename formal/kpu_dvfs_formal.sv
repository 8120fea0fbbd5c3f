// Proof harness for the DVFS sequencer with two planes of two cores.
module kpu_dvfs_formal (
    input wire clk,
    input wire rst_n,
    input wire tick,
    input wire commit,

    input wire [127:0] cfg_vf_vid,
    input wire [127:0] cfg_vf_ratio,
    input wire [ 15:0] cfg_dvfs_hold,
    input wire [ 15:0] cfg_dvfs_timeout,
    input wire         sts_vr_timeout,

    input wire [15:0] plane_need_ratio,
    input wire [31:0] core_desired,
    input wire [ 3:0] core_settled,
    input wire [ 1:0] m_vr_ack
);

  localparam integer CORES = 4;
  localparam integer PLANES = 2;
  localparam integer POINTS = 16;
  localparam [7:0] BOOT_RATIO = 8'd8;
  localparam [7:0] RATIO_MAX = 8'hFF;

  genvar core;
  genvar plane;

  wire [31:0] m_clk_ratio;
  wire [15:0] m_vr_vid;
  wire [ 1:0] m_vr_req;
  wire [15:0] plane_ceiling;
  wire [15:0] plane_vid;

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
      .plane_vid       (plane_vid),
      .plane_state     (),
      .floor_ratio     (),
      .evt_vf_reject   (),
      .evt_vr_timeout  (),
      .evt_dvfs_raised (),
      .evt_dvfs_lowered()
  );

  wire [  1:0] vr_ack = dut.vr_ack;
  wire [127:0] table_vid = dut.table_vid;
  wire [127:0] table_ratio = dut.table_ratio;
  wire [  1:0] booted = {dut.g_plane[1].u_plane.booted_reg, dut.g_plane[0].u_plane.booted_reg};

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
  // 16, keep the lookups within reach of the solver. The table is committed
  // before the first request, so the running ratios can be judged against
  // one table.
  integer point;

  always @(*) begin
    if (m_vr_req != 2'b00 || booted != 2'b00) assume (!commit);
    for (point = 0; point < POINTS; point = point + 1) begin
      assume (cfg_vf_vid[8*point+:6] == 6'd0 && cfg_vf_ratio[8*point+4+:4] == 4'd0);
      if (point > 3) begin
        assume (cfg_vf_vid[8*point+:8] == cfg_vf_vid[24+:8]);
        assume (cfg_vf_ratio[8*point+:8] == cfg_vf_ratio[24+:8]);
      end
    end
  end
`endif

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
      reg  [7:0] running_reg;
      wire [7:0] running = core_settled[core] ? ratio :
          (running_reg > ratio) ? running_reg : ratio;

      always @(posedge clk) running_reg <= rst_n ? running : RATIO_MAX;
    end
  endgenerate

  // ACCEPTED TABLE AGE
  reg  [127:0] table_vid_prev;
  reg  [127:0] table_ratio_prev;
  reg  [  1:0] table_age_reg;
  wire         table_moved = rst_n_prev && (table_vid != table_vid_prev || table_ratio != table_ratio_prev);
  wire [  1:0] table_age = table_moved ? 2'd0 : table_age_reg;  // cycles since it changed, saturating

  always @(posedge clk) begin
    table_vid_prev   <= table_vid;
    table_ratio_prev <= table_ratio;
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
      wire [7:0] ack_vid = plane_vid[8*plane+:8];
      reg        req_prev;
      reg        ack_prev;
      reg  [7:0] vid_prev;

      always @(posedge clk) begin
        req_prev <= req;
        ack_prev <= vr_ack[plane];
        vid_prev <= vid;
      end

      // Lowest VID the regulator may sit at, counting a request in flight
      // from the cycle it rises. The boot ratio is safe at any VID.
      wire [7:0] volt_floor = (req && vid < ack_vid) ? vid : ack_vid;
      wire [7:0] volt_ratio = ratio_at(volt_floor);
      wire [7:0] volt_limit = (booted[plane] && volt_ratio > BOOT_RATIO) ? volt_ratio : BOOT_RATIO;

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
      always @(*) begin
        if (checking && run >= 3'd3 && table_age == 2'd3) begin
          assert (m_clk_ratio[8*(2*plane)+:8] <= volt_limit);
          assert (m_clk_ratio[8*(2*plane+1)+:8] <= volt_limit);
        end
        if (checking && (booted[plane] || req) && table_age == 2'd3) begin
          assert (g_core[2*plane].running <= volt_limit);
          assert (g_core[2*plane+1].running <= volt_limit);
        end
      end
`endif
    end
  endgenerate

endmodule
