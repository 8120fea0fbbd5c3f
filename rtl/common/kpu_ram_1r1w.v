// RAM with one write port and one registered read port, in flops or ASAP7 register files.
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

  `include "kpu_defs.vh"

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_BITS_MAX = 4096;

  // MACRO GEOMETRY
  localparam integer MACRO_W = 64;
  localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam integer MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 7;
  localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;

  genvar row;
  genvar col;
  genvar bit_index;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops

      // FLOP ARRAY
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macro

      // PADDING TO WHOLE MACRO WORDS
      wire [COLS*MACRO_W-1:0] wdata_pad;
      wire [COLS*MACRO_W-1:0] wmask_pad;

      for (bit_index = 0; bit_index < COLS * MACRO_W; bit_index = bit_index + 1) begin : g_pad
        if (bit_index < WIDTH) begin : g_used
          assign wdata_pad[bit_index] = wr_data[bit_index];
          assign wmask_pad[bit_index] = 1'b1;
        end else begin : g_spare
          assign wdata_pad[bit_index] = 1'b0;
          assign wmask_pad[bit_index] = 1'b0;
        end
      end

      // ADDRESS SPLIT
      wire [ADDR_W+MACRO_ADDR_W-1:0] wr_addr_ext = {{MACRO_ADDR_W{1'b0}}, wr_addr};
      wire [ADDR_W+MACRO_ADDR_W-1:0] rd_addr_ext = {{MACRO_ADDR_W{1'b0}}, rd_addr};
      wire [ADDR_W+MACRO_ADDR_W-1:0] wr_row = wr_addr_ext >> MACRO_ADDR_W;
      wire [ADDR_W+MACRO_ADDR_W-1:0] rd_row = rd_addr_ext >> MACRO_ADDR_W;

      reg [ROWS-1:0] rd_row_sel_reg;  // one-hot row of the last read
      wire [ROWS*COLS*MACRO_W-1:0] row_data;

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr_en = wr_en && (wr_row == row);
        wire row_rd_en = rd_en && (rd_row == row);

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_sel_reg[row] <= (rd_row == row);
          end
        end

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          // The spare columns of the last macro are never read.
          /* verilator lint_off UNUSEDSIGNAL */
          wire [MACRO_W-1:0] macro_rdata;
          /* verilator lint_on UNUSEDSIGNAL */

          if (MACRO_DEPTH == 64) begin : g_64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .wen_in   (row_wr_en),
                .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
                .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
                .wdata_in (wdata_pad[col*MACRO_W+:MACRO_W]),
                .wmask_in (wmask_pad[col*MACRO_W+:MACRO_W]),
                .rdata_out(macro_rdata)
            );
          end else begin : g_128
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .wen_in   (row_wr_en),
                .raddr_in (rd_addr_ext[MACRO_ADDR_W-1:0]),
                .waddr_in (wr_addr_ext[MACRO_ADDR_W-1:0]),
                .wdata_in (wdata_pad[col*MACRO_W+:MACRO_W]),
                .wmask_in (wmask_pad[col*MACRO_W+:MACRO_W]),
                .rdata_out(macro_rdata)
            );
          end

          assign row_data[(row*COLS+col)*MACRO_W+:MACRO_W] =
              macro_rdata & {MACRO_W{rd_row_sel_reg[row]}};
        end
      end

      // READ ROW SELECT
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_merge
        wire [ROWS-1:0] row_bits;

        for (row = 0; row < ROWS; row = row + 1) begin : g_bit_row
          assign row_bits[row] = row_data[row*COLS*MACRO_W+bit_index];
        end

        assign rd_data[bit_index] = |row_bits;
      end

    end
  endgenerate

endmodule
