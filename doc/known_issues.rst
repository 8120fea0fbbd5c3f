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
* A commit at a tick starts an allocator run at once with the budget of the
  previous loop run, as the allocator is specified. The budget that the
  loops report 40 cycles later waits for the next run and sets
  ``STATUS.ALLOC_OVERRUN``, so the caps of that window reach the cores about
  378 cycles after the tick in the large build instead of 231. The burst
  bound assumes 231, and holds only because its conditions have no commit
  during a step.
