// Proof harness for the power brake's present caps, two planes and the small build's gate depth.
module kpu_brake_formal (
    input wire clk,
    input wire rst_n,
    input wire tick,

    input wire       brake,
    input wire       cfg_brake_en,
    input wire [7:0] cfg_brake_ratio,
    input wire [5:0] cfg_brake_duty,
    input wire       ratio_lowered,
    input wire       duty_lowered,
    input wire [9:0] cfg_ramp_period,
    input wire [7:0] cfg_ramp_step,
    input wire [5:0] cfg_ramp_duty_step,
    input wire [1:0] plane_caught_up
);

  localparam integer GATE_DEPTH = 2;
  localparam integer HOLD_OFF = GATE_DEPTH + 2;

  wire [7:0] brake_ratio_hold;
  wire [5:0] brake_duty_hold;
  wire [7:0] brake_ratio_step;
  wire [5:0] brake_duty_step;
  wire       brake_boundary;
  wire [7:0] brake_ratio;
  wire [5:0] brake_duty;

  kpu_resolve_brake #(
      .NUM_PLANES(2),
      .GATE_DEPTH(GATE_DEPTH)
  ) dut (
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
      .brake_ratio_hold  (brake_ratio_hold),
      .brake_duty_hold   (brake_duty_hold),
      .brake_ratio_step  (brake_ratio_step),
      .brake_duty_step   (brake_duty_step),
      .brake_boundary    (brake_boundary),
      .brake_ratio       (brake_ratio),
      .brake_duty        (brake_duty),
      .brake_ramp        (),
      .evt_ramp_end      ()
  );

  wire [7:0] brake_ratio_next = brake_boundary ? brake_ratio_step : brake_ratio_hold;
  wire [5:0] brake_duty_next = brake_boundary ? brake_duty_step : brake_duty_hold;

  // RESET IN THE FIRST CYCLE
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) if (first) assume (!rst_n);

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
  reg       braked_prev;
  reg [9:0] count;
  reg       all_caught_up;
  reg [HOLD_OFF-2:0] caps_held;
  reg [7:0] ratio_prev;
  reg [5:0] duty_prev;

  wire ramping = !in_force && braked_prev && !at_rest;
  wire caps_steady = brake_ratio == ratio_prev && brake_duty == duty_prev;
  wire gate = all_caught_up && caps_steady && &caps_held;
  wire [10:0] count_with_tick = {1'b0, count} + 11'd1;
  wire boundary = ramping && tick && gate && count_with_tick >= {1'b0, period};

  always @(posedge clk) begin
    ratio_prev <= brake_ratio;
    duty_prev <= brake_duty;
    all_caught_up <= &plane_caught_up;
    if (!rst_n) begin
      braked_prev <= 1'b0;
      count <= 10'd0;
      caps_held <= {(HOLD_OFF - 1) {1'b0}};
    end else begin
      braked_prev <= in_force || ramping;
      if (!ramping || boundary || (tick && !gate)) count <= 10'd0;
      else if (tick) count <= count_with_tick[9:0];
      caps_held <= {caps_held[HOLD_OFF-3:0], caps_steady};
    end
  end

  // EARLIER CYCLE
  reg       checking = 1'b0;
  reg       was_in_force;
  reg       was_boundary;
  reg       was_ratio_lowered;
  reg       was_duty_lowered;
  reg       was_ratio_lowered_2;
  reg       was_duty_lowered_2;
  reg [7:0] was_ratio;
  reg [5:0] was_duty;
  reg [7:0] was_ratio_next;
  reg [5:0] was_duty_next;
  reg [7:0] was_ratio_cap;
  reg [5:0] was_duty_cap;
  reg [7:0] was_ratio_step_top;
  reg [5:0] was_duty_step_top;

  always @(posedge clk) begin
    checking <= rst_n;
    was_in_force <= in_force;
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

  // PRESENT CAPS
  // A cap rises only at a period boundary with the gate open, by at most the
  // programmed step. In force it takes the lower of itself and the field,
  // and out of force only a lowered field moves it down. The next values
  // that stage 0 takes are the caps of the next cycle.
  always @(*) begin
    if (live) begin
      assert (brake_duty <= 6'd32);
      assert (brake_ratio == was_ratio_next && brake_duty == was_duty_next);
      assert (brake_ratio <= was_ratio || was_boundary && brake_ratio <= was_ratio_step_top);
      assert (brake_duty <= was_duty || was_boundary && brake_duty <= was_duty_step_top);
      if (was_in_force) begin
        assert (brake_ratio == ((was_ratio_cap < was_ratio) ? was_ratio_cap : was_ratio));
        assert (brake_duty == ((was_duty_cap < was_duty) ? was_duty_cap : was_duty));
      end else begin
        assert (brake_ratio >= was_ratio || (was_ratio_lowered || was_ratio_lowered_2) &&
                brake_ratio == was_ratio_cap);
        assert (brake_duty >= was_duty || (was_duty_lowered || was_duty_lowered_2) &&
                brake_duty == was_duty_cap);
      end
      if (!in_force && !braked_prev) assert (at_rest);
    end
  end

endmodule
