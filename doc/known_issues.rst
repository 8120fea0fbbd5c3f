Known issues
============

Failing tests
-------------

Each entry names a test, its build and the reason, in the form that the test
runner reads. A listed test still runs, and its failure is reported as known.

* ``pwr_burst_alone`` (small): the burst loop alone does not settle at
  ``SHORT_SHIFT`` 0 to 3. At a constant 1.5 times ``PL_BURST`` (PL_BURST
  19,975, C 4,080) consecutive budgets from 16a ticks after the step differ
  by up to 61% of C at ``SHORT_SHIFT`` 0, 94% at 1, 87% at 2 and 6.8% at 3,
  against the 2% of the settling rule, and at 0 to 2 they reach F or C. The
  design matches the reference model at every tick, so the rule as stated
  does not hold for these windows. The proportional term on the one-tick
  prediction alternates between the headroom limit and a low budget every
  tick, because in the small build one unit of budget moves about 7 units of
  power. ``SHORT_SHIFT`` 4 to 6 settle.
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

* Burst settling: the interface specification says the burst loop alone
  settles to within 2% of C for any ``SHORT_SHIFT``. In the small build it
  does not for ``SHORT_SHIFT`` 0 to 3 (``make test``, ``pwr_burst_alone``,
  see the failing tests above). The 5% burst bound itself is met under every
  stated condition. In the small build one budget unit moves about seven
  power units, so the PI loop's proportional term on the one-tick prediction
  overshoots the headroom limit at short windows. Scaling the burst error
  into budget units with the power per unit that the headroom limit already
  measures, as the design review proposed (DR-20), would make the loop gain
  the same for both builds. It has not been designed or reviewed.

* Coverage: ``make coverage`` has not yet been seen to pass on the final
  tree, and it is not part of ``make ci``. It runs every list entry except
  the longest burst conditions (``dv/coverage/left_out.txt``). On this
  branch it reached every unit's 90% of lines and branches (99.0% of lines
  and 98.2% of branches in all) and hit every cover point row, but failed
  on two runs that fail in Verilator only and are not yet analysed:
  ``reg_random`` (small, seed 19) on the loop checker's
  ``a_headroom_in_limits``, and ``telem_drop_saturate`` (small, seed 351),
  which does not finish. With ``dvfs_stray_ack`` the DVFS unit reaches
  92.9% of its branches, and the droop unit is at 90.0%. Four DVFS arms and
  one droop arm cannot be reached: the saturation of the droop quiet count
  and of the DVFS tick count (both counts stop one below their 16-bit
  limit, at 65,534 at most, so the saturating arm is dead logic), and an
  acknowledge that is high in the setup cycle of a request, which the
  interface specification cannot accept (see the weaknesses below). Built
  from nothing the target needs about 6,300 CPU seconds, at least 13
  minutes on eight cores, against the six aimed at. See
  ``doc/coverage.rst``.
* CI time: ``make ci`` takes about 80 minutes on eight cores against the
  half hour aimed at. ``make test`` takes about 40 minutes of it, mostly in
  the burst limit's conditions at ``SHORT_SHIFT`` 5 and 6 in the large
  build, which run 0.5 to 1.4 million cycles each, and the mutation table
  about 30.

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
  bound assumes 231, and holds only because its conditions have no commit
  during a step.
* ``pwr_burst_dropped`` runs with ``ALLOC_EN`` clear. At ticks shorter than
  an allocator run the runs chain, and the power model does not time chained
  runs, so the cores' ratios under dropped ticks are only checked without
  allocation.
* The burst tests run one workload mix with equal power weights, the leakage
  table at 0 or at half ``PL_BURST``, and ``TICK_CYCLES`` 425 (30 in
  ``pwr_burst_dropped``). ``pwr_burst_alone`` checks 64 budgets from 16a
  ticks after the step, at ``SHORT_SHIFT`` 0 to 6 in the small build and 1
  and 4 in the large build.
* The power list takes about 8,100 seconds of simulator time, most of it
  in the large build's burst entries at ``SHORT_SHIFT`` 5 and 6, whose 32a
  tick windows run 0.5 to 1.4 million cycles. Its longest entry (large
  build, ``SHORT_SHIFT`` 6, step at the limit) takes about 890 seconds, so
  the list takes at least 15 minutes at any job count, not the few minutes
  it should. The large build runs at about 1,700 cycles a second.
