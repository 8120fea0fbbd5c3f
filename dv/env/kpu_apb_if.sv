// APB4 master-side signals of the testbench.
interface kpu_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // Counts rising edges like tb_top's cycle, so that a value read right after
  // an edge names that edge.
  longint unsigned cycles = 0;

  always @(posedge clk) cycles <= cycles + 1;

  task automatic reset_master();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endtask
endinterface
