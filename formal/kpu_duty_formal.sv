// Proof harness for one duty-cycle modulator with slots of up to three cycles.
module kpu_duty_formal (
    input wire       clk,
    input wire       rst_n,
    input wire [5:0] duty,
    input wire [5:0] cfg_slot_cycles
);

  wire core_clk_en;

  kpu_duty #(
      .START_SLOT(31)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .duty           (duty),
      .cfg_slot_cycles(cfg_slot_cycles),
      .core_clk_en    (core_clk_en)
  );

  wire [4:0] slot = dut.slot_reg;
  wire [4:0] cycle = dut.cycle_reg;

  // RESET IN THE FIRST CYCLE
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (!rst_n);
    assume (cfg_slot_cycles <= 6'd3);
  end

  // EFFECTIVE SETTINGS
  wire [5:0] duty_limit = (duty > 6'd32) ? 6'd32 : duty;
  wire [5:0] slot_cycles = (cfg_slot_cycles == 6'd0) ? 6'd1 : cfg_slot_cycles;

  reg        rst_n_prev;
  reg  [5:0] duty_prev;
  reg  [5:0] slot_cycles_prev;

  always @(posedge clk) begin
    rst_n_prev       <= rst_n;
    duty_prev        <= duty_limit;
    slot_cycles_prev <= slot_cycles;
  end

  // ENABLED CYCLES PER FRAME
  // A frame runs from one start of slot 0 to the next and is counted only
  // while the duty and the slot length hold across all of it.
  wire       frame_start = slot == 5'd0 && cycle == 5'd0;
  wire       settings_held = duty_limit == duty_prev && slot_cycles == slot_cycles_prev;
  reg        frame_open;
  reg        frame_clean;
  reg  [7:0] frame_count;
  wire [7:0] frame_expected = duty_prev * slot_cycles_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_open  <= 1'b0;
      frame_clean <= 1'b0;
      frame_count <= 8'd0;
    end else if (frame_start) begin
      frame_open  <= 1'b1;
      frame_clean <= rst_n_prev && settings_held;
      frame_count <= {7'd0, core_clk_en};
    end else begin
      frame_clean <= frame_clean && settings_held;
      frame_count <= frame_count + {7'd0, core_clk_en};
    end
  end

  always @(*) begin
    if (rst_n && rst_n_prev && frame_start && frame_open && frame_clean && settings_held)
      assert (frame_count == frame_expected);
  end

endmodule
