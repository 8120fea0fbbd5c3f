// Sticky status, per-sensor status words, interrupt enable, lock bits and irq.
module kpu_reg_status #(
    parameter integer NUM_SENSORS = 64
) (
    input wire clk,
    input wire rst_n,

    // register writes
    input wire        wr_en,
    input wire [15:0] wr_addr,
    // With fewer than 32 sensors the upper data bits have no status bit.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] wr_data,
    input wire [31:0] wr_mask,
    /* verilator lint_on UNUSEDSIGNAL */

    // hardware set pulses
    input wire                   commit,
    // Bit 0 is set by the commit itself, so sts_set[0] is ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           19:0] sts_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_SENSORS-1:0] sensor_stale_set,
    input wire [NUM_SENSORS-1:0] sensor_low_set,
    input wire [NUM_SENSORS-1:0] sensor_high_set,

    output wire [19:0] status,
    output wire [19:0] irq_en,
    output wire [ 7:0] lock,
    output wire [63:0] stale_sts,
    output wire [63:0] low_sts,
    output wire [63:0] high_sts,
    output wire        irq
);

  `include "kpu_defs.vh"

  localparam integer STS_WORDS_BITS = 64;

  genvar sensor;

  reg [STATUS_W-1:0] status_reg;
  reg [STATUS_W-1:0] irq_en_reg;
  reg [LOCK_GROUPS-1:0] lock_reg;
  reg irq_reg;

  // STATUS
  // A hardware set wins over a W1C clear in the same cycle. The commit
  // itself sets COMMIT_DONE.
  wire status_write = wr_en && wr_addr == ADDR_STATUS;
  wire [STATUS_W-1:0] status_clear = status_write ?
      wr_data[STATUS_W-1:0] & wr_mask[STATUS_W-1:0] : {STATUS_W{1'b0}};
  wire [STATUS_W-1:0] status_set = {sts_set[STATUS_W-1:STS_COMMIT_DONE+1], commit};

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= {STATUS_W{1'b0}};
    end else begin
      status_reg <= (status_reg & ~status_clear) | status_set;
    end
  end

  // INTERRUPT ENABLE
  wire irq_en_write = wr_en && wr_addr == ADDR_IRQ_EN;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_en_reg <= {STATUS_W{1'b0}};
    end else if (irq_en_write) begin
      irq_en_reg <= (wr_data[STATUS_W-1:0] & wr_mask[STATUS_W-1:0]) |
          (irq_en_reg & ~wr_mask[STATUS_W-1:0]);
    end
  end

  // LOCK
  wire lock_write = wr_en && wr_addr == ADDR_LOCK;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg <= {LOCK_GROUPS{1'b0}};
    end else if (lock_write) begin
      lock_reg <= lock_reg | (wr_data[LOCK_GROUPS-1:0] & wr_mask[LOCK_GROUPS-1:0]);
    end
  end

  // INTERRUPT
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg <= 1'b0;
    end else begin
      irq_reg <= |(status_reg & irq_en_reg);
    end
  end

  // PER-SENSOR STATUS
  // Sensor s sits at word s/32, bit s%32 of each pair. Both words exist in
  // every build, and the bits of absent sensors have no flop and read 0.
  generate
    for (sensor = 0; sensor < STS_WORDS_BITS; sensor = sensor + 1) begin : g_sensor
      if (sensor < NUM_SENSORS) begin : g_present
        localparam [15:0] STALE_ADDR = ADDR_STALE_STS0 + 4 * (sensor / 32);
        localparam [15:0] LOW_ADDR = ADDR_LOW_STS0 + 4 * (sensor / 32);
        localparam [15:0] HIGH_ADDR = ADDR_HIGH_STS0 + 4 * (sensor / 32);

        wire clear_bit = wr_data[sensor%32] && wr_mask[sensor%32];
        wire stale_clear = wr_en && wr_addr == STALE_ADDR && clear_bit;
        wire low_clear = wr_en && wr_addr == LOW_ADDR && clear_bit;
        wire high_clear = wr_en && wr_addr == HIGH_ADDR && clear_bit;

        reg  stale_reg;
        reg  low_reg;
        reg  high_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            stale_reg <= 1'b0;
            low_reg   <= 1'b0;
            high_reg  <= 1'b0;
          end else begin
            stale_reg <= sensor_stale_set[sensor] || (stale_reg && !stale_clear);
            low_reg   <= sensor_low_set[sensor] || (low_reg && !low_clear);
            high_reg  <= sensor_high_set[sensor] || (high_reg && !high_clear);
          end
        end

        assign stale_sts[sensor] = stale_reg;
        assign low_sts[sensor]   = low_reg;
        assign high_sts[sensor]  = high_reg;
      end else begin : g_absent
        assign stale_sts[sensor] = 1'b0;
        assign low_sts[sensor]   = 1'b0;
        assign high_sts[sensor]  = 1'b0;
      end
    end
  endgenerate

  assign status = status_reg;
  assign irq_en = irq_en_reg;
  assign lock   = lock_reg;
  assign irq    = irq_reg;

endmodule
