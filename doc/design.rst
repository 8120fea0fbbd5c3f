Kintore-PCU design notes
========================

The PCU is one synchronous controller on ``clk`` (425 MHz, 2353 ps in ASAP7 at
the slow corner) with one synchronous active-low reset. Work with a cycle
budget (pins, sensors, droop, the resolver and the duty modulators) is done in
parallel slices every cycle. Work with a microsecond budget (power estimate,
control loops, budget allocation) is time-multiplexed on shared datapaths with a
stated cycle bound.

Block diagram
-------------

::

   prochot_n_i, vrhot_n_i, -> kpu_pin ----------------------+
   pwrbrk_n_i                    ^ therm_hot                 | prochot_ext, vrhot, brake
   sensor_code/toggle -----> kpu_sensor --- zone_warm, hot --+--> kpu_resolve --> m_clk_ratio
                                 |                           |    (per core)  --> core_duty --> kpu_duty --> core_clk_en
                                 +-- thermtrip_n             |                --> core_skip
   droop_margin -----------> kpu_droop ---- skip, heavy -----+
   activity ---------------> kpu_power --> kpu_loop --> kpu_alloc -- power_ratio
                                                                     ^ ceiling
   m_vr_vid/req/ack <------> kpu_dvfs <--- plane need ---------------+
   APB ---------------------> kpu_reg (shadow/active, status, timebase) --> every unit
                              kpu_telem (residency, event log) <-- causes, events

Units
-----

==============  ===============  ==========================================================
Unit            Module           Job
==============  ===============  ==========================================================
pin             kpu_pin          PROCHOT_N, VRHOT_N and PWRBRK_N synchronizers, deglitch
                                 filters, open-drain drive, release blanking, modes
sensor          kpu_sensor       capture, trim, range and stale checks, zone and chip
                                 maxima, two thresholds with hysteresis, THERMTRIP_N
resolver        kpu_resolve      per-core merge of every cap, dwell and hysteresis,
                                 voltage ceiling clamp, clock generator handshake, the
                                 power brake's present caps, release ramp and ramp gate
duty            kpu_duty         one per core, enabled slots in bit-reversed order
register        kpu_reg          APB4 slave, shadow and active registers, commit, locks,
                                 sticky status, interrupt, timebase
droop           kpu_droop        per-core light and heavy thresholds, quiet-time release
power           kpu_power        weighted activity, leakage table, short and long averages
loops           kpu_loop         three PI loops on one shared, pipelined datapath
allocator       kpu_alloc        water-filling over priority classes
DVFS            kpu_dvfs         per-plane voltage need, ceiling, regulator handshake
telemetry       kpu_telem        residency counters and event log
==============  ===============  ==========================================================

The wrapper ``kpu_sync`` holds every two-flop synchronizer and resets to a
chosen level. The PCU gates no clock of its own. The telemetry
counters use a RAM wrapper (flops at or below 4,096 bits, a PDK macro above).

Shared definitions
------------------

``rtl/include/kpu_defs.vh`` holds every width, register offset, field position,
reset value, cause bit and event code. Each module includes it inside its body.
The C header for software (``sw/kpu_regs.h``) and the testbench's register
model are written from the interface specification, and a test compares them
with each other and with the RTL through APB.

The header also gives the resolver's shared sources their indices
(``SHARED_PROCHOT`` to ``SHARED_BRAKE``), which set the order of the per-plane
stage 0 merge, and their count ``SHARED_SOURCES``. A new chip or plane source
takes the next index and raises the count. The slice's shared cause ports are
sized by number, because a port list cannot see the header, so they must be
widened with the count. Lint reports a width mismatch at the slice instances.

The resolver's ratio and duty minimum functions (``min_ratio``, ``min_duty``)
are in ``rtl/resolve/kpu_resolve_min.vh``, which ``kpu_resolve``,
``kpu_resolve_slice`` and ``kpu_resolve_brake`` include after the header. The
file list adds ``rtl/resolve`` to the include path for it. The slice uses
only ``min_ratio``, so slang's unused-function warning is suppressed for this
file in the lint settings.

Pipelines
---------

Pin path
~~~~~~~~

==========  ====================================================================
Edge        Register
==========  ====================================================================
1, 2        ``kpu_sync`` flops of PROCHOT_N, VRHOT_N and PWRBRK_N (reset
            released)
2 + W       filter state after W consecutive differing samples
==========  ====================================================================

The external state sent to the resolver is an OR of registers: the filter
state, the drive register and the blanking state. The drive register
(``prochot_n_oe``) registers the sensor unit's hot state, so drive never
depends on the input.

Sensor path
~~~~~~~~~~~

==========  ====================================================================
Edge        Register
==========  ====================================================================
1, 2        toggle synchronizer
3           edge detect and code capture
4           trim, range clamp, validity, compare flags against T0, T0 - H0,
            T1, T1 - H1 and TRIP
5           zone warm, chip hot, trip latch; zone maxima start
6           ``thermtrip_n`` and ``prochot_n_oe`` output registers
==========  ====================================================================

The zone maximum is kept off the drive path. A zone is hot when any valid
sensor of it is at or above T, which is exactly when its maximum is.

The clamp and the high flag of edge 4 are gated by the low flag. With LOW
above HIGH, a code between them is therefore low only, and it raises no
high status bit or event.

Resolver and duty path
~~~~~~~~~~~~~~~~~~~~~~

==========  ====================================================================
Stage       Register
==========  ====================================================================
0           input and broadcast registers of every source and cap, and
            per plane the lowest of the PROCHOT, VRHOT, thermal,
            THERMTRIP, brake, current peak and current caps with flags of
            which ones set it, the lowest of the PROCHOT, VRHOT, thermal
            and event current peak caps alone, the ceiling, its top flag,
            the own ratio limit of the plane (lowest of the ratio of
            accepted point 15, the current cap and a stale-only peak
            ratio), its own duty limit (stale-only peak duty or 32) and
            the P that entered the lowest cap
1           target ratio T, target duty TD, no-droop target T', event
            flag (an event ratio cap below the own cap, or an event duty
            cap below the own duty), own cap (lowest of power cap,
            software cap and the plane's own ratio limit), a flag of the
            own cap below P, and per plane the flag of other events below
            the brake's caps
2           desired ratio D, desired duty DD, no-droop desired ratio D',
            ``m_clk_ratio`` = min(D, ceiling), cause vector, ``core_skip``,
            event hold bit h, window bit w, usable ratio (own cap while h
            is set, else the applied ratio), ramp gate bit
3           ``core_clk_en`` in ``kpu_duty``
==========  ====================================================================

The skip path has one register in the resolver, so the droop budget of three
cycles is the droop unit's port register, its state register and this one.

The event hold bit h of each core is set from the stage 1 event flag and
cleared once the core has caught up. The catch-up test compares T with the
next D, beside the ceiling compare of ``m_clk_ratio``, because the raise
rule itself compares T with the present D. The sequencer registers a top
flag per plane with its ceiling register, set when the next ceiling is at
or above the ratio of accepted point 15 or the next state is the fault
state, and the point 15 ratio with it. The flag, the own cap and the
ceiling therefore always come from one table. The window bit w takes h and
is cleared by the timebase tick, which reaches every slice without a
register so that w of the tick cycle closes the window. The usable ratio
and w go to the loop unit, which sums the first and counts the clear
second at the tick.

Droop path
~~~~~~~~~~

The margin code is registered at the port, compared and held in the state
register, and registered once more as ``core_skip`` in the resolver. The quiet
count is 16 bits per core.

Commit paths
~~~~~~~~~~~~

A commit loads every active copy at the end of the commit cycle (edge 1).
No unit registers its configuration again, so a field enters the pipeline
at the first stage that reads it. The edges below count from the commit
cycle.

=============================  ===========================================  ===============
Field                          Registers that take it (edge)                Cores' ratio
=============================  ===========================================  ===============
caps, ``SW_CAP``               resolver stage 0 (2)                         4
``PIN_CTRL`` mode, force       ``prochot_n_oe``, external state in          5
and ``VRHOT_EN``               ``kpu_pin`` (2)
thresholds and hysteresis      compare flags in ``kpu_sensor_channel``      6
                               (2), zone warm, chip hot and trip latch
                               (3), ``thermtrip_n`` and ``prochot_n_oe``
                               (4)
``DROOP_EN``                   droop state (2), ``core_skip`` (3)           5 (heavy)
accepted V-F table             accepted table after its check (2)           5 (point 0)
``BRAKE_CTRL.EN``,             present caps P and Q (2)                     4
``BRAKE_CAP``
``BRAKE_FILTER``               brake filter state (2), P and Q (3)          5
=============================  ===========================================  ===============

A threshold is compared with the values that the trim stage already holds,
so it skips the capture and trim stages of a new sample and reaches the
zone and chip states one edge after its compare flags.

DVFS sequencer
~~~~~~~~~~~~~~

Each plane has an eight-state sequencer. The need and ceiling lookups over the
accepted 16-point table take one registered stage each, and the check that
every core of a plane is settled takes one more. ``m_vr_ack`` passes a
``kpu_sync`` that resets to 1. The request decision puts the VID on
``m_vr_vid``, and ``m_vr_req`` follows a cycle later.

Each plane keeps two tick counts. One serves the lowering hold in idle and
the limit of a handshake phase or release wait, and restarts at every change
of state. The other counts the wait for a low acknowledge before a request.
One compare against ``DVFS_TIMEOUT`` serves both, with the count selected
by the state register alone, so the need compare stays off the timeout path.

Power estimator
~~~~~~~~~~~~~~~

Activity is summed per class over groups of 16 cores, then over the groups,
then weighted by four multipliers and accumulated per tick window, five stages
in all, with the window boundary delayed to match. The weights travel with
the activity through the first three stages, so each cycle is weighted with
its own active copy. One leakage datapath of nine stages serves the planes in
turn after each tick. The averages take three stages and show from cycle
T + 9, T being the tick cycle. Their shifts are registered in the tick cycle, before a commit at
that tick loads new ones.

Control loops
~~~~~~~~~~~~~

The headroom limit of the burst loop is computed first, in
``kpu_loop_headroom``. An adder tree sums the enabled cores' ratios every
cycle, and the sum is accumulated over the window with a count of its
cycles, both aligned to the power estimate's window by delaying the tick
beside the tree. The power estimate hands over the window's dynamic term and
leakage sum with the averages, which start the computation when they belong
to a tick the loops took. Beside it, ``kpu_loop_scale`` takes the burst error
into budget units with the same E and N and the short average less the
leakage sum, on a second radix-2 divider. The loops then run in fixed phases
and report the budget 40 cycles after the tick.

Each run registers its settings once and reads no active register after
that. ``LOOP_EN``, ``PL_SUSTAINED``, ``PL_BURST``, ``SHORT_SHIFT``,
``TEMP_TARGET``, ``KP``, ``KI`` and ``LOOP_MARGIN`` are copied from the
active registers in cycle 1, the first cycle in which a commit at the tick
is active. F and C are copied from their adder trees, which lag their inputs
by the tree depth (two stages in the small build, three in the large one).
R0 of a commit at the tick enters the trees in cycle 3, after the table
check and the R0 register, so F and C are copied in cycle 5 (small) or 6
(large). The copies are 206 flops in either build. They take the place of
the active registers and tree outputs that drove the same inputs before, so
no path gains logic.

The next tick comes 16 cycles after a taken one at the earliest, and the
core limits of a commit there reach the tree outputs in cycle 19 (small) or
20 (large), after the copy. A commit at a dropped tick therefore changes
nothing in the run in progress, and acts from the next taken tick. A taken
tick in cycle 41 replaces the copies at the end of its own cycle 1, so the
integrators are still clamped to the F and C of the run they close.

The cycles below are those in which each result is first registered,
counted from the tick:

=======  ==================================================================
Cycle    Step
=======  ==================================================================
1        settings of the run
5, 6     F and C of the run, small and large build
10       averages, dynamic term, leakage sum, E and N taken, the
         difference ``PL_BURST - S``, and the predicted average Sp
11       difference shifted by ``SHORT_SHIFT`` with its range flags, the
         three products of a byte of Pd and N, the sign and saturated
         magnitude of the burst power error ep, and ``D = S - Lk``
12       allowance Q (one 27-bit add and saturation), the lower two
         byte products added, the four partial products of ``E * |ep|``,
         13 by 8 at most, and the three products of a byte of D and N
13       ``max(0, Q - Lk)``, ``Pd * N``, the partial products of
         ``E * |ep|`` added in two pairs, and the lower two byte products
         of ``D * N`` added
14       second copies of E and ``Q - Lk``, ``E * |ep|`` (the pairs added
         above bit 13), and ``D * N``
15       five partial products of ``E * (Q - Lk)``, 13 by 12 at most, and
         the saturation check of the error quotient against ``2^16``
16       the two middle partial products added, and the two halves of the
         low product
16 - 31  error divider, one bit per cycle of ``2 * E * |ep| / (D * N)``
17       the middle sum added to the outer products up to bit 38, and the
         carry out of that add
18       ``E * (Q - Lk)``, the carry added to the bits above 38
19       saturation check of the quotient against ``2^15``
20 - 34  headroom divider, one quotient bit per cycle
32       error quotient plus one, for the rounding
33       burst error eb, halved, saturated and signed
34 - 40  loop run, with eb read in cycle 35, H first read in cycle 37,
         budget reported at 40
35       H clamped to F and C
41       integrators clamped and written
=======  ==================================================================

The loop run reads eb in cycle 35, in the phase before the burst loop's
products start, and loads it into the multiplier operand at the end of
that cycle. When the averages come one cycle late (at 11, after a dropped
tick), every step that follows them moves one cycle later, so eb is ready
at 34 and H at 36, each one cycle ahead of its read.

The widths are 25 bits for E, the allowance and its net of leakage, 10 bits
for N, 50 bits for the dividend and 34 bits for the divisor. The operands of
the partial products are split at bit 13, and the low product, 13 by 13, is
split again into a 13 by 7 and a 13 by 6 product. With 16-bit parts the
multipliers missed the cycle at the slow corner by up to 170 ps, because
synthesis builds their final add as a ripple chain, and a 13 by 13 product
still missed it by up to 25 ps. Each operand is also kept in a second
register, so every bit drives one multiplier, because synthesis times
fan-out before it buffers. The divider keeps a 34-bit
remainder and subtracts the divisor from 35 bits in each step. That
subtract is split at bit 17 with its upper half formed for both borrows (a
carry-select adder), because one 35-bit chain followed by the remainder
select missed the cycle. A quotient of ``2^15`` or more is above any C, and
the check ahead of the divider sends it to C.

The error divider has the same form. The sign and magnitude of ep come
from ``PL_BURST - Sp`` and ``Sp - PL_BURST``, formed side by side, so no
negate follows the subtract. The magnitude is at most ``2^15``, so it is 16
bits wide, and it is split into bytes while E is split at bit 13, which
keeps every partial product at 13 by 8 or less. The product ``E * |ep|``
is below ``2^40``. The divisor ``D * N`` is formed from bytes of D as
``Pd * N`` is. The divider forms 16 bits of twice the quotient, so the
product's top 25 bits start the remainder after the check, and its low 15
bits and a 0 enter one per step. Adding one and halving rounds to the
nearest integer, and a result of ``2^15`` or more, or a quotient that the
check found at ``2^16`` or more, gives the saturated magnitude ``2^15 - 1``.
A D of 0 or less, or an E of 0, gives ``2^15 - 1`` for a positive ep and 0
for a negative one, and both are flagged before the divider, because a D
of 0 would saturate the quotient whatever the sign of ep and an E of 0
would leave it at 0. The error is rounded rather than truncated, because a
truncated error biases the integrator towards zero by up to ``KI / 256`` of
a unit at every run, which the double-precision copy does not have. The scale
module keeps its own copies of E and of the error magnitude, so the
multipliers of the headroom limit see no more fan-out than before.

The KP and KI products of the loop run each take two stages (four 16 by 8
partial products, then one add), and the integrator update is split into the
sum, the tracking choice and the clamp. The burst loop's margin
``min(LOOP_MARGIN, H - B)`` needs no add of its own. H less ``LOOP_MARGIN``
is registered ahead of the budget phase and compared with every loop's
output beside the minimum tree, like the applied sum, which gives H less B
below the margin. In that case the burst loop, when the applied sum is not
short, takes H as its tracking point and ``-p`` as its operand in the budget
phase, in place of B and ``(LOOP_MARGIN << 8) - p``, so the tracking add
itself is unchanged. The burst output min(u, H) is formed
beside the PI output in the burst loop's output phase: the integrator less
``H << 8`` is registered one phase ahead, so the compare with H is one add
with the KP product, like the compares with F and C. The applied sum and the
floor and ceiling budgets come from pipelined adder trees of eight inputs per
stage.

The usable sum A* comes from the adder tree that summed the applied ratios
before, now fed with the resolver's usable ratios, and U from an adder tree
over the clear window bits with the same stages, both in
``kpu_loop_hold``. A copy of the tick delayed by the tree's stages (three
in the large build, two in the small one) samples U at every tick for the
residual, and the run's step of the same delay holds A* and U for the
loops when the tick is taken. ``NUM_CORES`` must be a power of two, which
both builds are, and any other size fails at elaboration.

=======  ==================================================================
Cycle    Step
=======  ==================================================================
10       residual d, with the sustained error e and PWR_LONG
11       reference Lr, e1 = max(0, e - (d >> 8)) and min(e, d >> 8)
12       partial products of min(e, d >> 8) and U
13       their sum with N / 2
14       e' of the sustained loop
15       sustained error register
30       temperature error e
31       partial products of e and U
32       their sum with N / 2, partial products of the halved error
         quotient and U, and the quotient's low bit times U plus N / 2
33       e' of the burst loop and its hold choice, and the temperature
         error register
=======  ==================================================================

The residual and its reference are 32 bits and are updated whenever the
averages of a tick arrive, with U and ``LONG_SHIFT`` sampled at that tick.
The decay step ``(d + 2^k - 1) >> k`` is formed as d shifted by k, plus one
when any bit shifted out is set, and it is registered in every cycle, so
the update at the averages is one subtract.

Each error is multiplied by U in two partial products, of its low byte and
of its upper seven bits. U below N fits in ``log2(N)`` bits, and a U of N
passes the error through unscaled. The partial products are registered
and added in the next cycle, and each multiplier has its own copy of U,
because a whole 15 by 7 product driven from one U register missed the
cycle at the slow corner by 40 ps. The rounded burst magnitude is the
halved quotient plus its low bit, so its partial products are taken from
the halved quotient beside the rounding, and the low bit times U joins
N / 2 as the third addend of the last add. A saturated magnitude takes
``(32767 * U + N / 2) >> log2(N)``, which is registered from U in every
cycle.

The error registers of the run hold e', which both products take. While
U is below N, an upward error keeps the proportional term of the loop's
last run with U equal to N. We keep that term as its operands: each loop
has a register of its KP gain and error operand, written in its issue
phase of every run that it makes with U equal to N, and cleared while the
loop is disabled. A run with U below N and an error above 0 loads the
held pair into the KP operand registers in place of the gain and e'. The
held product then reaches the output sum, the floor compare and both
tracking offsets through the multiplier, so the output stage, which is
the worst path of the design, has no select in front of its adder. The
choice is a register per loop, written beside the loop's e' (in the scale
module for eb, at cycle 14 for the sustained error and at cycle 32 for the
temperature error), so the operand select is driven from flops. The KP
and KI errors keep a register each, because the held pair replaces only
the KP operands, and each register drives two partial products.

Budget allocator
~~~~~~~~~~~~~~~~

Sixteen lanes take one group of 16 cores per cycle. A run is 14 passes over
the cores (the floors and class headroom, 12 steps of the search for the
level, and the final pass with the leftover units), 187 cycles in the large
build and 89 in the small one.

Each core's cap is bounded by its software cap, by R15 and by its plane's
sustained current cap, besides ``MAX``. The rule ``max(floor, min(max(MAX,
floor), SW_CAP ratio, R15, current cap))`` equals ``max(floor, min(MAX,
SW_CAP ratio, R15, current cap))``, because a ``MAX`` below the floor makes
both sides the floor. The lanes take the lower of the four in stage 1,
after the group select, and register it in place of ``MAX``. Stage 2 then
keeps one compare against the floor for the cap, as before, so its path
(the level product and the head) is not lengthened, and the run keeps its
length. Stage 1 held only the AND-OR select, which leaves room for the two
compare levels.

Runs start only at a budget report of the loops (``budget_valid``), and the
first pass starts in the next cycle. A report starts a run when its budget
differs from that of the last run, when the current cap of some plane in
the report cycle differs from the one that the last run read, or when a
commit has come since the last report. A commit is therefore not a start
of its own. The run latches every plane's current cap once, in the cycle
after its start, and every pass uses the latched caps, so a cap that the
limiter changes during a run cannot mix two values in one run. The commit
strobe sets a wait flag, discards a run in progress and drops any budget that waits for
one, and the next report starts the run. We need no strobe from the loops
for this, because every commit comes at a tick, and a report follows every
tick within 40 cycles:

* The loops take the tick. Its own report comes 40 cycles later, so one run
  takes the new configuration and the budget that the loops formed with it,
  and the caps of the commit's window reach ``m_clk_ratio`` 230 cycles
  (large) or 132 (small) after the tick, like those of any window.
* The loops drop the tick, because it came 40 or fewer cycles after the last
  tick they took. They are still in that tick's run, which reports 0 to 39
  cycles after the commit. The allocator run starts at that report with the
  new configuration and the budget of the earlier tick.

A report in the commit cycle itself starts the run one cycle later
(``late_report_reg``), because ``ALLOC_EN`` and the configuration that the
commit loads are active only from the next cycle. Started in the report
cycle, the run would not see an enable that the commit sets.

The lanes read the active configuration in every pass, so a run that a
commit meets would mix the old and new copies. It is discarded, and the caps
keep their old values until the commit's run ends. At the stated tick
lengths (above L, interface specification, Burst limit) every run ends before
the next tick, and no commit meets one.

A plane's current cap reads 255 while the source "current" is not in force.
The run reads the caps in its first pass cycle, when group 0 is selected,
and holds them in ``read_cap_reg`` for the later groups and passes. The
compare for a new run takes the live caps against the run's caps, which in
that first cycle are the live ones themselves, so a report there finds no
change. A changed cap during a run waits and sets ``ALLOC_OVERRUN`` as a
changed budget does. Until the current limiter is placed in ``kpu_top``,
the caps are tied out of force there, so this start never fires.

The ratio of V-F point 0 changes two cycles after a commit that loads an
accepted table. Each lane reads it in its second stage, which for group 0 is
the second cycle of a run, and the commit's run starts in the cycle after the
commit at the earliest, so it reads the new ratio. No other run can see the
change, since the commit discards any run in progress. The allocator
therefore needs no restart for a change of point 0. Point 15 comes from the
same register of the accepted table and is read in stage 1, in the first
cycle of a run, which is again no earlier than the new table.

A report that differs from the budget of the run in progress, or in whose
cycle a plane's current cap differs from the latched one, and that comes
before that run's last cycle (``finish``), sets ``pending_reg`` and
``STATUS.ALLOC_OVERRUN``. A changed cap therefore starts or waits exactly
as a changed budget does. The next run starts in the last cycle of the
current one, with the budget then on ``chip_budget``, which is that of the
latest report, and latches the caps in its own next cycle. A later report
before ``finish`` that equals the running budget, with every current cap
equal to the latched one, clears the wait. In the ``finish`` cycle the start
reads ``pending_reg`` as it stood before the report, so a waiting run starts
with the budget of a report in that cycle, also one equal to the running
budget. Without a run waiting, such a report starts the next run by the rule
of an idle allocator. A run is busy
for 186 cycles (large) or 88 (small) after its start, so only a report that
comes sooner than that after the start of the run in progress can set the
flag. Reports come 40 cycles after taken ticks, so it never sets at
``TICK_CYCLES`` of 425.

A loop run keeps the settings of its own tick (Control loops), so a commit
at a dropped tick crosses a run whose budget is that of the configuration
before the commit. The allocator applies that budget at once, because
waiting for the next taken tick would miss the bound, and it clamps every
core to its new floor and cap, so no core is asked for more than its new
``MAX``.

``ALLOC_EN`` is an active register. While it is clear, every cap reads 255,
no run starts, and a report clears the wait flag. The commit that sets it
also sets the wait flag, so the first run starts at the next report, and the
caps stay at 255 until that run ends.

Telemetry
~~~~~~~~~

Twelve RAM banks hold the residency counters of every core, one bank per
slot. Slots 0 to 7 count cause bits 0 to 7, slot 8 the cycles with none of
the eleven bits set, slot 9 the brake's bit 8, and slots 10 and 11 the
current limiter's bits 9 (current peak) and 10 (current). A sweep folds the
twelve pre-counters of one core per step, so the slot count sets the width
of the fold and the number of banks but not the sweep's period.

A low-word read of a counter takes the next fold slot for its own core, and
the sweep stands still in that cycle. Such reads fold at most once in seven
cycles. The register unit decodes the read in its setup cycle s, the
telemetry unit takes it at s + 1 and issues the fold at s + 2, the sum
returns at s + 5, ``win_ready`` rises at s + 6, and the next setup cycle is
s + 7 at the earliest. With N cores, the sweep therefore comes back to a
core within R cycles, the smallest R with R >= N + ceil(R / 7). A core that
the sweep passes over, because a fold of it is in flight or a read of it is
waiting, is folded by that read at most two cycles before or after the
pass. Two folds of a core are at most R + 4 cycles apart, and a pre-counter
counts at most that many cycles.

=========  =====  ============  ==============  ===========  ===========
Build      N      Sweep period  Between folds   RTL bound    Pre-counter
=========  =====  ============  ==============  ===========  ===========
large      128    150           154             164          8 bits
small      16     19            23              24           5 bits
=========  =====  ============  ==============  ===========  ===========

The RTL sizes the pre-counters from the rounder bound N + N / 4 + 4, which
covers R + 4 for every build of 12 or more cores and gives the same widths.
The telemetry checker asserts that no core goes longer than a pre-counter's
full scale between folds. The pre-counters take 12,288 flops in the large
build and 960 in the small.

Each bank of the large build holds 128 counters of 48 bits (6,144 bits),
above the RAM wrapper's flop limit, so it is one ``fakeregfile_128x64``
macro. With the event log's two ``fakeregfile_64x64``, the large build has
14 macros, twelve of 128 by 64 and two of 64 by 64. The small build's banks
hold 768 bits each and stay in flops, so the small build keeps its two
macros.

The event log keeps one pending bit per source and picks the lowest in two
levels of 32-bit groups. The sources are ordered by event code and then by
index, so the current limiter's three events (codes 0x60 to 0x62, one
source per plane each) come after the commit's. With C cores, P planes and
S sensors there are 14 + 10P + 3S + C sources:

=========  ===================  ================  ======
Build      Without the limiter  With the limiter  Groups
=========  ===================  ================  ======
large      390                  414               13
small      68                   74                3
=========  ===================  ================  ======

Cycle budgets
-------------

=========================================  ========================================  =========  =========
Requirement                                Path                                      Design     Limit
=========================================  ========================================  =========  =========
PROCHOT_N to every core's ratio and        2 sync, W filter, stage 0, 1, 2, duty     2 + W + 4  2 + W + 6
enable
PWRBRK_N to every core's ratio and         2 sync, W filter, stage 0 with P and Q,   2 + W + 4  2 + W + 6
enable                                     1, 2, duty
threshold crossing to PROCHOT_N drive      2 sync, capture, trim, hot state, pad     6          8
threshold crossing to THERMTRIP_N          2 sync, capture, trim, 2-of-N latch, pad  6          8
droop code to ``core_skip``                port, compare and state, skip register    3          3
tick to every core's power cap (large)     loop 40, allocator 187, resolver 3        230        231
=========================================  ========================================  =========  =========

The measured values are printed by ``make test`` (lines starting with
``MEASURE``) and collected in the Kintore-PCU overview, Measured results.

Timing rules
------------

* At most one 32-bit add or one 16x16 multiply per stage.
* Min and max trees of more than eight 10-bit inputs are split across stages
  (the per-plane maximum of 16 desired ratios takes two).
* The 64-bit microsecond counter increments with a registered carry between
  its halves. Reading the low half latches a high half that matches it.
* No divide operator on signals. Interpolation uses power-of-two grid spacing,
  averages use shifts, and the allocator searches by successive
  approximation.
* Every counter that meets a programmed limit compares with greater-or-equal
  and saturates, so a commit that lowers a limit fires in the next cycle.
  The DVFS hold is compared only at a tick, where the need is sampled, so a
  lowered ``DVFS_HOLD`` fires at the first tick after its commit.

Rules added by the design review
--------------------------------

Each rule below answers a failing case in the design review record.

* Drive of PROCHOT_N comes only from the hot state and the force bit. While
  the chip drives, and through the release-blanking window that follows every
  fall of the drive, the external state is held asserted and the filter state
  is loaded as asserted.
* Sensors above range clamp to full scale and stay valid. Only stale, low and
  never-sampled sensors are invalid.
* The raise rule works on the desired ratio. A target that stays above the
  desired ratio by at least the hysteresis does not restart the dwell when it
  moves, and the desired ratio then takes the lowest target seen.
* The clock generator acknowledge is ignored for two cycles after every ratio
  change and after reset.

Rules of the sequencing, power and telemetry units
---------------------------------------------------

DVFS sequencer
~~~~~~~~~~~~~~

* The V-F table holds 16 points of (VID, maximum ratio), ascending. A plane's
  need is the VID of the lowest point whose ratio covers the plane's highest
  no-droop desired ratio.
* The ceiling is the ratio of the highest point whose VID is at or below the
  plane's safe VID, recomputed every cycle from the active table. The safe VID
  is the lowest of the acknowledged VID, any VID in flight and, after a
  timeout, the lower of the two VIDs of the failed handshake.
* Raising: request, wait for the acknowledge, then the ceiling rises.
* Lowering: the lower need must persist for ``DVFS_HOLD`` ticks. The target VID
  then becomes part of the safe VID, which lowers the ceiling. The sequencer
  waits at least two cycles for the clamp, then until every core of the plane
  is settled at a ratio the new VID supports, and only then raises the
  request. A need that rises before the request goes out abandons the
  lowering.
* Timeout: ``m_vr_req`` drops, the plane enters a fault state with
  ``STATUS.VR_TIMEOUT``, and the acknowledged VID is replaced by the lower of
  the old acknowledged VID and the requested VID. Only a later completed
  handshake raises it again.
* Every wait for a low acknowledge before a request (the boot wait, a raise
  due in idle, a held-back setup cycle and the lowering clamp) counts the
  ticks at which a request waits with the acknowledge high, and times out at
  ``DVFS_TIMEOUT`` like a handshake phase, with the safe VID as the
  acknowledged VID. The count holds while no request waits and restarts
  only while the acknowledge is low and at its own timeout, so a need that
  dips and rises again under a high acknowledge does not reset it. In the
  clamp the timeout wins over an abandon in the same cycle, which leaves
  the acknowledged VID at the target. A regulator that holds its
  acknowledge high with no request is therefore flagged, and the plane
  counts as caught up for the hold, where it would otherwise keep its
  cores' hold bits set and let the budget climb while they run at a
  lowered ceiling.
* After reset the voltage is unknown. The ceiling is the boot ratio, and the
  ``m_vr_ack`` synchronizer resets to 1, so only a low level sampled from the
  pin after reset permits the first request. Before the boot request, the
  sequencer waits until every core of the plane is settled at the boot ratio,
  because the regulator may still hold a high VID while the cores run fast.
  One handshake to the boot VID completes before any ceiling may rise.
* A table commit that is not monotone is refused, the old table stays active,
  and ``STATUS.VF_REJECT`` is set.

Power estimator, loops and allocator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The burst loop runs every tick on the short average predicted one loop
  latency ahead.
* The burst loop works on an error in budget units. The power error on the
  prediction is multiplied by the window's ratio sum E and divided by N
  times the short average less the window's leakage. In the small build
  one budget unit moves about seven power units and in the large build
  about one, so a loop on the power error had seven times the gain in the
  small build, and with KP 240 it swung by up to 94% of C at short windows.
  In budget units KP and KI mean the same loop gain in both builds. The
  power per unit is taken from the short average and not from the window's
  Pd, as the headroom limit takes it, because one quiet window then scales
  a small power error into a saturated one. The tracking rule takes that
  proportional term off the integrator, so the budget went from the
  settled value to C and then to F. The sustained and temperature loops
  run at each interval on their own errors.
* ``SHORT_SHIFT`` is held to 4 to 7 in the register file, because only
  these windows meet the burst bound with the budget's latency and keep the
  headroom limit's step for one unit of the short average within the
  settling rule. A write outside the range stores the nearest end.
* The burst loop's output is capped by a headroom limit, the budget at which
  the next window lands the short average on ``PL_BURST`` at the dynamic
  power per enabled ratio unit that the last window showed. Leakage does not
  follow the ratio, so it is taken out of the allowance and of the window's
  power, or the limit cuts too little on a leaky die. A PI loop on a one-tick
  prediction reacts too slowly to hold the short average after a large step,
  and a gain high enough to do so makes the loop swing between the floor and
  the ceiling when it acts alone. The headroom limit lands the average in one
  step, so the PI loop, with its anti-windup and saturation, only trims below
  it. The power per unit comes from the enabled ratios summed over the whole
  window, not from the ratios at the tick, because a budget applied in the
  middle of a window makes the ratios at the tick unlike those the window's
  power was drawn at, and an estimate taken from them made the limit swing.
  The divides need no divide operator. Two radix-2 dividers, one for H and
  one for the burst error, use the spare cycles between the averages and
  the loop run.
* The loops share one datapath with a KP and a KI multiplier, both
  pipelined. The architecture had a single multiplier, but a 16 by 16
  multiply with its operand select did not fit one cycle at the slow corner,
  and two pipelined multipliers keep the run within cycles 34 to 41 after
  the tick.
* Anti-windup by tracking: a loop that is not the selected minimum, or whose
  budget the cores cannot use, holds its integrator at the applied budget less
  its proportional term plus ``LOOP_MARGIN``.
* While cores are held by a throttle event, a loop above B tracks to B
  plus the margin less its proportional term, so any fall of that term
  pulls the budget down. The burst loop's error in budget units falls with
  E while the cores are held, although the power error grows. With its
  term taken from the whole error, a 3-tick PROCHOT_N pulse still lowered
  the budget by 7.3% of C, and the sustained loop tracked down with it. An
  upward error therefore keeps the term of the loop's last run with every
  core unheld, which leaves the budget within 0.1% of C across the same
  pulse (``pwr_hold_prochot``, ``pwr_hold_phase``). An error that asks for
  less still acts at once.
* The burst loop tracks to ``min(B + LOOP_MARGIN, H)``. With the full
  margin, its PI output sat ``LOOP_MARGIN`` above H, and once H rose past it
  after a fall of the workload the budget came out that much higher. Whether
  H binds at a tick turns on a unit or two of H, so the fixed-point and
  double-precision copies took the step at different ticks and differed by
  up to 1.44% of the budget (``pwr_quantization``). A margin of 0 whenever
  H held the loop only moved the step, because one unit of H above B still
  brought back the whole margin. The margin ``H - B``, limited to
  ``LOOP_MARGIN``, leaves the budget continuous in H, and a loop held by
  another loop's output well below H, or by the applied sum, keeps the full
  margin. Forming Q from the short average's 8 fraction bits, with H
  rounded to the nearest unit or not, left the worst difference at 1.34%,
  because the step remained. With the step gone, the fraction bits gave
  1.07% and, with H rounded, 0.66%, against 0.45% for the integer short
  average, so Q keeps the integer ``PWR_SHORT``.
* The allocator gives every core its floor, walks the priority classes from
  highest to lowest, and water-fills the first class that does not fit with a
  level found by successive approximation. The units left over after rounding
  are given one each to cores of that class with headroom, in core order, so
  the allocated ratios add up to the budget. Without this, 128 equal cores
  would move in steps of 128 and could hold power more than 2% under the
  limit.
* An allocator run starts at a budget report of the loops whose budget
  changed, and at the first report after every commit, so new per-core
  limits, weights or priorities apply within one run of the report. A run
  started at the commit itself would take the budget of the tick before, and
  the budget of the commit's tick would wait a whole run behind it. A run
  that a commit meets is discarded.

Telemetry
~~~~~~~~~

* A 48-bit residency counter per core and cause, plus unthrottled, in RAM,
  with small per-core pre-counters folded by a read-modify-write sweep. A read
  returns RAM plus pre-counter plus any fold of the same counter in flight, so
  a counter never goes backwards.
* A 64-entry event log stamped from the microsecond counter. Each source sets
  a pending bit logged one per cycle. A source that fires again while pending
  counts a dropped event.

Power brake
-----------

The brake adds one module to the resolver and changes four other units.
The sequencer and the loop hold take it through paths that exist.

==============  ==========================================================
Unit            Change
==============  ==========================================================
pin             a third ``kpu_sync`` (reset to 1) and ``kpu_filter`` with
                no hold input, the filtered state as output ``brake``, and
                assert and release pulses registered beside it
resolver        ``kpu_resolve_brake``, one per chip, with the present caps
                P and Q, the state (idle, in force, ramp), the period
                count, the gate's reduction over the planes and its
                hold-off count; a fifth shared cap in stage 0, a flag per
                plane for other events below the brake's caps, a gate bit
                per slice beside h, and a 9-bit cause vector
register        ``BRAKE_CTRL``, ``BRAKE_FILTER``, ``BRAKE_CAP`` and
                ``BRAKE_RAMP`` in the pin group, a lowered flag per
                ``BRAKE_CAP`` field, bit 16 of ``STATUS`` and ``IRQ_EN``,
                ``HW_STATE`` bits 5 and 6, and revision 2 in ``ID``
telemetry       a tenth residency bank and pre-counter per core, and three
                event sources after those of VRHOT_N
DVFS            none, because the need comes from D', whose stage 1 target
                takes the shared minimum that now holds the brake's cap
loops           none, because the slice's event flag compares the same
                shared minimum with the own cap
==============  ==========================================================

Brake path
~~~~~~~~~~

==========  ====================================================================
Edge        Register
==========  ====================================================================
1, 2        ``kpu_sync`` flops of PWRBRK_N
2 + W       filter state (``HW_STATE.BRAKE``), assert and release pulses
3 + W       P and Q, the brake's state, and stage 0's shared caps of every
            plane, taken from the next values of P and Q
4 + W       stage 1 targets T and TD
5 + W       stage 2, ``m_clk_ratio``, DD and cause bit 8
6 + W       ``core_clk_en``
==========  ====================================================================

Stage 0 takes the brake's cap from the next values of P and Q rather than
from their registers, so a load at an assertion or a commit costs no cycle
and the brake keeps PROCHOT's latency. The in-force term is the filter
state AND ``EN``, both from flops. Every candidate for the next P and Q
(held, capped, stepped, stepped and capped) is formed from registers. The
brake unit gives stage 0 the next caps without a step and with one, and
each plane forms its minimum, cause flags and capped flags for both. The
period boundary, which carries the timebase's tick, selects between the two
results last. With one minimum behind the boundary's select, the path from
the tick's compare and its fan-out through the ramp step and the minimum
missed the clock by 114.5 ps in ``make synth`` of the large build. In synthesis of
the small build at the slow corner this path is not among the 40 worst
endpoints, all of which keep 44 ps or more of slack except three loop
output registers at 36 ps. In ``make synth`` of the large build, the worst
setup slack is +7.9 ps, in the current limiter's clamp sum
(``u_icc.u_loop.clamp_sum_reg``), and no resolver endpoint is among the 40
worst.

A commit replaces every active copy, so once it has loaded, the ramp can no
longer tell a lowered ``BRAKE_CAP`` field from one that stayed. The
register unit compares each field's shadow with its active copy in the
commit cycle (the duty after clamping to 32) and registers a lowered flag
with the commit. The ramp applies the new field only where the flag is set.
Without the flag, every commit during a ramp would load the programmed caps
again and brake the chip once more.

Ramp gate
~~~~~~~~~

The slice already forms the hold rule's catch-up term beside the ceiling
compare. The gate bit is that term, registered with ``m_clk_ratio``, with
no event term of the hold and no feedback. The reduction follows the plane
need:

=======================  ====================  ====================
Register                 Small build           Large build
=======================  ====================  ====================
gate bit per core        c                     c
AND of 8 cores           c + 1 (plane)         c + 1 (group)
AND of a plane's groups  .                     c + 2
AND of the planes        c + 2                 c + 3
=======================  ====================  ====================

A step changes P and Q at the end of its boundary's cycle b, and the first
gate bit formed from the new targets is that of b + 3. Its AND reaches the
ramp at b + 5 (small) or b + 6 (large). A 3-bit count loaded at every
change of P or Q holds the gate closed for the 4 or 5 cycles between. A
commit's lowering changes P one cycle after its tick, so the count only
matters at ticks shorter than 6 (small) or 7 (large) cycles.

The catch-up term alone lets a core that another event holds below P count
as caught up, so the ramp would run to its end under PROCHOT and the
event's release would land it at once. Stage 0 therefore also registers,
per plane, the lowest ratio and duty caps of PROCHOT, VRHOT and thermal
alone, from a three-input minimum of its own beside the lowest-of
logic. Stage 1 compares them with the brake's
caps of stage 0 and registers one flag per plane beside T, and every slice
of the plane clears its gate bit while the flag is set. The flag comes from
the caps behind T, so it shares the gate's pipeline and needs no hold-off
of its own. THERMTRIP holds every core until reset and would stall the ramp
for good, so it stays out of the compare, and so does the droop cap, which
is per core.

A core whose own cap is below P sits at that cap, and a step cannot lift
it. Its rises come from its own limits, such as a current loop or a power
cap that binds below P and moves from run to run, and at a small ``HYST``
each one-unit rise would hold the gate closed for a dwell. The gate bit
therefore takes the two ratio terms (T does not count towards a raise of
the next D, and the ceiling lets D through or cannot rise) as met while
the own cap is below P and the core's hold bit h is clear. The duty term
and the flag of other events stay. The waiver reads ``hold_next``, the h
that is registered beside the gate bit, so a core that still rises after
an event is waited on like any other. Otherwise a core coming back from a
PROCHOT pulse with its own cap below P would count as caught up, its plane
would count as caught up under the brake, and its current loop would take
samples and back off at the PROCHOT ratio.
Each plane registers the P that enters its shared minimum beside it, the
boundary's select included, so the copy is the P behind T. Each slice
compares its stage 1 own cap with that copy and registers the result
beside the own cap, and the gate bit of stage 2 reads it. The hold bit h
has no such term.

Synthesis merges the planes' copies of P into one register with the
brake's own P, as it merges their copies of ``HYST`` and ``DWELL``. In the
large build that register drives the brake's logic and 136 compares, and
no path through it is among the 40 worst endpoints of ``make synth``.

The gate is judged at every tick of the ramp, and a tick with the gate
closed returns the period count to 0. Judging the gate only at boundaries
would keep the steps on the grid of ``PERIOD``, but cores that caught up
just before a boundary would take the next step at once, so two rises could
land a few hundred cycles apart whatever ``PERIOD`` asked. A step therefore
comes at least ``PERIOD`` - 1 ticks after the cores caught up with the
previous one. A
ramp whose cores catch up within a tick keeps one step per period, and
otherwise each step takes its catch-up time and then a period, less at most
a tick. The reference model needs the gate at every tick of the ramp.

Counting a faulted plane as caught up keeps the ramp from stalling, but its
cores then stay at the fault's ceiling while their D follows the ramp.
``STATUS.VR_TIMEOUT`` is shared by every plane, so one clear ends every
plane's fault at once and each raises to its need in one handshake. Holding
the ramp for such a plane would stall every other plane until software
acts, and ramping a plane out of its fault state would change the
sequencer for a case that software can handle. The interface specification
therefore gives software an order (Power brake, Regulator faults during a
brake), which caps the faulted planes' cores at their ceiling with
``SW_CAP`` before the clear and then raises ``SW_CAP`` by at most ``STEP``
per commit.

Telemetry and status
~~~~~~~~~~~~~~~~~~~~

The sweep folds every slot of one core in a step, so a tenth slot widens
the fold and the RAM but leaves the sweep's period and the pre-counter
widths as they are. The brake's three event sources sit after the VRHOT_N
sources, in the order of their codes. ``STATUS.BRAKE`` is set from the
assert pulse, one edge after ``HW_STATE.BRAKE`` rises, as ``STATUS.PROCHOT_EXT`` is.

Current limiter
---------------

The limiter is one new unit, ``kpu_icc`` in ``rtl/icc/``, beside the sensor
unit. It captures each plane's regulator current, keeps the peak state and
the stale count per plane every cycle, and runs the sustained loops of all
planes at a tick on one shared multiplier. The resolver takes its two
plane-scope caps into the stage 0 merge, and the register, loop, allocator
and telemetry units each take a small change.

The capture of the sensor unit (the toggle through ``kpu_sync``, the code
taken on the synchronized edge, and the priming that keeps a toggle level
present at reset from being a sample) becomes one module, ``kpu_capture``
in ``rtl/common/``, with the code width as a parameter. The sensor unit
instantiates it per sensor and ``kpu_icc`` per plane.

Ports of kpu_icc
~~~~~~~~~~~~~~~~

=====================  =====  ===================  ================================================
Port                   Dir    Width                Meaning
=====================  =====  ===================  ================================================
clk, rst_n             in     1                    clock and synchronous reset
tick                   in     1                    timebase tick
vr_imon                in     NUM_PLANES*10        regulator current codes, from the pins
vr_imon_toggle         in     NUM_PLANES           regulator toggles, from the pins
icc_en                 in     NUM_PLANES           active ``ICC_CTRL.EN``
icc_shift              in     4                    active ``ICC_CTRL.SHIFT``, 2 to 4
icc_loop_en            in     1                    active ``ICC_CTRL.LOOP_EN``
icc_limit              in     10                   active ``ICC_PEAK.LIMIT``
icc_hyst               in     10                   active ``ICC_PEAK.HYST``
icc_sustained          in     10                   active ``ICC_SUSTAINED``
icc_stale_ticks        in     16                   active ``ICC_STALE``
icc_kp                 in     16                   active ``GAIN_CURRENT.KP``
icc_ki                 in     16                   active ``GAIN_CURRENT.KI``
icc_backoff            in     8                    active ``ICC_LOOP.BACKOFF``
point0_ratio           in     8                    R0, ratio of accepted point 0
point15_ratio          in     8                    R15, ratio of accepted point 15
plane_held             in     NUM_PLANES           held flag, OR of the event hold bits h of the
                                                   plane's cores
plane_raising          in     NUM_PLANES           raise flag, ceiling below the plane need and not
                                                   at its top
plane_brake_caught_up  in     NUM_PLANES           plane caught up under the brake, with P below
                                                   255 or Q below 32
present_ratio          in     8                    P, the brake's ratio cap, in the same cycle
plane_ratio_max        in     NUM_PLANES*8         Amax, highest ``m_clk_ratio`` of the plane
peak_cap_active        out    NUM_PLANES           peak source in force (enabled, and peak or stale)
peak_event             out    NUM_PLANES           peak source in force by the peak state (enabled,
                                                   peak and not stale)
current_cap            out    NUM_PLANES*8         loop output u, the sustained ratio cap
current_cap_active     out    NUM_PLANES           sustained source in force (u below R15)
peak_state             out    NUM_PLANES           peak state, whatever ``EN`` holds
imon_stale             out    NUM_PLANES           stale flag
imon_valid             out    NUM_PLANES           a sample since reset and not stale
imon_sample            out    NUM_PLANES*10        held sample
imon_average           out    NUM_PLANES*10        integer part of the average
status_peak_set        out    1                    some plane's peak state rose
status_stale_set       out    1                    some plane became stale
status_floor_set       out    1                    a run's unclamped output fell below R0
event_peak_assert      out    NUM_PLANES           peak state rose
event_peak_release     out    NUM_PLANES           peak state fell
event_stale            out    NUM_PLANES           stale flag rose
run_busy               out    1                    a loop run is in progress, cycles 1 to RL
=====================  =====  ===================  ================================================

Every output is a register. The status and event outputs are one-cycle
pulses registered with the state they report. Beside the peak source's
flag, the unit gives the resolver a second flag per plane, set while the
source is in force by the peak state, registered with the first at edge
4 from the next peak state, the next stale flag and the active ``EN``.
The stale flag masks it, because a stale plane keeps the peak state of
its held sample and would otherwise stay a throttle event, and hold a
brake ramp, for as long as its telemetry is lost. While stale, the source
is an own limit through the first flag alone.

The resolver sends both flags without a register. The held flag is the
OR of the h registers of the plane's slices, and the raise flag compares
the plane need register with the sequencer's ceiling register and its top
flag, so both flags of cycle k come from h, the plane need and the ceiling
of cycle k, as the interface specification gives them (Current limiter,
Held plane). Amax is registered from a maximum tree over the plane's
``m_clk_ratio`` with the stages of the plane need tree (one in the small
build, two in the large).

The unit forms one held bit per plane, the OR of the held flag and the
raise flag of the same cycle. It is not registered, and it decides three
things:

* the row of a run, copied in cycle 1,
* the eligibility of a sample, taken over the sample's interval,
* the back-off in the first cycle of a peak state, together with the
  caught-up flag.

A held plane's runs leave its integrator and output as they are, also
while its cores have caught up under the brake. The brake freezes the
average, because its samples are not eligible, and a run on that average
would walk the cap down at every run when the average had frozen above
``ICC_SUSTAINED``.

The back-off is the exception. It acts when the raise flag is clear and
either the held flag is clear or the plane has caught up under the brake.
The brake holds every core for as long as it is active, and without the
caught-up term a load that trips the peak limit at P would leave the cap
above P and close the ramp gate at every trip, so the ramp would never
end. The term adds one AND and one OR to the plane's back-off condition.

A run of a plane that is not held while P is below 255 in its cycle 1
applies the full formulas and then bounds its integrator by
``max((P - 1) << 8, I)`` and its output by ``max(P - 1, u)``, with I and
u as they were at the plane's integrator read. The loop therefore
regulates below P and follows the ramp up to P - 1, but never lifts a cap
from below P to P or above. This is the case of cores that sit below P
through their own caps, with the held flag clear. The resolver passes P
out as ``present_ratio``, and the run copies it into ``run_present_reg``
in cycle 1. A P of 0 takes a limit of 0, which leaves the values read as
the bound.

Both bounds are formed in b + 5 beside the integrator read, from the
integrator bus and an output bus that carries each plane's u, or R15 for a
plane that starts from R15. The output's bound is set against R0 and R15
in b + 6, and the clamp compares each of its candidates with the bound
beside its own compares, for the integrator in b + 6 and for u in b + 7.
The bounded results are the run's own results, which the back-off merge
then takes the lower of. The floor flag still judges the unclamped u.

Each plane also keeps a back-off flag (``backoff_flag_reg``), set at the
end of a back-off's cycle and cleared at the end of the next cycle that
captures an eligible sample. Reset clears it, and the set wins should a
back-off meet an eligible capture. The run copies
the flags into ``run_backed_reg`` in cycle 1 with the held bits. A plane
whose flag the run took has its error replaced by ``min(e, 0)`` for both
products, so no run raises the cap before the average has taken a sample
from after the trip. The limit acts at the load of ``mult_error_reg`` in
b + 3, from the sign of the registered error and a bit registered beside
it in b + 2, so it stays off the error's subtract and the multiplier
stage. The floor flag judges the unclamped u of the limited error, and
the bound below P still applies on top.

A sample is eligible when the plane was neither held nor stale in every
cycle of its interval, so samples taken under the brake stay out of the
average. The interval is used because the regulator reports on its own
schedule and its code may be a mean over any part of the interval since
its previous report. Two registers per plane hold it:

==================  ==============================================================
Register            Content
==================  ==============================================================
``clear_reg``       held bit and stale flag clear in every cycle since the last
                    capture, set at each capture and by reset
``eligible_reg``    eligibility bit of the held sample, ``clear_reg`` AND the same
                    bits clear in the capture cycle, loaded at edge 3 with the
                    sample
==================  ==============================================================

The capture cycle that loads a set ``eligible_reg`` is the one that clears
the back-off flag.

Reset sets ``clear_reg``, so the interval of the first sample after reset
starts in the first cycle out of reset. The stale flag of a plane clears
at edge 4, one cycle after the capture that ends it, so that cycle lies in
the next sample's interval. The first two samples after a plane has been
stale are therefore not eligible.

Peak path
~~~~~~~~~

==========  ====================================================================
Edge        Register
==========  ====================================================================
1, 2        ``kpu_sync`` flops of ``vr_imon_toggle``
3           held sample, eligibility bit, stale count
4           peak state, stale and valid flags, peak source and peak event
            flags, event and status pulses
5           resolver stage 0, the per-plane minimum of seven caps
6           stage 1 targets
7           stage 2, ``m_clk_ratio`` and cause bit 9
8           ``core_clk_en``
==========  ====================================================================

The peak source register is formed from the next peak state and stale
flag with the active ``EN``, so a commit of ``EN`` reaches it at edge 2 and
the path from the toggle has no extra stage. The compare against
``LIMIT`` and against the release level are two 10-bit compares on the
held sample, and the release level ``LIMIT - HYST`` is formed from the
active copies with its borrow, so neither sits in series with the capture.

Run schedule
~~~~~~~~~~~~

One multiplier serves both products of every plane, a 16 by 11 product
taken as a 16 by 8 and a 16 by 3 partial product in one stage and added in
the next. Plane z enters at cycle b = 1 + 2z, so the multiplier takes the
KP product in cycle b + 3 and the KI product in cycle b + 4, and two planes
never meet on it. The steps of plane z, counted from the tick cycle as
cycle 0, are:

=========  ==================================================================
Cycle      Step
=========  ==================================================================
1          settings, samples, eligibility, valid and stale flags, held bit,
           back-off flag and P copied; plane 0's difference
           ``(SAMPLE << 8) - AVG``
2          R0 and R15 copied from the accepted table
b          difference of plane z (19 bits)
b + 1      average of plane z written
b + 2      error e, 11 bits, the row of the run's table and the plane's
           back-off flag
b + 3      e, or ``min(e, 0)`` with the back-off flag set, and KI loaded
           into the multiplier
b + 4      partial products of KI and e, KP loaded
b + 5      ``I + KI * e`` (28 bits) from the integrator read in this
           cycle, partial products of KP and e, bounds below P formed
b + 6      integrator clamped to ``R0 << 8`` and ``R15 << 8`` and bounded,
           ``I + p``
b + 7      integrator written, lowered by a back-off of the window b + 5
           to b + 7; u clamped to R0 and R15 and bounded, floor compare
2P + 6     every plane's u, source flag and ``ICC_STATE.CAP`` loaded, u
           lowered by a back-off of the window b + 5 to 2P + 6
=========  ==================================================================

P is ``NUM_PLANES``. The last plane enters at 2P - 1 and writes its
integrator at 2P + 6, which is the output cycle, so RL = 2P + 6:

=======  ======  ============  ==================  ==========
Build    P       last entry    integrator written  RL
=======  ======  ============  ==================  ==========
large    8       15            22                  22
small    2       3             10                  10
=======  ======  ============  ==================  ==========

The outputs change at the end of cycle RL and show from RL + 1, 17
cycles before the power loops report in the large build. A taken tick
starts its first difference at RL + 2 at the earliest, after every
integrator and output of the run before is written, so runs never overlap
and no plane needs a bypass.

The integrator is read once, in cycle b + 5, and kept with the run for
the second add. A back-off writes the plane's integrator, u and source
flag in its own cycle, from R0 and R15 of the run's copies. Each plane
also keeps two back-off window flags, both set by a back-off and both cleared by
the plane's integrator read in b + 5 unless a back-off comes in that same
cycle, so a back-off that the read saw lowers nothing further. The
integrator write in b + 7 takes the lower of the run's result and the
plane's integrator while the first flag is set, and clears it. The load
in 2P + 6 takes the lower of the run's u and the plane's u while the
second flag is set, and clears it. A back-off in the cycle of either write
meets it with the value it forms in that cycle.

The load in 2P + 6 judges every plane's source flag again with the run's
R15, also for a plane whose u the run leaves. A frozen or held plane's
integrator and u are not written by the run, so a back-off stands on them.
Each plane keeps a bit that its last run found its loop enabled. A run of
an enabled loop without it takes ``R15 << 8`` in place of the integrator
read, and when it is held or frozen it writes ``R15 << 8`` and R15 as the
run of a disabled loop does.

The last plane's u is formed in 2P + 6 itself, so its minimum with the
backed-off u compares the backed-off u with each candidate of the clamp
(R0, R15 and the unclamped whole part) beside the clamp's compares. The
back-off's own minimum compares u with each candidate of the lowered
integrator in the same way, so neither minimum follows the multiplier,
the 28-bit add or the clamp.

Each plane registers its back-off ceiling ``max(0, Amax - BACKOFF)`` in
every cycle, and a back-off in cycle c takes the ceiling formed in cycle
c - 1. The saturated subtract does not fit in the cycle of the back-off,
ahead of its minima and the output write. A back-off in cycle c therefore
takes the highest ``m_clk_ratio`` of cycle c - 2 (small) or c - 3 (large)
and ``BACKOFF`` as active in cycle c - 1. Every other cycle of the unit is
as above.

Resolver
~~~~~~~~

Both current caps join the stage 0 per-plane merge, which grows from five
to seven ratio inputs (PROCHOT, VRHOT, thermal, THERMTRIP, brake, current
peak, current) and from five to six duty inputs. Stage 1 keeps its four
inputs: the shared minimum, the droop cap, the power cap and the software
cap. Stage 0 also registers per plane the lowest of R15, the plane's
current cap and, while the peak source is in force by the stale flag
alone, ``CAP_CURRENT.RATIO``, which stage 1 takes into the own cap in
place of R15 alone, so the own cap stays a three-input minimum. It
registers the plane's duty term of the own duty the same way,
``CAP_CURRENT.DUTY`` in that case and 32 otherwise, and stage 1 takes the
lower of it and the software duty. The event flag compares the
seven-input minimum with the own cap and the six-input duty minimum with
the own duty, as before. Neither current cap, nor a peak cap in force by
the stale flag alone, is ever below the own cap or the own duty, so they
can never make the flag set, and the flag needs no separate minimum of
the events. The three-input minimum of other events against the brake's
caps takes the current peak as a fourth input, gated by the second flag,
so a stale plane never closes the ramp gate.
The allocator's current cap of a plane is the lower of u while the
sustained source is in force and ``CAP_CURRENT.RATIO`` while the peak
source is in force by the stale flag alone, 255 otherwise (Budget
allocator). No resolver latency changes.

The current source has no duty cap, so the header gives the duty merge its
own count, ``SHARED_DUTY_SOURCES``, one below ``SHARED_SOURCES``, and the
current source keeps the last index. The cause vector is ``CAUSE_W``, 11
bits, in the resolver, its checkers and the top. Until telemetry takes the
two new bits, the top passes it bits 8 to 0 of every core.

The resolver gives the limiter four outputs per plane and one for the
brake:

=========================  ============  ==============================================
Output                     Width         Cycle
=========================  ============  ==============================================
``plane_held``             NUM_PLANES    OR of the plane's h, in the cycle of h
``plane_raising``          NUM_PLANES    sequencer ceiling register below the plane
                                         need register and its top flag clear, in the
                                         cycle of both registers
``plane_ratio_max``        NUM_PLANES*8  highest ``m_clk_ratio`` of the plane, one
                                         cycle late (small) or two (large)
``plane_brake_caught_up``  NUM_PLANES    the ramp gate's per-plane register (the
                                         catch-up bits of the plane's cores, one cycle
                                         late in the small build and two in the
                                         large) with P below 255 or Q below 32, in
                                         the cycle of the register, P and Q
``present_ratio``          8             P, in its own cycle
=========================  ============  ==============================================

The held and raise flags are not registered in the resolver, because the
specification takes them in the cycle of h and of the ceiling register,
and the limiter registers them on its side. The raise flag uses the
sequencer's ceiling register rather than the resolver's stage 0 copy,
which is one cycle late. Amax is a second maximum tree beside each plane
need tree, with the same grouping and registers.

The caught-up flag reuses the gate's reduction rather than a tree of its
own. The limiter reads the plane's register of the Ramp gate table (the
AND of 8 cores in the small build and of the plane's groups in the large)
one cycle before the brake's AND over the planes, so the flag of cycle c
holds the gate bits of cycle c - 1 (small) or c - 2 (large), which is the
timing that the interface specification gives (Current limiter, Peak
back-off). The gate bit already clears while PROCHOT, VRHOT, a thermal cap
or a current peak in force by the peak state holds the plane below P or Q,
so a plane that another event holds below the brake's caps gives no
back-off.

In the stage 0 per-plane merge the six caps other than the brake's keep
the pairwise form of ``kpu_resolve_lowest``, one 8-bit compare, a six-input
AND and the AND-OR of the flagged inputs. The brake's next cap joins after
that minimum through one compare each way and a select, and each other
flag takes the compare as one more AND input. The flags and the minimum
are those of the seven-input pairwise form, so no cycle or cause changes.
The duty merge takes the brake's next duty in the same way.

The brake's term is late, because the stepped candidate for the next P is
formed in every cycle from ``BRAKE_RAMP.STEP`` and P through the zero
select, an 8-bit add with its saturation and the minimum with
``BRAKE_CAP.RATIO``, and only then selected. With the brake at the leaves
of the pairwise tree, that chain fed six compares and the seven-input AND,
and it missed the clock by 5.6 ps in synthesis of the large build. With
the brake joining last and the limiter's back-off ceiling registered,
``make synth`` gives a worst setup slack of +7.9 ps, on the limiter's
clamp add (``u_icc.u_loop.clamp_sum_reg``), and neither path is among the
40 worst endpoints. The limiter's caps come from its registers and the
``CAP_CURRENT`` active copy. The stale-only term adds an AND and a select
before one more 8-bit minimum on the own ratio limit, and a select on the
own duty limit, both from flops. In stage 1 the own duty adds one 6-bit
minimum ahead of the duty compare of the event flag, which is shallower
than the own cap's two 8-bit minima beside it.

Telemetry
~~~~~~~~~

The residency unit grows to twelve RAM banks and twelve pre-counters per
core. The sweep folds every slot of one core per step, so its period does
not grow with the slots: with a window read taking one fold slot in six
cycles, every core is folded at least once in ``NUM_CORES + NUM_CORES / 4 +
4`` cycles, 164 in the large build and 24 in the small. A pre-counter
counts at most one a cycle, so 8 bits (large) and 5 bits (small) still
hold a period, as before. Folding one counter per step would have needed
1,536 steps in the large build, about 3,072 cycles with reads, and
12-bit pre-counters. Each bank in the large build is 128 by 48 bits,
above the flop limit, and uses the RAM macro like the other ten. The event
log gains three sources per plane (24 in the large build) after
every other source, in the order of their codes.

Register unit
~~~~~~~~~~~~~

``ICC_CTRL``, ``ICC_PEAK``, ``ICC_SUSTAINED``, ``ICC_STALE``,
``GAIN_CURRENT`` and ``ICC_LOOP`` join the power group and
``CAP_CURRENT`` the resolver group. ``ICC_CTRL.SHIFT`` is clamped on the
write like ``SHORT_SHIFT``. ``STATUS`` and ``IRQ_EN`` grow to 20 bits,
``HW_STATE`` takes the peak states in bits 31 to 24, and ``ID`` reads
revision 3. ``ICC_STATE`` is read from the unit's live outputs.

The seven new shadowed registers sit in a module of their own,
``kpu_reg_icc``, beside ``kpu_reg_file``, which is already past the size at
which we split a module. It uses the same ``kpu_reg_rws`` cell and the
common commit, so its active copies load in the same cycle as every other.
The ``EN`` field has a flop only for the planes of the build. The APB slave
decodes the new addresses, builds each plane's ``ICC_STATE`` word from the
limiter's sample, valid, peak, stale, average and cap outputs, and ORs the
peak states into the top byte of ``HW_STATE``. The three new status bits
come in on ``sts_set`` with the others, one-cycle pulses from the limiter.

=====================  =====  ===================  ==========================================
Port of kpu_reg        Dir    Width                Meaning
=====================  =====  ===================  ==========================================
cfg_current_ratio      out    8                    active ``CAP_CURRENT.RATIO``, to the resolver
cfg_current_duty       out    6                    active ``CAP_CURRENT.DUTY``, to the resolver
cfg_icc_en ...         out    as in kpu_icc        active limiter fields, named as the
cfg_icc_backoff                                    inputs of ``kpu_icc``
sts_set                in     20                   status set pulses, bits 17 to 19 from
                                                   ``sts_icc_peak``, ``sts_icc_stale`` and
                                                   ``sts_icc_floor``
sts_value              out    20                   ``STATUS``
icc_sample             in     NUM_PLANES*10        ``plane_sample``
icc_valid              in     NUM_PLANES           ``plane_valid``
icc_peak               in     NUM_PLANES           ``plane_peak``, also to ``HW_STATE``
icc_stale              in     NUM_PLANES           ``plane_stale``
icc_average            in     NUM_PLANES*10        ``plane_average``
icc_cap                in     NUM_PLANES*8         ``current_cap``
=====================  =====  ===================  ==========================================

Until the limiter is wired, ``kpu_top`` ties its state and status inputs
to 0 and leaves the new configuration outputs open.
