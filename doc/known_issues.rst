Known issues
============

Failing tests
-------------

Each entry names a test, its build and the reason, in the form that the test
runner reads. A listed test still runs, and its failure is reported as known.

None yet.

Missing features
----------------

None yet.

Missed targets
--------------

None yet.

Weaknesses
----------

* The random two-state start of kpu_top is a trial feature of the simulator,
  and with it the simulator keeps no compiled image between runs. Every test
  therefore compiles the whole design again.
