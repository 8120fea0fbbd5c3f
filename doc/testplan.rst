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
power model                   bit-exact estimator, loops and allocator, and a
                              double-precision copy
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
PROCHOT_N with both directions off       ``pin_prochot_off``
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
DROOP_EN cleared and set in a droop      ``droop_enable_mid``
QUIET of 0, 1 and 65,535                 ``droop_quiet``
light to heavy and back, no quiet gap    ``droop_light_heavy``
droop cap alone setting the ratio        ``droop_sole_winner``
droop on every core of a plane           ``droop_plane``
boot handshake                           ``dvfs_boot``
voltage and frequency order              ``dvfs_raise_lower``
abandoned lowering                       ``dvfs_raise_lower``, ``dvfs_abandon``
regulator timeout and fault              ``dvfs_timeout``
V-F table acceptance                     ``dvfs_table_reject``, ``dvfs_table_in_flight``
power estimate and leakage table         ``pwr_estimate``
sustained limit settling                 ``pwr_sustained_settle``
burst limit overshoot                    ``pwr_burst_overshoot``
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
droop during a frequency step                          ``dvfs_droop_leading``, ``droop_plane``
need that rises to a lowering's target, not above it   ``dvfs_abandon``
single low sample in a QUIET count of 65,535           ``droop_quiet``
table write while a transition is in flight            ``dvfs_table_in_flight``
table commit while the plane need moves                ``dvfs_random`` (seeds 1003, 1007, 1008)
power limit below the lowest operating point           ``pwr_floor``
=====================================================  =========================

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
each mode (input-only, output-only, bidirectional, off)       ``pin_prochot_latency``, ``pin_blanking``,
                                                              ``pin_prochot_off``
filter width 1 and a width above 1,000                        ``pin_prochot_latency``
external assertion while driving, in the window, after it     ``pin_blanking``
every lock group locked                                       ``reg_lock``
W1C and hardware set in one cycle                             ``reg_status_race``
write and COMMIT in the commit cycle                          ``reg_commit``
each source the sole winner, and two sources tied             ``res_overlap_random``, ``droop_sole_winner``
raise refused by hysteresis, raise after dwell                ``res_dwell``
every duty from 0 to 32, slot length 1 and 32                 ``duty_frame``
sensor low, high, stale, never sampled                        ``sensor_range``, ``sensor_stale_boot``
trip by two sensors, by zone loss                             ``sensor_trip_two``, ``sensor_stale_zone``
droop light only, heavy, masked                               ``droop_heavy``, ``droop_enable``,
                                                              ``droop_light_heavy``, ``droop_enable_mid``
every sequencer state, abandoned lowering, fault and clear    ``dvfs_random``, ``dvfs_timeout``,
                                                              ``dvfs_abandon``
each loop selected, tracking by budget and by applied sum     ``pwr_windup``, ``pwr_sustained_settle``
allocation with every class fitting, and one water-filled     ``alloc_classes``
allocator overrun                                             ``alloc_commit``
event dropped while pending, ring wrap                        ``telem_log``
residency read during a fold                                  ``telem_read_race``
============================================================  ==========================================
