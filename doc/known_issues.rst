Known issues
============

Failing tests
-------------

Each entry names a test, its build and the reason, in the form that the test
runner reads. A listed test still runs, and its failure is reported as known.

* ``pwr_burst_overshoot`` (small): at ``SHORT_SHIFT`` 1 with a step of 1.24
  times ``PL_BURST`` the short average overshoots the burst limit by 5.31%,
  against the 5% target. The model's range predicted the bound would hold
  there. The design holds it for steps up to 1.06 times ``PL_BURST``.

Missing features
----------------

None. Every unit of the architecture is in the build.

Missed targets
--------------

* Burst limit: the requirement bounds the short-window overshoot at 5% for
  every step. The design holds it for steps from a steady idle up to 1.06
  times ``PL_BURST`` with ``SHORT_SHIFT`` 1 to 3. The best figure at the edge
  the model predicted (``SHORT_SHIFT`` 1, step 1.24) is 5.31%, and
  ``SHORT_SHIFT`` 0 never holds it. Two tunings of the burst gains were tried:
  a higher gain widens the range to 2.66 times but makes the burst loop swing
  between the floor and the ceiling when it acts alone (``make test``,
  ``pwr_burst_overshoot``).

* Coverage: ``make coverage`` does not pass, so it is not part of ``make ci``.
  Twenty-three runs that pass in the simulator fail in Verilator, from plant
  model and checker constructs that Verilator treats differently (the droop
  source's indexed updates, and DVFS checker assertions whose cause is not yet
  found). Over the runs that pass, the RTL has 96.8% of its lines and 96.5% of
  its branches covered, but the droop unit only 69.7% and 60.0%, and four
  cover-point rows of the test plan are missed (off mode, droop as sole
  winner, the droop states, an abandoned lowering). See ``doc/coverage.rst``.
  ``make coverage TEST=pin_prochot_off`` passes that test in Verilator on both
  builds and hits the off mode point. The droop tests and ``dvfs_abandon``
  need the plant model changes described in the coverage notes before they
  count in Verilator, so the other three rows stay missed there. In the
  simulator, the same conditions as the cover properties were counted over
  these tests, and each was seen.

Weaknesses
----------

* The simulator keeps no compiled image between runs when it starts from a
  random two-state state, so every test compiles the whole design again.
* The cause vector is checked only by the resolver's bound checker. It has no
  port-visible effect until the residency counters exist.
* The carry from ``USEC_LO`` into ``USEC_HI`` is not reached in simulation
  (2^32 ticks). Only the latch of the high word is checked.
* No test enables the burst loop at the first tick after reset, so the
  reset value of the previous short average that its prediction reads there
  is not checked (mutation row M027 survives for this reason).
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
* The reference model drops the PROCHOT external state in the step after a
  commit that clears ``PROCHOT_IN_EN``, one cycle ahead of the design, and it
  holds the PROCHOT_N filter released while the input is disabled, where the
  interface specification says the filter keeps tracking the line. The
  specification gives no latency for a ``PIN_CTRL`` commit. ``pin_prochot_off``
  therefore pauses the scoreboard over its one commit that clears the input
  enable and bounds that release itself, and no scoreboard test enables the
  input on a line that is already held low.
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
