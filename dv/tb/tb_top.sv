// Top-level testbench of the PCU.
`timescale 1ns / 1ps

module tb_top;
  import kpu_tb_pkg::*;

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

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #(CLK_HALF_NS) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  kpu_apb_if apb (.clk(clk));

  wire                      irq;
  wire                      prochot_n_i;
  wire                      prochot_n_oe;
  wire                      pwrbrk_n_i;
  wire                      thermtrip_n;
  wire [NUM_PLANES*8-1:0]   m_vr_vid;
  wire [NUM_PLANES-1:0]     m_vr_req;
  wire [NUM_PLANES-1:0]     m_vr_ack;
  wire [NUM_PLANES-1:0]     vrhot_n_i;
  wire [NUM_SENSORS*10-1:0] sensor_code;
  wire [NUM_SENSORS-1:0]    sensor_toggle;
  wire [NUM_CORES*6-1:0]    droop_margin;
  wire [NUM_CORES*16-1:0]   activity;
  wire [NUM_CORES*8-1:0]    m_clk_ratio;
  wire [NUM_CORES-1:0]      m_clk_ack;
  wire [NUM_CORES-1:0]      core_clk_en;
  wire [NUM_CORES-1:0]      core_skip;
  wire [NUM_PLANES*10-1:0]  vr_imon;
  wire [NUM_PLANES-1:0]     vr_imon_toggle;

  // DUT
  // A synthesized netlist has its build fixed and takes no parameters.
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
      .s_apb_psel   (apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite (apb.pwrite),
      .s_apb_paddr  (apb.paddr),
      .s_apb_pwdata (apb.pwdata),
      .s_apb_pstrb  (apb.pstrb),
      .s_apb_pprot  (apb.pprot),
      .s_apb_prdata (apb.prdata),
      .s_apb_pready (apb.pready),
      .s_apb_pslverr(apb.pslverr),
      .irq          (irq),
      .prochot_n_i  (prochot_n_i),
      .prochot_n_oe (prochot_n_oe),
      .pwrbrk_n_i   (pwrbrk_n_i),
      .thermtrip_n  (thermtrip_n),
      .m_vr_vid     (m_vr_vid),
      .m_vr_req     (m_vr_req),
      .m_vr_ack     (m_vr_ack),
      .vrhot_n_i    (vrhot_n_i),
      .vr_imon      (vr_imon),
      .vr_imon_toggle(vr_imon_toggle),
      .sensor_code  (sensor_code),
      .sensor_toggle(sensor_toggle),
      .droop_margin (droop_margin),
      .activity     (activity),
      .m_clk_ratio  (m_clk_ratio),
      .m_clk_ack    (m_clk_ack),
      .core_clk_en  (core_clk_en),
      .core_skip    (core_skip)
  );

  // PLANT MODELS
  kpu_prochot_model u_prochot (
      .clk   (clk),
      .dut_oe(prochot_n_oe),
      .line_n(prochot_n_i)
  );

  kpu_pwrbrk_model u_pwrbrk (
      .clk   (clk),
      .line_n(pwrbrk_n_i)
  );

  kpu_sensor_model #(
      .NUM_SENSORS(NUM_SENSORS),
      .NUM_PLANES (NUM_PLANES)
  ) u_sensors (
      .clk          (clk),
      .sensor_code  (sensor_code),
      .sensor_toggle(sensor_toggle)
  );

  kpu_vr_model #(
      .NUM_PLANES(NUM_PLANES)
  ) u_vr (
      .clk      (clk),
      .m_vr_vid (m_vr_vid),
      .m_vr_req (m_vr_req),
      .m_vr_ack (m_vr_ack),
      .vrhot_n_i(vrhot_n_i)
  );

  kpu_clkgen_model #(
      .NUM_CORES(NUM_CORES)
  ) u_clkgen (
      .clk        (clk),
      .m_clk_ratio(m_clk_ratio),
      .m_clk_ack  (m_clk_ack),
      .core_clk_en(core_clk_en),
      .core_skip  (core_skip)
  );

  kpu_droop_model #(
      .NUM_CORES(NUM_CORES)
  ) u_droop (
      .clk         (clk),
      .droop_margin(droop_margin)
  );

  kpu_workload_model #(
      .NUM_CORES(NUM_CORES)
  ) u_workload (
      .clk     (clk),
      .activity(activity)
  );

  // COMMON TASKS
  apb_driver apb_drv;
  kpu_regmodel regs;

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reg_write(input bit [15:0] addr, input bit [31:0] data);
    bit err;
    apb_drv.write(addr, data, 4'hF, err);
    tb_check(!err, $sformatf("write 0x%04h answered pslverr", addr));
  endtask

  task automatic reg_read(input bit [15:0] addr, output bit [31:0] data);
    bit err;
    apb_drv.read(addr, data, err);
    tb_check(!err, $sformatf("read 0x%04h answered pslverr", addr));
    if (!err) regs.check_undefined(addr, data, $sformatf("cycle %0d: %s", cycle,
                                                         regs.reg_name(addr)));
  endtask

  // Request a commit and return in the cycle after PENDING reads clear.
  task automatic reg_commit();
    bit [31:0] data;
    reg_write(REG_COMMIT, 32'h1);
    do reg_read(REG_COMMIT, data); while (data[0]);
  endtask

  task automatic do_reset(input int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
    if (regs != null) regs.apply_reset(longint'(cycle));
  endtask

  // SCOREBOARD
`include "kpu_sb_hook.svh"

  // TESTS
`include "test_reg.svh"
`include "test_pin_sensor.svh"
`include "test_resolve.svh"
`include "test_dvfs.svh"
`include "test_power.svh"
`include "test_hold.svh"
`include "test_hold_cases.svh"
`include "test_hold_more.svh"
`include "test_brake_load.svh"
`include "test_telem.svh"

  // WATCHDOG
  longint unsigned max_cycles = 2_000_000;

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      tb_fail($sformatf("cycle watchdog expired after %0d cycles", cycle));
      $display("TEST FAILED");
      $finish;
    end
  end

  // TEST GROUPS
  // Each group's dispatch runs in a process of its own from the first edge
  // after reset. Verilator inlines every task into the process that calls it,
  // and a single process holding every test made its C++ build very slow.
  string test_name;
  bit dispatch_armed = 1'b0;
  int dispatch_done = 0;
  bit [9:0] dispatch_found = '0;

`define KPU_TB_GROUP(index, dispatch_task) \
  initial begin \
    bit found; \
    @(posedge clk iff dispatch_armed); \
    dispatch_task(test_name, found); \
    dispatch_found[index] = found; \
    dispatch_done++; \
  end

  `KPU_TB_GROUP(0, dispatch_reg)
  `KPU_TB_GROUP(1, dispatch_pin_sensor)
  `KPU_TB_GROUP(2, dispatch_resolve)
  `KPU_TB_GROUP(3, dispatch_dvfs)
  `KPU_TB_GROUP(4, dispatch_power)
  `KPU_TB_GROUP(5, dispatch_telem)
  `KPU_TB_GROUP(6, dispatch_chip)

`undef KPU_TB_GROUP

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      tb_fail("no +TEST=name given");
      $display("TEST FAILED");
      $finish;
    end
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));

    apb_drv = new(apb);
    regs = new(NUM_CORES, NUM_PLANES, NUM_SENSORS);
    apb.reset_master();
    do_reset(8);
    dispatch_armed = 1'b1;

    wait (dispatch_done == 10);
    if (dispatch_found == '0) tb_fail($sformatf("unknown test %s", test_name));
    else if (!$onehot(dispatch_found)) tb_fail($sformatf("test %s is in two groups", test_name));

    wait_cycles(4);
    tb_summary(test_name);
    $finish;
  end

  // The chip group comes after the others, and the brake group after it, so
  // that each new process leaves the random seeds of the older ones as they were.
`include "test_chip.svh"

`include "test_brake_fault.svh"
`include "test_brake_ramp.svh"
`include "test_brake_duty.svh"
`include "test_brake.svh"

  initial begin
    bit found;
    @(posedge clk iff dispatch_armed);
    dispatch_brake(test_name, found);
    dispatch_found[7] = found;
    dispatch_done++;
  end

  // REGULATOR CURRENT
  // Each plane reports leakage plus scale * (VID / boot VID) times the mean
  // over its cores of ratio * enable * activity, averaged over the cycles
  // since its previous report. Activity is the core's demand when the
  // workload scales with the clock, else its activity nibbles, as a fraction
  // of full scale. The plant and its processes stand after every other
  // process of the testbench, so that they leave the older random seeds as
  // they were.
  //
  // Every sender starts silent and without noise, and a test that needs
  // telemetry sets its periods. Only the plant model writes them at time
  // 0, because the order of initial blocks can differ between simulators.
  localparam int CORES_PER_PLANE = NUM_CORES / NUM_PLANES;
  localparam int IMON_ACTIVITY_REFRESH = 64;  // cycles between reads of the workload

  kpu_imon_model #(
      .NUM_PLANES(NUM_PLANES)
  ) u_imon (
      .clk           (clk),
      .plane_ratio   ('0),
      .vr_imon       (vr_imon),
      .vr_imon_toggle(vr_imon_toggle)
  );

  real imon_scale[NUM_PLANES];  // codes per ratio unit at the boot VID and full activity
  real imon_leak[NUM_PLANES];   // codes
  bit imon_plant[NUM_PLANES];   // the plant sets the code, not a test
  real imon_sum[NUM_PLANES];
  int imon_cycles[NUM_PLANES];
  int imon_launch_seen[NUM_PLANES];
  real imon_activity[NUM_CORES];
  int imon_refresh = 0;

  initial begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon_scale[z] = 0.5;
      imon_leak[z] = 30.0;
      imon_plant[z] = 1'b1;
      imon_sum[z] = 0.0;
      imon_cycles[z] = 0;
      imon_launch_seen[z] = 0;
    end
    foreach (imon_activity[c]) imon_activity[c] = 0.0;
  end

  function automatic real imon_core_activity(input int c);
    int total;
    total = 0;
    for (int k = 0; k < 4; k++)
      total += u_workload.scaling ? u_workload.demand[c][k] : int'(activity[16*c+4*k+:4]);
    return real'(total) / 60.0;
  endfunction

  always @(posedge clk) begin
    if (imon_refresh == 0) foreach (imon_activity[c]) imon_activity[c] = imon_core_activity(c);
    imon_refresh = (imon_refresh + 1 >= IMON_ACTIVITY_REFRESH) ? 0 : imon_refresh + 1;
    for (int z = 0; z < NUM_PLANES; z++) begin
      real load;
      if (!imon_plant[z]) continue;
      if (u_imon.launches_of(z) != imon_launch_seen[z]) begin
        imon_launch_seen[z] = u_imon.launches_of(z);
        imon_sum[z] = 0.0;
        imon_cycles[z] = 0;
      end
      load = 0.0;
      for (int c = z * CORES_PER_PLANE; c < (z + 1) * CORES_PER_PLANE; c++)
        if (core_clk_en[c] === 1'b1) load += real'(m_clk_ratio[c*8+:8]) * imon_activity[c];
      imon_sum[z] += load * real'(u_vr.vid_of(z)) / real'(BOOT_VID);
      imon_cycles[z]++;
      u_imon.set_level(z, 1'b1, imon_leak[z] + imon_scale[z] * imon_sum[z] /
                                    real'(imon_cycles[z] * CORES_PER_PLANE));
    end
  end

  // Plant settings of plane z; a period of 0 stops its sender.
  task automatic imon_set_plant(input int z, input real scale, input real leak);
    imon_scale[z] = scale;
    imon_leak[z] = leak;
    imon_plant[z] = 1'b1;
  endtask

  task automatic imon_set_period(input int z, input int cycles, input real phase);
    u_imon.set_period(z, cycles, phase);
  endtask

  task automatic imon_set_noise(input int z, input int codes);
    u_imon.set_noise(z, codes);
  endtask

  // Every later report of plane z carries this code, plus noise.
  task automatic imon_force(input int z, input int code);
    imon_plant[z] = 1'b0;
    u_imon.set_level(z, 1'b0, 0.0);
    u_imon.set_plant(z, 1'b0, 0.0, 0.0);
    u_imon.set_current(z, real'(code));
  endtask

  // One report of plane z now, outside its period.
  task automatic imon_send(input int z, input int code);
    u_imon.send(z, code);
  endtask

`include "test_icc_top.svh"

  initial begin
    bit found;
    @(posedge clk iff dispatch_armed);
    dispatch_icc_top(test_name, found);
    dispatch_found[8] = found;
    dispatch_done++;
  end

`include "test_icc_loop.svh"

  initial begin
    bit found;
    @(posedge clk iff dispatch_armed);
    dispatch_icc_loop(test_name, found);
    dispatch_found[9] = found;
    dispatch_done++;
  end

endmodule
