Known issues
============

Failing tests
-------------

Each entry names a test, its build and the reason, in the form that the test
runner reads. A listed test still runs, and its failure is reported as known.

* ``pwr_quantization`` (small): the closed-loop quantization of the chip
  budget is 1.44% against the 1% bound, since ``SHORT_SHIFT`` 3 is no
  longer accepted and the test runs at 4. The largest differences come
  after a fall of the workload, at budgets near 640 (16% of C), where the
  headroom limit binds. It takes the integer ``PWR_SHORT``, so a short
  average that differs by one unit between the fixed-point and
  double-precision copies moves the allowance by ``a - 1``, and the copies
  then differ by about 10 units for many ticks. Run on the reference model
  alone with the burst tests' gains (KP 240, KI 16), the test gave 1.57%
  with the loop in budget units, 1.63% with the loop on the power error and
  0.71% with Q formed from the short average's 8 fraction bits. With the
  present gains (KP 480, KI 32) the last gives 1.34%, so carrying the
  fraction bits into Q is not enough alone. No fix has been designed.
* ``pwr_windup`` (small): from idle the budget leaves the ceiling 4 ticks
  after the step, against the test's own bound of 2 ticks, which was set
  for ``SHORT_SHIFT`` 3. At 4, the smallest accepted window, a step to
  twice the demand needs about five windows before the allowance falls
  under the window power at C, and the loops ask for less only then. The
  design matches the reference model at every tick. The bound must be
  restated from the allowance arithmetic of the headroom limit.
* ``chip_random_first_tick`` (small): seed 411 stops on the test's own
  stimulus rule, because its random stream makes no V-F table commit during
  a transition. With its earlier stream the loops enabled by a commit at the
  first tick after reset started from the floor budget (expected 2385 after
  the tick at cycle 1626, seen 461). That was a fault of the design, whose
  integrators reset to 0 where a disabled loop holds ``I = C << 8``. They
  now reset to the ceiling budget, which ``pwr_burst_first_tick`` checks on
  both builds.

Missing features
----------------

None. Every unit of the architecture is in the build.

Missed targets
--------------

* Loop quantization: 1.44% against 1% (``make test``,
  ``pwr_quantization``), see the failing tests above.

* Coverage: ``make coverage`` has not yet been seen to pass, and it is not
  part of ``make ci``, because with it CI would come near its time limit.
  The twenty-three runs that failed only in Verilator have known causes, in
  checkers and plant models, and are fixed. No run of both builds was
  completed on the final tree. The small build's half, before the headroom
  limit, gave 99.1% of lines and 97.7% of branches with every cover-point
  row hit, but the DVFS unit at 88.9% of its branches (no test raises a
  stray acknowledge while a request is decided), and ``dvfs_random`` (small,
  seed 323) then failed in Verilator on the reference model's raise check,
  which the later fixes of the model's plane need may explain. No test sets
  a QUIET of 65,535 with a long enough quiet spell to saturate the droop
  unit's quiet counter. See ``doc/coverage.rst``.
* CI time: ``make ci`` took about 80 minutes on eight cores against the
  half hour aimed at, ``make test`` about 40 minutes of it, mostly in the
  burst limit's conditions at ``SHORT_SHIFT`` 5 and 6 in the large build,
  and the mutation table about 30. Those large-build conditions are now in
  the release list ``release/burst_large``, outside CI, and the power list
  gained the small build's conditions at ``SHORT_SHIFT`` 7, which run 2 to
  2.8 million cycles each. ``make ci`` has not been timed since.

Weaknesses
----------

* The simulator keeps no compiled image between runs when it starts from a
  random two-state state, so every test compiles the whole design again.
* The carry from ``USEC_LO`` into ``USEC_HI`` is not reached in simulation
  (2^32 ticks). Only the latch of the high word is checked.
* The high half of a residency counter stays 0 in any simulation, so the
  high-word latch is only checked with zero data (mutation row M030).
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
  VID. Seeds 1003 and 1008 (large) and 1007 (small) are in the DVFS list. No
  directed test commits a table while the need moves, so this case is reached
  only by those seeds.
* The interface specification says when a cleared ``DROOP_EN`` bit takes
  effect (the edge after the commit loads the active copy) but not when a set
  one does. ``droop_enable_mid`` expects the same edge for both, as the
  reference model does, so the skip request rises two edges and the droop cap
  four edges after that load.
* On the synthesized netlist (``make gatesim``) the scoreboard cannot see the
  allocator output, so the cycle at which the power caps switch is not
  checked there, and only the checkers bound at the ports of ``kpu_top``
  run. The netlist runs without cell delays.
* The interface specification gives no latency for a commit of
  ``PIN_CTRL`` (PROCHOT_N mode or ``VRHOT_EN``) or of a thermal threshold.
  The design applies a mode or ``VRHOT_EN`` commit one cycle after a cap
  commit (a probe that enabled the input with the line held low saw the
  PROCHOT cap at the commit plus 5 cycles, where a lower cap takes 4), and a
  threshold commit one cycle later than a trim, as its sensor pipeline does.
  The reference model follows the design here, so no test bounds these.
* The specification requires both that ``m_vr_vid`` changes only one cycle
  before ``m_vr_req`` rises and that a request is made only while the
  synchronized acknowledge is low. An acknowledge that rises spuriously in
  the cycle between the two cannot satisfy both, and one that rises within
  the synchronizer delay before a request is taken as the acknowledge of it,
  so the ceiling rises with the rail still low. ``chip_random`` therefore
  holds an acknowledge high only after a handshake has raised it. Seen in
  development runs: ``m_vr_vid`` moved without a request (cycle 37257), and a
  core ran at ratio 138 against 120 at the rail's VID (cycle 59020).
* ``chip_random`` reads ``PWR_SHORT``, ``PWR_LONG`` and ``CHIP_BUDGET`` 26
  cycles after a tick, before the loops report that tick's budget, so it
  compares ``CHIP_BUDGET`` with the budget of the tick before. A read
  within two cycles of a report is not compared.
* ``kpu_safety_checker`` (``a_drive_has_cause``) fired once in a development
  run of ``chip_random_estimator`` while the scoreboard agreed with the
  model's drive. The final list does not reproduce it and it is not yet
  analysed, so a gap in the checker's view of the hot state is as possible
  as a drive with no cause.
* The lowering hold of the DVFS sequencer is compared with ``DVFS_HOLD`` only
  at a tick. A commit that lowers ``DVFS_HOLD`` below the ticks already
  counted therefore starts the lowering at the next tick, where the field
  rules of the interface specification ask for the next cycle, while the
  lowering latencies of Voltage sequencing count from a tick. This was found
  by reading the RTL. No test commits such a hold, and the specification
  must say which rule holds.
* ``chip_random`` holds ``LOOP_MARGIN`` above every ceiling budget, so the
  tracking by the applied sum is only exercised by ``pwr_windup``. Its bound
  monitor checks ratios, not duties, against the caps in force.
* Verilator 5.052 takes wrong sampled values for ``$past``, ``$rose``,
  ``$stable``, ``$changed`` and ``|=>`` of a signal declared inside a generate
  block, after the block's first iteration. A checker written that way passes
  in the simulator and fails, or could miss a fault, in Verilator. The bound
  checkers now keep such signals at module scope.
* Verilator 5.052 loses indexed non-blocking writes to one wide vector from
  several calls in a time step, or from a clocked loop and a task together.
  The plant models drive every core's pins from variables of their own.
* A commit at a tick starts an allocator run at once with the budget of the
  previous loop run, as the allocator is specified. The budget that the
  loops report 40 cycles later waits for the next run and sets
  ``STATUS.ALLOC_OVERRUN``, so the caps of that window reach the cores about
  378 cycles after the tick in the large build instead of 231. The burst
  bound assumes 231, so it does not hold for a commit at a tick during a
  step, and the burst tests make no such commit.
* ``pwr_burst_dropped`` runs with ``ALLOC_EN`` clear. At ticks shorter than
  an allocator run the runs chain, and the power model does not time chained
  runs, so the cores' ratios under dropped ticks are only checked without
  allocation.
* The burst tests run one workload mix with equal power weights, the leakage
  table at 0 or at half ``PL_BURST``, and ``TICK_CYCLES`` 425 (30 in
  ``pwr_burst_dropped``). ``pwr_burst_alone`` checks 64 budgets from 16a
  ticks after the step, at ``SHORT_SHIFT`` 4 to 7 in the small build and 4
  and 7 in the large build.
* The large build runs at about 1,700 cycles a second on an idle machine,
  so its burst conditions at ``SHORT_SHIFT`` 5 to 7 take 2 to 13 minutes
  each and sit in the release list ``release/burst_large``, which
  ``make ci`` does not run. Every entry of it passed on the present design
  (``make test LIST=release/burst_large``), but a change to the loops is
  checked at those windows only when someone runs it.
* With ``LOOP_MARGIN`` 0 the burst loop alone can settle up to about 1%
  under ``PL_BURST``. In the small build at a budget near 1,400 the budget
  alternates between two adjacent values: the applied sum at the tick is
  one unit under the budget, so tracking sets the integrator to the
  applied sum, and ``KI * eb`` is then under one unit. ``pwr_burst_floor``
  showed it (``PWR_SHORT`` 10,336 against 10,440). The burst bound and the
  settling rule hold, but the loop does not reach the limit.
* After one window with no activity the budgets of the next 16a ticks span
  9.3% of C at ``SHORT_SHIFT`` 4 and 1.1% at 7 (both builds)
  before the loop settles again (``pwr_burst_quiet``), because the short
  average falls by 1/a of the way and the power error turns positive.
