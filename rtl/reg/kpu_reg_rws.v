// One shadowed register: APB writes the shadow, a commit loads the active copy.
module kpu_reg_rws #(
    parameter [31:0] MASK  = 32'hFFFF_FFFF,  // defined bits
    parameter [31:0] RESET = 32'h0000_0000
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write,
    input  wire [31:0] write_data,
    input  wire [31:0] write_mask,  // byte strobes, one per bit
    input  wire        commit,
    output wire [31:0] shadow,
    output wire [31:0] active
);

  `include "kpu_defs.vh"

  reg  [31:0] shadow_reg;
  reg  [31:0] active_reg;

  wire [31:0] field_mask = write_mask & MASK;

  // Bits outside MASK hold their reset value of 0 and drive nothing, so
  // synthesis removes their flops.
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= RESET & MASK;
      active_reg <= RESET & MASK;
    end else begin
      if (write) begin
        shadow_reg <= (write_data & field_mask) | (shadow_reg & ~field_mask);
      end
      if (commit) begin
        active_reg <= shadow_reg;
      end
    end
  end

  assign shadow = shadow_reg & MASK;
  assign active = active_reg & MASK;

endmodule
