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

The last run, ``make mutants JOBS=2`` on eight cores shared with other
test runs, gave 32 killed and 4 equivalent rows, none waived, in 127
seconds. Row M034 went back to ``pwr_windup``, its first test, because the
faster ``pwr_burst_dropped`` no longer kills it since the burst error is
taken in budget units. Row M042 names ``reg_random`` from the register
list, because no brake test programmed a BRAKE_CAP.DUTY above 32 when it
was drawn. ``brake_duty_high``, written for it, kills it as well (``make
mutants`` with the row's test set to it on a copy of the table), but takes
longer than ``reg_random``, so the row keeps its test.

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
(``kpu_reg_apb.v:190``) and did not build, so it was dropped and one more
line was drawn, as the last line of the list shows.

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

Rows
----

====  =============  ===================================  ==================================================================================================  ==================================================================================================  ===================  ========  =====================================================================================================================================================
ID    Unit           Location                             Old text                                                                                            New text                                                                                            Test                 Result    Waiver
====  =============  ===================================  ==================================================================================================  ==================================================================================================  ===================  ========  =====================================================================================================================================================
M001  reg            rtl/reg/kpu_reg_apb.v:192            ``assign hw_state[31:HW_VRHOT_LSB+PLANE_FIELD_W] = {(32 - HW_VRHOT_LSB - PLANE_FIELD_W) {1'b0}};``  ``assign hw_state[31:HW_VRHOT_LSB+PLANE_FIELD_W] = {(33 - HW_VRHOT_LSB - PLANE_FIELD_W) {1'b0}};``  reg_reset_values     survived  Equivalent: the replication is cut to the slice width, and ``mutants.py same`` on kpu_reg_apb gives the same netlist in both builds.
M002  reg            rtl/reg/kpu_reg_apb.v:613            ``assign s_apb_pslverr = rst_n && (slverr_reg || (win_done && win_err));``                          ``assign s_apb_pslverr = rst_n || (slverr_reg || (win_done && win_err));``                          reg_access           killed
M003  reg            rtl/reg/kpu_reg_file.v:182           ``1, THERM_TRIP_EN_BIT``                                                                            ``2, THERM_TRIP_EN_BIT``                                                                            reg_reset_values     survived  Equivalent: the mask already holds bit 1 for LOSS_TRIP_EN, and ``mutants.py same`` on kpu_reg_file gives the same netlist in both builds.
M004  reg            rtl/reg/kpu_reg_file.v:218           ``TEMP_W, 0``                                                                                       ``TEMP_W, 1``                                                                                       reg_access           killed
M005  pin            rtl/pin/kpu_filter.v:24              ``wire [COUNT_W-1:0] width = state_reg ? cfg_deassert_width : cfg_assert_width;``                   ``wire [COUNT_W-1:0] width = state_reg ? cfg_assert_width : cfg_deassert_width;``                   pin_vrhot_latency    killed
M006  pin            rtl/pin/kpu_pin.v:98                 ``wire               settle_done = blank_count_reg >= cfg_prochot_settle;``                         ``wire               settle_done = blank_count_reg > cfg_prochot_settle;``                          sensor_range         killed
M007  pin            rtl/pin/kpu_filter.v:40              ``if (reached) begin``                                                                              ``if (!(reached)) begin``                                                                           sensor_range         killed
M008  sensor         rtl/sensor/kpu_sensor_max.v:46       ``for (node = 1; node < LEAVES; node = node + 1) begin : g_node``                                   ``for (node = 2; node < LEAVES; node = node + 1) begin : g_node``                                   sensor_rc_random     killed
M009  sensor         rtl/sensor/kpu_sensor_channel.v:178  ``warm_set_reg <= valid_next && (clamped >= cfg_t0);``                                              ``warm_set_reg <= valid_next && (clamped > cfg_t0);``                                               sensor_hysteresis    killed
M010  sensor         rtl/sensor/kpu_sensor.v:249          ``evt_hot_off_reg <= !therm_hot_next && therm_hot_reg;``                                            ``evt_hot_off_reg <= !therm_hot_next || therm_hot_reg;``                                            sensor_range         killed
M011  sensor         rtl/sensor/kpu_sensor_channel.v:106  ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            sensor_stale_boot    killed
M012  resolve        rtl/resolve/kpu_resolve_raise.v:50   ``if (dwell_done) begin``                                                                           ``if (!(dwell_done)) begin``                                                                        res_dwell            killed
M013  resolve        rtl/resolve/kpu_resolve_max.v:19     ``max_ratio = (left > right) ? left : right;``                                                      ``max_ratio = right;``                                                                              dvfs_abandon         killed
M016  duty           rtl/duty/kpu_duty.v:30               ``wire slot_done = cycle_run >= slot_cycles;``                                                      ``wire slot_done = cycle_run > slot_cycles;``                                                       res_thermtrip        killed
M017  duty           rtl/duty/kpu_duty.v:42               ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            res_thermtrip        killed
M018  droop          rtl/droop/kpu_droop.v:28             ``for (core = 0; core < NUM_CORES; core = core + 1) begin : g_core``                                ``for (core = 1; core < NUM_CORES; core = core + 1) begin : g_core``                                droop_latency        killed
M020  dvfs           rtl/dvfs/kpu_dvfs_plane.v:74         ``for (need_point = 1; need_point < VF_POINTS; need_point = need_point + 1) begin``                 ``for (need_point = 2; need_point < VF_POINTS; need_point = need_point + 1) begin``                 dvfs_abandon         killed
M021  dvfs           rtl/dvfs/kpu_dvfs_plane.v:124        ``wire fits = plane_fits_reg && (ceiling_age_reg == AGE_SETTLED) && !ceiling_moves;``               ``wire fits = plane_fits_reg || (ceiling_age_reg == AGE_SETTLED) && !ceiling_moves;``               dvfs_abandon         killed
M022  dvfs           rtl/dvfs/kpu_dvfs_plane.v:362        ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            dvfs_boot            killed
M023  power          rtl/power/kpu_power_tree.v:25        ``if (leaf >= INPUTS) begin : g_pad``                                                               ``if (leaf > INPUTS) begin : g_pad``                                                                pwr_estimate         survived  Equivalent: no leaf index equals the input count in any instance, and ``mutants.py same`` on kpu_power_dynamic gives the same netlist in both builds.
M024  power          rtl/power/kpu_power.v:160            ``assign pwr_valid = update_reg[2];``                                                               ``assign pwr_valid = 1'b0;``                                                                        pwr_estimate         killed
M025  power          rtl/power/kpu_power_ewma.v:60        ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            pwr_estimate         killed
M027  loop           rtl/loop/kpu_loop.v:378              ``if (!rst_n) begin``                                                                               ``if (!(!rst_n)) begin``                                                                            pwr_burst_dropped    killed
M029  alloc          rtl/alloc/kpu_alloc_lanes.v:199      ``if (in_full) begin``                                                                              ``if (!(in_full)) begin``                                                                           alloc_classes        killed
M030  telem          rtl/telem/kpu_telem.v:212            ``if (res_fold && res_done) begin``                                                                 ``if (!(res_fold && res_done)) begin``                                                              telem_carry          killed
M031  telem          rtl/telem/kpu_telem_log.v:75         ``SOURCES + 1``                                                                                     ``SOURCES + 2``                                                                                     telem_log            survived  Equivalent: the count width is the same for 65 and 387 sources, and ``mutants.py same`` on kpu_telem_log gives the same netlist in both builds.
M032  resolve        rtl/resolve/kpu_resolve.v:345        ``if (INDEX < CORES_PER_PLANE) begin : g_used``                                                     ``if (!(INDEX < CORES_PER_PLANE)) begin : g_used``                                                  dvfs_boot            killed
M033  droop          rtl/droop/kpu_droop.v:72             ``if (quiet_done) begin``                                                                           ``if (!(quiet_done)) begin``                                                                        droop_heavy          killed
M034  loop           rtl/loop/kpu_loop.v:136              ``if (difference > ERROR_MAX) saturate_error = ERROR_MAX[ERROR_W-1:0];``                            ``if (!(difference > ERROR_MAX)) saturate_error = ERROR_MAX[ERROR_W-1:0];``                         pwr_windup           killed
M035  alloc          rtl/alloc/kpu_alloc.v:80             ``wire report_start = budget_valid && (commit_wait_reg || ((!busy || finish) && budget_new));``     ``wire report_start = budget_valid || (commit_wait_reg || ((!busy || finish) && budget_new));``     alloc_commit_stream  killed
M036  brake          rtl/resolve/kpu_resolve_brake.v:70   ``wire ramping = busy_reg && !in_force;``                                                           ``wire ramping = busy_reg || !in_force;``                                                           brake_droop          killed
M037  brake          rtl/resolve/kpu_resolve_brake.v:72   ``wire [DUTY_W-1:0] cap_duty = (cfg_brake_duty > DUTY_FULL) ? DUTY_FULL : cfg_brake_duty;``         ``wire [DUTY_W-1:0] cap_duty = (cfg_brake_duty > DUTY_FULL) ? cfg_brake_duty : DUTY_FULL;``         brake_droop          killed
M038  brake          rtl/resolve/kpu_resolve_brake.v:113  ``brake_duty_next  = duty_lower ? duty_capped : duty_reg;``                                         ``brake_duty_next  = duty_lower ? duty_reg : duty_capped;``                                         brake_reset          killed
M040  brake_resolve  rtl/resolve/kpu_resolve.v:263        ``event_below_reg <= (event_ratio_reg < brake_ratio) || (event_duty_reg < brake_duty);``            ``event_below_reg <= (event_ratio_reg < brake_ratio) && (event_duty_reg < brake_duty);``            brake_sources        killed
M041  brake_telem    rtl/telem/kpu_telem_log.v:92         ``7: segment_code = EVT_BRAKE_RELEASE;``                                                            ``8: segment_code = EVT_BRAKE_RELEASE;``                                                            brake_droop          killed
M042  brake_reg      rtl/reg/kpu_reg_file.v:859           ``(cfg_brake_duty > DUTY_FULL) ? DUTY_FULL : cfg_brake_duty;``                                      ``cfg_brake_duty;``                                                                                 reg_random           killed
====  =============  ===================================  ==================================================================================================  ==================================================================================================  ===================  ========  =====================================================================================================================================================
