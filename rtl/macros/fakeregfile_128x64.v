// Behavioural model of the ASAP7 fakeregfile_128x64 register file, for simulation only.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  `include "kpu_defs.vh"

  localparam integer WORDS = 128;

  reg [63:0] mem_reg[0:WORDS-1];

  // WRITE
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ
  // The macro's view leaves a read of the word being written undefined, so
  // the model returns X there to expose any reliance on it.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && waddr_in == raddr_in) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= mem_reg[raddr_in];
      end
    end
  end

endmodule
