// Residency counters: per-core pre-counters in flops folded into RAM by a sweep.
module kpu_telem_residency #(
    parameter integer NUM_CORES   = 128,
    parameter integer CAUSE_WIDTH = 11
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CORES*CAUSE_WIDTH-1:0] core_cause,
    input wire                             cfg_residency_en,

    // counter read from the window, announced in its capture cycle and then
    // held until read_done
    input  wire                         read_next,
    input  wire [$clog2(NUM_CORES)-1:0] read_next_core,
    input  wire                         read_req,
    input  wire [$clog2(NUM_CORES)-1:0] read_core,
    input  wire [                  3:0] read_slot,
    output wire                         read_done,
    output wire [                 47:0] read_value
);

  `include "kpu_defs.vh"

  localparam integer CORE_W = $clog2(NUM_CORES);
  localparam integer SLOTS = RESIDENCY_SLOTS;
  localparam integer LOW_W = RESIDENCY_W / 2;
  localparam integer HIGH_W = RESIDENCY_W - LOW_W;
  localparam integer LAST_CORE_INDEX = NUM_CORES - 1;
  localparam [CORE_W-1:0] LAST_CORE = LAST_CORE_INDEX[CORE_W-1:0];

  // PRE-COUNTER SIZE
  // Window reads take a fold slot at most once in seven cycles, so the sweep
  // returns to a core within 150 cycles (19 for 16 cores), and a read folds a
  // core it passes over within two cycles of the pass. SWEEP_BOUND covers the
  // resulting 154 (23) with margin, as 164 (24), within 8 (5) bits.
  localparam integer SWEEP_BOUND = NUM_CORES + NUM_CORES / 4 + 4;
  localparam integer PRE_W = $clog2(SWEEP_BOUND + 1);
  localparam integer SNAP_W = SLOTS * PRE_W;

  genvar core;
  genvar slot;

  // FOLD DECISION
  // The fold to issue is chosen one cycle ahead of F0 from registered state,
  // so the snapshot mux and the pre-counter clears are driven by a register.
  // A new fold must not reach F0 while a fold of the same core is in F1 or
  // F2, because its sum is not yet written back.
  reg f0_valid_reg;
  reg f0_read_reg;
  reg [CORE_W-1:0] f0_core_reg;
  reg [3:0] f0_slot_reg;
  reg f1_valid_reg;
  reg f1_read_reg;
  reg [CORE_W-1:0] f1_core_reg;
  reg [3:0] f1_slot_reg;
  reg [SNAP_W-1:0] f1_snap_reg;
  reg f1_written_reg;
  reg f2_valid_reg;
  reg f2_read_reg;
  reg [CORE_W-1:0] f2_core_reg;
  reg [3:0] f2_slot_reg;
  reg [SLOTS-1:0] f2_carry_reg;
  reg [SLOTS*LOW_W-1:0] f2_low_reg;
  reg [SLOTS*HIGH_W-1:0] f2_high_reg;

  reg [CORE_W-1:0] sweep_reg;
  reg read_issued_reg;
  reg [NUM_CORES-1:0] written_reg;  // core holds a folded value in RAM

  wire [SNAP_W-1:0] pre_core[0:NUM_CORES-1];

  wire read_wait = read_req && !read_issued_reg;
  wire read_busy = (f0_valid_reg && f0_core_reg == read_core) ||
      (f1_valid_reg && f1_core_reg == read_core);
  wire read_go = read_wait && !read_busy;

  // The sweep passes over a core that a read folds within three cycles
  // either way, so the read never waits for the sweep's fold of its core.
  wire sweep_skip = (f0_valid_reg && f0_core_reg == sweep_reg) ||
      (f1_valid_reg && f1_core_reg == sweep_reg) ||
      (read_wait && read_core == sweep_reg) || (read_next && read_next_core == sweep_reg);
  wire sweep_go = !read_go && !sweep_skip;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg       <= {CORE_W{1'b0}};
      read_issued_reg <= 1'b0;
      f0_valid_reg    <= 1'b0;
      f0_read_reg     <= 1'b0;
    end else begin
      if (!read_go) begin
        sweep_reg <= (sweep_reg == LAST_CORE) ? {CORE_W{1'b0}} : sweep_reg + 1'b1;
      end
      if (read_go) begin
        read_issued_reg <= 1'b1;
      end else if (read_done) begin
        read_issued_reg <= 1'b0;
      end
      f0_valid_reg <= read_go || sweep_go;
      f0_read_reg  <= read_go;
    end
  end

  always @(posedge clk) begin
    f0_core_reg <= read_go ? read_core : sweep_reg;
    f0_slot_reg <= read_slot;
  end

  // PRE-COUNTERS
  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core
      wire [CAUSE_WIDTH-1:0] cause = core_cause[core*CAUSE_WIDTH+:CAUSE_WIDTH];
      wire [      SLOTS-1:0] slot_hit;
      wire [      SLOTS-1:0] hit = slot_hit & {SLOTS{cfg_residency_en}};
      wire                   clear = f0_valid_reg && f0_core_reg == core;

      assign slot_hit[CAUSE_CEILING:0] = cause[CAUSE_CEILING:0];
      assign slot_hit[SLOT_UNTHROTTLED] = ~|cause;
      assign slot_hit[SLOT_BRAKE] = cause[CAUSE_BRAKE];
      assign slot_hit[SLOT_CURRENT_PEAK] = cause[CAUSE_CURRENT_PEAK];
      assign slot_hit[SLOT_CURRENT] = cause[CAUSE_CURRENT];

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        reg [PRE_W-1:0] count_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {PRE_W{1'b0}};
          end else if (clear) begin
            count_reg <= {{(PRE_W - 1) {1'b0}}, hit[slot]};
          end else begin
            count_reg <= count_reg + {{(PRE_W - 1) {1'b0}}, hit[slot]};
          end
        end

        assign pre_core[core][slot*PRE_W+:PRE_W] = count_reg;
      end
    end
  endgenerate

  // RAM BANKS, ONE PER SLOT
  wire [SLOTS*RESIDENCY_W-1:0] ram_rd_data;
  wire [SLOTS*RESIDENCY_W-1:0] ram_wr_data;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_bank
      kpu_ram_1r1w #(
          .WIDTH(RESIDENCY_W),
          .DEPTH(NUM_CORES)
      ) u_ram (
          .clk    (clk),
          .wr_en  (f2_valid_reg),
          .wr_addr(f2_core_reg),
          .wr_data(ram_wr_data[slot*RESIDENCY_W+:RESIDENCY_W]),
          .rd_en  (f0_valid_reg),
          .rd_addr(f0_core_reg),
          .rd_data(ram_rd_data[slot*RESIDENCY_W+:RESIDENCY_W])
      );
    end
  endgenerate

  // F1: LOW HALF
  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg <= 1'b0;
      f1_read_reg  <= 1'b0;
    end else begin
      f1_valid_reg <= f0_valid_reg;
      f1_read_reg  <= f0_read_reg;
    end
  end

  always @(posedge clk) begin
    f1_core_reg    <= f0_core_reg;
    f1_slot_reg    <= f0_slot_reg;
    f1_snap_reg    <= pre_core[f0_core_reg];
    f1_written_reg <= written_reg[f0_core_reg];
  end

  // F2: HIGH HALF AND WRITE-BACK
  wire [SLOTS*HIGH_W-1:0] high_sum;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_add
      wire [RESIDENCY_W-1:0] stored =
          ram_rd_data[slot*RESIDENCY_W+:RESIDENCY_W] & {RESIDENCY_W{f1_written_reg}};
      wire [LOW_W:0] low_sum = {1'b0, stored[LOW_W-1:0]} +
          {{(LOW_W + 1 - PRE_W) {1'b0}}, f1_snap_reg[slot*PRE_W+:PRE_W]};

      always @(posedge clk) begin
        f2_low_reg[slot*LOW_W+:LOW_W]    <= low_sum[LOW_W-1:0];
        f2_carry_reg[slot]               <= low_sum[LOW_W];
        f2_high_reg[slot*HIGH_W+:HIGH_W] <= stored[RESIDENCY_W-1:LOW_W];
      end

      assign high_sum[slot*HIGH_W+:HIGH_W] =
          f2_high_reg[slot*HIGH_W+:HIGH_W] + {{(HIGH_W - 1) {1'b0}}, f2_carry_reg[slot]};
      assign ram_wr_data[slot*RESIDENCY_W+:RESIDENCY_W] = {
        high_sum[slot*HIGH_W+:HIGH_W], f2_low_reg[slot*LOW_W+:LOW_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg <= 1'b0;
      f2_read_reg  <= 1'b0;
      written_reg  <= {NUM_CORES{1'b0}};
    end else begin
      f2_valid_reg <= f1_valid_reg;
      f2_read_reg  <= f1_read_reg;
      if (f2_valid_reg) begin
        written_reg[f2_core_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    f2_core_reg <= f1_core_reg;
    f2_slot_reg <= f1_slot_reg;
  end

  // READ RESULT
  localparam integer SLOT_CODES = 16;

  wire [RESIDENCY_W-1:0] slot_sum[0:SLOT_CODES-1];

  generate
    for (slot = 0; slot < SLOT_CODES; slot = slot + 1) begin : g_result
      if (slot < SLOTS) begin : g_counted
        assign slot_sum[slot] = ram_wr_data[slot*RESIDENCY_W+:RESIDENCY_W];
      end else begin : g_reserved
        assign slot_sum[slot] = {RESIDENCY_W{1'b0}};
      end
    end
  endgenerate

  assign read_done  = f2_valid_reg && f2_read_reg;
  assign read_value = slot_sum[f2_slot_reg];

endmodule
