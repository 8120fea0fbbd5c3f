// Shadowed registers of the current limiter and its peak cap.
module kpu_reg_icc #(
    parameter integer NUM_PLANES = 8
) (
    input wire clk,
    input wire rst_n,

    // register writes
    input wire        wr_en,
    input wire [15:0] wr_addr,
    input wire [31:0] wr_data,
    input wire [31:0] wr_mask,
    input wire        commit,

    // shadow copies for reads
    output wire [31:0] cap_current_shadow,
    output wire [31:0] icc_ctrl_shadow,
    output wire [31:0] icc_peak_shadow,
    output wire [31:0] icc_sustained_shadow,
    output wire [31:0] icc_stale_shadow,
    output wire [31:0] gain_current_shadow,
    output wire [31:0] icc_loop_shadow,

    // resolver
    output wire [7:0] cfg_current_ratio,
    output wire [5:0] cfg_current_duty,

    // current limiter
    output wire [NUM_PLANES-1:0] cfg_icc_en,
    output wire [           3:0] cfg_icc_shift,
    output wire                  cfg_icc_loop_en,
    output wire [           9:0] cfg_icc_limit,
    output wire [           9:0] cfg_icc_hyst,
    output wire [           9:0] cfg_icc_sustained,
    output wire [          15:0] cfg_icc_stale,
    output wire [          15:0] cfg_icc_kp,
    output wire [          15:0] cfg_icc_ki,
    output wire [           7:0] cfg_icc_backoff
);

  `include "kpu_defs.vh"

  // FIELD MASKS
  localparam [31:0] RATIO_FIELD = (32'h1 << RATIO_W) - 32'h1;
  localparam [31:0] DUTY_FIELD = (32'h1 << DUTY_W) - 32'h1;
  localparam [31:0] IMON_FIELD = (32'h1 << IMON_W) - 32'h1;
  localparam [31:0] STALE_FIELD = (32'h1 << STALE_W) - 32'h1;
  localparam [31:0] SHIFT_FIELD = (32'h1 << ICC_SHIFT_W) - 32'h1;
  localparam [31:0] PLANE_FIELD = (32'h1 << NUM_PLANES) - 32'h1;

  localparam [31:0] CAP_MASK = (DUTY_FIELD << CAP_DUTY_LSB) | RATIO_FIELD;
  localparam [31:0] ICC_CTRL_MASK = (32'h1 << ICC_LOOP_EN_BIT) | (SHIFT_FIELD << ICC_SHIFT_LSB) |
      (PLANE_FIELD << ICC_EN_LSB);
  localparam [31:0] ICC_PEAK_MASK = (IMON_FIELD << ICC_HYST_LSB) | IMON_FIELD;
  localparam [31:0] IMON_MASK = IMON_FIELD;
  localparam [31:0] STALE_MASK = STALE_FIELD;
  localparam [31:0] BACKOFF_MASK = RATIO_FIELD;
  localparam [31:0] WORD_MASK = 32'hFFFF_FFFF;

  // REGISTER RESET VALUES
  localparam [31:0] CAP_CURRENT_RESET = ({{(32 - DUTY_W) {1'b0}}, RST_CURRENT_DUTY} << CAP_DUTY_LSB) |
      {{(32 - RATIO_W) {1'b0}}, RST_CURRENT_RATIO};
  localparam [31:0] ICC_CTRL_RESET = {{(32 - ICC_SHIFT_W) {1'b0}}, RST_ICC_SHIFT} << ICC_SHIFT_LSB;
  localparam [31:0] ICC_PEAK_RESET = ({{(32 - IMON_W) {1'b0}}, RST_ICC_HYST} << ICC_HYST_LSB) |
      {{(32 - IMON_W) {1'b0}}, RST_ICC_LIMIT};
  localparam [31:0] ICC_SUSTAINED_RESET = {{(32 - IMON_W) {1'b0}}, RST_ICC_SUSTAINED};
  localparam [31:0] ICC_STALE_RESET = {{(32 - STALE_W) {1'b0}}, RST_ICC_STALE};
  localparam [31:0] ICC_LOOP_RESET = {{(32 - RATIO_W) {1'b0}}, RST_ICC_BACKOFF};

  // ACTIVE COPIES
  // Only the defined fields of each active word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cap_current_active;
  wire [31:0] icc_ctrl_active;
  wire [31:0] icc_peak_active;
  wire [31:0] icc_sustained_active;
  wire [31:0] icc_stale_active;
  wire [31:0] gain_current_active;
  wire [31:0] icc_loop_active;
  /* verilator lint_on UNUSEDSIGNAL */

  // SHADOWED REGISTERS
  kpu_reg_rws #(
      .MASK (CAP_MASK),
      .RESET(CAP_CURRENT_RESET)
  ) u_cap_current (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_CAP_CURRENT),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (cap_current_shadow),
      .active    (cap_current_active)
  );

  // SHIFT CLAMP
  wire [ICC_SHIFT_W-1:0] shift_written = wr_data[ICC_SHIFT_LSB+:ICC_SHIFT_W];
  wire [ICC_SHIFT_W-1:0] shift_stored =
      (shift_written < ICC_SHIFT_MIN) ? ICC_SHIFT_MIN :
      (shift_written > ICC_SHIFT_MAX) ? ICC_SHIFT_MAX : shift_written;
  wire [31:0] icc_ctrl_write_data = {
    wr_data[31:ICC_SHIFT_LSB+ICC_SHIFT_W], shift_stored, wr_data[ICC_SHIFT_LSB-1:0]
  };

  kpu_reg_rws #(
      .MASK (ICC_CTRL_MASK),
      .RESET(ICC_CTRL_RESET)
  ) u_icc_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_ICC_CTRL),
      .write_data(icc_ctrl_write_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (icc_ctrl_shadow),
      .active    (icc_ctrl_active)
  );

  kpu_reg_rws #(
      .MASK (ICC_PEAK_MASK),
      .RESET(ICC_PEAK_RESET)
  ) u_icc_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_ICC_PEAK),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (icc_peak_shadow),
      .active    (icc_peak_active)
  );

  kpu_reg_rws #(
      .MASK (IMON_MASK),
      .RESET(ICC_SUSTAINED_RESET)
  ) u_icc_sustained (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_ICC_SUSTAINED),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (icc_sustained_shadow),
      .active    (icc_sustained_active)
  );

  kpu_reg_rws #(
      .MASK (STALE_MASK),
      .RESET(ICC_STALE_RESET)
  ) u_icc_stale (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_ICC_STALE),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (icc_stale_shadow),
      .active    (icc_stale_active)
  );

  kpu_reg_rws #(
      .MASK (WORD_MASK),
      .RESET(32'h0)
  ) u_gain_current (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_GAIN_CURRENT),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (gain_current_shadow),
      .active    (gain_current_active)
  );

  kpu_reg_rws #(
      .MASK (BACKOFF_MASK),
      .RESET(ICC_LOOP_RESET)
  ) u_icc_loop (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (wr_en && wr_addr == ADDR_ICC_LOOP),
      .write_data(wr_data),
      .write_mask(wr_mask),
      .commit    (commit),
      .shadow    (icc_loop_shadow),
      .active    (icc_loop_active)
  );

  // RESOLVER
  assign cfg_current_ratio = cap_current_active[0+:RATIO_W];
  assign cfg_current_duty = cap_current_active[CAP_DUTY_LSB+:DUTY_W];

  // CURRENT LIMITER
  assign cfg_icc_en = icc_ctrl_active[ICC_EN_LSB+:NUM_PLANES];
  assign cfg_icc_shift = icc_ctrl_active[ICC_SHIFT_LSB+:ICC_SHIFT_W];
  assign cfg_icc_loop_en = icc_ctrl_active[ICC_LOOP_EN_BIT];
  assign cfg_icc_limit = icc_peak_active[0+:IMON_W];
  assign cfg_icc_hyst = icc_peak_active[ICC_HYST_LSB+:IMON_W];
  assign cfg_icc_sustained = icc_sustained_active[0+:IMON_W];
  assign cfg_icc_stale = icc_stale_active[0+:STALE_W];
  assign cfg_icc_kp = gain_current_active[0+:GAIN_W];
  assign cfg_icc_ki = gain_current_active[ICC_KI_LSB+:GAIN_W];
  assign cfg_icc_backoff = icc_loop_active[0+:RATIO_W];

endmodule
