// Droop response that turns each core's margin code into its skip request and heavy state.
module kpu_droop #(
    parameter integer NUM_CORES = 128
) (
    input wire clk,
    input wire rst_n,

    // droop detectors
    input wire [NUM_CORES*6-1:0] droop_margin,

    // active configuration
    input wire [          5:0] cfg_droop_light,
    input wire [          5:0] cfg_droop_heavy,
    input wire [         15:0] cfg_droop_quiet,
    input wire [NUM_CORES-1:0] cfg_droop_en,

    // per-core states
    output wire [NUM_CORES-1:0] droop_skip,
    output wire [NUM_CORES-1:0] droop_heavy,
    output wire [NUM_CORES-1:0] evt_droop_heavy
);

  `include "kpu_defs.vh"

  genvar core;

  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core

      // EDGE 1: PORT REGISTER
      reg [MARGIN_W-1:0] margin_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          margin_reg <= {MARGIN_W{1'b1}};
        end else begin
          margin_reg <= droop_margin[core*MARGIN_W+:MARGIN_W];
        end
      end

      // EDGE 2: STATES
      reg                skip_reg;
      reg                heavy_reg;
      reg                heavy_event_reg;
      reg  [WIDTH_W-1:0] quiet_reg;  // quiet samples since the last droop

      wire               below_light = margin_reg < cfg_droop_light;
      wire               below_heavy = margin_reg < cfg_droop_heavy;
      wire               droop = below_light || below_heavy;

      // The count is held only below QUIET, so it never reaches all ones and
      // needs no saturation. A QUIET of 0 acts as 1, because quiet_run is at least 1.
      wire [WIDTH_W-1:0] quiet_run = quiet_reg + 1'b1;
      wire               quiet_done = quiet_run >= cfg_droop_quiet;

      reg                skip_next;
      reg                heavy_next;
      reg  [WIDTH_W-1:0] quiet_next;

      always @(*) begin
        skip_next  = skip_reg;
        heavy_next = heavy_reg;
        quiet_next = {WIDTH_W{1'b0}};

        if (!cfg_droop_en[core]) begin
          skip_next  = 1'b0;
          heavy_next = 1'b0;
        end else if (droop) begin
          skip_next  = 1'b1;
          heavy_next = heavy_reg || below_heavy;
        end else if (skip_reg) begin
          if (quiet_done) begin
            skip_next  = 1'b0;
            heavy_next = 1'b0;
          end else begin
            quiet_next = quiet_run;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          skip_reg        <= 1'b0;
          heavy_reg       <= 1'b0;
          heavy_event_reg <= 1'b0;
          quiet_reg       <= {WIDTH_W{1'b0}};
        end else begin
          skip_reg        <= skip_next;
          heavy_reg       <= heavy_next;
          heavy_event_reg <= heavy_next && !heavy_reg;
          quiet_reg       <= quiet_next;
        end
      end

      assign droop_skip[core]      = skip_reg;
      assign droop_heavy[core]     = heavy_reg;
      assign evt_droop_heavy[core] = heavy_event_reg;
    end
  endgenerate

endmodule
