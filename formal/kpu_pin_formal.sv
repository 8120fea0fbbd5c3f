// Proof harness for the PROCHOT_N drive: two pin units that differ only in their pad inputs.
module kpu_pin_formal (
    input wire clk,
    input wire rst_n,

    input wire prochot_n_a,
    input wire prochot_n_b,
    input wire vrhot_n_a,
    input wire vrhot_n_b,
    input wire pwrbrk_n_a,
    input wire pwrbrk_n_b,
    input wire therm_hot,

    input wire        cfg_prochot_in_en,
    input wire        cfg_prochot_out_en,
    input wire        cfg_prochot_force,
    input wire        cfg_vrhot_en,
    input wire [15:0] cfg_prochot_assert_width,
    input wire [15:0] cfg_prochot_deassert_width,
    input wire [15:0] cfg_vrhot_assert_width,
    input wire [15:0] cfg_vrhot_deassert_width,
    input wire [15:0] cfg_prochot_settle,
    input wire [15:0] cfg_brake_assert_width,
    input wire [15:0] cfg_brake_deassert_width
);

  wire oe_a;
  wire oe_b;

  // TWO COPIES
  kpu_pin #(
      .NUM_PLANES(1)
  ) dut_a (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .prochot_n_i               (prochot_n_a),
      .vrhot_n_i                 (vrhot_n_a),
      .pwrbrk_n_i                (pwrbrk_n_a),
      .therm_hot                 (therm_hot),
      .cfg_prochot_in_en         (cfg_prochot_in_en),
      .cfg_prochot_out_en        (cfg_prochot_out_en),
      .cfg_prochot_force         (cfg_prochot_force),
      .cfg_vrhot_en              (cfg_vrhot_en),
      .cfg_prochot_assert_width  (cfg_prochot_assert_width),
      .cfg_prochot_deassert_width(cfg_prochot_deassert_width),
      .cfg_vrhot_assert_width    (cfg_vrhot_assert_width),
      .cfg_vrhot_deassert_width  (cfg_vrhot_deassert_width),
      .cfg_prochot_settle        (cfg_prochot_settle),
      .cfg_brake_assert_width    (cfg_brake_assert_width),
      .cfg_brake_deassert_width  (cfg_brake_deassert_width),
      .prochot_n_oe              (oe_a),
      .prochot_ext               (),
      .prochot_drive             (),
      .prochot_blank             (),
      .vrhot                     (),
      .brake                     (),
      .evt_prochot_assert        (),
      .evt_prochot_release       (),
      .evt_drive_on              (),
      .evt_drive_off             (),
      .evt_vrhot_assert          (),
      .evt_vrhot_release         (),
      .evt_brake_assert          (),
      .evt_brake_release         ()
  );

  kpu_pin #(
      .NUM_PLANES(1)
  ) dut_b (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .prochot_n_i               (prochot_n_b),
      .vrhot_n_i                 (vrhot_n_b),
      .pwrbrk_n_i                (pwrbrk_n_b),
      .therm_hot                 (therm_hot),
      .cfg_prochot_in_en         (cfg_prochot_in_en),
      .cfg_prochot_out_en        (cfg_prochot_out_en),
      .cfg_prochot_force         (cfg_prochot_force),
      .cfg_vrhot_en              (cfg_vrhot_en),
      .cfg_prochot_assert_width  (cfg_prochot_assert_width),
      .cfg_prochot_deassert_width(cfg_prochot_deassert_width),
      .cfg_vrhot_assert_width    (cfg_vrhot_assert_width),
      .cfg_vrhot_deassert_width  (cfg_vrhot_deassert_width),
      .cfg_prochot_settle        (cfg_prochot_settle),
      .cfg_brake_assert_width    (cfg_brake_assert_width),
      .cfg_brake_deassert_width  (cfg_brake_deassert_width),
      .prochot_n_oe              (oe_b),
      .prochot_ext               (),
      .prochot_drive             (),
      .prochot_blank             (),
      .vrhot                     (),
      .brake                     (),
      .evt_prochot_assert        (),
      .evt_prochot_release       (),
      .evt_drive_on              (),
      .evt_drive_off             (),
      .evt_vrhot_assert          (),
      .evt_vrhot_release         (),
      .evt_brake_assert          (),
      .evt_brake_release         ()
  );

  // RESET IN THE FIRST CYCLE
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) if (first) assume (!rst_n);

  // DRIVE RULE
  reg rst_n_prev;
  reg request_prev;

  always @(posedge clk) begin
    rst_n_prev   <= rst_n;
    request_prev <= cfg_prochot_out_en && (therm_hot || cfg_prochot_force);
  end

  always @(*) begin
    if (!first) assert (oe_a == oe_b);
    if (!first && rst_n_prev) assert (oe_a == request_prev);
    if (!first && !rst_n_prev) assert (!oe_a);
  end

endmodule
