// Proof harness for the current peak source of two planes through the resolver to their cores' caps.
module kpu_icc_formal (
    input wire clk,
    input wire rst_n,

    // limiter
    input wire [19:0] vr_imon,
    input wire [ 1:0] vr_imon_toggle,
    input wire        tick,
    input wire [ 1:0] icc_en,
    input wire [ 3:0] icc_shift,
    input wire        icc_loop_en,
    input wire [ 9:0] icc_limit,
    input wire [ 9:0] icc_hyst,
    input wire [ 9:0] icc_sustained,
    input wire [15:0] icc_stale_ticks,
    input wire [15:0] icc_kp,
    input wire [15:0] icc_ki,
    input wire [ 7:0] icc_backoff,
    input wire [ 7:0] point0_ratio,
    input wire [ 7:0] point15_ratio,

    // resolver
    input wire        prochot_ext,
    input wire [ 1:0] vrhot,
    input wire [ 1:0] zone_warm,
    input wire        therm_hot,
    input wire        thermtrip,
    input wire [ 1:0] droop_skip,
    input wire [ 1:0] droop_heavy,
    input wire [15:0] power_ratio,
    input wire [15:0] plane_ceiling,
    input wire [ 1:0] plane_ceiling_top,
    input wire [15:0] plane_top_ratio,
    input wire [ 1:0] m_clk_ack,
    input wire        brake,
    input wire        cfg_brake_en,
    input wire [ 7:0] cfg_brake_ratio,
    input wire [ 5:0] cfg_brake_duty,
    input wire        brake_ratio_lowered,
    input wire        brake_duty_lowered,
    input wire [ 9:0] cfg_ramp_period,
    input wire [ 7:0] cfg_ramp_step,
    input wire [ 5:0] cfg_ramp_duty_step,
    input wire [ 7:0] cfg_current_ratio,
    input wire [ 5:0] cfg_current_duty,
    input wire [ 7:0] cfg_prochot_ratio,
    input wire [ 5:0] cfg_prochot_duty,
    input wire [ 7:0] cfg_vrhot_ratio,
    input wire [ 5:0] cfg_vrhot_duty,
    input wire [ 7:0] cfg_thermal_ratio,
    input wire [ 5:0] cfg_thermal_duty,
    input wire [ 7:0] cfg_droop_ratio,
    input wire [ 7:0] cfg_trip_ratio,
    input wire [15:0] cfg_sw_ratio,
    input wire [11:0] cfg_sw_duty,
    input wire [15:0] cfg_dwell,
    input wire [ 7:0] cfg_hyst
);

  localparam integer PLANES = 2;
  localparam integer LATENCY = 3;  // in-force flag to m_clk_ratio and core_duty

  wire [ 1:0] plane_held;
  wire [ 1:0] plane_raising;
  wire [ 1:0] plane_brake_caught_up;
  wire [ 7:0] present_ratio;
  wire [15:0] plane_ratio_max;
  wire [ 1:0] peak_cap_active;
  wire [ 1:0] peak_event;
  wire [15:0] current_cap;
  wire [ 1:0] current_cap_active;
  wire [ 1:0] peak_state;
  wire [ 1:0] imon_stale;
  wire [15:0] m_clk_ratio;
  wire [11:0] core_duty;

  kpu_icc #(
      .NUM_PLANES(PLANES)
  ) u_icc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .vr_imon              (vr_imon),
      .vr_imon_toggle       (vr_imon_toggle),
      .tick                 (tick),
      .icc_en               (icc_en),
      .icc_shift            (icc_shift),
      .icc_loop_en          (icc_loop_en),
      .icc_limit            (icc_limit),
      .icc_hyst             (icc_hyst),
      .icc_sustained        (icc_sustained),
      .icc_stale_ticks      (icc_stale_ticks),
      .icc_kp               (icc_kp),
      .icc_ki               (icc_ki),
      .icc_backoff          (icc_backoff),
      .point0_ratio         (point0_ratio),
      .point15_ratio        (point15_ratio),
      .plane_held           (plane_held),
      .plane_raising        (plane_raising),
      .plane_brake_caught_up(plane_brake_caught_up),
      .present_ratio        (present_ratio),
      .plane_ratio_max      (plane_ratio_max),
      .peak_cap_active      (peak_cap_active),
      .peak_event           (peak_event),
      .current_cap          (current_cap),
      .current_cap_active   (current_cap_active),
      .peak_state           (peak_state),
      .imon_valid           (),
      .imon_stale           (imon_stale),
      .imon_sample          (),
      .imon_average         (),
      .status_peak_set      (),
      .status_stale_set     (),
      .status_floor_set     (),
      .event_peak_assert    (),
      .event_peak_release   (),
      .event_stale          (),
      .run_busy             ()
  );

  kpu_resolve #(
      .NUM_CORES (PLANES),
      .NUM_PLANES(PLANES)
  ) u_resolve (
      .clk                  (clk),
      .rst_n                (rst_n),
      .prochot_ext          (prochot_ext),
      .vrhot                (vrhot),
      .zone_warm            (zone_warm),
      .therm_hot            (therm_hot),
      .thermtrip            (thermtrip),
      .droop_skip           (droop_skip),
      .droop_heavy          (droop_heavy),
      .power_ratio          (power_ratio),
      .plane_ceiling        (plane_ceiling),
      .plane_ceiling_top    (plane_ceiling_top),
      .plane_top_ratio      (plane_top_ratio),
      .tick                 (tick),
      .brake                (brake),
      .cfg_brake_en         (cfg_brake_en),
      .cfg_brake_ratio      (cfg_brake_ratio),
      .cfg_brake_duty       (cfg_brake_duty),
      .brake_ratio_lowered  (brake_ratio_lowered),
      .brake_duty_lowered   (brake_duty_lowered),
      .cfg_ramp_period      (cfg_ramp_period),
      .cfg_ramp_step        (cfg_ramp_step),
      .cfg_ramp_duty_step   (cfg_ramp_duty_step),
      .brake_ramp           (),
      .evt_brake_ramp_end   (),
      .peak_cap_active      (peak_cap_active),
      .peak_event           (peak_event),
      .current_cap          (current_cap),
      .current_cap_active   (current_cap_active),
      .cfg_current_ratio    (cfg_current_ratio),
      .cfg_current_duty     (cfg_current_duty),
      .plane_held           (plane_held),
      .plane_ratio_max      (plane_ratio_max),
      .plane_raising        (plane_raising),
      .plane_brake_caught_up(plane_brake_caught_up),
      .m_clk_ack            (m_clk_ack),
      .cfg_prochot_ratio    (cfg_prochot_ratio),
      .cfg_prochot_duty     (cfg_prochot_duty),
      .cfg_vrhot_ratio      (cfg_vrhot_ratio),
      .cfg_vrhot_duty       (cfg_vrhot_duty),
      .cfg_thermal_ratio    (cfg_thermal_ratio),
      .cfg_thermal_duty     (cfg_thermal_duty),
      .cfg_droop_ratio      (cfg_droop_ratio),
      .cfg_trip_ratio       (cfg_trip_ratio),
      .cfg_sw_ratio         (cfg_sw_ratio),
      .cfg_sw_duty          (cfg_sw_duty),
      .cfg_dwell            (cfg_dwell),
      .cfg_hyst             (cfg_hyst),
      .m_clk_ratio          (m_clk_ratio),
      .core_duty            (core_duty),
      .core_skip            (),
      .core_cause           (),
      .plane_need_ratio     (),
      .core_settled         (),
      .usable_ratio         (),
      .core_window          (),
      .present_ratio        (present_ratio)
  );

  // RESET IN THE FIRST CYCLE
  reg       first = 1'b1;
  reg [2:0] run;  // cycles since reset, saturating

  always @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n) run <= 3'd0;
    else if (run != 3'd7) run <= run + 3'd1;
  end

  always @(*) if (first) assume (!rst_n);

  // A toggle level present when reset ends is not a sample. The toggle is
  // held steady in reset and for the synchronizer's depth after it, where a
  // change cannot be told apart from that level.
  reg [1:0] toggle_prev;

  always @(posedge clk) toggle_prev <= vr_imon_toggle;

  always @(*) if (!rst_n || run < 3) assume (vr_imon_toggle == toggle_prev);

  // CAPTURE
  // Edges 1 and 2 synchronize the toggle and edge 3 captures the code.
  reg [1:0] toggle_one;
  reg [1:0] toggle_two;
  reg [1:0] toggle_three;

  always @(posedge clk) begin
    toggle_one   <= vr_imon_toggle;
    toggle_two   <= toggle_one;
    toggle_three <= toggle_two;
  end

  wire [1:0] capture = (rst_n && run >= 3) ? toggle_two ^ toggle_three : 2'b00;

  // PEAK STATE AND STALE FLAG
  wire [10:0] release_diff = {1'b0, icc_limit} - {1'b0, icc_hyst};
  wire [9:0] release_level = release_diff[10] ? 10'd0 : release_diff[9:0];

  reg [1:0] sampled;
  reg [9:0] code[0:1];
  reg [15:0] stale_count[0:1];
  reg [1:0] peak_model;
  reg [1:0] stale_model;
  reg [1:0] en_prev;
  integer z;

  always @(posedge clk) begin
    en_prev <= icc_en;
    for (z = 0; z < PLANES; z = z + 1) begin
      if (!rst_n) begin
        sampled[z] <= 1'b0;
        code[z] <= 10'd0;
        stale_count[z] <= 16'd0;
        peak_model[z] <= 1'b0;
        stale_model[z] <= 1'b0;
      end else begin
        if (capture[z]) begin
          sampled[z] <= 1'b1;
          code[z] <= vr_imon[z*10+:10];
        end
        if (capture[z]) stale_count[z] <= 16'd0;
        else if (tick && stale_count[z] != 16'hFFFF) stale_count[z] <= stale_count[z] + 16'd1;
        peak_model[z] <= sampled[z] && (peak_model[z] ? code[z] >= release_level : code[z] >= icc_limit);
        stale_model[z] <= icc_stale_ticks != 16'd0 && stale_count[z] >= icc_stale_ticks;
      end
    end
  end

  wire [1:0] in_force = en_prev & (peak_model | stale_model);
  wire [1:0] by_peak = en_prev & peak_model & ~stale_model;

  // ELIGIBILITY AND BACK-OFF
  // A plane is held by its held flag or its raise flag. A sample is
  // eligible when the plane was neither held nor stale in every cycle after
  // the previous capture, or after reset, up to its own. A back-off also
  // acts on a held plane whose cores have caught up under the brake, unless
  // a raise is in flight.
  wire [1:0] hold = plane_held | plane_raising;
  wire [1:0] backoff_hold = plane_raising | (plane_held & ~plane_brake_caught_up);
  wire [1:0] flagged = hold | stale_model;

  reg [1:0] flag_free;  // no flag since the last capture
  reg [1:0] eligible_model;
  reg [1:0] peak_prev;

  always @(posedge clk) begin
    for (z = 0; z < PLANES; z = z + 1) begin
      if (!rst_n) begin
        flag_free[z] <= 1'b1;
        eligible_model[z] <= 1'b0;
        peak_prev[z] <= 1'b0;
      end else begin
        if (capture[z]) begin
          eligible_model[z] <= flag_free[z] && !flagged[z];
          flag_free[z] <= 1'b1;
        end else if (flagged[z]) begin
          flag_free[z] <= 1'b0;
        end
        peak_prev[z] <= peak_model[z];
      end
    end
  end

  wire [1:0] backoff_model = peak_model & ~peak_prev & icc_en & {2{icc_loop_en}} & ~stale_model &
      ~backoff_hold;

  // BACK-OFF FLAG
  // Set by a back-off and cleared by the next eligible capture, the set
  // winning.
  reg [1:0] flag_model;

  always @(posedge clk) begin
    for (z = 0; z < PLANES; z = z + 1) begin
      if (!rst_n) flag_model[z] <= 1'b0;
      else if (backoff_model[z]) flag_model[z] <= 1'b1;
      else if (capture[z] && flag_free[z] && !flagged[z]) flag_model[z] <= 1'b0;
    end
  end

  // RUN SCHEDULE AND ERROR OPERAND
  // Runs are counted from the tick line alone. A run copies each plane's
  // hold, back-off flag and P in cycle 1, and the error of plane z reaches
  // the multiplier in cycle 5 + 2z, as min(e, 0) when the run took the
  // flag set.
  localparam integer RUN_LENGTH = 2 * PLANES + 6;
  localparam integer IDLE = RUN_LENGTH + 1;

  reg [3:0] since_taken;
  reg [1:0] run_held;  // held at the copy
  reg [1:0] run_backed;  // back-off flag at the copy
  reg [7:0] run_present;  // P at the copy
  reg signed [10:0] error_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_taken <= IDLE;
      run_held <= 2'b00;
      run_backed <= 2'b00;
      run_present <= 8'd255;
    end else begin
      if (tick && since_taken >= IDLE) since_taken <= 4'd1;
      else if (since_taken < IDLE) since_taken <= since_taken + 4'd1;
      if (since_taken == 4'd1) begin
        run_held <= hold;
        run_backed <= flag_model;
        run_present <= present_ratio;
      end
    end
    error_prev <= u_icc.u_loop.operand_error_reg;
  end


  // BOUND BELOW P
  // While P is below 255, the integrator and output that a run of plane z
  // writes are at most the larger of P - 1 and the values read in cycle
  // 6 + 2z. The cap is cut, so the bound holds for any output read.
  wire [7:0] run_limit = (run_present == 8'd0) ? 8'd0 : run_present - 8'd1;
  reg [15:0] read_integ[0:1];
  reg [7:0] read_output[0:1];
  reg [15:0] integ_bound[0:1];
  reg [7:0] output_bound[0:1];

  always @(posedge clk) begin
    for (z = 0; z < PLANES; z = z + 1) begin
      if (since_taken == 6 + 2 * z) begin
        read_integ[z]  <= u_icc.u_loop.integ_bus[z*16+:16];
        read_output[z] <= u_icc.u_loop.output_bus[z*8+:8];
      end
    end
  end

  always @(*) begin
    for (z = 0; z < PLANES; z = z + 1) begin
      integ_bound[z] = (run_present == 8'd255) ? 16'hFFFF :
          (read_integ[z] > {run_limit, 8'd0}) ? read_integ[z] : {run_limit, 8'd0};
      output_bound[z] = (run_present == 8'd255) ? 8'hFF :
          (read_output[z] > run_limit) ? read_output[z] : run_limit;
    end
  end

  // CAPS THREE CYCLES BACK
  reg [1:0] in_force_back[1:LATENCY];
  reg [7:0] ratio_cap_back[1:LATENCY];
  reg [5:0] duty_cap_back[1:LATENCY];
  integer back;

  always @(posedge clk) begin
    in_force_back[1]  <= rst_n ? peak_cap_active : 2'b00;
    ratio_cap_back[1] <= cfg_current_ratio;
    duty_cap_back[1]  <= cfg_current_duty;
    for (back = 2; back <= LATENCY; back = back + 1) begin
      in_force_back[back]  <= rst_n ? in_force_back[back-1] : 2'b00;
      ratio_cap_back[back] <= ratio_cap_back[back-1];
      duty_cap_back[back]  <= duty_cap_back[back-1];
    end
  end

  // LEMMAS
  // The model's capture and counts equal the plane's own registers, which
  // lets the induction step start from a state that reset can reach.
  always @(*) begin
    if (rst_n && run >= 3) begin
      assert (u_icc.g_plane[0].u_plane.u_capture.capture_en);
      assert (u_icc.g_plane[1].u_plane.u_capture.capture_en);
      assert (u_icc.g_plane[0].u_plane.u_capture.toggle_sync == toggle_two[0]);
      assert (u_icc.g_plane[1].u_plane.u_capture.toggle_sync == toggle_two[1]);
      assert (u_icc.g_plane[0].u_plane.u_capture.toggle_seen_reg == toggle_three[0]);
      assert (u_icc.g_plane[1].u_plane.u_capture.toggle_seen_reg == toggle_three[1]);
    end
    if (rst_n) begin
      assert (u_icc.g_plane[0].u_plane.u_capture.sampled_reg == sampled[0]);
      assert (u_icc.g_plane[1].u_plane.u_capture.sampled_reg == sampled[1]);
      assert (u_icc.g_plane[0].u_plane.u_capture.code_reg == code[0]);
      assert (u_icc.g_plane[1].u_plane.u_capture.code_reg == code[1]);
      assert (u_icc.g_plane[0].u_plane.stale_count_reg == stale_count[0]);
      assert (u_icc.g_plane[1].u_plane.stale_count_reg == stale_count[1]);
      assert (u_icc.g_plane[0].u_plane.clear_reg == flag_free[0]);
      assert (u_icc.g_plane[1].u_plane.clear_reg == flag_free[1]);
      assert (u_icc.u_loop.run_cycle_reg == ((since_taken < IDLE) ? since_taken : 4'd0));
      assert (u_icc.u_loop.run_held_reg == run_held);
      assert (u_icc.u_loop.run_backed_reg == run_backed);
      assert (u_icc.u_loop.run_present_reg == run_present);
    end
  end

  // CHECKS
  // The source is in force in cycle k + 1 exactly when EN was set in cycle k
  // and the peak state or stale flag of cycle k + 1 is set, and every core
  // of an in-force plane is at or below CAP_CURRENT three cycles later. It
  // is an event only while the plane is not stale. The back-off, the
  // eligibility bits and the run's error operand follow the flags above.
  always @(*) begin
    if (rst_n) begin
      assert (peak_state == peak_model);
      assert (imon_stale == stale_model);
      assert (peak_cap_active == in_force);
      assert (peak_event == by_peak);
      assert (u_icc.g_plane[0].u_plane.backoff == backoff_model[0]);
      assert (u_icc.g_plane[1].u_plane.backoff == backoff_model[1]);
      assert (u_icc.g_plane[0].u_plane.eligible == eligible_model[0]);
      assert (u_icc.g_plane[1].u_plane.eligible == eligible_model[1]);
      assert (u_icc.g_plane[0].u_plane.backoff_flag == flag_model[0]);
      assert (u_icc.g_plane[1].u_plane.backoff_flag == flag_model[1]);
    end
    for (z = 0; z < PLANES; z = z + 1) begin
      if (rst_n && since_taken == 4 + 2 * z)
        assert (u_icc.u_loop.operand_backed_reg == run_backed[z]);
      if (rst_n && since_taken == 5 + 2 * z)
        assert (u_icc.u_loop.mult_error_reg ==
                ((run_backed[z] && !error_prev[10]) ? 11'sd0 : error_prev));
      if (rst_n && (since_taken == 7 + 2 * z || since_taken == 8 + 2 * z)) begin
        assert (u_icc.u_loop.bound_integ_reg == integ_bound[z]);
        assert (u_icc.u_loop.bound_output_reg == output_bound[z]);
      end
      if (rst_n && since_taken == 8 + 2 * z && !u_icc.u_loop.run_reset[z]) begin
        assert (u_icc.u_loop.write_integ_reg <= integ_bound[z]);
        assert (u_icc.u_loop.output_clamped <= output_bound[z]);
      end
    end
    if (rst_n && in_force_back[LATENCY][0]) begin
      assert (m_clk_ratio[7:0] <= ratio_cap_back[LATENCY]);
      assert (core_duty[5:0] <= duty_cap_back[LATENCY]);
    end
    if (rst_n && in_force_back[LATENCY][1]) begin
      assert (m_clk_ratio[15:8] <= ratio_cap_back[LATENCY]);
      assert (core_duty[11:6] <= duty_cap_back[LATENCY]);
    end
  end

endmodule
