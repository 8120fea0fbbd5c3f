// Register unit tests, checked against the register model.

// C REGISTER HEADER
import "DPI-C" function int kpu_hdr_offset(input string name, input int index);
import "DPI-C" function longint kpu_hdr_reset(input string name, input int index,
                                              input int num_cores, input int num_planes,
                                              input int num_sensors);
import "DPI-C" function longint kpu_hdr_constant(input string name, input int first,
                                                 input int second);
import "DPI-C" function longint kpu_hdr_field(input string name);

// PORT RECORDER
// Port values after each rising edge, keyed by the edge index, while rec_on.
bit rec_on = 1'b0;
bit rec_irq[longint];
bit [NUM_CORES*8-1:0] rec_ratio[longint];
bit [NUM_CORES-1:0] rec_enable[longint];

always @(negedge clk) begin
  if (rec_on) begin
    rec_irq[longint'(cycle) - 1] = irq;
    rec_ratio[longint'(cycle) - 1] = m_clk_ratio;
    rec_enable[longint'(cycle) - 1] = core_clk_en;
  end
end

task automatic rec_start();
  rec_irq.delete();
  rec_ratio.delete();
  rec_enable.delete();
  rec_on = 1'b1;
endtask

function automatic int ratio_after(input longint edge_index, input int core);
  if (!rec_ratio.exists(edge_index)) begin
    tb_fail($sformatf("no recorded m_clk_ratio after edge %0d", edge_index));
    return -1;
  end
  return int'(rec_ratio[edge_index][core*8+:8]);
endfunction

function automatic bit enable_after(input longint edge_index, input int core);
  if (!rec_enable.exists(edge_index)) begin
    tb_fail($sformatf("no recorded core_clk_en after edge %0d", edge_index));
    return 1'bx;
  end
  return rec_enable[edge_index][core];
endfunction

function automatic bit irq_after(input longint edge_index);
  if (!rec_irq.exists(edge_index)) begin
    tb_fail($sformatf("no recorded irq after edge %0d", edge_index));
    return 1'bx;
  end
  return rec_irq[edge_index];
endfunction

// First recorded edge in [from, to] after which irq has the given level, or -1.
function automatic longint irq_edge(input longint from, input longint to, input bit level);
  for (longint e = from; e <= to; e++) if (rec_irq.exists(e) && rec_irq[e] == level) return e;
  return -1;
endfunction

// EDGE ALIGNMENT
// Returns right after rising edge edge_index, which must lie ahead.
task automatic wait_edge(input longint edge_index);
  do @(posedge clk); while (longint'(cycle) < edge_index);
endtask

// CHECKED ACCESSES
function automatic string reg_label(input bit [15:0] addr);
  kpu_reg_desc desc;
  desc = regs.find(addr);
  if (desc == null) return $sformatf("0x%04h", addr);
  return $sformatf("%s (0x%04h)", desc.full_name(), addr);
endfunction

task automatic checked_write(input bit [15:0] addr, input bit [31:0] data,
                             input bit [3:0] strb = 4'hF, input bit [2:0] prot = 3'b000);
  bit err;
  bit expected;
  apb_drv.write_prot(addr, data, strb, prot, err);
  expected = regs.predict_write(addr, data, strb, longint'(apb_drv.last_access_edge));
  tb_check(err == expected, $sformatf("write 0x%08h strobes %04b to %s answered pslverr %0b",
                                      data, strb, reg_label(addr), err));
endtask

task automatic checked_read(input bit [15:0] addr, output bit [31:0] data,
                            input bit [2:0] prot = 3'b000);
  bit err;
  apb_drv.read_prot(addr, prot, data, err);
  regs.check_read(addr, data, err, longint'(apb_drv.last_access_edge));
endtask

// Write that completes exactly at edge_index, with no idle cycles.
task automatic write_at(input longint edge_index, input bit [15:0] addr, input bit [31:0] data);
  int saved_min;
  int saved_max;
  saved_min = apb_drv.idle_min;
  saved_max = apb_drv.idle_max;
  apb_drv.idle_min = 0;
  apb_drv.idle_max = 0;
  wait_edge(edge_index - 2);
  checked_write(addr, data);
  tb_check(longint'(apb_drv.last_access_edge) == edge_index,
           $sformatf("write to %s completed at edge %0d, meant for %0d", reg_label(addr),
                     apb_drv.last_access_edge, edge_index));
  apb_drv.idle_min = saved_min;
  apb_drv.idle_max = saved_max;
endtask

task automatic read_all(input string context_name);
  bit [31:0] data;
  bit err;
  foreach (regs.regs[i]) begin
    apb_drv.read(regs.regs[i].addr, data, err);
    regs.check_read(regs.regs[i].addr, data, err, longint'(apb_drv.last_access_edge),
                    context_name);
  end
endtask

function automatic bit [31:0] random_strobe_data(input kpu_reg_desc desc);
  bit [31:0] data;
  data = $urandom();
  // Keep the timebase fast enough for commits to happen within a test.
  if (desc.addr == REG_TIMEBASE)
    data = {6'd0, 10'($urandom_range(3)), 6'd0, 10'($urandom_range(40))};
  return data;
endfunction

// Waits out the release-blanking window after reset and clears every status bit.
task automatic quiet_status();
  wait_cycles(200);
  checked_write(REG_STATUS, 32'hFFFF_FFFF);
  for (int w = 0; w < 2; w++) begin
    checked_write(reg_stale_sts(w), 32'hFFFF_FFFF);
    checked_write(reg_low_sts(w), 32'hFFFF_FFFF);
    checked_write(reg_high_sts(w), 32'hFFFF_FFFF);
  end
endtask

task automatic expect_status(input int bit_index, input bit level, input string what);
  bit [31:0] data;
  bit err;
  apb_drv.read(REG_STATUS, data, err);
  tb_check(!err && data[bit_index] == level,
           $sformatf("%s: STATUS 0x%08h, bit %0d expected %0b", what, data, bit_index, level));
endtask

// RESET VALUES
task automatic test_reg_reset_values();
  bit [31:0] data;
  bit err;
  kpu_reg_desc writable[$];

  // Fresh from reset, out of a random start state.
  tb_check(irq === 1'b0 && prochot_n_oe === 1'b0 && thermtrip_n === 1'b1,
           "irq, prochot_n_oe or thermtrip_n not at reset value");
  read_all("after reset");

  // Hardware-set state that no stimulus can have changed.
  apb_drv.read(REG_STATUS, data, err);
  tb_check(!err && data == 0, $sformatf("STATUS 0x%08h after reset", data));
  for (int w = 0; w < 2; w++) begin
    apb_drv.read(reg_stale_sts(w), data, err);
    tb_check(!err && data == 0, $sformatf("STALE_STS%0d 0x%08h after reset", w, data));
    apb_drv.read(reg_low_sts(w), data, err);
    tb_check(!err && data == 0, $sformatf("LOW_STS%0d 0x%08h after reset", w, data));
    apb_drv.read(reg_high_sts(w), data, err);
    tb_check(!err && data == 0, $sformatf("HIGH_STS%0d 0x%08h after reset", w, data));
  end
  for (int s = 0; s < NUM_SENSORS; s++) begin
    apb_drv.read(reg_sensor_value(s), data, err);
    tb_check(!err && data == 0, $sformatf("SENSOR_VALUE[%0d] 0x%08h before a sample", s, data));
  end
  for (int z = 0; z < NUM_PLANES; z++) begin
    apb_drv.read(reg_zone_max(z), data, err);
    tb_check(!err && data == 0, $sformatf("ZONE_MAX[%0d] 0x%08h before a sample", z, data));
  end
  apb_drv.read(REG_CHIP_MAX, data, err);
  tb_check(!err && !data[16], $sformatf("CHIP_MAX 0x%08h valid before a sample", data));
  apb_drv.read(REG_HW_STATE, data, err);
  tb_check(!err && data[0] == 0 && data[1] == 0 && data[3] == 0,
           $sformatf("HW_STATE 0x%08h shows a trip, hot chip or drive after reset", data));

  // Reset again out of a programmed, locked state with a commit pending.
  regs.writable_data_regs(writable);
  foreach (writable[i]) checked_write(writable[i].addr, random_strobe_data(writable[i]));
  checked_write(REG_COMMIT, 32'h1);
  checked_write(REG_LOCK, 32'hFF);
  read_all("programmed");
  do_reset(3);
  read_all("after second reset");
endtask

// ACCESS TYPES
task automatic test_reg_access();
  bit [31:0] data;
  kpu_reg_desc writable[$];

  quiet_status();
  regs.status_quiet = 1'b1;

  // RW and RWS
  repeat (8) begin
    checked_write(REG_IRQ_EN, $urandom(), 4'hF, 3'($urandom()));
    checked_read(REG_IRQ_EN, data, 3'($urandom()));
  end
  regs.writable_data_regs(writable);
  repeat (2) begin
    foreach (writable[i]) checked_write(writable[i].addr, random_strobe_data(writable[i]));
    foreach (writable[i]) checked_read(writable[i].addr, data);
    writable.shuffle();
  end
  foreach (writable[i]) checked_write(writable[i].addr, 32'hFFFF_FFFF);
  foreach (writable[i]) checked_read(writable[i].addr, data);
  foreach (writable[i]) checked_write(writable[i].addr, 32'h0);
  foreach (writable[i]) checked_read(writable[i].addr, data);

  // RO and windows
  foreach (regs.regs[i]) begin
    if (regs.regs[i].access != ACC_RO) continue;
    checked_write(regs.regs[i].addr, $urandom(), 4'($urandom_range(15, 1)));
    checked_read(regs.regs[i].addr, data);
  end
  checked_write(reg_residency(0, 0), $urandom());
  checked_write(reg_residency(NUM_CORES - 1, 1) + 4, $urandom());
  checked_write(reg_event_log(0), $urandom());
  checked_write(REG_EVENT_LOG_LAST & 16'hFFFC, $urandom());

  // W1C
  // This commit loads the values written above, so the DVFS sequencer and
  // the other units may raise their own status bits from here on.
  regs.status_quiet = 1'b0;
  checked_write(REG_COMMIT, 32'h1);
  wait_cycles(1000);
  checked_read(REG_STATUS, data);
  tb_check(data[STS_COMMIT_DONE], "COMMIT_DONE not set by a commit");
  checked_write(REG_STATUS, 32'h0);
  checked_read(REG_STATUS, data);
  checked_write(REG_STATUS, 32'hFFFF_FFFE);
  checked_read(REG_STATUS, data);
  checked_write(REG_STATUS, 32'h1);
  checked_read(REG_STATUS, data);
  for (int w = 0; w < 2; w++) begin
    checked_write(reg_low_sts(w), 32'hFFFF_FFFF);
    checked_read(reg_low_sts(w), data);
    tb_check(data == 0, $sformatf("LOW_STS%0d 0x%08h after a clear with no low sensor", w, data));
  end

  // W1S
  checked_write(REG_COMMIT, 32'h0);
  checked_read(REG_COMMIT, data);
  checked_write(REG_COMMIT, 32'hFFFF_FFFE);
  checked_read(REG_COMMIT, data);
  checked_write(REG_COMMIT, 32'h1);
  checked_read(REG_COMMIT, data);
  tb_check(data[0], "PENDING not set by a COMMIT write");
  wait_cycles(450);
  checked_read(REG_COMMIT, data);
  tb_check(!data[0], "PENDING still set after an interval");
  checked_write(REG_LOCK, 32'h0);
  checked_read(REG_LOCK, data);
  checked_write(REG_LOCK, 32'h80);
  checked_write(REG_LOCK, 32'h0);
  checked_read(REG_LOCK, data);
  tb_check(data == 32'h80, $sformatf("LOCK 0x%08h after writing 0x80 then 0", data));
  checked_write(REG_TELEM_CTRL, 32'h0);
  checked_read(REG_TELEM_CTRL, data);
endtask

// STROBES
task automatic test_reg_pstrb();
  bit [31:0] data;
  kpu_reg_desc writable[$];
  int strobe_count;

  quiet_status();

  // Every strobe pattern on one register, then a rotating pattern on all.
  for (int s = 0; s < 16; s++) begin
    checked_write(REG_IRQ_EN, $urandom());
    checked_write(REG_IRQ_EN, $urandom(), 4'(s));
    checked_read(REG_IRQ_EN, data);
  end
  regs.writable_data_regs(writable);
  strobe_count = $urandom_range(15);
  foreach (writable[i]) begin
    checked_write(writable[i].addr, random_strobe_data(writable[i]));
    checked_write(writable[i].addr, random_strobe_data(writable[i]), 4'(strobe_count));
    checked_read(writable[i].addr, data);
    checked_write(writable[i].addr, ~data, 4'(~strobe_count));
    checked_read(writable[i].addr, data);
    strobe_count = (strobe_count + 1) % 16;
  end

  // W1S with the PENDING byte unstrobed requests nothing.
  checked_write(REG_COMMIT, 32'hFFFF_FFFF, 4'b1110);
  checked_read(REG_COMMIT, data);
  tb_check(!data[0], "COMMIT write without byte 0 strobe set PENDING");
  wait_cycles(900);
  checked_read(REG_STATUS, data);
  tb_check(!data[STS_COMMIT_DONE], "commit happened without a strobed COMMIT write");

  // W1C with the byte unstrobed keeps the bit.
  checked_write(REG_COMMIT, 32'h1, 4'b0001);
  wait_cycles(900);
  checked_read(REG_STATUS, data);
  tb_check(data[STS_COMMIT_DONE], "COMMIT_DONE not set");
  checked_write(REG_STATUS, 32'hFFFF_FFFF, 4'b1110);
  checked_read(REG_STATUS, data);
  tb_check(data[STS_COMMIT_DONE], "STATUS clear without byte 0 strobe cleared COMMIT_DONE");
  checked_write(REG_STATUS, 32'hFFFF_FFFF, 4'b0001);
  checked_read(REG_STATUS, data);

  // LOCK strobes last, since a lock stays until reset.
  checked_write(REG_LOCK, 32'hFFFF_FFFF, 4'b1110);
  checked_read(REG_LOCK, data);
  tb_check(data == 0, $sformatf("LOCK 0x%08h after a write without byte 0 strobe", data));
  checked_write(REG_LOCK, 32'h0000_0001, 4'b0001);
  checked_read(REG_LOCK, data);
  checked_write(REG_TIMEBASE, 32'h0001_0010, 4'b0000);
  checked_read(REG_TIMEBASE, data);
endtask

// UNMAPPED ADDRESSES
task automatic test_reg_unmapped();
  bit [31:0] data;
  bit err;
  bit [15:0] addr;
  bit [15:0] edges[$];

  // A regulator that never reports makes its plane stale after ICC_STALE
  // ticks, which sets STATUS.ICC_STALE, so every plane reports within the
  // telemetry contract for the length of this test.
  for (int z = 0; z < NUM_PLANES; z++) u_imon.set_period(z, 64 + $urandom_range(960), 0.5);
  quiet_status();
  regs.status_quiet = 1'b1;

  // Every word of the register space below the windows.
  for (int a = 0; a < 16'h4000; a += 4) begin
    addr = 16'(a);
    checked_read(addr, data);
    if (!regs.mapped(addr)) checked_write(addr, $urandom(), 4'($urandom()));
  end

  // Window edges and a sample of the rest.
  edges = '{16'h4000, 16'h4004, 16'h407C, reg_residency(NUM_CORES - 1, 15) + 4,
            reg_residency(NUM_CORES, 0), reg_residency(NUM_CORES, 0) + 4, 16'h7FFC, 16'h8000,
            16'h83FC, 16'h8400, 16'h8404, 16'hFFFC, 16'hC000};
  repeat (200) edges.push_back(16'($urandom()) & 16'hFFFC);
  foreach (edges[i]) begin
    if (regs.window_mapped(edges[i])) continue;
    checked_read(edges[i], data);
    if (regs.find(edges[i]) == null) checked_write(edges[i], $urandom(), 4'($urandom()));
  end

  // Address bits [1:0] are ignored.
  foreach (regs.regs[i]) begin
    if (regs.regs[i].live || i % 7 != 0) continue;
    checked_read(regs.regs[i].addr | 16'($urandom_range(3, 1)), data);
  end
  checked_write(REG_IRQ_EN | 16'h3, 32'h0000_A5A5);
  checked_read(REG_IRQ_EN, data);

  // Nothing moved.
  read_all("after unmapped accesses");
endtask

// RESIDENCY AND EVENT-LOG WINDOWS
// Reads complete without an error, writes are refused.
task automatic test_reg_windows();
  bit [31:0] data;
  bit [15:0] edges[$];

  quiet_status();
  regs.status_quiet = 1'b1;
  edges = '{16'h4000, 16'h4004, 16'h407C, reg_residency(NUM_CORES - 1, 15) + 4, 16'h8000,
            16'h83FC};
  repeat (40) edges.push_back(16'h4000 | (16'($urandom()) & 16'h3FFC));
  repeat (20) edges.push_back(16'h8000 | (16'($urandom()) & 16'h03FC));
  foreach (edges[i]) begin
    if (!regs.window_mapped(edges[i])) continue;
    checked_read(edges[i], data);
    checked_write(edges[i], $urandom(), 4'hF);
  end
endtask

// LOCK GROUPS
task automatic test_reg_lock();
  bit [31:0] data;
  bit err;
  int order[$];
  kpu_reg_desc members[$];
  kpu_reg_desc writable[$];

  quiet_status();
  regs.writable_data_regs(writable);
  foreach (writable[i]) checked_write(writable[i].addr, random_strobe_data(writable[i]));

  for (int g = 0; g < NUM_LOCK_GROUPS; g++) order.push_back(g);
  order.shuffle();
  foreach (order[k]) begin
    int g;
    g = order[k];

    // The write right after the LOCK write is already refused.
    regs.group_regs(g, members);
    apb_drv.idle_min = 0;
    apb_drv.idle_max = 0;
    checked_write(REG_LOCK, 32'h1 << g);
    checked_write(members[$urandom_range(members.size() - 1)].addr, $urandom());
    foreach (members[i]) begin
      checked_write(members[i].addr, $urandom(), 4'($urandom_range(15, 1)));
      checked_read(members[i].addr, data);
    end

    // Writing 0 never clears a lock bit.
    checked_write(REG_LOCK, 32'h0);
    checked_read(REG_LOCK, data);

    // Other groups and the groupless registers still write.
    writable.shuffle();
    foreach (writable[i]) begin
      if (i >= 40) break;
      checked_write(writable[i].addr, random_strobe_data(writable[i]));
      checked_read(writable[i].addr, data);
    end
    checked_write(REG_IRQ_EN, $urandom());
    checked_read(REG_IRQ_EN, data);
    checked_write(REG_STATUS, 32'hFFFF);
  end

  // A commit still runs with every group locked.
  checked_write(REG_COMMIT, 32'h1);
  checked_read(REG_COMMIT, data);
  wait_cycles(900);
  checked_read(REG_COMMIT, data);
  checked_read(REG_STATUS, data);
  read_all("all groups locked");

  // Only reset clears the locks.
  do_reset(4);
  checked_read(REG_LOCK, data);
  foreach (writable[i]) checked_write(writable[i].addr, random_strobe_data(writable[i]));
  read_all("after reset of the locks");
endtask

// COMMIT
// The active copies are seen through m_clk_ratio (SW_CAP ratio, latency 4
// from the commit edge), core_clk_en (SW_CAP duty 0, latency 5) and the
// microsecond count (TIMEBASE).
task automatic expect_ratio_change(input int core, input int ratio, input longint commit_edge,
                                   input string what);
  int old_ratio;
  old_ratio = ratio_after(commit_edge + 2, core);
  tb_check(old_ratio != ratio && old_ratio >= 0,
           $sformatf("%s: core %0d at ratio %0d after edge %0d, before the commit could act", what,
                     core, old_ratio, commit_edge + 2));
  for (longint e = commit_edge + 3; e <= commit_edge + 10; e++)
    tb_check(ratio_after(e, core) == ratio,
             $sformatf("%s: core %0d ratio %0d after edge %0d, expected %0d (commit at edge %0d)",
                       what, core, ratio_after(e, core), e, ratio, commit_edge));
endtask

task automatic test_reg_commit();
  bit [31:0] data;
  int cores[3];
  longint commit_edge;
  longint write_edge;
  longint stop_edge;

  cores = '{0, NUM_CORES - 1, int'($urandom_range(NUM_CORES - 2, 1))};
  quiet_status();
  rec_start();

  // Shadow writes alone change nothing over several intervals.
  foreach (cores[i]) checked_write(reg_sw_cap(cores[i]), {18'd0, 6'd32, 8'd6});
  checked_write(reg_sw_cap(cores[1]), {18'd0, 6'd0, 8'd6});
  checked_write(REG_TIMEBASE, {6'd0, 10'd3, 6'd0, 10'd20});
  wait_cycles(1300);
  write_edge = longint'(cycle);
  foreach (cores[i])
    for (longint e = write_edge - 1200; e < write_edge; e++)
      if (ratio_after(e, cores[i]) == 6) begin
        tb_fail($sformatf("core %0d reached the shadow ratio 6 at edge %0d without a commit",
                          cores[i], e));
        break;
      end
  tb_check(enable_after(write_edge - 1, cores[1]) == 1'b1,
           "core enable low before the duty cap was committed");

  // One commit loads every field in the same cycle.
  wait_edge(regs.next_boundary(longint'(cycle)) + 1);
  checked_write(REG_COMMIT, 32'h1);
  commit_edge = regs.next_boundary(longint'(apb_drv.last_access_edge));
  tb_info($sformatf("COMMIT written at edge %0d, boundary expected at edge %0d",
                    apb_drv.last_access_edge, commit_edge));
  wait_edge(commit_edge + 12);
  foreach (cores[i]) expect_ratio_change(cores[i], 6, commit_edge, "first commit");
  tb_check(enable_after(commit_edge + 3, cores[1]) == 1'b1,
           $sformatf("core %0d enable low after edge %0d, before the duty cap latency", cores[1],
                     commit_edge + 3));
  for (longint e = commit_edge + 4; e <= commit_edge + 11; e++)
    tb_check(enable_after(e, cores[1]) == 1'b0,
             $sformatf("core %0d enable high after edge %0d with duty 0 committed at edge %0d",
                       cores[1], e, commit_edge));
  checked_read(REG_COMMIT, data);
  checked_read(REG_STATUS, data);

  // The committed timebase ticks every 20 cycles.
  repeat (12) begin
    wait_cycles($urandom_range(37, 3));
    checked_read(REG_USEC_LO, data);
    checked_read(REG_USEC_HI, data);
  end

  // A write in the commit cycle lands in the shadow for the next commit.
  checked_write(reg_sw_cap(cores[0]), {18'd0, 6'd32, 8'd5});
  wait_edge(regs.next_boundary(longint'(cycle)) + 1);
  checked_write(REG_COMMIT, 32'h1);
  commit_edge = regs.next_boundary(longint'(apb_drv.last_access_edge));
  write_at(commit_edge, reg_sw_cap(cores[0]), {18'd0, 6'd32, 8'd4});
  checked_read(reg_sw_cap(cores[0]), data);
  wait_edge(commit_edge + 12);
  expect_ratio_change(cores[0], 5, commit_edge, "commit with a write in its cycle");
  checked_write(REG_COMMIT, 32'h1);
  commit_edge = regs.next_boundary(longint'(apb_drv.last_access_edge));
  wait_edge(commit_edge + 12);
  expect_ratio_change(cores[0], 4, commit_edge, "commit after a write in the commit cycle");

  // A COMMIT write in the commit cycle keeps PENDING for the next boundary.
  checked_write(reg_sw_cap(cores[2]), {18'd0, 6'd32, 8'd3});
  wait_edge(regs.next_boundary(longint'(cycle)) + 1);
  checked_write(REG_COMMIT, 32'h1);
  commit_edge = regs.next_boundary(longint'(apb_drv.last_access_edge));
  write_at(commit_edge, REG_COMMIT, 32'h1);
  checked_read(REG_COMMIT, data);
  tb_check(data[0], "PENDING clear after a COMMIT write in the commit cycle");
  checked_write(reg_sw_cap(cores[2]), {18'd0, 6'd32, 8'd2});
  wait_edge(commit_edge + 12);
  expect_ratio_change(cores[2], 3, commit_edge, "commit with a COMMIT write in its cycle");
  commit_edge = regs.next_boundary(commit_edge);
  wait_edge(commit_edge + 12);
  expect_ratio_change(cores[2], 2, commit_edge, "commit repeated by the COMMIT write");
  checked_read(REG_COMMIT, data);
  tb_check(!data[0], "PENDING still set after the repeated commit");
  rec_on = 1'b0;
endtask

// MICROSECOND COUNT
task automatic usec_reads(input int count, input int max_gap);
  bit [31:0] data;
  repeat (count) begin
    wait_cycles($urandom_range(max_gap));
    checked_read(REG_USEC_LO, data);
    if ($urandom_range(1)) checked_read(REG_USEC_HI, data);
  end
endtask

task automatic test_reg_usec();
  bit [31:0] data;
  bit [31:0] first;

  // USEC_HI holds its reset latch until USEC_LO is read.
  checked_read(REG_USEC_HI, data);
  usec_reads(12, 400);

  // Tick every cycle, then TICK_CYCLES 0, then an odd period with INTERVAL_TICKS 0.
  checked_write(REG_TIMEBASE, {6'd0, 10'd1, 6'd0, 10'd1});
  checked_write(REG_COMMIT, 32'h1);
  wait_cycles(450);
  checked_read(REG_USEC_LO, first);
  checked_read(REG_USEC_LO, data);
  tb_check(data - first == 2, $sformatf("USEC_LO moved by %0d over two cycles at one tick a cycle",
                                        data - first));
  usec_reads(20, 9);
  checked_write(REG_TIMEBASE, {6'd0, 10'd1, 6'd0, 10'd0});
  checked_write(REG_COMMIT, 32'h1);
  usec_reads(20, 9);
  checked_write(REG_TIMEBASE, {6'd0, 10'd0, 6'd0, 10'd7});
  checked_write(REG_COMMIT, 32'h1);
  usec_reads(30, 20);
  checked_write(REG_TIMEBASE, {6'd0, 10'd1000, 6'd0, 10'd1023});
  checked_write(REG_COMMIT, 32'h1);
  usec_reads(10, 200);
endtask

// MICROSECOND CARRY
// The carry into USEC_HI is 2^32 ticks from reset, so the counter is loaded
// just below it at a falling edge, clear of the design's edges. Its carry flop
// is loaded too, as it holds whether the low word is all ones. The checker of
// tick counting is held off over the load's edge, because a load is no tick.
task automatic usec_load(input longint unsigned value);
`ifdef KPU_NETLIST
  @(negedge clk);
  tb_fail("the microsecond counter cannot be loaded in a netlist");
`else
  @(negedge clk);
  $assertoff(0, dut.u_reg.u_kpu_reg_checker.a_usec_counts_ticks);
  @(negedge clk);
  dut.u_reg.u_timebase.usec_lo_reg = value[31:0];
  dut.u_reg.u_timebase.usec_hi_reg = value[63:32];
  dut.u_reg.u_timebase.usec_lo_full_reg = value[31:0] == 32'hFFFF_FFFF;
  fork
    begin
      repeat (2) @(posedge clk);
      $asserton(0, dut.u_reg.u_kpu_reg_checker.a_usec_counts_ticks);
    end
  join_none
`endif
endtask

// The register model takes the same value as the state after the last edge.
task automatic usec_load_checked(input longint unsigned value);
  usec_load(value);
  regs.advance_to(longint'(cycle) - 1);
  regs.usec = value;
  regs.record(longint'(cycle) - 1);
endtask

// Returns the access edges of the low-word reads relative to the edge at
// which the low word wraps, as bits 0 to 4 for edges -2 to +2. The wrap edge
// is only known from the start value at one tick a cycle.
task automatic usec_carry_reads(input longint unsigned start, input int reads,
                                input bit [31:0] low_after, output int highs_seen[2],
                                output bit [4:0] near_wrap);
  bit [31:0] data;
  bit [31:0] high;
  longint wrap_edge;
  longint offset;
  highs_seen = '{0, 0};
  near_wrap = '0;
  usec_load_checked(start);
  wrap_edge = longint'(cycle) - 1 + (64'h1_0000_0000 - start[31:0]);
  repeat (reads) begin
    checked_read(REG_USEC_LO, data);
    offset = longint'(apb_drv.last_access_edge) - wrap_edge;
    if (offset >= -2 && offset <= 2) near_wrap[offset+2] = 1'b1;
    checked_read(REG_USEC_HI, high);
    if (high == start[63:32]) highs_seen[0]++;
    else if (high == start[63:32] + 1 && data < low_after) highs_seen[1]++;
  end
endtask

task automatic usec_timebase(input bit [31:0] timebase);
  bit [31:0] data;
  checked_write(REG_TIMEBASE, timebase);
  checked_write(REG_COMMIT, 32'h1);
  do checked_read(REG_COMMIT, data); while (data[0]);
endtask

task automatic test_reg_usec_carry();
  longint unsigned start;
  int highs_seen[2];
  bit [4:0] near_wrap;
  bit [4:0] phases;
  int saved_min;
  int saved_max;

  saved_min = apb_drv.idle_min;
  saved_max = apb_drv.idle_max;

  // ONE TICK A CYCLE
  // Start values one apart shift the low-word reads against the wrap, so
  // that one of them has its access edge at the wrap edge.
  usec_timebase({6'd0, 10'd1, 6'd0, 10'd1});
  apb_drv.idle_min = 0;
  apb_drv.idle_max = 0;
  phases = '0;
  for (int phase = 0; phase < 4; phase++) begin
    start = {32'(2 * phase + 1), 32'hFFFF_FF80 + 32'(phase)};
    usec_carry_reads(start, 64, 32'd256, highs_seen, near_wrap);
    phases |= near_wrap;
    tb_check(highs_seen[0] > 0 && highs_seen[1] > 0,
             $sformatf("phase %0d: %0d high reads before and %0d after the carry", phase,
                       highs_seen[0], highs_seen[1]));
  end
  tb_info($sformatf("low-word reads at edges -2 to +2 of the wrap: %05b", phases));
  tb_check(phases[2] && phases[3],
           $sformatf("no low-word read at the wrap edge or the edge after it (%05b)", phases));

  // HIGH WORD ALL ONES BUT ONE
  start = 64'hFFFF_FFFE_FFFF_FFC0;
  usec_carry_reads(start, 40, 32'd256, highs_seen, near_wrap);
  tb_check(highs_seen[0] > 0 && highs_seen[1] > 0,
           $sformatf("high word 0x%08h: %0d high reads before and %0d after the carry",
                     start[63:32], highs_seen[0], highs_seen[1]));

  // SLOW TICK, RANDOM GAPS
  usec_timebase({6'd0, 10'd1, 6'd0, 10'd7});
  apb_drv.idle_min = 0;
  apb_drv.idle_max = 5;
  start = 64'h0000_0100_FFFF_FFF4;
  usec_carry_reads(start, 50, 32'd64, highs_seen, near_wrap);
  tb_check(highs_seen[0] > 0 && highs_seen[1] > 0,
           $sformatf("slow tick: %0d high reads before and %0d after the carry", highs_seen[0],
                     highs_seen[1]));
  usec_reads(20, 9);

  apb_drv.idle_min = saved_min;
  apb_drv.idle_max = saved_max;
endtask

// STATUS RACES
// Edge at which a status bit is set, found from irq: irq follows STATUS one
// cycle later, so the bit was set at the edge before irq rose.
task automatic status_set_edge(input longint from, input longint to, output longint set_edge);
  longint rise;
  rise = irq_edge(from, to, 1'b1);
  set_edge = (rise < 0) ? -1 : rise - 1;
endtask

task automatic test_reg_status_race();
  bit [31:0] data;
  longint start;
  longint set_edge;
  longint delay;
  longint commit_edge;
  int sensor;

  quiet_status();
  rec_start();

  // COMMIT_DONE set by a commit in the cycle of its clear.
  checked_write(REG_COMMIT, 32'h1);
  commit_edge = regs.next_boundary(longint'(apb_drv.last_access_edge));
  write_at(commit_edge, REG_STATUS, 32'h1 << STS_COMMIT_DONE);
  checked_read(REG_STATUS, data);
  tb_check(data[STS_COMMIT_DONE], "COMMIT_DONE lost to a clear in the commit cycle");
  checked_write(REG_STATUS, 32'h1 << STS_COMMIT_DONE);
  checked_read(REG_STATUS, data);

  // PROCHOT_EXT from the second socket: find its set edge, then race it.
  checked_write(REG_IRQ_EN, 32'h1 << STS_PROCHOT_EXT);
  wait_cycles(4);
  start = longint'(cycle);
  u_prochot.other_drive(1'b1);
  wait_cycles(60);
  status_set_edge(start, start + 60, set_edge);
  tb_check(set_edge > start, "PROCHOT_EXT never set by the second socket's drive");
  delay = set_edge - start;
  tb_info($sformatf("PROCHOT_EXT set %0d edges after the line fell", delay));
  u_prochot.other_drive(1'b0);
  wait_cycles(60);
  checked_write(REG_STATUS, 32'h1 << STS_PROCHOT_EXT);
  wait_cycles(4);
  tb_check(irq === 1'b0, "irq high after PROCHOT_EXT was cleared");
  if (delay >= 3) begin
    start = longint'(cycle);
    u_prochot.other_drive(1'b1);
    write_at(start + delay, REG_STATUS, 32'h1 << STS_PROCHOT_EXT);
    wait_cycles(3);
    status_set_edge(start, start + delay + 3, set_edge);
    tb_check(set_edge == start + delay,
             $sformatf("PROCHOT_EXT set at edge %0d in the race, %0d when calibrated", set_edge,
                       start + delay));
    expect_status(STS_PROCHOT_EXT, 1'b1, "PROCHOT_EXT set in the cycle of its clear");
    tb_check(irq === 1'b1, "irq dropped by a clear that lost to a hardware set");
    u_prochot.other_drive(1'b0);
    wait_cycles(60);
  end else begin
    tb_fail("PROCHOT_EXT is set too soon after the line change to race a write");
  end
  checked_write(REG_STATUS, 32'hFFFF);

  // SENSOR_LOW and LOW_STS from a sensor reading below range.
  sensor = int'($urandom_range(NUM_SENSORS - 1));
  checked_write(REG_SENSOR_RANGE, {6'd0, 10'd1023, 6'd0, 10'd200});
  checked_write(REG_COMMIT, 32'h1);
  wait_cycles(900);
  u_sensors.send(sensor, 300);
  wait_cycles(30);
  checked_write(REG_STATUS, 32'hFFFF);
  checked_write(REG_IRQ_EN, 32'h1 << STS_SENSOR_LOW);
  wait_cycles(4);
  start = longint'(cycle);
  u_sensors.send(sensor, 100);
  wait_cycles(40);
  status_set_edge(start, start + 40, set_edge);
  tb_check(set_edge > start, $sformatf("SENSOR_LOW never set by sensor %0d reading 100", sensor));
  delay = set_edge - start;
  tb_info($sformatf("SENSOR_LOW set %0d edges after the toggle", delay));
  checked_read(reg_low_sts(sensor / 32), data);
  tb_check(data[sensor%32], $sformatf("LOW_STS bit of sensor %0d not set with SENSOR_LOW", sensor));

  for (int target = 0; target < 2; target++) begin
    u_sensors.send(sensor, 300);
    wait_cycles(30);
    checked_write(reg_low_sts(sensor / 32), 32'h1 << (sensor % 32));
    checked_write(REG_STATUS, 32'hFFFF);
    wait_cycles(4);
    start = longint'(cycle);
    u_sensors.send(sensor, 100);
    if (target == 0) write_at(start + delay, REG_STATUS, 32'h1 << STS_SENSOR_LOW);
    else write_at(start + delay, reg_low_sts(sensor / 32), 32'h1 << (sensor % 32));
    wait_cycles(3);
    status_set_edge(start, start + delay + 3, set_edge);
    tb_check(set_edge == start + delay,
             $sformatf("SENSOR_LOW set at edge %0d in the race, %0d when calibrated", set_edge,
                       start + delay));
    expect_status(STS_SENSOR_LOW, 1'b1, "SENSOR_LOW with a clear in its set cycle");
    checked_read(reg_low_sts(sensor / 32), data);
    tb_check(data[sensor%32],
             $sformatf("LOW_STS bit of sensor %0d lost to a clear in its set cycle", sensor));
  end

  // A clear one cycle later does clear, so the race above is a real one.
  u_sensors.send(sensor, 300);
  wait_cycles(30);
  checked_write(reg_low_sts(sensor / 32), 32'h1 << (sensor % 32));
  checked_write(REG_STATUS, 32'hFFFF);
  wait_cycles(4);
  start = longint'(cycle);
  u_sensors.send(sensor, 100);
  write_at(start + delay + 1, REG_STATUS, 32'h1 << STS_SENSOR_LOW);
  expect_status(STS_SENSOR_LOW, 1'b0, "SENSOR_LOW cleared the cycle after its set");
  rec_on = 1'b0;
endtask

// INTERRUPT
// level_before of -1 leaves the level at the write edge unchecked.
task automatic expect_irq_step(input longint write_edge, input int level_before,
                               input bit level_after, input string what);
  wait_edge(write_edge + 3);
  if (level_before >= 0)
    tb_check(irq_after(write_edge) == level_before,
           $sformatf("%s: irq %0b after the write edge %0d, expected %0b", what,
                     irq_after(write_edge), write_edge, level_before));
  tb_check(irq_after(write_edge + 1) == level_after && irq_after(write_edge + 2) == level_after,
           $sformatf("%s: irq %0b one edge after the write, expected %0b", what,
                     irq_after(write_edge + 1), level_after));
endtask

task automatic test_reg_irq();
  bit [31:0] data;
  longint commit_edge;
  longint start;
  longint set_edge;

  quiet_status();
  checked_write(REG_IRQ_EN, 32'h0);
  wait_cycles(2);
  rec_start();
  tb_check(irq === 1'b0, "irq high with STATUS and IRQ_EN clear");

  // Enable with nothing pending.
  checked_write(REG_IRQ_EN, 32'h1 << STS_COMMIT_DONE);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b0, 1'b0, "enable with STATUS clear");

  // Set, mask, unmask and clear COMMIT_DONE.
  checked_write(REG_COMMIT, 32'h1);
  commit_edge = regs.next_boundary(longint'(apb_drv.last_access_edge));
  wait_edge(commit_edge + 3);
  tb_check(irq_after(commit_edge) == 1'b0 && irq_after(commit_edge + 1) == 1'b1,
           $sformatf("irq not raised one edge after COMMIT_DONE set at edge %0d", commit_edge));
  checked_write(REG_IRQ_EN, 32'hFFFF & ~(32'h1 << STS_COMMIT_DONE));
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b1, 1'b0, "mask COMMIT_DONE");
  checked_write(REG_IRQ_EN, 32'h1 << STS_COMMIT_DONE);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b0, 1'b1, "unmask COMMIT_DONE");
  checked_write(REG_IRQ_EN, 32'hFFFF);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b1, 1'b1, "enable all");
  checked_write(REG_STATUS, 32'h1 << STS_COMMIT_DONE);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b1, 1'b0, "clear COMMIT_DONE");

  // A second source: PROCHOT_EXT, then both, cleared one at a time.
  checked_write(REG_IRQ_EN, 32'h1 << STS_PROCHOT_EXT);
  start = longint'(cycle);
  u_prochot.other_drive(1'b1);
  wait_cycles(60);
  status_set_edge(start, start + 60, set_edge);
  tb_check(set_edge > start, "irq not raised by PROCHOT_EXT");
  u_prochot.other_drive(1'b0);
  checked_write(REG_COMMIT, 32'h1);
  commit_edge = regs.next_boundary(longint'(apb_drv.last_access_edge));
  wait_edge(commit_edge + 3);
  for (int b = 0; b < 16; b++) begin
    checked_write(REG_IRQ_EN, 32'h1 << b);
    expect_irq_step(longint'(apb_drv.last_access_edge), -1,
                    b == STS_PROCHOT_EXT || b == STS_COMMIT_DONE, $sformatf("enable bit %0d", b));
  end
  checked_write(REG_IRQ_EN, 32'h3);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b0, 1'b1, "enable both set bits");
  checked_write(REG_STATUS, 32'h1 << STS_COMMIT_DONE);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b1, 1'b1, "clear one of two");
  checked_write(REG_STATUS, 32'h1 << STS_PROCHOT_EXT);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b1, 1'b0, "clear the other");
  checked_read(REG_STATUS, data);
  rec_on = 1'b0;
endtask

// RESET IN TRAFFIC
task automatic test_reg_reset_traffic();
  bit [31:0] data;
  bit err;
  kpu_reg_desc writable[$];

  regs.writable_data_regs(writable);
  foreach (writable[i]) checked_write(writable[i].addr, random_strobe_data(writable[i]));
  checked_write(REG_IRQ_EN, 32'hFFFF);
  checked_write(REG_LOCK, 32'h0F);
  checked_write(REG_COMMIT, 32'h1);

  // rst_n falls in the access phase of a write.
  @(posedge clk);
  apb.psel    <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite  <= 1'b1;
  apb.paddr   <= REG_LOCK;
  apb.pwdata  <= 32'hFF;
  apb.pstrb   <= 4'hF;
  @(posedge clk);
  apb.penable <= 1'b1;
  @(negedge clk);
  rst_n = 1'b0;
  for (int i = 0; i < 5; i++) begin
    @(posedge clk);
    tb_check(apb.pready === 1'b0, $sformatf("pready %b at reset edge %0d", apb.pready, i));
    if (i == 0) begin
      apb.psel    <= 1'b0;
      apb.penable <= 1'b0;
    end
  end
  @(negedge clk);
  rst_n = 1'b1;
  regs.apply_reset(longint'(cycle));

  // A write and then a read whose setup phases are the first cycle after reset.
  apb_drv.write(REG_IRQ_EN, 32'h0000_5A5A, 4'hF, err);
  tb_check(!err && longint'(apb_drv.last_access_edge) == regs.reset_edge + 1,
           $sformatf("first write after reset completed at edge %0d with pslverr %0b, not at %0d",
                     apb_drv.last_access_edge, err, regs.reset_edge + 1));
  void'(regs.predict_write(REG_IRQ_EN, 32'h0000_5A5A, 4'hF, longint'(apb_drv.last_access_edge)));
  checked_read(REG_IRQ_EN, data);
  read_all("after reset in a transfer");

  do_reset(2);
  apb_drv.read(REG_ID, data, err);
  regs.check_read(REG_ID, data, err, longint'(apb_drv.last_access_edge), "first read after reset");
  tb_check(longint'(apb_drv.last_access_edge) == regs.reset_edge + 1,
           "first read after reset did not complete without wait states");

  // rst_n falls in the setup phase of a read.
  @(posedge clk);
  apb.psel    <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite  <= 1'b0;
  apb.paddr   <= REG_ID;
  apb.pstrb   <= 4'h0;
  @(negedge clk);
  rst_n = 1'b0;
  @(posedge clk);
  apb.psel <= 1'b0;
  repeat (3) begin
    @(posedge clk);
    tb_check(apb.pready === 1'b0, "pready high in reset");
  end
  @(negedge clk);
  rst_n = 1'b1;
  regs.apply_reset(longint'(cycle));
  read_all("after reset in a setup phase");
endtask

// RANDOM TRAFFIC
task automatic test_reg_random();
  bit [31:0] data;
  kpu_reg_desc writable[$];
  kpu_reg_desc desc;
  int count;
  int choice;

  count = 1500;
  void'($value$plusargs("REG_OPS=%d", count));
  quiet_status();
  regs.writable_data_regs(writable);
  apb_drv.idle_min = 0;
  apb_drv.idle_max = 3;

  repeat (count) begin
    choice = $urandom_range(999);
    if (choice < 450) begin
      desc = writable[$urandom_range(writable.size() - 1)];
      checked_write(desc.addr, random_strobe_data(desc), 4'($urandom()), 3'($urandom()));
    end else if (choice < 800) begin
      desc = regs.regs[$urandom_range(regs.regs.size() - 1)];
      checked_read(desc.addr | 16'($urandom_range(3)), data, 3'($urandom()));
    end else if (choice < 850) begin
      // Window reads are left to reg_unmapped.
      bit [15:0] addr;
      do addr = 16'($urandom()); while (regs.in_window(addr));
      checked_read(addr, data);
    end else if (choice < 900) begin
      desc = regs.regs[$urandom_range(regs.regs.size() - 1)];
      if (desc.access inside {ACC_RO, ACC_W1C, ACC_W1S})
        checked_write(desc.addr, $urandom(), 4'($urandom()));
      else checked_write(16'($urandom()) & 16'hFFFC, $urandom(), 4'($urandom()));
    end else if (choice < 940) begin
      checked_write(REG_COMMIT, $urandom(), 4'($urandom()));
    end else if (choice < 970) begin
      checked_read(REG_COMMIT, data);
      checked_read(REG_USEC_LO, data);
      checked_read(REG_USEC_HI, data);
    end else if (choice < 993) begin
      checked_write(REG_STATUS, $urandom(), 4'($urandom()));
      checked_read(REG_STATUS, data);
    end else if (choice < 998) begin
      wait_cycles($urandom_range(120));
    end else begin
      checked_write(REG_LOCK, 32'h1 << $urandom_range(7), 4'($urandom()));
    end
  end
  apb_drv.idle_max = 0;
  read_all("after random traffic");
endtask

// C HEADER
task automatic test_reg_header();
  bit [31:0] data;
  bit err;
  int offset;
  longint reset_value;
  int missing;

  if (kpu_hdr_offset("ID", 0) == -2) begin
    tb_fail("the C register header was not found by the DPI-C file");
    return;
  end
  missing = 0;
  foreach (regs.regs[i]) begin
    kpu_reg_desc desc;
    desc = regs.regs[i];
    offset = kpu_hdr_offset(desc.name, desc.index < 0 ? 0 : desc.index);
    if (offset < 0) begin
      tb_fail($sformatf("C header has no offset for %s", desc.full_name()));
      missing++;
      continue;
    end
    tb_check(offset == int'(desc.addr),
             $sformatf("C header puts %s at 0x%04h, the specification at 0x%04h", desc.full_name(),
                       offset, desc.addr));
    reset_value = kpu_hdr_reset(desc.name, desc.index < 0 ? 0 : desc.index, NUM_CORES, NUM_PLANES,
                                NUM_SENSORS);
    if (!desc.live && desc.name != "USEC_LO" && desc.name != "USEC_HI") begin
      tb_check(reset_value >= 0,
               $sformatf("C header has no reset value for %s", desc.full_name()));
      if (reset_value >= 0)
        tb_check(32'(reset_value) == desc.reset_value,
                 $sformatf("C header gives %s reset 0x%08h, the specification 0x%08h",
                           desc.full_name(), 32'(reset_value), desc.reset_value));
    end

    // Read at the header's offset.
    apb_drv.read(16'(offset), data, err);
    regs.check_read(16'(offset), data, err, longint'(apb_drv.last_access_edge), "header offset");
  end
  if (missing > 0) tb_info($sformatf("%0d registers missing from the C header", missing));

  // Windows and table sizes.
  check_header_constant("RESIDENCY_BASE", 0, 0, REG_RESIDENCY_BASE);
  check_header_constant("RESIDENCY_LAST", 0, 0, REG_RESIDENCY_LAST);
  check_header_constant("EVENT_LOG_BASE", 0, 0, REG_EVENT_LOG_BASE);
  check_header_constant("EVENT_LOG_LAST", 0, 0, REG_EVENT_LOG_LAST);
  check_header_constant("VF_POINTS", 0, 0, NUM_VF_POINTS);
  check_header_constant("LEAK_POINTS", 0, 0, NUM_LEAK_POINTS);
  check_header_constant("DROOP_EN_WORDS", NUM_CORES, 0, (NUM_CORES + 31) / 32);
  repeat (16) begin
    int core;
    int slot;
    int entry;
    core = $urandom_range(NUM_CORES - 1);
    slot = $urandom_range(15);
    entry = $urandom_range(63);
    check_header_constant("RESIDENCY_LO", core, slot, reg_residency(core, slot));
    check_header_constant("RESIDENCY_HI", core, slot, reg_residency(core, slot) + 4);
    check_header_constant("EVENT_LOG", entry, 0, reg_event_log(entry));
  end
endtask

function automatic void check_header_constant(input string name, input int first,
                                              input int second, input longint expected);
  longint value;
  value = kpu_hdr_constant(name, first, second);
  tb_check(value == expected,
           $sformatf("C header gives %s(%0d, %0d) = 0x%0h, the specification 0x%0h", name, first,
                     second, value, expected));
endfunction

// POWER BRAKE REGISTERS
// Fields, resets and defined bits as the specification's register map gives them.
string brake_field_name[$];
bit [15:0] brake_field_addr[$];
int brake_field_lsb[$];
int brake_field_width[$];
int brake_field_reset[$];

function automatic void brake_field(input string name, input bit [15:0] addr, input int lsb,
                                    input int width, input int reset_value);
  brake_field_name.push_back(name);
  brake_field_addr.push_back(addr);
  brake_field_lsb.push_back(lsb);
  brake_field_width.push_back(width);
  brake_field_reset.push_back(reset_value);
endfunction

function automatic bit [31:0] brake_field_mask(input int i);
  return ((33'h1 << brake_field_width[i]) - 1) << brake_field_lsb[i];
endfunction

function automatic int brake_field_value(input int i, input bit [31:0] data);
  return int'((data & brake_field_mask(i)) >> brake_field_lsb[i]);
endfunction

task automatic brake_status_bits(input bit status, input bit brake, input bit ramp,
                                 input string what);
  bit [31:0] data;
  bit err;
  apb_drv.read(REG_STATUS, data, err);
  tb_check(!err && data[16] == status,
           $sformatf("%s: STATUS 0x%08h, BRAKE expected %0b", what, data, status));
  apb_drv.read(REG_HW_STATE, data, err);
  tb_check(!err && data[5] == brake && data[6] == ramp,
           $sformatf("%s: HW_STATE 0x%08h, BRAKE %0b and BRAKE_RAMP %0b expected", what, data,
                     brake, ramp));
endtask

task automatic brake_commit_checked();
  longint commit_edge;
  checked_write(REG_COMMIT, 32'h1);
  commit_edge = regs.next_boundary(longint'(apb_drv.last_access_edge));
  wait_edge(commit_edge + 2);
endtask

task automatic test_reg_brake();
  bit [15:0] brake_regs[4];
  bit [31:0] defined[4];
  bit [31:0] data;
  bit [31:0] other;
  bit err;
  longint mask;
  longint start;

  brake_field_name.delete();
  brake_field_addr.delete();
  brake_field_lsb.delete();
  brake_field_width.delete();
  brake_field_reset.delete();
  brake_field("BRAKE_CTRL.EN", 16'h0110, 0, 1, 1);
  brake_field("BRAKE_FILTER.ASSERT_WIDTH", 16'h0114, 0, 16, 4);
  brake_field("BRAKE_FILTER.DEASSERT_WIDTH", 16'h0114, 16, 16, 4);
  brake_field("BRAKE_CAP.RATIO", 16'h0118, 0, 8, 8);
  brake_field("BRAKE_CAP.DUTY", 16'h0118, 8, 6, 16);
  brake_field("BRAKE_RAMP.PERIOD", 16'h011C, 0, 10, 10);
  brake_field("BRAKE_RAMP.STEP", 16'h011C, 16, 8, 8);
  brake_field("BRAKE_RAMP.DUTY_STEP", 16'h011C, 24, 6, 2);
  brake_regs = '{16'h0110, 16'h0114, 16'h0118, 16'h011C};
  defined = '{32'h0000_0001, 32'hFFFF_FFFF, 32'h0000_3FFF, 32'h3FFF_03FF};

  // RESET VALUES
  apb_drv.read(REG_ID, data, err);
  tb_check(!err && data == 32'h4B50_0003 && data[15:0] == 16'd3,
           $sformatf("ID 0x%08h, revision 3 expected", data));
  foreach (brake_field_name[i]) begin
    checked_read(brake_field_addr[i], data);
    tb_check(brake_field_value(i, data) == brake_field_reset[i],
             $sformatf("%s reads %0d after reset, %0d expected", brake_field_name[i],
                       brake_field_value(i, data), brake_field_reset[i]));
  end
  apb_drv.read(REG_IRQ_EN, data, err);
  tb_check(!err && data == 0, $sformatf("IRQ_EN 0x%08h after reset", data));
  brake_status_bits(1'b0, 1'b0, 1'b0, "after reset");

  // UNDEFINED HW_STATE BITS
  apb_drv.read(REG_HW_STATE, data, err);
  other = 32'hFF00_0080;
  for (int z = NUM_PLANES; z < 8; z++) other |= (32'h1 << (8 + z)) | (32'h1 << (16 + z));
  tb_check(!err && (data & other) == 0,
           $sformatf("HW_STATE 0x%08h sets undefined bits (0x%08h)", data, other));

  // C HEADER FIELDS
  foreach (brake_field_name[i]) begin
    mask = kpu_hdr_field(brake_field_name[i]);
    tb_check(mask == longint'(brake_field_mask(i)),
             $sformatf("C header gives %s mask 0x%0h, the specification 0x%08h",
                       brake_field_name[i], mask, brake_field_mask(i)));
  end
  tb_check(kpu_hdr_field("STATUS.BRAKE") == 64'h1_0000, "C header STATUS.BRAKE is not bit 16");
  tb_check(kpu_hdr_field("HW_STATE.BRAKE") == 64'h20, "C header HW_STATE.BRAKE is not bit 5");
  tb_check(kpu_hdr_field("HW_STATE.BRAKE_RAMP") == 64'h40,
           "C header HW_STATE.BRAKE_RAMP is not bit 6");
  tb_check(kpu_hdr_field("LOCK.PIN") == 64'h2, "C header pin lock group is not bit 1");

  // EVERY FIELD ALL ONES AND ALL ZEROS
  // The other bits of the word take random values, reserved bits included.
  foreach (brake_field_name[i]) begin
    other = $urandom();
    checked_write(brake_field_addr[i], other | brake_field_mask(i));
    checked_read(brake_field_addr[i], data);
    tb_check(data == ((other | brake_field_mask(i)) & defined[brake_field_addr[i][3:2]]),
             $sformatf("%s all ones: read 0x%08h", brake_field_name[i], data));
    checked_write(brake_field_addr[i], other & ~brake_field_mask(i));
    checked_read(brake_field_addr[i], data);
    tb_check(data == ((other & ~brake_field_mask(i)) & defined[brake_field_addr[i][3:2]]),
             $sformatf("%s all zeros: read 0x%08h", brake_field_name[i], data));
  end
  foreach (brake_regs[r]) begin
    checked_write(brake_regs[r], 32'hFFFF_FFFF);
    checked_read(brake_regs[r], data);
    tb_check(data == defined[r], $sformatf("0x%04h reads 0x%08h after all ones, 0x%08h expected",
                                           brake_regs[r], data, defined[r]));
    checked_write(brake_regs[r], 32'h0);
    checked_read(brake_regs[r], data);
    tb_check(data == 0, $sformatf("0x%04h reads 0x%08h after all zeros", brake_regs[r], data));
  end

  // STATUS.BRAKE WITH EN CLEAR
  // A period of 2 ticks keeps the ramp below running for at least one tick,
  // and a step of 255 and 32 ends it there.
  checked_write(REG_BRAKE_CTRL, 32'h0);
  checked_write(REG_BRAKE_FILTER, 32'h0004_0004);
  checked_write(REG_BRAKE_CAP, 32'h0000_1008);
  checked_write(REG_BRAKE_RAMP, {2'd0, 6'd32, 8'd255, 6'd0, 10'd2});
  brake_commit_checked();
  quiet_status();
  checked_write(REG_IRQ_EN, 32'h1 << 16);
  wait_cycles(2);
  rec_start();
  tb_check(irq === 1'b0, "irq high with STATUS clear");
  u_pwrbrk.hold_low();
  wait_cycles(24);
  brake_status_bits(1'b1, 1'b1, 1'b0, "line low with EN clear");
  tb_check(irq === 1'b1, "irq low with STATUS.BRAKE and IRQ_EN bit 16 set");

  // CLEARS AND MASKS
  checked_write(REG_STATUS, 32'h1 << 16, 4'b1011);
  brake_status_bits(1'b1, 1'b1, 1'b0, "clear without the byte 2 strobe");
  tb_check(irq === 1'b1, "irq dropped by a clear without the byte 2 strobe");
  checked_write(REG_IRQ_EN, 32'h0000_FFFF);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b1, 1'b0, "IRQ_EN bit 16 cleared");
  checked_write(REG_IRQ_EN, 32'h1 << 16);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b0, 1'b1, "IRQ_EN bit 16 set");
  checked_write(REG_STATUS, 32'h1 << 16, 4'b0100);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b1, 1'b0, "STATUS.BRAKE cleared");
  wait_cycles(20);
  brake_status_bits(1'b0, 1'b1, 1'b0, "cleared while the line stays low");
  u_pwrbrk.hold_high();
  wait_cycles(24);
  brake_status_bits(1'b0, 1'b0, 1'b0, "line released with EN clear");
  tb_check(irq === 1'b0, "irq raised by a release");

  // EN SET: IN FORCE, RAMP AND IDLE
  checked_write(REG_BRAKE_CTRL, 32'h1);
  brake_commit_checked();
  checked_write(REG_STATUS, 32'h1);
  u_pwrbrk.hold_low();
  wait_cycles(24);
  brake_status_bits(1'b1, 1'b1, 1'b0, "brake in force");
  tb_check(irq === 1'b1, "irq low with the brake in force");
  u_pwrbrk.hold_high();
  wait_cycles(12);
  brake_status_bits(1'b1, 1'b0, 1'b1, "release ramp");
  start = longint'(cycle);
  do begin
    wait_cycles(50);
    apb_drv.read(REG_HW_STATE, data, err);
  end while (data[6] && longint'(cycle) < start + 40_000);
  brake_status_bits(1'b1, 1'b0, 1'b0, "ramp ended");
  checked_write(REG_STATUS, 32'h1 << 16);
  expect_irq_step(longint'(apb_drv.last_access_edge), 1'b1, 1'b0, "STATUS.BRAKE cleared at idle");

  // PIN GROUP LOCK
  foreach (brake_regs[r]) checked_write(brake_regs[r], defined[r] & 32'h0005_0005);
  checked_write(REG_LOCK, 32'h1 << 1);
  foreach (brake_regs[r]) begin
    apb_drv.write(brake_regs[r], 32'hFFFF_FFFF, 4'hF, err);
    void'(regs.predict_write(brake_regs[r], 32'hFFFF_FFFF, 4'hF,
                             longint'(apb_drv.last_access_edge)));
    tb_check(err, $sformatf("write to 0x%04h with the pin group locked answered no pslverr",
                            brake_regs[r]));
    checked_read(brake_regs[r], data);
    tb_check(data == (defined[r] & 32'h0005_0005),
             $sformatf("0x%04h reads 0x%08h after a refused write", brake_regs[r], data));
  end
  checked_write(REG_IRQ_EN, 32'h1_0001);
  checked_read(REG_IRQ_EN, data);
  rec_on = 1'b0;
endtask

// DISPATCH
task automatic dispatch_reg(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reg_reset_values":  test_reg_reset_values();
    "reg_access":        test_reg_access();
    "reg_pstrb":         test_reg_pstrb();
    "reg_unmapped":      test_reg_unmapped();
    "reg_windows":       test_reg_windows();
    "reg_lock":          test_reg_lock();
    "reg_commit":        test_reg_commit();
    "reg_usec":          test_reg_usec();
    "reg_usec_carry":    test_reg_usec_carry();
    "reg_status_race":   test_reg_status_race();
    "reg_irq":           test_reg_irq();
    "reg_reset_traffic": test_reg_reset_traffic();
    "reg_random":        test_reg_random();
    "reg_header":        test_reg_header();
    "reg_brake":         test_reg_brake();
    default:             found = 1'b0;
  endcase
endtask
