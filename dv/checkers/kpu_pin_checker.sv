// Assertions for the PROCHOT_N and VRHOT_N pin unit.
module kpu_pin_checker #(
    parameter integer NUM_PLANES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  therm_hot,
    input logic                  cfg_prochot_in_en,
    input logic                  cfg_prochot_out_en,
    input logic                  cfg_prochot_force,
    input logic [NUM_PLANES-1:0] cfg_vrhot_en,
    input logic [          15:0] cfg_prochot_assert_width,
    input logic [          15:0] cfg_prochot_deassert_width,
    input logic [          15:0] cfg_vrhot_assert_width,
    input logic [          15:0] cfg_vrhot_deassert_width,
    input logic [          15:0] cfg_prochot_settle,

    input logic                  prochot_n_oe,
    input logic                  prochot_ext,
    input logic                  prochot_drive,
    input logic                  prochot_blank,
    input logic [NUM_PLANES-1:0] vrhot,
    input logic                  evt_prochot_assert,
    input logic                  evt_prochot_release,
    input logic                  evt_drive_on,
    input logic                  evt_drive_off,
    input logic [NUM_PLANES-1:0] evt_vrhot_assert,
    input logic [NUM_PLANES-1:0] evt_vrhot_release,

    // synchronized lines and filter states
    input logic                  prochot_n_sync,
    input logic [NUM_PLANES-1:0] vrhot_n_sync,
    input logic                  prochot_state,
    input logic [NUM_PLANES-1:0] vrhot_state
);

  // Only part of the shared header is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "kpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LINES = NUM_PLANES + 1;
  localparam integer PROCHOT_LINE = NUM_PLANES;
  localparam [WIDTH_W:0] COUNT_MAX = {(WIDTH_W + 1) {1'b1}};

  genvar line;

  function automatic [WIDTH_W:0] effective(input [WIDTH_W-1:0] width);
    effective = (width == '0) ? 1 : {1'b0, width};
  endfunction

  function automatic [WIDTH_W:0] increment(input [WIDTH_W:0] count);
    increment = (count == COUNT_MAX) ? COUNT_MAX : count + 1'b1;
  endfunction

  // PREVIOUS CYCLE
  // Checks compare the outputs with registered copies of the previous cycle.
  // The first cycle out of reset has no valid copy, so rst_n_prev sits in the
  // sampled antecedent rather than in disable iff, which is not sampled.
  wire                   drive_request = cfg_prochot_out_en && (therm_hot || cfg_prochot_force);
  wire                   prochot_hold = prochot_n_oe || prochot_blank;

  logic                  rst_n_prev;
  logic                  drive_request_prev;
  logic                  hold_prev;
  logic                  in_en_prev;
  logic [NUM_PLANES-1:0] vrhot_en_prev;
  logic [   WIDTH_W-1:0] settle_prev;
  logic                  oe_prev;
  logic                  blank_prev;
  logic                  ext_prev;
  logic [NUM_PLANES-1:0] vrhot_prev;
  logic [     WIDTH_W:0] blank_cycles;  // window cycles up to the previous one

  always_ff @(posedge clk) begin
    rst_n_prev         <= rst_n;
    drive_request_prev <= drive_request;
    hold_prev          <= prochot_hold;
    in_en_prev         <= cfg_prochot_in_en;
    vrhot_en_prev      <= cfg_vrhot_en;
    settle_prev        <= cfg_prochot_settle;
    oe_prev            <= prochot_n_oe;
    blank_prev         <= prochot_blank;
    ext_prev           <= prochot_ext;
    vrhot_prev         <= vrhot;
    blank_cycles       <= (rst_n && prochot_blank) ? increment(blank_cycles) : '0;
  end

  // RESET STATE
  a_reset :
  assert property (@(posedge clk) !rst_n |=>
      !prochot_n_oe && prochot_blank && prochot_ext && !prochot_state
      && vrhot == '0 && vrhot_state == '0
      && !evt_prochot_assert && !evt_prochot_release
      && !evt_drive_on && !evt_drive_off
      && evt_vrhot_assert == '0 && evt_vrhot_release == '0);

  // DRIVE
  a_drive_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && prochot_n_oe |-> drive_request_prev);
  a_drive_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && drive_request_prev |-> prochot_n_oe);
  a_drive_state :
  assert property (@(posedge clk) disable iff (!rst_n) prochot_drive == prochot_n_oe);

  // RELEASE BLANKING WINDOW
  a_window_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(prochot_blank && prochot_n_oe));
  a_window_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && oe_prev && !prochot_n_oe |-> prochot_blank == (settle_prev != '0));
  a_window_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && !blank_prev && prochot_blank |-> oe_prev && !prochot_n_oe);
  a_window_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && blank_prev && blank_cycles < {1'b0, settle_prev} |-> prochot_blank || prochot_n_oe);
  a_window_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && blank_prev && blank_cycles >= {1'b0, settle_prev} |-> !prochot_blank);

  // EXTERNAL STATES
  a_ext_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev |-> prochot_ext == (in_en_prev && (prochot_state || prochot_hold)));
  a_ext_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && in_en_prev && hold_prev |-> prochot_ext);
  a_ext_off :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_prev && !in_en_prev |-> !prochot_ext);
  a_vrhot_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev |-> vrhot == (vrhot_en_prev & vrhot_state));

  // EVENT PULSES
  a_evt_prochot_assert :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev |-> evt_prochot_assert == (prochot_ext && !ext_prev));
  a_evt_prochot_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev |-> evt_prochot_release == (!prochot_ext && ext_prev));
  a_evt_drive_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev |-> evt_drive_on == (prochot_n_oe && !oe_prev));
  a_evt_drive_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev |-> evt_drive_off == (!prochot_n_oe && oe_prev));
  a_evt_vrhot_assert :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev |-> evt_vrhot_assert == (vrhot & ~vrhot_prev));
  a_evt_vrhot_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev |-> evt_vrhot_release == (~vrhot & vrhot_prev));

  // DEGLITCH FILTERS
  // Line NUM_PLANES is PROCHOT_N, the lines below it are the VRHOT_N planes.
  wire [LINES-1:0] line_asserted = {~prochot_n_sync, ~vrhot_n_sync};
  wire [LINES-1:0] line_state = {prochot_state, vrhot_state};
  wire [LINES-1:0] line_hold = {prochot_hold, {NUM_PLANES{1'b0}}};

  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      wire [WIDTH_W-1:0] assert_width;
      wire [WIDTH_W-1:0] deassert_width;

      if (line == PROCHOT_LINE) begin : g_prochot
        assign assert_width   = cfg_prochot_assert_width;
        assign deassert_width = cfg_prochot_deassert_width;
      end else begin : g_vrhot
        assign assert_width   = cfg_vrhot_assert_width;
        assign deassert_width = cfg_vrhot_deassert_width;
      end

      logic             state_prev;
      logic             line_hold_prev;
      logic [WIDTH_W:0] need;  // width of the pending change, 0 taken as 1
      logic [WIDTH_W:0] run;  // unheld differing samples up to the previous one

      always_ff @(posedge clk) begin
        state_prev     <= line_state[line];
        line_hold_prev <= line_hold[line];
        need           <= effective(line_state[line] ? deassert_width : assert_width);
        if (!rst_n || line_hold[line] || line_asserted[line] == line_state[line]) begin
          run <= '0;
        end else if (line_state[line] != state_prev) begin
          run <= 1;
        end else begin
          run <= increment(run);
        end
      end

      a_flip :
      assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && run >= need |-> line_state[line] != state_prev);
      a_no_early_flip :
      assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && !line_hold_prev && run < need |-> line_state[line] == state_prev);
      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_prev && line_hold_prev |-> line_state[line]);
    end
  endgenerate

endmodule

bind kpu_pin kpu_pin_checker #(
    .NUM_PLANES(NUM_PLANES)
) u_pin_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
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
    .prochot_n_oe              (prochot_n_oe),
    .prochot_ext               (prochot_ext),
    .prochot_drive             (prochot_drive),
    .prochot_blank             (prochot_blank),
    .vrhot                     (vrhot),
    .evt_prochot_assert        (evt_prochot_assert),
    .evt_prochot_release       (evt_prochot_release),
    .evt_drive_on              (evt_drive_on),
    .evt_drive_off             (evt_drive_off),
    .evt_vrhot_assert          (evt_vrhot_assert),
    .evt_vrhot_release         (evt_vrhot_release),
    .prochot_n_sync            (prochot_n_sync),
    .vrhot_n_sync              (vrhot_n_sync),
    .prochot_state             (prochot_state),
    .vrhot_state               (vrhot_state)
);
