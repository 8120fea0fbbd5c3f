// Indexed shadowed registers: per-sensor trims, per-core caps and limits, tables.
module kpu_reg_table #(
    parameter integer NUM_CORES   = 128,
    parameter integer NUM_SENSORS = 64
) (
    input wire clk,
    input wire rst_n,

    // register writes
    input wire        wr_en,
    input wire [15:0] wr_addr,
    input wire [31:0] wr_data,
    input wire [31:0] wr_mask,
    input wire        commit,

    // shadow copies for reads
    output wire [NUM_SENSORS*32-1:0] trim_shadow,
    output wire [((NUM_CORES+31)/32)*32-1:0] droop_en_shadow,
    output wire [511:0] vf_point_shadow,
    output wire [2047:0] leak_table_shadow,
    output wire [NUM_CORES*32-1:0] sw_cap_shadow,
    output wire [NUM_CORES*32-1:0] core_alloc_shadow,

    // active copies
    output wire [NUM_SENSORS*8-1:0] cfg_trim,
    output wire [NUM_CORES-1:0] cfg_droop_en,
    output wire [127:0] cfg_vf_vid,
    output wire [127:0] cfg_vf_ratio,
    output wire [1023:0] cfg_leak_table,
    output wire [NUM_CORES*8-1:0] cfg_sw_ratio,
    output wire [NUM_CORES*6-1:0] cfg_sw_duty,
    output wire [NUM_CORES*8-1:0] cfg_core_min,
    output wire [NUM_CORES*8-1:0] cfg_core_max,
    output wire [NUM_CORES*8-1:0] cfg_core_weight,
    output wire [NUM_CORES*2-1:0] cfg_core_class
);

  `include "kpu_defs.vh"

  localparam integer DROOP_WORDS = (NUM_CORES + 31) / 32;

  // FIELDS NOT NAMED IN THE SHARED HEADER
  localparam integer ALLOC_MAX_LSB = 8;
  localparam integer ALLOC_WEIGHT_LSB = 16;
  localparam integer ALLOC_CLASS_LSB = 24;

  // The header's values are sized to their fields, and the words below are
  // built from them by shifts, so the width warnings are waived here only.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  // FIELD MASKS AND RESET VALUES
  localparam [31:0] TRIM_MASK = field_mask(TRIM_W, 0);
  localparam [31:0] VF_MASK = field_mask(RATIO_W, VF_RATIO_LSB) | field_mask(VID_W, 0);
  localparam [31:0] VF_RESET = (BOOT_RATIO << VF_RATIO_LSB) | BOOT_VID;
  localparam [31:0] LEAK_MASK = field_mask(LEAK_W, 0);
  localparam [31:0] SW_CAP_MASK = field_mask(DUTY_W, CAP_DUTY_LSB) | field_mask(RATIO_W, 0);
  localparam [31:0] SW_CAP_RESET = (DUTY_FULL << CAP_DUTY_LSB) | RATIO_MAX;
  localparam [31:0] ALLOC_MASK = field_mask(
      CLASS_W, ALLOC_CLASS_LSB
  ) | field_mask(
      WEIGHT_W, ALLOC_WEIGHT_LSB
  ) | field_mask(
      RATIO_W, ALLOC_MAX_LSB
  ) | field_mask(
      RATIO_W, 0
  );
  localparam [31:0] ALLOC_RESET = (RST_CORE_WEIGHT << ALLOC_WEIGHT_LSB) | (RATIO_MAX << ALLOC_MAX_LSB);

  // BLOCK ENDS
  localparam [15:0] TRIM_END = ADDR_SENSOR_TRIM + 4 * NUM_SENSORS;
  localparam [15:0] DROOP_EN_END = ADDR_DROOP_EN + 4 * DROOP_WORDS;
  localparam [15:0] VF_POINT_END = ADDR_VF_POINT + 4 * VF_POINTS;
  localparam [15:0] LEAK_TABLE_END = ADDR_LEAK_TABLE + 4 * LEAK_POINTS;
  localparam [15:0] SW_CAP_END = ADDR_SW_CAP + 4 * NUM_CORES;
  localparam [15:0] CORE_ALLOC_END = ADDR_CORE_ALLOC + 4 * NUM_CORES;

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

  function [31:0] field_mask;
    input integer width;
    input integer lsb;
    integer bit_index;
    begin
      field_mask = 32'h0;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        if (bit_index >= lsb && bit_index < lsb + width) begin
          field_mask[bit_index] = 1'b1;
        end
      end
    end
  endfunction

  genvar item;

  // BLOCK SELECTS
  // Each block starts on a boundary of the largest block the map allows, so
  // the entry index is taken straight from the word address.
  wire trim_block = wr_en && wr_addr >= ADDR_SENSOR_TRIM && wr_addr < TRIM_END;
  wire droop_en_block = wr_en && wr_addr >= ADDR_DROOP_EN && wr_addr < DROOP_EN_END;
  wire vf_point_block = wr_en && wr_addr >= ADDR_VF_POINT && wr_addr < VF_POINT_END;
  wire leak_table_block = wr_en && wr_addr >= ADDR_LEAK_TABLE && wr_addr < LEAK_TABLE_END;
  wire sw_cap_block = wr_en && wr_addr >= ADDR_SW_CAP && wr_addr < SW_CAP_END;
  wire core_alloc_block = wr_en && wr_addr >= ADDR_CORE_ALLOC && wr_addr < CORE_ALLOC_END;

  // ACTIVE COPIES
  // Only the defined fields of each active word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_SENSORS*32-1:0] trim_active;
  wire [DROOP_WORDS*32-1:0] droop_en_active;
  wire [VF_POINTS*32-1:0] vf_point_active;
  wire [LEAK_POINTS*32-1:0] leak_table_active;
  wire [NUM_CORES*32-1:0] sw_cap_active;
  wire [NUM_CORES*32-1:0] core_alloc_active;
  /* verilator lint_on UNUSEDSIGNAL */

  // SENSOR TRIMS
  generate
    for (item = 0; item < NUM_SENSORS; item = item + 1) begin : g_trim
      kpu_reg_rws #(
          .MASK (TRIM_MASK),
          .RESET(32'h0)
      ) u_trim (
          .clk       (clk),
          .rst_n     (rst_n),
          .write     (trim_block && wr_addr[7:2] == item),
          .write_data(wr_data),
          .write_mask(wr_mask),
          .commit    (commit),
          .shadow    (trim_shadow[32*item+:32]),
          .active    (trim_active[32*item+:32])
      );

      assign cfg_trim[TRIM_W*item+:TRIM_W] = trim_active[32*item+:TRIM_W];
    end
  endgenerate

  // DROOP ENABLES
  // Bits of absent cores have no flop, read 0 and ignore writes.
  generate
    for (item = 0; item < DROOP_WORDS; item = item + 1) begin : g_droop_en
      localparam integer PRESENT = NUM_CORES - 32 * item;
      localparam [31:0] WORD_MASK = PRESENT >= 32 ? 32'hFFFF_FFFF : field_mask(PRESENT, 0);

      kpu_reg_rws #(
          .MASK (WORD_MASK),
          .RESET(WORD_MASK)
      ) u_droop_en (
          .clk       (clk),
          .rst_n     (rst_n),
          .write     (droop_en_block && wr_addr[3:2] == item),
          .write_data(wr_data),
          .write_mask(wr_mask),
          .commit    (commit),
          .shadow    (droop_en_shadow[32*item+:32]),
          .active    (droop_en_active[32*item+:32])
      );
    end
  endgenerate

  assign cfg_droop_en = droop_en_active[0+:NUM_CORES];

  // V-F TABLE
  generate
    for (item = 0; item < VF_POINTS; item = item + 1) begin : g_vf_point
      kpu_reg_rws #(
          .MASK (VF_MASK),
          .RESET(VF_RESET)
      ) u_vf_point (
          .clk       (clk),
          .rst_n     (rst_n),
          .write     (vf_point_block && wr_addr[5:2] == item),
          .write_data(wr_data),
          .write_mask(wr_mask),
          .commit    (commit),
          .shadow    (vf_point_shadow[32*item+:32]),
          .active    (vf_point_active[32*item+:32])
      );

      assign cfg_vf_vid[VID_W*item+:VID_W] = vf_point_active[32*item+:VID_W];
      assign cfg_vf_ratio[RATIO_W*item+:RATIO_W] = vf_point_active[32*item+VF_RATIO_LSB+:RATIO_W];
    end
  endgenerate

  // LEAKAGE TABLE
  generate
    for (item = 0; item < LEAK_POINTS; item = item + 1) begin : g_leak_table
      kpu_reg_rws #(
          .MASK (LEAK_MASK),
          .RESET(32'h0)
      ) u_leak_table (
          .clk       (clk),
          .rst_n     (rst_n),
          .write     (leak_table_block && wr_addr[7:2] == item),
          .write_data(wr_data),
          .write_mask(wr_mask),
          .commit    (commit),
          .shadow    (leak_table_shadow[32*item+:32]),
          .active    (leak_table_active[32*item+:32])
      );

      assign cfg_leak_table[LEAK_W*item+:LEAK_W] = leak_table_active[32*item+:LEAK_W];
    end
  endgenerate

  // PER-CORE CAPS AND ALLOCATION LIMITS
  generate
    for (item = 0; item < NUM_CORES; item = item + 1) begin : g_core
      kpu_reg_rws #(
          .MASK (SW_CAP_MASK),
          .RESET(SW_CAP_RESET)
      ) u_sw_cap (
          .clk       (clk),
          .rst_n     (rst_n),
          .write     (sw_cap_block && wr_addr[8:2] == item),
          .write_data(wr_data),
          .write_mask(wr_mask),
          .commit    (commit),
          .shadow    (sw_cap_shadow[32*item+:32]),
          .active    (sw_cap_active[32*item+:32])
      );

      kpu_reg_rws #(
          .MASK (ALLOC_MASK),
          .RESET(ALLOC_RESET)
      ) u_core_alloc (
          .clk       (clk),
          .rst_n     (rst_n),
          .write     (core_alloc_block && wr_addr[8:2] == item),
          .write_data(wr_data),
          .write_mask(wr_mask),
          .commit    (commit),
          .shadow    (core_alloc_shadow[32*item+:32]),
          .active    (core_alloc_active[32*item+:32])
      );

      assign cfg_sw_ratio[RATIO_W*item+:RATIO_W] = sw_cap_active[32*item+:RATIO_W];
      assign cfg_sw_duty[DUTY_W*item+:DUTY_W] = sw_cap_active[32*item+CAP_DUTY_LSB+:DUTY_W];
      assign cfg_core_min[RATIO_W*item+:RATIO_W] = core_alloc_active[32*item+:RATIO_W];
      assign cfg_core_max[RATIO_W*item+:RATIO_W] =
          core_alloc_active[32*item+ALLOC_MAX_LSB+:RATIO_W];
      assign cfg_core_weight[WEIGHT_W*item+:WEIGHT_W] =
          core_alloc_active[32*item+ALLOC_WEIGHT_LSB+:WEIGHT_W];
      assign cfg_core_class[CLASS_W*item+:CLASS_W] =
          core_alloc_active[32*item+ALLOC_CLASS_LSB+:CLASS_W];
    end
  endgenerate

endmodule
