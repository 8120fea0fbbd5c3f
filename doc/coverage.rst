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

``make coverage`` builds the testbench twice (small and large build) with
``--coverage-line --coverage-user``, runs every line of ``dv/tests/*.list``
on its build and seed, and lets ``verilator_coverage`` merge the runs and
annotate the sources. ``dv/coverage/coverage.py`` then reads the annotated RTL
and the merged branch points, applies the exclusions and checks the limits.
``make ci`` does not run it. With the burst limit's test conditions, which
run up to 1.4 million cycles of the large build each, ``make test`` alone
takes about 40 minutes on eight cores and the mutation table about 30, and
coverage would run every test again in Verilator, which takes the whole run
near CI's time limit.

The target fails when:

* a run fails, unless the test is listed in the known issues and the
  simulator fails it too on the same build and seed (the script runs the
  simulator on such a test again to see this),
* the line or branch total, or that of any unit, is below 90%,
* a cover point row of the test plan is not hit, or a cover point of
  ``dv/coverage/kpu_cover.sv`` is missing from the data,
* an exclusion is stale (its first line no longer holds the quoted text, or it
  excludes nothing),
* a tool is missing, or a line of the annotation or of the merged data cannot
  be read.

Its results are placed in ``build/coverage``:

==================  ==========================================================
File                Contents
==================  ==========================================================
``report.txt``      the unit table and the cover point rows
``missed.txt``      every line and branch left uncovered and not excluded
``summary.json``    the same figures, with the result of every run
``merged.dat``      merged coverage data
``annotated/``      the sources annotated by ``verilator_coverage``
``runs/``           log and coverage data of every run
``simulator/``      simulator logs of known issues that failed here
==================  ==========================================================

``COVERAGE_SUBSET`` may name a file of ``<test> <build> <seed>`` lines to run
in place of the whole lists, and ``LIST`` and ``TEST`` select as for
``make test``. A partial run will normally miss the limits.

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
only points left uncovered.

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
carry into ``USEC_HI`` in                     needs 2^32 microsecond ticks, over an
``kpu_timebase``                              hour of simulated time
============================================  =======================================

Results
-------

No run of ``make coverage`` over both builds has finished with the fixes
below, because the C++ compile of the large build did not end in the time we
had on the loaded machine (see "Run time"), so the target has not been seen
to pass. We ran the small build's half of it with all fixes in place::

   make coverage JOBS=6 COVERAGE_SUBSET=<file of every small line of the lists>

Of its 87 runs, 85 passed, ``pwr_burst_overshoot`` failed as it does in the
simulator, and ``dvfs_random`` (seed 323) failed (see "Open failure" below).
The table is that run's ``report.txt``. The large build adds its own runs to
every row, so these figures are a lower bound for the whole target, apart
from the exclusion of ``fakeregfile_128x64.v``, which only the large build
uses and which that run therefore reported as stale.

========  ===============  ======  ========  ===============  ======  ========
Unit      Lines            %       Excluded  Branches         %       Excluded
========  ===============  ======  ========  ===============  ======  ========
alloc     225 / 225        100.0   0         60 / 60          100.0   0
common    16 / 16          100.0   0         8 / 8            100.0   0
droop     32 / 33          97.0    0         9 / 10           90.0    0
duty      13 / 13          100.0   0         10 / 10          100.0   0
dvfs      167 / 173        96.5    0         48 / 54          88.9    0
loop      148 / 150        98.7    22        69 / 70          98.6    2
macros    0 / 0            100.0   9         0 / 0            100.0   6
pin       58 / 58          100.0   0         16 / 16          100.0   0
power     183 / 184        99.5    0         41 / 42          97.6    0
reg       315 / 316        99.7    19        66 / 67          98.5    7
resolve   118 / 118        100.0   0         54 / 54          100.0   0
sensor    91 / 92          98.9    8         29 / 30          96.7    0
telem     247 / 249        99.2    0         62 / 62          100.0   0
total     1613 / 1627      99.1    58        472 / 483        97.7    15
========  ===============  ======  ========  ===============  ======  ========

``kpu_top`` holds only connections and continuous assignments, which
Verilator does not count as lines, so it has no row.

The DVFS unit misses the 90% branch limit in this run by one arm. Its six
missed arms are an acknowledge that is high in the cycle a request is decided
or set up, in each of the four states that make requests, the retry of a boot
handshake that timed out, and the saturation of the tick counter. No test
raises a stray acknowledge at those moments. The droop unit misses only the
saturation of its quiet counter, which needs a QUIET of 65,535 that no test
sets.

Cover points
------------

The cover points are cover properties in ``dv/coverage/kpu_cover.sv``, bound
to ``kpu_top``, to every ratio instance of ``kpu_resolve_raise``, to every
sensor channel and DVFS plane, and to the droop, loop, allocator, event log
and residency units. The external PROCHOT_N points read the second socket's
drive in the PROCHOT_N plant model, because the line alone cannot tell it from
the chip's own drive. A sequencer state, a loop or a droop state counts when
any plane or core shows it.

Every row was hit in the small-build run above.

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

Twenty-three runs that pass in the simulator failed in Verilator before this
release. Their causes are below. The fixes were checked on the small build in
the run above and in separate testbenches. No large-build run was repeated
with the fixes, so the fix for ``pwr_sustained_settle`` (large) rests on the
separate testbench alone.

Generate-block signals in temporal checks (21 runs)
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
   ``a_done_events`` of plane 1 failed on handshakes that are correct. This
   stopped ``dvfs_raise_lower``, ``dvfs_dwell_lowering``,
   ``dvfs_cap_between`` and ``dvfs_timeout`` (both builds). The droop
   checker did the same with every per-core signal, which stopped the three
   droop tests, ``dvfs_droop_leading`` and ``dvfs_random`` (13 runs) on
   ``a_skip_rise_cause``, ``a_skip_on_droop`` and ``a_off_when_disabled`` of
   a core other than 0. Both checkers now read only ports and module-scope
   vectors in these checks, with the same meaning. The design was not at
   fault. The droop source model, which the earlier notes suspected, sets
   its margins correctly in Verilator and is unchanged.

Floor event with an older output (``reg_random``, small, seed 19)
   ``a_floor_with_budget`` of the loop checker required the budget of a floor
   event to equal the present floor budget F. A loop that does not run at a
   tick keeps the output and below flag of its last run, and the budget is
   the lowest latest output (the interface specification, Control loops), so
   after a commit that raises F between two interval ticks the event carries
   the earlier F. The reference model does the same. The checker was at
   fault and now checks the value only when every enabled loop ran at the
   tick, as ``a_budget_in_limits`` does. Verilator's random numbers gave this
   commit timing, the simulator's did not.

Activity vector of the workload model (``pwr_sustained_settle``, large)
   The workload model wrote the 2,048-bit ``activity`` vector of the large
   build with indexed non-blocking writes, both from its clocked loop and
   from the test tasks. Verilator 5.052 then keeps only a few of the loop's
   writes per cycle, so the cores emitted about one percent of their demand
   while they ran at ratio 255. The power readback still matched the power
   model, which sees the same pins, but the long average stayed about 90%
   below the sustained limit and never settled. A separate testbench with
   the model alone loses the writes at 128 cores and not at 16, which is why
   the small build passed. Each activity nibble is now a variable of its own
   behind the port, and that testbench then sees the full demand.

Margin vector of the droop source
   The droop source set margins the same way, from tasks only, and Verilator
   loses writes when several calls fall in one time step, at any core count
   (a separate testbench with random margins saw lost writes at 4, 16 and 128
   cores). Each margin is now a variable of its own as well. No run was seen
   to fail for this alone, because the droop checker stopped those runs
   first.

The regulator and sensor models already drive each plane's and sensor's
pins from a process of their own, because Verilator keeps only the last of
several intra-assignment delays on one vector in a time step.

Every model change is neutral in the simulator: ``make test LIST=dvfs`` and
``make test LIST=power`` pass as before, with ``pwr_burst_overshoot`` (small)
failing as listed in the known issues.

Open failure
------------

``dvfs_random`` (small, seed 323) stops in Verilator on the reference model's
sequencer rule check: "plane 1 raise to VID 0x62, need is 0x7e" at cycle
10,038. The model accepts a raise only to a need seen in the last eight
cycles. The run passes in the simulator, whose random numbers differ, and it
failed on the droop checker in Verilator before, so this check was not
reached there. Its cause is not yet known. It may be a raise whose setup an
acknowledge held back while the need moved on, which the interface
specification allows, or a fault of the design or the model.

Run time
--------

We measured the target on 8 cores shared with other jobs, at a
load average between 45 and 70, so the times below are far above what a
quiet machine gives.

===========================================================  ============================
Run                                                          Time
===========================================================  ============================
``make coverage JOBS=2``, both builds with one compile job   small 16 min, large 53 min;
each, started at a load of 0.2 rising to 50                  stopped 11 min later, after
                                                             51 of the 141 runs
``make coverage JOBS=8``, started at a load of 59            stopped after 21 minutes,
                                                             with 74 of the large build's
                                                             94 C++ files still to compile
small build only (see "Results"), ``JOBS=6``, started at a   31 min: 26 min to build,
load of 48 rising to 70                                      5 min for 87 runs and the
                                                             simulator rerun of the known
                                                             issue
===========================================================  ============================

The complete ``make coverage JOBS=8`` was not run to its end, so we have no
figure for it.

Almost all of it is the C++ compile of the testbench. Verilator inlines every
task into the process that calls it, so the testbench runs each test group's
dispatch in a process of its own, which gives six smaller functions that
build in parallel. A rebuild with unchanged sources is skipped.

Weaknesses
----------

* Only passing runs count, so a run that fails in Verilator adds nothing.
* The runs start from zeros, not from a random state.
* A generate loop's cover points are merged in Verilator's data, so each cover
  point that must be seen on its own is written out on a line of its own.
* Checkers must keep signals of temporal checks out of generate blocks while
  Verilator samples them wrongly there.
