Coverage
========

We measure line and branch coverage of the RTL, and the cover points of the
test plan, in Verilator 5.052, because the simulator counts neither lines nor
branches. The testbench is the same one that ``make test`` runs, with the same
test lists and seeds. Only the RTL under ``rtl/`` is counted. The testbench,
the plant models and the checkers are built without coverage.

The goal of the requirements is 90% of the RTL's lines and 90% of its
branches, with a written reason for every exclusion, and every cover point of
the test plan hit.

Running it
----------

``make coverage`` builds the testbench twice (small and large build) with
``--coverage-line --coverage-user``, runs every line of ``dv/tests/*.list``
on its build and seed, merges the runs with ``verilator_coverage`` and checks
the result. The target fails when a run fails, when the line or branch total
is below 90%, or when a cover point is not hit. A test listed in the known
issues may fail only if its log from ``make test`` in ``build/tests`` shows it
failing in the simulator too. A missing tool, an unparsed line in the coverage data, a
stale exclusion or a missing cover point also fails it.

Its results are placed in ``build/coverage``:

==================  ==========================================================
File                Contents
==================  ==========================================================
``report.txt``      the table below and the cover point rows
``missed.txt``      every line and branch left uncovered and not excluded
``summary.json``    the same figures, with the result of every run
``merged.dat``      merged coverage data
``annotated/``      the sources annotated by ``verilator_coverage``
``runs/``           log and coverage data of every run
==================  ==========================================================

``COVERAGE_SUBSET`` may name a file of ``<test> <build> <seed>`` lines to run
in place of the whole lists, and ``LIST`` and ``TEST`` select as for
``make test``.

How points are counted
----------------------

* A branch is one arm of an ``if``, a ``case`` item or one side of a
  conditional operator, as Verilator instruments it. It is covered when it
  was taken in at least one passing run.
* A line is covered when every block and branch arm that holds it was entered.
* Points are summed over instances and over both builds, so a line of a
  per-core module counts once.
* Runs that fail add nothing, because Verilator writes no data for a run
  that stops on an error.
* Every run starts from a zero state. Verilator would also randomize the
  testbench and the checkers, whose arming registers must start at 0, so the
  random two-state start of ``kpu_top`` used by ``make test`` is not
  reproduced here.

Exclusions
----------

Exclusions are listed in ``dv/coverage/waivers.txt``. Each names a file, or a
line range whose first line must still hold the quoted text, and a reason.
A file exclusion removes every point of the file. A range exclusion removes
only points left uncovered, and one that matches nothing is reported.

=====================================  ===========================================
Excluded                               Reason
=====================================  ===========================================
``rtl/macros/fakeregfile_64x64.v``,    behavioural models of the RAM macros,
``rtl/macros/fakeregfile_128x64.v``    which synthesis replaces by the macros
``index_width`` in ``kpu_reg_apb``,    constant functions, run only at
``field_mask`` in ``kpu_reg_file``     elaboration
and ``kpu_reg_table``, ``leaf_count``
in ``kpu_sensor_max`` and
``kpu_sensor_vote``
carry into ``USEC_HI`` in              needs 2^32 microsecond ticks, over an
``kpu_timebase``                       hour of simulated time
=====================================  ===========================================

Results
-------

The figures below were measured on a copy of the tree that also holds the
regulator model change described under "Plant models in Verilator". Of the 141
runs, 117 passed in Verilator, ``pwr_burst_overshoot`` (small) failed as in
the simulator, and 23 failed (see below). Only passing runs are counted.

========  ===============  ======  ========  ===============  ======  ========
Unit      Lines            %       Excluded  Branches         %       Excluded
========  ===============  ======  ========  ===============  ======  ========
alloc     225 / 225        100.0   0         60 / 60          100.0   0
common    16 / 16          100.0   0         8 / 8            100.0   0
droop     23 / 33          69.7    0         6 / 10           60.0    0
duty      13 / 13          100.0   0         10 / 10          100.0   0
dvfs      158 / 173        91.3    0         47 / 54          87.0    0
loop      149 / 172        86.6    0         69 / 72          95.8    0
macros    0 / 0            100.0   18        0 / 0            100.0   12
pin       58 / 58          100.0   0         16 / 16          100.0   0
power     183 / 184        99.5    0         41 / 42          97.6    0
reg       316 / 316        100.0   19        67 / 67          100.0   7
resolve   124 / 125        99.2    0         55 / 56          98.2    0
sensor    91 / 92          98.9    8         29 / 30          96.7    0
telem     247 / 249        99.2    0         62 / 62          100.0   0
total     1603 / 1656      96.8    45        470 / 487        96.5    19
========  ===============  ======  ========  ===============  ======  ========

``kpu_top`` holds only connections and continuous assignments, which
Verilator does not count as lines, so it has no row.

Cover points
------------

The cover points are cover properties in ``dv/coverage/kpu_cover.sv``, bound
to ``kpu_top``, to every ratio instance of ``kpu_resolve_raise``, to every
sensor channel and DVFS plane, and to the droop, loop, allocator, event log
and residency units. The external PROCHOT_N points read the second socket's
drive in the PROCHOT_N plant model, because the line alone cannot tell it from
the chip's own drive. A sequencer state, a loop or a droop state counts when
any plane or core shows it.

==============================================================  =======  ======================================
Cover point                                                     Result   Missed
==============================================================  =======  ======================================
each mode (input-only, output-only, bidirectional, off)         missed   off (no test drives the line with
                                                                         both directions disabled)
filter width 1 and a width above 1,000                          hit
external assertion while driving, in the window, after it       hit
every lock group locked                                         hit
W1C and hardware set in one cycle                               hit
write and COMMIT in the commit cycle                            hit
each source the sole winner, and two sources tied               missed   droop as sole winner
raise refused by hysteresis, raise after dwell                  hit
every duty from 0 to 32, slot length 1 and 32                   hit
sensor low, high, stale, never sampled                          hit
trip by two sensors, by zone loss                               hit
droop light only, heavy, masked                                 missed   all three (the droop tests fail)
every sequencer state, abandoned lowering, fault and clear      missed   abandoned lowering
each loop selected, tracking by budget and by applied sum       hit
allocation with every class fitting, and one water-filled       hit
allocator overrun                                               hit
event dropped while pending, ring wrap                          hit
residency read during a fold                                    hit
==============================================================  =======  ======================================

Plant models in Verilator
-------------------------

Verilator 5.052 keeps a single pending update for an intra-assignment delay
(``x[i] <= #d value``) inside a task. When the task is called for several
indices in one time step, only the last call's update takes effect. The sensor
model launched every sensor of a zone or of the chip in one step this way, so
all but one sensor kept code 0 and never toggled. Its pins are now driven by
one process per sensor, which waits out the code and toggle offsets itself.
The change is neutral in the simulator.

The regulator model (``dv/plant/kpu_vr_model.sv``) drives ``m_vr_ack`` and
``vrhot_n_i`` with the same construct. In Verilator every plane's acknowledge
lands on the last plane, so ``a_vid_stable`` of the DVFS checker fires in that
plane's boot handshake, and every test that needs the boot handshake fails.
The same change (one process per plane and pin) is needed there. With it,
``make test`` still passes in the simulator, apart from the known issue.

With both changes these runs still fail in Verilator and pass in the
simulator, and their causes are open:

* The droop tests, ``dvfs_droop_leading`` and ``dvfs_random`` stop on the
  droop checker (``a_off_when_disabled``, ``a_skip_rise_cause``,
  ``a_skip_on_droop``). The droop model sets margins with a non-blocking
  assignment to an indexed part-select inside a task, the construct that
  fails above, but without a delay.
* ``dvfs_raise_lower``, ``dvfs_dwell_lowering`` and ``dvfs_cap_between`` stop
  on ``a_vid_setup`` or ``a_vid_with_request`` of plane 1, and
  ``dvfs_timeout`` on ``a_done_events``.
* ``pwr_sustained_settle`` (large) does not settle within 2%, and
  ``reg_random`` (small, seed 19) stops on ``a_floor_with_budget`` of the loop
  checker.

Run time
--------

On 8 cores shared with other jobs, the two builds took 10.5 minutes and the
141 runs about 2 minutes, 12.5 minutes in all. With every test in one
process, the builds had taken 18 to 19 minutes.

Almost all of it is the C++ compile of the testbench's test processes.
Verilator inlines every task into the process that calls it, and it cannot
keep a task out of line. The testbench therefore runs each test group's
dispatch in a process of its own, so the compiler sees six smaller functions
that build in parallel. The largest, for the PROCHOT_N and sensor group,
remains the longest single compile. A rebuild with unchanged sources is
skipped.

Weaknesses
----------

* Only passing runs count, so a run that fails in Verilator adds nothing.
* The runs start from zeros, not from a random state. Verilator would also
  randomize the testbench and the checkers.
* A known issue is judged against the last ``make test`` logs, which may be
  older than the tree.
* A generate loop's cover points are merged in Verilator's data, so each cover
  point that must be seen on its own is written out on a line of its own.
