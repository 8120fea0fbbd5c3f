// DVFS sequencer that moves each plane's regulator along the accepted V-F table and caps its cores.
module kpu_dvfs #(
    parameter integer NUM_CORES  = 128,
    parameter integer NUM_PLANES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire tick,
    input wire commit,

    // active configuration
    input wire [127:0] cfg_vf_vid,
    input wire [127:0] cfg_vf_ratio,
    input wire [ 15:0] cfg_dvfs_hold,
    input wire [ 15:0] cfg_dvfs_timeout,
    input wire         sts_vr_timeout,

    // resolver
    input wire [NUM_PLANES*8-1:0] plane_need_ratio,
    input wire [   NUM_CORES-1:0] core_settled,
    input wire [ NUM_CORES*8-1:0] m_clk_ratio,

    // regulators, one per plane
    output wire [NUM_PLANES*8-1:0] m_vr_vid,
    output wire [  NUM_PLANES-1:0] m_vr_req,
    input  wire [  NUM_PLANES-1:0] m_vr_ack,

    output wire [NUM_PLANES*8-1:0] plane_ceiling,
    output wire [NUM_PLANES-1:0] plane_ceiling_top,
    output wire [NUM_PLANES*8-1:0] plane_top_ratio,
    output wire [NUM_PLANES*8-1:0] plane_vid,
    output wire [NUM_PLANES*32-1:0] plane_state,
    output wire [7:0] floor_ratio,
    output wire [7:0] point15_ratio,

    // events
    output wire                  evt_vf_reject,
    output wire [NUM_PLANES-1:0] evt_vr_timeout,
    output wire [NUM_PLANES-1:0] evt_dvfs_raised,
    output wire [NUM_PLANES-1:0] evt_dvfs_lowered
);

  `include "kpu_defs.vh"

  localparam integer CORES_PER_PLANE = NUM_CORES / NUM_PLANES;
  localparam integer PLANE_STATE_W = 32;

  genvar plane;

  // ACKNOWLEDGE SYNCHRONIZER
  // Resets to 1, so a high acknowledge left over from before reset is never
  // taken for the answer to the boot request.
  wire [NUM_PLANES-1:0] vr_ack;

  kpu_sync #(
      .WIDTH      (NUM_PLANES),
      .RESET_VALUE({NUM_PLANES{1'b1}})
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (m_vr_ack),
      .q    (vr_ack)
  );

  // ACCEPTED TABLE
  wire [  VF_POINTS*VID_W-1:0] table_vid;
  wire [VF_POINTS*RATIO_W-1:0] table_ratio;

  kpu_dvfs_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit       (commit),
      .cfg_vf_vid   (cfg_vf_vid),
      .cfg_vf_ratio (cfg_vf_ratio),
      .table_vid    (table_vid),
      .table_ratio  (table_ratio),
      .floor_ratio  (floor_ratio),
      .point15_ratio(point15_ratio),
      .evt_vf_reject(evt_vf_reject)
  );

  // PLANE SEQUENCERS
  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_plane
      localparam integer FIRST_CORE = plane * CORES_PER_PLANE;

      kpu_dvfs_plane #(
          .CORES(CORES_PER_PLANE)
      ) u_plane (
          .clk             (clk),
          .rst_n           (rst_n),
          .tick            (tick),
          .table_vid       (table_vid),
          .table_ratio     (table_ratio),
          .cfg_dvfs_hold   (cfg_dvfs_hold),
          .cfg_dvfs_timeout(cfg_dvfs_timeout),
          .sts_vr_timeout  (sts_vr_timeout),
          .need_ratio      (plane_need_ratio[plane*RATIO_W+:RATIO_W]),
          .core_settled    (core_settled[FIRST_CORE+:CORES_PER_PLANE]),
          .m_clk_ratio     (m_clk_ratio[FIRST_CORE*RATIO_W+:CORES_PER_PLANE*RATIO_W]),
          .m_vr_vid        (m_vr_vid[plane*VID_W+:VID_W]),
          .m_vr_req        (m_vr_req[plane]),
          .vr_ack          (vr_ack[plane]),
          .ceiling         (plane_ceiling[plane*RATIO_W+:RATIO_W]),
          .ceiling_top     (plane_ceiling_top[plane]),
          .top_ratio       (plane_top_ratio[plane*RATIO_W+:RATIO_W]),
          .ack_vid         (plane_vid[plane*VID_W+:VID_W]),
          .plane_state     (plane_state[plane*PLANE_STATE_W+:PLANE_STATE_W]),
          .evt_vr_timeout  (evt_vr_timeout[plane]),
          .evt_raised      (evt_dvfs_raised[plane]),
          .evt_lowered     (evt_dvfs_lowered[plane])
      );
    end
  endgenerate

endmodule
