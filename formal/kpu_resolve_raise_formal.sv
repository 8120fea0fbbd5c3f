// Proof harness for the raise rule on a four-bit value with a three-bit dwell count.
module kpu_resolve_raise_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       enable,
    input wire [3:0] target,
    input wire [3:0] hyst,
    input wire [2:0] dwell_last,
    input wire [3:0] desired_reset
);

  // DESIRED REGISTER, AS IN THE RESOLVER SLICE
  reg  [3:0] desired;
  wire [3:0] desired_next;

  kpu_resolve_raise #(
      .VALUE_W(4),
      .COUNT_W(3)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .target      (target),
      .desired     (desired),
      .hyst        (hyst),
      .dwell_last  (dwell_last),
      .desired_next(desired_next)
  );

  always @(posedge clk) desired <= rst_n ? desired_next : desired_reset;

  // RESET IN THE FIRST CYCLE
  // The stage enable rises once after reset and stays high.
  reg first = 1'b1;
  reg rst_n_prev;
  reg enable_prev;

  always @(posedge clk) begin
    first       <= 1'b0;
    rst_n_prev  <= rst_n;
    enable_prev <= enable;
  end

  always @(*) begin
    if (first) assume (!rst_n);
    if (!first && rst_n && rst_n_prev && enable_prev) assume (enable);
  end

  // QUALIFYING STREAK
  // Qualifying cycles up to this one while D holds, and the lowest target
  // among them.
  reg  [3:0] desired_prev;
  reg  [3:0] target_prev;
  reg  [3:0] streak_prev;
  reg  [3:0] lowest_prev;
  reg  [3:0] dwell_prev;

  wire [3:0] rise = target - desired;
  wire       qualify = enable && target > desired && (rise >= hyst || target == 4'hF);
  wire       continues = rst_n_prev && desired == desired_prev && streak_prev != 4'd0;
  wire [3:0] streak = qualify ? (continues ? streak_prev + 4'd1 : 4'd1) : 4'd0;
  wire [3:0] lowest = (continues && lowest_prev < target) ? lowest_prev : target;
  wire [3:0] dwell = {1'b0, dwell_last} + 4'd1;

  always @(posedge clk) begin
    desired_prev <= desired;
    target_prev  <= target;
    streak_prev  <= rst_n ? streak : 4'd0;
    lowest_prev  <= lowest;
    dwell_prev   <= dwell;
  end

  // RAISE RULE
  reg enabled_prev;
  reg lower_prev;

  always @(posedge clk) begin
    enabled_prev <= rst_n && enable;
    lower_prev   <= enable && target < desired;
  end

  wire checking = rst_n && rst_n_prev;

  always @(*) begin
    if (checking && lower_prev) assert (desired == target_prev);
    if (checking && !lower_prev && streak_prev < dwell_prev) assert (desired <= desired_prev);
    if (checking && streak_prev >= dwell_prev) assert (desired == lowest_prev);
    if (checking && !enabled_prev) assert (desired == desired_prev);
  end

endmodule
