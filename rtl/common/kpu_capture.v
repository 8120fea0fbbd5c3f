// Toggle-qualified capture of an asynchronous code bundled with its toggle.
module kpu_capture #(
    parameter integer CODE_W = 10
) (
    clk,
    rst_n,
    code,
    toggle,
    sample,
    sampled,
    code_held
);

  `include "kpu_defs.vh"

  localparam integer PRIME_W = 2;
  localparam [PRIME_W-1:0] PRIME_DONE = 2'd3;  // synchronizers hold the pin level

  input wire clk;
  input wire rst_n;
  input wire [CODE_W-1:0] code;
  input wire toggle;
  output wire sample;
  output wire sampled;
  output wire [CODE_W-1:0] code_held;

  // PRIMING
  // The first synchronized toggle level after reset only loads the edge
  // detector, so a level already on the pin at reset is not a sample.
  reg [PRIME_W-1:0] prime_count_reg;
  wire capture_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      prime_count_reg <= {PRIME_W{1'b0}};
    end else if (prime_count_reg != PRIME_DONE) begin
      prime_count_reg <= prime_count_reg + 1'b1;
    end
  end

  assign capture_en = (prime_count_reg == PRIME_DONE);

  // TOGGLE SYNCHRONIZER
  wire toggle_sync;

  kpu_sync u_toggle_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (toggle),
      .q    (toggle_sync)
  );

  // EDGE DETECT AND CAPTURE
  reg toggle_seen_reg;
  reg sampled_reg;
  reg [CODE_W-1:0] code_reg;

  assign sample = capture_en && (toggle_sync != toggle_seen_reg);

  // The code is sampled straight from the pins. The sender holds it for six
  // cycles after the toggle, and the synchronized edge arrives in the third.
  always @(posedge clk) begin
    if (!rst_n) begin
      toggle_seen_reg <= 1'b0;
      sampled_reg <= 1'b0;
      code_reg <= {CODE_W{1'b0}};
    end else begin
      toggle_seen_reg <= toggle_sync;
      if (sample) begin
        sampled_reg <= 1'b1;
        code_reg <= code;
      end
    end
  end

  assign sampled   = sampled_reg;
  assign code_held = code_reg;

endmodule
