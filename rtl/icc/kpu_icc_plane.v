// Current telemetry of one voltage plane: capture, stale count, peak state and back-off request.
module kpu_icc_plane (
    clk,
    rst_n,
    tick,
    imon_code,
    imon_toggle,
    plane_en,
    loop_en,
    held,
    raising,
    brake_caught_up,
    cfg_limit,
    cfg_hyst,
    cfg_stale_ticks,
    cfg_backoff,
    ratio_max,
    sample,
    valid,
    eligible,
    stale,
    peak,
    peak_cap_active,
    peak_event,
    evt_peak_assert,
    evt_peak_release,
    evt_stale,
    peak_rise,
    stale_rise,
    backoff,
    backoff_ceiling,
    backoff_flag
);

  `include "kpu_defs.vh"

  localparam [STALE_W-1:0] STALE_COUNT_MAX = {STALE_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire tick;
  input wire [IMON_W-1:0] imon_code;
  input wire imon_toggle;
  input wire plane_en;
  input wire loop_en;
  input wire held;  // held flag or raise flag
  input wire raising;  // raise flag
  input wire brake_caught_up;  // cores caught up under the brake
  input wire [IMON_W-1:0] cfg_limit;
  input wire [IMON_W-1:0] cfg_hyst;
  input wire [STALE_W-1:0] cfg_stale_ticks;
  input wire [RATIO_W-1:0] cfg_backoff;
  input wire [RATIO_W-1:0] ratio_max;  // highest ratio of the plane's cores
  output wire [IMON_W-1:0] sample;
  output wire valid;
  output wire eligible;  // neither held nor stale since the capture before the held sample
  output wire stale;
  output wire peak;
  output wire peak_cap_active;
  output wire peak_event;  // peak source in force through the peak state, not stale
  output wire evt_peak_assert;
  output wire evt_peak_release;
  output wire evt_stale;
  output wire peak_rise;  // peak state sets at this edge
  output wire stale_rise;  // stale flag sets at this edge
  output wire backoff;
  output wire [RATIO_W-1:0] backoff_ceiling;
  output wire backoff_flag;  // back-off since the last eligible capture

  // CAPTURE
  wire sample_strobe;
  wire sampled;
  wire [IMON_W-1:0] code;

  kpu_capture #(
      .CODE_W(IMON_W)
  ) u_capture (
      .clk      (clk),
      .rst_n    (rst_n),
      .code     (imon_code),
      .toggle   (imon_toggle),
      .sample   (sample_strobe),
      .sampled  (sampled),
      .code_held(code)
  );

  // ELIGIBILITY
  // A code may describe any cycle since the previous capture, so a sample
  // enters the average only when the held and raise flags were clear and
  // the plane not stale over that whole interval, brake or no brake. The
  // first interval starts in the first cycle after reset.
  reg stale_reg;
  reg clear_reg;
  reg eligible_reg;
  wire unclear = held || stale_reg;
  wire eligible_capture = sample_strobe && clear_reg && !unclear;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg    <= 1'b1;
      eligible_reg <= 1'b0;
    end else if (sample_strobe) begin
      clear_reg    <= 1'b1;
      eligible_reg <= eligible_capture;
    end else begin
      clear_reg <= clear_reg && !unclear;
    end
  end

  // TICKS SINCE LAST SAMPLE
  reg [STALE_W-1:0] stale_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_count_reg <= {STALE_W{1'b0}};
    end else if (sample_strobe) begin
      stale_count_reg <= {STALE_W{1'b0}};
    end else if (tick && (stale_count_reg != STALE_COUNT_MAX)) begin
      stale_count_reg <= stale_count_reg + 1'b1;
    end
  end

  // PEAK COMPARE
  // Both thresholds are compared in every cycle, so a committed LIMIT or
  // HYST acts on the held sample without waiting for a new one.
  reg peak_reg;
  wire [IMON_W:0] release_diff;
  wire [IMON_W-1:0] release_level;
  wire peak_next;
  wire stale_next;

  assign release_diff = {1'b0, cfg_limit} - {1'b0, cfg_hyst};
  assign release_level = release_diff[IMON_W] ? {IMON_W{1'b0}} : release_diff[IMON_W-1:0];
  assign peak_next = sampled && (peak_reg ? (code >= release_level) : (code >= cfg_limit));
  assign stale_next = (cfg_stale_ticks != {STALE_W{1'b0}}) && (stale_count_reg >= cfg_stale_ticks);

  assign peak_rise = peak_next && !peak_reg;
  assign stale_rise = stale_next && !stale_reg;

  // STATE REGISTERS
  reg peak_cap_active_reg;
  reg peak_event_reg;
  reg evt_peak_assert_reg;
  reg evt_peak_release_reg;
  reg evt_stale_reg;
  reg valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg <= 1'b0;
      stale_reg <= 1'b0;
      peak_cap_active_reg <= 1'b0;
      peak_event_reg <= 1'b0;
      evt_peak_assert_reg <= 1'b0;
      evt_peak_release_reg <= 1'b0;
      evt_stale_reg <= 1'b0;
      valid_reg <= 1'b0;
    end else begin
      peak_reg <= peak_next;
      stale_reg <= stale_next;
      peak_cap_active_reg <= plane_en && (peak_next || stale_next);
      peak_event_reg <= plane_en && peak_next && !stale_next;
      evt_peak_assert_reg <= peak_rise;
      evt_peak_release_reg <= !peak_next && peak_reg;
      evt_stale_reg <= stale_rise;
      valid_reg <= sampled && !stale_next;
    end
  end

  assign sample = code;
  assign valid = valid_reg;
  assign eligible = eligible_reg;
  assign stale = stale_reg;
  assign peak = peak_reg;
  assign peak_cap_active = peak_cap_active_reg;
  assign peak_event = peak_event_reg;
  assign evt_peak_assert = evt_peak_assert_reg;
  assign evt_peak_release = evt_peak_release_reg;
  assign evt_stale = evt_stale_reg;

  // BACK-OFF
  // In the first cycle of a peak state, on a plane whose loop is enabled
  // and which is neither stale nor held, the loop lowers its integrator and
  // output to the plane's highest applied ratio less BACKOFF. A held plane
  // is left alone because its applied ratio may be another event's cap.
  // A plane whose cores have caught up under the brake still backs off
  // unless a raise is in flight, because a trip at P would otherwise close
  // the ramp gate at every trip and the ramp would never end.
  wire [  RATIO_W:0] ceiling_diff;
  reg  [RATIO_W-1:0] ceiling_reg;

  assign ceiling_diff = {1'b0, ratio_max} - {1'b0, cfg_backoff};

  // The ceiling is registered, so a back-off takes Amax and BACKOFF of the
  // cycle before. The subtract does not fit in the cycle of the back-off's
  // minimum and output write.
  always @(posedge clk) begin
    if (!rst_n) begin
      ceiling_reg <= {RATIO_W{1'b0}};
    end else begin
      ceiling_reg <= ceiling_diff[RATIO_W] ? {RATIO_W{1'b0}} : ceiling_diff[RATIO_W-1:0];
    end
  end

  assign backoff = evt_peak_assert_reg && plane_en && loop_en && !stale_reg && !raising &&
      (!held || brake_caught_up);
  assign backoff_ceiling = ceiling_reg;

  // BACK-OFF FLAG
  // Set by a back-off and cleared by the next eligible capture, so runs
  // cannot raise the cap before the average has seen the backed-off one.
  // The set wins should the two meet.
  reg backoff_flag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      backoff_flag_reg <= 1'b0;
    end else if (backoff) begin
      backoff_flag_reg <= 1'b1;
    end else if (eligible_capture) begin
      backoff_flag_reg <= 1'b0;
    end
  end

  assign backoff_flag = backoff_flag_reg;

endmodule
