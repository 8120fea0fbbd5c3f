// Accepted V-F table, loaded from the active copy after a commit when it is monotone.
module kpu_dvfs_table (
    input wire clk,
    input wire rst_n,
    input wire commit,

    // active copy of VF_POINT
    input wire [127:0] cfg_vf_vid,
    input wire [127:0] cfg_vf_ratio,

    // accepted table
    output wire [127:0] table_vid,
    output wire [127:0] table_ratio,
    output wire [  7:0] floor_ratio,
    output wire [  7:0] point15_ratio,
    output wire         evt_vf_reject
);

  `include "kpu_defs.vh"

  genvar point;

  // MONOTONE CHECK
  wire [VF_POINTS-2:0] vid_rises;
  wire [VF_POINTS-2:0] ratio_rises;

  generate
    for (point = 0; point < VF_POINTS - 1; point = point + 1) begin : g_step
      assign vid_rises[point] =
          cfg_vf_vid[(point+1)*VID_W+:VID_W] >= cfg_vf_vid[point*VID_W+:VID_W];
      assign ratio_rises[point] =
          cfg_vf_ratio[(point+1)*RATIO_W+:RATIO_W] >= cfg_vf_ratio[point*RATIO_W+:RATIO_W];
    end
  endgenerate

  wire                         monotone = (&vid_rises) && (&ratio_rises);

  // LOAD
  // The active copy changes at the end of the commit cycle, so the check
  // runs in the cycle after it.
  reg                          check_reg;
  reg  [  VF_POINTS*VID_W-1:0] vid_reg;
  reg  [VF_POINTS*RATIO_W-1:0] ratio_reg;
  reg                          reject_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg <= 1'b0;
      vid_reg    <= {VF_POINTS{BOOT_VID}};
      ratio_reg  <= {VF_POINTS{BOOT_RATIO}};
      reject_reg <= 1'b0;
    end else begin
      check_reg  <= commit;
      reject_reg <= check_reg && !monotone;
      if (check_reg && monotone) begin
        vid_reg   <= cfg_vf_vid;
        ratio_reg <= cfg_vf_ratio;
      end
    end
  end

  assign table_vid     = vid_reg;
  assign table_ratio   = ratio_reg;
  assign floor_ratio   = ratio_reg[RATIO_W-1:0];
  assign point15_ratio = ratio_reg[(VF_POINTS-1)*RATIO_W+:RATIO_W];
  assign evt_vf_reject = reject_reg;

endmodule
