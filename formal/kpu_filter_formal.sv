// Proof harness for the deglitch filter at a three-bit count.
module kpu_filter_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       line_asserted,
    input wire       hold,
    input wire [2:0] cfg_assert_width,
    input wire [2:0] cfg_deassert_width
);

  wire state;
  wire state_next;

  kpu_filter #(
      .COUNT_W(3)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .line_asserted     (line_asserted),
      .hold              (hold),
      .cfg_assert_width  (cfg_assert_width),
      .cfg_deassert_width(cfg_deassert_width),
      .state             (state),
      .state_next        (state_next)
  );

  // RESET IN THE FIRST CYCLE
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) if (first) assume (!rst_n);

  // CONSECUTIVE DIFFERING SAMPLES
  // The streak counts unheld samples that differ from an unchanged state,
  // this one included. It saturates well above the widest width.
  reg        rst_n_prev;
  reg        state_prev;
  reg        hold_prev;
  reg  [3:0] streak_prev;
  reg  [3:0] need_prev;

  wire       continues = rst_n_prev && state == state_prev && streak_prev != 4'd0;
  wire [3:0] streak_run = (streak_prev == 4'd15) ? 4'd15 : streak_prev + 4'd1;
  wire [3:0] streak = (line_asserted != state && !hold) ? (continues ? streak_run : 4'd1) : 4'd0;
  wire [2:0] width = state ? cfg_deassert_width : cfg_assert_width;
  wire [3:0] need = (width == 3'd0) ? 4'd1 : {1'b0, width};

  always @(posedge clk) begin
    rst_n_prev  <= rst_n;
    state_prev  <= state;
    hold_prev   <= hold;
    streak_prev <= rst_n ? streak : 4'd0;
    need_prev   <= need;
  end

  // FLIP RULE
  wire checking = rst_n && rst_n_prev;

  always @(*) begin
    if (checking && !hold_prev && streak_prev < need_prev) assert (state == state_prev);
    if (checking && !hold_prev && streak_prev >= need_prev) assert (state != state_prev);
    if (checking && hold_prev) assert (state);
    if (!rst_n_prev && !first) assert (!state);
  end

endmodule
