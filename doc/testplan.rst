Test plan
=========

We verify the PCU at its top level with a class-based testbench. A reference
model written from the interface specification predicts every core's ratio,
enable and skip, the PROCHOT_N and THERMTRIP_N outputs, the droop and DVFS
behaviour and the cause vectors. A bit-exact model of the power estimator,
loops and allocator predicts the averages, the chip budget and every
allocation, and a double-precision copy of the same controller bounds their
quantization error. A scoreboard compares the design with the models every
cycle. Directed tests cover the corner cases and the latency bounds. Random
tests run on fixed seeds and overlap the throttle sources. Every test starts
from a random two-state initial state of the design, runs with the bound
checkers on, and is stopped by a cycle watchdog if it hangs.

The test lists are ``dv/tests/*.list``. ``make test`` runs them all and prints
a closing line ``N passed, N failed``. A test whose name is in the known issues
list may fail without failing the target.

Environment
-----------

============================  =================================================
Part                          Role
============================  =================================================
APB driver, register model    transfers with random idle cycles and strobes,
                              predicted reads, locks and commits
second socket model           wired-AND PROCHOT_N with a pull-up rise time and
                              its own drive
sensor channels, RC die       contract-respecting samples, thermal RC zones
regulator model               slew, four-phase handshake, stuck acknowledge
clock generator model         settle time, acknowledge rules, enabled and
                              skipped cycle counts
droop source, workload        margin codes, activity per core and class that
                              follows each core's ratio and enable
reference model, scoreboard   per-cycle prediction and comparison, rail check
power model                   bit-exact estimator, headroom limit, loops and
                              allocator, and a double-precision copy
bound checkers                unit invariants, APB protocol, PROCHOT_N safety
============================  =================================================

Features
--------

=======================================  =============================================
Feature                                  Tests
=======================================  =============================================
register reset values and access types   ``reg_reset_values``, ``reg_access``
byte strobes                             ``reg_pstrb``
unmapped and absent registers            ``reg_unmapped``, ``reg_windows``
lock groups                              ``reg_lock``
commit at the interval boundary          ``reg_commit``
microsecond counter pair                 ``reg_usec``
sticky status and interrupt              ``reg_status_race``, ``reg_irq``
reset in mid-traffic, first access       ``reg_reset_traffic``
mixed random register traffic            ``reg_random``
C header against the map                 ``reg_header``
PROCHOT_N latency, both input modes      ``pin_prochot_latency``, ``res_prochot_path``
VRHOT_N latency per plane                ``pin_vrhot_latency``
deglitch filter widths                   ``pin_filter_pulses``
release blanking and own drive           ``pin_blanking``
limit lowered mid-count                  ``pin_width_commit``
crossing to PROCHOT_N and THERMTRIP_N    ``sensor_drive_latency``
range clamp and low sensors              ``sensor_range``
stale sensors and zone loss              ``sensor_stale_zone``, ``sensor_stale_boot``
two-of-N trip                            ``sensor_trip_two``
thresholds with hysteresis               ``sensor_hysteresis``
maxima under a thermal RC model          ``sensor_rc_random``
software caps through commit             ``res_sw_caps``
most restrictive source wins             ``res_overlap_random``, ``dvfs_random``
dwell, hysteresis, lowest target         ``res_dwell``
THERMTRIP holds every core               ``res_thermtrip``
reset with sources active                ``res_reset_traffic``
duty frame, spread, stagger              ``duty_frame``
droop to skip in three cycles            ``droop_latency``
heavy droop cap and quiet release        ``droop_heavy``, ``droop_enable``
boot handshake                           ``dvfs_boot``
voltage and frequency order              ``dvfs_raise_lower``
regulator timeout and fault              ``dvfs_timeout``
V-F table acceptance                     ``dvfs_table_reject``, ``dvfs_table_in_flight``
power estimate and leakage table         ``pwr_estimate``
sustained limit settling                 ``pwr_sustained_settle``
burst limit overshoot                    ``pwr_burst_overshoot``, ``pwr_burst_leak``
burst loop settling alone                ``pwr_burst_alone``
burst loop from the first tick           ``pwr_burst_first_tick``
headroom at F, floor flag                ``pwr_burst_floor``
headroom with Pd or E of 0, commits      ``pwr_burst_headroom``
ticks dropped by the loops               ``pwr_burst_dropped``
anti-windup                              ``pwr_windup``
floor budget and flag                    ``pwr_floor``
quantization against double precision    ``pwr_quantization``
water-filling over classes and weights   ``alloc_classes``, ``alloc_rounding``
commit restarts the allocation           ``alloc_commit``
residency counters                       ``telem_residency``, ``telem_read_race``
event log, order and drops               ``telem_log``, ``telem_drop_saturate``
window access timing                     ``telem_windows``
telemetry under random traffic           ``telem_random``
=======================================  =============================================

Corner cases of the requirements
--------------------------------

=====================================================  =========================
Case                                                   Test
=====================================================  =========================
external assertion inside the release-blanking window  ``pin_blanking``
pulses one cycle shorter and longer than the filter    ``pin_filter_pulses``
droop during a frequency step                          ``dvfs_droop_leading``
table write while a transition is in flight            ``dvfs_table_in_flight``
power limit below the lowest operating point           ``pwr_floor``, ``pwr_burst_floor``
headroom limit below F with the PI value above it      ``pwr_burst_floor``
window with no dynamic power or no enabled ratio       ``pwr_burst_headroom``
SHORT_SHIFT and PL_BURST committed at a tick           ``pwr_burst_headroom``
burst loop enabled at the first tick after reset       ``pwr_burst_first_tick``
=====================================================  =========================

Burst limit
-----------

The burst tests set up exactly the conditions of the interface
specification's burst limit and take nothing from the design. Registers
that the conditions do not name keep their reset values, except the V-F
table, whose points all sit at the boot VID so that the cores can reach
ratio 255, and the power weights.

* Every core's demand is a fixed mix of the four classes. The power weights
  are equal and put about 30,000 on a window of every core at ratio 255. The
  reference model's estimator gives that unconstrained power, and PL_BURST
  is set from it for each step size (1.25, 1.5 and 2 times). Every PL_BURST
  lies between 8,000 and 30,000.
* The leakage table stays 0 in ``pwr_burst_overshoot``. ``pwr_burst_leak``
  uses a flat table with chip leakage of half PL_BURST and the 2-times step,
  at ``SHORT_SHIFT`` 4.
* A step from idle follows 4a ticks of zero activity and comes in the first
  cycles of a window. The step at the limit raises every class's demand by
  25%, 16a ticks after a step from idle to 1.5 times PL_BURST.
* The overshoot is the highest ``PWR_SHORT`` read back from the step until
  32a ticks after it. ``SHORT_SHIFT`` 4 to 6 fail above 5%. ``SHORT_SHIFT``
  1 to 3 are printed next to the specification's predicted figure, with no
  bound.
* Every readback and, through the scoreboard, every core's ratio, enable and
  skip in every cycle are compared with the models, and the allocator's caps
  must switch exactly 40 + 1 + the run length cycles after the tick, unless
  a commit or a run still in flight delays the run (then the allocator
  bound applies).
* ``pwr_burst_alone`` steps to 1.5 times PL_BURST and checks the 64 budgets
  from 16a ticks after the step. It runs ``SHORT_SHIFT`` 0 to 6 on the small
  build and 1 and 4 on the large build.
* ``pwr_burst_floor`` sets every core's floor ratio to 64 and holds the
  limit at about 1.39 F. A 25% step then takes the headroom below F while
  the PI value stays above it, and no floor flag may follow. With the floor
  ratio at 16 a percent of PL_BURST moves the small build's PI value by a
  third of F, which flags the floor correctly and misses the case.
* ``pwr_burst_dropped`` runs at ``TICK_CYCLES`` 30 with ``ALLOC_EN`` clear,
  because the model does not time allocator runs that chain when ticks are
  shorter than a run.

The conditions are split over several list entries, one or two an entry, so
that they run in parallel.

Design review findings
----------------------

The design review record names the test for each finding.

Cover points
------------

The cover points are cover properties measured by ``make coverage``, which
reports which rows are hit (see the coverage notes).

============================================================  ==========================================
Cover point                                                   Test
============================================================  ==========================================
each mode (input-only, output-only, bidirectional, off)       ``pin_prochot_latency``, ``pin_blanking``
filter width 1 and a width above 1,000                        ``pin_prochot_latency``
external assertion while driving, in the window, after it     ``pin_blanking``
every lock group locked                                       ``reg_lock``
W1C and hardware set in one cycle                             ``reg_status_race``
write and COMMIT in the commit cycle                          ``reg_commit``
each source the sole winner, and two sources tied             ``res_overlap_random``
raise refused by hysteresis, raise after dwell                ``res_dwell``
every duty from 0 to 32, slot length 1 and 32                 ``duty_frame``
sensor low, high, stale, never sampled                        ``sensor_range``, ``sensor_stale_boot``
trip by two sensors, by zone loss                             ``sensor_trip_two``, ``sensor_stale_zone``
droop light only, heavy, masked                               ``droop_heavy``, ``droop_enable``
every sequencer state, abandoned lowering, fault and clear    ``dvfs_random``, ``dvfs_timeout``
each loop selected, tracking by budget and by applied sum     ``pwr_windup``, ``pwr_sustained_settle``
allocation with every class fitting, and one water-filled     ``alloc_classes``
allocator overrun                                             ``alloc_commit``
event dropped while pending, ring wrap                        ``telem_log``
residency read during a fold                                  ``telem_read_race``
============================================================  ==========================================
