// Event-log RAM replaced by its write port and read data that holds any value.
module kpu_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge clk) rd_data_reg <= rd_data_reg;

  assign rd_data = rd_data_reg;

endmodule
