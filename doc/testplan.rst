Test plan
=========

We verify the PCU at its top level with a class-based testbench. A reference
model written from the interface specification predicts every core's ratio,
enable and skip and the PROCHOT_N and THERMTRIP_N outputs, and a scoreboard
compares them with the design every cycle. Directed tests cover the corner
cases and the latency bounds. Random tests run on fixed seeds and overlap the
throttle sources. Every test starts from a random two-state initial state of
the design, runs with the bound checkers on, and is stopped by a cycle
watchdog if it hangs.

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
droop source, workload        margin codes and activity increments per core
reference model, scoreboard   per-cycle prediction and comparison
bound checkers                unit invariants, APB protocol, PROCHOT_N safety
============================  =================================================

Features
--------

=======================================  =======================================
Feature                                  Tests
=======================================  =======================================
register reset values and access types   ``reg_reset_values``, ``reg_access``
byte strobes                             ``reg_pstrb``
unmapped and absent registers            ``reg_unmapped``
lock groups                              ``reg_lock``
commit at the interval boundary          ``reg_commit``
microsecond counter pair                 ``reg_usec``
sticky status and interrupt              ``reg_status_race``, ``reg_irq``
reset in mid-traffic, first access       ``reg_reset_traffic``
mixed random register traffic            ``reg_random``
C header against the map                 ``reg_header``
PROCHOT_N latency, both input modes      ``pin_prochot_latency``,
                                         ``res_prochot_path``
VRHOT_N latency per plane                ``pin_vrhot_latency``
deglitch filter widths                   ``pin_filter_pulses``
release blanking and own drive           ``pin_blanking``
limit lowered mid-count                  ``pin_width_commit``
crossing to PROCHOT_N and THERMTRIP_N    ``sensor_drive_latency``
range clamp and low sensors              ``sensor_range``
stale sensors and zone loss              ``sensor_stale_zone``
two-of-N trip                            ``sensor_trip_two``
thresholds with hysteresis               ``sensor_hysteresis``
maxima under a thermal RC model          ``sensor_rc_random``
software caps through commit             ``res_sw_caps``
most restrictive source wins             ``res_overlap_random``
dwell, hysteresis, lowest target         ``res_dwell``
THERMTRIP holds every core               ``res_thermtrip``
reset with sources active                ``res_reset_traffic``
duty frame, spread, stagger              ``duty_frame``
=======================================  =======================================

Corner cases of the requirements
--------------------------------

====================================================  ==========================
Case                                                  Test
====================================================  ==========================
external assertion inside the release-blanking window ``pin_blanking``
pulses one cycle shorter and longer than the filter   ``pin_filter_pulses``
droop during a frequency step                         not built (droop, DVFS)
table write while a transition is in flight           not built (DVFS)
power limit below the lowest operating point          not built (loops)
====================================================  ==========================

Design review findings
----------------------

The design review record names the test for each finding. Findings whose unit
is not built have these planned tests:

============  ===================================================================
Finding       Planned test
============  ===================================================================
DR-02         idle-to-busy step and PROCHOT release under load, both power
              targets measured
DR-03         closed-loop steps at the edges of the stated window range
DR-04         dwell expiry in the cycle of a lowering, ratio SVA on every test
DR-05, DR-13  reset in mid-traffic with the regulator at a high and a low VID,
              slow clock generators
DR-07, DR-14  stuck-high acknowledge, timeout during a lowering, clear, raise
DR-09         heavy droop on the leading core of a plane
DR-10         cap change between applied and desired ratio during a DVFS raise
DR-12         back-to-back reads of one counter under heavy cause changes
DR-15         short reset with the acknowledge still high
DR-17         128 equal cores at a budget between two multiples of 128
DR-18         swap two cores' maxima at a constant budget
============  ===================================================================

Cover points
------------

============================================================  =================
Cover point                                                   Test
============================================================  =================
each mode (input-only, output-only, bidirectional, off)       ``pin_prochot_latency``, ``pin_blanking``
filter width 1 and a width above 1,000                        ``pin_prochot_latency``
external assertion while driving, in the window, after it     ``pin_blanking``
every lock group locked                                       ``reg_lock``
W1C and hardware set in one cycle                             ``reg_status_race``
write and COMMIT in the commit cycle                          ``reg_commit``
each source the sole winner, and two sources tied             ``res_overlap_random``
raise refused by hysteresis, raise after dwell                ``res_dwell``
every duty from 0 to 32, slot length 1 and 32                 ``duty_frame``
sensor low, high, stale, never sampled                        ``sensor_range``, ``sensor_stale_zone``
trip by two sensors, by zone loss                             ``sensor_trip_two``, ``sensor_stale_zone``
============================================================  =================
