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
* ``pin_blanking`` (small): the headroom limit's checkers and testbench
  changes shifted the simulator's random streams, so seed 132 now draws
  SETTLE 117, filter widths 2 and 1 and cap ratio 5. With them an external
  assertion made inside the release-blanking window is dropped, and the caps
  are released 59 cycles before the other chip releases PROCHOT_N. The same
  seed passed with its earlier draws, and the pin unit and the test are
  unchanged. The cause is not yet found.
* ``dvfs_random`` (large): for the same reason seed 324 now runs another
  random sequence, in which the model sees plane 6 raise to VID 0x51 at
  cycle 45046 while the plane's need is 0x77. The DVFS unit and its test are
  unchanged, and the seed passed with its earlier sequence. The cause is not
  yet found.

Missing features
----------------

None. Every unit of the architecture is in the build.

Missed targets
--------------

* Burst settling: the interface specification says the burst loop alone
  settles to within 2% of C for any ``SHORT_SHIFT``. In the small build it
  does not for ``SHORT_SHIFT`` 0 to 3 (``make test``, ``pwr_burst_alone``,
  see the failing tests above). The 5% burst bound itself is met under every
  stated condition.

* Coverage: ``make coverage`` does not pass, so it is not part of ``make ci``.
  Twenty-three runs that pass in the simulator fail in Verilator, from plant
  model and checker constructs that Verilator treats differently (the droop
  source's indexed updates, and DVFS checker assertions whose cause is not yet
  found). Over the runs that pass, the RTL has 96.8% of its lines and 96.5% of
  its branches covered, but the droop unit only 69.7% and 60.0%, and four
  cover-point rows of the test plan are missed (off mode, droop as sole
  winner, the droop states, an abandoned lowering). See ``doc/coverage.rst``.

Weaknesses
----------

* The simulator keeps no compiled image between runs when it starts from a
  random two-state state, so every test compiles the whole design again.
* The cause vector is checked only by the resolver's bound checker. It has no
  port-visible effect until the residency counters exist.
* The carry from ``USEC_LO`` into ``USEC_HI`` is not reached in simulation
  (2^32 ticks). Only the latch of the high word is checked.
* The high half of a residency counter stays 0 in any simulation, so the
  high-word latch is only checked with zero data (mutation row M030).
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
