// Tick and interval strobes, commit request and microsecond counter.
module kpu_timebase (
    input wire clk,
    input wire rst_n,

    // register writes
    input wire        wr_en,
    input wire [15:0] wr_addr,
    input wire [31:0] wr_data,
    input wire [31:0] wr_mask,

    // active timebase fields
    input wire [9:0] cfg_tick_cycles,
    input wire [9:0] cfg_interval_ticks,

    // USEC_LO read decoded in the setup phase
    input wire usec_lo_read,

    output wire        tick,
    output wire        interval,
    output wire        commit,
    output wire        pending,
    output wire [63:0] usec,
    output wire [31:0] usec_hi_latched
);

  `include "kpu_defs.vh"

  localparam integer COMMIT_PENDING_BIT = 0;

  reg [TICK_W-1:0] cycle_count_reg;
  reg [INTERVAL_W-1:0] tick_count_reg;
  reg pending_reg;
  reg [31:0] usec_lo_reg;
  reg [31:0] usec_hi_reg;
  reg usec_lo_full_reg;  // low word is all ones
  reg [31:0] usec_hi_latched_reg;

  // STROBES
  // A limit of 0 behaves as 1 because the incremented count is always at
  // least 1.
  wire [TICK_W:0] cycle_count_inc = {1'b0, cycle_count_reg} + 1'b1;
  wire [INTERVAL_W:0] tick_count_inc = {1'b0, tick_count_reg} + 1'b1;

  assign tick = cycle_count_inc >= {1'b0, cfg_tick_cycles};
  assign interval = tick && tick_count_inc >= {1'b0, cfg_interval_ticks};
  assign commit = interval && pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_count_reg <= {TICK_W{1'b0}};
      tick_count_reg  <= {INTERVAL_W{1'b0}};
    end else begin
      if (tick) begin
        cycle_count_reg <= {TICK_W{1'b0}};
      end else begin
        cycle_count_reg <= cycle_count_inc[TICK_W-1:0];
      end

      if (interval) begin
        tick_count_reg <= {INTERVAL_W{1'b0}};
      end else if (tick) begin
        tick_count_reg <= tick_count_inc[INTERVAL_W-1:0];
      end
    end
  end

  // COMMIT REQUEST
  // A COMMIT write in the commit cycle keeps the request for the next
  // boundary.
  wire commit_write = wr_en && wr_addr == ADDR_COMMIT &&
      wr_mask[COMMIT_PENDING_BIT] && wr_data[COMMIT_PENDING_BIT];

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (commit_write) begin
      pending_reg <= 1'b1;
    end else if (commit) begin
      pending_reg <= 1'b0;
    end
  end

  assign pending = pending_reg;

  // MICROSECOND COUNTER
  // The carry into the high word is looked ahead one tick and kept in a flop,
  // so each stage holds a single 32-bit increment and the two words always
  // form one value.
  always @(posedge clk) begin
    if (!rst_n) begin
      usec_lo_reg <= 32'h0;
      usec_hi_reg <= 32'h0;
      usec_lo_full_reg <= 1'b0;
    end else if (tick) begin
      usec_lo_reg <= usec_lo_reg + 32'd1;
      usec_lo_full_reg <= usec_lo_reg == 32'hFFFF_FFFE;
      if (usec_lo_full_reg) begin
        usec_hi_reg <= usec_hi_reg + 32'd1;
      end
    end
  end

  // The read data register takes the low word at the same edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      usec_hi_latched_reg <= 32'h0;
    end else if (usec_lo_read) begin
      usec_hi_latched_reg <= usec_hi_reg;
    end
  end

  assign usec = {usec_hi_reg, usec_lo_reg};
  assign usec_hi_latched = usec_hi_latched_reg;

endmodule
