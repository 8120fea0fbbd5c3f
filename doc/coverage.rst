Coverage
========

We measure line and branch coverage of the RTL, and the cover points of the
test plan, in Verilator 5.052, because the simulator counts neither lines nor
branches. The testbench is the same one that ``make test`` runs, with the same
test lists and seeds. Only the RTL under ``rtl/`` is counted. The testbench,
the plant models and the checkers are built without coverage.

The goal of the requirements is 90% of the RTL's lines and 90% of its
branches over both builds, every unit at 90% or its missed points excluded
one by one with a written reason, and every cover point of the test plan hit.

Running it
----------

``make coverage``, which CI runs, builds the small build's testbench with
``--coverage-line --coverage-user``, runs every small build entry of the
lists in ``dv/tests`` (not those under ``dv/tests/release``) with its seed
and plusargs, and lets ``verilator_coverage`` merge the runs and annotate
the sources. ``dv/coverage/coverage.py`` then reads the annotated RTL and
the merged branch points, applies the exclusions and checks the limits.
``make coverage-full`` does the same on both builds, with every entry of
those lists, and ``make release`` runs it after the release lists. Its
report is placed in ``build/coverage-full``. Each build is compiled once
and every run of that build uses the same binary.

When both builds are compiled they share the ``JOBS`` slots of one ``make``.
The C++ files that hold only testbench processes are compiled without
optimization, as Verilator compiles its slow (initialisation) files. Every
task that a test calls is inlined into the process that calls it, so these
files hold a few very large functions, which took minutes each at ``-Os``
and take seconds at ``-O0`` (see "Run time"). The other files are compiled
at ``-O1`` in place of Verilator's ``-Os``, which more than halves the
compile and does not slow the runs. A file that Verilator writes again with
the same text keeps its old time, so a rerun compiles only what changed.

``make coverage-model`` builds the models and runs nothing. ``make ci``
starts it beside the tests, and ``make coverage`` then finds the model
built, because Verilator skips a run whose sources and options are
unchanged. A known issue that fails in Verilator is run again in the
simulator in the ``JOBS`` slots, not one run after the other.

The target fails when:

* a run fails, unless the test is listed in the known issues and the
  simulator fails it too on the same build and seed (the script runs the
  simulator on such a test again to see this), and a run whose coverage
  data is missing, empty or without its header counts as failed,
* a unit folder of ``rtl/kpu.f`` has no line or no branch in the data,
* the line or branch total, or that of any unit, is below 90%,
* a cover point row of the test plan is not hit, or a cover point of
  ``dv/coverage/kpu_cover.sv`` is missing from the data,
* an exclusion is stale (its first line no longer holds the quoted text, or it
  excludes nothing),
* a tool is missing, or a line of the annotation or of the merged data cannot
  be read.

The results of ``make coverage`` are placed in ``build/coverage``:

==================  ==========================================================
File                Contents
==================  ==========================================================
``report.txt``      the unit table and the cover point rows
``missed.txt``      every line and branch left uncovered and not excluded
``summary.json``    the same figures, with the result, wall time and CPU time
                    of every run
``merged.dat``      merged coverage data
``annotated/``      the sources annotated by ``verilator_coverage``
``runs/``           log and coverage data of every run
``simulator/``      simulator logs of known issues that failed here
==================  ==========================================================

``COVERAGE_SUBSET`` may name a file of ``<test> <build> <seed>`` lines to run
in place of the whole lists, on either build, and ``LIST`` and ``TEST``
select as for ``make test``. A partial run will normally miss the limits.

How points are counted
----------------------

* A line is covered when ``verilator_coverage --annotate`` marks it covered,
  that is when every point on it was entered in some passing run, over every
  instance and both builds. An ``if`` line whose arm was never taken is
  marked partly covered and counts as missed.
* A branch is one arm of an ``if`` (an implied ``else`` included) or one side
  of a conditional operator, as Verilator instruments it. Arms of one source
  location are summed over instances and builds, so an arm of a per-core
  module counts once. Case items are line points.
* Lines are counted in the ``.v`` files only, so the shared header and the
  resolver's function file (``kpu_resolve_min.vh``) add no line points. The
  function file's branch arms are counted, under the resolve unit.
* Runs that fail add nothing, because Verilator writes no data for a run
  that stops on an error.
* Every run starts from a zero state. Verilator would also randomize the
  testbench and the checkers, whose arming registers must start at 0, so the
  random two-state start of ``kpu_top`` used by ``make test`` is not
  reproduced here.
* Verilator draws its own random numbers, so a seed gives other stimulus
  than in the simulator.

Exclusions
----------

Exclusions are listed in ``dv/coverage/waivers.txt``. Each names a file, or a
line range whose first line must still hold the quoted text, and a reason.
A file exclusion removes every point of the file. A range exclusion removes
only points left uncovered. The carry into ``USEC_HI`` is no longer
excluded, because ``reg_usec_carry`` loads the microsecond counter just
below it.

============================================  =======================================
Excluded                                      Reason
============================================  =======================================
``rtl/macros/fakeregfile_64x64.v``,           behavioural models of the RAM macros,
``rtl/macros/fakeregfile_128x64.v``           which synthesis replaces by the macros
``index_width`` in ``kpu_reg_apb``,           constant functions, run only at
``field_mask`` in ``kpu_reg_file`` and        elaboration
``kpu_reg_table``, ``leaf_count`` in
``kpu_sensor_max`` and ``kpu_sensor_vote``,
``sum_stages`` in ``kpu_loop`` and
``kpu_loop_headroom``,
``count_after``, ``stage_total`` and
``width_after`` in ``kpu_loop_sum``
============================================  =======================================

Runs
----

CI measures the small build only. The large build differs from it in its
parameters (128 cores, 8 planes, 64 sensors), and its C++ compile alone takes
about 620 CPU seconds at ``-O1``, against about 400 for the small build, and
its runs about 4,300 (see "Run time").
The small build's runs alone keep every unit above 90% of its lines and
branches and hit every cover point row (see "Results"). The rule is
``CI_BUILDS`` in ``dv/coverage/coverage.py``, so a new entry of the small
build joins the CI run by itself.

The points that only the large build has are these:

* the second stage of the resolver's plane need (``g_two_stages`` in
  ``kpu_resolve``, one line and two branches), built when a plane has more
  than eight cores,
* the then-arm of the ``DROOP_EN`` word index in ``kpu_reg_apb``, taken only
  with more than one ``DROOP_EN`` word, which the small build counts as a
  missed branch,
* the 128-word RAM model, which is excluded.

We did not add a few short large build runs to CI instead. A line is covered
only when every point on it was entered in both builds, so runs that skip a
unit mark its lines missed. With the 22 shortest large build runs added,
the allocator fell to 57.5% of its lines. ``make coverage-full`` counts the
large build's points with all its runs.

CI's run leaves out the entries named in ``dv/coverage/left_out.txt``, and
``make coverage-full`` takes every one of them back, so its figure covers
every entry of every list that ``make test`` runs, on both builds. The
left-out entries are every ``pwr_burst_overshoot`` and ``pwr_burst_alone``
entry of the large build at ``SHORT_SHIFT`` 4 (seeds 407, 408 and 421), those
of the small build at ``SHORT_SHIFT`` 4 to 7 (seeds 401 to 406, 420 and 434
to 436, and ``pwr_burst_leak`` 438), and the three longest small build runs
that remained (``pwr_burst_quiet`` 445, ``alloc_burst_commit`` 387 and
``pwr_burst_alone`` 437, 300 to 650 CPU seconds each), and ``pwr_burst_leak``
430, left out to make room for the current limiter's brake rows. Their tick windows
run 0.5 to 4 million cycles each, which costs minutes of CPU time per run in
Verilator, and ``make test`` runs them in the simulator anyway. The burst
loop's RTL is the same in both builds, and the shorter windows and the
other burst tests (``pwr_burst_first_tick``, ``pwr_burst_floor``,
``pwr_burst_headroom``, ``pwr_burst_dropped``) still
run it. The limits hold without them (see "Results"). The script checks
that every left-out entry is in a list, and ``report.txt`` names them.

Results
-------

The table is the ``report.txt`` of ``make coverage`` in an eight-core run of
``.ci/run`` on a clean clone of the present tree, with the small build's
206 runs (the entries of ``left_out.txt`` left out). The two-core run gave
the same table. Every unit is
at 90% or more of its lines and of its branches and every cover point row
was hit, the current limiter's five rows included.

========  ===============  ======  ========  ===============  ======  ========
Unit      Lines            %       Excluded  Branches         %       Excluded
========  ===============  ======  ========  ===============  ======  ========
alloc     243 / 244        99.6    0         73 / 74          98.6    0
common    31 / 31          100.0   0         14 / 14          100.0   0
droop     32 / 32          100.0   0         8 / 8            100.0   0
duty      13 / 13          100.0   0         10 / 10          100.0   0
dvfs      193 / 196        98.5    0         61 / 64          95.3    0
icc       291 / 292        99.7    0         169 / 170        99.4    0
loop      463 / 470        98.5    30        244 / 248        98.4    2
macros    0 / 0            n/a     9         0 / 0            n/a     6
pin       62 / 62          100.0   0         16 / 16          100.0   0
power     186 / 187        99.5    0         43 / 44          97.7    0
reg       377 / 378        99.7    17        83 / 84          98.8    6
resolve   225 / 225        100.0   0         124 / 124        100.0   0
sensor    76 / 77          98.7    8         23 / 24          95.8    0
telem     253 / 255        99.2    0         62 / 62          100.0   0
top       4 / 4            100.0   0         6 / 6            100.0   0
total     2449 / 2466      99.3    64        936 / 948        98.7    14
========  ===============  ======  ========  ===============  ======  ========

``make coverage-full`` has not been run with the current limiter. On the
release 1.1 tree (328 runs, both builds, every entry, 3,739 s of wall time
and 19,883 CPU s on six cores, with a two-core ``.ci/run`` on the other
two) it gave 2,103 of 2,120 lines (99.2%)
and 724 of 732 branches (98.9%), with every unit at 95.3% or more and every
cover point row hit, the brake's included. The waiver of the 128-word RAM
model is not judged stale when only the small build is measured.

The macros unit holds only the behavioural models of the RAM macros, which
are not part of the design that synthesis reads (``rtl/kpu.f``), so every
point of it is excluded and it has no figure. The script prints such a unit
as n/a with its reason and judges no goal on it (the run of the table
printed 100.0 for this row, before that change). A unit of ``rtl/kpu.f``
with no measured line or branch fails the target.

``kpu_top`` holds only connections and continuous assignments, which
Verilator does not count as lines, so it has no row.

The DVFS unit is at 61 of 64 branches (95.3%). ``dvfs_stray_ack`` reaches
a raise decided while a stray acknowledge is high and the boot handshake
retried after its timeout, and ``dvfs_ack_limit_setup`` the setup cycle of a
raise held back by the acknowledge. The three missed arms are the setup
cycles held back in the boot wait and in the lowering clamp and the tick
count's saturation (see "Points that no test reaches"). The droop unit's quiet count
had a saturating arm that could never run, because the count is held only
below ``QUIET`` (at most 65,534). That arm is removed from the RTL.
``droop_quiet_top`` runs the longest count there is (``QUIET`` of 65,535
with an unbroken quiet run), checks the release at edge 65,537, and a run
one sample short that must not release.

Two runs had failed in Verilator only before this run, and both causes
are fixed:

* ``reg_random`` (small, seed 19) stopped on the loop checker's
  ``a_headroom_in_limits`` ("headroom 3667 outside 1174 to 3587"). The
  checker was at fault. A commit at a dropped tick (``TICK_CYCLES`` 8, the
  loops taking one tick in six) changed F and C one cycle after the
  headroom limit of the run in progress was clamped, and the checker
  compared with the new values. The interface specification leaves a run
  that such a commit crosses unspecified (Budget allocation). The checker
  now compares H with the F and C of its clamp cycle, and skips the budget
  checks of a report whose run such a commit crossed.
* ``telem_drop_saturate`` (small, seed 351) did not finish in Verilator,
  because the event log model walked back over the whole run of writes in
  every cycle. The walk now runs only when the microsecond count moves.

Points that no test reaches
---------------------------

These points stay counted as missed. None of them is excluded.

Saturation of the DVFS tick count
   The sequencer's tick count saturates at 65,535. In the states that
   compare it with ``DVFS_HOLD`` or ``DVFS_TIMEOUT`` it stops one below the
   limit, and the one state that waits without limit (a lowering whose cores
   do not settle) would need 65,535 ticks to reach it. A stray acknowledge
   is counted by its own acknowledge count, which times out at
   ``DVFS_TIMEOUT``.

Acknowledge high in the setup cycle
   A sequencer that has put a VID on ``m_vr_vid`` holds the request back if
   the synchronized acknowledge is high in the next cycle. This needs a stray
   acknowledge that rises in exactly that cycle. ``dvfs_ack_limit_setup``
   places it in idle. The same arm in the boot wait and in the lowering
   clamp (two arms) is driven by no test. ``dvfs_stray_ack`` raises the acknowledge before a request is
   decided, which the specification allows, and checks that the raise and the
   lowering wait for it while it falls within ``DVFS_TIMEOUT``.

Cover points
------------

The cover points are cover properties in ``dv/coverage/kpu_cover.sv``, bound
to ``kpu_top``, to every ratio instance of ``kpu_resolve_raise``, to every
sensor channel and DVFS plane, and to the droop, loop, allocator, event log
and residency units. The external PROCHOT_N points read the second socket's
drive in the PROCHOT_N plant model, because the line alone cannot tell it from
the chip's own drive. A sequencer state, a loop or a droop state counts when
any plane or core shows it.

Every row was hit in the run of "Results".

==============================================================  ======================================
Cover point                                                     Test
==============================================================  ======================================
each mode (input-only, output-only, bidirectional, off)         ``pin_prochot_latency``,
                                                                ``pin_blanking``
filter width 1 and a width above 1,000                          ``pin_prochot_latency``
external assertion while driving, in the window, after it       ``pin_blanking``
every lock group locked                                         ``reg_lock``
W1C and hardware set in one cycle                               ``reg_status_race``
write and COMMIT in the commit cycle                            ``reg_commit``
each source the sole winner, and two sources tied               ``res_overlap_random``
raise refused by hysteresis, raise after dwell                  ``res_dwell``
every duty from 0 to 32, slot length 1 and 32                   ``duty_frame``
sensor low, high, stale, never sampled                          ``sensor_range``, ``sensor_stale_boot``
trip by two sensors, by zone loss                               ``sensor_trip_two``, ``sensor_stale_zone``
droop light only, heavy, masked                                 ``droop_heavy``, ``droop_enable``
every sequencer state, abandoned lowering, fault and clear      ``dvfs_random``, ``dvfs_timeout``,
                                                                ``dvfs_raise_lower``
each loop selected, tracking by budget and by applied sum       ``pwr_windup``, ``pwr_sustained_settle``
allocation with every class fitting, and one water-filled       ``alloc_classes``
allocator overrun                                               ``alloc_overrun``
event dropped while pending, ring wrap                          ``telem_log``
residency read during a fold                                    ``telem_read_race``
==============================================================  ======================================

Verilator failures
------------------

Runs that pass in the simulator and fail in Verilator come from the
simulator's and Verilator's different handling of a few constructs. Each
cause found so far is below, with its fix.

Generate-block signals in temporal checks
   Verilator 5.052 takes wrong sampled values for ``$past``, ``$rose``,
   ``$stable``, ``$changed`` and the next-cycle implication ``|=>`` of a
   signal declared inside a generate block, for every iteration of the block
   after the first. The first iteration is right. A small case outside the
   project shows it: a checker with a generate loop over two planes, whose
   ``$rose(req) |-> $stable(vid)`` holds for plane 0 and fails for plane 1 on
   identical traffic, and passes for both once it reads the port bits
   (``$rose(m_req[p])``) or a vector declared at module scope. Same-cycle
   checks of such signals, and ``##1`` sequences, were right.

   The DVFS checker kept the plane's request, acknowledge and VID in
   generate-block nets, so ``a_vid_setup``, ``a_vid_with_request`` and
   ``a_done_events`` of plane 1 failed on handshakes that are correct, and
   the droop checker did the same with every per-core signal (21 runs before
   the last release). The resolver's cap checker then did the same in
   ``a_cap_taken`` and ``a_duty_cap_taken`` of every core but core 0, which
   stopped eleven small-build runs (``chip_random`` 401 to 403,
   ``chip_random_estimator``, ``chip_random_first_tick``, ``droop_heavy``
   211, ``droop_latency`` 202 and ``dvfs_random`` 321, 322, 323 and 1007) on
   ratios and duties that had taken their caps. These checkers now read only
   ports and module-scope vectors in such checks, with the same meaning. The
   design was not at fault. ``make test TEST=res_overlap_random`` and
   ``TEST=droop_heavy`` pass in the simulator with the changed checker.

Activity vector of the workload model
   The workload model wrote the 2,048-bit ``activity`` vector of the large
   build with indexed non-blocking writes, both from its clocked loop and
   from the test tasks. Verilator 5.052 then keeps only a few of the loop's
   writes per cycle, so the cores emitted about one percent of their demand,
   and ``pwr_sustained_settle`` (large) never settled. Each activity nibble
   is now a variable of its own behind the port.

Margin vector of the droop source
   The droop source set margins the same way, from tasks only, and Verilator
   loses writes when several calls fall in one time step, at any core count.
   Each margin is now a variable of its own as well.

Floor event with an older output (``reg_random``, small, seed 19)
   ``a_floor_with_budget`` of the loop checker required the budget of a floor
   event to equal the present floor budget F. A loop that does not run at a
   tick keeps the output of its last run, so after a commit that raises F
   between two interval ticks the event carries the earlier F. The checker
   was at fault and now checks the value only when every enabled loop ran at
   the tick.

The regulator and sensor models drive each plane's and sensor's pins from a
process of their own, because Verilator keeps only the last of several
intra-assignment delays on one vector in a time step.

Run time
--------

We measured on the project machine, eight cores shared with other work at a
load average of 8 to 14, at ``JOBS=4``. We give CPU time, which the load
changes much less than wall time.

==============================================================  =========
Step                                                            CPU
==============================================================  =========
Verilator, both builds                                          109 s
C++ compile, small build, ``-Os``                               553 s
C++ compile, large build, ``-Os``                               2,004 s
C++ compile, large build, ``-O0`` (tried, not used)             638 s
runs of the small build, as in CI                               3,477 s
runs of the large build (earlier full run, estimated)           about 4,300 s
==============================================================  =========

The figures above are from before the move to ``-O1``. On the present tree
we compiled the small build's model twice with ``make -j2`` pinned to two
cores, at the same time on four cores of a machine at a load average of 13
to 17. At ``-Os`` it took 941 CPU s and 11.0 minutes, at ``-O1`` 403 CPU s
and 5.1 minutes. Three of the RTL's files (180, 126 and 120 CPU s at
``-Os``) take 4 to 10 s each at ``-O1``. Compiled one to a core without the
precompiled header, the worst two took 184 and 119 CPU s at ``-O2`` against
15 and 19 at ``-O1``, so ``-O2`` was not tried further. ``make
coverage-model JOBS=2``, pinned to two cores at a load average of about 10,
then took 235 s (Verilator 42 s, the compile 192 s) and 397 CPU s.

Seventeen runs of the small build, each binary on a core of its own at the
same time, took 356.1 CPU s at ``-Os`` and 283.4 at ``-O1`` (20% less). They
were ``chip_random`` 6019 (with and without ``+CHIP_CYCLES=30000``),
``pwr_hold_thermal`` 479, ``pwr_hold_phase`` 497, ``pwr_brake_burst`` 567,
``pwr_burst_alone`` 419, ``telem_drop_saturate`` 351, ``pwr_hold_partial``
493, ``droop_quiet_top`` 391, ``pwr_hold_prochot`` 470 and seven runs of
under 5 CPU s. Sixteen of them wrote the same coverage data byte for byte at
both levels, and the data of the other ``chip_random`` run was overwritten
before it was compared. We did not run the whole list at ``-O1``.

The large build's model, pinned to two cores in the same way at a load
average of 12 to 13, took 618 CPU s and 5.6 minutes at ``-O1``. Its runs
were not measured at ``-O1``.

The last ``make ci`` run before this change took 1,594 s of wall time and
9,370 CPU seconds in ``make coverage`` on eight cores, about 2,800 of them
in the builds. After that change the CI target took 4,211 CPU seconds
(Verilator 52, the C++ compile 679, the runs 3,477, of which the 14 new
``pwr_hold`` runs took about 790), against about 3,000 aimed at. ``make coverage-full`` still takes about 9,000
CPU seconds.

The longest runs in Verilator are ``pwr_burst_quiet`` (small, seed 445,
638 CPU seconds) and ``alloc_burst_commit`` (small, seed 387, 554). They start first, ordered by the simulator's durations in
``dv/tests/durations.txt``, and the first of them bounds the target's wall
time on eight cores to its compile and that one run. Verilator runs the
small build at about 5,300 cycles per CPU second.

Before the compile of testbench processes moved to ``-O0``, the small
build's second testbench file (8 MB, processes only) had not finished after
four minutes at ``-Os``, and took 34 s at ``-O0`` and 399 s at ``-O1``.

Weaknesses
----------

* Only passing runs count, so a run that fails in Verilator adds nothing.
* The runs start from zeros, not from a random state.
* A generate loop's cover points are merged in Verilator's data, so each cover
  point that must be seen on its own is written out on a line of its own.
* Checkers must keep signals of temporal checks out of generate blocks while
  Verilator samples them wrongly there.
