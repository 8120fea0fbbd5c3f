// Port-level assertions on the power brake's caps and PROCHOT_N.
module kpu_brake_checker #(
    parameter integer NUM_CORES   = 128,
    parameter integer NUM_SENSORS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [15:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,

    input logic                     pwrbrk_n_i,
    input logic                     prochot_n_oe,
    input logic [  NUM_SENSORS-1:0] sensor_toggle,
    input logic [NUM_CORES*8-1:0]   m_clk_ratio,
    input logic [  NUM_CORES-1:0]   core_clk_en,

    input logic [7:0] present_ratio,  // P
    input logic [5:0] present_duty    // Q
);

  localparam logic [13:0] WORD_COMMIT = 14'h0008 >> 2;
  localparam logic [13:0] WORD_TIMEBASE = 14'h0018 >> 2;
  localparam logic [13:0] WORD_PIN_CTRL = 14'h0100 >> 2;
  localparam logic [13:0] WORD_BRAKE_CTRL = 14'h0110 >> 2;
  localparam logic [13:0] WORD_BRAKE_FILTER = 14'h0114 >> 2;
  localparam logic [13:0] WORD_BRAKE_CAP = 14'h0118 >> 2;
  localparam logic [13:0] WORD_DUTY_CTRL = 14'h0710 >> 2;

  localparam integer BOUND = 8;       // 2 + W + 6 from the pin, less W
  localparam integer LOOSE = 6;       // cycles after a commit with either copy in force
  localparam integer QUIET = 16;      // cycles without a sensor sample or commit
  localparam integer DRIVE_LAG = 4;   // filter edge to the pin unit's output register
  localparam integer SAMPLE_LAG = 8;  // sensor_toggle to prochot_n_oe bound
  localparam integer FRAME_MAX = 1024;
  localparam integer PRESENT_LAG = 2;      // P to m_clk_ratio, commit rows of 4 less 2
  localparam integer PRESENT_LAG_PIN = 5;  // P after a filter edge, W + 8 less 3 + W
  localparam integer DUTY_LAG = 5;         // Q to core_clk_en, the pin bound

  // Nothing is judged before the first reset, so the random start state of
  // the block never counts.
  logic seen_reset = 1'b0;

  always_ff @(posedge clk) if (!rst_n) seen_reset <= 1'b1;

  wire live = seen_reset && rst_n;

  // APB WRITES THAT LANDED
  wire apb_wr = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && !s_apb_pslverr;
  wire [13:0] apb_word = s_apb_paddr[15:2];
  wire [31:0] strobe_mask = {{8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}},
                             {8{s_apb_pstrb[0]}}};
  wire commit_write = apb_wr && apb_word == WORD_COMMIT && s_apb_pstrb[0] && s_apb_pwdata[0];

  function automatic logic [31:0] merged(input logic [31:0] old_value);
    return (old_value & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
  endfunction

  // SHADOW AND ACTIVE COPIES
  localparam logic [31:0] RESET_TIMEBASE = {6'd0, 10'd1, 6'd0, 10'd425};
  localparam logic [31:0] RESET_PIN_CTRL = 32'h0000_FF01;
  localparam logic [31:0] RESET_BRAKE_CTRL = 32'h1;
  localparam logic [31:0] RESET_BRAKE_FILTER = {16'd4, 16'd4};
  localparam logic [31:0] RESET_BRAKE_CAP = {18'd0, 6'd16, 8'd8};
  localparam logic [31:0] RESET_DUTY_CTRL = 32'h1;

  logic [31:0] timebase_shadow, pin_ctrl_shadow, ctrl_shadow, filter_shadow, cap_shadow, duty_ctrl_shadow;
  logic [31:0] timebase_active, pin_ctrl_active, ctrl_active, filter_active, cap_active, duty_ctrl_active;
  logic [31:0] pin_ctrl_old, ctrl_old, filter_old, cap_old;
  logic        pending;

  // TIMEBASE
  // Counts compare with greater-or-equal, so a lowered limit ends the count
  // in progress at once.
  int tick_count;
  int tick_index;

  wire [9:0] tick_cycles = timebase_active[9:0];
  wire [9:0] interval_ticks = timebase_active[25:16];
  wire tick = tick_count + 1 >= ((tick_cycles == 10'd0) ? 1 : int'(tick_cycles));
  wire interval = tick && tick_index + 1 >= ((interval_ticks == 10'd0) ? 1 : int'(interval_ticks));
  wire commit = interval && pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= 0;
      tick_index <= 0;
    end else begin
      tick_count <= tick ? 0 : tick_count + 1;
      if (interval) tick_index <= 0;
      else if (tick) tick_index <= tick_index + 1;
    end
  end

  // COMMIT
  int since_commit;       // edges since the last commit edge
  int since_duty_change;  // edges since a commit that moved a field of the duty bound
  int since_slot_change;  // edges since reset or a commit that moved SLOT_CYCLES

  wire duty_fields_move = commit && (
      ctrl_shadow[0] != ctrl_active[0] || filter_shadow[15:0] != filter_active[15:0] ||
      cap_shadow[13:8] != cap_active[13:8] || duty_ctrl_shadow[5:0] != duty_ctrl_active[5:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timebase_shadow  <= RESET_TIMEBASE;
      pin_ctrl_shadow  <= RESET_PIN_CTRL;
      ctrl_shadow      <= RESET_BRAKE_CTRL;
      filter_shadow    <= RESET_BRAKE_FILTER;
      cap_shadow       <= RESET_BRAKE_CAP;
      duty_ctrl_shadow <= RESET_DUTY_CTRL;
      timebase_active  <= RESET_TIMEBASE;
      pin_ctrl_active  <= RESET_PIN_CTRL;
      ctrl_active      <= RESET_BRAKE_CTRL;
      filter_active    <= RESET_BRAKE_FILTER;
      cap_active       <= RESET_BRAKE_CAP;
      duty_ctrl_active <= RESET_DUTY_CTRL;
      pin_ctrl_old     <= RESET_PIN_CTRL;
      ctrl_old         <= RESET_BRAKE_CTRL;
      filter_old       <= RESET_BRAKE_FILTER;
      cap_old          <= RESET_BRAKE_CAP;
      pending          <= 1'b0;
      since_commit     <= LOOSE + QUIET;
      since_duty_change <= FRAME_MAX + BOUND;
      since_slot_change <= 0;  // slot counters restart
    end else begin
      if (apb_wr) begin
        case (apb_word)
          WORD_TIMEBASE: timebase_shadow <= merged(timebase_shadow);
          WORD_PIN_CTRL: pin_ctrl_shadow <= merged(pin_ctrl_shadow);
          WORD_BRAKE_CTRL: ctrl_shadow <= merged(ctrl_shadow);
          WORD_BRAKE_FILTER: filter_shadow <= merged(filter_shadow);
          WORD_BRAKE_CAP: cap_shadow <= merged(cap_shadow);
          WORD_DUTY_CTRL: duty_ctrl_shadow <= merged(duty_ctrl_shadow);
          default: ;
        endcase
      end

      if (commit) begin
        timebase_active  <= timebase_shadow;
        pin_ctrl_active  <= pin_ctrl_shadow;
        ctrl_active      <= ctrl_shadow;
        filter_active    <= filter_shadow;
        cap_active       <= cap_shadow;
        duty_ctrl_active <= duty_ctrl_shadow;
        pin_ctrl_old     <= pin_ctrl_active;
        ctrl_old         <= ctrl_active;
        filter_old       <= filter_active;
        cap_old          <= cap_active;
        since_commit     <= 0;
      end else if (since_commit < LOOSE + QUIET) begin
        since_commit <= since_commit + 1;
      end

      if (duty_fields_move) since_duty_change <= 0;
      else if (since_duty_change < FRAME_MAX + BOUND) since_duty_change <= since_duty_change + 1;

      if (commit && duty_ctrl_shadow[5:0] != duty_ctrl_active[5:0]) since_slot_change <= 0;
      else if (since_slot_change < FRAME_MAX + BOUND) since_slot_change <= since_slot_change + 1;

      if (commit_write) pending <= 1'b1;
      else if (commit) pending <= 1'b0;
    end
  end

  // LOOSER OF THE TWO COPIES
  // A commit reaches the cores at edge 4 (the width at edge 5), so for a few
  // cycles after it either copy may be the one in force.
  function automatic int width_of(input logic [15:0] field);
    return (field == 16'd0) ? 1 : int'(field);
  endfunction

  function automatic int duty_of(input logic [5:0] field);
    return (field > 6'd32) ? 32 : int'(field);
  endfunction

  wire loose = since_commit < LOOSE;
  wire enable_loose = ctrl_active[0] && (!loose || ctrl_old[0]);
  wire out_en_loose = pin_ctrl_active[1] || (loose && pin_ctrl_old[1]);
  wire [7:0] ratio_loose = (loose && cap_old[7:0] > cap_active[7:0]) ? cap_old[7:0] : cap_active[7:0];
  wire [5:0] duty_loose = 6'(duty_of(cap_active[13:8]));
  wire [5:0] slot_cycles = (duty_ctrl_active[5:0] == 6'd0) ? 6'd1 :
      (duty_ctrl_active[5:0] > 6'd32) ? 6'd32 : duty_ctrl_active[5:0];
  int width_loose;

  always_comb begin
    width_loose = width_of(filter_active[15:0]);
    if (loose && width_of(filter_old[15:0]) > width_loose) width_loose = width_of(filter_old[15:0]);
  end

  // LINE HISTORY
  // low_run counts the edges since reset that sampled the pin low in a row.
  int low_run;

  always_ff @(posedge clk) begin
    if (!rst_n) low_run <= 0;
    else if (pwrbrk_n_i === 1'b0) low_run <= low_run + 1;
    else low_run <= 0;
  end

  wire capped = enable_loose && low_run >= width_loose + BOUND;

  // RATIO CAP
  logic [NUM_CORES-1:0] ratio_above;

  always_comb
    for (int c = 0; c < NUM_CORES; c++) ratio_above[c] = m_clk_ratio[c*8+:8] > ratio_loose;

  a_ratio_capped :
  assert property (@(posedge clk) !(live && capped) || ratio_above == '0)
  else $error("core ratio above BRAKE_CAP.RATIO %0d after PWRBRK_N low for %0d cycles (cores %h)",
              $sampled(ratio_loose), $sampled(low_run), $sampled(ratio_above));

  // DUTY CAP
  // Slot s is enabled when its reversal is below the duty, so the slots of a
  // lower duty are a subset of those of a higher one. Any 32 slots in a row
  // then hold at most Q times SLOT_CYCLES enabled cycles while every duty of
  // the window is at or below Q.
  bit [NUM_CORES-1:0] enable_history[FRAME_MAX];
  logic [9:0] history_at;  // FRAME_MAX entries
  int frame_cycles;
  int enabled_count[NUM_CORES];

  always_ff @(posedge clk) begin
    int length;
    length = 32 * int'(slot_cycles);
    if (length != frame_cycles) begin
      // recount a new frame length from the history
      for (int c = 0; c < NUM_CORES; c++) begin
        enabled_count[c] = int'(core_clk_en[c] === 1'b1);
        for (int k = 1; k < length; k++) enabled_count[c] += int'(enable_history[10'(history_at - k)][c]);
      end
    end else begin
      for (int c = 0; c < NUM_CORES; c++)
        enabled_count[c] += int'(core_clk_en[c] === 1'b1) - int'(enable_history[10'(history_at - length)][c]);
    end
    for (int c = 0; c < NUM_CORES; c++) enable_history[history_at][c] <= core_clk_en[c] === 1'b1;
    if (!rst_n) begin
      history_at <= '0;
      frame_cycles <= 0;
    end else begin
      history_at <= history_at + 10'd1;
      frame_cycles <= length;
    end
  end

  // The frame must lie wholly after the duty latency and after any commit
  // that moved the bound.
  wire frame_capped = enable_loose && low_run >= width_loose + BOUND + frame_cycles &&
      since_duty_change >= frame_cycles + BOUND;
  logic [NUM_CORES-1:0] duty_above;

  always_comb
    for (int c = 0; c < NUM_CORES; c++)
      duty_above[c] = enabled_count[c] > int'(duty_loose) * int'(slot_cycles);

  a_duty_capped :
  assert property (@(posedge clk) !(live && frame_capped) || duty_above == '0)
  else $error("more than %0d enabled cycles in a frame of %0d after PWRBRK_N low for %0d cycles (cores %h)",
              $sampled(int'(duty_loose) * int'(slot_cycles)), $sampled(frame_cycles), $sampled(low_run),
              $sampled(duty_above));

  // PROCHOT_N
  // The brake never drives the pin. The drive needs PROCHOT_OUT_EN, and only
  // a sample within its bound of 8 or a commit can move it, so it must hold
  // across every change of the brake's filtered state away from those. The
  // commit margin stays at 16 because a SENSOR_RANGE or SENSOR_TRIM commit
  // can move chip hot and has no stated latency.
  logic sync_1, sync_2, brake_state;
  int filter_count;
  int since_brake_edge;
  int since_sample;
  logic [NUM_SENSORS-1:0] toggle_prev;

  always_ff @(posedge clk) begin
    toggle_prev <= sensor_toggle;
    if (!rst_n) begin
      sync_1 <= 1'b1;
      sync_2 <= 1'b1;
      brake_state <= 1'b0;
      filter_count <= 0;
      since_brake_edge <= DRIVE_LAG + 1;
      since_sample <= 0;
    end else begin
      sync_1 <= pwrbrk_n_i;
      sync_2 <= sync_1;
      if (sync_2 == brake_state) begin
        if (filter_count + 1 >= width_of(brake_state ? filter_active[31:16] : filter_active[15:0])) begin
          brake_state <= !brake_state;
          filter_count <= 0;
          since_brake_edge <= 0;
        end else begin
          filter_count <= filter_count + 1;
          if (since_brake_edge <= DRIVE_LAG) since_brake_edge <= since_brake_edge + 1;
        end
      end else begin
        filter_count <= 0;
        if (since_brake_edge <= DRIVE_LAG) since_brake_edge <= since_brake_edge + 1;
      end
      if (sensor_toggle != toggle_prev) since_sample <= 0;
      else if (since_sample < QUIET) since_sample <= since_sample + 1;
    end
  end

  logic oe_prev;

  always_ff @(posedge clk) oe_prev <= prochot_n_oe;

  wire quiet = since_sample >= SAMPLE_LAG && since_commit >= QUIET;
  wire after_brake_edge = since_brake_edge <= DRIVE_LAG;

  a_no_drive_without_out_en :
  assert property (@(posedge clk) !(live && since_commit >= LOOSE && !out_en_loose) || !prochot_n_oe)
  else $error("prochot_n_oe high with PROCHOT_OUT_EN clear");

  a_drive_steady_at_brake :
  assert property (@(posedge clk) !(live && quiet && after_brake_edge) || prochot_n_oe == oe_prev)
  else $error("prochot_n_oe moved %0d cycles after the brake's filtered state changed, %0d after a sample, with no commit",
              $sampled(since_brake_edge), $sampled(since_sample));

  // PRESENT CAPS
  // P and Q are not at the ports, so the bind takes them from the outputs of
  // kpu_resolve_brake. A fall of P reaches the cores two edges later (the
  // commit rows of 4, P moving at edge 2), and within five after the filter
  // asserts (W + 8 from the pin, P moving at edge 3 + W). Every other source
  // only lowers a core, so P is an upper bound in every state, idle included.
  logic state_prev;
  int since_assert;  // edges since the modelled filtered state asserted

  always_ff @(posedge clk) begin
    state_prev <= brake_state;
    if (!rst_n) since_assert <= PRESENT_LAG_PIN;
    else if (brake_state && !state_prev) since_assert <= 0;
    else if (since_assert < PRESENT_LAG_PIN) since_assert <= since_assert + 1;
  end

  logic [7:0] ratio_history[PRESENT_LAG_PIN];  // P of the edges before, latest first
  logic [7:0] ratio_room;

  always_ff @(posedge clk) begin
    ratio_history[0] <= present_ratio;
    for (int i = 1; i < PRESENT_LAG_PIN; i++) ratio_history[i] <= ratio_history[i-1];
  end

  always_comb begin
    ratio_room = present_ratio;
    for (int i = 0; i < PRESENT_LAG_PIN; i++)
      if ((i < PRESENT_LAG || since_assert < PRESENT_LAG_PIN) && ratio_history[i] > ratio_room)
        ratio_room = ratio_history[i];
  end

  logic [NUM_CORES-1:0] ratio_above_present;

  always_comb
    for (int c = 0; c < NUM_CORES; c++) ratio_above_present[c] = m_clk_ratio[c*8+:8] > ratio_room;

  a_ratio_present :
  assert property (@(posedge clk) !live || ratio_above_present == '0)
  else $error("core ratio above P %0d, the highest P of the last %0d cycles (cores %h)",
              $sampled(ratio_room), $sampled(since_assert < PRESENT_LAG_PIN) ? PRESENT_LAG_PIN : PRESENT_LAG,
              $sampled(ratio_above_present));

  // The frame count of the duty cap is bounded by the highest Q from DUTY_LAG
  // edges before the frame to its end. Edges in or before reset count as a Q
  // of 32.
  int edge_count;
  int duty_above_at[32];  // last edge at which Q was above the index

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_count <= 0;
      for (int v = 0; v < 32; v++) duty_above_at[v] <= 0;
    end else begin
      edge_count <= edge_count + 1;
      for (int v = 0; v < 32; v++) if (present_duty > 6'(v)) duty_above_at[v] <= edge_count;
    end
  end

  int duty_room;
  logic [NUM_CORES-1:0] duty_above_present;

  always_comb begin
    duty_room = 0;
    for (int v = 0; v < 32; v++)
      if (duty_above_at[v] >= edge_count - frame_cycles - DUTY_LAG) duty_room = v + 1;
    for (int c = 0; c < NUM_CORES; c++)
      duty_above_present[c] = enabled_count[c] > duty_room * int'(slot_cycles);
  end

  wire slot_steady = since_slot_change >= frame_cycles + BOUND;

  a_duty_present :
  assert property (@(posedge clk) !(live && slot_steady) || duty_above_present == '0)
  else $error("more than %0d enabled cycles in a frame of %0d, Q at most %0d (cores %h)",
              $sampled(duty_room * int'(slot_cycles)), $sampled(frame_cycles), $sampled(duty_room),
              $sampled(duty_above_present));

endmodule

// Sizes come from the port widths. P and Q are read from inside the
// hierarchy, so the checker does not bind to a flat netlist.
bind kpu_top kpu_brake_checker #(
    .NUM_CORES  ($bits(core_clk_en)),
    .NUM_SENSORS($bits(sensor_toggle))
) u_brake_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .pwrbrk_n_i   (pwrbrk_n_i),
    .prochot_n_oe (prochot_n_oe),
    .sensor_toggle(sensor_toggle),
    .m_clk_ratio  (m_clk_ratio),
    .core_clk_en  (core_clk_en),
    .present_ratio(u_resolve.u_brake.brake_ratio),
    .present_duty (u_resolve.u_brake.brake_duty)
);

// Assertions on the brake's present caps, period count and ramp gate.
module kpu_brake_cap_checker #(
    parameter integer NUM_PLANES = 8,
    parameter integer GATE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic tick,

    input logic       brake,
    input logic       cfg_brake_en,
    input logic [7:0] cfg_brake_ratio,
    input logic [5:0] cfg_brake_duty,
    input logic       ratio_lowered,
    input logic       duty_lowered,
    input logic [9:0] cfg_ramp_period,
    input logic [7:0] cfg_ramp_step,
    input logic [5:0] cfg_ramp_duty_step,

    input logic [NUM_PLANES-1:0] plane_caught_up,

    input logic [7:0] brake_ratio_next,
    input logic [5:0] brake_duty_next,
    input logic [7:0] brake_ratio,
    input logic [5:0] brake_duty,
    input logic       brake_ramp
);

  localparam integer HOLD_OFF = GATE_DEPTH + 2;  // changes of P and Q that close the gate behind them

  logic seen_reset = 1'b0;

  always_ff @(posedge clk) if (!rst_n) seen_reset <= 1'b1;

  // PROGRAMMED VALUES
  wire       in_force = brake && cfg_brake_en;
  wire [5:0] duty_cap = (cfg_brake_duty > 6'd32) ? 6'd32 : cfg_brake_duty;
  wire [9:0] period = (cfg_ramp_period == 10'd0) ? 10'd1 : cfg_ramp_period;
  wire [8:0] ratio_stepped = {1'b0, brake_ratio} + ((cfg_ramp_step == 8'd0) ? 9'd1 : {1'b0, cfg_ramp_step});
  wire [6:0] duty_stepped = {1'b0, brake_duty} + ((cfg_ramp_duty_step == 6'd0) ? 7'd1 : {1'b0, cfg_ramp_duty_step});
  wire [7:0] ratio_step_top = (ratio_stepped > 9'd255) ? 8'd255 : ratio_stepped[7:0];
  wire [5:0] duty_step_top = (duty_stepped > 7'd32) ? 6'd32 : duty_stepped[5:0];
  wire       at_rest = brake_ratio == 8'd255 && brake_duty == 6'd32;

  // RAMP, PERIOD COUNT AND GATE
  // The ramp runs from the first cycle out of force until the caps are back
  // at 255 and 32. The gate needs every plane's bits, one register behind
  // plane_caught_up, and caps that have held for HOLD_OFF cycles.
  logic       braked_prev;  // in force or ramping in the cycle before
  logic [9:0] count;
  logic       all_caught_up;
  logic [HOLD_OFF-2:0] caps_held;
  logic [7:0] ratio_prev;
  logic [5:0] duty_prev;

  wire ramping = !in_force && braked_prev && !at_rest;
  wire caps_steady = brake_ratio == ratio_prev && brake_duty == duty_prev;
  wire gate = all_caught_up && caps_steady && &caps_held;
  wire [10:0] count_with_tick = {1'b0, count} + 11'd1;
  wire boundary = ramping && tick && gate && count_with_tick >= {1'b0, period};

  always_ff @(posedge clk) begin
    ratio_prev <= brake_ratio;
    duty_prev <= brake_duty;
    all_caught_up <= &plane_caught_up;
    if (!rst_n) begin
      braked_prev <= 1'b0;
      count <= '0;
      caps_held <= '0;
    end else begin
      braked_prev <= in_force || ramping;
      if (!ramping || boundary || (tick && !gate)) count <= '0;
      else if (tick) count <= count_with_tick[9:0];
      caps_held <= {caps_held[HOLD_OFF-3:0], caps_steady};
    end
  end

  // HISTORY FOR THE ONE-EXPRESSION FORMS
  logic       checking;
  logic       was_in_force;
  logic       was_released;
  logic       was_boundary;
  logic       was_ratio_lowered;
  logic       was_duty_lowered;
  logic       was_ratio_lowered_2;
  logic       was_duty_lowered_2;
  logic [7:0] was_ratio;
  logic [5:0] was_duty;
  logic [7:0] was_ratio_next;
  logic [5:0] was_duty_next;
  logic [7:0] was_ratio_cap;
  logic [5:0] was_duty_cap;
  logic [7:0] was_ratio_step_top;
  logic [5:0] was_duty_step_top;

  always_ff @(posedge clk) begin
    checking <= seen_reset && rst_n;
    was_in_force <= in_force;
    was_released <= !in_force && braked_prev;
    was_boundary <= boundary;
    was_ratio_lowered <= ratio_lowered;
    was_duty_lowered <= duty_lowered;
    was_ratio_lowered_2 <= was_ratio_lowered;
    was_duty_lowered_2 <= was_duty_lowered;
    was_ratio <= brake_ratio;
    was_duty <= brake_duty;
    was_ratio_next <= brake_ratio_next;
    was_duty_next <= brake_duty_next;
    was_ratio_cap <= cfg_brake_ratio;
    was_duty_cap <= duty_cap;
    was_ratio_step_top <= ratio_step_top;
    was_duty_step_top <= duty_step_top;
  end

  wire live = checking && rst_n;

  // NEXT VALUES
  a_next_ratio :
  assert property (@(posedge clk) !live || brake_ratio == was_ratio_next)
  else $error("P is %0d, its next value was %0d", $sampled(brake_ratio), $sampled(was_ratio_next));

  a_next_duty :
  assert property (@(posedge clk) !live || brake_duty == was_duty_next)
  else $error("Q is %0d, its next value was %0d", $sampled(brake_duty), $sampled(was_duty_next));

  a_duty_range :
  assert property (@(posedge clk) !live || brake_duty <= 6'd32)
  else $error("Q is %0d, above 32", $sampled(brake_duty));

  // IN FORCE
  a_ratio_in_force :
  assert property (@(posedge clk) !(live && was_in_force) ||
      brake_ratio == ((was_ratio_cap < was_ratio) ? was_ratio_cap : was_ratio))
  else $error("P %0d after a cycle in force, BRAKE_CAP.RATIO %0d, P before %0d", $sampled(brake_ratio),
              $sampled(was_ratio_cap), $sampled(was_ratio));

  a_duty_in_force :
  assert property (@(posedge clk) !(live && was_in_force) ||
      brake_duty == ((was_duty_cap < was_duty) ? was_duty_cap : was_duty))
  else $error("Q %0d after a cycle in force, BRAKE_CAP.DUTY %0d, Q before %0d", $sampled(brake_duty),
              $sampled(was_duty_cap), $sampled(was_duty));

  // RISES
  // A cap rises only at a period boundary with the gate open, and by at most
  // the step active in the boundary's cycle.
  a_ratio_rise :
  assert property (@(posedge clk) !(live && brake_ratio > was_ratio) ||
      was_boundary && brake_ratio <= was_ratio_step_top)
  else $error("P rose from %0d to %0d %s", $sampled(was_ratio), $sampled(brake_ratio),
              $sampled(was_boundary) ? $sformatf("beyond the step to %0d", $sampled(was_ratio_step_top)) :
                             "outside a period boundary with the gate open");

  a_duty_rise :
  assert property (@(posedge clk) !(live && brake_duty > was_duty) ||
      was_boundary && brake_duty <= was_duty_step_top)
  else $error("Q rose from %0d to %0d %s", $sampled(was_duty), $sampled(brake_duty),
              $sampled(was_boundary) ? $sformatf("beyond the step to %0d", $sampled(was_duty_step_top)) :
                             "outside a period boundary with the gate open");

  // FALLS OUT OF FORCE
  // Out of force only a commit's lowered field moves a cap down, to the new
  // field, at once or one cycle after a step.
  a_ratio_fall :
  assert property (@(posedge clk) !(live && brake_ratio < was_ratio && !was_in_force) ||
      (was_ratio_lowered || was_ratio_lowered_2) && brake_ratio == was_ratio_cap)
  else $error("P fell from %0d to %0d out of force, with no lowered BRAKE_CAP.RATIO (%0d)", $sampled(was_ratio),
              $sampled(brake_ratio), $sampled(was_ratio_cap));

  a_duty_fall :
  assert property (@(posedge clk) !(live && brake_duty < was_duty && !was_in_force) ||
      (was_duty_lowered || was_duty_lowered_2) && brake_duty == was_duty_cap)
  else $error("Q fell from %0d to %0d out of force, with no lowered BRAKE_CAP.DUTY (%0d)", $sampled(was_duty),
              $sampled(brake_duty), $sampled(was_duty_cap));

  // IDLE AND RAMP FLAG
  // BRAKE_RAMP is registered, so it rises one cycle into the ramp and falls
  // with the step that brings the caps to rest.
  a_rest_when_idle :
  assert property (@(posedge clk) !(live && !in_force && !braked_prev) || at_rest)
  else $error("P %0d and Q %0d while the brake is idle", $sampled(brake_ratio), $sampled(brake_duty));

  a_ramp_flag :
  assert property (@(posedge clk) !live || brake_ramp == (was_released && !at_rest))
  else $error("BRAKE_RAMP %0b with P %0d and Q %0d, the brake %s in the cycle before", $sampled(brake_ramp),
              $sampled(brake_ratio), $sampled(brake_duty),
              $sampled(was_released) ? "released or ramping" : "in force or idle");

endmodule

bind kpu_resolve_brake kpu_brake_cap_checker #(
    .NUM_PLANES(NUM_PLANES),
    .GATE_DEPTH(GATE_DEPTH)
) u_brake_cap_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .tick              (tick),
    .brake             (brake),
    .cfg_brake_en      (cfg_brake_en),
    .cfg_brake_ratio   (cfg_brake_ratio),
    .cfg_brake_duty    (cfg_brake_duty),
    .ratio_lowered     (ratio_lowered),
    .duty_lowered      (duty_lowered),
    .cfg_ramp_period   (cfg_ramp_period),
    .cfg_ramp_step     (cfg_ramp_step),
    .cfg_ramp_duty_step(cfg_ramp_duty_step),
    .plane_caught_up   (plane_caught_up),
    .brake_ratio_next  (brake_ratio_next),
    .brake_duty_next   (brake_duty_next),
    .brake_ratio       (brake_ratio),
    .brake_duty        (brake_duty),
    .brake_ramp        (brake_ramp)
);
