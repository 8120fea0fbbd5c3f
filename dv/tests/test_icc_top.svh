  // CURRENT LIMITER AT THE TOP
  localparam int ICC_TICK = 100;
  localparam int ICC_TOP_RATIO = 16 + 15 * 15;  // point 15 of the table below
  localparam int ICC_CAP_RATIO = 40;
  localparam int ICC_CAP_DUTY = 8;
  localparam int ICC_LIMIT = 500;
  localparam int ICC_LOW_CODE = 200;
  localparam int ICC_HIGH_CODE = 600;
  localparam int ICC_PEAK_BOUND = 10;  // toggle to the ratio of every core of the plane
  localparam bit [31:0] ICC_STATE_COMPARED = 32'hFF00_3FFF;  // all but AVERAGE

  task automatic icc_vf_table();
    for (int i = 0; i < 16; i++)
      reg_write(reg_vf_point(i), {16'd0, 8'(16 + 15 * i), 8'(8'h40 + 8 * i)});
  endtask

  task automatic icc_commit();
    reg_commit();
    reg_write(REG_STATUS, 32'h1);
  endtask

  function automatic bit icc_plane_at(input int z, input int ratio);
    for (int c = z * CORES_PER_PLANE; c < (z + 1) * CORES_PER_PLANE; c++)
      if (m_clk_ratio[c*8+:8] !== 8'(ratio)) return 1'b0;
    return 1'b1;
  endfunction

  task automatic icc_wait_plane(input int z, input int ratio, input int limit, input string why,
                                output int waited);
    waited = 0;
    while (!icc_plane_at(z, ratio) && waited <= limit) begin
      @(negedge clk);
      waited++;
    end
    tb_check(icc_plane_at(z, ratio),
             $sformatf("%s: plane %0d not at ratio %0d after %0d cycles", why, z, ratio, limit));
  endtask

  // ICC_STATE, HW_STATE.ICC_PEAK and STATUS bits 17 to 19 against the model,
  // read where none of them moves. The average moves at every run, so it
  // may take the model's value from before or after the read.
  task automatic icc_check_state(input int z, input string why);
    bit [31:0] data, expected, earlier;
    wait_cycles(4);
    earlier = sb.model.icc_state_word(z);
    reg_read(reg_icc_state(z), data);
    wait_cycles(4);
    expected = sb.model.icc_state_word(z);
    tb_check((data & ICC_STATE_COMPARED) == (expected & ICC_STATE_COMPARED),
             $sformatf("%s: ICC_STATE[%0d] 0x%08h, model 0x%08h (AVERAGE apart)", why, z,
                       data, expected));
    tb_check(data[23:14] == earlier[23:14] || data[23:14] == expected[23:14],
             $sformatf("%s: ICC_STATE[%0d].AVERAGE %0d, model %0d before the read and %0d after",
                       why, z, data[23:14], earlier[23:14], expected[23:14]));
    reg_read(REG_HW_STATE, data);
    tb_check(data[31:24] == sb.model.icc_hw_state(),
             $sformatf("%s: HW_STATE.ICC_PEAK 0x%02h, model 0x%02h", why, data[31:24],
                       sb.model.icc_hw_state()));
    reg_read(REG_STATUS, data);
    tb_check(data[19:17] == sb.model.icc_status(),
             $sformatf("%s: STATUS bits 19 to 17 %03b, model %03b", why, data[19:17],
                       sb.model.icc_status()));
  endtask

  // ICC_PEAK_TRIP
  // A sample at or above LIMIT on plane 0 caps its cores at CAP_CURRENT
  // within the bound, the scoreboard compares every cycle of the trip and
  // the release with the model, and a plane whose regulator stops reporting
  // is capped as an own limit once it is stale.
  task automatic icc_peak_trip();
    longint unsigned sent;
    int waited;

    sb_start();
    reg_write(REG_IRQ_EN, 32'h1);
    reg_write(REG_TIMEBASE, {16'd1, 16'(ICC_TICK)});
    reg_write(REG_RESOLVE_CTRL, {8'd0, 8'd1, 16'd100});
    icc_vf_table();
    for (int z = 0; z < NUM_PLANES; z++) begin
      imon_force(z, ICC_LOW_CODE);
      imon_set_period(z, 300 + 37 * z, 0.3);
    end
    reg_write(REG_CAP_CURRENT, {18'd0, 6'(ICC_CAP_DUTY), 8'(ICC_CAP_RATIO)});
    reg_write(REG_ICC_PEAK, {6'd0, 10'd16, 6'd0, 10'(ICC_LIMIT)});
    reg_write(REG_ICC_STALE, 32'd40);
    reg_write(REG_ICC_CTRL, {15'd0, 1'b0, 4'd0, 4'd4, 8'((1 << NUM_PLANES) - 1)});
    icc_commit();
    icc_wait_plane(0, ICC_TOP_RATIO, 40000, "boot to the top point", waited);
    icc_wait_plane(NUM_PLANES - 1, ICC_TOP_RATIO, 4000, "boot to the top point", waited);
    icc_check_state(0, "before the trip");
    reg_write(REG_STATUS, 32'h000E_0000);

    // TRIP
    imon_force(0, ICC_HIGH_CODE);
    imon_send(0, ICC_HIGH_CODE);
    sent = cycle;
    icc_wait_plane(0, ICC_CAP_RATIO, 40, "peak trip", waited);
    tb_check(cycle - sent <= ICC_PEAK_BOUND,
             $sformatf("peak trip: plane 0 capped %0d cycles after the toggle, bound %0d",
                       cycle - sent, ICC_PEAK_BOUND));
    tb_check(icc_plane_at(1, ICC_TOP_RATIO), "peak trip: plane 1 left the top point");
    wait_cycles(2000);
    icc_check_state(0, "during the trip");

    // RELEASE
    imon_force(0, ICC_LOW_CODE);
    imon_send(0, ICC_LOW_CODE);
    icc_wait_plane(0, ICC_TOP_RATIO, 4000, "release", waited);
    wait_cycles(500);
    icc_check_state(0, "after the release");

    // STALE PLANE
    imon_set_period(NUM_PLANES - 1, 0, 0.0);
    icc_wait_plane(NUM_PLANES - 1, ICC_CAP_RATIO, 45 * ICC_TICK, "stale plane", waited);
    wait_cycles(500);
    icc_check_state(NUM_PLANES - 1, "stale plane");
    imon_set_period(NUM_PLANES - 1, 333, 0.6);
    icc_wait_plane(NUM_PLANES - 1, ICC_TOP_RATIO, 4000, "stale plane reporting again", waited);
    icc_check_state(NUM_PLANES - 1, "stale plane reporting again");
    sb_finish("icc_peak_trip");
  endtask

  task automatic dispatch_icc_top(input string name, output bit found);
    found = 1'b1;
    case (name)
      "icc_peak_trip": icc_peak_trip();
      default: found = 1'b0;
    endcase
  endtask
