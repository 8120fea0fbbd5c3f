// Event log: pending bit per source, ordered pick, ring in RAM and drop count.
module kpu_telem_log #(
    parameter integer NUM_CORES   = 128,
    parameter integer NUM_PLANES  = 8,
    parameter integer NUM_SENSORS = 64
) (
    input wire        clk,
    input wire        rst_n,
    input wire [63:0] usec,
    input wire        cfg_log_en,

    // event sources
    input wire                   commit,
    input wire                   evt_prochot_assert,
    input wire                   evt_prochot_release,
    input wire                   evt_drive_on,
    input wire                   evt_drive_off,
    input wire [ NUM_PLANES-1:0] evt_vrhot_assert,
    input wire [ NUM_PLANES-1:0] evt_vrhot_release,
    input wire                   evt_brake_assert,
    input wire                   evt_brake_release,
    input wire                   evt_brake_ramp_end,
    input wire [ NUM_PLANES-1:0] evt_zone_warm,
    input wire [ NUM_PLANES-1:0] evt_zone_cool,
    input wire                   evt_hot_on,
    input wire                   evt_hot_off,
    input wire                   evt_thermtrip,
    input wire [NUM_SENSORS-1:0] evt_sensor_stale,
    input wire [NUM_SENSORS-1:0] evt_sensor_low,
    input wire [NUM_SENSORS-1:0] evt_sensor_high,
    input wire [  NUM_CORES-1:0] evt_droop_heavy,
    input wire                   evt_power_floor,
    input wire                   evt_alloc_overrun,
    input wire [ NUM_PLANES-1:0] evt_vr_timeout,
    input wire                   evt_vf_reject,
    input wire [ NUM_PLANES-1:0] evt_dvfs_raised,
    input wire [ NUM_PLANES-1:0] evt_dvfs_lowered,
    input wire [ NUM_PLANES-1:0] evt_peak_assert,
    input wire [ NUM_PLANES-1:0] evt_peak_release,
    input wire [ NUM_PLANES-1:0] evt_imon_stale,

    // entry read from the window, held until read_done
    input  wire        read_req,
    input  wire [ 5:0] read_entry,
    input  wire [ 1:0] read_word,
    output wire        read_done,
    output wire [31:0] read_data,

    output wire [31:0] log_status,
    output wire [15:0] log_dropped,
    output wire        evt_drop
);

  `include "kpu_defs.vh"

  // SOURCE ORDER
  // Sources sit in ascending order of event code and then of index, so the
  // lowest set pending bit is the next event to write.
  localparam integer SEGMENTS = 28;
  localparam integer SOURCES = 14 + 10 * NUM_PLANES + 3 * NUM_SENSORS + NUM_CORES;
  localparam integer SOURCE_W = $clog2(SOURCES);
  localparam integer GROUP_W = 32;
  localparam integer OFFSET_W = 5;
  localparam integer GROUPS = (SOURCES + GROUP_W - 1) / GROUP_W;
  localparam integer GROUP_INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam integer PAD_W = GROUPS * GROUP_W;
  localparam integer LOG_ADDR_W = $clog2(LOG_DEPTH);
  localparam integer ENTRY_W = USEC_W + INDEX_W + EVENT_W;

  // DROP COUNT TREE
  localparam integer CHUNK_W = 8;
  localparam integer CHUNKS = (SOURCES + CHUNK_W - 1) / CHUNK_W;
  localparam integer CHUNK_COUNT_W = 4;
  localparam integer BUNDLE = 8;  // chunk counts added per stage-2 sum
  localparam integer BUNDLES = (CHUNKS + BUNDLE - 1) / BUNDLE;
  localparam integer BUNDLE_COUNT_W = 7;
  localparam integer TOTAL_W = ($clog2(
      SOURCES + 1
  ) > BUNDLE_COUNT_W) ? $clog2(
      SOURCES + 1
  ) : BUNDLE_COUNT_W + 1;
  localparam integer DROPPED_W = 16;

  function [EVENT_W-1:0] segment_code;
    input integer segment;
    begin
      case (segment)
        0: segment_code = EVT_PROCHOT_ASSERT;
        1: segment_code = EVT_PROCHOT_RELEASE;
        2: segment_code = EVT_PROCHOT_DRIVE_ON;
        3: segment_code = EVT_PROCHOT_DRIVE_OFF;
        4: segment_code = EVT_VRHOT_ASSERT;
        5: segment_code = EVT_VRHOT_RELEASE;
        6: segment_code = EVT_BRAKE_ASSERT;
        7: segment_code = EVT_BRAKE_RELEASE;
        8: segment_code = EVT_BRAKE_RAMP_END;
        9: segment_code = EVT_ZONE_WARM;
        10: segment_code = EVT_ZONE_COOL;
        11: segment_code = EVT_THERM_HOT_ON;
        12: segment_code = EVT_THERM_HOT_OFF;
        13: segment_code = EVT_THERMTRIP;
        14: segment_code = EVT_SENSOR_STALE;
        15: segment_code = EVT_SENSOR_LOW;
        16: segment_code = EVT_SENSOR_HIGH;
        17: segment_code = EVT_DROOP_HEAVY;
        18: segment_code = EVT_POWER_FLOOR;
        19: segment_code = EVT_ALLOC_OVERRUN;
        20: segment_code = EVT_VR_TIMEOUT;
        21: segment_code = EVT_VF_REJECT;
        22: segment_code = EVT_DVFS_RAISED;
        23: segment_code = EVT_DVFS_LOWERED;
        24: segment_code = EVT_COMMIT;
        25: segment_code = EVT_ICC_PEAK_ASSERT;
        26: segment_code = EVT_ICC_PEAK_RELEASE;
        default: segment_code = EVT_ICC_STALE;
      endcase
    end
  endfunction

  // A segment holds at most 128 sources, so only the low bits of the
  // difference are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  function [INDEX_W-1:0] segment_index;
    input [SOURCE_W-1:0] source;
    input [SOURCE_W-1:0] base;
    reg [31:0] difference;
    begin
      difference = {{(32 - SOURCE_W) {1'b0}}, source} - {{(32 - SOURCE_W) {1'b0}}, base};
      segment_index = difference[INDEX_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function integer segment_size;
    input integer segment;
    begin
      case (segment)
        4, 5, 9, 10, 20, 22, 23, 25, 26, 27: segment_size = NUM_PLANES;
        14, 15, 16: segment_size = NUM_SENSORS;
        17: segment_size = NUM_CORES;
        default: segment_size = 1;
      endcase
    end
  endfunction

  function [SOURCE_W-1:0] segment_base;
    input integer segment;
    integer prior;
    integer base;
    begin
      base = 0;
      for (prior = 0; prior < segment; prior = prior + 1) begin
        base = base + segment_size(prior);
      end
      segment_base = base[SOURCE_W-1:0];
    end
  endfunction

  genvar group;
  genvar chunk;
  genvar bundle;

  wire [SOURCES-1:0] source_fire = {
    evt_imon_stale,
    evt_peak_release,
    evt_peak_assert,
    commit,
    evt_dvfs_lowered,
    evt_dvfs_raised,
    evt_vf_reject,
    evt_vr_timeout,
    evt_alloc_overrun,
    evt_power_floor,
    evt_droop_heavy,
    evt_sensor_high,
    evt_sensor_low,
    evt_sensor_stale,
    evt_thermtrip,
    evt_hot_off,
    evt_hot_on,
    evt_zone_cool,
    evt_zone_warm,
    evt_brake_ramp_end,
    evt_brake_release,
    evt_brake_assert,
    evt_vrhot_release,
    evt_vrhot_assert,
    evt_drive_off,
    evt_drive_on,
    evt_prochot_release,
    evt_prochot_assert
  };

  // PENDING BITS
  // A source that fires while its bit is set is dropped, also in the cycle
  // in which that bit is being picked, so the bit clears and no second
  // entry is made for it.
  reg [SOURCES-1:0] pending_reg;
  reg [GROUPS-1:0] occupied_reg;  // group holds a pending bit

  wire [SOURCES-1:0] fire = source_fire & {SOURCES{cfg_log_en}};
  wire [SOURCES-1:0] drop = fire & pending_reg;
  wire [SOURCES-1:0] arrive = fire & ~pending_reg;

  wire [PAD_W-1:0] pending_pad = {{(PAD_W - SOURCES) {1'b0}}, pending_reg};
  wire [PAD_W-1:0] arrive_pad = {{(PAD_W - SOURCES) {1'b0}}, arrive};
  wire [PAD_W-1:0] taken_pad;
  wire [PAD_W-1:0] pending_next_pad = (pending_pad & ~taken_pad) | arrive_pad;
  wire [SOURCES-1:0] pending_next = pending_next_pad[SOURCES-1:0];

  // PICK
  // The group grant comes from the registered occupancy, and each group
  // finds its own lowest bit in parallel, so the loop through the pending
  // bits crosses one short priority chain.
  wire [GROUPS-1:0] grant = occupied_reg & (~occupied_reg + 1'b1);
  wire [GROUPS-1:0] occupied_next;
  wire [GROUPS*OFFSET_W-1:0] group_offset;
  wire [OFFSET_W-1:0] pick_offset;
  wire [GROUP_INDEX_W-1:0] pick_group;

  function [OFFSET_W-1:0] encode_offset;
    input [GROUP_W-1:0] one_hot;
    integer position;
    begin
      encode_offset = {OFFSET_W{1'b0}};
      for (position = 0; position < GROUP_W; position = position + 1) begin
        if (one_hot[position]) begin
          encode_offset = encode_offset | position[OFFSET_W-1:0];
        end
      end
    end
  endfunction

  function [GROUP_INDEX_W-1:0] encode_group;
    input [GROUPS-1:0] one_hot;
    integer position;
    begin
      encode_group = {GROUP_INDEX_W{1'b0}};
      for (position = 0; position < GROUPS; position = position + 1) begin
        if (one_hot[position]) begin
          encode_group = encode_group | position[GROUP_INDEX_W-1:0];
        end
      end
    end
  endfunction

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP_W-1:0] bits = pending_pad[group*GROUP_W+:GROUP_W];
      wire [GROUP_W-1:0] lowest = bits & (~bits + 1'b1);

      assign taken_pad[group*GROUP_W+:GROUP_W] = lowest & {GROUP_W{grant[group]}};
      assign group_offset[group*OFFSET_W+:OFFSET_W] = encode_offset(
          lowest
      ) & {OFFSET_W{grant[group]}};
      assign occupied_next[group] = |pending_next_pad[group*GROUP_W+:GROUP_W];
    end
  endgenerate

  reg [OFFSET_W-1:0] offset_or;
  integer group_scan;

  always @* begin
    offset_or = {OFFSET_W{1'b0}};
    for (group_scan = 0; group_scan < GROUPS; group_scan = group_scan + 1) begin
      offset_or = offset_or | group_offset[group_scan*OFFSET_W+:OFFSET_W];
    end
  end

  assign pick_offset = offset_or;
  assign pick_group  = encode_group(grant);

  reg                               pick_valid_reg;
  reg  [              SOURCE_W-1:0] pick_source_reg;
  wire [GROUP_INDEX_W+OFFSET_W-1:0] pick_flat = {pick_group, pick_offset};

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg    <= {SOURCES{1'b0}};
      occupied_reg   <= {GROUPS{1'b0}};
      pick_valid_reg <= 1'b0;
    end else begin
      pending_reg    <= pending_next;
      occupied_reg   <= occupied_next;
      pick_valid_reg <= |occupied_reg;
    end
  end

  always @(posedge clk) begin
    pick_source_reg <= pick_flat[SOURCE_W-1:0];
  end

  // CODE AND INDEX
  reg [EVENT_W-1:0] pick_code;
  reg [INDEX_W-1:0] pick_index;
  integer segment_scan;

  always @* begin
    pick_code  = segment_code(0);
    pick_index = {INDEX_W{1'b0}};
    for (segment_scan = 1; segment_scan < SEGMENTS; segment_scan = segment_scan + 1) begin
      if (pick_source_reg >= segment_base(segment_scan)) begin
        pick_code  = segment_code(segment_scan);
        pick_index = segment_index(pick_source_reg, segment_base(segment_scan));
      end
    end
  end

  reg               entry_valid_reg;
  reg [EVENT_W-1:0] entry_code_reg;
  reg [INDEX_W-1:0] entry_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg <= pick_valid_reg;
    end
  end

  always @(posedge clk) begin
    entry_code_reg  <= pick_code;
    entry_index_reg <= pick_index;
  end

  // RING
  reg  [LOG_ADDR_W-1:0] next_entry_reg;
  reg                   wrapped_reg;
  wire [   ENTRY_W-1:0] entry_data = {entry_index_reg, entry_code_reg, usec};

  always @(posedge clk) begin
    if (!rst_n) begin
      next_entry_reg <= {LOG_ADDR_W{1'b0}};
      wrapped_reg    <= 1'b0;
    end else if (entry_valid_reg) begin
      next_entry_reg <= next_entry_reg + 1'b1;
      if (&next_entry_reg) begin
        wrapped_reg <= 1'b1;
      end
    end
  end

  // WINDOW READ
  // A read of the entry being written waits one cycle and then sees it.
  reg                read_issued_reg;
  reg                read_data_valid_reg;
  reg                read_entry_written_reg;
  reg  [        1:0] read_word_reg;
  wire [ENTRY_W-1:0] ram_rd_data;
  wire               read_clash = entry_valid_reg && next_entry_reg == read_entry;
  wire               read_go = read_req && !read_issued_reg && !read_clash;

  kpu_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (entry_valid_reg),
      .wr_addr(next_entry_reg),
      .wr_data(entry_data),
      .rd_en  (read_go),
      .rd_addr(read_entry),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      read_issued_reg     <= 1'b0;
      read_data_valid_reg <= 1'b0;
    end else begin
      read_data_valid_reg <= read_go;
      if (read_go) begin
        read_issued_reg <= 1'b1;
      end else if (read_data_valid_reg) begin
        read_issued_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_go) begin
      read_entry_written_reg <= wrapped_reg || read_entry < next_entry_reg;
      read_word_reg          <= read_word;
    end
  end

  reg [31:0] word_data;

  always @* begin
    case (read_word_reg)
      2'd0: word_data = ram_rd_data[31:0];
      2'd1: word_data = ram_rd_data[USEC_W-1:32];
      2'd2:
      word_data = {8'h00, ram_rd_data[ENTRY_W-1-:INDEX_W], 8'h00, ram_rd_data[USEC_W+:EVENT_W]};
      default: word_data = 32'h0;
    endcase
  end

  assign read_done = read_data_valid_reg;
  assign read_data = word_data & {32{read_entry_written_reg}};

  // DROP COUNT
  wire [        CHUNKS*CHUNK_W-1:0] drop_pad = {{(CHUNKS * CHUNK_W - SOURCES) {1'b0}}, drop};
  reg  [  CHUNKS*CHUNK_COUNT_W-1:0] chunk_count_reg;
  reg  [BUNDLES*BUNDLE_COUNT_W-1:0] bundle_count_reg;
  reg  [               TOTAL_W-1:0] drop_total_reg;
  reg  [             DROPPED_W-1:0] dropped_reg;
  reg                               evt_drop_reg;

  function [CHUNK_COUNT_W-1:0] count_chunk;
    input [CHUNK_W-1:0] bits;
    integer position;
    begin
      count_chunk = {CHUNK_COUNT_W{1'b0}};
      for (position = 0; position < CHUNK_W; position = position + 1) begin
        count_chunk = count_chunk + {{(CHUNK_COUNT_W - 1) {1'b0}}, bits[position]};
      end
    end
  endfunction

  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      always @(posedge clk) begin
        if (!rst_n) begin
          chunk_count_reg[chunk*CHUNK_COUNT_W+:CHUNK_COUNT_W] <= {CHUNK_COUNT_W{1'b0}};
        end else begin
          chunk_count_reg[chunk*CHUNK_COUNT_W+:CHUNK_COUNT_W] <=
              count_chunk(drop_pad[chunk*CHUNK_W+:CHUNK_W]);
        end
      end
    end

    for (bundle = 0; bundle < BUNDLES; bundle = bundle + 1) begin : g_bundle
      reg [BUNDLE_COUNT_W-1:0] sum;
      integer member;

      always @* begin
        sum = {BUNDLE_COUNT_W{1'b0}};
        for (member = 0; member < BUNDLE; member = member + 1) begin
          if (bundle * BUNDLE + member < CHUNKS) begin
            sum = sum + {{(BUNDLE_COUNT_W - CHUNK_COUNT_W) {1'b0}},
                chunk_count_reg[(bundle*BUNDLE+member)*CHUNK_COUNT_W+:CHUNK_COUNT_W]};
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          bundle_count_reg[bundle*BUNDLE_COUNT_W+:BUNDLE_COUNT_W] <= {BUNDLE_COUNT_W{1'b0}};
        end else begin
          bundle_count_reg[bundle*BUNDLE_COUNT_W+:BUNDLE_COUNT_W] <= sum;
        end
      end
    end
  endgenerate

  reg [TOTAL_W-1:0] total_sum;
  integer bundle_scan;

  always @* begin
    total_sum = {TOTAL_W{1'b0}};
    for (bundle_scan = 0; bundle_scan < BUNDLES; bundle_scan = bundle_scan + 1) begin
      total_sum = total_sum + {{(TOTAL_W - BUNDLE_COUNT_W) {1'b0}},
          bundle_count_reg[bundle_scan*BUNDLE_COUNT_W+:BUNDLE_COUNT_W]};
    end
  end

  wire [DROPPED_W:0] dropped_sum = {1'b0, dropped_reg} + {{(DROPPED_W + 1 - TOTAL_W) {1'b0}}, drop_total_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_total_reg <= {TOTAL_W{1'b0}};
      dropped_reg    <= {DROPPED_W{1'b0}};
      evt_drop_reg   <= 1'b0;
    end else begin
      drop_total_reg <= total_sum;
      dropped_reg    <= dropped_sum[DROPPED_W] ? {DROPPED_W{1'b1}} : dropped_sum[DROPPED_W-1:0];
      evt_drop_reg   <= |drop;
    end
  end

  assign log_status  = {23'h0, wrapped_reg, 2'b00, next_entry_reg};
  assign log_dropped = dropped_reg;
  assign evt_drop    = evt_drop_reg;

endmodule
