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

* Coverage: ``make coverage`` is part of ``make ci`` but has not yet been
  seen to pass. The twenty-three runs that failed only in Verilator have
  known causes, in checkers and plant models, and are fixed, but no run of
  both builds was completed with the fixes. The small build's half gave 99.1%
  of lines and 97.7% of branches with every cover-point row hit, but the DVFS
  unit at 88.9% of its branches (no test raises a stray acknowledge while a
  request is decided), and ``dvfs_random`` (small, seed 323) now fails in
  Verilator on the reference model's raise check, for a cause not yet found.
  It passes in the simulator. No test sets a QUIET of 65,535, which the
  saturation of the droop unit's quiet counter needs. See
  ``doc/coverage.rst``.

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
* Verilator 5.052 takes wrong sampled values for ``$past``, ``$rose``,
  ``$stable``, ``$changed`` and ``|=>`` of a signal declared inside a generate
  block, after the block's first iteration. A checker written that way passes
  in the simulator and fails, or could miss a fault, in Verilator. The bound
  checkers now keep such signals at module scope.
* Verilator 5.052 loses indexed non-blocking writes to one wide vector from
  several calls in a time step, or from a clocked loop and a task together.
  The plant models drive every core's pins from variables of their own.
