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
list may fail without failing the target. A listed test that passes on every
seed of the run fails the target instead, and so does a listed test that is
in no test list, so the list must be kept current.

Environment
-----------

============================  =================================================
Part                          Role
============================  =================================================
APB driver, register model    transfers with random idle cycles and strobes,
                              predicted reads, locks and commits, undefined
                              bits of every read
second socket model           wired-AND PROCHOT_N with a pull-up rise time and
                              its own drive
sensor channels, RC die       contract-respecting samples, thermal RC zones
regulator model               slew, four-phase handshake, stuck acknowledge
clock generator model         settle time, acknowledge rules, enabled and
                              skipped cycle counts
droop source, workload        margin codes, activity per core and class that
                              follows each core's ratio and enable
reference model, scoreboard   per-cycle prediction and comparison, rail
                              check, lock groups and ``pslverr`` of grouped
                              writes
power model                   bit-exact estimator, headroom limit, loops and
                              allocator, and a double-precision copy
bound checkers                unit invariants, APB protocol, PROCHOT_N safety
============================  =================================================

The register model checks that every bit which the register map leaves
undefined reads 0, on every read that completes without ``pslverr``. It does
so in the register tests' own reads and in the read task that the other
tests share, and it covers the live registers (``HW_STATE``,
``SENSOR_VALUE``, ``ZONE_MAX``, ``CHIP_MAX``, ``PLANE_STATE``, the power
readbacks, ``LOG_STATUS`` and ``LOG_DROPPED``), whose fields it does not
predict, as well as the window words. The defined bits are those of the
register map, read with its notes and those of Telemetry:

* The ``ZONE_WARM`` and ``VRHOT`` bits of ``HW_STATE`` above the build's
  plane count are undefined, as the register map says of ``VRHOT_EN``,
  because no zone or plane stands behind them.
* ``LOG_STATUS`` defines bits 5 to 0 and bit 8.
* An event-log entry's word at +8 defines bits 7 to 0 and 23 to 16, and its
  word at +12 none. A residency high word defines bits 15 to 0, and slots
  10 to 15 define none.

Window reads that a test makes with the APB driver directly, outside these
two paths, are not checked for undefined bits.

The reference model keeps its own table of the lock groups, with the
build's per-core and per-sensor registers, and its own ``LOCK`` bits. In
every test from the first reset, whether or not the scoreboard compares
the ports, it compares ``pslverr`` of each completed write to ``LOCK`` (never
refused) and to a grouped register (refused while the group's bit is set)
with the design's answer. A ``LOCK`` write holds from the next transfer,
and only reset clears the bits. A write reaches the model's shadow copies
as the model predicts, not as the design answered, so a locked write that
the design takes leaves the model's later commits as specified. The power
model still follows the design's ``pslverr``.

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
microsecond counter pair                 ``reg_usec``, ``reg_usec_carry``
sticky status and interrupt              ``reg_status_race``, ``reg_irq``
reset in mid-traffic, first access       ``reg_reset_traffic``
mixed random register traffic            ``reg_random``
C header against the map                 ``reg_header``
brake register fields and interrupt      ``reg_brake``
PROCHOT_N latency, both input modes      ``pin_prochot_latency``, ``res_prochot_path``
VRHOT_N latency per plane                ``pin_vrhot_latency``
deglitch filter widths                   ``pin_filter_pulses``
release blanking and own drive           ``pin_blanking``
PROCHOT_N with both directions off       ``pin_prochot_off``
limit lowered mid-count                  ``pin_width_commit``
PIN_CTRL and VRHOT_EN commit latencies   ``pin_ctrl_commit``
crossing to PROCHOT_N and THERMTRIP_N    ``sensor_drive_latency``
range clamp and low sensors              ``sensor_range``
LOW above HIGH, code both low and high   ``sensor_range_crossed``
stale sensors and zone loss              ``sensor_stale_zone``, ``sensor_stale_boot``
two-of-N trip                            ``sensor_trip_two``
thresholds with hysteresis               ``sensor_hysteresis``
threshold and hysteresis commits         ``sensor_threshold_commit``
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
DROOP_EN set with the code already low   ``droop_enable_set``
QUIET of 0, 1 and 65,535                 ``droop_quiet``
light to heavy and back, no quiet gap    ``droop_light_heavy``
droop cap alone setting the ratio        ``droop_sole_winner``
droop on every core of a plane           ``droop_plane``
boot handshake                           ``dvfs_boot``
voltage and frequency order              ``dvfs_raise_lower``
abandoned lowering                       ``dvfs_raise_lower``, ``dvfs_abandon``
regulator timeout and fault              ``dvfs_timeout``
limit on a wait for a low acknowledge    ``dvfs_ack_limit_boot``, ``dvfs_ack_limit_raise``,
                                         ``dvfs_ack_limit_clamp``, ``dvfs_ack_limit_chatter``,
                                         ``dvfs_ack_limit_setup``, ``dvfs_ack_limit_abandon``
DVFS_HOLD lowered in mid-count           ``dvfs_hold_commit``
reset under load, regulator parked       ``dvfs_reset_load``
dwell during a lowering                  ``dvfs_dwell_lowering``
cap between applied and desired ratio    ``dvfs_cap_between``
V-F table acceptance                     ``dvfs_table_reject``, ``dvfs_table_in_flight``
power estimate and leakage table         ``pwr_estimate``
sustained limit settling                 ``pwr_sustained_settle``
burst limit overshoot                    ``pwr_burst_overshoot``, ``pwr_burst_leak``
burst loop settling alone                ``pwr_burst_alone``
one quiet window after settling          ``pwr_burst_quiet``
burst loop from the first tick           ``pwr_burst_first_tick``
headroom at F, floor flag                ``pwr_burst_floor``
headroom with Pd or E of 0, commits      ``pwr_burst_headroom``
ticks dropped by the loops               ``pwr_burst_dropped``
loop settings at a dropped tick          ``loop_commit_dropped``
anti-windup                              ``pwr_windup``
floor budget and flag                    ``pwr_floor``
quantization against double precision    ``pwr_quantization``
water-filling over classes and weights   ``alloc_classes``, ``alloc_rounding``
commit starts one run at the report      ``alloc_commit``, ``alloc_commit_stream``,
                                         ``alloc_commit_dropped``
burst step with a commit at its tick     ``alloc_burst_commit``
overrun boundary and chained runs        ``alloc_overrun``
waiting run cancelled by equal report    ``alloc_overrun_cancel``
commit during an allocator run           ``alloc_commit_run``
residency counters                       ``telem_residency``, ``telem_read_race``,
                                         ``telem_carry``
event log, order and drops               ``telem_log``, ``telem_drop_saturate``
window access timing                     ``telem_windows``
telemetry under random traffic           ``telem_random``
every source at once, resets in traffic  ``chip_random``
=======================================  =============================================

``reg_brake`` checks the brake's registers against the register map field
by field. It reads the reset value of every brake field and the ``ID``
revision, writes each field with all ones and with all zeros while the
other bits of the word take random values, compares the C header's field
masks with the map, and has every brake register refused once the pin group
is locked. With ``EN`` clear and then set it pulls PWRBRK_N low and checks
that ``STATUS.BRAKE`` is set either way, that a clear without the byte 2
strobe keeps it, that ``irq`` follows ``IRQ_EN`` bit 16, and that
``HW_STATE.BRAKE`` and ``HW_STATE.BRAKE_RAMP`` show the filtered state and
the ramp. The undefined bits of ``HW_STATE`` must read 0, which the register
model checks on every read.

Corner cases of the requirements
--------------------------------

=====================================================  =========================
Case                                                   Test
=====================================================  =========================
external assertion inside the release-blanking window  ``pin_blanking``
external assertion in the last release-blanking cycle  ``pin_blanking``
pulses one cycle shorter and longer than the filter    ``pin_filter_pulses``
droop during a frequency step                          ``dvfs_droop_leading``, ``droop_plane``, ``chip_random``
need that rises to a lowering's target, not above it   ``dvfs_abandon``
stray acknowledge holding a raise or a lowering        ``dvfs_stray_ack``
acknowledge low in the cycle of its wait limit         ``dvfs_ack_limit_boot``
need falling and rising under a high acknowledge       ``dvfs_ack_limit_chatter``
setup cycle held back by the acknowledge               ``dvfs_ack_limit_setup``
wait limit and clamp abandon in one cycle              ``dvfs_ack_limit_abandon``
wait limit and a clear of ``VR_TIMEOUT`` in one cycle  ``dvfs_ack_limit_clear``, ``dvfs_ack_limit_clear_last``
wait limit at ``DVFS_TIMEOUT`` 0 and 65,535            ``dvfs_ack_limit_zero``, ``dvfs_ack_limit_top``
boot handshake retried after its timeout               ``dvfs_stray_ack``
single low sample in a QUIET count of 65,535           ``droop_quiet``
commit at a dropped tick in the cycle of the report    ``loop_commit_dropped``
quiet run one sample short of a QUIET of 65,535        ``droop_quiet_top``
table write while a transition is in flight            ``dvfs_table_in_flight``, ``chip_random``
table commit while the plane need moves                ``dvfs_random``
power limit below the lowest operating point           ``pwr_floor``, ``pwr_burst_floor``
headroom limit below F with the PI value above it      ``pwr_burst_floor``
window with no dynamic power or no enabled ratio       ``pwr_burst_headroom``
SHORT_SHIFT and PL_BURST committed at a tick           ``pwr_burst_headroom``
SHORT_SHIFT written below 4 and above 7                ``pwr_burst_headroom``, ``pwr_burst_alone``,
                                                       ``pwr_estimate``
burst loop enabled at the first tick after reset       ``pwr_burst_first_tick``
``USEC_LO`` read in the cycle of the carry             ``reg_usec_carry``
residency read and log stamps across a carry at 2^32   ``telem_carry``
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
  at ``SHORT_SHIFT`` 4 on both builds and 7 on the small build.
* A step from idle follows 4a ticks of zero activity and comes in the first
  cycles of a window. The step at the limit raises every class's demand by
  25%, 16a ticks after a step from idle to 1.5 times PL_BURST.
* The overshoot is the highest ``PWR_SHORT`` read back from the step until
  32a ticks after it, and fails above 5% at every accepted ``SHORT_SHIFT``
  (4 to 7). The specification's predicted figure is printed beside it. The
  power list runs every condition at 4 to 7 on the small build and at 4 on
  the large build. The large build's conditions at 5 to 7 are in the
  release list ``release/burst_large`` (``make test
  LIST=release/burst_large``), because each runs 0.4 to 2.8 million cycles
  at about 1,700 cycles a second.
* Every readback and, through the scoreboard, every core's ratio, enable and
  skip in every cycle are compared with the models, and the allocator's caps
  must switch in exactly the cycle that the power model's start rule gives.
* ``pwr_burst_alone`` steps to 1.5 times PL_BURST and checks the 64 budgets
  from 16a ticks after the step. It runs ``SHORT_SHIFT`` 4 to 7 on the small
  build, and written values of 0 and 15, which must read back as 4 and 7
  and settle as those do. The large build runs 4 in the power list and 7 in
  the release list.
* ``pwr_burst_quiet`` settles on twice PL_BURST for 16a ticks, then holds
  every core's activity at 0 for exactly one window with the clocks
  running (Pd of 0, E above 0), and checks that no budget of the next 16a
  ticks reaches F or C. It runs ``SHORT_SHIFT`` 4 and 7 on the small build,
  4 on the large build in the power list and 7 in the release list.
* ``pwr_burst_floor`` sets every core's floor ratio to 64 and sets the
  limit so that the settled budget is about 1.3 F. A 25% step then takes
  the headroom below F while the PI value stays above it, and no floor flag
  may follow. The budget must lie between 1.25 F, so that the power at F
  after the step is under the limit, and about 1.34 F, so that H falls
  under F while the loop sits up to 1% under the limit, as it does with
  ``LOOP_MARGIN`` 0.
* ``pwr_burst_dropped`` runs at ``TICK_CYCLES`` 30 with ``ALLOC_EN`` clear.
  Runs that chain when ticks are shorter than a run are checked by
  ``alloc_overrun``.

The conditions are split over several list entries, one or two an entry, so
that they run in parallel.

Anti-windup
-----------

``pwr_windup`` runs the sustained and burst loops at ``SHORT_SHIFT`` 4 and
steps from idle, where both integrators sit at ``C << 8``, to twice the
demand. PROCHOT_N then holds every core for 20 ticks. The loops must
neither follow the applied sum nor wind up, so no budget under PROCHOT may
be more than 2% of C above the last budget before the assertion. The rule
is one-sided because ``PWR_LONG`` can still be above the limit 30 ticks
after the step, and the interface specification lets an error that asks
for less act in full during an event. At least 10 of those runs
must see the applied sum plus ``LOOP_MARGIN`` below the budget, and after
the release ``PWR_SHORT`` may exceed ``PL_BURST`` by at most 5%. It then
runs the idle-to-busy step with the sustained loop alone, because
with the burst loop enabled the headroom limit cuts the budget before
either PI output does and hides an integrator above ``C << 8``. Without
windup the integrators stay at ``C << 8`` until the first run in which a
loop asks for less than C, so each cut is known from the interface
specification's arithmetic alone:

* At every tick after the step, each enabled loop's output is formed with
  its integrator at ``C << 8``, as ``clamp(C + ((KP * e) >>> 8), F, C)``,
  with e and, for the burst loop, ``min`` with H taken from the reference
  model's values of that tick (``PWR_LONG``, Sp, E, N, Lk and H).
* The expected tick is the first at which one of these outputs is below C.
  ``CHIP_BUDGET`` must read C at the tick before the step and at every
  tick up to the expected one, and below C at exactly that tick, with no
  tick of lag. The measured count of ticks is printed against the
  expected one.

With the integrator's upper clamp moved from ``C << 8`` to ``4C << 8`` on a
copy of the RTL, the sustained step left C at tick 4 against the expected 3
and the test failed.

Burst tracking point
--------------------

``pwr_track_margin`` runs the sustained and burst loops at ``SHORT_SHIFT``
4, with six times the weights of ``pwr_sustained_settle`` and its limit and
gains scaled to match, so that a unit of ``PL_BURST`` moves H by about two
thirds of a budget unit. While the sustained loop settles, ``PL_BURST`` sits
3.5% above ``PL_SUSTAINED``. Once ``PWR_SHORT`` has stayed within 2 of the
limit for 16 ticks, the test takes for each of those ticks the lowest
``PL_BURST`` whose Hq, from the reference model's E, N, Pd, Lk and S,
reaches B + 2, and commits their mean. Over the next 120 ticks H - B must be
2 or less at 10 ticks or more with the burst PI output above B, and no
budget step may reach half of ``LOOP_MARGIN``. A 3% lighter demand then
lets the tracked burst output set the budget, which is compared with the
model. In ``make test`` H came within 2 of B at 120 of 120 ticks in the
small build (H - B from 1 to 2) and at 113 of 120 in the large build (1 to
3). On a copy of the RTL whose burst loop tracks to B + ``LOOP_MARGIN``
(a deliberate test bug), both builds failed on the budget after the
release.

Loop settings at a dropped tick
-------------------------------

A loop run takes its settings in the cycle after its own tick and keeps
them until its integrators are written in cycle 42. ``loop_commit_dropped``
commits loop settings at a tick that the loops drop, while the sustained
and burst loops move the budget in closed loop, and checks that the run in
progress reports the budget of the settings before the commit, that the
commit's allocator run applies that budget with the new per-core limits,
and that the next taken tick uses the new settings throughout. It runs on
both builds.

Two sets of settings take turns. Limits are given as the per-core ratio at
which every core's window power meets them, and are scaled with the tick.

=======================================  ==================  ==================
Setting                                  Wide set            Narrow set
=======================================  ==================  ==================
``MIN`` and ``MAX`` of every core        24, 240             32, 120
``SHORT_SHIFT``                          4                   5
``LOOP_EN``                              sustained, burst    all three
``PL_SUSTAINED``, ``PL_BURST`` (ratio)   176, 400            88, 130
``TEMP_TARGET``                          360                 296
KP (sustained, burst, temperature)       96, 240, 1,024      160, 120, 2,048
KI (sustained, burst, temperature)       24, 16, 256         32, 32, 1,024
``LOOP_MARGIN``                          65,535              40,000
=======================================  ==================  ==================

Every core runs the (8, 6, 4, 2) mix scaled by its ratio, and the mix
alternates between 1 and 1.25 times every 300 cycles, so the budget moves
at most runs. The power weights are ``255 * 16 / TICK_CYCLES`` (rounded
down), so a budget unit draws about the same window power at every tick.
The wide set's burst limit lies above what the cores can draw, so the
sustained loop holds the budget between the two ceilings, and in the
narrow set the burst limit binds after each commit. Every sensor reads 300
(75 C) with the stale check off, so the temperature loop asks for less in
the narrow set. ``LOOP_MARGIN`` stays above C in both sets, so tracking by the
applied sum never applies and no tick depends on the cycle of a cap switch.
The narrow set halves ``MAX``, and its limits hold the budget near half of
the wide set's. A run that took the new C before its report would report at
most the new C, so the test requires the crossed budget of the wide set to
lie above it. This is the case of design review DR-33.

The placements follow from the stated latencies. The budget is reported 40
cycles after the tick, and the loops drop a tick that comes 40 or fewer
cycles after the tick they took. The first cycle of a run is out of reach,
because a tick there needs ``TICK_CYCLES`` below the specified 16, so the
earliest placement is 16 cycles after the tick. Each placement commits the
narrow set and, 20 taken ticks later, the wide set. The timebase changes by
a commit of its own 20 taken ticks before the first of them.

=============  ================  ==============================================
TICK_CYCLES    Commit at cycle   Place in the run
=============  ================  ==============================================
16             16                earliest dropped tick
20             20                middle
16             32                second dropped tick
40             40                report cycle, so the report meets the commit
41             41                taken tick, while the integrators are written
=============  ================  ==============================================

The last row commits at a taken tick. It is included because the run
before it writes its integrators in cycle 42, after the commit has loaded.
The list runs every row, and ``+LOOP_PLACE`` selects rows by their index
from 0. Each commit is checked as follows:

* The commit lands at the planned tick, and that tick is dropped (taken in
  the last row).
* ``CHIP_BUDGET`` read 42 cycles after the crossed run's tick equals the
  power model's budget. The model forms every run with the settings of its
  own tick, and its F and C of the crossed run must be those of the set
  before the commit.
* ``CHIP_BUDGET`` read 42 cycles after the next taken tick equals the
  model's budget and lies between the new F and C, and the model's run has
  the new F and C.
* 8 cycles after the latency L of Budget allocation from the commit's tick
  (141 cycles in the small build, 239 in the large), every core's
  ``m_clk_ratio`` equals the allocation of the commit's run and lies
  between the core's new floor and cap. The 8 cycles cover the resolver's
  dwell of 4 on a raise. A lowered cap must reach ``m_clk_ratio`` within L.
* The scoreboard compares every switch of the allocator output with the
  power model in every cycle. Runs chain at these ticks, so a commit can
  meet an allocator run in progress, and the discarded run must not switch
  the caps. A run is in progress for 186 cycles (large) or 88 (small) after
  its start, so a commit in its last cycle discards it as well.
* ``STATUS.ALLOC_OVERRUN`` at the end agrees with the model.

Both builds pass. The crossed budgets of the wide set were as follows, and
every one lay above the new C:

=======  ================  =================  ===========================
Build    C before, after   Crossed budgets    Lowered caps on the cores
=======  ================  =================  ===========================
small    3,840, 1,920      2,143 to 2,537     93 to 132 cycles (L 133)
large    30,720, 15,360    15,655 to 21,133   191 to 230 cycles (L 231)
=======  ================  =================  ===========================

The commit's run put every core at its new cap of 120, except in the last
row, where it takes the report of the commit's own tick and every core
went to its new floor. The commits discarded 14 allocator runs in each
build. On a copy of the RTL before the loops registered their settings,
the first commit (16 cycles at ``TICK_CYCLES`` 16) read ``CHIP_BUDGET`` of
1,920, the new C, against 2,537 from the model in the small build (cycle
4,413), and 15,360 against 19,381 in the large build (cycle 4,605), and the
loop checker failed on the run's ``LOOP_EN`` at that run. Run one row at a
time, the 20 and 32 cycle placements failed in the same way on that copy,
and the 40 cycle and taken-tick placements passed.

Hold during throttle events
---------------------------

The hold tests run the closed loop of ``pwr_sustained_settle`` (sustained
and burst loops, ``SHORT_SHIFT`` 4, ``LONG_SHIFT`` 4, ``TICK_CYCLES`` 425,
its gains, limits and ``LOOP_MARGIN``) under a steady workload of 1.6 times
the sustained demand, so the sustained loop holds the budget. Once
``PWR_LONG`` has settled, one event holds the cores for three ticks,
centred on a tick at which the sustained loop runs:

* a PROCHOT_N pulse from the other socket, with ``CAP_PROCHOT`` at the
  ratio of accepted point 0 and a duty of 16;
* a VRHOT_N pulse on plane 0, with ``CAP_VRHOT`` the same;
* a thermal cap on zone 0 (zone 0 above ``THERM_T0`` for three ticks),
  with ``CAP_THERMAL`` the same.

The three tests are ``pwr_hold_prochot``, ``pwr_hold_vrhot`` and
``pwr_hold_thermal``, in that order.

Each runs at ``INTERVAL_TICKS`` 1 and 1,000. At 1,000 the loops settle at
an interval of 1 first, and the event spans the first sustained run after
the commit of the longer interval. Two rules are checked against the
interface specification's figures:

* The budget reported by the first loop run whose tick comes after the
  event's release at the pin is within 2% of C of the budget reported by
  the last run whose tick came before the event's assertion.
* At ``INTERVAL_TICKS`` 1, ``PWR_LONG`` is within 2% of ``PL_SUSTAINED``
  at every interval from at most 50 intervals after the release. At
  ``INTERVAL_TICKS`` 1,000, 50 intervals are 21 million cycles, which the
  simulator cannot run in a test, so ``PWR_LONG`` must instead be within 2%
  of ``PL_SUSTAINED`` at every tick from 64 to 200 ticks after the release.

The band cannot apply from the release itself, because the event takes its
own power out of the long average, and a 3-tick PROCHOT leaves ``PWR_LONG``
about 15% low at the release whatever the loops do. At ``LONG_SHIFT`` 4 the
average keeps (15/16)^64, 1.6%, of that dip after 64 ticks, so a design
that holds its budget passes and one that moved it does not.

Every budget is also compared with the reference model at every tick by
the scoreboard, as in the other closed-loop tests.

On a copy of the RTL with the old tracking (a deliberate test bug: the
usable-sum tree fed with ``m_clk_ratio`` and U held at N, so the loops
track the applied sum and d stays 0), every run of the three tests failed
its own rule as well as the loop checker and the scoreboard: the budget
moved by 15.6% to 15.7% of C across the PROCHOT_N pulse, 12.0% to 12.2% for
VRHOT_N and the thermal cap in the small build and 2.46% in the large
build, and at ``INTERVAL_TICKS`` 1,000 ``PWR_LONG`` was 20% away from the
limit in the ticks after 64.

Throttle events and the loops
-----------------------------

These tests take the cases that the design review worked through the hold
rule and run them in the closed loop of ``pwr_sustained_settle`` at
``INTERVAL_TICKS`` 1. PROCHOT and VRHOT cap the cores at the ratio of
accepted point 0 with a duty of 16. Before an event the loop settles on 1.6
times the sustained demand until ``PWR_LONG`` has stayed within 2% of
``PL_SUSTAINED`` for 20 intervals, and the test fails if that takes more
than 300 intervals. The rules are those of the requirements:

* Budget continuity: a budget is within 2% of C of the budget reported by
  the last run whose tick came before the first assertion at the pin.
* Settling: ``PWR_LONG`` is within 2% of ``PL_SUSTAINED`` at every interval
  from at most 50 intervals after the release or the step, and 60 intervals
  are watched. The 50 intervals apply to stepped workloads with no event
  holding cores.
* Burst bound: ``PWR_SHORT`` stays at most 5% over ``PL_BURST`` for the 60
  ticks after the release.

While the rule holds the budget, ``PWR_LONG`` comes back after the release
by the decay of the average alone, 1/16 of the gap a tick at ``LONG_SHIFT``
4. It therefore reaches the 2% band within 50 intervals only from a gap
below 2% times (16/15)^50, about 50% of the limit. An event of n ticks at
about a tenth of the power opens a gap of about 0.9 (1 - (15/16)^n), so an
event that must settle can last up to about 12 ticks, the DVFS raise after
the release included. The events here last 3 to 7 ticks.

While an event holds cores, the interface specification scales the
integral term of an upward error by U/N, so a workload step during the
event settles at that share of the gain. ``pwr_hold_partial`` therefore
allows ceil(50 N / U) intervals after each step, with U the lowest unheld
count of the reference model during the step, and watches 10 intervals
more. In the small build plane 0 holds 8 of the 16 cores, core 1 among
them, so U is 8 in every case and the bound is 100 intervals. The settling
is also printed against 50 intervals as information.

=====================  ====================================================  =================================
Test                   Stimulus                                              Rules and evidence
=====================  ====================================================  =================================
``pwr_hold_long``      V-F table with point i at VID 0x40 + 12i,             continuity at every run from the
                       ``DVFS_HOLD`` 1, PROCHOT_N for 5 ticks, regulator     assertion to the end of the
                       slew of 12 cycles a VID step from just before the     raise, burst bound, settling;
                       release                                               every plane lowered, at least
                                                                             one run inside a raise
``pwr_hold_partial``   VRHOT_N on plane 0 for the whole test, demand steps   settling after each step within
                       of 1.6, 1.0 and 1.6 times                             ceil(50 N / U) intervals
``pwr_hold_partial``   the same with a heavy droop on core 1 from the step   settling after the steps to 1.0
(droop)                to 1.0 on (margin 5 for 3 cycles, 150 cycles after    and back to 1.6; the droop
                       every tick, ``HEAVY`` 10, ``QUIET`` 4)                capped core 1
``pwr_hold_partial``   the droop case with sustained gains of 1.0 (KP and    settling after the step from 1.6
(gain)                 KI 256), step from 1.6 to 1.0                         to 1.0, which needs a higher
                                                                             budget
``pwr_hold_phase``     PROCHOT_N for 3 ticks, released 0, 100, 200, 300      continuity at the first run
                       and 424 cycles after a tick                           after each release, settling
``pwr_hold_phase``     PROCHOT_N asserted for 300 cycles of every 1,275,     continuity at the first run
(chatter)              from 60 cycles after a tick, seven times (20 ticks),  after the last release, settling
                       so no tick sees the throttled ratios, and the
                       test requires the applied sum at the ports to fall
                       in some cycle and the model's U to fall below N at
                       some tick
``pwr_hold_phase``     a 3-tick pulse with a ``LONG_SHIFT`` commit from 4    continuity at the first run
(shift)                to 6 at the first tick after its release, then one    after the commit and after the
                       from 6 to 4                                           release; settling printed
``pwr_hold_step``      PROCHOT_N for 20 ticks from idle, demand step to 1.6  burst bound, settling
                       times 5 ticks after the assertion
``pwr_hold_settling``  demand step from 1.6 to 1.0 times, then PROCHOT_N     no budget more than 2% of C
                       for 3 ticks, asserted in the window 10 intervals      below the last before the
                       after the step                                        assertion up to the first run
                                                                             after the release, burst bound,
                                                                             settling from the step within
                                                                             50 intervals after the release
``pwr_hold_dropped``   ``TICK_CYCLES`` 40 with the sustained loop alone      continuity between the taken
                       (see below), PROCHOT_N for 3 ticks centred on a       ticks around the event, settling
                       taken tick                                            within 50 ticks of the release
=====================  ====================================================  =================================

The droop and the chatter are placed in the middle of the windows, because
a tick that samples a moving applied sum cannot be compared with the model.
The chatter keeps the gap near that of a 3-tick pulse, because the cores
run unthrottled for three quarters of every period. After a step from idle
the long average has no event residual to keep, so ``pwr_hold_step`` settles
as the idle-to-busy step of ``pwr_sustained_settle`` does.

At ``LONG_SHIFT`` 6 the average decays by 1/64 a tick, so the gap of a
3-tick pulse (about 16%) reaches 2% only after about 130 intervals when the
loop leaves it to the average. A 64-tick average does not settle within 50
intervals after any disturbance, and the specification's settling figure
holds for ``LONG_SHIFT`` 4, so the shift case keeps budget continuity and
the comparison with the model as its rules and prints its settling.

``pwr_hold_settling`` places the pulse while the sustained loop still
answers a fall of the demand, so its error asks for more at the assertion.
The budget then rises through the event at the pre-event error, and the rule
bounds only a fall, which is what a loop that lost its error during the
event would show. The test requires ``PWR_LONG`` to be more than 2% below
the limit at the last run before the assertion and U to reach 0. The
release comes 13 intervals after the step, so settling counted from the
step is bounded at 63 intervals, and the figure is also printed against
the 50 intervals of a step with no event.

``pwr_hold_dropped`` runs at ``TICK_CYCLES`` 40. The loops drop a tick that
comes 40 or fewer cycles after the last tick they took, so they take every
second tick, 80 cycles apart, and the residual moves alone at the ticks in
between. The closed loop keeps the sustained gains, the shifts and the
weights of the hold tests, with these changes:

* An allocator run takes 89 (small) or 187 (large) cycles, longer than the
  80 cycles between taken ticks, so runs chain and the caps of a tick land
  132 to 220 (small) or 230 to 416 (large) cycles after it, 3 to 10 ticks.
  With the window power of the hold tests, the sustained loop's
  proportional term alone would be unstable behind that lag. The limit and
  the leakage table are therefore scaled by 40/425 with the power weights
  unchanged, so the loop holds the same budget and its gain per run falls
  by the same factor.
* Only the sustained loop is enabled. The headroom limit is specified only
  for ``TICK_CYCLES`` above L (Burst limit).
* Chained runs put cap switches at every phase of the window, and a tick
  within 6 cycles of a switch of the usable sum cannot be compared with the
  model while tracking by it applies. ``LOOP_MARGIN`` is 65,535, above C, so
  tracking never applies with one loop enabled.
* Every sensor reads 300 with the stale check off, so no temperature moves
  next to a tick.

The event spans one taken tick and the two dropped ticks around it, and
the test requires the residual to move at a dropped tick after the
assertion. The continuity rule compares the budgets of the last taken tick
before the assertion and the first after the release. ``PWR_LONG`` is read
at every tick, and the settling is counted in ticks of the estimate, at
which the average and the residual decay. ``CHIP_BUDGET`` is read after
every tick and compared with the latest taken tick that has reported, and
the scoreboard runs throughout.

A first run of ``pwr_hold_dropped`` kept the burst loop enabled. The budget
swung between F and C in the large build, and in the small build the burst
loop bound first and the sustained loop, tracked to C by the margin, never
took over, so ``PWR_LONG`` settled on ``PL_BURST``. Neither settled before
the event, while every readback matched the model. That is the condition
above, not the hold, so the loop now runs alone.

Both tests pass on both builds:

==============================================  ============  ==============  =======
Figure                                          Small         Large           Bound
==============================================  ============  ==============  =======
``pwr_hold_dropped``, budget change, % of C     0.07          0.20            2
``pwr_hold_dropped``, ticks to settle           28            26              50
``pwr_hold_dropped``, ``PWR_LONG`` at release   14.1% low     15.9% low
``pwr_hold_settling``, budget fall, % of C      0.00          0.00            2
``pwr_hold_settling``, budget before, after     1,773, 1,789  14,010, 14,138
``pwr_hold_settling``, intervals from the step  30            30              63
``pwr_hold_settling``, burst overshoot, %       -15.9         -15.7           5
==============================================  ============  ==============  =======

At the assertion of ``pwr_hold_settling``, ``PWR_LONG`` was 7.9% (small)
and 8.3% (large) below the limit. At ``TICK_CYCLES`` 40 the residual moved
at 60 (small) and 62 (large) dropped ticks after the assertion. With the
power model changed for one run to move the residual only at taken ticks,
the large build's ``CHIP_BUDGET`` differed from it from the second taken
tick after the release (8,784 against 8,726). The small build's budgets did
not differ, so that build does not tell the two apart, and only the test's
own check on the model's residual failed there.

``pwr_hold_short_tick`` runs at ``TICK_CYCLES`` 16, where the loops take
every third tick, so the residual moves at two dropped ticks between runs.
``ALLOC_EN`` is clear and every core is held at ratio 128 by its software
cap, with the leakage table at 0 and ``PL_SUSTAINED`` 16 N. The sustained
loop runs alone with KP 0 and KI 4.0 and tracks to the usable sum, so its
budget is A* + ``LOOP_MARGIN`` + (KI e') >> 8 and moves with the d of its
run, while the limit stays above the long average by more than d. After
30 runs, PROCHOT_N holds every core for two runs. Two cycles after the
fourth taken tick after the release, ``LONG_SHIFT`` is committed from 4 to
6, so the commit lands at a dropped tick. The test compares the design's
d and Lr with the power model in the cycle before every next tick, and
``CHIP_BUDGET`` with the model after every taken tick, with the scoreboard
running. It requires the commit at a dropped tick, a run with a held core,
d to move at two or more dropped ticks with a held core and at eight or
more with none, and eight runs after the release with d above one unit and
below the error. Both builds pass, with the residual moving at 5 dropped
ticks with a held core and 49 with none, and 26 budgets compared. With the
design's residual taking its ``LONG_SHIFT`` at the loops' ticks in place of
every tick (a copy of the design), d and Lr differed from the model at 58
ticks from the first dropped tick after the commit, and 11 (small) and 18
(large) budgets differed.

Each test prints every figure on a ``MEASURE`` line, and the runs that the
event spans with the lowest applied sum during it. A test fails when an
event spans no loop run, does not lower the applied sum, or, in
``pwr_hold_long``, lowers no plane or leaves no run inside a raise.

Waits for a low acknowledge
---------------------------

Every wait for a low regulator acknowledge before a request has the limit
``DVFS_TIMEOUT``. The reference model counts the plane's acknowledge ticks
as the interface specification states them and gives the cycle of each
limit, and every test checks the fault against that cycle: the plane
state, the acknowledged and safe VIDs, the ceiling, ``STATUS.VR_TIMEOUT``,
``irq`` and one timeout event with the plane's index. ``m_vr_req`` must stay
low through the wait, and after the acknowledge falls and the status is
cleared the plane completes a full handshake.

==========================  ====================================================  ================================
Test                        Stimulus                                              Rules
==========================  ====================================================  ================================
``dvfs_ack_limit_boot``     every acknowledge high through reset, its             no fault when the acknowledge
                            synchronized level low one tick before the limit,     is low by the cycle of the
                            in the cycle of the limit, one cycle after it and     limit, a fault at the model's
                            one tick after it                                     cycle otherwise, boot after the
                                                                                  clear
``dvfs_ack_limit_raise``    VRHOT_N lowers plane 0, a stray acknowledge rises,    limit at the tick the count
                            and the release needs a raise                         gives, every budget by the loop
                                                                                  rule with the A* and U of the
                                                                                  hold rule
``dvfs_ack_limit_zero``     the same at ``DVFS_TIMEOUT`` 0                        as above
``dvfs_ack_limit_top``      the same at 65,535, counted at ``TICK_CYCLES`` 1      as above
                            until 40 ticks before the limit
``dvfs_ack_limit_clamp``    acknowledge high in a clamp held by a slow core,      limit from the placed rise, the
                            and high before a clamp whose cores settle            target as acknowledged VID, rail
                                                                                  and ``m_vr_vid`` untouched
``dvfs_ack_limit_chatter``  acknowledge high while plane 0's need rises above     limit at the tick at which the
                            the acknowledged VID and falls back three times,      waiting ticks add up to
                            then a clamp abandoned twice and started again        ``DVFS_TIMEOUT``, the count held
                                                                                  between phases
``dvfs_ack_limit_setup``    acknowledge high in the cycle in which a raise's      request with the held VID at the
                            VID shows on ``m_vr_vid``, low again after the need   first low cycle, fault with the
                            fell, and high to the limit                           VID kept and ``m_vr_req`` low
``dvfs_ack_limit_abandon``  a clamp abandoned at the tick of its 19th and of      abandon wins at 19 (cores up at
                            its 20th waiting tick                                 the abandon + 4), timeout wins
                                                                                  at 20
``dvfs_ack_limit_clear``    plane 0 faulted, then plane 1's clamp limit in        in c + 1 the bit stays set and
                            cycle c with the clear of ``STATUS.VR_TIMEOUT``       both planes stay faulted, in c
                            written in c + 1 (the cycle of the set, which reads   plane 0 leaves and plane 1
                            from c + 2), in c and in c + 2                        faults, in c + 2 both leave
==========================  ====================================================  ================================

``dvfs_ack_limit_clear_last`` runs plane 0's clamp to its limit in cycle c
while no other plane is faulted, with the clear written in c + 1 (its own
set, so the bit stays set and the plane stays faulted) and in c + 2 (the
plane leaves). A third trial faults every other plane at one limit first,
8 ticks earlier, and writes the clear in c + 1, so in the small build both
planes stay faulted with plane 0 as the later one. ``irq``, the model's
STATUS and fault state of planes 0 and N - 1 are checked in every cycle
around the clear, and reads of both ``PLANE_STATE`` registers and STATUS
against the same rules. With the fault state of a copy of the design
taking the first 0 of ``VR_TIMEOUT`` as the clear, without waiting to see
the bit set, the test failed in its first trial on both builds, with plane 0 idle 6
cycles after the clear. ``dvfs_ack_limit_clear`` failed on that copy as
well, at plane 0's first fault.

The last four tests place every need change with software caps committed
at ticks (``TICK_CYCLES`` 32). A lower cap moves the need VID 6 or 7 cycles
after its commit tick, and a higher one after 4 + (``DWELL`` - 1) + 1 or 2 +
1 cycles, so each change lands between two ticks and the test knows which
ticks a request waits. In idle a phase counts the ticks after the commit
that raises the need up to and including the one that lowers it. A clamp
counts from the tick after its hold expiry, ``DVFS_HOLD`` ticks after the
lowering commit, up to and including the commit that abandons it. The
expected limit is formed from these counts and must equal the reference
model's, and ``irq`` must rise three cycles after it.

``dvfs_ack_limit_abandon`` sets ``DWELL`` to 27 (small) or 26 (large), so
that a raising commit at one tick abandons the clamp at the next.
``dvfs_ack_limit_setup`` takes the setup cycle of a raise as the cycle after
the need VID rises, as the interface specification's sequencer latencies
give it (need VID above the acknowledged VID to ``m_vr_vid``, + 1), and
checks it on a first raise with the acknowledge low (commit + 22 small,
+ 23 large). The synchronized acknowledge then rises in that setup cycle,
in which the request would be decided. One cycle later it would be taken as
the acknowledge of a request already made (known issues).

The raise tests run the temperature loop alone with KP 0, KI 1.0 and
``LOOP_MARGIN`` 0, no activity and every sensor at code 100, so a run that
tracks sets the next budget to the usable sum A* plus the upward error
scaled by U/N, and a run that does not track adds that error to the
budget. The held plane's cores count at their own cap of 255 while h is
set, so A* is C through the wait, and the test takes A* as A only from the
tick after the limit and U as N from the tick after that. Each budget is
checked against the one before it by this rule, so a plane whose cores kept
h after the limit would fail. In ``dvfs_ack_limit_raise`` (small build) the
budget falls from C to 2,500 (A plus the error at U of 8) and then 2,640 (A
plus the whole error). Every budget is also compared with the power
model.

On a copy of the RTL without the limit (a deliberate test bug, the
sequencer's wait for a low acknowledge as it was before), all ten runs of
these five tests fail, each first on the DVFS checker's assertion that a
request held back by a high acknowledge does not outlast ``DVFS_TIMEOUT``.

On a copy of the RTL with no limit at all, every run of
``dvfs_ack_limit_chatter``, ``dvfs_ack_limit_setup`` and
``dvfs_ack_limit_abandon`` fails, each first on the same assertion and then
on the test's own checks of ``irq`` and the fault state.

Quantization
------------

``pwr_quantization`` runs the bit-exact power model and its
double-precision copy in closed loop, each on its own copy of one plant,
with each loop alone at ``SHORT_SHIFT`` 4, through six workload levels of
120 ticks each. The largest difference of the chip budget, and of the long
average, between the two copies must stay within 1%. The test then runs
both copies beside the design and compares the long average in the same
way.

The burst loop runs at KP 480 and KI 32, the closed-loop gains of the power
tests. The plant draws about two power units per budget unit, so these
give the loop on its error in budget units the gain that the loop on the
power error had at KP 240 and KI 16.

Budget allocation
-----------------

``alloc_overrun_cancel`` checks that a report equal to the running budget
cancels a run that waits for the end of the run in progress, on both
builds. Only the sustained loop is enabled, with KP 128, KI 0,
``LONG_SHIFT`` 0 and ``LOOP_MARGIN`` 65,535, so each report follows the
power of the window that its tick closes and tracking never acts. Every
class weight is 64, a busy window has activity 8 in every class of every
core and an idle one 0, and ``PL_SUSTAINED`` is half of the busy window's
power. An idle window therefore reports C, and a busy one a budget below
C. With ``TICK_CYCLES`` 42 and ``INTERVAL_TICKS`` 1 every tick is taken,
and the second and third reports after the one that starts a run come
before its last cycle (88 small, 186 large). The activity of each window
is set in the cycle after the tick that opens it.

==========  ==============  ==============  ================================
Case        Before          Windows         Expected
==========  ==============  ==============  ================================
cancel      busy            idle, busy,     one run, at the first report
                            idle
taken       idle            busy, idle,     two runs, the second in the
                            idle            last cycle of the first
==========  ==============  ==============  ================================

The rules are:

* The power model gives the budgets of the windows, the cycles at which
  runs start and the number of overruns. The budgets must follow the
  case's pattern, and every report that differs from the running budget
  before the run's last cycle counts one overrun, so the cancel case
  counts one.
* The power caps switch once for each run that the model starts, and end
  on the model's allocation, as do the cores' ratios.
* ``STATUS.ALLOC_OVERRUN`` is set after each case, as the model's overruns
  say.
* The scoreboard compares the allocator output in every cycle with the
  power model.

Commits during allocator runs
-----------------------------

``alloc_commit_run`` commits while an allocator run is in progress, on both
builds. Every core gets a random class, weight (1 to 255), MIN (0 to 40) and
MAX (150 to 255). The sustained loop runs alone, and tracking sets the budget
to 110 per core while every core is held at the ratio of point 0. The gains
are then 0 and ``LOOP_MARGIN`` is 65,535, so the budget stays between F and C
and is water-filled. Each commit lowers the MAX of the core with the highest
cap in force to 8 to 15 below that cap, and gives one other core a new class,
weight and MIN (20 to 60). A discarded run that landed would therefore move
the caps.

A run starts at the report 40 cycles after a taken tick and is in progress
for the next R cycles (186 large, 88 small). Each case commits at ticks g
cycles apart, with ``TICK_CYCLES`` g and ``INTERVAL_TICKS`` 1, so every tick
is taken and each commit lands g - 40 cycles after the start of the run of
the commit before it:

==============================  ==========  ==========  ===================
Case                            g (large)   g (small)   cycle of the run
==============================  ==========  ==========  ===================
last cycle, two commits         226         128         R
middle, two commits             133         84          R / 2
first cycle, two commits        41          41          1
five commits                    41          41          1, four times
budget waiting, two commits     41          41          42
==============================  ==========  ==========  ===================

In the last case the commits are two ticks apart. The first also sets KI to
1, so the report of the tick between them brings a budget 127 units higher,
which waits for the run and sets ``ALLOC_OVERRUN``, and the second sets KI
back to 0. The rules are:

* Every core's ``m_clk_ratio`` keeps the cap in force at the first commit of
  a case until 229 (large) or 131 (small) cycles after the tick of its last
  commit. The cores whose cap falls show the new cap within 231 or 133
  cycles of that tick. No commit follows the last one for longer than that.
* The power model discards exactly the planned runs, at the planned cycle,
  and each of them would have changed the caps.
* ``ALLOC_OVERRUN`` stays clear through the first four cases and is set
  after the fifth, whose last run takes the budget of its own tick and not
  the one that waited.
* The scoreboard compares the allocator output in every cycle with the
  power model, which hands a run's caps over only in its last cycle, and
  every core's ratio with the reference model.

Random tests
------------

A random test that closes on a count (a case that must have been reached)
places that case in its stimulus, so that the count does not depend on the
seed. The random traffic goes on around the placed steps.

* ``dvfs_random`` runs four segments of 15,000 cycles. At a random cycle in
  the first half of each segment, it commits software caps of 8 on every
  core together with a new V-F table, so that every plane's need falls to
  point 0 in the cycles of the table commit, and waits until every plane has
  lowered or is idle at point 0. It then holds PROCHOT_N and VRHOT_N off,
  commits caps of 255, commits another table once plane 0 requests its
  raise, and waits until every plane has raised. Both waits clear
  ``STATUS.VR_TIMEOUT`` as they go and fail after 6,000 cycles. The closing
  rule that every plane moved is therefore reached in every segment.
* ``res_overlap_random`` ends with two sensors above TRIP, so its trip check
  is reached by a fixed step. The overlaps of the sources are left to the
  seed, and no rule counts them.
* ``telem_random`` ends with a residency read of four cores, so its rule that
  a window read was made is reached by a fixed step.
* ``sensor_rc_random`` and ``reg_random`` compare every value they read and
  have no rule that counts a case. The carry rules of the microsecond
  counter belong to ``reg_usec_carry``, whose start values and read counts
  place reads on both sides of the carry.

The release list ``release/random_seeds`` runs ``dvfs_random`` over 20
further seeds on each build. It is outside ``make test`` and is run with
``make test LIST=release/random_seeds`` or ``make release``.

Whole-chip random test
----------------------

``chip_random`` drives every source at once on both builds, from the seed
alone, in four segments separated by resets. Each reset falls in the access
phase of an APB write, which must be dropped, and the first cycle after it is
the setup phase of the next access. Each segment commits a random base
configuration, then the power configuration, and runs random software actions
against plant processes until its share of the run is spent.

===============================  ==================================================
Part                             Stimulus
===============================  ==================================================
second socket                    long assertions and pulses one cycle either side
                                 of the filter width
PROCHOT_N mode                   every mode once per run at a segment start, two
                                 PROCHOT_FORCE pulses a segment (the second set
                                 just after the commit that ends the first), and
                                 random mode and PROCHOT_FORCE commits
VRHOT_N                          random assertions per plane
thermal RC die                   zone powers and jumps across both thresholds, one
                                 jump a segment to 110 C; in runs with
                                 ``+CHIP_TRIP`` one zone above TRIP, which the
                                 other steps leave alone for two ticks
droop                            light and heavy margins on random cores, half of
                                 them when a core's ratio moves or its plane's
                                 request rises
workload                         idle, heavy and random demand steps, with the
                                 activity following each core's ratio and enable
software                         software caps, random writes with random strobes,
                                 shadow readbacks, PIN_CTRL modes, V-F tables
                                 committed while raises are held up (the first
                                 and every third not monotone), VR_TIMEOUT clears,
                                 power readbacks; every segment starts with
                                 software caps, random writes, a power readback
                                 and a table commit
regulator and clock generator    slow slews (late acknowledges, some past the
                                 timeout), the acknowledge of a request lost
                                 until it times out (at least once a segment),
                                 an acknowledge stuck high after a handshake,
                                 random acknowledge drop and clock settle times
===============================  ==================================================

Some settings stay fixed so that the models stay exact. ``LOOP_MARGIN`` is
65,535, above every ceiling budget, because the applied sum that the loops
sample at a tick is not tied to a port cycle and every source moves the
ratios at random; tracking by the applied sum is compared with the model
wherever a closed-loop test reaches it (known issues). The
leakage table depends on temperature only, so the VID at a tick does not
move the estimate, and the sensors report halfway between ticks. TIMEBASE,
the trims, the leakage grid and table stay as set up in each segment. The
weights and the average shifts keep their reset values in ``chip_random``,
and ``chip_random_estimator`` commits them at random as well. The large
build uses a tick of 425 cycles, so that every allocator run ends within
the tick.

Two variants share the test. ``chip_random_first_tick`` commits the power
configuration alone at the first tick after each reset, and
``chip_random_estimator`` also commits new weights and average shifts.

Every run prints lines ``SUMMARY`` with the count of each stimulus kind, each
cause bit (rises and cycles, from the reference model's cause vector), each
source's bound, the threshold crossings, trips, drives, DVFS handshakes and
timeouts, and the loop ticks and allocator cap switches. A run fails when it
exercised too little. For a run of 80,000 cycles it needs at least 15
commits, one table commit during a transition, one refused table, five
software cap commits, ten random writes, three power readbacks, five
second-socket and five VRHOT_N assertions, ten heavy droops, three droops in
a frequency step, five workload steps, three external PROCHOT assertions,
ten raises, five lowerings and ten allocator switches, and these counts
scale with the run's length (at least one each). Every run also needs a reset between segments, every
PROCHOT_N mode committed, a crossing of both thresholds, a regulator
timeout, control intervals for at least half of its ticks, every cause bit
(THERMTRIP only in a trip run), a trip in a trip run and a core-cycle with
two sources in force.

The list runs six seeds of the small build and two of the large, two small
and one large with a trip. Seeds 6019, 6039 and 6050, and seed 6105 of
``chip_random_estimator``, come from the release list below. The large build runs 28,000 cycles against 60,000 because
its cycles cost several times as much simulation time.
``chip_trip_table`` is a directed companion: it commits a table with a lower
point 0 while a trip holds every core, and measures the commit to the new
trip ratio against the table's bound of 5 cycles. ``chip_force_after_clear``
writes PROCHOT_FORCE again a few cycles after the read that shows a clearing
commit done, with the chip cool, and checks that the forced drive starts and
ends with its commits while the safety checker holds.

A table commit lands at the next interval boundary, so the random test
starts the transition it needs. It first commits a lead table, the accepted
one with every VID raised by 6, which lifts each plane's need, and holds the
acknowledge of every plane that raises until the table under test has
landed. ``DVFS_TIMEOUT`` is kept above two intervals for that, and an
attempt whose commit still finds no request up is repeated, up to four
times.

The release list ``release/chip_seeds`` runs ``chip_random`` and
``chip_random_estimator`` over 50 seeds each on both builds, every second
one a trip run. It is outside ``make test`` and is run with
``make test LIST=release/chip_seeds``.

The three safety properties of the requirements are checked throughout.

=====================================================  ==================================================
Property                                               Checks
=====================================================  ==================================================
the chip never drives PROCHOT_N because of an          safety checker ``a_drive_has_cause`` (a rising
external assertion                                     ``prochot_n_oe`` needs a possibly hot sample or
                                                       PROCHOT_FORCE); the scoreboard compares
                                                       ``prochot_n_oe`` every cycle with the model,
                                                       whose drive reads only the chip-hot state,
                                                       PROCHOT_FORCE and the mode
no core above the frequency of its plane's present     the reference model's rail check, every cycle:
voltage, during transitions too                        each ratio against the accepted table at the
                                                       lower of the rail's VID and the VID it last
                                                       settled at while a request is up
every active source caps within its bound, and the     the bound monitor of ``chip_random`` (below),
most restrictive source wins                           and the scoreboard's per-cycle comparison of
                                                       every core's ratio, enable and skip, whose
                                                       model takes the lowest cap with the design's
                                                       latencies; the power source's cap switch is
                                                       checked in the cycle of the model's start rule
=====================================================  ==================================================

The bound monitor does not use the reference model. From the ports and the
committed configuration it finds each source that must be in force: the
software cap, a droop margin below HEAVY for more than 5 cycles, PROCHOT_N or
a plane's VRHOT_N low for more than the filter width plus 8 cycles with the
input enabled, a sensor sample at or above T0 (the zone) or T1 (every core)
more than 10 cycles old, ``thermtrip_n`` low for more than 3 cycles (point
0 of the accepted table), PWRBRK_N low for more than the brake's assert
width plus 8 cycles with ``EN`` set (``BRAKE_CAP.RATIO``), and the allocator
output held for more than 4 cycles. Between a COMMIT write and a few cycles
after PENDING reads clear, it takes the looser of the old and the new configuration. Every core's ratio
must be at or below the lowest cap in force. The monitor checks ratios only,
so duty caps are checked by the scoreboard alone.

Power brake
-----------

The tests take their expected values from the reference model, which
follows the interface specification's Power brake rules cycle by cycle: the
filter, the present caps P and Q, the period count, every core's catch-up
bit and the gate's pipeline. A platform model drives ``pwrbrk_n_i`` at a
random phase of ``clk``, away from both edges, so a pulse of k cycles is
sampled exactly k times. The tests are in ``dv/tests/brake.list``, one seed
per build.

Unless a test says otherwise, the loops and the allocator are off, the V-F
table has point i at VID 0x40 + 8i and ratio 16 + 15i, every core's demand
reaches ratio 255, ``BRAKE_CAP`` is 8 with a duty of 16, ``BRAKE_RAMP`` has
``PERIOD`` 1, ``STEP`` 32 and ``DUTY_STEP`` 4, and ``RESOLVE_CTRL`` keeps
``DWELL`` 425 and ``HYST`` 1. Every test runs on both builds, and the
scoreboard compares every core's ratio, enable and skip with the model in
every cycle.

=========================  ==================================================  ========================================
Test                       Stimulus                                            Rules and evidence
=========================  ==================================================  ========================================
``brake_latency``          line falls with ``ASSERT_WIDTH`` 1, 1,000 and       every core's ratio at W + 5 and enable
                           65,535, each once alone and once during a register  at W + 6, and at most 2 + W + 6 (W + 8),
                           write, a commit, a DVFS raise, a DVFS lowering and  printed on ``MEASURE`` lines, and no
                           an allocator run (allocator on for that case), and  core changes with ``EN`` clear or with
                           once with ``EN`` clear and once with ``BRAKE_CAP``  caps of 255 and 32
                           at 255 and 32
``brake_filter_pulses``    low pulses of ``ASSERT_WIDTH`` - 1 and + 1 cycles   a short pulse changes no
                           and, during a brake, high pulses of                 ``HW_STATE.BRAKE``, cap, status bit or
                           ``DEASSERT_WIDTH`` - 1 and + 1, at widths of 2, 4   event, and a long one does
                           and 1,000
``brake_ramp_steps``       release after a brake of 20 ticks, with ``PERIOD``  the cycle and the values of every step
                           1 and 7, ``STEP`` 0, 32 and 100, and ``DUTY_STEP``  and of the ramp's end, against the
                           0 and 40; ``PERIOD`` 1,023 at ``TICK_CYCLES`` 16    model's P and Q,
                           with ``STEP`` 128; ``PERIOD`` 1 at ``TICK_CYCLES``  ``HW_STATE.BRAKE_RAMP``, and the step
                           1                                                   count of each case
``brake_ramp_reassert``    line falls again in the cycle of the first, a       caps back to the lower of P and
                           middle and the last step, and one cycle either      ``BRAKE_CAP`` within W + 8, never a
                           side of each, with a ``BRAKE_CAP`` raised by a      raise, and a new ramp with a new count
                           commit before one of them                           after the next release
``brake_enable``           a commit that clears ``EN`` during a brake, line    the ramp starts in the cycle after the
                           pulses during the ramp that follows, then, once     commit and runs to its end, the pulses
                           the ramp has ended, a commit that sets ``EN`` with  change nothing, and the cores are capped
                           the line low                                        4 cycles (enable 5 cycles) after the
                                                                               last commit
``brake_ramp_dwell``       ``DWELL`` 4,250, ``PERIOD`` 1, ``STEP`` 4;          no step while a core that the gate waits
                           ``HYST`` 100 and ``STEP`` 8 until P reaches 104,    on counts a dwell (a ratio dwell of a
                           then a commit that sets ``HYST`` to 1               core with h clear above the point 15
                                                                               ratio, 241, is not waited on), and
                                                                               every rise of a core's ratio at most
                                                                               ``STEP`` + H - 1, with H the largest
                                                                               ``HYST`` active since the last step
                                                                               that raised the core's target (96
                                                                               against 107 in the second case)
``brake_release_lowered``  brake of 1 ms with ``DVFS_HOLD`` 1, so every plane  every plane lowered before the release,
                           lowers to point 0, then release with ``STEP`` 2,    and the largest rise of any core's
                           ``PERIOD`` 1 and a regulator slew of 12 cycles a    applied ratio in one cycle at most
                           VID step                                            ``STEP`` + ``HYST`` - 1 (2), below the
                                                                               larger of ``STEP`` and one point's span
                                                                               (15)
``brake_ramp_fault``       the same release with plane 0's regulator holding   the ramp ends with plane 0 in its fault
                           its acknowledge low until the raise times out,      state, the other planes meet the step
                           then ``STATUS.VR_TIMEOUT`` cleared after the        bound, and plane 0's rise after the
                           ramp's end; once more with plane 1's acknowledge    clear follows the model; plane 1 faults
                           held high after a completed raise of the ramp       after ``DVFS_TIMEOUT`` ticks and the
                                                                               ramp goes on
``brake_fault_recovery``   brake of 1 ms with ``DVFS_HOLD`` 1 while every      the ramp ends with every plane in its
                           regulator holds its acknowledge low, so that every  fault state; with the recovery order
                           lowering times out, with the regulators answering   every rise of a core's applied ratio is
                           again after the ramp's end; then the recovery       at most ``STEP`` + ``HYST`` - 1, and
                           order of Regulator faults during a brake, and in a  with the clear alone each plane raises
                           second run a clear of ``STATUS.VR_TIMEOUT`` alone   in one handshake, as the model gives
``brake_ramp_spacing``     ``TICK_CYCLES`` 425, ``PERIOD`` 10, ``DWELL`` 1     every step at the model's tick and at
                           and 425, ``STEP`` 8, a V-F table whose point i has  least 9 ticks after the gate last
                           ratio 8 + 16i, every plane lowered during the       opened, and no two rises of one core's
                           brake, and a regulator that settles in 4,100        applied ratio closer than 3,825 cycles
                           cycles
``brake_clock_stuck``      core 5's ``m_clk_ack`` held low from reset,         plane 0 stays in its boot wait, P stops
                           outside the clock generator's contract, and a       after the first step with
                           brake of 20 ticks                                   ``HW_STATE.BRAKE_RAMP`` set, and every
                                                                               core follows the model (a known
                                                                               weakness)
``brake_dvfs``             line falls while a plane raises, while a lowering   W + 8 on every core, the rail check in
                           request is up, and in the cycle of a table commit;  every cycle, and no step while a plane
                           a second table commit during the ramp               that the ramp needs is raising
``brake_droop``            heavy droops (margin below ``HEAVY``) on four       the lower of the droop and brake caps
                           cores during the brake and during the ramp          wins, ``core_skip`` follows the droop
                                                                               alone, and the ramp ends
``brake_sources``          PWRBRK_N and PROCHOT_N falling together with        the lowest cap wins, tied caps set both
                           ``CAP_PROCHOT`` equal to ``BRAKE_CAP``; PROCHOT_N,  cause bits and count in both residency
                           VRHOT_N on plane 1 and a thermal cap of zone 0      slots, no step while another source
                           during the brake and in mid-ramp, with caps below,  holds a plane below P or Q, and its
                           equal to and above P, and each source released      release lifts no core above P
                           first once
``brake_thermtrip``        two sensors above ``TRIP`` during a brake, and      enable low on every core, the lower
                           once during a ramp, with a Q of 0 in one case       ratio cap wins, the duty tie sets both
                                                                               cause bits, and the ramp ends under the
                                                                               trip
``brake_commit``           commits that raise and that lower each brake field  P and Q never rise but by a step, a
                           (``EN``, both widths, ``RATIO``, ``DUTY``,          lower cap reaches the ratio 4 cycles and
                           ``PERIOD``, ``STEP``, ``DUTY_STEP``) during a       the enable 5 cycles after the commit, a
                           brake and during the ramp, a commit of other        commit of other registers leaves the
                           registers during the ramp, a commit in the cycle    ramp alone, a lowered ``PERIOD`` steps
                           of a step, a lowering of ``RATIO`` at the step      at the first tick after the commit, the
                           that ends the ramp, a commit that clears ``EN``     gate's hold-off after a lowering is that
                           and lowers ``RATIO`` while P and Q are 255 and 32,  of the model, and the requests that meet
                           ``PERIOD`` lowered from 10 to 2 with 5 ticks        follow the specification; with P above
                           counted, and lowerings during the ramp at           ``RATIO``, no core's ratio falls from
                           ``TICK_CYCLES`` 5 and 6; with P above ``RATIO`` in  the write to 40 cycles after either
                           the ramp, a commit of other registers and one that  commit, and the model's P does not fall
                           writes ``BRAKE_CAP`` again with its active value
``brake_lock``             pin group locked, then writes with every strobe     every write answers ``pslverr`` and
                           pattern to the four brake registers                 changes no shadow, and the writes before
                                                                               the lock land
``brake_reset``            reset in mid-brake and in mid-ramp, the line held   boot ratio on every core until the brake
                           low through reset, an APB write to ``BRAKE_CAP``    applies at W + 5 and W + 6 after the
                           in the first cycle after reset and a read of        first edge with ``rst_n`` high, assert
                           ``BRAKE_CTRL`` after it                             event and ``STATUS.BRAKE``, the access
                                                                               completing as specified
``brake_telemetry``        brakes and ramps with ``RESIDENCY_EN`` set and      residency slot 9 against the model's
                           cleared, and events left pending to drop            count of cause bit 8, slot 8 as before,
                                                                               and events 0x07, 0x08 and 0x09 with
                                                                               index 0, their order and drops
``brake_duty_high``        ``BRAKE_CAP.DUTY`` of 63 and then 40 committed      a duty field above 32 acts as 32: the
                           while the brake is idle, a fall with caps of 20     idle commits change nothing, the fall
                           and 40, and one with 30 and 63; during a brake      takes every core to the ratio cap
                           with a duty of 16, commits of 33 and 63, and in     within W + 8 with no enable low, the
                           the ramp that follows commits of 33, 32 and 33      raises leave Q at 16, the ramp commits
                           (``PERIOD`` 10, ``STEP`` 16, ``DUTY_STEP`` 2,       lower neither P nor any core's ratio or
                           ``DWELL`` 1), and once more at ``TICK_CYCLES`` 4    duty, and each ramp takes the steps of
                           with ``PERIOD`` 1, ``STEP`` 8 and ``DUTY_STEP`` 1;  its caps; ``HW_STATE``, the enabled
                           last, at ``TICK_CYCLES`` 4 and ``PERIOD`` 4, a      cycles of a frame and the model's P
                           commit of 63 to 33 at the tick after a step with    and Q at every stage; after the commit
                           the gate open                                       at the open gate every core shows the
                                                                               model's next step within
                                                                               ``DWELL`` + 5 cycles of its boundary
``brake_corners``          ``PERIOD`` 0 with ``STEP`` 255 and ``DUTY_STEP``    one step ends the first ramp, the
                           63; one commit that clears ``EN`` and lowers        lowering applies as the ramp starts
                           ``BRAKE_CAP`` to 4 and 8 during a brake; after the  (``HW_STATE`` 1 and 1), the first step
                           first step of that ramp, with the line still low,   gives 36 and 12, the commit puts the
                           a commit that sets ``EN`` and raises ``BRAKE_CAP``  brake in force with P and Q unchanged,
                           to 100 and 30; in the next ramp, a locked write     and the locked write changes neither
                           to ``BRAKE_CAP`` and a commit                       the shadow nor P and Q
``brake_rules``            ``BRAKE_CAP.RATIO`` lowered from 120 to 100 in a    the lowering reaches every core's ratio
                           ramp with ``STEP`` 255, ``DUTY_STEP`` 1 and         4 cycles and the first stopped clock 5
                           ``PERIOD`` 20 after its first step (P 255, Q 17),   cycles after the commit, at the model's
                           and ``DUTY`` lowered from 16 to 8 in one with       P and Q, with the frames of the new duty
                           ``STEP`` 1 and ``DUTY_STEP`` 32 (Q 32, P 237);      and the ramp running on; both
                           ``HW_STATE`` read with its setup cycle from 3       ``HW_STATE`` brake bits equal the
                           before to 3 after the first cycle in force of a     model's in the setup cycle of every
                           new fall of the line and of a commit that sets      read, ``BRAKE_RAMP`` set in the first
                           ``EN`` with the line low, both during the ramp; at  cycle in force and clear in the next;
                           ``TICK_CYCLES`` 1 and 3, commits of ``HYST`` 100    the ``HYST`` commits land before, at and
                           and back to 1 moved one cycle at a time from 4      after a step, no step while a core's
                           cycles after a step of the ramp                     applied ratio is below P by the ``HYST``
                                                                               of the cycles behind the gate, every
                                                                               rise within ``STEP`` + H - 1, and each
                                                                               ramp takes the steps of its caps
``brake_gate_own_cap``     ``TICK_CYCLES`` 64, ``DWELL`` 96, ``HYST`` 1,       every step at the ramp tick that the
                           ``BRAKE_CAP`` 136 and duty 32, ``PERIOD`` 2,        gate rule gives with the first core's
                           ``STEP`` 16; through the ramp one core's            ratio terms met (2, 5, 8, 13, 16, 19, 22
                           ``SW_CAP`` ratio rises by one from 60 at every      and 25), each shown on an unthrottled
                           tick, so that it counts a dwell across every tick,  core at edge ``DWELL`` + 2 of its tick,
                           and after the third step a second core's            the second core's dwell closing the gate
                           ``SW_CAP`` rises from 40 to P (184)                 for one tick, and the ramp's end at tick
                                                                               25; 2,900 cycles
=========================  ==================================================  ========================================

The table's numbers take too long to simulate in a few places, so the
tests run these shorter conditions:

* ``TICK_CYCLES`` is 16 unless a case names another, so that commits land
  within 16 cycles and a ramp of eight steps takes a few thousand cycles.
* ``brake_latency`` runs the widths of 1 and 1,000 in every case and the
  width of 65,535 alone and with a commit only. The deassert width is 4.
  In the commit case the line falls three cycles before the commit's
  boundary, so the commit lands inside the filter window.
* ``brake_ramp_steps`` runs ``DWELL`` 1 in the cases of ``STEP`` 0, of
  ``PERIOD`` 1,023 and of ``TICK_CYCLES`` 1, because every step waits for
  the dwell. ``PERIOD`` 1,023 runs with a ``DUTY_STEP`` of 8, which takes
  two steps. At ``TICK_CYCLES`` 1 the DVFS hold and timeout are set to
  60,000 ticks.
* ``brake_ramp_reassert`` runs at ``DWELL`` 1 with ``PERIOD`` 8 and a
  filter width of 1, and places each fall from the model's next boundary.
* ``brake_sources`` commits the other source's cap two steps into a ramp
  with ``PERIOD`` 40, so that the cap is placed against a P that stands
  still while the source applies.
* ``brake_telemetry`` checks slot 9 of three cores once each ramp has
  ended, and counts logged and dropped brake events after a train of
  short pulses without forcing a drop.
* ``brake_release_lowered``, ``brake_ramp_fault`` and
  ``brake_fault_recovery`` hold the brake for 400 ticks (6,400 cycles) in
  place of 1 ms (425,000 cycles). With ``DVFS_HOLD`` 1 the lowering starts
  at the first tick after the need falls, and at a slew of 12 cycles a VID
  step the regulator takes 1,440 cycles from point 15 to point 0.
  ``DVFS_TIMEOUT`` is 200 ticks (3,200 cycles), so a lowering that is never
  acknowledged has timed out as well before the release. The tests read
  ``PLANE_STATE`` of every plane at the release and compare it with the
  model.
* ``brake_fault_recovery`` raises ``SW_CAP`` by ``STEP`` per commit and
  commits again once every core runs at the new cap. Its second run is a
  second brake in the same simulation, after the recovery has brought every
  core back to the top point.
* ``brake_ramp_dwell`` sets ``DVFS_HOLD`` to 60,000 ticks, so the planes
  stay at point 15 and every rise of an applied ratio comes from D. Its
  brakes last 100 ticks, and the ``HYST`` commit lands at the tick of the
  step from 96 to 104.
* ``brake_ramp_spacing`` lowers the planes during the brake with a slew of
  2 cycles a VID step and ``DVFS_HOLD`` of 1 tick, and releases with a slew
  of 512 cycles, so a raise of one point (8 VID steps) settles in about
  4,100 cycles.
* ``brake_clock_stuck`` holds the acknowledge low through a reset of its
  own and watches the ramp for 200 ticks after the release.

The release and fault tests passed ``make test`` with these figures. A rise
is the largest rise of any core's ``m_clk_ratio`` from one cycle to the
next. The rise of the ratio that the clock generator reports as applied was
the same in ``brake_release_lowered`` and in the recovery order.

===========================================================  =====  =====  =====
Figure                                                       Small  Large  Bound
===========================================================  =====  =====  =====
``brake_release_lowered``, rise during the ramp              2      2      2
``brake_ramp_fault``, rise during the ramp, plane 0 faulted  2      2      2
``brake_ramp_fault``, plane 0's rise at the clear            225    225    model
``brake_ramp_fault``, plane 1's held acknowledge, ticks      200    200    200
``brake_ramp_fault``, other planes' rise, plane 1 faulted    2      2      2
``brake_fault_recovery``, rise in the recovery order         2      2      2
``brake_fault_recovery``, rise at the clear alone            225    225    model
===========================================================  =====  =====  =====

A rise at the clear of a fault goes from the fault's ceiling (point 0,
ratio 16) to the top point (ratio 241) in one cycle, as the specification
gives and the model follows. The known issues list records it.

The brake's tests under load run the closed loop of ``pwr_sustained_settle``
(sustained and burst loops, ``SHORT_SHIFT`` 4, ``LONG_SHIFT`` 4,
``TICK_CYCLES`` 425) under 1.6 times the sustained demand, as the hold tests
do, with ``BRAKE_CAP`` at the ratio of accepted point 0 with a duty of 16,
``PERIOD`` 1, ``STEP`` 64 and ``DUTY_STEP`` 8. The ramp then takes 4 steps and
adds about 8 ticks to the event, so the event stays within the 12 ticks that
the hold tests allow for settling within 50 intervals.

* ``pwr_hold_brake`` brakes for three ticks centred on a tick at which the
  sustained loop runs, at ``INTERVAL_TICKS`` 1 and 1,000. The budget of the
  first run whose tick comes after the ramp's end must be within 2% of C of
  the budget of the last run whose tick came before the assertion. At
  ``INTERVAL_TICKS`` 1, ``PWR_LONG`` must be within 2% of ``PL_SUSTAINED``
  at every interval from at most 50 intervals after the ramp's end, and at
  1,000 at every tick from 64 to 200 ticks after it, for the reason given
  under Hold during throttle events. The scoreboard compares every core's
  ratio and duty with the reference model from the setup to the end, so
  the brake, its ramp and the power caps before and after it are checked
  in every cycle.
* ``pwr_brake_load`` enables every loop and the allocator and brakes for 20
  ticks. Besides the two rules above at ``INTERVAL_TICKS`` 1, ``PWR_SHORT``
  must stay at most 5% over ``PL_BURST`` for the 60 ticks after the ramp's
  end. The temperature loop runs with a target of 420, above the die's
  steady temperature, so it tracks without binding. The scoreboard runs as
  in ``pwr_hold_brake``.
* ``pwr_brake_burst`` runs the burst limit's conditions in place of the
  closed loop above: only the burst loop, KP 240 and KI 16, ``SHORT_SHIFT``
  4, ``LONG_SHIFT`` 7, ``ALLOC_EN`` set, ``LOOP_MARGIN`` 0, a leakage table
  of 0, and ``PL_BURST`` set so that the unconstrained power is 1.5 times
  it. As for the step at the limit, the loop settles for 16a (256) ticks
  after a step from idle, and ``PWR_SHORT`` must then be within 2% of
  ``PL_BURST``. The brake then holds for 20 ticks from 100 cycles after a
  tick, with the ``BRAKE_CAP`` and ramp above. ``PWR_SHORT`` must stay at
  most 5% over ``PL_BURST`` from the first tick after the release at the
  pin until 32a (512) ticks after the ramp's end, and its highest value
  there must come within 2% of ``PL_BURST``, so that the test fails if the
  limit never binds. The loop alone can settle up to about 1% under the
  limit with ``LOOP_MARGIN`` 0.

Every core is held until the ramp has raised its caps, so the ramp's end
acts as the step of the burst conditions, whose overshoot is taken until
32a ticks after it. The brake leaves the short average at about (15/16)^20,
28%, of the limit, so the release is a step from below the limit, and the
interface specification predicts 1.7% (large) and 1.0% (small) for it, as
for the step from idle to 1.5 times ``PL_BURST``.

The ramp's end is the cycle in which the reference model counts it. The
tests are in ``dv/tests/brake_load.list``, on both builds, and passed with
these figures:

===================================================  ==========  ==========  =====
Figure                                               Small       Large       Bound
===================================================  ==========  ==========  =====
``pwr_hold_brake`` at 1, budget change in % of C     0.17        0.18        2
``pwr_hold_brake`` at 1, intervals to settle         29          29          50
``pwr_hold_brake`` at 1,000, budget change in % of   0.00        0.05        2
C
``pwr_hold_brake`` at 1,000, worst ``PWR_LONG``      0.28        0.61        2
error in % from 64 to 200 ticks
``pwr_brake_load``, budget change in % of C          0.34        0.31        2
``pwr_brake_load``, intervals to settle              44          45          50
``pwr_brake_load``, worst ``PWR_SHORT`` over         -16.58      -16.57      5
``PL_BURST`` in %
``pwr_brake_burst``, worst ``PWR_SHORT`` over        -0.50       -0.06       5
``PL_BURST`` in %
===================================================  ==========  ==========  =====

The ramp took its 4 steps in 3 ticks after the release in every run of the
first two tests, so the brake stayed well within the 12 ticks of the hold
tests. At 1.6 times the sustained demand the sustained loop holds
``PWR_SHORT`` far below ``PL_BURST``, so the burst rule of
``pwr_brake_load`` is met with a wide margin and says little about the
burst loop.

In ``pwr_brake_burst`` the ramp ended 2,877 cycles (under 7 ticks) after
the release on both builds. The short average was at 30% of ``PL_BURST``
at the first tick after the release and at 43% at the ramp's end, where
the budget had reached C. It then rose to the limit without passing it, so
the worst figure is also the closest approach, within the 2% that the test
requires.

``chip_random`` and ``chip_random_estimator`` drive the brake in every
segment. A brake at a low cap hides every other cause bit, and a release
whose ramp must end has to hold PROCHOT_N, VRHOT_N and the thermal steps off.
An earlier stimulus that mixed the two into the whole segment took the
thermal cause from some seeds, so each segment is now split in two windows:

* The thermal window opens when the segment's setup is done. The line stays
  high, so the brake is idle from the reset. The segment's hot spell (one
  zone at 110 C for three ticks) starts in the window's first cycle, and the
  segment's lost acknowledge is looked for from then on. The window closes
  once the hot spell has started, the trip of a trip segment has ended, and
  the thermal, VRHOT and, with the PROCHOT_N input enabled, PROCHOT cause bits
  have each risen in the segment. If a cause is late, it closes at half
  of the segment's time after setup.
* The brake window takes the rest of the segment. Before its reset the
  software waits until the line has been released for 64 cycles, longer
  than any deassert width, so that no brake outlives the segment. The
  window opens with a short brake and, soon after its release, a calm brake
  that lands in its ramp. A pulse one cycle either side of the assert width
  follows, and random brakes fill the rest: long brakes, pulses one cycle either side of the assert width,
  high gaps one cycle either side of the deassert width inside a brake, and
  brakes that fall again soon after their release.

The calm brake is the one whose ramp must end. It releases PROCHOT_N and
VRHOT_N, cools every zone to 85 C, and starts no new second-socket
assertion, VRHOT_N change, thermal step, acknowledge window, table hold or
PROCHOT_FORCE until the ramp ends, ten ticks after the release or the
reset. The software commits a fast ramp for it: ``EN`` set, ``BRAKE_CAP``
at a ratio of 24 to 119, ``PERIOD`` 1, ``STEP`` 96 to 159 and
``DUTY_STEP`` 12 to 19, with PROCHOT_FORCE cleared, so that the ramp takes at
most three steps. The line is released once the acknowledge windows and
table holds that were running have ended and a sensor period has passed since
the cooling, or after eight ticks low.

Each segment's setup writes the filter widths (1 to 30), the fast ramp and
then a random value to one brake register, all in the setup's commit. After
that, one in three of the software's idle actions is a random commit of one
of the four brake registers, outside a calm brake, with a random strobe
pattern in one in five. ``EN`` is cleared in one in four ``BRAKE_CTRL``
writes, and ``BRAKE_CAP``, ``BRAKE_FILTER`` and ``BRAKE_RAMP`` take any
value of their ranges up to a ratio of 247, widths of 40, ``STEP`` 160,
``DUTY_STEP`` 12 and ``PERIOD`` 3. ``STATUS.VR_TIMEOUT`` is cleared only while the brake is idle,
because the end of a fault has no cycle at the ports. The brake draws from a
generator of its own, so the other processes keep their draws in order.

Every run prints ``SUMMARY brake`` lines with the model's filtered
assertions, ramps started, ramps ended, ramp steps, ramp ticks with the gate
closed and assertions during a ramp, the calm ramps that ended and the
cycles of both windows. For a run of 80,000 cycles it needs at least three
brake assertions, two ramps that end, one assertion during a ramp, two pulses
near the assert width and two random brake register commits, scaled as the
other counts are, and the brake's cause bit like every other cause bit.

Every entry of ``dv/tests/chip.list`` (``make test``) and all 200 of
``release/chip_seeds`` (``make release``) passed with this stimulus,
among them large seeds 6018, 6023, 6038, 6042 and 6050, which the earlier
stimulus failed. The table gives the median and, in parentheses, the least
count over the runs of each build and length, both tests together:

==================================  ===========  ===========  ===========  ===========  ========
Count                               Small        Small        Large        Large        Least at
                                    60,000       30,000       28,000       20,000       80,000
==================================  ===========  ===========  ===========  ===========  ========
runs                                7            102          52           50
brake assertions                    50 (36)      22 (13)      19 (13)      21 (15)      3
ramps started                       47 (37)      22 (12)      19 (12)      21 (14)
ramps that end                      4 (4)        4 (3)        4 (3)        4 (4)        2
calm ramps that end                 4 (4)        4 (3)        4 (3)        4 (4)
ramp steps                          15 (13)      13 (8)       10 (6)       11 (8)
ramp ticks with the gate closed     40 (25)      8 (1)        4 (0)        6 (1)
assertions during a ramp            42 (28)      14 (4)       11 (5)       13 (6)       1
pulses near the assert width        14 (7)       7 (3)        7 (3)        7 (4)        2
gaps near the deassert width        6 (3)        2 (0)        1 (0)        2 (0)
random brake register commits       16 (12)      6 (4)        4 (4)        4 (4)        2
thermal cause rises                 131 (69)     81 (41)      562 (319)    467 (150)    1
brake cause rises                   243 (124)    156 (82)     1061 (742)   1039 (752)   1
==================================  ===========  ===========  ===========  ===========  ========

The large runs of 20,000 cycles are ``chip_random_estimator``'s release
entries. A calm ramp ended in at least three of the four segments of every
run. Ramps that start under other events seldom end before the next brake
or the reset.

The brake checker (``dv/checkers/kpu_brake_checker.sv``) holds the same
bounds in every test. It is two checkers, and every property is a clocked
assertion of one expression, in the form that the proofs take.

* At the ports of ``kpu_top`` it models the shadow and active copies of
  ``TIMEBASE``, ``PIN_CTRL``, ``DUTY_CTRL`` and the brake registers from the
  APB transfers, and the timebase that times each commit. After
  ``pwrbrk_n_i`` has been low for W + 8 cycles with ``EN`` set, every
  core's ratio must be at or below ``BRAKE_CAP.RATIO`` (``a_ratio_capped``),
  and from a whole frame later, every window of 32 slots must hold at most
  ``DUTY`` times ``SLOT_CYCLES`` enabled cycles (``a_duty_capped``). The
  slots of a lower duty are a subset of those of a higher one, so this
  holds however the duty moved in the window. For 6 cycles after a commit
  the looser of the two copies applies. ``prochot_n_oe`` must stay low
  while ``PROCHOT_OUT_EN`` is clear, and must not move in the 4 cycles
  after a change of the brake's filtered state, modelled from the pin,
  unless a sensor sample came in the 8 cycles before the move (the bound
  from ``sensor_toggle``) or a commit in the 16 before.
* The same checker reads P and Q from the outputs ``brake_ratio`` and
  ``brake_duty`` of ``kpu_resolve_brake`` through a hierarchical reference
  in its bind, because neither is at a port of ``kpu_top`` and the cores
  follow them during the ramp. Every core's ratio must be at or below the
  highest P of the cycle and the 2 before, or the 5 before in the cycles
  just after the modelled filtered state asserts (``a_ratio_present``). A
  commit moves P at edge 2 and the cores at edge 4, and the pin moves P at
  edge 3 + W with the cores due by W + 8. Every window of 32 slots must
  hold at most Q times ``SLOT_CYCLES`` enabled cycles, with Q the highest
  from 5 cycles before the window to its end (``a_duty_present``). Every
  other source only lowers a core, so both rules apply in every state (P
  and Q rest at 255 and 32 while the brake is idle). The hierarchical
  reference keeps this checker off a flat netlist.
* At the ports of ``kpu_resolve_brake`` it forms the ramp, the period count
  and the gate from the specification, the gate from ``plane_caught_up``
  and the hold-off of P and Q. P and Q may rise only at a period boundary
  with the gate open and by at most the programmed step, take the lower of
  themselves and ``BRAKE_CAP`` in every cycle in force, fall out of force
  only to a lowered field, rest at 255 and 32 while idle, and equal the
  next values of the cycle before. ``HW_STATE.BRAKE_RAMP`` must follow the
  ramp one cycle late.

The cap rules of the second checker are proved on ``kpu_resolve_brake``
alone with two planes, to 40 cycles (the formal notes). The rules that
hold the cores at or below P and Q are not proved and are checked in
simulation only.

Each core's gate bit is checked in every test by the resolver's slice
checker (``a_gate_bit``), formed from the catch-up test of the hold, the
own cap against the P behind T with the core's h clear, and the plane's
flag of other events below P or Q. The resolver proof checks the same bit
with the own cap and P taken from its ports. The ramp monitor of the brake
tests keeps H for each core and restarts it only at a step that raises
that core's target in the model.

Current limiter unit
--------------------

We verify ``kpu_icc`` on its own in a unit testbench, ``dv/icc/tb_icc.sv``,
against a bit-exact model written from the Current limiter section of the
interface specification, the limiter part of the top-level reference model
(``dv/env/kpu_icc_model.svh``), which the unit bench drives at the unit's
own ports. The model steps at
every rising edge on the inputs as they stand there and predicts every
output of the unit: peak source and peak event, current cap and its source
flag, peak state, valid, stale, held sample, average, the three status
pulses, the three event pulses per plane and ``run_busy``. The testbench compares all of
them in every cycle and stops at the first mismatch with its cycle, plane,
expected and seen value. A cycle watchdog ends a hung run. The same class
carries a double-precision copy of the loop for the quantization bound.

The regulator current plant (``dv/plant/kpu_imon_model.sv``) sends each
plane's code by the contract of the sensor channel, at its own period of 64
to 1,024 cycles and a phase that drifts against ``clk``, with every pin
change kept clear of the clock edges. A test sets the current directly, or
turns on the plant, whose current is g times the applied ratio and duty plus
a leakage, with a uniform noise of up to 2 codes per sample. In closed loop
a resolver stand-in gives each plane the lowest of its demand and the caps
in force behind three stages, applies a higher target only after
``DWELL`` cycles (the raise rule with ``HYST`` 1), and drives the plane's
held flag from a binding event cap until the plane has caught up. The peak
source in force through the stale flag alone is an own limit there, not an
event. Ticks come from a counter with the timebase's phase.

The unit bench is the test runner's second bench. Its list folder is
``dv/icc/``, beside ``dv/tests/`` of the chip bench, and ``make test`` runs
the rows of both in one batch, in which each bench compiles once for each
build (8 and 2 planes). Its rows follow the same rules as every other test:
the known issues list, the batch's wall-clock limit, the durations in
``dv/tests/durations.txt`` and the summary line ``N passed, N failed``.
``make test LIST=icc`` runs the unit bench alone, ``TEST=icc_settle`` one
of its tests, and ``RTL`` points both benches at another RTL folder.

===========================  ===================================================  ==========================================
Test                         Stimulus                                             Checks beyond the per-cycle comparison
===========================  ===================================================  ==========================================
``icc_peak_hyst``            per plane, samples at LIMIT - 1, LIMIT, LIMIT -      the peak state after each sample and at
                             HYST, one below it, LIMIT + 1, then 0 with HYST      edge 2 after each LIMIT or HYST change
                             above LIMIT, and LIMIT lowered below and raised
                             above the held sample
``icc_unit_peak_latency``    toggles at random points of the cycle, setting and   ``peak_cap_active`` at edge 4 (MEASURE)
                             clearing the state, three times per plane
``icc_unit_stale``           no sample after reset, one sample, a plane that      stale and its event and status at the
                             stops reporting during loop runs, then STALE 0       edge after the STALE-th tick, the peak
                                                                                  source of a stale enabled plane, the
                                                                                  end of stale at the next sample, frozen
                                                                                  sample, average and cap
``icc_enable``               currents above LIMIT and the target with every       no source active while disabled, only the
                             plane disabled, each plane enabled alone, then       enabled plane's sources, caps at R15
                             ``LOOP_EN`` cleared                                  with ``LOOP_EN`` clear
``icc_settle``               the settling conditions of the specification at      runs to settle after each step within 50,
                             ``SHIFT`` 2, 3 and 4 with the table's gains,         and the worst difference of the fixed-
                             ``ICC_SUSTAINED`` 400 to 660, g stepped by 1.25,     point and double-precision averages
                             0.8, 1.5 and 0.67 from a settled loop, 110 runs      from run 50 of each step within 1% of
                             per step                                             ``ICC_SUSTAINED`` (MEASURE)
``icc_floor``                ``ICC_SUSTAINED`` below every plane's current at     floor pulses and every cap at R0, none
                             point 0                                              with a reachable target or ``LOOP_EN``
                                                                                  clear
``icc_backoff``              the back-off conditions of the specification         runs to settle within 50 after steps to
                             (``SHIFT`` 3, ``ICC_SUSTAINED`` 400 to 480, LIMIT    1.25 and 1.5 times LIMIT, and the trips
                             1.25 times the target, ``CAP_CURRENT`` 60 and 16,    (reported, no bound)
                             ``BACKOFF`` 8)
``icc_backoff_walk``         the same conditions, one step to 1.5 times LIMIT     the cap at most ``BACKOFF`` below Amax
                                                                                  in the cycle after every back-off, runs
                                                                                  to settle within 50, and the trips
                                                                                  (reported, no bound)
``icc_backoff_window``       KP 0, a LIMIT commit placed at every cycle of a      a back-off at every rise with the cap
                             run in turn, then a rise on stale planes             lowered in the next cycle, and none on a
                                                                                  stale plane
``icc_backoff_held``         KP and KI 0 at R15, a rise on held planes, on        cap unchanged at R15 after a held or
                             raising planes, then on free planes                  raising rise, 8 below the applied ratio
                                                                                  at once after a free one
``icc_backoff_brake``        KP and KI 0 at R15, every plane's held flag set and  no sample eligible and the average
                             the brake below its top, senders stopped, samples    unchanged, cap unchanged at R15 without
                             of 300 then 600 then a rise, with the brake's        the flag or with a raise, 8 below the
                             caught-up flag never set, set from the cycle before  applied ratio at once with the flag over
                             the rise's first cycle to the cycle after it with a  the interval
                             raise in flight, and set over the held sample's
                             interval up to the rise
``icc_backoff_caught_up``    as ``icc_backoff_brake``, with the caught-up flag    8 below the applied ratio at once, one
                             set from the cycle before the rise's first cycle to  back-off per plane, cap unchanged at 192
                             the cycle after it only, no raise, then the held     after three runs, the first sample not
                             flag clear, P 200, KP 64, KI 32 and a positive       eligible and the second eligible, cap 199
                             error, then two samples of 300, then the brake at    (P - 1) after three more runs under the
                             its top                                              brake, above 199 after it
``icc_eligible_interval``    KP and KI 0, senders stopped, five cycles with the   average unchanged for three runs after
                             held flag and the caught-up flag set between two     the first sample of 800, risen after the
                             captures, a sample of 800, then the same code with   second
                             a free interval
``icc_eligible_reset``       KP and KI 0, senders stopped, a reset whose first    average 0 after the first sample with the
                             cycle out of reset has the held and caught-up flags  flag after reset, above 0 with the flag
                             set, then one with them set in its last reset cycle  in reset only
                             only, one sample after each
``icc_eligible_stale``       KP and KI 0, senders stopped, ``ICC_STALE`` 2 until  average unchanged after the first and
                             every plane is stale, then three samples of 800      second samples, risen after the third
``icc_run_caught_up``        a back-off to 192, free runs with KP 64 and KI 0,    cap above 192 after the free runs, cap
                             then the held and caught-up flags set with the       and integrator unchanged run after run
                             brake below its top, KI 32 and a positive error,     with both errors, lower at each run once
                             then a negative error, then the held flag clear      the held flag is clear
                             under the brake
``icc_run_capped``           KP 64, KI 32, held flag clear, senders stopped, P    u and I at every run equal to the
                             200 with a negative error, then a positive one,      formulas worked out in the test from I,
                             then P 150 with the cap at 199, then P 255           u and the average, bounded by
                                                                                  ``max(P - 1, u)`` and
                                                                                  ``max((P - 1) << 8, I)`` from before the
                                                                                  run; both below 180 after the negative
                                                                                  error, cap 199 and I ``199 << 8`` after
                                                                                  the positive one, cap 199 under P 150,
                                                                                  above 199 at P 255
``icc_backoff_flag``         KP 64, KI 32, P 255, senders stopped with every      u and I at every run equal to the
                             sample at 300, a back-off to 192 with                formulas worked out in the test from I,
                             ``ICC_SUSTAINED`` 400, three runs, one sample of     u, the average and the tracked back-off
                             300, two runs, then a second back-off with           flag, with e as ``min(e, 0)`` while it
                             ``ICC_SUSTAINED`` 100 and three runs                 is set; cap 192 and I ``192 << 8`` after
                                                                                  the first three runs, both above them
                                                                                  after the sample, both below them after
                                                                                  the negative error
``icc_stale_peak``           KP and KI 0, every plane enabled, one sample above   peak event clear in every cycle in which
                             LIMIT, no sample for 20 ticks after the plane is     the plane is stale and set otherwise,
                             stale, then one more sample above LIMIT              peak state set and source in force
                                                                                  throughout
``icc_enable_commit``        KP and KI 0, the loop enabled from reset at the      the run's cap at the new R15 (240, 200,
                             tick of a table with another R15, then again after   160), not in force, on free and held
                             a run with the loop off, on free and held planes     planes
``icc_held``                 load steps while each plane is held or raising,      cap and average unchanged while held,
                             then released                                        settling after the release
``icc_held_commit``          KP and KI 0 at R15 100, every plane held and one     cap at 100 and in force after a run with
                             stale, a table with R15 240 at a tick, then 100      R15 240, out of force again at 100
                             again
``icc_unit_tick_min``        ``TICK_CYCLES`` 1, 2, RL, RL + 1 and random          ticks taken and dropped by the model
                                                                                  against a count from the tick line, and
                                                                                  the design's runs
``icc_unit_reset``           reset in a peak state, in a run and at random, and   every state cleared
                             resets under senders with a 64-cycle period
``icc_random``               200 random changes of every field, tick period,      the per-cycle comparison only
                             dwell, held and raising flags, P, table ratios,
                             plant and period, with resets
===========================  ===================================================  ==========================================

The bench forms the eligibility of each held sample itself, from the
toggle pins and the three flags by the rules of Held plane and Capture and
validity, so that a test can check the condition it has set up. Its own
back-off check judges the held, raise and caught-up flags in the rise's
cycle. Every cap and peak event is compared with the model.

One choice of the testbench goes beyond the specification. ``run_busy`` is
modelled high from the cycle after a taken tick to cycle RL. The back-off
tests let the loops settle before they lower LIMIT, because a plane whose
current is above LIMIT when its loop is enabled starts from R15 under the
peak cap.

The bench needs the unit's peak event output, so it does not compile on an
RTL without it. On the current RTL all 62 rows of both builds matched the
model in every cycle. The settling took 10 to 14 runs, the quantization
difference was 0.22% to 0.46%, the back-off settling took 15 to 23 runs and
the walk 17 to 33, with 3 to 30 trips per step, and the peak path took 4
edges. The tests of the eligibility interval, the first sample after reset
and the caught-up back-off fail on an RTL without the interval rule and the
caught-up back-off, and ``icc_run_caught_up`` fails on one whose runs treat
a held plane that has caught up under the brake as not held.

Current limiter, closed loop
----------------------------

These tests close the current loops at the top, through the regulator
current plant of the testbench, the resolver, the sequencer and the
allocator, with the scoreboard comparing every core's ratio and enable and
the tests comparing ``ICC_STATE`` and ``STATUS`` bits 17 to 19 with the
reference model around each read. The plant's current is a leakage plus g
times the mean of ratio, enable and activity, at the VID over the boot VID,
with a noise of up to 2 codes. Unless a row says otherwise, the settling
conditions of the specification apply: ``TICK_CYCLES`` and ``DWELL`` 425,
``HYST`` 1, ``CAP_CURRENT`` 60 and 16, ``BACKOFF`` 8, ``ICC_PEAK.HYST`` 16, a
table from R0 20 to R15 240 with the boot VID on every point of ratio 80 or
more, and ``ICC_STALE`` by the rule of the regulator telemetry. The list is
``dv/tests/icc_loop.list``.

=======================  ===================================================  ==========================================
Test                     Stimulus                                             Checks
=======================  ===================================================  ==========================================
``icc_loop_settle``      ``SHIFT`` 2 and 4 with the table's gains,            runs to settle within 2% after each
                         ``ICC_SUSTAINED`` 400 to 660, settled ratios 150     step, target 50, and the fixed-point
                         to 180, g stepped by 1.25, 0.8, 1.5 and 0.67         against the double-precision average
                         through the workload's activity, 100 runs a step     from run 50, target 1% (MEASURE)
                         (the large build splits the steps over two rows)
``icc_floor_flag``       ``ICC_SUSTAINED`` 30, below the leakage alone,       ``ICC_FLOOR`` and ``irq`` set, every cap
                         then cleared, then 1000                              and core at R0, set again by the next
                                                                              run, clear with the limit above
``icc_alloc_caps``       sustained power loop and allocator on, plane 0       ``PWR_LONG`` within 2% of
                         held by its current loop, the cores of plane 1       ``PL_SUSTAINED`` inside 50 intervals
                         (half of them in the small build) by ``SW_CAP``      (MEASURE), own caps bound, the free cores
                         70, demand step from idle                            above the mean share
``icc_loop_dvfs_raise``  LIMIT 1.25 times ``ICC_SUSTAINED``, PROCHOT_N        caps unchanged through the raise, no
                         until every plane lowers to point 0's VID, release   peak trip in the 40 runs after it
                         with a regulator slew of 2,000 cycles a VID step
``icc_backoff_settle``   back-off settling conditions, steps to 1.25 and      trips (MEASURE, no target), runs to
                         1.5 times LIMIT. With a 20-tick brake from a loop    settle within 2% inside 50. With a brake
                         settled at LIMIT 1023, the step to 1.5 comes two     every plane trips, the ramp ends within
                         runs into the ramp at the reset ``BRAKE_CAP``,       300 runs of the step and the average
                         ``PERIOD`` 4 and ``STEP`` 32 (``+ICC_RAMP=1``), or   settles inside 50 runs of its end (ramp
                         in the middle of the brake at ``BRAKE_CAP`` 136 and  length and trips MEASURE, no target)
                         32, ``PERIOD`` 10 and ``STEP`` 8, with the current
                         at P 1.5 times LIMIT (``+ICC_RAMP=2``)
``icc_tick_min``         ``TICK_CYCLES`` 16, every power loop, the            dropped ticks of the limiter against
                         allocator and every current loop on, demand step     the model, none in the small build and
                                                                              every other one in the large build
                                                                              (count printed)
``icc_loop_pulses``      PROCHOT_N, VRHOT_N of plane 0 and PWRBRK_N pulses    every held plane's cap unchanged in the
                         of 1,800 cycles on settled loops                     runs of the pulse and until its cores
                                                                              are back
``icc_commit_fields``    80 commits of random values of every limiter field   ``ICC_STATE`` and the status bits after
                         at ``TICK_CYCLES`` 8 (small) or 16 (large) and       each commit, and commits counted at
                         ``INTERVAL_TICKS`` 3                                 taken and at dropped ticks
=======================  ===================================================  ==========================================

The double-precision copy of the loop closes its own loop on the same plant,
workload and noise draws, at its real output. ``icc_loop_settle``,
``icc_floor_flag``, ``icc_alloc_caps``, ``icc_tick_min``,
``icc_loop_pulses``, ``icc_loop_dvfs_raise`` and ``icc_commit_fields`` pass
on both builds, and ``icc_backoff_settle`` on the small build. In ``make
test`` on the present RTL the settling of ``icc_loop_settle`` took 10 to 43
runs and the quantization difference was 0.21% to 0.92%. The three failing
rows of ``icc_backoff_settle`` (large) are in the known issues.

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
each source the sole winner, and two sources tied             ``res_overlap_random``, ``droop_sole_winner``,
                                                              tests of ``brake.list`` (brake)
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
allocator overrun                                             ``alloc_overrun``
event dropped while pending, ring wrap                        ``telem_log``
residency read during a fold                                  ``telem_read_race``
brake from idle, again in a ramp, EN cleared in force         tests of ``brake.list``
ramp step, saturating step, closed and held-off ticks, end    tests of ``brake.list``
brake cap lowered in force, in a ramp, at rest                tests of ``brake.list``
limiter peak assert and release on every plane                ``icc_peak_trip``, ``chip_random``
limiter stale on an enabled and on a disabled plane           ``icc_stale``, ``chip_random``
limiter back-off, dropped tick, floor flag                    ``icc_backoff_settle``, tests of
                                                              ``brake.list`` (ticks), ``icc_floor_flag``
current peak and current caps each the sole winner and tied   tests of ``icc_top.list`` and
                                                              ``icc_loop.list``
residency slots 10 and 11 counting                            ``icc_telemetry``
============================================================  ==========================================

Current limiter at the top
--------------------------

These tests drive the regulator current telemetry of ``tb_top`` per plane
and check the limiter through the top's ports and registers. The
scoreboard compares every cycle with the reference model, and each test
also checks the outcome that the interface specification states. Cycles
are counted as the scoreboard counts its samples, so a toggle first seen
in cycle c has its edge 1 at the end of cycle c, and a commit at boundary
b has its edge 1 at the end of b.

==========================  ==========================================================
Test                        Stimulus and checks
==========================  ==========================================================
``icc_peak_trip``           trip and release of plane 0 within the bound, a plane
                            whose regulator stops reporting capped once stale, the
                            limiter's readbacks against the model
``icc_peak_latency``        a code above ``LIMIT`` on one plane, idle, during
                            register writes, two cycles before a commit, during a
                            regulator lowering, during a brake ramp, during a
                            limiter run and during an allocator run; ratio and
                            enable of every core of the plane within 10 cycles,
                            every other core unchanged, worst case printed
``icc_hysteresis``          samples at ``LIMIT - 1``, ``LIMIT``, ``LIMIT - HYST`` and
                            one below, ``HYST`` above ``LIMIT``, a commit that
                            raises the release level (state still set in cycle
                            b + 1) and one that lowers ``LIMIT`` below the held
                            sample (state clear in b + 1, cores capped in b + 5 and
                            b + 6)
``icc_stale``               every regulator silent from reset; no core capped
                            before the stale flag, the flag in cycle 8 * 425 + 1,
                            the enabled plane capped 3 and 4 cycles later,
                            ``STATUS.ICC_STALE`` and ``irq`` one and two cycles
                            after the flag, event 0x62 per plane, the end of stale
                            at a sample, and each plane enabled alone (edges 5
                            and 6)
``icc_commit_latency``      ``CAP_CURRENT`` lowered under a stale plane's peak source
                            (edges 4 and 5) and ``LIMIT`` lowered to a held sample
                            (edges 5 and 6)
``icc_locks``               the power group refuses every ``ICC_*`` register and
                            ``GAIN_CURRENT`` but not ``CAP_CURRENT``, the resolver
                            group refuses ``CAP_CURRENT``, each with ``pslverr``
                            and no change
``icc_reset``               reset in mid-peak, in a limiter run and with every plane
                            toggling through it, each followed by an access in the
                            first cycle after reset and the reset readbacks
``icc_telemetry``           ``ID`` revision 3, a peak and its back-off on the last
                            plane, its stale state, events 0x60 to 0x62 with their
                            index, ``STATUS`` bits 17 and 18 through ``IRQ_EN``,
                            ``HW_STATE`` and ``ICC_STATE`` per plane, residency
                            slots 9 to 12 of the first and last plane
``icc_top_eligible``        every plane reports on request once a tick at ``SHIFT`` 2
                            with ``LOOP_EN`` clear, and a PROCHOT_N pulse of 60 cycles
                            follows one capture; the next sample comes 100 cycles
                            after the cores are back, and one more three ticks later;
                            ``ICC_STATE.AVERAGE`` of every plane read after each run's
                            write and followed through the average's formula; 2,900
                            cycles
``icc_brake_no_windup``     loops bound near ratio 160 on a plant of 40 codes plus 3
                            per ratio unit, ``KP`` 0 and ``KI`` 32, then a brake to P
                            60 with ``ICC_SUSTAINED`` raised from 490 to 800 once the
                            cores are at P: every cap and ``AVERAGE`` as first read
                            under the brake in every run of the brake, and in every
                            run of the ramp while P (the reference model's, read
                            after the run) is below the cap; once P has passed it,
                            the cap at or below the larger of its held value and
                            P - 1 in every run, and above its held value in at least
                            one; every cap at R15 within 40 runs after the ramp; a
                            second brake with the plant stepped to 640 codes at P and
                            ``ICC_SUSTAINED`` at 490: cap and ``AVERAGE`` hold in
                            every run; 12,400 cycles
``icc_brake_backoff_at_p``  a code above ``LIMIT`` on every plane with the cores
                            caught up at P 136 under the brake, ``BACKOFF`` 8, gains
                            of 0; ``ICC_STATE[0].CAP`` reads 128 in the cycle after
                            the peak state's rise, every plane's cores return to 128,
                            and the ramp with ``PERIOD`` 2 and ``STEP`` 16 ends at its
                            16th tick; 4,200 cycles
==========================  ==========================================================

The latency conditions are those that the specification lists for the
peak path, and each is placed before the trip from stated cycles (the
commit boundary from the register model, the limiter run from its tick,
the allocator run from cycle 40 after the tick). Both builds measure 7
cycles to the ratio and 8 to the enable in every condition, against the
bound of 10.

``STATUS.ICC_FLOOR`` and a residency high word above 0 are not reached by
these tests.
