// PROCHOT_N, VRHOT_N and PWRBRK_N pins with synchronizers, deglitch filters, drive and release blanking.
module kpu_pin #(
    parameter integer NUM_PLANES = 8
) (
    input wire clk,
    input wire rst_n,

    // pads and thermal request
    input wire                  prochot_n_i,
    input wire [NUM_PLANES-1:0] vrhot_n_i,
    input wire                  pwrbrk_n_i,
    input wire                  therm_hot,

    // active configuration
    input wire                  cfg_prochot_in_en,
    input wire                  cfg_prochot_out_en,
    input wire                  cfg_prochot_force,
    input wire [NUM_PLANES-1:0] cfg_vrhot_en,
    input wire [          15:0] cfg_prochot_assert_width,
    input wire [          15:0] cfg_prochot_deassert_width,
    input wire [          15:0] cfg_vrhot_assert_width,
    input wire [          15:0] cfg_vrhot_deassert_width,
    input wire [          15:0] cfg_prochot_settle,
    input wire [          15:0] cfg_brake_assert_width,
    input wire [          15:0] cfg_brake_deassert_width,

    // pad drive and filtered states
    output wire                  prochot_n_oe,
    output wire                  prochot_ext,
    output wire                  prochot_drive,
    output wire                  prochot_blank,
    output wire [NUM_PLANES-1:0] vrhot,
    output wire                  brake,

    // event pulses
    output wire                  evt_prochot_assert,
    output wire                  evt_prochot_release,
    output wire                  evt_drive_on,
    output wire                  evt_drive_off,
    output wire [NUM_PLANES-1:0] evt_vrhot_assert,
    output wire [NUM_PLANES-1:0] evt_vrhot_release,
    output wire                  evt_brake_assert,
    output wire                  evt_brake_release
);

  `include "kpu_defs.vh"

  localparam [WIDTH_W-1:0] WINDOW_START = 1;  // count in the first window cycle

  genvar plane;

  // SYNCHRONIZERS
  wire                  prochot_n_sync;
  wire [NUM_PLANES-1:0] vrhot_n_sync;
  wire                  pwrbrk_n_sync;

  kpu_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_prochot_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (prochot_n_i),
      .q    (prochot_n_sync)
  );

  kpu_sync #(
      .WIDTH      (NUM_PLANES),
      .RESET_VALUE({NUM_PLANES{1'b1}})
  ) u_vrhot_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (vrhot_n_i),
      .q    (vrhot_n_sync)
  );

  kpu_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_pwrbrk_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pwrbrk_n_i),
      .q    (pwrbrk_n_sync)
  );

  // DRIVE
  reg                prochot_n_oe_reg;
  wire               prochot_n_oe_next = cfg_prochot_out_en & (therm_hot | cfg_prochot_force);
  wire               drive_fall = prochot_n_oe_reg & ~prochot_n_oe_next;

  // RELEASE BLANKING WINDOW
  reg                blank_reg;
  reg  [WIDTH_W-1:0] blank_count_reg;  // window cycles so far, this one included
  reg                blank_next;
  reg  [WIDTH_W-1:0] blank_count_next;
  wire               settle_none = cfg_prochot_settle == {WIDTH_W{1'b0}};
  wire               settle_done = blank_count_reg >= cfg_prochot_settle;

  always @* begin
    blank_next       = blank_reg;
    blank_count_next = blank_count_reg;
    if (prochot_n_oe_next) begin
      blank_next       = 1'b0;
      blank_count_next = {WIDTH_W{1'b0}};
    end else if (drive_fall) begin
      blank_next       = ~settle_none;
      blank_count_next = settle_none ? {WIDTH_W{1'b0}} : WINDOW_START;
    end else if (blank_reg) begin
      if (settle_done) begin
        blank_next       = 1'b0;
        blank_count_next = {WIDTH_W{1'b0}};
      end else begin
        blank_count_next = blank_count_reg + 1'b1;
      end
    end
  end

  // PROCHOT_N FILTER
  // The own drive and its window load the filter as asserted, so the line
  // level seen after the window needs the full deassert width to release.
  wire prochot_line = ~prochot_n_sync;
  wire prochot_hold = prochot_n_oe_reg | blank_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-but-set-net"
  wire prochot_state;  // read by the checker
  `pragma diagnostic pop
  /* verilator lint_on UNUSEDSIGNAL */
  wire prochot_state_next;

  kpu_filter #(
      .COUNT_W(WIDTH_W)
  ) u_prochot_filter (
      .clk               (clk),
      .rst_n             (rst_n),
      .line_asserted     (prochot_line),
      .hold              (prochot_hold),
      .cfg_assert_width  (cfg_prochot_assert_width),
      .cfg_deassert_width(cfg_prochot_deassert_width),
      .state             (prochot_state),
      .state_next        (prochot_state_next)
  );

  // VRHOT_N FILTERS
  wire [NUM_PLANES-1:0] vrhot_line = ~vrhot_n_sync;
  /* verilator lint_off UNUSEDSIGNAL */
  `pragma diagnostic push
  `pragma diagnostic ignore="-Wunused-but-set-net"
  wire [NUM_PLANES-1:0] vrhot_state;  // read by the checker
  `pragma diagnostic pop
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_PLANES-1:0] vrhot_state_next;

  generate
    for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_vrhot
      kpu_filter #(
          .COUNT_W(WIDTH_W)
      ) u_vrhot_filter (
          .clk               (clk),
          .rst_n             (rst_n),
          .line_asserted     (vrhot_line[plane]),
          .hold              (1'b0),
          .cfg_assert_width  (cfg_vrhot_assert_width),
          .cfg_deassert_width(cfg_vrhot_deassert_width),
          .state             (vrhot_state[plane]),
          .state_next        (vrhot_state_next[plane])
      );
    end
  endgenerate

  // PWRBRK_N FILTER
  wire brake_line = ~pwrbrk_n_sync;
  wire brake_state;
  wire brake_state_next;

  kpu_filter #(
      .COUNT_W(WIDTH_W)
  ) u_brake_filter (
      .clk               (clk),
      .rst_n             (rst_n),
      .line_asserted     (brake_line),
      .hold              (1'b0),
      .cfg_assert_width  (cfg_brake_assert_width),
      .cfg_deassert_width(cfg_brake_deassert_width),
      .state             (brake_state),
      .state_next        (brake_state_next)
  );

  // OUTPUT STATES AND EVENTS
  reg prochot_ext_reg;
  reg [NUM_PLANES-1:0] vrhot_reg;
  reg evt_prochot_assert_reg;
  reg evt_prochot_release_reg;
  reg evt_drive_on_reg;
  reg evt_drive_off_reg;
  reg [NUM_PLANES-1:0] evt_vrhot_assert_reg;
  reg [NUM_PLANES-1:0] evt_vrhot_release_reg;
  reg evt_brake_assert_reg;
  reg evt_brake_release_reg;

  wire prochot_ext_next = cfg_prochot_in_en & (prochot_state_next | prochot_n_oe_next | blank_next);
  wire [NUM_PLANES-1:0] vrhot_next = cfg_vrhot_en & vrhot_state_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      prochot_n_oe_reg        <= 1'b0;
      blank_reg               <= 1'b1;
      blank_count_reg         <= WINDOW_START;
      // Reset starts the window in input-only mode, so the external state
      // comes out of reset asserted and no assert event follows reset.
      prochot_ext_reg         <= 1'b1;
      vrhot_reg               <= {NUM_PLANES{1'b0}};
      evt_prochot_assert_reg  <= 1'b0;
      evt_prochot_release_reg <= 1'b0;
      evt_drive_on_reg        <= 1'b0;
      evt_drive_off_reg       <= 1'b0;
      evt_vrhot_assert_reg    <= {NUM_PLANES{1'b0}};
      evt_vrhot_release_reg   <= {NUM_PLANES{1'b0}};
      evt_brake_assert_reg    <= 1'b0;
      evt_brake_release_reg   <= 1'b0;
    end else begin
      prochot_n_oe_reg        <= prochot_n_oe_next;
      blank_reg               <= blank_next;
      blank_count_reg         <= blank_count_next;
      prochot_ext_reg         <= prochot_ext_next;
      vrhot_reg               <= vrhot_next;
      evt_prochot_assert_reg  <= prochot_ext_next & ~prochot_ext_reg;
      evt_prochot_release_reg <= ~prochot_ext_next & prochot_ext_reg;
      evt_drive_on_reg        <= prochot_n_oe_next & ~prochot_n_oe_reg;
      evt_drive_off_reg       <= drive_fall;
      evt_vrhot_assert_reg    <= vrhot_next & ~vrhot_reg;
      evt_vrhot_release_reg   <= ~vrhot_next & vrhot_reg;
      evt_brake_assert_reg    <= brake_state_next & ~brake_state;
      evt_brake_release_reg   <= ~brake_state_next & brake_state;
    end
  end

  assign prochot_n_oe        = prochot_n_oe_reg;
  assign prochot_ext         = prochot_ext_reg;
  assign prochot_drive       = prochot_n_oe_reg;
  assign prochot_blank       = blank_reg;
  assign vrhot               = vrhot_reg;
  assign evt_prochot_assert  = evt_prochot_assert_reg;
  assign evt_prochot_release = evt_prochot_release_reg;
  assign evt_drive_on        = evt_drive_on_reg;
  assign evt_drive_off       = evt_drive_off_reg;
  assign evt_vrhot_assert    = evt_vrhot_assert_reg;
  assign evt_vrhot_release   = evt_vrhot_release_reg;
  assign brake               = brake_state;
  assign evt_brake_assert    = evt_brake_assert_reg;
  assign evt_brake_release   = evt_brake_release_reg;

endmodule
