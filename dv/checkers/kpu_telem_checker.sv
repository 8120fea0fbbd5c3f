// Assertions on the telemetry unit: window handshake, residency folds and event log.
module kpu_telem_checker #(
    parameter int NUM_CORES   = 128,
    parameter int NUM_PLANES  = 8,
    parameter int NUM_SENSORS = 64,
    parameter int CAUSE_WIDTH = 11
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [NUM_CORES*CAUSE_WIDTH-1:0] core_cause,
    input logic                             cfg_residency_en,
    input logic                             cfg_log_en,

    // window
    input logic        win_req,
    input logic [15:0] win_addr,
    input logic [31:0] win_rdata,
    input logic        win_ready,
    input logic        win_err,

    // residency fold pipeline
    input logic                         fold_go,
    input logic [$clog2(NUM_CORES)-1:0] fold_core,
    input logic                         fold_wr_en,
    input logic [$clog2(NUM_CORES)-1:0] fold_wr_core,
    input logic [            12*48-1:0] fold_wr_data,

    // event log
    input logic                                                pick_valid,
    input logic [                                        15:0] pick_source,
    input logic                                                entry_valid,
    input logic [                                         7:0] entry_code,
    input logic [                                         7:0] entry_index,
    input logic [                                         5:0] log_wr_addr,
    input logic                                                log_rd_en,
    input logic [                                         5:0] log_rd_addr,
    input logic [                                        31:0] log_status,
    input logic [                                        15:0] log_dropped,
    input logic                                                evt_drop,
    input logic [14+10*NUM_PLANES+3*NUM_SENSORS+NUM_CORES-1:0] source_fire,
    input logic [14+10*NUM_PLANES+3*NUM_SENSORS+NUM_CORES-1:0] pending
);

  localparam int Slots = 12;
  localparam int CoreW = $clog2(NUM_CORES);
  localparam int Sources = 14 + 10 * NUM_PLANES + 3 * NUM_SENSORS + NUM_CORES;
  localparam int SweepBound = NUM_CORES + NUM_CORES / 4 + 4;
  localparam int PreLimit = (1 << $clog2(SweepBound + 1)) - 1;
  localparam int WindowLimit = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!armed);

  // ARMED ONE CYCLE AFTER RESET
  logic armed;

  always_ff @(posedge clk) begin
    armed <= rst_n;
  end

  // WINDOW HANDSHAKE
  logic [3:0] wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !win_req || win_ready) wait_cycles <= '0;
    else if (wait_cycles != '1) wait_cycles <= wait_cycles + 1'b1;
  end

  a_request_held :
  assert property (win_req && !win_ready |=> win_req && $stable(win_addr))
  else $error("window request dropped or moved before win_ready");

  a_ready_in_access :
  assert property (win_ready |-> win_req)
  else $error("win_ready without a window request");

  a_ready_pulse :
  assert property (win_ready |=> !win_ready)
  else $error("win_ready high for two cycles");

  a_ready_in_time :
  assert property (win_req |-> wait_cycles < WindowLimit)
  else $error("window read open for more than %0d cycles", WindowLimit);

  a_err_with_ready :
  assert property (win_err |-> win_ready)
  else $error("win_err outside the ready cycle");

  a_rdata_idle :
  assert property (!win_ready || win_err |-> win_rdata == '0)
  else $error("win_rdata %h outside a completed read", win_rdata);

  // RESIDENCY SHADOW
  // Every fold must write back exactly the cycles counted up to its issue.
  logic [47:0] shadow[NUM_CORES][Slots];
  logic [Slots*48-1:0] expect_f1, expect_f2;

  // A core's age is the 16-bit distance from its stamp to a free-running
  // count, so that a cycle writes one counter and not one per core. The
  // shadow likewise skips adds of zero.
  logic [15:0] age_count;
  logic [15:0] age_stamp[NUM_CORES];
  logic [15:0] fold_age;

  assign fold_age = age_count - age_stamp[fold_core];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_count <= '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        age_stamp[c] <= '0;
        for (int k = 0; k < Slots; k++) shadow[c][k] <= '0;
      end
    end else begin
      age_count <= age_count + 16'd1;
      for (int c = 0; c < NUM_CORES; c++) begin
        logic [CAUSE_WIDTH-1:0] cause;
        cause = core_cause[c*CAUSE_WIDTH+:CAUSE_WIDTH];
        if (cfg_residency_en) begin
          for (int k = 0; k < 8; k++) if (cause[k]) shadow[c][k] <= shadow[c][k] + 48'd1;
          if (cause == '0) shadow[c][8] <= shadow[c][8] + 48'd1;
          if (cause[8]) shadow[c][9] <= shadow[c][9] + 48'd1;
          if (cause[9]) shadow[c][10] <= shadow[c][10] + 48'd1;
          if (cause[10]) shadow[c][11] <= shadow[c][11] + 48'd1;
        end
      end
      if (fold_go) age_stamp[fold_core] <= age_count;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Slots; k++) expect_f1[k*48+:48] <= shadow[fold_core][k];
    expect_f2 <= expect_f1;
  end

  a_fold_exact :
  assert property (fold_wr_en |-> fold_wr_data == expect_f2)
  else
    $error(
        "fold of core %0d wrote %h, counted %h",
        $sampled(
            fold_wr_core
        ),
        $sampled(
            fold_wr_data
        ),
        $sampled(
            expect_f2
        )
    );

  a_fold_in_time :
  assert property (fold_age <= PreLimit || !fold_go)
  else
    $error(
        "core %0d folded after %0d cycles, pre-counters hold %0d",
        fold_core,
        fold_age,
        PreLimit
    );

  a_no_fold_collision :
  assert property (!(fold_go && fold_wr_en && fold_core == fold_wr_core))
  else $error("residency RAM read and write of core %0d in one cycle", fold_core);

  // EVENT LOG ORDER
  // The pick must be the lowest pending source, with its code and index as
  // listed in the event table.
  int   lowest;
  logic any_pending;

  always_comb begin
    lowest = 0;
    any_pending = 1'b0;
    for (int s = Sources - 1; s >= 0; s--) begin
      if (pending[s]) begin
        lowest = s;
        any_pending = 1'b1;
      end
    end
  end

  function automatic logic [15:0] source_event(input int source);
    int base;
    int sizes[28];
    logic [7:0] codes[28];
    codes = '{
        8'h01,
        8'h02,
        8'h03,
        8'h04,
        8'h05,
        8'h06,
        8'h07,
        8'h08,
        8'h09,
        8'h10,
        8'h11,
        8'h12,
        8'h13,
        8'h14,
        8'h15,
        8'h16,
        8'h17,
        8'h20,
        8'h30,
        8'h31,
        8'h40,
        8'h41,
        8'h42,
        8'h43,
        8'h50,
        8'h60,
        8'h61,
        8'h62
    };
    sizes = '{
        1,
        1,
        1,
        1,
        NUM_PLANES,
        NUM_PLANES,
        1,
        1,
        1,
        NUM_PLANES,
        NUM_PLANES,
        1,
        1,
        1,
        NUM_SENSORS,
        NUM_SENSORS,
        NUM_SENSORS,
        NUM_CORES,
        1,
        1,
        NUM_PLANES,
        1,
        NUM_PLANES,
        NUM_PLANES,
        1,
        NUM_PLANES,
        NUM_PLANES,
        NUM_PLANES
    };
    base = 0;
    for (int i = 0; i < 28; i++) begin
      if (source < base + sizes[i]) return {8'(source - base), codes[i]};
      base += sizes[i];
    end
    return 16'hFFFF;
  endfunction

  a_pick_lowest :
  assert property (any_pending |=> pick_valid && pick_source == 16'($past(lowest)))
  else $error("picked source %0d, lowest pending was %0d", pick_source, $past(lowest));

  a_pick_idle :
  assert property (!any_pending |=> !pick_valid)
  else $error("pick with no pending source");

  a_entry_fields :
  assert property (pick_valid |=> entry_valid && {entry_index, entry_code} == source_event(
      int'($past(pick_source))
  ))
  else
    $error("entry code %h index %0d for source %0d", entry_code, entry_index, $past(pick_source));

  a_pick_clears :
  assert property (any_pending |=> !pending[$past(lowest)])
  else $error("picked source %0d still pending", $past(lowest));

  // EVERY ARRIVAL WRITTEN ONCE
  // held counts each source's arrivals not yet written. Every one of them
  // sits in exactly one place: the pending bit, the pick register or the
  // entry being written.
  logic [Sources-1:0] arrive_now;
  logic [Sources-1:0] count_wrong;
  logic [1:0] held[Sources];
  logic [15:0] entry_source;

  assign arrive_now = source_fire & ~pending & {Sources{cfg_log_en}};

  always_ff @(posedge clk) begin
    entry_source <= pick_source;
    for (int s = 0; s < Sources; s++) begin
      if (!rst_n) held[s] <= '0;
      else held[s] <= held[s] + 2'(arrive_now[s]) - 2'(entry_valid && entry_source == 16'(s));
    end
  end

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      count_wrong[s] = held[s] != 2'(pending[s]) + 2'(pick_valid && pick_source == 16'(s)) +
          2'(entry_valid && entry_source == 16'(s));
    end
  end

  a_written_once :
  assert property (count_wrong == '0)
  else
    $error("event source %0d: arrivals and entries disagree", $clog2(count_wrong & -count_wrong));

  a_write_has_arrival :
  assert property (entry_valid |-> held[entry_source] != 2'd0)
  else $error("entry for source %0d with no arrival outstanding", entry_source);

  // RING POINTERS
  a_ring_advance :
  assert property (entry_valid |=> log_status[5:0] == $past(log_status[5:0]) + 6'd1)
  else $error("LOG_STATUS did not advance after a write");

  a_ring_hold :
  assert property (!entry_valid |=> $stable(log_status))
  else $error("LOG_STATUS moved without a write");

  a_ring_wrap :
  assert property (entry_valid && log_status[5:0] == 6'd63 |=> log_status[8])
  else $error("LOG_STATUS did not record the wrap");

  a_ring_write_addr :
  assert property (entry_valid |-> log_wr_addr == log_status[5:0])
  else $error("entry written at %0d, LOG_STATUS shows %0d", log_wr_addr, log_status[5:0]);

  a_no_log_collision :
  assert property (!(entry_valid && log_rd_en && log_wr_addr == log_rd_addr))
  else $error("event log RAM read and write of entry %0d in one cycle", log_rd_addr);

  // DROPS
  logic [Sources-1:0] drop_now;
  logic [15:0] dropped_model, dropped_past1, dropped_past2, dropped_past3;
  int drop_count;

  assign drop_now = source_fire & pending & {Sources{cfg_log_en}};

  always_comb begin
    drop_count = 0;
    for (int s = 0; s < Sources; s++) drop_count += int'(drop_now[s]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped_model <= '0;
      dropped_past1 <= '0;
      dropped_past2 <= '0;
      dropped_past3 <= '0;
    end else begin
      dropped_model <= (int'(dropped_model) + drop_count > 65535) ? 16'hFFFF :
          16'(int'(dropped_model) + drop_count);
      dropped_past1 <= dropped_model;
      dropped_past2 <= dropped_past1;
      dropped_past3 <= dropped_past2;
    end
  end

  a_drop_count :
  assert property (log_dropped == dropped_past3)
  else $error("LOG_DROPPED %0d, counted %0d", log_dropped, dropped_past3);

  a_drop_pulse :
  assert property (evt_drop == $past(|drop_now))
  else $error("evt_drop %0b for a cycle with %0d drops", evt_drop, $past(drop_count));

  a_disabled_quiet :
  assert property (!cfg_log_en && pending == '0 |=> pending == '0)
  else $error("pending bit set while LOG_EN is clear");

endmodule

bind kpu_telem kpu_telem_checker #(
    .NUM_CORES  (NUM_CORES),
    .NUM_PLANES (NUM_PLANES),
    .NUM_SENSORS(NUM_SENSORS),
    .CAUSE_WIDTH(CAUSE_WIDTH)
) u_telem_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_cause      (core_cause),
    .cfg_residency_en(cfg_residency_en),
    .cfg_log_en      (cfg_log_en),
    .win_req         (win_req),
    .win_addr        (win_addr),
    .win_rdata       (win_rdata),
    .win_ready       (win_ready),
    .win_err         (win_err),
    .fold_go         (u_residency.f0_valid_reg),
    .fold_core       (u_residency.f0_core_reg),
    .fold_wr_en      (u_residency.f2_valid_reg),
    .fold_wr_core    (u_residency.f2_core_reg),
    .fold_wr_data    (u_residency.ram_wr_data),
    .pick_valid      (u_log.pick_valid_reg),
    .pick_source     (16'(u_log.pick_source_reg)),
    .entry_valid     (u_log.entry_valid_reg),
    .entry_code      (u_log.entry_code_reg),
    .entry_index     (u_log.entry_index_reg),
    .log_wr_addr     (u_log.next_entry_reg),
    .log_rd_en       (u_log.read_go),
    .log_rd_addr     (u_log.read_entry),
    .log_status      (log_status),
    .log_dropped     (log_dropped),
    .evt_drop        (evt_drop),
    .source_fire     (u_log.source_fire),
    .pending         (u_log.pending_reg)
);
