Known issues
============

Failing tests
-------------

Each entry names a test, its build and the reason, in the form that the test
runner reads. A listed test still runs, and its failure is reported as known.

None.

Missing features
----------------

The units below are planned and not yet in the build. ``kpu_top`` ties their
outputs to neutral values, so the features that depend on them are absent.

* Droop unit: ``droop_margin`` is not read, ``core_skip`` stays low and the
  droop cap is never active. The three-cycle droop bound is not measured.
* Power estimator, control loops and budget allocator: ``activity`` is not
  read, every core's power cap is 255, and ``PWR_SHORT``, ``PWR_LONG`` and
  ``CHIP_BUDGET`` read 0. The sustained-limit settling and burst-limit
  overshoot targets are not measured, and the power-floor flag is never set.
* DVFS sequencer: ``m_vr_req`` stays low with ``m_vr_vid`` at the boot VID,
  ``m_vr_ack`` is not read, the voltage ceiling is 255, ``PLANE_STATE`` reads
  0, and a non-monotone V-F table is not refused. The ratio-against-voltage
  assertion has no ceiling to check yet.
* Telemetry: no residency counters or event log, and the windows answer
  ``pslverr``.

Missed targets
--------------

None measured so far. The targets that depend on the missing units are not
measured (see above).

Weaknesses
----------

* The simulator keeps no compiled image between runs when it starts from a
  random two-state state, so every test compiles the whole design again.
* The cause vector is checked only by the resolver's bound checker. It has no
  port-visible effect until the residency counters exist.
* The carry from ``USEC_LO`` into ``USEC_HI`` is not reached in simulation
  (2^32 ticks). Only the latch of the high word is checked.
