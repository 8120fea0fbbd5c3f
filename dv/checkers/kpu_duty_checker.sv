// Assertions on one core's duty-cycle modulator.
module kpu_duty_checker #(
    parameter int START_SLOT = 0
) (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] duty,
    input logic [5:0] cfg_slot_cycles,
    input logic       core_clk_en,
    input logic [4:0] slot,
    input logic [4:0] cycle
);

  localparam bit [4:0] FirstSlot = 5'(START_SLOT % 32);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  logic [1:0] run;

  always_ff @(posedge clk) begin
    if (!rst_n) run <= '0;
    else if (run != '1) run <= run + 1'b1;
  end

  // EFFECTIVE SETTINGS
  logic [5:0] duty_eff;
  logic [5:0] slot_cycles;
  logic [4:0] slot_reversed;
  logic       slot_last;

  assign duty_eff = (duty > 6'd32) ? 6'd32 : duty;
  assign slot_cycles = (cfg_slot_cycles == 6'd0) ? 6'd1 :
      (cfg_slot_cycles > 6'd32) ? 6'd32 : cfg_slot_cycles;
  assign slot_reversed = {<<{slot}};
  assign slot_last = {1'b0, cycle} + 6'd1 >= slot_cycles;

  // HISTORY
  logic [5:0] duty_prev;
  logic [5:0] slot_cycles_prev;
  logic [4:0] slot_prev;
  logic [4:0] cycle_prev;

  always_ff @(posedge clk) begin
    duty_prev        <= duty_eff;
    slot_cycles_prev <= slot_cycles;
    slot_prev        <= slot;
    cycle_prev       <= cycle;
  end

  // RESET STATE
  a_reset_state :
  assert property (run == 0 |-> core_clk_en && slot == FirstSlot && cycle == 5'd0)
  else $error("modulator left reset at slot %0d cycle %0d enable %0b", slot, cycle, core_clk_en);

  // SLOT COUNTER
  a_cycle_in_slot :
  assert property (run >= 1 |-> {1'b0, cycle} < slot_cycles_prev)
  else $error("cycle %0d outside a slot of %0d cycles", cycle, slot_cycles_prev);

  a_slot_holds :
  assert property (!slot_last |=> slot == slot_prev && cycle == cycle_prev + 5'd1)
  else $error("slot %0d ended early", slot_prev);

  a_slot_ends :
  assert property (slot_last |=> slot == slot_prev + 5'd1 && cycle == 5'd0)
  else $error("slot %0d ran past its length", slot_prev);

  // ENABLE
  a_duty_zero :
  assert property (run >= 1 && duty_prev == 6'd0 |-> !core_clk_en)
  else $error("core_clk_en high with duty 0");

  a_duty_full :
  assert property (run >= 1 && duty_prev == 6'd32 |-> core_clk_en)
  else $error("core_clk_en low with full duty");

  a_enable_slot :
  assert property (run >= 1 |-> core_clk_en == ({1'b0, slot_reversed} < duty_prev))
  else $error("core_clk_en %0b wrong in slot %0d", core_clk_en, slot);

  // ENABLED CYCLES PER FRAME
  // A frame runs from one start of slot 0 to the next. It is counted only
  // while the duty and the slot length hold still across the whole frame.
  logic        frame_start;
  logic        frame_open;
  logic        frame_clean;
  logic [10:0] frame_count;
  logic        settings_held;
  logic [10:0] frame_expected;

  assign frame_start = slot == 5'd0 && cycle == 5'd0;
  assign settings_held = duty_eff == duty_prev && slot_cycles == slot_cycles_prev;
  assign frame_expected = 11'(duty_prev) * 11'(slot_cycles_prev);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open  <= 1'b0;
      frame_clean <= 1'b0;
      frame_count <= '0;
    end else if (frame_start) begin
      frame_open  <= 1'b1;
      frame_clean <= run >= 1 && settings_held;
      frame_count <= 11'(core_clk_en);
    end else begin
      frame_clean <= frame_clean && settings_held;
      frame_count <= frame_count + 11'(core_clk_en);
    end
  end

  a_frame_count :
  assert property (frame_start && frame_open && frame_clean && settings_held
      |-> frame_count == frame_expected)
  else $error("%0d enabled cycles in a frame, expected %0d", frame_count, frame_expected);

endmodule

bind kpu_duty kpu_duty_checker #(
    .START_SLOT(START_SLOT)
) u_duty_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .duty           (duty),
    .cfg_slot_cycles(cfg_slot_cycles),
    .core_clk_en    (core_clk_en),
    .slot           (slot_reg),
    .cycle          (cycle_reg)
);
