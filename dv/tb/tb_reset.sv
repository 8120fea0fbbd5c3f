// Reset of kpu_top from unknown state, checked at the control outputs.
`timescale 1ns / 1ps

module tb_reset;

  // BUILD
`ifdef KPU_SMALL
  localparam integer NUM_CORES = 16;
  localparam integer NUM_PLANES = 2;
  localparam integer NUM_SENSORS = 8;
`else
  localparam integer NUM_CORES = 128;
  localparam integer NUM_PLANES = 8;
  localparam integer NUM_SENSORS = 64;
`endif
  localparam real CLK_HALF_NS = 1.176;  // 425 MHz

  // Every output is driven from a register with a synchronous reset, so it
  // holds its reset value from the first edge with rst_n low.
  localparam integer RESET_LATENCY = 1;
  localparam integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 2000;

  localparam logic [7:0] BOOT_RATIO = 8'd8;
  localparam logic [7:0] BOOT_VID = 8'h40;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned edges = 0;

  always #(CLK_HALF_NS) clk = ~clk;
  always @(posedge clk) edges <= edges + 1;

  // INPUTS
  // Quiet pins, a settled regulator and a clock generator that follows at
  // once. The bus is idle except for the reads below.
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic [15:0] paddr = '0;

  wire                      prochot_n_i = 1'b1;
  wire                      pwrbrk_n_i = 1'b1;
  wire [NUM_PLANES-1:0]     m_vr_ack = '0;
  wire [NUM_PLANES-1:0]     vrhot_n_i = '1;
  wire [NUM_SENSORS*10-1:0] sensor_code = '0;
  wire [NUM_SENSORS-1:0]    sensor_toggle = '0;
  wire [NUM_CORES*6-1:0]    droop_margin = '1;
  wire [NUM_CORES*16-1:0]   activity = '0;
  wire [NUM_CORES-1:0]      m_clk_ack = '1;

  // OUTPUTS
  wire [31:0]             prdata;
  wire                    pready;
  wire                    pslverr;
  wire                    irq;
  wire                    prochot_n_oe;
  wire                    thermtrip_n;
  wire [NUM_PLANES*8-1:0] m_vr_vid;
  wire [NUM_PLANES-1:0]   m_vr_req;
  wire [NUM_CORES*8-1:0]  m_clk_ratio;
  wire [NUM_CORES-1:0]    core_clk_en;
  wire [NUM_CORES-1:0]    core_skip;

  // DUT
`ifdef KPU_NETLIST
  kpu_top dut (
`else
  kpu_top #(
      .NUM_CORES  (NUM_CORES),
      .NUM_PLANES (NUM_PLANES),
      .NUM_SENSORS(NUM_SENSORS)
  ) dut (
`endif
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (32'd0),
      .s_apb_pstrb  (4'd0),
      .s_apb_pprot  (3'd0),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .irq          (irq),
      .prochot_n_i  (prochot_n_i),
      .prochot_n_oe (prochot_n_oe),
      .pwrbrk_n_i   (pwrbrk_n_i),
      .thermtrip_n  (thermtrip_n),
      .m_vr_vid     (m_vr_vid),
      .m_vr_req     (m_vr_req),
      .m_vr_ack     (m_vr_ack),
      .vrhot_n_i    (vrhot_n_i),
      .sensor_code  (sensor_code),
      .sensor_toggle(sensor_toggle),
      .droop_margin (droop_margin),
      .activity     (activity),
      .m_clk_ratio  (m_clk_ratio),
      .m_clk_ack    (m_clk_ack),
      .core_clk_en  (core_clk_en),
      .core_skip    (core_skip)
  );

  // CHECKS
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("FAIL: edge %0d: %s", edges, message);
  endfunction

  function automatic bit controls_known();
    return !$isunknown({prochot_n_oe, thermtrip_n, m_vr_req, m_vr_vid, m_clk_ratio, core_clk_en,
                        core_skip, irq, pready, pslverr});
  endfunction

  function automatic void check_reset_values();
    checks++;
    if (!controls_known()) begin
      fail("a control output is unknown during reset");
      return;
    end
    if (prochot_n_oe !== 1'b0) fail("prochot_n_oe is not 0");
    if (thermtrip_n !== 1'b1) fail("thermtrip_n is not 1");
    if (m_vr_req !== '0) fail($sformatf("m_vr_req is 0x%0h, not 0", m_vr_req));
    if (m_vr_vid !== {NUM_PLANES{BOOT_VID}}) fail("m_vr_vid is not the boot VID on every plane");
    if (m_clk_ratio !== {NUM_CORES{BOOT_RATIO}}) fail("m_clk_ratio is not the boot ratio on every core");
    if (core_clk_en !== '1) fail("a core_clk_en bit is not 1");
    if (core_skip !== '0) fail("a core_skip bit is not 0");
    if (irq !== 1'b0) fail("irq is not 0");
    if (pready !== 1'b0) fail("s_apb_pready is not 0 while rst_n is low");
    if (pslverr !== 1'b0) fail("s_apb_pslverr is not 0");
  endfunction

  // One APB read with the bus's own timing, so that pready and pslverr move.
  task automatic apb_read(input logic [15:0] address);
    @(negedge clk);
    psel = 1'b1;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (pready !== 1'b1 && edges < RESET_CYCLES + RUN_CYCLES);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // MAIN
  // Outputs are sampled at the falling edge, half a cycle after the rising
  // edge that set them.
  initial begin
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (edges >= RESET_LATENCY) check_reset_values();
    end
    rst_n = 1'b1;

    fork
      begin
        apb_read(16'h0008);
        apb_read(16'hfffc);
      end
      repeat (RUN_CYCLES) begin
        @(negedge clk);
        checks++;
        if (!controls_known()) fail("a control output is unknown after reset");
      end
    join

    $display("CHECKS %0d ERRORS %0d", checks, errors);
    if (errors == 0 && checks == RESET_CYCLES - RESET_LATENCY + 1 + RUN_CYCLES) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
