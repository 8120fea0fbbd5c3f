Known issues
============

Failing tests
-------------

Each entry names a test, its build and the reason, in the form that the test
runner reads. A listed test still runs, and its failure is reported as known.

* ``pin_blanking`` (small): the headroom limit's checkers and testbench
  changes shifted the simulator's random streams, so seed 132 now draws
  SETTLE 117, filter widths 2 and 1 and cap ratio 5. With them an external
  assertion made inside the release-blanking window is dropped, and the caps
  are released 59 cycles before the other chip releases PROCHOT_N. The same
  seed passed with its earlier draws, and the pin unit and the test are
  unchanged. The cause is not yet found.
* ``pwr_burst_alone`` (small): with only the burst loop enabled, the budget
  does not settle for ``SHORT_SHIFT`` 0 to 3. Consecutive budgets differ by up
  to 60.6%, 93.7%, 87.1% and 6.8% of C against the 2% of the interface
  specification, whose settling statement names no ``SHORT_SHIFT``. The RTL
  matches the reference model at every tick, so the loop as specified swings
  with short windows. ``SHORT_SHIFT`` 4 to 6 settle within 0.12%.
* ``pwr_burst_floor`` (small): the RTL matches the reference model at every
  tick, but in the test's case of a headroom limit below F the model itself
  flags the floor at ticks from cycle 112633 on, so the PI value
  ``(I + p) >>> 8`` does fall below F there and the case does not show a
  headroom limit alone. The test's stimulus needs another setting.
* ``pwr_burst_floor`` (large): as for the small build, from cycle 113058.
* ``pwr_burst_headroom`` (small): with the ``zero`` case (seed 426) the
  stimulus never reaches a tick with Pd of 0 while the PI output is below C,
  so the case is not exercised. The RTL matches the model at every tick.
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
* The burst bound with the headroom limit holds in every run of
  ``pwr_burst_overshoot`` for ``SHORT_SHIFT`` 4 to 6, with a worst overshoot
  of 1.58% on the small build and 2.94% on the large build, and in both
  runs of ``pwr_burst_leak`` (``make test``).
* ``pwr_burst_first_tick`` now enables the burst loop at the first tick
  after reset, but the mutation table has not been run again since, so row
  M027 still records the result and waiver from before that test existed.
* The high half of a residency counter stays 0 in any simulation, so the
  high-word latch is only checked with zero data (mutation row M030).
* A commit at a tick starts an allocator run at once with the budget of the
  previous loop run, as the allocator is specified. The budget that the
  loops report 40 cycles later waits for the next run and sets
  ``STATUS.ALLOC_OVERRUN``, so the caps of that window reach the cores about
  378 cycles after the tick in the large build instead of 231. The burst
  bound assumes 231, and holds only because its conditions have no commit
  during a step.
