// Telemetry unit: residency counters, event log and their APB read windows.
module kpu_telem #(
    parameter integer NUM_CORES   = 128,
    parameter integer NUM_PLANES  = 8,
    parameter integer NUM_SENSORS = 64,
    parameter integer CAUSE_WIDTH = 11
) (
    input wire clk,
    input wire rst_n,
    input wire commit,

    // timebase and causes
    input wire [                     63:0] usec,
    input wire [NUM_CORES*CAUSE_WIDTH-1:0] core_cause,

    // active configuration
    input wire cfg_residency_en,
    input wire cfg_log_en,

    // event sources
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

    // window reads from the register unit (bits 1:0 of the byte address are ignored)
    input  wire        win_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] win_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] win_rdata,
    output wire        win_ready,
    output wire        win_err,

    // readback and status
    output wire [31:0] log_status,
    output wire [15:0] log_dropped,
    output wire        evt_drop
);

  `include "kpu_defs.vh"

  localparam integer CORE_W = $clog2(NUM_CORES);
  localparam integer CORE_FIELD_W = 7;
  localparam [3:0] SLOT_LIMIT = RESIDENCY_SLOTS[3:0];
  localparam [CORE_FIELD_W:0] CORE_LIMIT = NUM_CORES[CORE_FIELD_W:0];
  localparam integer HIGH_WORD_W = RESIDENCY_W - 32;

  // REQUEST CAPTURE
  // A request is taken only while no access is open and not in the cycle of
  // win_ready, so a request line that falls one cycle late never starts a
  // second read.
  reg busy_reg;
  reg [15:2] addr_reg;
  reg win_ready_reg;
  reg [31:0] win_rdata_reg;
  reg win_err_reg;
  reg [HIGH_WORD_W-1:0] high_latch_reg;  // residency bits 47:32 of the last low-word read

  wire accept = win_req && !busy_reg && !win_ready_reg;

  // A counter read is announced to the residency sweep in its capture cycle.
  wire [CORE_FIELD_W-1:0] next_core_field = win_addr[13:7];
  wire read_next = accept && win_addr[15:14] == ADDR_RESIDENCY[15:14] &&
      {1'b0, next_core_field} < CORE_LIMIT && win_addr[6:3] < SLOT_LIMIT && !win_addr[2];

  // ADDRESS DECODE
  wire in_residency = addr_reg[15:14] == ADDR_RESIDENCY[15:14];
  wire in_log = addr_reg[15:10] == ADDR_EVENT_LOG[15:10];
  wire [CORE_FIELD_W-1:0] core_field = addr_reg[13:7];
  wire [3:0] slot_field = addr_reg[6:3];
  wire high_word = addr_reg[2];
  wire core_mapped = {1'b0, core_field} < CORE_LIMIT;
  wire slot_counts = slot_field < SLOT_LIMIT;

  wire res_open = busy_reg && in_residency && core_mapped;
  wire res_fold = res_open && slot_counts && !high_word;
  wire log_open = busy_reg && in_log;
  wire quick_done = busy_reg && !res_fold && !log_open;

  // SUBUNITS
  wire res_done;
  wire [RESIDENCY_W-1:0] res_value;
  wire log_done;
  wire [31:0] log_data;

  kpu_telem_residency #(
      .NUM_CORES  (NUM_CORES),
      .CAUSE_WIDTH(CAUSE_WIDTH)
  ) u_residency (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_cause      (core_cause),
      .cfg_residency_en(cfg_residency_en),
      .read_next       (read_next),
      .read_next_core  (next_core_field[CORE_W-1:0]),
      .read_req        (res_fold),
      .read_core       (core_field[CORE_W-1:0]),
      .read_slot       (slot_field),
      .read_done       (res_done),
      .read_value      (res_value)
  );

  kpu_telem_log #(
      .NUM_CORES  (NUM_CORES),
      .NUM_PLANES (NUM_PLANES),
      .NUM_SENSORS(NUM_SENSORS)
  ) u_log (
      .clk                (clk),
      .rst_n              (rst_n),
      .usec               (usec),
      .cfg_log_en         (cfg_log_en),
      .commit             (commit),
      .evt_prochot_assert (evt_prochot_assert),
      .evt_prochot_release(evt_prochot_release),
      .evt_drive_on       (evt_drive_on),
      .evt_drive_off      (evt_drive_off),
      .evt_vrhot_assert   (evt_vrhot_assert),
      .evt_vrhot_release  (evt_vrhot_release),
      .evt_brake_assert   (evt_brake_assert),
      .evt_brake_release  (evt_brake_release),
      .evt_brake_ramp_end (evt_brake_ramp_end),
      .evt_zone_warm      (evt_zone_warm),
      .evt_zone_cool      (evt_zone_cool),
      .evt_hot_on         (evt_hot_on),
      .evt_hot_off        (evt_hot_off),
      .evt_thermtrip      (evt_thermtrip),
      .evt_sensor_stale   (evt_sensor_stale),
      .evt_sensor_low     (evt_sensor_low),
      .evt_sensor_high    (evt_sensor_high),
      .evt_droop_heavy    (evt_droop_heavy),
      .evt_power_floor    (evt_power_floor),
      .evt_alloc_overrun  (evt_alloc_overrun),
      .evt_vr_timeout     (evt_vr_timeout),
      .evt_vf_reject      (evt_vf_reject),
      .evt_dvfs_raised    (evt_dvfs_raised),
      .evt_dvfs_lowered   (evt_dvfs_lowered),
      .evt_peak_assert    (evt_peak_assert),
      .evt_peak_release   (evt_peak_release),
      .evt_imon_stale     (evt_imon_stale),
      .read_req           (log_open),
      .read_entry         (addr_reg[9:4]),
      .read_word          (addr_reg[3:2]),
      .read_done          (log_done),
      .read_data          (log_data),
      .log_status         (log_status),
      .log_dropped        (log_dropped),
      .evt_drop           (evt_drop)
  );

  // RESPONSE
  // Slots 12 to 15 read 0 in both words and leave the high-word latch alone.
  reg        respond;
  reg [31:0] respond_data;
  reg        respond_err;

  always @* begin
    respond      = 1'b0;
    respond_data = 32'h0;
    respond_err  = 1'b0;
    if (res_fold) begin
      if (res_done) begin
        respond      = 1'b1;
        respond_data = res_value[31:0];
      end
    end else if (log_open) begin
      if (log_done) begin
        respond      = 1'b1;
        respond_data = log_data;
      end
    end else if (quick_done) begin
      respond = 1'b1;
      if (!(in_residency && core_mapped)) begin
        respond_err = 1'b1;
      end else if (slot_counts) begin
        respond_data = {{(32 - HIGH_WORD_W) {1'b0}}, high_latch_reg};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= 1'b0;
      win_ready_reg  <= 1'b0;
      win_rdata_reg  <= 32'h0;
      win_err_reg    <= 1'b0;
      high_latch_reg <= {HIGH_WORD_W{1'b0}};
    end else begin
      if (accept) begin
        busy_reg <= 1'b1;
      end else if (respond) begin
        busy_reg <= 1'b0;
      end
      win_ready_reg <= respond;
      win_rdata_reg <= respond_data;
      win_err_reg   <= respond_err;
      if (res_fold && res_done) begin
        high_latch_reg <= res_value[RESIDENCY_W-1:32];
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      addr_reg <= win_addr[15:2];
    end
  end

  assign win_rdata = win_rdata_reg;
  assign win_ready = win_ready_reg;
  assign win_err   = win_err_reg;

endmodule
