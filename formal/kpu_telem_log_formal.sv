// Proof harness for the event log with two cores, two planes and two sensors.
module kpu_telem_log_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [63:0] usec,
    input wire        cfg_log_en,

    input wire       commit,
    input wire       evt_prochot_assert,
    input wire       evt_prochot_release,
    input wire       evt_drive_on,
    input wire       evt_drive_off,
    input wire [1:0] evt_vrhot_assert,
    input wire [1:0] evt_vrhot_release,
    input wire       evt_brake_assert,
    input wire       evt_brake_release,
    input wire       evt_brake_ramp_end,
    input wire [1:0] evt_zone_warm,
    input wire [1:0] evt_zone_cool,
    input wire       evt_hot_on,
    input wire       evt_hot_off,
    input wire       evt_thermtrip,
    input wire [1:0] evt_sensor_stale,
    input wire [1:0] evt_sensor_low,
    input wire [1:0] evt_sensor_high,
    input wire [1:0] evt_droop_heavy,
    input wire       evt_power_floor,
    input wire       evt_alloc_overrun,
    input wire [1:0] evt_vr_timeout,
    input wire       evt_vf_reject,
    input wire [1:0] evt_dvfs_raised,
    input wire [1:0] evt_dvfs_lowered,
    input wire [1:0] evt_peak_assert,
    input wire [1:0] evt_peak_release,
    input wire [1:0] evt_imon_stale,

    input wire       read_req,
    input wire [5:0] read_entry,
    input wire [1:0] read_word,

    input wire [5:0] watch_reset
);

  localparam integer SOURCES = 42;
  localparam integer SEGMENTS = 28;

  wire [15:0] log_dropped;

  kpu_telem_log #(
      .NUM_CORES  (2),
      .NUM_PLANES (2),
      .NUM_SENSORS(2)
  ) dut (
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
      .read_req           (read_req),
      .read_entry         (read_entry),
      .read_word          (read_word),
      .read_done          (),
      .read_data          (),
      .log_status         (),
      .log_dropped        (log_dropped),
      .evt_drop           ()
  );

  // RESET IN THE FIRST CYCLE
  reg first = 1'b1;
  reg rst_n_prev;

  always @(posedge clk) begin
    first      <= 1'b0;
    rst_n_prev <= rst_n;
  end

  always @(*) if (first) assume (!rst_n);

  // SOURCES IN EVENT TABLE ORDER
  // Ascending event code, then ascending index.
  wire [SOURCES-1:0] fire = {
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
  } & {SOURCES{cfg_log_en}};

  // Event code in bits 7 to 0 and index in bits 15 to 8 of a source.
  function [15:0] source_event;
    input [5:0] source;
    integer segment;
    integer base;
    integer size;
    reg [7:0] code;
    begin
      source_event = 16'hFFFF;
      base = 0;
      for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
        case (segment)
          0: code = 8'h01;
          1: code = 8'h02;
          2: code = 8'h03;
          3: code = 8'h04;
          4: code = 8'h05;
          5: code = 8'h06;
          6: code = 8'h07;
          7: code = 8'h08;
          8: code = 8'h09;
          9: code = 8'h10;
          10: code = 8'h11;
          11: code = 8'h12;
          12: code = 8'h13;
          13: code = 8'h14;
          14: code = 8'h15;
          15: code = 8'h16;
          16: code = 8'h17;
          17: code = 8'h20;
          18: code = 8'h30;
          19: code = 8'h31;
          20: code = 8'h40;
          21: code = 8'h41;
          22: code = 8'h42;
          23: code = 8'h43;
          24: code = 8'h50;
          25: code = 8'h60;
          26: code = 8'h61;
          default: code = 8'h62;
        endcase
        case (segment)
          4, 5, 9, 10, 14, 15, 16, 17, 20, 22, 23, 25, 26, 27: size = 2;
          default: size = 1;
        endcase
        if (source >= base && source < base + size) source_event = {source - base[7:0], code};
        base = base + size;
      end
    end
  endfunction

  // WATCHED SOURCE
  reg [5:0] watch;

  always @(posedge clk) watch <= first ? watch_reset : watch;

  always @(*) assume (watch < SOURCES);

  wire [SOURCES-1:0] pending = dut.pending_reg;
  wire               arrive = fire[watch] && !pending[watch];
  wire               picked = dut.pick_valid_reg && dut.pick_source_reg == watch;
  wire               written = dut.u_ram.wr_en && dut.u_ram.wr_data[79:64] == source_event(watch);
  wire [SOURCES-1:0] below = (42'd1 << watch) - 42'd1;

  // EVERY ARRIVAL WRITTEN ONCE
  // held counts arrivals not yet written. Each one sits in exactly one
  // place: the pending bit, the pick register or the entry being written.
  reg [1:0] held;

  always @(posedge clk) begin
    if (!rst_n) held <= 2'd0;
    else held <= held + {1'b0, arrive} - {1'b0, written};
  end

  // ORDER
  reg [SOURCES-1:0] pending_prev1;
  reg [SOURCES-1:0] pending_prev2;

  always @(posedge clk) begin
    pending_prev1 <= pending;
    pending_prev2 <= pending_prev1;
  end

  // DROP COUNT
  // LOG_DROPPED shows the saturating count of drops four cycles late.
  integer source;
  reg [5:0] drops;

  always @(*) begin
    drops = 6'd0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      drops = drops + {5'd0, fire[source] & pending[source]};
    end
  end

  reg  [15:0] dropped_model;
  reg  [15:0] dropped_delay1;
  reg  [15:0] dropped_delay2;
  reg  [15:0] dropped_delay3;
  wire [16:0] dropped_sum = {1'b0, dropped_model} + {11'd0, drops};

  always @(posedge clk) begin
    if (!rst_n) begin
      dropped_model  <= 16'd0;
      dropped_delay1 <= 16'd0;
      dropped_delay2 <= 16'd0;
      dropped_delay3 <= 16'd0;
    end else begin
      dropped_model  <= dropped_sum[16] ? 16'hFFFF : dropped_sum[15:0];
      dropped_delay1 <= dropped_model;
      dropped_delay2 <= dropped_delay1;
      dropped_delay3 <= dropped_delay2;
    end
  end

  // CHECKS
  reg [1:0] since_reset;  // cycles since reset, saturating

  always @(posedge clk) begin
    if (!rst_n) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

`ifdef CHECK_ENTRIES
  always @(*) begin
    if (rst_n && !first) begin
      assert (held == {1'b0, pending[watch]} + {1'b0, picked} + {1'b0, written});
      if (written) assert (held != 2'd0);
    end
    if (rst_n && since_reset >= 2'd2 && written) begin
      assert (pending_prev2[watch]);
      assert ((pending_prev2 & below) == {SOURCES{1'b0}});
    end
  end
`endif

`ifdef CHECK_DROPS
  always @(*) begin
    if (rst_n && !first) assert (log_dropped == dropped_delay3);
  end
`endif

endmodule
