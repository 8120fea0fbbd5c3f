// APB4 master.

class apb_driver;
  virtual kpu_apb_if vif;

  int idle_min = 0;  // idle cycles before each transfer
  int idle_max = 0;
  int timeout_cycles = 256;  // wait states before a transfer is abandoned

  longint unsigned last_access_edge;  // edge at which the last transfer completed
  int last_wait_states;
  bit last_timeout;

  function new(virtual kpu_apb_if vif);
    this.vif = vif;
  endfunction

  task automatic idle(input int n);
    repeat (n) @(posedge vif.clk);
  endtask

  // One transfer. Signals change by nonblocking assignment, so a call made
  // right after a rising edge presents the setup phase to the next edge and
  // completes at the edge after it when the slave adds no wait states.
  task automatic transfer(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, input bit [2:0] prot,
                          output bit [31:0] rdata, output bit err);
    int gap;

    gap = idle_min;
    if (idle_max > idle_min) gap = idle_min + int'($urandom_range(idle_max - idle_min));
    if (gap > 0) begin
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      repeat (gap) @(posedge vif.clk);
    end

    // SETUP
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : $urandom();
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= prot;
    @(posedge vif.clk);

    // ACCESS
    vif.penable <= 1'b1;
    last_wait_states = 0;
    last_timeout = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      last_wait_states++;
      if (last_wait_states >= timeout_cycles) begin
        last_timeout = 1'b1;
        break;
      end
    end

    last_access_edge = vif.cycles;
    rdata = vif.prdata;
    err = vif.pslverr;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;

    if (last_timeout) begin
      tb_fail($sformatf("APB transfer to 0x%04h got no pready in %0d cycles", addr,
                        timeout_cycles));
      err = 1'b1;
    end else if ($isunknown(vif.pslverr) || (!write && $isunknown(vif.prdata))) begin
      tb_fail($sformatf("APB transfer to 0x%04h completed with unknown prdata or pslverr", addr));
    end
  endtask

  task automatic write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                       output bit err);
    bit [31:0] unused;
    transfer(1'b1, addr, data, strb, 3'b000, unused, err);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, 3'b000, data, err);
  endtask

  // Transfers with a chosen protection type.
  task automatic write_prot(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            input bit [2:0] prot, output bit err);
    bit [31:0] unused;
    transfer(1'b1, addr, data, strb, prot, unused, err);
  endtask

  task automatic read_prot(input bit [15:0] addr, input bit [2:0] prot, output bit [31:0] data,
                           output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, prot, data, err);
  endtask
endclass
