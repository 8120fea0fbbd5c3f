// Port-level assertions on the current limiter's peak cap and sustained cap range.
module kpu_icc_cap_checker #(
    parameter integer NUM_CORES  = 128,
    parameter integer NUM_PLANES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PLANES*10-1:0] vr_imon,
    input logic [   NUM_PLANES-1:0] vr_imon_toggle,
    input logic [  NUM_CORES*8-1:0] m_clk_ratio,
    input logic [    NUM_CORES-1:0] core_clk_en,

    // timebase and active copies
    input logic                  tick,
    input logic [NUM_PLANES-1:0] icc_en,
    input logic [           9:0] icc_limit,
    input logic [           9:0] icc_hyst,
    input logic [          15:0] icc_stale_ticks,
    input logic [           7:0] cap_ratio,       // CAP_CURRENT.RATIO
    input logic [           5:0] cap_duty,        // CAP_CURRENT.DUTY
    input logic [           5:0] slot_field,      // DUTY_CTRL.SLOT_CYCLES
    input logic [           7:0] point0_ratio,    // accepted table, R0
    input logic [           7:0] point15_ratio,   // accepted table, R15

    // limiter outputs
    input logic [  NUM_PLANES-1:0] peak_state,
    input logic [  NUM_PLANES-1:0] imon_stale,
    input logic [  NUM_PLANES-1:0] peak_cap_active,
    input logic [  NUM_PLANES-1:0] peak_event,
    input logic [NUM_PLANES*8-1:0] current_cap
);

  localparam integer CPP = NUM_CORES / NUM_PLANES;
  localparam integer RUN_LENGTH = 2 * NUM_PLANES + 6;
  localparam integer IDLE = RUN_LENGTH + 1;
  localparam integer LAG_RATIO = 3;   // in-force flag to m_clk_ratio, the commit rows less 2
  localparam integer LAG_DUTY = 4;    // in-force flag to core_clk_en
  localparam integer LAG_SAMPLE = 6;  // toggle row's bound of 10, less the flag at edge 4
  localparam integer FRAME_MAX = 1024;
  localparam integer SLOT_SETTLE = 32;  // longest slot in progress at a SLOT_CYCLES change
  localparam integer RUN_MAX = 1 << 20;
  localparam integer COUNT_LAG = 2;  // the frame count is blocking, so it is sampled a cycle late

  // CYCLES SINCE RESET
  int since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < RUN_MAX) since_reset <= since_reset + 1;
  end

  // CAPTURE
  // Edge 1 is the first edge that samples a new toggle level, and the code
  // is captured at edge 3. A change in the first cycles after reset may or
  // may not be the first sample, so its plane is left unchecked until the
  // next reset.
  logic [NUM_PLANES-1:0] toggle_prev;
  logic [NUM_PLANES-1:0] edge_one;
  logic [NUM_PLANES-1:0] capture;  // code captured at the end of this cycle
  logic [NUM_PLANES-1:0] captured_prev;
  logic [NUM_PLANES-1:0] captured_prev2;
  logic [NUM_PLANES-1:0] sampled;
  logic [NUM_PLANES-1:0] unsure;
  logic [9:0] code[NUM_PLANES];

  always_ff @(posedge clk) begin
    toggle_prev <= vr_imon_toggle;
    if (!rst_n) begin
      edge_one <= '0;
      capture <= '0;
      captured_prev <= '0;
      captured_prev2 <= '0;
      sampled <= '0;
      unsure <= '0;
      for (int z = 0; z < NUM_PLANES; z++) code[z] <= '0;
    end else begin
      edge_one <= (since_reset == 0) ? '0 : vr_imon_toggle ^ toggle_prev;
      capture <= edge_one;
      captured_prev <= capture;
      captured_prev2 <= captured_prev;
      for (int z = 0; z < NUM_PLANES; z++) begin
        if (capture[z]) begin
          sampled[z] <= 1'b1;
          code[z] <= vr_imon[z*10+:10];
        end
        if (since_reset < 3 && vr_imon_toggle[z] != toggle_prev[z]) unsure[z] <= 1'b1;
      end
    end
  end

  // PEAK STATE, STALE FLAG AND SOURCE
  wire [10:0] release_diff = {1'b0, icc_limit} - {1'b0, icc_hyst};
  wire [9:0] release_level = release_diff[10] ? 10'd0 : release_diff[9:0];

  logic [NUM_PLANES-1:0] peak_model;
  logic [NUM_PLANES-1:0] stale_model;
  logic [NUM_PLANES-1:0] en_prev;
  int stale_count[NUM_PLANES];

  always_ff @(posedge clk) begin
    en_prev <= icc_en;
    if (!rst_n) begin
      peak_model  <= '0;
      stale_model <= '0;
      for (int z = 0; z < NUM_PLANES; z++) stale_count[z] <= 0;
    end else begin
      for (int z = 0; z < NUM_PLANES; z++) begin
        peak_model[z] <= sampled[z] && (peak_model[z] ? code[z] >= release_level : code[z] >= icc_limit);
        stale_model[z] <= icc_stale_ticks != 16'd0 && stale_count[z] >= int'(icc_stale_ticks);
        if (capture[z]) stale_count[z] <= 0;
        else if (tick && stale_count[z] < 65535) stale_count[z] <= stale_count[z] + 1;
      end
    end
  end

  wire [NUM_PLANES-1:0] in_force = en_prev & (peak_model | stale_model);
  wire [NUM_PLANES-1:0] judged = (since_reset >= 2) ? ~unsure : '0;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_peak_state :
  assert property (((peak_state ^ peak_model) & judged) == '0)
  else $error("peak state %b, expected %b", peak_state, peak_model);

  a_stale_flag :
  assert property (((imon_stale ^ stale_model) & judged) == '0)
  else $error("stale flags %b, expected %b", imon_stale, stale_model);

  a_peak_in_force :
  assert property (((peak_cap_active ^ in_force) & judged) == '0)
  else $error("peak source in force %b, expected %b (EN %b, peak %b, stale %b)", peak_cap_active,
              in_force, en_prev, peak_model, stale_model);

  wire [NUM_PLANES-1:0] by_peak = en_prev & peak_model & ~stale_model;

  a_peak_event :
  assert property (((peak_event ^ by_peak) & judged) == '0)
  else $error("peak source by the peak state %b, expected %b", peak_event, by_peak);

  // RUNS OF THE SOURCE
  // A run in force that began with a new sample is judged at the toggle
  // row's bound, and every other one at the commit rows, which are exact.
  int force_run[NUM_PLANES];  // cycles in force in a row up to the last cycle
  logic [NUM_PLANES-1:0] by_sample;
  int run_now[NUM_PLANES];
  logic [NUM_PLANES-1:0] sample_now;
  logic [NUM_PLANES-1:0] ratio_due;

  always_comb begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      run_now[z] = (in_force[z] && judged[z]) ? force_run[z] + 1 : 0;
      sample_now[z] = (force_run[z] == 0) ? captured_prev2[z] : by_sample[z];
      ratio_due[z] = run_now[z] >= (sample_now[z] ? LAG_SAMPLE - LAG_RATIO + 1 : 1);
    end
  end

  always_ff @(posedge clk) begin
    for (int z = 0; z < NUM_PLANES; z++) begin
      force_run[z] <= !rst_n ? 0 : (run_now[z] < RUN_MAX) ? run_now[z] : RUN_MAX;
      by_sample[z] <= sample_now[z];
    end
  end

  // RATIO
  // D never exceeds the target of its own stage, so every core is at or
  // below the cap in force three cycles earlier.
  logic [7:0] cap_back[LAG_RATIO];
  logic [NUM_PLANES-1:0] due_back[LAG_RATIO];

  always_ff @(posedge clk) begin
    cap_back[0] <= cap_ratio;
    due_back[0] <= rst_n ? ratio_due : '0;
    for (int d = 1; d < LAG_RATIO; d++) begin
      cap_back[d] <= cap_back[d-1];
      due_back[d] <= rst_n ? due_back[d-1] : '0;
    end
  end

  logic [NUM_CORES-1:0] ratio_above;

  always_comb
    for (int c = 0; c < NUM_CORES; c++)
      ratio_above[c] = due_back[LAG_RATIO-1][c/CPP] && m_clk_ratio[c*8+:8] > cap_back[LAG_RATIO-1];

  a_peak_ratio :
  assert property (since_reset > LAG_RATIO |-> ratio_above == '0)
  else $error("core ratio above CAP_CURRENT.RATIO %0d with the peak source in force (cores %h)",
              cap_back[LAG_RATIO-1], ratio_above);

  // DUTY
  // Slot s is enabled when its reversal is below the duty, so any 32 slots
  // in a row hold at most d times SLOT_CYCLES enabled cycles while every
  // duty of the window is at or below d.
  wire [5:0] slot_cycles = (slot_field == 6'd0) ? 6'd1 : (slot_field > 6'd32) ? 6'd32 : slot_field;
  wire [5:0] duty_cap = (cap_duty > 6'd32) ? 6'd32 : cap_duty;

  bit [NUM_CORES-1:0] enable_history[FRAME_MAX];
  logic [9:0] history_at;
  int frame_cycles;
  int enabled_count[NUM_CORES];
  int since_slot_change;
  int since_duty_change;
  logic [5:0] slot_prev;
  logic [5:0] duty_prev;

  always_ff @(posedge clk) begin
    int length;
    length = 32 * int'(slot_cycles);
    if (length != frame_cycles) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        enabled_count[c] = int'(core_clk_en[c] === 1'b1);
        for (int k = 1; k < length; k++) enabled_count[c] += int'(enable_history[10'(history_at - k)][c]);
      end
    end else begin
      for (int c = 0; c < NUM_CORES; c++)
        enabled_count[c] += int'(core_clk_en[c] === 1'b1) - int'(enable_history[10'(history_at - length)][c]);
    end
    for (int c = 0; c < NUM_CORES; c++) enable_history[history_at][c] <= core_clk_en[c] === 1'b1;
    slot_prev <= slot_cycles;
    duty_prev <= duty_cap;
    if (!rst_n) begin
      history_at <= '0;
      frame_cycles <= 0;
      since_slot_change <= 0;
      since_duty_change <= 0;
    end else begin
      history_at <= history_at + 10'd1;
      frame_cycles <= length;
      since_slot_change <= (slot_cycles != slot_prev) ? 0 :
                           (since_slot_change < RUN_MAX) ? since_slot_change + 1 : since_slot_change;
      since_duty_change <= (duty_cap != duty_prev) ? 0 :
                           (since_duty_change < RUN_MAX) ? since_duty_change + 1 : since_duty_change;
    end
  end

  // The frame ends this cycle and must lie wholly inside the run in force,
  // delayed by the duty's lag, with one duty cap and one slot length.
  logic [NUM_CORES-1:0] duty_above;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      int z;
      z = c / CPP;
      duty_above[c] = frame_cycles > 0 && judged[z] &&
          run_now[z] >= frame_cycles + COUNT_LAG + (sample_now[z] ? LAG_SAMPLE : LAG_DUTY) &&
          duty_cap == duty_prev && since_duty_change >= frame_cycles + LAG_DUTY &&
          slot_cycles == slot_prev && since_slot_change >= frame_cycles + LAG_DUTY + SLOT_SETTLE &&
          enabled_count[c] > int'(duty_cap) * int'(slot_cycles);
    end
  end

  a_peak_duty :
  assert property (duty_above == '0)
  else $error("more than %0d enabled cycles in a frame of %0d with the peak source in force (cores %h)",
              int'(duty_cap) * int'(slot_cycles), frame_cycles, duty_above);

  // SUSTAINED CAP
  // The limiter takes a tick more than RL cycles after the last one it took.
  // A run takes R0 and R15 in its cycle 2 and writes every output at the end
  // of cycle RL. Only a run's write raises a cap, and a back-off lowers it
  // to R0 at the least.
  int since_taken;
  logic [7:0] run_floor;
  logic [7:0] run_top;
  logic [7:0] floor_prev;
  logic [NUM_PLANES*8-1:0] cap_prev;

  always_ff @(posedge clk) begin
    cap_prev <= current_cap;
    floor_prev <= run_floor;
    if (!rst_n) begin
      since_taken <= IDLE;
      run_floor <= 8'd8;
      run_top <= 8'd8;
    end else begin
      if (tick && since_taken >= IDLE) since_taken <= 1;
      else if (since_taken < IDLE) since_taken <= since_taken + 1;
      if (since_taken == 2) begin
        run_floor <= point0_ratio;
        run_top <= point15_ratio;
      end
    end
  end

  wire run_written = since_taken == RUN_LENGTH + 1;

  for (genvar z = 0; z < NUM_PLANES; z++) begin : g_plane
    wire [7:0] cap = current_cap[z*8+:8];
    wire [7:0] cap_before = cap_prev[z*8+:8];

    a_cap_floor :
    assert property (since_reset > 1 && cap != cap_before |-> cap >= floor_prev)
    else $error("plane %0d sustained cap moved to %0d, below R0 %0d", z, cap, floor_prev);

    a_cap_rise :
    assert property (since_reset > 1 && cap > cap_before |-> run_written && cap <= run_top)
    else $error("plane %0d sustained cap rose from %0d to %0d, %0d cycles into a run with R15 %0d", z,
                cap_before, cap, since_taken, run_top);
  end

endmodule

// Sizes come from the port widths. The limiter's flags and active copies
// are read from inside the hierarchy, so the checker does not bind to a
// flat netlist.
bind kpu_top kpu_icc_cap_checker #(
    .NUM_CORES ($bits(core_clk_en)),
    .NUM_PLANES($bits(vr_imon_toggle))
) u_icc_cap_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .vr_imon        (vr_imon),
    .vr_imon_toggle (vr_imon_toggle),
    .m_clk_ratio    (m_clk_ratio),
    .core_clk_en    (core_clk_en),
    .tick           (tick),
    .icc_en         (cfg_icc_en),
    .icc_limit      (cfg_icc_limit),
    .icc_hyst       (cfg_icc_hyst),
    .icc_stale_ticks(cfg_icc_stale),
    .cap_ratio      (cfg_current_ratio),
    .cap_duty       (cfg_current_duty),
    .slot_field     (cfg_slot_cycles),
    .point0_ratio   (floor_ratio),
    .point15_ratio  (point15_ratio),
    .peak_state     (icc_peak),
    .imon_stale     (icc_stale),
    .peak_cap_active(peak_cap_active),
    .peak_event     (peak_event),
    .current_cap    (current_cap)
);
