// Port-level safety assertions on PROCHOT_N and THERMTRIP_N.
module kpu_safety_checker #(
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
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,

    input logic                      prochot_n_i,
    input logic                      prochot_n_oe,
    input logic                      thermtrip_n,
    input logic [NUM_SENSORS*10-1:0] sensor_code,
    input logic [   NUM_SENSORS-1:0] sensor_toggle
);

  localparam logic [13:0] WORD_COMMIT = 14'h0008 >> 2;
  localparam logic [13:0] WORD_PIN_CTRL = 14'h0100 >> 2;
  localparam logic [13:0] WORD_THERM_T1 = 14'h0208 >> 2;
  localparam logic [13:0] WORD_SENSOR_RANGE = 14'h0210 >> 2;
  localparam logic [13:0] WORD_TRIM_FIRST = 14'h0300 >> 2;
  localparam integer LAG = 16;  // cycles a cause is kept after it is known to be gone

  // APB WRITES AND READS THAT LANDED
  wire apb_done = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pslverr;
  wire apb_wr = apb_done && s_apb_pwrite;
  wire apb_rd = apb_done && !s_apb_pwrite;
  wire [13:0] apb_word = s_apb_paddr[15:2];
  wire full_low_half = s_apb_pstrb[1:0] == 2'b11;
  wire signed [8:0] written_trim = $signed({s_apb_pwdata[7], s_apb_pwdata[7:0]});

  // LOOSEST THRESHOLDS WRITTEN SINCE RESET
  // Blind to the active T1, H1, HIGH, trims and hot state, so any value written since reset counts.
  logic [9:0] t1_floor;
  logic [9:0] h1_ceiling;
  logic [9:0] high_floor;
  logic signed [8:0] trim_ceiling;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_floor <= 10'd400;
      h1_ceiling <= 10'd8;
      high_floor <= 10'd1023;
      trim_ceiling <= '0;
    end else if (apb_wr) begin
      if (apb_word == WORD_THERM_T1) begin
        if (!full_low_half) t1_floor <= '0;
        else if (s_apb_pwdata[9:0] < t1_floor) t1_floor <= s_apb_pwdata[9:0];
        if (s_apb_pstrb[3:2] != 2'b11) h1_ceiling <= 10'd1023;
        else if (s_apb_pwdata[25:16] > h1_ceiling) h1_ceiling <= s_apb_pwdata[25:16];
      end
      if (apb_word == WORD_SENSOR_RANGE) begin
        if (s_apb_pstrb[3:2] != 2'b11) high_floor <= '0;
        else if (s_apb_pwdata[25:16] < high_floor) high_floor <= s_apb_pwdata[25:16];
      end
      if (apb_word >= WORD_TRIM_FIRST && apb_word < WORD_TRIM_FIRST + 14'(NUM_SENSORS) &&
          s_apb_pstrb[0] && written_trim > trim_ceiling)
        trim_ceiling <= written_trim;
    end
  end

  // SENSOR SAMPLES
  logic [NUM_SENSORS-1:0] toggle_prev;
  logic [9:0] code_high[NUM_SENSORS];  // highest trimmed code the last sample can give

  wire [9:0] release_floor = (t1_floor > h1_ceiling) ? t1_floor - h1_ceiling : 10'd0;

  function automatic logic [9:0] trimmed_high(input logic [9:0] code);
    logic signed [11:0] sum;
    sum = $signed({2'b00, code}) + $signed({{3{trim_ceiling[8]}}, trim_ceiling});
    if (sum < 0) return 10'd0;
    if (sum > 1023) return 10'd1023;
    return sum[9:0];
  endfunction

  logic hot_sample;
  logic all_cool;

  always_comb begin
    hot_sample = 1'b0;
    all_cool = 1'b1;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      if (sensor_toggle[s] != toggle_prev[s]) begin
        if (trimmed_high(sensor_code[s*10+:10]) >= t1_floor ||
            trimmed_high(sensor_code[s*10+:10]) > high_floor)
          hot_sample = 1'b1;
      end
      if (code_high[s] >= release_floor || code_high[s] > high_floor) all_cool = 1'b0;
    end
  end

  int cool_cycles;

  always_ff @(posedge clk) begin
    toggle_prev <= sensor_toggle;
    if (!rst_n) begin
      for (int s = 0; s < NUM_SENSORS; s++) code_high[s] <= '0;
      cool_cycles <= LAG;
    end else begin
      for (int s = 0; s < NUM_SENSORS; s++)
        if (sensor_toggle[s] != toggle_prev[s]) code_high[s] <= trimmed_high(sensor_code[s*10+:10]);
      if (hot_sample || !all_cool) cool_cycles <= 0;
      else if (cool_cycles < LAG) cool_cycles <= cool_cycles + 1;
    end
  end

  wire hot_possible = hot_sample || cool_cycles < LAG;

  // PROCHOT_FORCE
  // A written 0 counts only once a commit requested after it has been seen
  // complete, by a COMMIT read with PENDING clear. The lag count comes ahead
  // of the APB updates, so a 1 written while the lag of an earlier clear
  // runs out keeps the force possible.
  logic force_shadow;
  logic force_possible;
  logic commit_after_clear;
  int force_lag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      force_shadow <= 1'b0;
      force_possible <= 1'b0;
      commit_after_clear <= 1'b0;
      force_lag <= 0;
    end else begin
      if (force_lag == 1) force_possible <= 1'b0;
      if (force_lag > 0) force_lag <= force_lag - 1;

      if (apb_wr && apb_word == WORD_PIN_CTRL && s_apb_pstrb[0]) begin
        force_shadow <= s_apb_pwdata[2];
        commit_after_clear <= 1'b0;
        if (s_apb_pwdata[2]) begin
          force_possible <= 1'b1;
          force_lag <= 0;
        end
      end else if (apb_wr && apb_word == WORD_COMMIT && s_apb_pstrb[0] && s_apb_pwdata[0]) begin
        if (!force_shadow) commit_after_clear <= 1'b1;
      end else if (apb_rd && apb_word == WORD_COMMIT && !s_apb_prdata[0] && commit_after_clear) begin
        commit_after_clear <= 1'b0;
        force_lag <= LAG;
      end
    end
  end

  // PROCHOT_N DRIVE
  // The input never causes a drive, so a rising drive needs a possibly hot
  // sample or PROCHOT_FORCE.
  a_drive_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(prochot_n_oe) |-> (hot_possible || force_possible))
  else $error("prochot_n_oe rose with no hot sample and no PROCHOT_FORCE (line %b)", prochot_n_i);

  // THERMTRIP_N
  a_thermtrip_sticky :
  assert property (@(posedge clk) (rst_n && !thermtrip_n) |=> !thermtrip_n)
  else $error("thermtrip_n released before reset");

  // RESET VALUES
  a_reset_pins :
  assert property (@(posedge clk) !rst_n |=> (thermtrip_n && !prochot_n_oe))
  else $error("prochot_n_oe or thermtrip_n not at the reset value");

endmodule

// The size comes from a port width, so the checker also binds to a
// synthesized netlist, which has no parameters.
bind kpu_top kpu_safety_checker #(
    .NUM_SENSORS($bits(sensor_toggle))
) u_safety_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .prochot_n_i  (prochot_n_i),
    .prochot_n_oe (prochot_n_oe),
    .thermtrip_n  (thermtrip_n),
    .sensor_code  (sensor_code),
    .sensor_toggle(sensor_toggle)
);
