// Assertions on the droop unit's skip request, heavy state and heavy event per core.
module kpu_droop_checker #(
    parameter int NUM_CORES = 128
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_CORES*6-1:0] droop_margin,
    input logic [            5:0] cfg_droop_light,
    input logic [            5:0] cfg_droop_heavy,
    input logic [           15:0] cfg_droop_quiet,
    input logic [  NUM_CORES-1:0] cfg_droop_en,
    input logic [  NUM_CORES-1:0] droop_skip,
    input logic [  NUM_CORES-1:0] droop_heavy,
    input logic [  NUM_CORES-1:0] evt_droop_heavy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ARMED
  // The simulator takes disable iff from current values, so a check whose
  // window spans a reset edge is also gated on the sampled rst_n.
  logic [1:0] run;
  logic armed;

  always_ff @(posedge clk) begin
    if (!rst_n) run <= '0;
    else if (run != '1) run <= run + 1'b1;
  end

  assign armed = rst_n && run != '0;

  // QUIET LIMIT
  logic [16:0] quiet_limit;

  assign quiet_limit = (cfg_droop_quiet == '0) ? 17'd1 : {1'b0, cfg_droop_quiet};

  // PER-CORE SIGNALS
  // The temporal checks read only signals at module scope. Verilator 5.052
  // takes wrong sampled values for $past, ##1 and |=> of a signal declared
  // inside a generate block, for every iteration after the first.
  logic [NUM_CORES-1:0] enabled, skip, heavy, event_pulse;
  logic [NUM_CORES-1:0] below_heavy, quiet, quiet_long;

  assign enabled     = cfg_droop_en;
  assign skip        = droop_skip;
  assign heavy       = droop_heavy;
  assign event_pulse = evt_droop_heavy;

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core

    // SAMPLE AT THE STATE STAGE
    // sample is the margin one cycle after the port, as the state stage sees it.
    logic [5:0] sample;
    logic below_light;
    logic [16:0] quiet_run_prev, quiet_run;

    always_ff @(posedge clk) begin
      if (!rst_n) sample <= 6'h3F;
      else sample <= droop_margin[core*6+:6];
    end

    assign below_light = sample < cfg_droop_light;
    assign below_heavy[core] = sample < cfg_droop_heavy;
    assign quiet[core] = !below_light && !below_heavy[core];

    // Consecutive quiet samples up to and including this one.
    assign quiet_run = !quiet[core] ? '0 : (quiet_run_prev == '1) ? quiet_run_prev : quiet_run_prev + 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) quiet_run_prev <= '0;
      else quiet_run_prev <= quiet_run;
    end

    assign quiet_long[core] = quiet_run >= quiet_limit;

    // ASSERT
    a_skip_on_droop :
    assert property (armed && enabled[core] && !quiet[core] |=> skip[core])
    else $error("core %0d: margin below LIGHT or HEAVY gave no skip", core);

    a_heavy_on_heavy :
    assert property (armed && enabled[core] && below_heavy[core] |=> heavy[core])
    else $error("core %0d: margin below HEAVY gave no heavy state", core);

    a_heavy_with_skip :
    assert property (heavy[core] |-> skip[core])
    else $error("core %0d: heavy state without skip", core);

    // DISABLE
    a_off_when_disabled :
    assert property (armed && !enabled[core] |=> !skip[core] && !heavy[core])
    else $error("core %0d: droop state while DROOP_EN is clear", core);

    // RISE ONLY ON A DROOP SAMPLE
    a_skip_rise_cause :
    assert property (armed && !skip[core] ##1 skip[core] |-> $past(enabled[core] && !quiet[core]))
    else $error("core %0d: skip rose with no droop sample", core);

    a_heavy_rise_cause :
    assert property (armed && !heavy[core] ##1 heavy[core] |-> $past(
        enabled[core] && below_heavy[core]
    ))
    else $error("core %0d: heavy rose with no sample below HEAVY", core);

    // HOLD AND RELEASE
    a_skip_holds :
    assert property (armed && enabled[core] && skip[core] && !quiet_long[core] |=> skip[core])
    else $error("core %0d: skip released before QUIET quiet samples", core);

    a_heavy_holds :
    assert property (armed && enabled[core] && heavy[core] && !quiet_long[core] |=> heavy[core])
    else $error("core %0d: heavy released before QUIET quiet samples", core);

    a_release_after_quiet :
    assert property (armed && skip[core] && quiet_long[core] |=> !skip[core] && !heavy[core])
    else $error("core %0d: no release after QUIET quiet samples", core);

    // EVENT
    a_heavy_event :
    assert property (armed |-> event_pulse[core] == (heavy[core] && !$past(heavy[core])))
    else $error("core %0d: heavy event does not match the heavy rise", core);
  end

endmodule

bind kpu_droop kpu_droop_checker #(
    .NUM_CORES(NUM_CORES)
) u_droop_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .droop_margin   (droop_margin),
    .cfg_droop_light(cfg_droop_light),
    .cfg_droop_heavy(cfg_droop_heavy),
    .cfg_droop_quiet(cfg_droop_quiet),
    .cfg_droop_en   (cfg_droop_en),
    .droop_skip     (droop_skip),
    .droop_heavy    (droop_heavy),
    .evt_droop_heavy(evt_droop_heavy)
);
