// APB4 protocol and register-interface timing checks on the PCU's slave port.
module kpu_apb_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [ 2:0] pprot,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr
);

  wire setup = psel && !penable;
  wire access = psel && penable;
  wire complete = access && pready;
  wire in_window = paddr >= 16'h4000 && paddr <= 16'h83FF;

  // RESET
  // pready is gated by reset in the same cycle, so a transfer in its access
  // phase when rst_n falls never completes.
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("pready high while rst_n is low");

  // MASTER
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("setup phase not followed by an access phase");

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup |=> $stable({paddr, pwrite, pwdata, pstrb, pprot}))
  else $error("address or control changed between setup and access");

  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready |=> access && $stable({paddr, pwrite, pwdata, pstrb, pprot}))
  else $error("transfer changed during a wait state");

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) complete |=> !penable)
  else $error("penable held after the transfer completed");

  a_read_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'h0)
  else $error("pstrb not zero in a read");

  a_select_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(psel))
  else $error("psel unknown");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel |-> !$isunknown({penable, pwrite, paddr, pprot}))
  else $error("address or control unknown while selected");

  a_write_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && pwrite |-> !$isunknown({pwdata, pstrb}))
  else $error("write data or strobes unknown");

  // SLAVE
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown(pready))
  else $error("pready unknown in an access phase");

  a_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> !$isunknown(pslverr))
  else $error("pslverr unknown at completion");

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete && !pwrite && !pslverr |-> !$isunknown(prdata))
  else $error("prdata unknown at a read completion");

  // Registers answer in the first access cycle; only the windows may wait.
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && !in_window |-> pready)
  else $error("wait state on register address 0x%04h", paddr);

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(complete && !pwrite) |-> prdata == 32'h0)
  else $error("prdata 0x%08h while no read completes", prdata);

  // COVERAGE
  c_write_ok : cover property (@(posedge clk) complete && pwrite && !pslverr);
  c_write_error : cover property (@(posedge clk) complete && pwrite && pslverr);
  c_read_ok : cover property (@(posedge clk) complete && !pwrite && !pslverr);
  c_read_error : cover property (@(posedge clk) complete && !pwrite && pslverr);
  c_back_to_back : cover property (@(posedge clk) complete ##1 setup);
  c_wait_state : cover property (@(posedge clk) access && !pready);
  c_partial_strobe : cover property (@(posedge clk) complete && pwrite && pstrb != 4'hF);

endmodule

bind kpu_top kpu_apb_checker u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .pprot  (s_apb_pprot),
    .prdata (s_apb_prdata),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr)
);
