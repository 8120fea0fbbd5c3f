Known issues
============

Failing tests
-------------

Each entry names a test, its build and the reason, in the form that the test
runner reads. A listed test still runs, and its failure is reported as known.

* ``icc_backoff_settle`` (large): the settling target of 50 runs is missed
  in three of its rows. Without a brake, the step to 1.5 times ``LIMIT``
  (8143) settles after 81 runs. That step comes after 60 runs of the start
  from R15 with ``LIMIT`` already at 1.25 times ``ICC_SUSTAINED``, where
  several planes still trip, and it reads the applied ratio of a plane
  under ``CAP_CURRENT`` (60), so that plane's g steps outside 2 to 6. The
  test is at fault for its start (Back-off settling asks for a step from a
  settled loop). In both brake cases the ramp ends, 49 runs after the step
  in 8145 (``+ICC_RAMP=1``) and 179 in 8147 (``+ICC_RAMP=2``), against 300,
  but the average settles within 2% only 74 and 54 runs after the ramp's
  end, against 50. The design matches the reference model in every cycle.
  Why the large build's planes settle more slowly after the ramp than the
  small build's (0 runs in both cases) has not been analysed.

Missing features
----------------

* The current limiter's top-level tests in ``dv/tests/icc_top.list`` do
  not yet cover the held and raise flags and their cycles, the current
  peak of a stale plane as an own limit in the hold, the ramp gate and the
  allocator, the allocator's latch of the current caps, ``STATUS.ICC_FLOOR``
  and its interrupt, or a residency high word above 0.
* The current limiter's closed-loop tests at the top (``icc_loop.list``)
  are in, and 3 of their 25 rows fail (Failing tests).
* Release 1.2, the current limiter, is not complete. The back-off settling
  target is missed on the large build (Failing tests and Missed targets),
  and ``make release`` and ``make coverage-full`` have not been run on the
  limiter's RTL.
* ``chip_random`` does not yet drive the limiter. A stimulus of random
  limiter writes, forced codes and report periods was written and taken
  out again, because under the coverage build one run failed the power
  cap check of the allocator ("power caps changed without an expected
  allocator run") and the cause was not found.

Missed targets
--------------

* Back-off settling of the current limiter at the top (``icc_backoff_settle``,
  large build): 81 runs after a step to 1.5 times ``LIMIT`` without a brake
  (59 before the present eligibility rule, from the same faulty start), and
  74 and 54 runs after the end of the two brake cases' ramps, against the
  target of 50 (Failing tests). These are the best figures of two attempts
  at the brake cases, whose ramps did not end at all after the first. Every
  brake ramp now ends within 300 runs of the step
  on both builds (43 to 179 runs), and the small build meets the target in
  every row (27 runs without a brake, 0 runs after each ramp). The unit
  bench meets the settling target (15 to 23 runs).

CI time
-------

``.ci/run`` must take at most 30 minutes on eight cores and at most 90
minutes on two. ``make ci`` runs its targets in two lanes side by side,
each target of a lane after the other:

* ``make test``, ``make coverage`` and ``make mutants``, at nice 10;
* ``make formal``, ``make elab`` and ``make lint``, each line marked with
  its target's name.

The proofs start at once, longest first, and the lower priority of the
simulations leaves each running proof a core of its own, so the brake's
bounded proof ends while the tests run. Coverage's model (``make
coverage-model``) is compiled at ``-O1`` beside ``make test`` at nice 19,
so it takes only the cores that the tests and proofs leave idle, and
``make coverage`` waits for it (the coverage notes, Run time). The runs
below were made on clean clones of the present tree, each with the machine
to itself:

=========================================  ==========  ================
Run                                        Wall        Release 1.1 tree
=========================================  ==========  ================
eight cores                                16.1 min    29.2 min
two cores (``taskset -c 0,1``)             61.3 min    72.8 min
=========================================  ==========  ================

=========================  ===========================  ===========================
Target                     Eight cores                  Two cores
=========================  ===========================  ===========================
``make test``              733 s (4,382 CPU s, 449      2,749 s (4,221 CPU s)
                           runs, 3 known failures)
coverage model, beside     227 s (622 CPU s)            774 s (525 CPU s)
the tests
``make coverage``          189 s (1,414 CPU s, 206      782 s (1,535 CPU s, 206
                           runs)                        runs)
``make mutants``           48 rows                      48 rows
=========================  ===========================  ===========================

The two-core run was made on the tree before the limiter's unit bench went
back to the reference model's limiter, a change of the unit bench alone,
and the eight-core run on the present tree. The two-core run has the most
room it has had, 29 minutes. Earlier attempts at the CI time cut the test lists' time
(one compile per build, the large build's longer burst windows in a release
list), ran CI's coverage on the small build only with its longest runs left
out (the coverage notes, Runs), ran the proofs, the elaboration check and
lint beside the simulations, and then moved the coverage model's compile
beside the tests. ``make release`` runs the full coverage of both builds.

Weaknesses
----------

* A plane whose loop is not enabled trips again at P after each dwell
  when its load is above ``LIMIT`` at P, so the gate stays open only from
  the cores' catch-up to the next trip, and a ramp with a longer
  ``PERIOD`` does not end while that load lasts (design review CL-16). The
  specification states this under Back-off settling. No test runs it.
* A loop that trails P - 1 during a brake's ramp at a low load can be
  frozen by heavy droop or a raise of its plane's voltage while the ramp
  steps on, because the gate waits on neither for a core below P by its
  own cap. Its first free run then lifts the cap by several steps at once
  (design review CL-32). The loop's own rises are not bounded by the ramp,
  as without a brake. No test runs it.
* A mean report that spans a brake's onset can trip the peak limit after
  the cores have caught up at P, although the current at P is below
  ``LIMIT``. The plane then backs off to P - ``BACKOFF`` and keeps its cap
  below P until the ramp ends (design review CL-15 and CL-33). A back-off
  that took the highest ratio over the sample's interval would close it,
  but would also weaken the walk of repeated trips. No test runs it.
* The ramp gate compares the caps of PROCHOT, VRHOT, the thermal source and
  a current peak with P, not with each core's own cap, so a VRHOT cap of 130
  on a plane whose cores sit at an own cap of 120 keeps the gate closed
  while P is 136, although it caps no core (design review CL-34). Ramp gate
  states the compare with P. No test runs it.
* A plane in its fault state counts as caught up, so its samples at the
  fault's ceiling are eligible and its loop winds the cap up to R15
  (design review CL-40). No test runs it.
* The reference model cancels a waiting allocator run at a report in the
  last cycle of the run in progress that equals the running budget, where
  Budget allocation starts the waiting run with that report's budget, as
  the design does. No test of the lists places such a report there. A
  directed trial at ``TICK_CYCLES`` 44 in the small build showed the
  scoreboard's power cap check failing on it.
* Mutation row M048 (``peak_event`` stuck at 0 in the resolver's gate
  compare) is waived: it shows only when a current peak lowers the duty
  alone during a brake ramp, and no test drives that yet.
* The limiter's unit testbench is not in ``make coverage``, which measures
  the top-level runs of the small build only. The top-level runs reach
  ``kpu_icc`` through ``icc_top.list`` and ``icc_loop.list``.
* The brake proof is bounded to 40 cycles and covers the present caps
  alone. The cores are held at or below P and Q by the brake checker in
  simulation only.
* The brake checker's PROCHOT_N rule leaves out a change of the brake's
  filtered state within 8 cycles of a sensor sample or 16 of a commit, and
  it does not model a sensor that turns stale at a tick, which can also
  move the drive. The pin proof covers the general case.
* Only ``pwr_brake_burst`` checks the burst bound after a brake while the
  burst loop binds, and it runs that loop alone at ``SHORT_SHIFT`` 4, with
  a workload of 1.5 times ``PL_BURST`` and one brake of 20 ticks. With every
  loop enabled, ``pwr_brake_load`` keeps ``PWR_SHORT`` 16.6% below
  ``PL_BURST`` after the ramp, because the sustained loop binds there.
* The brake ramps that end in ``chip_random`` are its calm ramps, during
  which PROCHOT_N, VRHOT_N, the thermal steps, acknowledge windows, table
  holds and PROCHOT_FORCE are held off and a fast ramp is committed. Ramps
  under the other events run and their ticks with the gate closed are
  counted, but they seldom end before the next brake or the reset.
* ``chip_random`` clears ``STATUS.VR_TIMEOUT`` only while the brake is
  idle, because the end of a fault has no cycle at the ports for the
  reference model's gate. A fault that ends during a ramp is not exercised
  at random.
* ``chip_random``'s bound monitor holds the cores at ``BRAKE_CAP.RATIO``
  while the line is low. It checks neither P during the ramp nor the duty
  cap Q, which the brake checker holds the cores to in every test.
* ``chip_random``'s thermal window closes on the reference model's cause
  bits, so the brake's placement follows the model. A cause that the
  design misses still shows in the scoreboard's compare of every core's
  ratio with the model.
* The calm brake holds the software's table commit and PROCHOT_FORCE pulses
  until its ramp ends, so a segment whose brake window opens early runs
  them later. In the large build's runs of 20,000 cycles the segments then
  overrun their share, and the later ones are shorter.
* While an event holds part of the chip, the residual of the long average
  also takes in a fall that a workload step causes, so the sustained loop
  answers such a step with the unheld share of its integral gain until the
  event ends. With VRHOT_N held on one of the small build's two planes,
  ``pwr_hold_partial`` settled in 48 to 95 intervals against its bound of
  100 (50 times N/U), and four of its six steps took more than the 50
  intervals that the requirements give for steps with no event.
* The loop checker does not judge the headroom limit and the burst error
  of a run that starts within 51 cycles of two ticks closer than 16, which
  are outside the power estimate's range and change the short average
  under the run. Nor does it judge the budget, integrators and outputs
  against F and C of a run whose per-core limits or R0 changed in the 7
  cycles after its tick, which only a commit at a tick closer than 16
  cycles can do, because the design takes F and C from its adder trees
  5 (small) or 6 (large) cycles after the tick. With the brake's registers
  in the register map, ``reg_random`` (small, seed 19) in Verilator reached
  runs at ``TICK_CYCLES`` 1 in which the design took a later short average
  and later limits than the checker.
* ``pwr_hold_dropped`` runs the hold's residual at ``TICK_CYCLES`` 40 with
  the loop closed, and ``pwr_hold_short_tick`` at 16 (two dropped ticks a
  run) with ``ALLOC_EN`` clear, tracking by the usable sum, and a
  ``LONG_SHIFT`` commit at a dropped tick (design review DR-46 and DR-60).
  Both run the sustained loop alone, so no test runs the burst loop at
  dropped ticks with an event. ``pwr_hold_short_tick`` compares the
  design's d and Lr with the model by their register names, so it does not
  run on a netlist. ``pwr_hold_settling`` places a pulse while the
  sustained loop settles (DR-47) at ``INTERVAL_TICKS`` 1 only.
* At ``TICK_CYCLES`` 40 an allocator run is longer than the 80 cycles
  between the ticks that the loops take, so the caps of a tick land 3 to 10
  ticks after it. With the hold tests' gains and window power, a first run
  of ``pwr_hold_dropped`` saw the large build's budget swing between F and
  C with the burst loop enabled, while every readback matched the model.
  No settling figure is stated for ticks that short, and the test runs the
  sustained loop alone with its limits scaled by 40/425.
* Two moves of the sequencer's fault state have no cycle that a port shows:
  a timeout in the release wait and the end of a fault after
  ``STATUS.VR_TIMEOUT`` is cleared. The reference model follows both
  outcomes for one cycle there and does not compare the budget of a tick
  whose hold state depends on it, nor the power caps that such a budget
  starts. It counts and prints both. No run of the present lists reaches
  the skipped cap path, and ``chip_random``'s own ``CHIP_BUDGET`` readback
  does not look at the tick's uncertain flag.
* The window bit of every core is cleared by the timebase tick with no
  register between, so the tick fans out to every resolver slice. Synthesis
  of the large build and layout of the small build meet timing with it, but
  the large build has not been laid out.
* After a ``LONG_SHIFT`` commit from 4 to 6 right after an event,
  ``PWR_LONG`` was still outside 2% of ``PL_SUSTAINED`` 61 intervals later
  (``pwr_hold_phase``, printed as information). A 64-tick average settles
  more slowly than the 50 intervals that the requirements give for the
  16-tick average, whatever the hold does, so the test checks only the
  budget's continuity there.
* ``make test`` compiles each build once and runs every test on that image.
  The compiled start state is drawn from seed 1, and each test draws its
  own random two-state start again at time 0 from its seed, the same start
  that a single run with that seed had. This uses a trial mode of the
  simulator (the tools notes). The logs of 23 tests of both builds,
  with their ``MEASURE`` lines, check counts and one failure then listed as known, were
  the same line for line as those of single runs, but a new release of the
  simulator could break this. A mutation row still compiles its changed
  copy of the design once, and the coverage script's reruns of known issues
  compile per run.
* Simulation speed: the large build runs at about 2,200 cycles per CPU
  second. We measured where the time goes by leaving parts of the testbench
  out of ``pwr_burst_overshoot`` (large, seed 407, ``SHORT_SHIFT`` 4) for
  40,000 cycles and taking the least CPU time of two runs. The bound
  checkers take about 60% of it, the scoreboard with the reference model
  about 20%, and the design with the plant models and the stimulus the
  rest. The checkers also add about 10 s of CPU time to the large build's
  compile. In the simulator's profile of signal changes, the droop
  checker's per-core quiet counters and the telemetry checker's per-core
  ages change most, every cycle for every core. The telemetry checker now
  writes one age counter a cycle, which gave a gain within the noise of the
  loaded machine (42,000 cycles with the compile, least of three runs
  39.4 s against 40.5 s). Leaving out the droop checker or the resolver
  checker alone saved no time outside that noise either (least of three
  runs 34.8 s and 39.6 s against 35.7 s), so the cost is spread over the
  checkers, and no check was cut to save it.
* The carry from ``USEC_LO`` into ``USEC_HI`` comes 2^32 ticks after reset,
  so ``reg_usec_carry`` loads the counter and the register model just below it
  from the testbench. It reads both words through the carry at one tick a
  cycle, with low-word reads at every edge from two before to two after the
  wrap of the low word, and at a tick every 7 cycles with random gaps.
  ``telem_carry`` checks event-log stamps on both sides of the carry in the
  same way. The load writes the timebase's registers by name, so neither test
  runs on a netlist, and the checker of tick counting is held off over the
  edge of the load. The wrap of the whole 64-bit count is not reached.
* The high half of a residency counter stays 0 unless it is loaded.
  ``telem_carry`` loads one counter (the last core's unthrottled slot) just
  below 2^32 into its RAM word and pre-counter while ``RESIDENCY_EN`` is clear,
  gives the testbench's count and the fold checker the same value, and reads
  it through the carry. This checks the high-word latch with non-zero data and
  kills mutation row M030. Only bit 32 of the count is seen to change, and the
  other counters' high halves still stay 0.
* A V-F table commit that is accepted after a lowering's target is on
  ``m_vr_vid`` does not hold the request back, also when a stray acknowledge
  delays the request by some cycles. The ceiling falls at the commit cycle
  plus 3 and the cores are clamped 2 cycles later, but the rail may reach the
  target while a core still runs at the old ceiling, until its clock generator
  settles. This follows the interface specification, which has the lowering
  go out with its VID. The DVFS ratio proof found the stray-acknowledge case
  and judges such a lowering only from the clamp on.
* The stimulus of the random tests depends on the order of the static
  processes in the testbench, because each process is seeded in declaration
  order. A process added ahead of the test groups changes what every random
  test runs.
* ``dvfs_random`` stopped on the reference model's raise and idle request
  checks, with no port mismatch, under stimulus other than that of its listed
  seeds (large build, seed 324 with two always blocks ahead of the test
  groups, and seeds 1003, 1008, 1009 and 1012 large, 1007, 1009 and 1010
  small). The model was at fault. It formed each need VID from the V-F table
  of the desired ratio's cycle, while the sequencer looks the need up in the
  table it holds when the need reaches it, so after a table commit the design
  raised to a need VID that the model never formed. Once that was fixed, seed
  1008 showed that the model also dropped a replaced clamp ceiling that only
  the queued table sets apart from the others. Both are fixed, and the
  interface specification now gives the latency of a table commit to the need
  VID. Seeds 1003 and 1008 (large) and 1007 (small) are still in the DVFS
  list, but the test now commits a table with the caps that move every
  plane's need in each segment, so they no longer replay those runs.
* On the synthesized netlist (``make gatesim``) the scoreboard cannot see the
  allocator output, so the cycle at which the power caps switch is not
  checked there, and only the checkers bound at the ports of ``kpu_top``
  run. The netlist runs without cell delays.
* An acknowledge that rises spuriously within the synchronizer delay
  before a request is taken as the acknowledge of it, so the ceiling rises
  with the rail still low. One that rises in the cycle after ``m_vr_vid``
  moved holds the setup back (Waits for a low acknowledge), which
  ``dvfs_ack_limit_setup`` places. ``chip_random`` holds an acknowledge high
  only after a handshake has raised it. Seen in development runs before the
  held-back setup was specified: ``m_vr_vid`` moved without a request (cycle
  37257), and a core ran at ratio 138 against 120 at the rail's VID (cycle
  59020).
* A wait for a low acknowledge that runs out in the lowering clamp takes
  the lowering's target as the acknowledged VID, although no request went
  out and the rail can still be at the old VID. After the fault is cleared,
  a raise to a VID between the two lowers the rail without the clamp's wait
  for settled cores. Every core has been asked for at most the target's
  ceiling since the clamp began, so the requirement on the ratio asked of a
  core holds, but a core whose clock generator has not settled in all that
  time can still run at its older ratio. This needs a regulator that holds
  its acknowledge high and a clock generator that does not settle at once.
  The DVFS ratio proof leaves this timeout out (the formal proofs notes, Assumptions and models).
* ``dvfs_ack_limit_top`` counts at ``TICK_CYCLES`` 1 until 40 ticks before
  the limit, below the power path's specified range. The power model's
  budget then differs from the design for about a dozen ticks after the
  return to 64 cycles, so the test compares ``CHIP_BUDGET`` with the model
  only from the 25th tick on, and with the budget rule's arithmetic
  throughout.
* ``chip_random`` reads ``PWR_SHORT``, ``PWR_LONG`` and ``CHIP_BUDGET`` 26
  cycles after a tick, before the loops report that tick's budget, so it
  compares ``CHIP_BUDGET`` with the budget of the tick before. A read
  within two cycles of a report is not compared.
* ``chip_random`` commits each V-F table while raises that its lead table
  started are held up, so a table commit during a lowering request is left
  to chance.
* ``chip_random`` holds ``LOOP_MARGIN`` above every ceiling budget, so it
  never tracks by the usable sum. ``pwr_windup`` no longer tracks by it
  either, because under the hold rule its PROCHOT segment holds the loops.
  Tracking by the usable sum is compared with the reference model wherever
  a closed-loop test reaches it, but no directed test now places cores
  under their own limits below B on purpose. The bound monitor of
  ``chip_random`` checks ratios, not duties, against the caps in force.
* Verilator 5.052 takes wrong sampled values for ``$past``, ``$rose``,
  ``$stable``, ``$changed`` and ``|=>`` of a signal declared inside a generate
  block, after the block's first iteration. A checker written that way passes
  in the simulator and fails, or could miss a fault, in Verilator. The bound
  checkers now keep such signals at module scope.
* Verilator 5.052 loses indexed non-blocking writes to one wide vector from
  several calls in a time step, or from a clocked loop and a task together.
  The plant models drive every core's pins from variables of their own.
* ``alloc_commit_run`` places commits inside allocator runs at ticks that
  the loops take, at a constant budget or with one budget waiting, and
  ``loop_commit_dropped`` places commits at dropped ticks, 14 of which
  discard a run in progress in each build. No test commits again within 231
  cycles (large) or 133 (small) of a commit at a dropped tick, and none
  clears ``ALLOC_EN`` during a run, which the power model follows by the
  same rule.
* ``pwr_burst_dropped`` runs with ``ALLOC_EN`` clear, so the cores' ratios
  under dropped ticks are only checked without allocation. The power model
  now times runs that chain when ticks are shorter than a run
  (``alloc_overrun``), so the reason to keep the allocator off there is gone.
* ``alloc_burst_commit``, the burst limit's condition with a commit at the
  step, runs ``SHORT_SHIFT`` 4 to 6 in the small build and only 4 in the
  large build, because the large build's entries at 5 and 6 would add about
  five and fifteen minutes to the power list. It is not run at 7.
* The burst tests run one workload mix with equal power weights, the leakage
  table at 0 or at half ``PL_BURST``, and ``TICK_CYCLES`` 425 (30 in
  ``pwr_burst_dropped``). ``pwr_burst_alone`` checks 64 budgets from 16a
  ticks after the step, at ``SHORT_SHIFT`` 4 to 7 in the small build and 4
  and 7 in the large build.
* The large build runs at about 1,700 cycles a second on an idle machine,
  so its burst conditions at ``SHORT_SHIFT`` 5 to 7 take 2 to 13 minutes
  each and sit in the release list ``release/burst_large``, which
  ``make ci`` does not run. Every entry of it passed on the RTL with the
  brake (``make release``), but a change to the loops is checked at those
  windows only when someone runs it.
* With ``LOOP_MARGIN`` 0 the burst loop alone can settle up to about 1%
  under ``PL_BURST``. In the small build at a budget near 1,400 the budget
  alternates between two adjacent values: the applied sum at the tick is
  one unit under the budget, so tracking sets the integrator to the
  applied sum, and ``KI * eb`` is then under one unit. An earlier form of
  ``pwr_burst_floor`` showed it (``PWR_SHORT`` 10,336 against 10,440). The
  present test settles at a budget of 1,330 and does not print
  ``PWR_SHORT`` at the limit. The burst bound and the settling rule hold,
  but the loop does not reach the limit.
* After one window with no activity the budgets of the next 16a ticks span
  9.3% of C at ``SHORT_SHIFT`` 4 and 1.1% at 7 (both builds)
  before the loop settles again (``pwr_burst_quiet``), because the short
  average falls by 1/a of the way and the power error turns positive.
* After a brake during which planes entered their fault state, a clear of
  ``STATUS.VR_TIMEOUT`` that does not follow the recovery order of the
  interface specification (Power brake, Regulator faults during a brake)
  raises each faulted plane in one handshake, as after any fault. The bit
  is shared, so every faulted plane lifts its cores from the fault's
  ceiling to the ramp's end within the spread of the regulators' settle
  times (design review BR-02). ``brake_fault_recovery`` measured a rise of
  225 (ratio 16 to 241) in one cycle on both builds, and
  ``brake_ramp_fault`` the same rise on a single plane that faulted during
  the ramp (DR-51).
* A core whose clock acknowledge never rises, outside the clock
  generator's contract, keeps its plane in the boot wait, which has no
  limit while the regulator acknowledge is low. During a brake's ramp the
  plane's ceiling can still rise, so the gate stays closed and every core
  stays at the present caps until reset (design review BR-04).
* ``brake_ramp_dwell`` and ``brake_ramp_spacing`` judge the rise bound,
  the spacing of rises and the wait for a dwell on the applied ratio at the
  ports. A core's duty rise (``DUTY_STEP``) and its dwell are judged only
  through the reference model, which the scoreboard compares with
  ``core_clk_en``. The brake checker bounds Q's own rise by ``DUTY_STEP``
  and every core's enabled cycles by Q.
* The cause vector has no port, so the scoreboard does not compare it in
  every cycle. The brake's bit 8 is checked in the model against the rule
  of Cause vector, and in the design only through residency slot 9, read
  by ``brake_telemetry`` once each ramp has ended.
* The reference model's ramp gate takes a plane's fault state in the cycle
  that ``m_vr_req`` shows. It does not follow the second timing that the
  model keeps for a timeout in the release wait or the end of a fault, so
  a brake test that faults a plane near a tick of the ramp can differ by
  one tick. ``brake_ramp_fault`` and ``brake_fault_recovery`` fault planes
  only by a request that is never acknowledged or an acknowledge held high
  after a raise, whose cycles ``m_vr_req`` shows, and clear
  ``STATUS.VR_TIMEOUT`` only after the ramp's end, so they do not reach
  this case.
* ``brake_fault_recovery`` follows the recovery order with a commit only
  once every core runs at the previous cap. Firmware that commits raises
  of ``STEP`` more often than once a ``DWELL`` lets T run several steps
  ahead of D, and the next dwell then lifts the cores by more than
  ``STEP``. No test runs that case.
* ``brake_ramp_fault`` reads plane 1's fault from ``PLANE_STATE`` by
  polling, so the fault's cycle is checked within 8 cycles of the model's.
  The cores' ratios are compared with the model in every cycle.
* The large build's VRHOT_N and thermal hold runs at ``INTERVAL_TICKS``
  1,000 are only in ``release/hold_large``, which ``make ci`` does not run,
  and ``pwr_hold_long``, ``pwr_hold_partial`` and ``pwr_hold_phase`` run on
  the small build only (test plan, Hold during throttle events).
* At ``INTERVAL_TICKS`` 1,000, 50 intervals are about 21 million cycles, so
  the hold tests and ``pwr_hold_brake`` check ``PWR_LONG`` within 2% from 64
  to 200 ticks after the release in place of the 50-interval rule.
* The fault trial of ``brake_duty_high`` (mutation notes, Fault trials of
  the brake tests) is still caught only by the register checker. It sets
  the duty's lowered flag for a field that acts as 32, which cannot lower
  Q, and the test's own checks, the step timing at an open gate included,
  match the model with it. On a netlist, where the register checker is not
  bound, such a fault would go unseen.
* ``make test`` starts ``kpu_top`` from the simulator's random two-state
  values, so a register without a reset cannot show as x there. Only
  ``make gatesim`` starts from x, and it runs twelve tests of the small
  build.
* The release and fault tests hold the brake for 400 ticks, not 1 ms (test
  plan, Power brake). Every plane has lowered or faulted well before the
  release, so a longer brake changes nothing that the model shows.
* The power model takes a write to its registers when the design answers
  it without ``pslverr``, so a locked write that the design takes moves the
  power model with it. The reference model's lock check reports such a
  write (test plan, Environment). Window reads that a test makes with the
  APB driver directly are not checked for undefined bits.
