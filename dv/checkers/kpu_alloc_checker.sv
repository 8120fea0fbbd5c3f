// Assertions on the budget allocator's runs and on every allocation it publishes.
module kpu_alloc_checker #(
    parameter int NUM_CORES  = 128,
    parameter int NUM_PLANES = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    commit,
    input logic                    budget_valid,
    input logic [            15:0] chip_budget,
    input logic                    cfg_alloc_en,
    input logic [ NUM_CORES*8-1:0] cfg_core_min,
    input logic [ NUM_CORES*8-1:0] cfg_core_max,
    input logic [ NUM_CORES*8-1:0] cfg_core_weight,
    input logic [ NUM_CORES*2-1:0] cfg_core_class,
    input logic [ NUM_CORES*8-1:0] cfg_sw_ratio,
    input logic [             7:0] floor_ratio,
    input logic [             7:0] point15_ratio,
    input logic [NUM_PLANES*8-1:0] current_cap,
    input logic [  NUM_PLANES-1:0] current_cap_active,
    input logic [ NUM_CORES*8-1:0] power_ratio,
    input logic                    evt_alloc_overrun,
    input logic                    start,
    input logic                    update
);

  localparam int Groups = NUM_CORES / 16;
  localparam int RunCycles = 14 * (Groups + 5) + 5;  // 187 large, 89 small
  localparam int ReportLatency = 40;  // a tick to the loops' budget report
  localparam int Classes = 4;
  localparam int LevelBits = 12;
  localparam int CoresPerPlane = NUM_CORES / NUM_PLANES;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CYCLES SINCE RESET
  logic [1:0] armed;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= '0;
    else if (armed != '1) armed <= armed + 1'b1;
  end

  // RUN TRACKING
  // The checker keeps its own view of the run in progress and its budget.
  logic               running;
  logic        [15:0] run_budget;
  logic        [15:0] last_budget;
  int unsigned        run_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running     <= 1'b0;
      run_budget  <= '0;
      last_budget <= '0;
      run_age     <= 0;
    end else if (commit || !cfg_alloc_en) begin
      running <= 1'b0;
      run_age <= 0;
    end else if (start) begin
      running     <= 1'b1;
      run_budget  <= chip_budget;
      last_budget <= chip_budget;
      run_age     <= 1;
    end else if (update) begin
      running <= 1'b0;
      run_age <= 0;
    end else if (running) begin
      run_age <= run_age + 1;
    end
  end

  // CURRENT CAPS OF THE RUN
  // A plane's cap reads 255 while the source is not in force. The run reads
  // the caps in the cycle after its start and keeps them to its end.
  logic [NUM_PLANES*8-1:0] live_caps;
  logic [NUM_PLANES*8-1:0] read_caps;

  always_comb begin
    for (int plane = 0; plane < NUM_PLANES; plane++)
    live_caps[plane*8+:8] = current_cap_active[plane] ? current_cap[plane*8+:8] : 8'hFF;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_caps <= '1;
    else if (running && run_age == 1) read_caps <= live_caps;
  end

  // WAITING RUN
  // A report before the last cycle of a run leaves a run waiting when its
  // budget or a current cap differs from the run's, and cancels the waiting
  // run when both are equal. The caps are compared with the live ones in the
  // cycle that the run reads them.
  logic                    waiting;
  logic [NUM_PLANES*8-1:0] run_caps;
  logic                    report_in_run;
  logic                    report_differs;

  assign run_caps = (run_age == 1) ? live_caps : read_caps;
  assign report_in_run = running && run_age < RunCycles - 1 && budget_valid;
  assign report_differs = chip_budget != run_budget || live_caps != run_caps;

  always_ff @(posedge clk) begin
    if (!rst_n || commit || !cfg_alloc_en || start) waiting <= 1'b0;
    else if (report_in_run) waiting <= report_differs;
  end

  // REFERENCE ALLOCATION
  // Written from the allocation rules: floors and caps, the class walk from 3
  // down, the water level found bit by bit, and the leftover in core order.
  // A cap is the lowest of max(MAX, floor), the software cap, point 15 and
  // the plane's current cap, and never below the floor.
  function automatic logic [7:0] ratio_field(input logic [NUM_CORES*8-1:0] vector, input int core);
    return vector[core*8+:8];
  endfunction

  function automatic logic [7:0] lower(input logic [7:0] left, input logic [7:0] right);
    return (left < right) ? left : right;
  endfunction

  logic [NUM_CORES*8-1:0] expected;
  logic [NUM_CORES*8-1:0] floors;
  logic [NUM_CORES*8-1:0] caps;
  logic                   placed;
  int                     floor_total;
  int                     cap_total;

  always_comb begin
    int rest;
    int fill_class;
    int level;
    int total;
    int share;
    int head;
    int weight;
    int cls;
    logic [7:0] core_floor;
    logic [7:0] core_cap;
    logic [7:0] core_limit;

    floor_total = 0;
    cap_total   = 0;
    for (int core = 0; core < NUM_CORES; core++) begin
      core_floor = (ratio_field(cfg_core_min, core) > floor_ratio) ?
          ratio_field(cfg_core_min, core) : floor_ratio;
      core_limit = (ratio_field(cfg_core_max, core) > core_floor) ?
          ratio_field(cfg_core_max, core) : core_floor;
      core_limit = lower(core_limit, ratio_field(cfg_sw_ratio, core));
      core_limit = lower(core_limit, point15_ratio);
      core_limit = lower(core_limit, read_caps[(core/CoresPerPlane)*8+:8]);
      core_cap = (core_limit > core_floor) ? core_limit : core_floor;
      floors[core*8+:8] = core_floor;
      caps[core*8+:8] = core_cap;
      floor_total += int'(core_floor);
      cap_total += int'(core_cap);
    end

    expected = floors;
    placed = 1'b1;
    rest = int'(run_budget) - floor_total;
    fill_class = -1;

    if (rest > 0) begin
      for (cls = Classes - 1; cls >= 0 && fill_class < 0; cls--) begin
        total = 0;
        for (int core = 0; core < NUM_CORES; core++) begin
          if (int'(cfg_core_class[core*2+:2]) == cls)
            total += int'(caps[core*8+:8] - floors[core*8+:8]);
        end
        if (total <= rest) begin
          rest -= total;
          for (int core = 0; core < NUM_CORES; core++) begin
            if (int'(cfg_core_class[core*2+:2]) == cls) expected[core*8+:8] = caps[core*8+:8];
          end
        end else begin
          fill_class = cls;
        end
      end
    end

    if (fill_class >= 0) begin
      level = 0;
      for (int bit_index = LevelBits - 1; bit_index >= 0; bit_index--) begin
        total = 0;
        for (int core = 0; core < NUM_CORES; core++) begin
          if (int'(cfg_core_class[core*2+:2]) == fill_class) begin
            head   = int'(caps[core*8+:8] - floors[core*8+:8]);
            weight = int'(cfg_core_weight[core*8+:8]);
            share  = ((level | (1 << bit_index)) * weight) >> 4;
            total += (share < head) ? share : head;
          end
        end
        if (total <= rest) level = level | (1 << bit_index);
      end

      for (int core = 0; core < NUM_CORES; core++) begin
        if (int'(cfg_core_class[core*2+:2]) == fill_class) begin
          head  = int'(caps[core*8+:8] - floors[core*8+:8]);
          share = (level * int'(cfg_core_weight[core*8+:8])) >> 4;
          if (share > head) share = head;
          rest -= share;
          expected[core*8+:8] = floors[core*8+:8] + 8'(share);
        end
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        if (int'(cfg_core_class[core*2+:2]) == fill_class && rest > 0 &&
            expected[core*8+:8] < caps[core*8+:8]) begin
          expected[core*8+:8] = expected[core*8+:8] + 8'd1;
          rest -= 1;
        end
      end
      placed = rest == 0;
    end
  end

  // ALLOCATION AT THE END OF A RUN
  // The configuration and the ratios of points 0 and 15 in the update cycle
  // are those of the run, because a commit discards the run, and the table
  // changes only before the lanes first read it (a_floor_stable_in_run,
  // a_point15_stable_in_run).
  logic [NUM_CORES*8-1:0] expected_prev;
  logic [NUM_CORES*8-1:0] floors_prev;
  logic [NUM_CORES*8-1:0] caps_prev;
  logic                   placed_prev;
  int                     floor_total_prev;
  int                     cap_total_prev;
  int                     budget_prev;
  logic                   update_prev;
  logic                   enable_prev;
  logic [NUM_CORES*8-1:0] power_ratio_prev;

  always_ff @(posedge clk) begin
    expected_prev    <= expected;
    floors_prev      <= floors;
    caps_prev        <= caps;
    placed_prev      <= placed;
    floor_total_prev <= floor_total;
    cap_total_prev   <= cap_total;
    budget_prev      <= int'(run_budget);
    update_prev      <= update;
    enable_prev      <= cfg_alloc_en;
    power_ratio_prev <= power_ratio;
  end

  int   ratio_total;
  logic within_limits;

  always_comb begin
    ratio_total   = 0;
    within_limits = 1'b1;
    for (int core = 0; core < NUM_CORES; core++) begin
      ratio_total += int'(power_ratio[core*8+:8]);
      if (power_ratio[core*8+:8] < floors_prev[core*8+:8] ||
          power_ratio[core*8+:8] > caps_prev[core*8+:8])
        within_limits = 1'b0;
    end
  end

  a_between_floor_and_cap :
  assert property (armed >= 2 && update_prev && cfg_alloc_en |-> within_limits)
  else $error("an allocated ratio lies outside its core's floor and cap");

  a_sum_is_budget :
  assert property (armed >= 2 && update_prev && cfg_alloc_en && budget_prev >= floor_total_prev &&
      placed_prev |-> ratio_total == ((budget_prev < cap_total_prev) ? budget_prev : cap_total_prev))
  else $error("allocated sum %0d, budget %0d, caps %0d", ratio_total, budget_prev, cap_total_prev);

  a_allocation_matches :
  assert property (armed >= 2 && update_prev && cfg_alloc_en |-> power_ratio == expected_prev)
  else $error("allocation differs from the reference for budget %0d", budget_prev);

  // ALL CORES TOGETHER
  a_change_only_at_update :
  assert property (armed >= 2 && power_ratio != power_ratio_prev
      |-> update_prev || cfg_alloc_en != enable_prev)
  else $error("power_ratio changed outside the end of a run");

  a_disabled_uncapped :
  assert property (!cfg_alloc_en |-> power_ratio == {NUM_CORES{8'hFF}} && !start)
  else $error("allocator active while disabled");

  // COMMITS AND REPORTS
  // The checker's own view of a commit that waits for the loops' report.
  logic        commit_wait;
  logic        late_report;
  int unsigned since_report;
  int unsigned report_gap;  // cycles between the last two reports

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_wait  <= 1'b0;
      late_report  <= 1'b0;
      since_report <= 0;
      report_gap   <= 0;
    end else begin
      late_report <= commit && budget_valid;
      if (commit) commit_wait <= 1'b1;
      else if (budget_valid || late_report) commit_wait <= 1'b0;
      if (budget_valid) begin
        report_gap   <= since_report + 1;
        since_report <= 0;
      end else if (since_report < 1_000_000) begin
        since_report <= since_report + 1;
      end
    end
  end

  // RUN STARTS
  a_report_after_commit :
  assert property (armed >= 2 && commit |-> ##[0:ReportLatency] budget_valid)
  else $error("no budget report within %0d cycles of a commit", ReportLatency);

  a_commit_run_at_report :
  assert property (armed >= 2 && cfg_alloc_en && commit_wait && budget_valid && !commit |-> start)
  else $error("a report after a commit started no run");

  a_commit_run_late_report :
  assert property (armed >= 2 && late_report && cfg_alloc_en |-> start)
  else $error("a report in the commit cycle started no run in the next cycle");

  a_no_start_at_commit :
  assert property (commit |-> !start)
  else $error("a run started in a commit cycle");

  a_start_on_new_budget :
  assert property (armed >= 2 && cfg_alloc_en && !commit && !running && budget_valid &&
      chip_budget != last_budget |-> start)
  else $error("a new budget %0d found the allocator idle and started no run", chip_budget);

  a_start_has_reason :
  assert property (armed >= 2 && start |-> budget_valid || late_report ||
      (running && run_age == RunCycles - 1 && waiting))
  else $error("a run started with no report, commit or waiting budget");

  a_start_on_new_current_cap :
  assert property (armed >= 2 && cfg_alloc_en && !commit && !running && budget_valid &&
      live_caps != read_caps |-> start)
  else $error("a changed current cap found the allocator idle and started no run");

  a_start_on_current_cap_at_end :
  assert property (armed >= 2 && cfg_alloc_en && !commit && running && run_age == RunCycles - 1 &&
      budget_valid && live_caps != read_caps |-> start)
  else $error("a changed current cap in the last cycle of a run started no run");

  // Group 0 reads point 0 in the second cycle of a run and point 15 in the first.
  a_floor_stable_in_run :
  assert property (armed >= 2 && running && run_age >= 3 |-> $stable(floor_ratio))
  else $error("the ratio of point 0 changed after the lanes read it");

  a_point15_stable_in_run :
  assert property (armed >= 2 && running && run_age >= 2 |-> $stable(point15_ratio))
  else $error("the ratio of point 15 changed after the lanes read it");

  // RUN LENGTH AND OVERRUN
  a_run_bounded :
  assert property (running |-> run_age <= RunCycles - 1)
  else $error("run still in progress %0d cycles after its start", run_age);

  a_overrun_on_current_cap :
  assert property (armed >= 2 && cfg_alloc_en && !commit && running && run_age >= 2 &&
      run_age < RunCycles - 1 && budget_valid && live_caps != read_caps |=> evt_alloc_overrun)
  else $error("a changed current cap during a run set no ALLOC_OVERRUN");

  a_overrun_during_run :
  assert property (armed >= 2 && evt_alloc_overrun |-> $past(running && budget_valid))
  else $error("overrun event without a budget during a run");

  // Reports are as far apart as taken ticks, so at TICK_CYCLES of 425 this
  // never allows ALLOC_OVERRUN.
  a_overrun_only_close_reports :
  assert property (armed >= 2 && evt_alloc_overrun |-> report_gap < RunCycles)
  else $error("ALLOC_OVERRUN set with reports %0d cycles apart", report_gap);

  a_overrun_waits :
  assert property (evt_alloc_overrun |-> waiting)
  else $error("ALLOC_OVERRUN set with no run waiting");

  a_overrun_runs_again :
  assert property (cfg_alloc_en && !commit && running && run_age == RunCycles - 1 && waiting
      |-> start)
  else $error("the budget that arrived during a run was never taken");

endmodule

bind kpu_alloc kpu_alloc_checker #(
    .NUM_CORES (NUM_CORES),
    .NUM_PLANES(NUM_PLANES)
) u_alloc_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .commit            (commit),
    .budget_valid      (budget_valid),
    .chip_budget       (chip_budget),
    .cfg_alloc_en      (cfg_alloc_en),
    .cfg_core_min      (cfg_core_min),
    .cfg_core_max      (cfg_core_max),
    .cfg_core_weight   (cfg_core_weight),
    .cfg_core_class    (cfg_core_class),
    .cfg_sw_ratio      (cfg_sw_ratio),
    .floor_ratio       (floor_ratio),
    .point15_ratio     (point15_ratio),
    .current_cap       (current_cap),
    .current_cap_active(current_cap_active),
    .power_ratio       (power_ratio),
    .evt_alloc_overrun (evt_alloc_overrun),
    .start             (start),
    .update            (update)
);
