Mutation tests
==============

Each row below is a deliberate bug, a one-line change to the RTL of one unit.
The change is applied only to a copy of the design in the build folder, and
the named test is run against that copy. A mutant is killed when the test
fails through an assertion, a mismatch or the testbench's cycle watchdog. A
mutant that does not compile is not built, and a wall-clock time-out is not
a kill. Nor is a run that ends without a failure reported by the testbench
or a checker, such as a simulator crash, which fails the target. A
surviving mutant either needs a better test or a waiver that says why the
change cannot be seen at the ports.

``make mutants`` runs every row against the first line of its test in the
small build, where a fault shows in a few seconds of simulation. A row that
survives there runs again on the test's first line in the large build, if
the test has one, so that a fault that only the large build reaches is not
missed. The same lines run on the design itself first, and the rows start
longest first. The target passes when each named test passes on the
design itself, every row builds, and every surviving row has a waiver. A
waiver that begins with "Equivalent:" names the module on which
``mutants.py same`` gives the same netlist, as Yosys reads it, with and
without the change. The run repeats that comparison in both builds, with the
parameters that the module takes, and fails the row when the netlists differ
or the comparison cannot run. At most two rows may be waived for any other
reason ("Waived:").

Each row names the fastest test that kills it in the small build, chosen by
timing the faster tests of the unit's list against the row. A row whose
test took under 5 seconds kept it, because the compile of a changed copy
takes longer than that, and a surviving row keeps its test.

The last run, ``make mutants`` in an eight-core ``.ci/run`` on a clean
clone of the present RTL, gave 43 killed and 4 equivalent rows and one
waived row (M048), 0 survived without a proof or waiver and 0 not built or
not run. Rows M043 to M053 were drawn for the current limiter, and M054 and
M055 placed on the ramp gate's exemption. Three of them survived the test they were drawn
with and now name the fastest of the tests that killed them in trials on a copy of
the design: M046 (``icc_backoff_window``, because the fault holds the
back-off flags clear, with which ``icc_random`` passes), M049
(``reg_access``, through the register checker's range check of
ICC_CTRL.SHIFT) and M050 (``alloc_commit``, through the allocator checker's
budget sum). M048 is waived until a test drives a current peak that lowers
the duty alone during a brake ramp. Row M034 went back to ``pwr_windup``, its first test,
because the faster ``pwr_burst_dropped`` no longer kills it since the burst
error is taken in budget units. Row M042 names ``reg_random`` from the
register list, because no brake test programmed a BRAKE_CAP.DUTY above 32
when it was drawn. ``brake_duty_high``, written for it, kills it as well
(``make mutants`` with the row's test set to it on a copy of the table),
but takes longer than ``reg_random``, so the row keeps its test.

Row M054 was placed by hand on the compare of the own cap with P that
waives the ramp gate's ratio terms, not drawn. ``brake_lock`` kills it
through the resolver checker's gate bit assertion a few cycles after
reset, where every own cap is below the idle P of 255 while the cores
still rise from the boot ratio. Row M055 was placed by hand on the same
waiver's h term. ``brake_reset`` kills it through the same assertion about
500 cycles after reset, where a core with h set, its own cap of 241 below
a P of 255, waits at ratio 16 for its plane's voltage to reach D. It also
fails 25 other lines of the brake list and 4 of the six lines of
``res_overlap_random``.

Lines are drawn with ``shuf``, half from control logic (states, counters,
enables and compares) and half from the rest of the unit, and the fault of
each line is drawn with ``shuf`` from the operators that apply to it. A line
is drawn once: later draws only add rows.

The power brake was built after the first rows were drawn, so its lines are
drawn as units of their own, which ``mutants.py`` names and which take
their tests from the brake's list:

* brake, ``kpu_resolve_brake.v`` and the PWRBRK_N lines of ``kpu_pin.v``
* brake_reg, the lines that name the brake in the register unit and in the
  status set of ``kpu_top.v``
* brake_resolve, the brake source and ramp gate lines of ``kpu_resolve.v``
  and ``kpu_resolve_slice.v``
* brake_telem, the brake's residency slot and event lines in telemetry

No PWRBRK_N line of ``kpu_pin.v`` takes one of the operators, and the
filter itself is the ``kpu_filter.v`` that unit pin already draws from, so
unit brake gave rows in ``kpu_resolve_brake.v`` only. The first brake_reg
row put the stuck value on the left of an ``assign``
(``kpu_reg_apb.v:206``) and did not build, so it was dropped and one more
line was drawn, as the last line of the list shows.

The current limiter came later still. Its folder ``rtl/icc/`` is unit icc,
whose tests are those of the limiter's unit bench (``icc.list``), and its
lines in other units are drawn as units of their own, as the brake's are:

* icc_capture, the toggle capture ``kpu_capture.v`` that the limiter's
  plane shares with the sensor channels
* icc_resolve, the lines of ``kpu_resolve.v`` and ``kpu_resolve_slice.v``
  that name the current peak or the current cap, ``peak_event``,
  ``plane_held``, ``plane_raising`` or ``plane_ratio_max``
* icc_reg, ``kpu_reg_icc.v`` and the lines of the register unit that name
  the limiter (icc) or ``CAP_CURRENT``
* icc_alloc, the allocator's lines that name the current cap, the software
  cap or point 15
* icc_telem, the limiter's event and residency slot lines in telemetry
  (slots 10 and 11)

``mutants.py`` takes the test of icc and icc_capture from the unit bench's
list, and that of the other four from the limiter's top-level list where
there is one. Otherwise ``draw`` must be given the test.

The first icc_telem row (M051) again put the stuck value on the left of an
``assign`` (``kpu_telem_residency.v:122``) and did not build. It was
dropped, and one more line was drawn with that line skipped (``draw
--skip``). The stuck-at operators now change only the right of an
``assign``, so that later draws give no such row.

Draws
-----

* ``shuf -n 2 CONTROL_LINES`` and ``shuf -n 2 OTHER_LINES`` for unit reg, then ``shuf -n 1 OPERATORS`` per line (4 rows)
* ``shuf -n 2 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit pin, then ``shuf -n 1 OPERATORS`` per line (3 rows)
* ``shuf -n 2 CONTROL_LINES`` and ``shuf -n 2 OTHER_LINES`` for unit sensor, then ``shuf -n 1 OPERATORS`` per line (4 rows)
* ``shuf -n 2 CONTROL_LINES`` and ``shuf -n 2 OTHER_LINES`` for unit resolve, then ``shuf -n 1 OPERATORS`` per line (4 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit duty, then ``shuf -n 1 OPERATORS`` per line (2 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit droop, then ``shuf -n 1 OPERATORS`` per line (2 rows)
* ``shuf -n 2 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit dvfs, then ``shuf -n 1 OPERATORS`` per line (3 rows)
* ``shuf -n 2 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit power, then ``shuf -n 1 OPERATORS`` per line (3 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit loop, then ``shuf -n 1 OPERATORS`` per line (2 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit alloc, then ``shuf -n 1 OPERATORS`` per line (2 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit telem, then ``shuf -n 1 OPERATORS`` per line (2 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit resolve, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit droop, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit loop, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit alloc, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 2 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit brake, then ``shuf -n 1 OPERATORS`` per line (3 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit brake_reg, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit brake_resolve, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit brake_telem, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit brake_reg, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 2 CONTROL_LINES`` and ``shuf -n 2 OTHER_LINES`` for unit icc, then ``shuf -n 1 OPERATORS`` per line (4 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 1 OTHER_LINES`` for unit icc_resolve, then ``shuf -n 1 OPERATORS`` per line (2 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit icc_reg, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit icc_alloc, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit icc_telem, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit icc_capture, then ``shuf -n 1 OPERATORS`` per line (1 rows)
* ``shuf -n 1 CONTROL_LINES`` and ``shuf -n 0 OTHER_LINES`` for unit icc_telem, then ``shuf -n 1 OPERATORS`` per line (1 rows)

Rows
----

====  =============  ===================================  ==================================================================================================  ==================================================================================================  ===================  ========  ==========================================================================================================================================================
ID    Unit           Location                             Old text                                                                                            New text                                                                                            Test                 Result    Waiver
====  =============  ===================================  ==================================================================================================  ==================================================================================================  ===================  ========  ==========================================================================================================================================================
M001  reg            rtl/reg/kpu_reg_apb.v:208            ``assign hw_state[31:HW_VRHOT_LSB+PLANE_FIELD_W] = {(32 - HW_VRHOT_LSB - PLANE_FIELD_W) {1'b0}};``  ``assign hw_state[31:HW_VRHOT_LSB+PLANE_FIELD_W] = {(33 - HW_VRHOT_LSB - PLANE_FIELD_W) {1'b0}};``  reg_reset_values     survived  Equivalent: the replication is cut to the slice width, and ``mutants.py same`` on kpu_reg_apb gives the same netlist in both builds.
M002  reg            rtl/reg/kpu_reg_apb.v:684            ``assign s_apb_pslverr = rst_n && (slverr_reg || (win_done && win_err));``                          ``assign s_apb_pslverr = rst_n || (slverr_reg || (win_done && win_err));``                          reg_access           killed
M003  reg            rtl/reg/kpu_reg_file.v:182           ``1, THERM_TRIP_EN_BIT``                                                                            ``2, THERM_TRIP_EN_BIT``                                                                            reg_reset_values     survived  Equivalent: the mask already holds bit 1 for LOSS_TRIP_EN, and ``mutants.py same`` on kpu_reg_file gives the same netlist in both builds.
M004  reg            rtl/reg/kpu_reg_file.v:218           ``TEMP_W, 0``                                                                                       ``TEMP_W, 1``                                                                                       reg_access           killed
M005  pin            rtl/pin/kpu_filter.v:24              ``wire [COUNT_W-1:0] width = state_reg ? cfg_deassert_width : cfg_assert_width;``                   ``wire [COUNT_W-1:0] width = state_reg ? cfg_assert_width : cfg_deassert_width;``                   pin_vrhot_latency    killed
M006  pin            rtl/pin/kpu_pin.v:98                 ``wire               settle_done = blank_count_reg >= cfg_prochot_settle;``                         ``wire               settle_done = blank_count_reg > cfg_prochot_settle;``                          sensor_range         killed
M007  pin            rtl/pin/kpu_filter.v:40              ``if (reached) begin``                                                                              ``if (!(reached)) begin``                                                                           sensor_range         killed
M008  sensor         rtl/sensor/kpu_sensor_max.v:46       ``for (node = 1; node < LEAVES; node = node + 1) begin : g_node``                                   ``for (node = 2; node < LEAVES; node = node + 1) begin : g_node``                                   sensor_rc_random     killed
M009  sensor         rtl/sensor/kpu_sensor_channel.v:159  ``warm_set_reg <= valid_next && (clamped >= cfg_t0);``                                              ``warm_set_reg <= valid_next && (clamped > cfg_t0);``                                               sensor_hysteresis    killed
M010  sensor         rtl/sensor/kpu_sensor.v:230          ``evt_hot_off_reg <= !therm_hot_next && therm_hot_reg;``                                            ``evt_hot_off_reg <= !therm_hot_next || therm_hot_reg;``                                            sensor_range         killed
M011  sensor         rtl/sensor/kpu_sensor_channel.v:87   ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            sensor_stale_boot    killed
M012  resolve        rtl/resolve/kpu_resolve_raise.v:50   ``if (dwell_done) begin``                                                                           ``if (!(dwell_done)) begin``                                                                        res_dwell            killed
M013  resolve        rtl/resolve/kpu_resolve_max.v:19     ``max_ratio = (left > right) ? left : right;``                                                      ``max_ratio = right;``                                                                              dvfs_abandon         killed
M016  duty           rtl/duty/kpu_duty.v:30               ``wire slot_done = cycle_run >= slot_cycles;``                                                      ``wire slot_done = cycle_run > slot_cycles;``                                                       res_thermtrip        killed
M017  duty           rtl/duty/kpu_duty.v:42               ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            res_thermtrip        killed
M018  droop          rtl/droop/kpu_droop.v:28             ``for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core``                                ``for (core = 1; core < NUM_CORES; core = core + 1) begin : g_core``                                droop_latency        killed
M020  dvfs           rtl/dvfs/kpu_dvfs_plane.v:76         ``for (need_point = 1; need_point < VF_POINTS; need_point = need_point + 1) begin``                 ``for (need_point = 2; need_point < VF_POINTS; need_point = need_point + 1) begin``                 dvfs_abandon         killed
M021  dvfs           rtl/dvfs/kpu_dvfs_plane.v:133        ``wire fits = plane_fits_reg && (ceiling_age_reg == AGE_SETTLED) && !ceiling_moves;``               ``wire fits = plane_fits_reg || (ceiling_age_reg == AGE_SETTLED) && !ceiling_moves;``               dvfs_abandon         killed
M022  dvfs           rtl/dvfs/kpu_dvfs_plane.v:362        ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            dvfs_boot            killed
M023  power          rtl/power/kpu_power_tree.v:25        ``if (leaf >= INPUTS) begin : g_pad``                                                               ``if (leaf > INPUTS) begin : g_pad``                                                                pwr_estimate         survived  Equivalent: no leaf index equals the input count in any instance, and ``mutants.py same`` on kpu_power_dynamic gives the same netlist in both builds.
M024  power          rtl/power/kpu_power.v:160            ``assign pwr_valid = update_reg[2];``                                                               ``assign pwr_valid = 1'b0;``                                                                        pwr_estimate         killed
M025  power          rtl/power/kpu_power_ewma.v:60        ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            pwr_estimate         killed
M027  loop           rtl/loop/kpu_loop.v:378              ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            pwr_burst_dropped    killed
M029  alloc          rtl/alloc/kpu_alloc_lanes.v:231      ``if (in_full) begin``                                                                              ``if (!(in_full)) begin``                                                                           alloc_classes        killed
M030  telem          rtl/telem/kpu_telem.v:220            ``if (res_fold && res_done) begin``                                                                 ``if (!(res_fold && res_done)) begin``                                                              telem_carry          killed
M031  telem          rtl/telem/kpu_telem_log.v:78         ``SOURCES + 1``                                                                                     ``SOURCES + 2``                                                                                     telem_log            survived  Equivalent: the count width is the same for 74 and 414 sources, and ``mutants.py same`` on kpu_telem_log gives the same netlist in both builds.
M032  resolve        rtl/resolve/kpu_resolve.v:443        ``if (INDEX < CORES_PER_PLANE) begin : g_used``                                                     ``if (!(INDEX < CORES_PER_PLANE)) begin : g_used``                                                  dvfs_boot            killed
M033  droop          rtl/droop/kpu_droop.v:72             ``if (quiet_done) begin``                                                                           ``if (!(quiet_done)) begin``                                                                        droop_heavy          killed
M034  loop           rtl/loop/kpu_loop.v:136              ``if (difference > ERROR_MAX) saturate_error = ERROR_MAX[ERROR_W-1:0];``                            ``if (!(difference > ERROR_MAX)) saturate_error = ERROR_MAX[ERROR_W-1:0];``                         pwr_windup           killed
M035  alloc          rtl/alloc/kpu_alloc.v:91             ``wire report_start = budget_valid && (commit_wait_reg || ((!busy || finish) && budget_new));``     ``wire report_start = budget_valid || (commit_wait_reg || ((!busy || finish) && budget_new));``     alloc_commit_stream  killed
M036  brake          rtl/resolve/kpu_resolve_brake.v:58   ``wire ramping = busy_reg && !in_force;``                                                           ``wire ramping = busy_reg || !in_force;``                                                           brake_droop          killed
M037  brake          rtl/resolve/kpu_resolve_brake.v:60   ``wire [DUTY_W-1:0] cap_duty = (cfg_brake_duty > DUTY_FULL) ? DUTY_FULL : cfg_brake_duty;``         ``wire [DUTY_W-1:0] cap_duty = (cfg_brake_duty > DUTY_FULL) ? cfg_brake_duty : DUTY_FULL;``         brake_droop          killed
M038  brake          rtl/resolve/kpu_resolve_brake.v:97   ``brake_duty_hold  = duty_lower ? duty_capped : duty_reg;``                                         ``brake_duty_hold  = duty_lower ? duty_reg : duty_capped;``                                         brake_reset          killed
M040  brake_resolve  rtl/resolve/kpu_resolve.v:348        ``event_below_reg <= (event_ratio_reg < brake_ratio) || (event_duty_reg < brake_duty);``            ``event_below_reg <= (event_ratio_reg < brake_ratio) && (event_duty_reg < brake_duty);``            brake_sources        killed
M041  brake_telem    rtl/telem/kpu_telem_log.v:95         ``7: segment_code = EVT_BRAKE_RELEASE;``                                                            ``8: segment_code = EVT_BRAKE_RELEASE;``                                                            brake_droop          killed
M042  brake_reg      rtl/reg/kpu_reg_file.v:859           ``(cfg_brake_duty > DUTY_FULL) ? DUTY_FULL : cfg_brake_duty;``                                      ``cfg_brake_duty;``                                                                                 reg_random           killed
M043  icc            rtl/icc/kpu_icc_loop.v:510           ``for (plane = 0; plane < NUM_PLANES; plane = plane + 1) begin : g_plane``                          ``for (plane = 1; plane < NUM_PLANES; plane = plane + 1) begin : g_plane``                          icc_random           killed
M044  icc            rtl/icc/kpu_icc_loop.v:656           ``wire [RATIO_W-1:0] cap_next = run_writes ? run_output : cap_backed;``                             ``wire [RATIO_W-1:0] cap_next = run_writes ? cap_backed : run_output;``                             icc_random           killed
M045  icc            rtl/icc/kpu_icc_loop.v:622           ``wire [RATIO_W-1:0] output_next = run_reset[plane] ? run_ceiling_reg : output_clamped;``           ``wire [RATIO_W-1:0] output_next = run_reset[plane] ? output_clamped : run_ceiling_reg;``           icc_random           killed
M046  icc            rtl/icc/kpu_icc_loop.v:551           ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            icc_backoff_window   killed
M047  icc_resolve    rtl/resolve/kpu_resolve.v:187        ``wire [DUTY_W-1:0] stale_duty_cap = stale_only ? current_duty : DUTY_FULL;``                       ``wire [DUTY_W-1:0] stale_duty_cap = stale_only ? DUTY_FULL : current_duty;``                       icc_peak_trip        killed
M048  icc_resolve    rtl/resolve/kpu_resolve.v:189        ``wire [DUTY_W-1:0] peak_event_duty = peak_event[plane] ? current_duty : DUTY_FULL;``               ``wire [DUTY_W-1:0] peak_event_duty = 1'b0 ? current_duty : DUTY_FULL;``                            icc_peak_trip        survived  Waived: the fault opens the brake's ramp gate only under a current peak that lowers the duty alone, and no test drives a current peak during a brake ramp.
M049  icc_reg        rtl/reg/kpu_reg_icc.v:101            ``(shift_written > ICC_SHIFT_MAX) ? ICC_SHIFT_MAX : shift_written;``                                ``(shift_written > ICC_SHIFT_MAX) ? shift_written : ICC_SHIFT_MAX;``                                reg_access           killed
M050  icc_alloc      rtl/alloc/kpu_alloc.v:197            ``for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core_cap``                            ``for (core = 1; core < NUM_CORES; core = core + 1) begin : g_core_cap``                            alloc_commit         killed
M052  icc_capture    rtl/common/kpu_capture.v:58          ``assign sample = capture_en && (toggle_sync != toggle_seen_reg);``                                 ``assign sample = capture_en || (toggle_sync != toggle_seen_reg);``                                 icc_random           killed
M053  icc_telem      rtl/telem/kpu_telem_residency.v:121  ``assign slot_hit[SLOT_CURRENT_PEAK] = cause[CAUSE_CURRENT_PEAK];``                                 ``assign slot_hit[SLOT_CURRENT_PEAK] = 1'b1;``                                                      icc_peak_trip        killed
M054  brake_resolve  rtl/resolve/kpu_resolve_slice.v:136  ``wire own_below_brake_next = own_cap_next < brake_ratio;``                                         ``wire own_below_brake_next = 1'b0;``                                                               brake_lock           killed
M055  brake_resolve  rtl/resolve/kpu_resolve_slice.v:290  ``wire caught_up_next = (ratio_caught_up || (own_below_brake_reg && !hold_next)) &&``               ``wire caught_up_next = (ratio_caught_up || own_below_brake_reg) &&``                               brake_reset          killed
====  =============  ===================================  ==================================================================================================  ==================================================================================================  ===================  ========  ==========================================================================================================================================================

Fault trials of the brake tests
-------------------------------

The rows above name only ``brake_droop`` (M036, M037, M041), ``brake_reset``
(M038) and ``brake_sources`` (M040) among the brake tests. Every other test
of ``brake.list`` and ``brake_load.list``, and ``reg_brake`` of ``reg.list``,
was given a fault trial of its own.
Each trial is a deliberate bug, a one-line change applied to a copy of
``rtl/`` in the build folder, never to ``rtl/`` itself, and the test's
small-build lines were run against that copy with the runner of ``make
test`` restricted to the small build::

  python3 dv/run_tests.py --build small --jobs 1 --rtl BUILD/rtl_FAULT --test TEST --out BUILD/f_FAULT/tests

with the simulator settings that ``make test`` exports. ``make test
TEST=TEST RTL=BUILD/rtl_FAULT`` runs the same lines and the large build's as
well. The same lines pass on ``rtl/``. A cycle below is the one that the
failing message names, or else the simulation time of the first assertion
divided by the clock period, which can be one cycle off. "Checker" is an
assertion of the checkers under ``dv/checkers``, and "scoreboard" the
per-cycle compare with the reference model.

Every test compares the ports with the reference model in every cycle
through the scoreboard, except ``reg_brake``, which checks the register map
and the C header. ``pwr_hold_brake`` and ``pwr_brake_load`` also check the
power readbacks against the power model and the bounds of the interface
specification (Hold during throttle events). No test takes an expected
value from the design. Two
checks compare the design with its own earlier readings against a stated
rule: the budget change across a brake in the ``pwr_*`` tests, and the
logged and dropped brake events of ``brake_telemetry``, whose sum must be
the number of edges fired. Many ``tb_check`` calls test the model's own
state (for example ``sb.model.brake_busy``), which only confirms that the
stimulus reached the intended case. Where that case cannot be seen at the
ports, the design must be checked through a register as well, which
``brake_thermtrip`` missed (see the table).

.. list-table::
   :header-rows: 1
   :widths: 14 26 12 28 30

   * - Test
     - Checks
     - Expected values
     - Fault
     - Result (small build)
   * - brake_lock
     - pslverr on every strobe pattern to a locked brake register, and the
       value written before the lock
     - the test's own writes, Lock groups
     - ``kpu_reg_apb.v:334`` BRAKE_CTRL ``map_locked = lock[LOCK_PIN]``
       to ``1'b0``
     - fails, test check "write to locked 0x0110 ... answered no pslverr"
       and the register checker, cycle 23
   * - brake_latency
     - caps 8 and 16 within W + 8 cycles for W of 1, 1,000 and 65,535
       beside writes, commits, DVFS and the allocator, HW_STATE
     - model, latency bound
     - ``kpu_resolve.v:169`` brake ratio cap from ``brake_ratio_next`` to
       ``brake_ratio`` (one cycle late)
     - fails, resolve checker and scoreboard (ratio 241 where 8 is
       expected), cycle 849. The test's own bound did not report it.
   * - brake_filter_pulses
     - pulses of W - 1 ignored and W + 1 taken on both edges, STATUS.BRAKE,
       HW_STATE
     - model, filter widths
     - ``kpu_reg_file.v:839`` assert width ``[0+:WIDTH_W]`` to
       ``[1+:WIDTH_W]``
     - fails, register checker at cycle 434, then scoreboard at 851 and
       test check "W=2 low pulse of W - 1: a core left ratio 241" at 877
   * - brake_ramp_steps
     - number, values and tick spacing of the steps for seven field sets,
       ramp end, HW_STATE
     - step formula of Release ramp, model
     - ``kpu_resolve_brake.v:68`` a ``DUTY_STEP`` of 0 acts as ``6'd2``
       instead of ``6'd1``
     - fails, brake checker "Q rose from 16 to 18 beyond the step to 17"
       at 7730, scoreboard at 7733
   * - brake_ramp_reassert
     - reassertion before, at and after a boundary, P never rises under
       an assertion, a raised cap never raises P
     - model
     - ``kpu_resolve_brake.v:79`` ``ratio_capped`` from
       ``min_ratio(ratio_reg, cfg_brake_ratio)`` to ``cfg_brake_ratio``
     - fails, brake checker "P 200 after a cycle in force" at 18751,
       scoreboard (72 expected, 200 seen) at 18753
   * - brake_enable
     - clearing EN in a brake starts the ramp, the line is ignored with EN
       clear, EN commit to ratio in 4 cycles
     - model, latency bound
     - ``kpu_resolve_brake.v:54`` ``in_force`` from
       ``brake && cfg_brake_en`` to ``brake``
     - fails, brake checker at 835, test check "EN cleared during a brake:
       HW_STATE.BRAKE 1 BRAKE_RAMP 0, expected 1 1" at 843
   * - brake_commit
     - cap lowered and raised in a brake and a ramp, commits of other
       registers, dropped lowering at rest, no core's ratio falls at a
       commit that keeps ``BRAKE_CAP`` with P above its ratio
     - model, latency bound, Present caps
     - ``kpu_reg_file.v:868`` ratio lowering flag ``<`` to ``<=``
     - fails, register checker at 434, then test check "commit of other
       registers with P above BRAKE_CAP.RATIO: 16 core ratio falls after
       the commit, P was 92" and scoreboard (92 expected, 60 seen) at
       1221, and the same test check for the rewritten ``BRAKE_CAP``
       (124 to 60) at 1285. Before that check was added, only the
       register checker failed, because the test's commits of other
       registers came while P was below the cap.
   * - brake_thermtrip
     - trip with a Q of 0 and during a ramp, cause vector, trip hold, end
       of the ramp under the trip
     - model
     - ``kpu_resolve.v:216`` gate compare takes the THERMTRIP cap in place
       of PROCHOT's
     - survived, because the end of the ramp was checked in the model
       alone and the trip hides the ramp at the ports. With HW_STATE now
       compared with the model it fails, test check "ramp under a trip
       during a brake: HW_STATE.BRAKE 0 BRAKE_RAMP 1, expected 0 0",
       cycle 4150.
   * - brake_dvfs
     - brake during a raise and a lowering within W + 8 cycles, ramp
       behind the gate, table commits
     - model, latency bound
     - ``kpu_resolve_slice.v:279`` catch-up term
       ``(!ceiling_below || ceiling_top)`` removed
     - fails, resolve checker at 504, scoreboard at 5373, sequencer check
       at 6792
   * - brake_telemetry
     - residency slot 9, brake events and their order, dropped events
     - model's cause bit 8 per cycle, event codes
     - ``kpu_telem_residency.v:120`` slot 9 hit from
       ``cause[CAUSE_BRAKE]`` to ``1'b0``
     - fails, telemetry checker at 789, test check "core 0 slot 9 reads 0,
       expected 418" at 1297
   * - brake_ramp_dwell
     - no step while a core counts a dwell, rise bound STEP + H - 1,
       largest rise 96 after a HYST commit
     - model, rise bound
     - ``kpu_resolve_slice.v:290`` gate bit from
       ``(ratio_caught_up || (own_below_brake_reg && !hold_next)) &&
       !duty_pending && !event_below_brake`` to ``!event_below_brake``
     - fails, resolve checker (gate bit) at 80, then ramp monitor "core 0
       ratio rose from 12 to 241" and scoreboard, cycle 10967
   * - brake_ramp_spacing
     - rises of one core at least PERIOD - 1 ticks apart, steps on ticks,
       gate closed at a tick
     - model, spacing bound
     - ``kpu_resolve_brake.v:113`` count restart from
       ``!gate_open || period_done`` to ``period_done``
     - fails, brake checker at 11066, ramp monitor "rose 143 cycles after
       its previous rise, at least 3825" and scoreboard at 11068
   * - brake_clock_stuck
     - one step and then a closed gate while core 5 never acknowledges,
       PLANE_STATE
     - model
     - ``kpu_resolve_brake.v:144`` gate from ``&plane_caught_up`` to
       ``|plane_caught_up``
     - fails, brake checker at 1659, scoreboard at 2085, test check
       "after the first step: plane 0 not at 8" at 5365
   * - brake_release_lowered
     - largest rise at the port and the clock generator at most
       STEP + HYST - 1 and equal to the model's
     - model, rise bound
     - as brake_dvfs
     - fails, resolve checker at 504, scoreboard at 9868
   * - brake_ramp_fault
     - a faulted plane counts as caught up, the ramp ends, rises at the
       clear
     - model
     - ``kpu_resolve_slice.v:279`` ``(!ceiling_below || ceiling_top)`` to
       ``!ceiling_below``
     - fails, resolve checker at 755, scoreboard at 13068, test check
       "ramp still running after 400000 cycles"
   * - brake_fault_recovery
     - recovery order, one raise per plane, largest rises
     - model, rise bound
     - as brake_ramp_fault
     - fails, resolve checker at 755, sequencer check at 174768, test check
       "clear alone: cores not idle at ratio 241"
   * - brake_duty_high
     - a duty field above 32 acts as 32, duty frames, ramp steps, HW_STATE,
       the step after a commit of 63 to 33 with the gate open at
       ``TICK_CYCLES`` 4
     - model, edge ``DWELL`` + 2 of Release ramp
     - ``kpu_reg_file.v:859`` clamp removed (the change of M042)
     - fails through the register checker alone, cycle 1010. The test's
       checks, the new one included, and the scoreboard pass. The fault
       sets the duty flag only for a new field that acts as 32, and Q is
       never above 32, so the lowering it applies changes nothing at the
       ports or in the registers. A commit in the cycle before the step
       that ends the ramp at ``TICK_CYCLES`` 1 was also tried, with the
       same result, and is not in the test.
   * - pwr_hold_brake
     - budget change across the brake within 2% of C, PWR_LONG after the
       ramp, power readbacks, scoreboard
     - power model, bounds of Hold during throttle events
     - ``kpu_resolve_slice.v:283`` usable ratio from
       ``hold_next ? own_cap_reg : m_clk_ratio_next`` to
       ``m_clk_ratio_next``
     - both lines fail, resolve checker, then CHIP_BUDGET readback against
       the power model (1,124 expected, 272 seen) at 31502 for
       INTERVAL_TICKS 1 and at 454802 for 1,000. This trial and that of
       pwr_brake_load were run before the tests started the scoreboard,
       and were not repeated.
   * - pwr_brake_load
     - as pwr_hold_brake with every loop, burst overshoot after the ramp
     - power model, bounds
     - as pwr_hold_brake
     - fails, CHIP_BUDGET readback (1,126 expected, 272 seen) at 26827
   * - pwr_brake_burst
     - burst bound after a brake of 20 ticks, scoreboard
     - power model, model, bounds
     - as pwr_hold_brake
     - fails, CHIP_BUDGET readback (2,707 expected, 269 seen) at 139027
   * - brake_corners
     - a saturating step at a PERIOD of 0, EN cleared with a lowered cap,
       EN set with a raised cap in a ramp, a locked write in a ramp
     - model, the test's own writes
     - ``kpu_resolve_brake.v:71`` saturation of the stepped ratio removed
     - fails, brake checker "P fell from 8 to 7 out of force" at 802,
       scoreboard (241 expected, 7 seen) at 804. The test's step count
       is taken from the model, so it did not report the extra steps.
   * - reg_brake
     - reset values, field masks, C header, lock, STATUS.BRAKE, ``irq``
       with IRQ_EN bit 16, HW_STATE bits 5 and 6
     - register map, C header
     - ``kpu_reg_apb.v:206`` HW_STATE.BRAKE_RAMP from ``hw_brake_ramp`` to
       ``hw_brake``
     - fails, test check "line low with EN clear: HW_STATE 0x00000060,
       BRAKE 1 and BRAKE_RAMP 0 expected", cycle 682

Not tried:

* ``brake_droop``, ``brake_reset`` and ``brake_sources``, whose kills the
  rows above record.
* The large-build lines of every test. The faulted lines do not depend on
  the build's parameters, and the small build shows them in seconds.
* ``chip_random`` and ``chip_random_estimator``, which run the brake inside
  the chip lists but are not brake tests.

The trial of ``brake_duty_high`` is a kill of the register checker, not
of the test, whose own checks and scoreboard pass with the fault.

Fault trials of the model checks
--------------------------------

The register model's check of undefined bits on live registers and the
reference model's lock check were each given a fault trial. As above, each
trial is a deliberate bug, a one-line change applied to a copy of ``rtl/``
in the build folder, never to ``rtl/`` itself. The named tests were run on
both builds with ``make test TEST=TEST RTL=BUILD/rtl_FAULT``, and both pass
on ``rtl/``.

.. list-table::
   :header-rows: 1
   :widths: 18 30 22 30

   * - Check
     - Fault
     - Tests
     - Result
   * - undefined bits of a live register, with the build's plane count
     - ``kpu_reg_apb.v:200`` ``HW_STATE.ZONE_WARM`` bits of zones beyond
       the build from ``1'b0`` to ``1'b1``
     - ``reg_reset_values``, ``pin_prochot_off``
     - small build fails through this check alone, "after reset: HW_STATE
       (0x0028) at edge 29 read 0x0000fc14 with undefined bits set (defined
       0x0003037f)" in ``reg_reset_values``, and the same message from the
       shared read task at cycle 568 in ``pin_prochot_off``. The large
       build has no zone beyond its count and passes.
   * - the reference model's lock check
     - ``kpu_reg_apb.v:304`` BRAKE_CTRL ``map_locked = lock[LOCK_PIN]`` to
       ``1'b0``, so a locked write to the pin group lands
     - ``reg_lock``
     - both builds fail, "write ... to 0x0110 answered pslverr 0, lock model
       expects 1" at cycle 1881 (small) and 3871 (large), beside the
       register model's own pslverr check of the same write
