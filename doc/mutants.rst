Mutation tests
==============

Each row below is a deliberate bug, a one-line change to the RTL of one unit.
The change is applied only to a copy of the design in the build folder, and
the named test is run against that copy. A mutant is killed when the test
fails through an assertion, a mismatch or the testbench's cycle watchdog. A
mutant that does not compile is not built, and a wall-clock time-out is not
a kill. A surviving mutant either needs a better test or a waiver that says
why the change cannot be seen at the ports.

Lines are drawn with ``shuf``, half from control logic (states, counters,
enables and compares) and half from the rest of the unit, and the fault of
each line is drawn with ``shuf`` from the operators that apply to it. A line
is drawn once: later draws only add rows.

Draws
-----

No draws yet.

Rows
----

No rows yet.
