Design review record
====================

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. Each finding below was shown with
a concrete failing case, and the fix is now part of the design notes and the
interface specification. A second reading of the plan added DR-13 to DR-18.

"Not built" in the last column means that the unit holding the fix is not yet
in the build. The rule is in the specification, and the case is in the test
plan, so the test is written when the unit lands.

.. list-table::
   :header-rows: 1
   :widths: 6 8 36 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - high
     - In bidirectional mode the chip drives PROCHOT_N on its hot state with
       readback masked, and the other socket asserts during the drive. The
       cores saw nothing until drive end plus settle plus filter, and the caps
       could lift while the line was still low. A mode commit that dropped the
       drive started no blanking window.
     - The external state is held asserted while driving and through the
       blanking window, which starts at every fall of the drive, including a
       mode commit and reset. The filter is loaded as asserted at the window
       end, so a release takes the deassert width.
     - ``pin_blanking`` (assertion during own drive, inside the window, mode
       commit while driving)
   * - DR-02
     - high
     - After an idle-to-busy step the unselected sustained loop winds up to
       the ceiling and must unwind while the long average overshoots the limit
       by about 20%. The same happens while PROCHOT_N holds the cores down.
     - Tracking anti-windup on every loop that is not selected or whose budget
       the cores cannot use.
     - Not built (loops)
   * - DR-03
     - high
     - A burst limit enforced only at the control interval lets the short
       average reach 1.15 times the burst limit after a step.
     - Burst loop every tick on a predicted short average, allocator on each
       tick whose budget changed, both within one tick.
     - Not built (loops, allocator)
   * - DR-04
     - high
     - During a DVFS lowering a core raised under the old ceiling, or reported
       settled one cycle before the clamp reached it, runs above what the
       falling rail supports.
     - Safe VID includes the lowering target, settled means acknowledged,
       outside the ignore window and at or below the new ceiling, sampled at
       least two cycles after the ceiling falls.
     - Not built (DVFS)
   * - DR-05
     - high
     - A reset with the regulator parked below the boot VID lets the cores run
       at the boot ratio above what the rail supports. A reset in mid-handshake
       leaves the acknowledge high for the first new request.
     - The boot ratio is safe at the lowest VID. After reset the sequencer
       waits for the acknowledge low and completes a boot handshake before any
       ceiling rises.
     - ``res_reset_traffic`` (boot ratio after reset); the handshake part is
       not built (DVFS)
   * - DR-06
     - high
     - Above-range sensors were invalid, so two sensors at 121 and 126 C dropped
       out, the maximum fell and the drive and trip released.
     - Only stale, low and never-sampled sensors are invalid. Above-range codes
       clamp to full scale and stay in the maxima and the trip count.
     - ``sensor_range``
   * - DR-07
     - high
     - After a regulator timeout a stale acknowledge still high was taken as
       the settle of a raise, so the ceiling rose while the rail was low.
     - Drop the request on any timeout, start a request only after the
       synchronized acknowledge is seen low, keep the lower safe VID until a
       full handshake completes.
     - Not built (DVFS)
   * - DR-08
     - medium
     - A commit lowers a filter width below a running count. An equality
       compare misses and the counter wraps, so the flip comes about 65,000
       cycles late.
     - Every counter against a limit compares with greater-or-equal and
       saturates.
     - ``pin_width_commit`` (filter widths, settle time), ``duty_frame`` (slot
       length), ``res_dwell`` (dwell); quiet time and handshake timeouts not
       built
   * - DR-09
     - medium
     - A heavy droop on the plane's leading core lowered the plane's need, so
       the rail was lowered during the droop and paid two slews to come back.
     - The DVFS need excludes the droop cap, and a lower need must persist for
       a hold time.
     - Resolver builds the need without the droop cap; the test is not built
       (droop, DVFS)
   * - DR-10
     - medium
     - With the raise rule on the applied ratio, a cap falling between the
       applied and the desired ratio during a DVFS raise let the ratio exceed
       that cap for a cycle at the acknowledge.
     - The raise rule works on the desired ratio D, and the applied ratio is
       min(D, ceiling).
     - Rule in the resolver, checked by ``res_dwell``; the case with a moving
       ceiling is not built (DVFS)
   * - DR-11
     - medium
     - The internal-crossing bound was timed from an internal register. From
       the port the drive path was 8 registers with no slack.
     - Per-sensor compares in the trim stage, zone maximum off the drive path,
       bound timed from the first edge after the sensor toggle (6 planned).
     - ``sensor_drive_latency``
   * - DR-12
     - medium
     - A residency read during a fold returned old RAM plus a cleared
       pre-counter, so a counter appeared to go backwards.
     - Reads add any fold in flight of the same counter.
     - Not built (telemetry)
   * - DR-13
     - high
     - After a reset under load the boot handshake lowers the voltage while the
       clock generators still run the cores at the old high ratio.
     - The boot request waits until every core of the plane is settled at the
       boot ratio. Reset restarts the acknowledge ignore window.
     - Not built (DVFS); the resolver's ignore window after reset is in
       ``res_reset_traffic``
   * - DR-14
     - high
     - A lowering times out after the regulator reached the lower VID. Once the
       fault clears, the safe VID rule gives the old higher VID and the ceiling
       rises above what the rail supports.
     - A timeout stores the lower of the two VIDs as the acknowledged VID, and
       only a completed handshake raises it.
     - Not built (DVFS)
   * - DR-15
     - high
     - The acknowledge synchronizer reset low, so an acknowledge still high
       from before a short reset was taken for the boot request, and the PCU
       recorded a VID the rail never reached.
     - The ``m_vr_ack`` synchronizer resets to 1, so only a low level sampled
       after reset permits the first request.
     - Not built (DVFS); the synchronizer wrapper takes the reset level
   * - DR-16
     - medium
     - A power cap that changes every tick while staying above the desired
       ratio restarted the dwell each time, so a core stayed throttled for as
       long as the noise lasted.
     - A qualifying raise does not restart the dwell when the target moves,
       and the desired ratio takes the lowest target seen during the dwell.
     - ``res_dwell`` (software caps changing at every commit, interval
       shorter than the dwell)
   * - DR-17
     - medium
     - With 128 equal cores the allocated total moves in steps of 128, and
       tracking anti-windup then holds the budget up to 4.5% below what the
       sustained limit needs.
     - Leftover units after the water-filling level go one each to cores of
       that class with headroom, so the allocation adds up to the budget.
     - Not built (allocator)
   * - DR-18
     - medium
     - New per-core limits committed while the chip budget is constant never
       start an allocator run, so a core keeps a ratio above its new maximum.
     - An allocator run also starts after every commit, and a run that a
       commit interrupts is discarded.
     - Not built (allocator)
