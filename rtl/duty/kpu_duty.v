// Duty-cycle modulator that enables one core's clock in bit-reversed slots of a frame.
module kpu_duty #(
    parameter integer START_SLOT = 0
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [5:0] duty,
    input  wire [5:0] cfg_slot_cycles,
    output wire       core_clk_en
);

  `include "kpu_defs.vh"

  localparam integer SLOT_INDEX_W = 5;  // 32 slots in a frame
  localparam [SLOT_INDEX_W-1:0] FIRST_SLOT = START_SLOT[SLOT_INDEX_W-1:0];
  localparam [SLOT_W-1:0] MAX_SLOT_CYCLES = 6'd32;

  reg  [SLOT_INDEX_W-1:0] slot_reg;
  reg  [SLOT_INDEX_W-1:0] cycle_reg;  // cycles of the slot before this one
  reg                     enable_reg;

  // SLOT LENGTH
  wire [      SLOT_W-1:0] slot_cycles;

  assign slot_cycles = (cfg_slot_cycles == {SLOT_W{1'b0}}) ? 6'd1 :
      (cfg_slot_cycles > MAX_SLOT_CYCLES) ? MAX_SLOT_CYCLES : cfg_slot_cycles;

  // SLOT COUNT
  wire [SLOT_W-1:0] cycle_run = {1'b0, cycle_reg} + 1'b1;
  wire slot_done = cycle_run >= slot_cycles;
  wire [SLOT_INDEX_W-1:0] slot_next = slot_done ? slot_reg + 1'b1 : slot_reg;
  wire [SLOT_INDEX_W-1:0] cycle_next = slot_done ? {SLOT_INDEX_W{1'b0}} : cycle_run[SLOT_INDEX_W-1:0];

  // SLOT ENABLE
  // A duty above 32 enables every slot, as 32 does.
  wire [SLOT_INDEX_W-1:0] slot_reversed = {
    slot_next[0], slot_next[1], slot_next[2], slot_next[3], slot_next[4]
  };
  wire enable_next = {1'b0, slot_reversed} < duty;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg   <= FIRST_SLOT;
      cycle_reg  <= {SLOT_INDEX_W{1'b0}};
      enable_reg <= 1'b1;
    end else begin
      slot_reg   <= slot_next;
      cycle_reg  <= cycle_next;
      enable_reg <= enable_next;
    end
  end

  assign core_clk_en = enable_reg;

endmodule
