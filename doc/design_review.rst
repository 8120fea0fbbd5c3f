Design review record
====================

The architecture was reviewed before design work by reviewers who had no
part in it and saw only the requirements and the architecture's description.
Each finding below was shown with a concrete failing case, and the fix is now
part of the design notes and the interface specification. A second reading
of the architecture added DR-13 to DR-18.
The headroom limit of the burst loop was reviewed the same way, from the
requirements and its own design notes, before its RTL was written, and gave
DR-19 to DR-28. The burst error in budget units with the range of
``SHORT_SHIFT``, and the start of the allocator's run at a commit, were
reviewed the same way, from the requirements and their own notes, before
their RTL was changed, and gave DR-29 to DR-34. The burst loop's tracking
with no margin while its own headroom limit holds it was reviewed the same
way and gave DR-35 and DR-36.

DR-37 is a finding of the review of the power brake's architecture, which
showed that tracking to the applied sum already fails for PROCHOT_N, VRHOT_N
and thermal caps. Its fix, the loops' hold during throttle events, was
reviewed three times from the requirements and its own notes before its RTL
was written. The first two versions failed, and DR-38 to DR-47 are the cases
that broke them or the third, with the fix that the present rule carries.
DR-49 and DR-50 were not found by a review but by the hold tests on the first
RTL of the rule, and changed the rule in the same way. The limit on every wait
for a low regulator acknowledge and the rule that a loop run keeps the
settings of its own tick were reviewed the same way, from the requirements and
their changed notes, before their RTL was written, and gave DR-56 to DR-65.

DR-51 to DR-55 come from the review of the power brake's architecture, before
its specification was written, and DR-53 is the case of DR-37 with the brake
itself. BR-01 to BR-11 come from the review of the brake's specification,
which worked it through cycle by cycle on both builds. BR-12 to BR-15 come
from two later reviews before release 1.1, one of the brake's RTL against
the specification and one that worked brake cases through the specification
and the reference model without the RTL. Neither found a fault in the RTL
or the model. Their rows record where the text was unclear.

The current limiter's architecture was reviewed before its specification
was written and gave DR-66 to DR-70. Its specification was then reviewed
from the requirements and the specification alone, working cases through
it on both builds, and gave CL-01 to CL-11. CL-12 and CL-13 were found
while the limiter's RTL and unit bench were written. CL-14 was found by the
limiter's back-off settling test with a brake. Its fix, a back-off on a plane
held by the brake alone, was reviewed from the requirements and the changed
specification before its tests were written, and gave CL-15 to CL-19. That
fix did not end the ramp. Its successor (a plane caught up under the brake
is not held, eligibility over the whole report interval, and a ramp gate
that does not wait on a core below P by its own cap) was reviewed in the
same way and gave CL-20 to CL-27. CL-28 was found while the gate's RTL was
written, CL-29 by the first top-level test of the amended rules, and
CL-30 by the back-off settling test. The rules that resulted were reviewed
once more from the requirements and the specification alone, which gave
CL-31 to CL-40.

The last column names the test or run that shows each case. A test that is
listed as failing in the known issues list is named there as well.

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
     - ``pwr_windup`` (idle-to-busy step, PROCHOT release under load)
   * - DR-03
     - high
     - A burst limit enforced only at the control interval lets the short
       average reach 1.15 times the burst limit after a step.
     - Burst loop every tick on a predicted short average, allocator on each
       tick whose budget changed, both within one tick.
     - ``pwr_burst_overshoot`` at the edges of the stated window range
   * - DR-04
     - high
     - During a DVFS lowering a core raised under the old ceiling, or reported
       settled one cycle before the clamp reached it, runs above what the
       falling rail supports.
     - Safe VID includes the lowering target, settled means acknowledged,
       outside the ignore window and at or below the new ceiling, sampled at
       least two cycles after the ceiling falls.
     - ``dvfs_dwell_lowering``; the ratio-against-rail check of the
       scoreboard and the DVFS checker's ceiling assertion in every test
   * - DR-05
     - high
     - A reset with the regulator parked below the boot VID lets the cores run
       at the boot ratio above what the rail supports. A reset in mid-handshake
       leaves the acknowledge high for the first new request.
     - The boot ratio is safe at the lowest VID. After reset the sequencer
       waits for the acknowledge low and completes a boot handshake before any
       ceiling rises.
     - ``dvfs_reset_load`` (regulator at a high and a low VID),
       ``res_reset_traffic``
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
     - ``dvfs_timeout`` (stuck-high acknowledge, timeout, clear, raise)
   * - DR-08
     - medium
     - A commit lowers a filter width below a running count. An equality
       compare misses and the counter wraps, so the flip comes about 65,000
       cycles late.
     - Every counter against a limit compares with greater-or-equal and
       saturates.
     - ``pin_width_commit`` (filter widths, settle time), ``duty_frame`` (slot
       length), ``res_dwell`` (dwell), ``sensor_stale_zone`` (stale limit),
       ``droop_heavy`` (quiet time), ``dvfs_timeout`` (handshake limits)
   * - DR-09
     - medium
     - A heavy droop on the plane's leading core lowered the plane's need, so
       the rail was lowered during the droop and paid two slews to come back.
     - The DVFS need excludes the droop cap, and a lower need must persist for
       a hold time.
     - ``dvfs_droop_leading``
   * - DR-10
     - medium
     - With the raise rule on the applied ratio, a cap falling between the
       applied and the desired ratio during a DVFS raise let the ratio exceed
       that cap for a cycle at the acknowledge.
     - The raise rule works on the desired ratio D, and the applied ratio is
       min(D, ceiling).
     - ``dvfs_cap_between``, ``res_dwell``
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
     - ``telem_read_race``
   * - DR-13
     - high
     - After a reset under load the boot handshake lowers the voltage while the
       clock generators still run the cores at the old high ratio.
     - The boot request waits until every core of the plane is settled at the
       boot ratio. Reset restarts the acknowledge ignore window.
     - ``dvfs_reset_load`` (slow clock generators), ``res_reset_traffic``
   * - DR-14
     - high
     - A lowering times out after the regulator reached the lower VID. Once the
       fault clears, the safe VID rule gives the old higher VID and the ceiling
       rises above what the rail supports.
     - A timeout stores the lower of the two VIDs as the acknowledged VID, and
       only a completed handshake raises it.
     - ``dvfs_timeout`` (lowering that times out after the rail moved)
   * - DR-15
     - high
     - The acknowledge synchronizer reset low, so an acknowledge still high
       from before a short reset was taken for the boot request, and the PCU
       recorded a VID the rail never reached.
     - The ``m_vr_ack`` synchronizer resets to 1, so only a low level sampled
       after reset permits the first request.
     - ``dvfs_reset_load`` (short reset with the acknowledge still high)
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
     - ``alloc_rounding``
   * - DR-18
     - medium
     - New per-core limits committed while the chip budget is constant never
       start an allocator run, so a core keeps a ratio above its new maximum.
     - An allocator run also starts after every commit, and a run that a
       commit interrupts is discarded.
     - ``alloc_commit``
   * - DR-19
     - high
     - The headroom limit took the window's whole power as proportional to the
       enabled ratio sum. On a die whose leakage is 0.9 times the burst limit,
       a step from idle to twice the limit (large build, SHORT_SHIFT 4) let
       the short average reach 6.2% over the limit in a model of the stated
       formulas, because the limit cut too little.
     - The leakage sum is taken out of the allowance and the dynamic term alone
       gives the power per unit. The bound's conditions state a flat leakage
       of at most half of the limit.
     - ``pwr_burst_leak``, ``pwr_burst_overshoot``
   * - DR-20
     - high
     - The settling claim had no tick, gain or scale condition. With
       TICK_CYCLES 150 in the small build the PI loop swung the budget across
       97% of C, because the lag fraction reached 0.89.
     - The claim is stated for TICK_CYCLES 425, the stated gains and a PL_BURST
       of 8,000 to 30,000, and the limit is specified only for ticks longer
       than the budget's latency. In the small build the loop still swung at
       SHORT_SHIFT 0 to 3, because one budget unit moves about seven power
       units there and one in the large build. The burst error is now taken
       into budget units with the power per unit of the short average, so
       KP and KI mean the same gain in both builds, and SHORT_SHIFT is
       clamped to 4 to 7, where the bound and the settling rule hold.
     - ``pwr_burst_alone``
   * - DR-21
     - medium
     - A headroom limit below F for a few ticks after a step raised
       POWER_FLOOR, although the limit was above the lowest operating point.
     - The floor flag looks only at the PI value of the burst loop.
     - ``pwr_burst_floor``
   * - DR-22
     - medium
     - The burst loop's output was defined two ways, so with H at F and u
       above it, B could be read as either.
     - The burst output is min(u, H) for B and the floor rule, and u only for
       tracking.
     - ``pwr_burst_floor``
   * - DR-23
     - medium
     - A commit at a tick starts an allocator run with the previous budget, so
       the tick's new budget waits one run and sets ALLOC_OVERRUN.
     - A commit starts no run of its own. The loops' next report, at most 40
       cycles after the commit, starts one run with the new configuration
       and the new budget, so a commit window's caps reach the cores within
       L, and ALLOC_OVERRUN is left to budgets that come during a run.
     - ``alloc_commit_stream``, ``alloc_commit``, ``alloc_burst_commit``,
       ``a_overrun_only_close_reports`` (allocator checker)
   * - DR-24
     - medium
     - F and C could move while the headroom was computed, so H and the PI
       clamps could use different floors.
     - None needed. The accepted table changes only in the first cycles after a
       commit at a tick, before the headroom clamp. The specification says
       so.
     - none
   * - DR-25
     - medium
     - The run's timing rules disagreed (finish within 42, 41 cycles between
       ticks) and left the tick at cycle 41 open.
     - The budget is reported at cycle 40, the integrators are updated by 42,
       and a tick 40 or fewer cycles after the last taken tick is dropped. The
       design notes give the cycle plan.
     - ``a_budget_after_tick``, ``a_tick_taken`` and ``a_tick_dropped`` (loop checker), ``pwr_burst_dropped``
   * - DR-26
     - medium
     - E, N and the previous short average at a tick that the loops drop
       were not specified.
     - E and N restart at every estimator tick and the previous short average
       is that of the estimator's previous tick.
     - ``pwr_burst_dropped``
   * - DR-27
     - low
     - The lag term of the step at the limit was derived as f(Pu - 1)/a; after
       an overshooting window it is f(2 - 1/a)(Pu - 1)/a.
     - The table takes the larger of the two terms with the corrected lag
       term.
     - ``pwr_burst_overshoot``
   * - DR-28
     - low
     - The conditions of the bound gave no PL_BURST, leakage or settle point
       for the step at the limit.
     - They are stated in the interface specification's burst limit
       section.
     - ``pwr_burst_overshoot``
   * - DR-29
     - medium
     - With the burst error scaled by the window's own Pd, one window with
       every core's activity at 0 (large build, SHORT_SHIFT 4, PL_BURST
       8,000, settled at B 16,307) saturated the error. H was C, the budget
       went to C, and the tracking rule took the saturated proportional term
       off the integrator, which landed on F. The budgets ran 16,307, 32,640,
       1,024, and the short average fell to 57% of the limit. A window at 5%
       activity did the same.
     - The power per unit comes from the short average less the window's
       leakage, not from the window's Pd, so one quiet window changes the
       scale by at most 1/a. A window with no dynamic power is no longer a
       special case of the error, and only a short average at or below the
       leakage is.
     - ``pwr_burst_quiet``
   * - DR-30
     - medium
     - After a dropped tick the averages come at cycle 11 and eb one cycle
       later. The notes gave no cycle in which the run reads eb, so the late
       eb could miss the read and the loop would run on the error of the
       tick before.
     - The design notes give the read cycle (35, with the operand loaded at
       its end) and eb at 33, or 34 with late averages, one cycle ahead.
     - ``a_burst_error_in_time`` and ``a_burst_error_value`` (loop checker),
       ``pwr_burst_dropped``
   * - DR-31
     - low
     - The burst limit's conditions excluded a commit during a step, because
       the commit delayed that tick's budget by a run, while the allocator's
       new start rule specifies a commit at the tick that closes the step's
       window. The merged specification would both exclude and specify it.
     - The reason for the exclusion no longer holds once the commit's run
       starts at the report. The exclusion is dropped, and the burst limit
       states the condition with a commit.
     - ``alloc_burst_commit``
   * - DR-32
     - medium
     - TICK_CYCLES 40, so a dropped tick's report falls in its own cycle, and
       a commit there that sets ALLOC_EN. The start decision saw the old
       enable and the report cleared the commit's wait, so no run would start
       until the budget changed. A commit that clears ALLOC_EN could start a
       run whose caps overwrite the 255.
     - A report in the commit cycle starts the run one cycle later, when the
       commit's enable and configuration are active, and the commit's wait
       has priority over the report's clear. The collision table gives both
       outcomes.
     - ``alloc_commit_dropped`` (ALLOC_EN set and cleared at a dropped tick),
       ``a_commit_run_late_report`` (allocator checker)
   * - DR-33
     - medium
     - A commit at a dropped tick changes loop settings while the loops run
       on the earlier tick. The loops take the limits with the averages, the
       gains at the run and F and C from adder trees, so the report mixes old
       and new settings, and with MAX halved the budget can reach twice the
       new C.
     - The run's settings are registered at its tick. A run takes every
       setting it uses as it is active in the cycle after its tick and keeps
       it until its integrators are written in cycle 42, so a commit at a
       dropped tick acts from the next taken tick. The crossed run reports
       the budget of the settings before the commit, and the commit's
       allocator run applies it with the new per-core limits, as before.
     - ``loop_commit_dropped``, the loop checker
   * - DR-34
     - low
     - A report in the last cycle of a run, 186 cycles after its start in the
       large build, met a status row that sets ALLOC_OVERRUN for any report
       during a run and a rule that sets none.
     - The status row says "before the run's last cycle", and Budget
       allocation gives the run's busy cycles and the tick lengths (186 and
       88 and more) at which the flag never sets.
     - ``alloc_overrun`` (TICK_CYCLES of 186 and 185, 88 and 87)
   * - DR-35
     - medium
     - The sustained loop holds B at 9,000, ``LOOP_MARGIN`` is 200 and the
       burst error is steady at -250. With H at 9,000 (a tie) the budgets run
       8,765, 8,750 and on to 8,656, and with H at 9,001 they run 8,965, 8,950
       and on to 8,856. One unit of H moves the budget by the whole margin,
       2.2% of B, which breaks the 1% bound of the double-precision copy
       whenever ``LOOP_MARGIN`` is above 1% of B. The notes also gave two
       outcomes at the tie.
     - When only its output is above B, the burst loop tracks with the margin
       ``min(LOOP_MARGIN, H - B)``, which is 0 while H holds it and covers the
       tie. The datapath compares H less the margin with every output beside
       the minimum tree and takes H as the tracking point when the difference
       is below B.
     - ``a_burst_tracked`` (loop checker), ``pwr_track_margin``
   * - DR-36
     - low
     - The specification said the burst loop's PI output stays at B where H
       stops binding. In the small build with F at 512, H at 530 and eb at
       +50, the tracked integrator is clamped to F, and the budget after H
       releases is 558, not 533.
     - The rule says the PI output stays at the tracked value unless the
       integrator's clamp to F or C moved it.
     - ``a_burst_tracked`` (loop checker), text only
   * - DR-37
     - high
     - INTERVAL_TICKS 1,000 and a PROCHOT_N pulse of a few microseconds that
       spans the sustained loop's run. Tracking pulled the integrator to the
       throttled applied sum, clamped at F, so the loop reported about F for
       the next interval, and because PWR_LONG hardly moved its error stayed
       near 0. VRHOT_N, thermal caps and THERMTRIP did the same.
     - The hold during throttle events (Control loops): a held core counts at
       its own cap in the usable sum A* that tracking uses, and an upward
       error acts only with the unheld share of the cores.
     - ``pwr_hold_prochot``, ``pwr_hold_vrhot``, ``pwr_hold_thermal`` at
       ``INTERVAL_TICKS`` 1 and 1,000
   * - DR-38
     - high
     - First version (a chip-wide hold with no upward integration while any
       core is held). After a 2 ms PROCHOT_N under load the cores caught up
       within 25 ticks of the release, but PWR_LONG still showed the event,
       so the next run integrated an error of +9,083 left over from it and
       PWR_LONG peaked 12.6% over the sustained limit (up to 21% with other
       gains).
     - The sustained loop keeps the event's residual d in the long average,
       decaying like the average, and answers only ``e - d`` once every core
       has caught up. The burst loop's headroom limit already lands the
       short average on the limit.
     - ``pwr_hold_long``, ``pwr_windup``
   * - DR-39
     - high
     - First version. One plane in a long VRHOT_N, or one core with heavy
       droop every 400 cycles (D never rises within DWELL plus QUIET), held
       every run of the chip, so the integrators could only fall. After a
       workload step PWR_LONG stayed at 64% of the limit for as long as the
       event lasted.
     - Per-core hold bits. The upward error is scaled by U/N, the unheld
       share, and only held cores count at their own cap in A*.
     - ``pwr_hold_partial`` (VRHOT_N on plane 0, chattering droop)
   * - DR-40
     - medium
     - An event longer than DVFS_HOLD lowers a plane, and its regulator's
       acknowledge then rises with no request and stays high. On release
       the raise waits without limit, the plane never enters its fault
       state, and its cores keep h set, so U stays below N and B rises
       towards C while those cores run at the lowered ceiling.
     - Every wait for a low acknowledge before a request (boot wait, a raise
       due in idle, a held-back setup cycle and the lowering clamp) times
       out at ``DVFS_TIMEOUT``. The plane then enters its fault state with
       the safe VID as its acknowledged VID, counts as caught up, and its
       cores' h clears.
     - ``dvfs_ack_limit_raise``, ``dvfs_ack_limit_zero``,
       ``dvfs_ack_limit_top`` (budget back to the usable sum with U of N
       after the limit), ``dvfs_ack_limit_boot``, ``dvfs_ack_limit_clamp``
   * - DR-41
     - medium
     - Second version (gains scaled by the unheld share). With KP and KI of 1
       and one held core of 16, ``(1 * 15) >> 4`` is 0, so the loop lost
       every upward gain, and PWR_LONG stayed at 77% of the limit after a
       step down.
     - The error is scaled, with rounding to the nearest unit, in place of
       the gains: ``e' = (e * U + N / 2) >> log2(N)``.
     - ``pwr_hold_partial`` (KP 1, KI 1, one chattering core)
   * - DR-42
     - medium
     - Second version (a recovery window of ``3 * 2^LONG_SHIFT`` ticks with
       no upward action). At INTERVAL_TICKS 1,000 and LONG_SHIFT 8 the
       window ended with 4.4% of the dip still in the average, and at
       INTERVAL_TICKS 1 a workload step right after a pulse was not answered
       for 49 ticks, which broke the 50-interval settling.
     - The window is replaced by the residual d, so a real step acts at once
       and the event's dip never reaches the sustained loop.
     - ``pwr_hold_step``, ``pwr_hold_phase``
   * - DR-43
     - medium
     - Second version. A flag "raise blocked by a high acknowledge" was also
       true in the normal wait for the acknowledge to fall between two
       raises, so h cleared in mid-raise, a run tracked the applied sum,
       and the budget fell by 20% of C.
     - The flag is dropped. Only a ceiling at the top point or a plane in its
       fault state counts as caught up (see DR-40).
     - ``pwr_hold_long`` (runs inside the raise after the release)
   * - DR-44
     - medium
     - Second version. Software parks a plane at SW_CAP 8 and its zone turns
       warm with a thermal cap of 10. The cap is below the power cap, so
       every core of the plane counted as held although no ratio or duty
       changed, and the upward error was halved for the whole warm period.
     - A core is held only by an event cap below its own cap (power cap,
       SW_CAP ratio and point 15), or an event duty below its SW_CAP
       duty.
     - ``a_hold_on_event``, ``a_hold_has_reason`` (resolver checker, which
       forms the event flag against the own cap)
   * - DR-45
     - high
     - Third version. h clears in the middle of a window, and the next tick
       saw U equal to N, so d decayed as if the whole window had drawn full
       power. After a 3 us pulse the sustained loop saw 3.2% of the limit
       left over, and a PROCHOT_N that chatters (300 cycles in 1,275) lowered
       Lr at every event-free tick until the loop saw 20%.
     - Per-core window bit w, set while h is set and cleared after each tick
       of the power estimate. U counts the cores with w clear, and A* still
       uses h of the tick's cycle.
     - ``pwr_hold_phase`` (release phases over one tick, chattering)
   * - DR-46
     - medium
     - Third version. d decayed at the loops' ticks with the LONG_SHIFT after
       a commit, while the average uses the shift of its window and every
       tick of the estimate. A commit of LONG_SHIFT 8 to 4 after a release
       left 2.4% of the limit to the loop, 4 to 8 hid a real deficit for 47
       runs, and at TICK_CYCLES 40 d hid 23% of the gap 32 ticks after an
       event.
     - d and Lr are updated at every tick of the power estimate, with the
       LONG_SHIFT that formed the window's averages.
     - ``pwr_hold_phase`` (LONG_SHIFT commit), ``pwr_hold_dropped``
       (TICK_CYCLES 40, sustained loop alone), ``pwr_hold_short_tick``
       (TICK_CYCLES 16, LONG_SHIFT commit at a dropped tick)
   * - DR-47
     - medium
     - Third version. A chip-wide event makes U 0, so a sustained loop that
       was still settling with e of +1,500 lost its proportional term for
       the run that the pulse spans, and the budget fell by 3.7% of C for
       the next 1 ms at INTERVAL_TICKS 1,000.
     - The sustained loop's e1 keeps the error that the event did not cause
       in full during the event, and only the dip part is scaled by U/N.
     - ``pwr_hold_prochot`` at INTERVAL_TICKS 1,000, with the loop settled,
       and ``pwr_hold_settling`` at INTERVAL_TICKS 1, with the pulse 10
       intervals after a fall of the demand
   * - DR-48
     - low
     - The reviews found the rule open to several readings for a cycle-exact
       model: which T and D the catch-up test takes, the power cap while
       the power source is inactive, which table gives point 15 after a
       commit, the order of h and a commit at the tick, the widths of d and
       Lr, and whether d moves while the sustained loop is disabled.
     - The specification now states each one.
     - text only
   * - DR-49
     - high
     - Small build, the sustained loop at B = 1,125 and the burst loop above
       it, tracking to B with a positive error, so most of its output is its
       proportional term and its integrator holds 721. A 3-tick PROCHOT_N
       makes U 0, its scaled error 0 and its output 721, which becomes B, and
       the sustained loop tracks down to it. The budget after the pulse was
       721.
     - Only the integral terms take the scaled error. The proportional term
       keeps the whole error.
     - ``pwr_hold_prochot``, ``pwr_windup``
   * - DR-50
     - high
     - With the whole error in the proportional term, the burst error in
       budget units still fell during the pulse (eb 240, 177, 48), because
       it is scaled by E, the enabled ratio sum, which the held cores shrink.
       The budget fell by 7.3% of C across a 3-tick pulse.
     - While U is below N, the proportional term of an upward error is the
       loop's term of its last run with U equal to N. An error that asks for
       less still acts at once.
     - ``pwr_hold_prochot``, ``pwr_hold_phase``, ``a_proportional_held``
       (loop checker)
   * - DR-51
     - high
     - A brake held for 1 ms lowers every plane to point 0 (ceiling 8), and
       it is released with STEP 2 and PERIOD 1. D runs ahead of the
       ceiling, which rises one handshake at a time, so at each
       acknowledge every core of the plane steps from 11 to 32 and then to
       about 50 in one cycle, the load step that the ramp exists to
       prevent. A regulator fault during the raise lands the whole
       difference when software clears it.
     - Ramp gate (interface specification, Power brake): a step is taken at
       a period boundary only when every core has caught up, by the hold
       rule's catch-up test on T, which holds the brake's cap. A core whose
       ceiling no raise will lift (top point or fault) counts as caught up,
       so the ramp never stalls. The faulted plane still lands its
       difference when the fault is cleared, which the specification
       states.
     - ``brake_release_lowered``, ``brake_ramp_fault``
   * - DR-52
     - medium
     - DWELL 4,250, PERIOD 1 and STEP 4. The dwell starts at the first ramp
       step, and D takes the lowest target seen at its end, so every core
       jumps from 12 to about 50 one dwell later.
     - The ramp gate of DR-51. A core counting a dwell has not caught up,
       so the next step waits until D has reached the present cap.
     - ``brake_ramp_dwell``
   * - DR-53
     - high
     - INTERVAL_TICKS 1,000 and a 3 us brake that spans the sustained loop's
       run. Tracking pulls the integrator to the braked applied sum, the
       floor, the loop reports about F for the next interval, and its error
       stays near 0, so the chip stays near the floor for many intervals.
     - The brake, in force or ramping, is a throttle event of the hold rule
       (DR-37), chip-wide like PROCHOT.
     - ``pwr_hold_brake`` at ``INTERVAL_TICKS`` 1 and 1,000,
       ``pwr_brake_load``
   * - DR-54
     - medium
     - A commit raises BRAKE_RATIO from 8 to 40 during a brake, and every
       core jumps to 40 one dwell later with no ramp. A commit that raises
       it during the ramp makes the next assertion lift the cores from 20
       to 30.
     - Present caps that only a ramp step raises. An assertion, or a commit
       during a brake, loads the lower of the present and the programmed
       cap, and during a ramp only a commit that lowers the field does.
     - ``brake_commit``, ``brake_ramp_reassert``
   * - DR-55
     - medium
     - Firmware written for release 1.0 locks with LOCK = 0xFF. A new lock
       group (bit 8) would leave the brake open, and any later software
       could clear BRAKE_CTRL.EN and commit.
     - The brake registers join the pin group (LOCK bit 1).
     - ``brake_lock``
   * - DR-56
     - medium
     - The first rule for the wait for a low acknowledge restarted its count
       whenever no request was waiting. A stuck-high acknowledge with a
       need that a PROCHOT_N pulse drops to the acknowledged VID every few
       ticks restarted the count before each limit, so the plane never
       faulted.
     - One acknowledge count per plane. It holds while no request waits and
       restarts only on a low acknowledge and at fault entry.
     - ``dvfs_ack_limit_chatter``, ``a_low_ack_limit`` (DVFS checker, which
       counts the waiting ticks itself)
   * - DR-57
     - medium
     - In the lowering clamp the limit can run out in the cycle in which the
       need rises above the target. The timeout gave the fault state with
       the target as acknowledged VID, the abandon gave idle with the safe
       VID back at the acknowledged VID, and neither was stated to win.
     - The timeout wins over an abandon in the same cycle, so the ceiling
       stays low.
     - ``dvfs_ack_limit_clamp``, ``a_low_ack_limit``
   * - DR-58
     - medium
     - A setup cycle held back by the acknowledge was not placed in any
       state of the wait table, and a lowering could start from idle while
       a raise's VID was on ``m_vr_vid``.
     - A held-back setup keeps its state and VID, its request goes out when
       the acknowledge falls, and no lowering starts meanwhile.
     - ``dvfs_ack_limit_setup``
   * - DR-59
     - medium
     - A run's settings were kept "until its report" in cycle 40, but its
       integrators are written up to cycle 42 with KI, F, C and the margin,
       so a commit at a tick 40 or 41 cycles after a taken tick could reach
       those writes.
     - Settings are kept until the integrators are written in cycle 42.
     - ``loop_commit_dropped`` (placements at 40 and 41 cycles), the loop
       checker's integrator checks against the run's own settings
   * - DR-60
     - medium
     - At ``TICK_CYCLES`` 16 the hold's residual d moves at two dropped ticks
       during a run, and which d the run used was open.
     - A run uses the d of its own tick, after that tick's update. The
       design reads d in cycle 11 of the run, before any dropped tick.
     - ``pwr_hold_short_tick`` (two dropped ticks a run, d and Lr of every
       tick and the budget of every run), ``pwr_hold_dropped`` (one a run)
   * - DR-61
     - medium
     - Commits that clear and set a loop's ``LOOP_EN`` bit between two runs
       could be read as resetting its integrator to C, because a disabled
       loop holds ``I = C << 8``.
     - Whether a loop is disabled is a setting of the run, so the hold to C
       applies only in a run whose settings have the bit clear.
     - ``loop_commit_dropped`` (``LOOP_EN`` changed at dropped ticks),
       ``a_run_loop_en`` (loop checker)
   * - DR-62
     - low
     - The hold section still said that a high acknowledge with no request
       delays a raise without limit.
     - The sentence follows the new limit.
     - text only
   * - DR-63
     - low
     - Read literally, the release wait after a cleared fault had no count,
       and a plane whose boot handshake timed out could go to idle with an
       acknowledged VID of 0.
     - The release wait's limit counts from its first cycle, and a plane on
       which no handshake has completed since reset returns to the boot
       wait.
     - ``dvfs_ack_limit_boot`` (boot timeout, clear, boot handshake)
   * - DR-64
     - low
     - The acknowledge synchronizer reads 1 for two cycles after reset, so a
       tick in those cycles with ``DVFS_TIMEOUT`` at 0 or 1 could fault a
       healthy regulator.
     - None needed. The first tick comes in cycle ``TICK_CYCLES - 1`` after
       reset, at least 15, and ``DVFS_TIMEOUT`` resets to 100 and changes
       only at a commit, which comes at a tick.
     - ``dvfs_ack_limit_boot``
   * - DR-65
     - low
     - A clear of ``STATUS.VR_TIMEOUT`` in the cycle in which another plane's
       timeout sets it left open whether the first plane leaves its fault
       state.
     - The set wins (Requests that meet), so no plane leaves its fault
       state at that clear.
     - ``dvfs_ack_limit_clear`` (clear in the cycle of the set, one
       cycle before and one after), ``dvfs_ack_limit_clear_last`` (a
       lone plane's own set, and the last plane of the build to fault)
   * - DR-66
     - high
     - Large build, one class, equal weights, ``LOOP_MARGIN`` 0 and B of
       19,200 (150 a core), with plane 0's current cap settled at 100. A is
       16 x 100 + 112 x 150 = 18,400, below B, so the power loop tracks to
       A. The allocator, blind to the cap, splits the lower B evenly, and
       run after run B heads for 12,800 with every plane near 100. A
       ``SW_CAP`` on one plane does the same.
     - The allocator water-fills each core up to its own cap, which takes
       the plane's current cap and ``SW_CAP`` (Budget allocation).
     - ``icc_alloc_caps``
   * - DR-67
     - high
     - V-F points 9 (0x60, 120), 12 (0x78, 180) and 15 (0x90, 240), KP 64,
       KI 16, ``ICC_SUSTAINED`` 500. The current falls to 300 and u rises
       to 170, so a raise goes out. The ceiling stays at 120 for a 20-tick
       handshake while the current stays at 300, the loop saturates at 240,
       and when the ceiling rises the ratio doubles, past the peak limit.
     - No tracking to D'. While a raise is in flight the plane is held, and
       its runs leave the integrator and output alone (Held plane).
     - ``icc_held`` (unit bench, raising flag), ``icc_loop_dvfs_raise``
       (failing, known issues)
   * - DR-68
     - high
     - Peak limit 600, ``HYST`` 20, ``ICC_SUSTAINED`` 500, ``CAP_CURRENT``
       60 and 16, ``DWELL`` 425, a sample every 256 cycles and a load step
       from ratio 200 to a current of 750. The plane cycles between 200 and
       the cap every 1.8 us with an average of about 337, below the
       sustained limit, so the loop never lowers the cap. During a brake
       ramp the gate closes in every period and the ramp never ends.
     - Peak back-off (Current limiter, Peak back-off), in the form that
       CL-01 and CL-10 give it.
     - ``icc_backoff``, ``icc_backoff_walk`` (unit bench),
       ``icc_backoff_settle`` (failing, known issues)
   * - DR-69
     - medium
     - Two more sources in stage 1 would take its minimum tree past eight
       inputs, adding a cycle to the droop and cap-commit latencies.
     - Both current caps join the stage 0 per-plane merge, which grows to
       seven inputs, and stage 1 keeps four.
     - ``droop_heavy``, ``res_sw_caps`` (the droop and commit latencies
       that a stage 1 input would lengthen)
   * - DR-70
     - medium
     - At ``TICK_CYCLES`` 16, a run of 8 planes on one multiplier (about 21
       cycles) is still in its pipeline at the next tick.
     - The run's length RL is stated, and a tick within it is dropped for
       the averages and the loops together. Every output changes at the
       end of cycle RL, before the power loops' report.
     - ``icc_unit_tick_min`` (unit bench), ``icc_tick_min``
   * - BR-01
     - high
     - Large build at reset values, so the PROCHOT and brake caps are both
       ratio 8 and duty 16, and PWRBRK_N and PROCHOT_N fall together. T
       held every core at 8 and 16, so every catch-up bit was set and the
       ramp reached P 255 and Q 32 in 31 periods with no core moving.
       PROCHOT_N's release then took every core from duty 16 to 32 in one
       cycle after the dwell, and each plane raised in one handshake, at
       whose acknowledge its cores went from ratio 8 to 200 (8 to 100 when
       the release came with P at 100).
     - The catch-up bit is also clear while the lowest ratio cap of the
       plane's active PROCHOT, VRHOT and thermal sources is below P, or
       the lowest of their duty caps below Q, taken from the caps behind T
       (interface specification, Ramp gate). The ramp waits while such a
       source holds the cores, and its release lifts them no higher than
       P.
     - ``brake_sources``
   * - BR-02
     - high
     - Large build, a brake longer than DVFS_HOLD with the regulators in
       over-current protection. Every lowering timed out, so every plane
       was in its fault state near ratio 8 and counted as caught up, and
       the ramp reached 255 with every core at 8. One clear of
       STATUS.VR_TIMEOUT, which all planes share, ended every fault, and
       each plane raised straight to its need, taking its cores from 8 to
       their full ratio within the spread of the regulators' settle times.
     - No hardware change. A faulted plane counts as caught up so that the
       ramp never stalls, and its return from the fault state is left to
       software. After a brake, software clears STATUS.VR_TIMEOUT only once
       the SW_CAP of the faulted planes' cores is at their plane's ceiling,
       and then raises SW_CAP by at most STEP per commit (interface
       specification, Regulator faults during a brake). A clear without
       this procedure raises each faulted plane in one handshake, as after
       any fault, which the known issues list records.
     - ``brake_fault_recovery``
   * - BR-03
     - medium
     - Plane 2's m_vr_ack stays high after a completed raise, and the
       next step lifts its cores' D above the ceiling. Voltage sequencing
       faulted the plane after DVFS_TIMEOUT ticks, so the ramp went on,
       while Hold during throttle events said the raise waited without
       limit, so the ramp would stall with every core at P.
     - Fixed in Hold during throttle events, which now gives the limit of
       Waits for a low acknowledge. After DVFS_TIMEOUT ticks the plane
       enters its fault state and counts as caught up.
     - ``brake_ramp_fault``
   * - BR-04
     - medium
     - Core 5's m_clk_ack never rises after reset, outside the clock
       generator's contract. Plane 0 stays in its boot wait, which has no
       limit while the regulator acknowledge is low, with its ceiling at
       the boot ratio and able to rise. After a brake the first step sets P
       to 16, plane 0's cores stay at 8, and the gate stays closed until
       reset, holding every core at 16.
     - No change to the brake. The boot wait's wait for settled cores is
       outside the brake, and a generator that never acknowledges breaks
       its contract. Ramp gate states the case, and the known issues list
       records it.
     - ``brake_clock_stuck``
   * - BR-05
     - medium
     - Large build, TICK_CYCLES 425, PERIOD 10, DWELL 1,
       STEP 8, planes lowered during the brake and a regulator that
       settles in 4,100 cycles. The gate was judged only at boundaries, so
       the cores caught up with one step at about b + 4,116 and took the
       next at b + 4,253, a rise of 16 within 137 cycles against a period
       of 4,250.
     - The gate is judged at every tick of the ramp, and a tick at which it
       is closed returns the period count to 0. A step comes after
       PERIOD ticks in a row with the gate open, so at least
       PERIOD - 1 ticks after the cores caught up with the previous
       one.
     - ``brake_ramp_spacing``
   * - BR-06
     - medium
     - PERIOD 1, INTERVAL_TICKS 1, P 248 and STEP 8. At one tick
       the step ends the ramp and a commit lowers BRAKE_CAP.RATIO from
       8 to 4. The lowering applied one cycle later to an idle brake, so it
       could either set P to 4 and brake every core with the line high, or
       be dropped. One commit that clears EN and lowers a field while P
       and Q are 255 and 32 met the same two readings.
     - A lowering that would apply, with the brake not in force, in a cycle
       in which P and Q are 255 and 32 is dropped, and the new field acts
       at the next assertion (Present caps, and a row of Brake requests
       that meet).
     - ``brake_commit``
   * - BR-07
     - low
     - TICK_CYCLES 425 and 5 ticks counted. A commit at tick X lowers
       PERIOD from 10 to 2, which Field rules met at X + 1 and Release
       ramp at the next tick, X + 425.
     - Field rules name PERIOD beside DVFS_HOLD as a limit judged
       only at ticks, so the boundary is the first tick after the commit,
       if the gate is open there.
     - ``brake_commit``
   * - BR-08
     - low
     - Power brake gave the bound from pwrbrk_n_i "in every
       configuration", but with EN clear the line changes nothing, and
       with BRAKE_CAP at 255 and 32 nothing is cut.
     - The bound holds with EN set and a cap below the core's target,
       in every other configuration.
     - ``brake_latency``, ``brake_enable``
   * - BR-09
     - low
     - The EN rows of Latency bounds applied while the brake was in
       force or ramping, but a commit that sets EN with the filtered
       state asserted usually finds the brake idle, so their 4 and 5 cycles
       were not stated for that case.
     - The EN rows apply whenever the filtered state is asserted, and
       the cap rows while the brake is in force or ramping.
     - ``brake_enable``
   * - BR-10
     - low
     - A commit's lowering at tick X changes P at the end of X + 1, so the
       P-stable term closes the gate through X + 5 (small) or X + 6
       (large). At TICK_CYCLES 5 on the small build the term alone
       closes the tick at X + 5, while Ramp gate said it acts only below 5.
     - The term acts at TICK_CYCLES below 6 (small) or 7 (large).
     - ``brake_commit``
   * - BR-11
     - low
     - HYST 100 and STEP 8. The cores stay at 8 while P steps to
       104, because T stays within the hysteresis. A commit then sets
       HYST to 1, and DWELL + 1 cycles later every core goes from 8
       to 104, against a bound of 8 with the new value.
     - The rise bound takes the largest HYST active since the previous
       step.
     - ``brake_ramp_dwell``
   * - BR-12
     - low
     - ``TICK_CYCLES`` 1, ``BRAKE_RAMP`` of 64, 255 and 32, caps 8 and 16,
       and a commit that lowers ``BRAKE_CAP`` to 4 and 8 lands in the cycle
       of the step that would end the ramp. Present caps said such a
       lowering is dropped when the ramp ends in that cycle, while the
       commit table said the stepped cap takes the new field. Model and
       design lower P to 4 and Q to 8 and the ramp goes on.
     - A lowering in the cycle of any step, the last included, lowers the
       stepped cap. Only a brake that becomes idle because its caps were
       at 255 and 32 when it stopped being in force drops it.
     - ``brake_commit`` (commit moved cycle by cycle until it lands one
       cycle before the last step)
   * - BR-13
     - low
     - ``HW_STATE.BRAKE_RAMP`` had a rise and a fall at the last step, but
       no rule for a ramp cut short by a new assertion or an ``EN`` set.
     - It clears at the end of the first cycle in force.
     - ``brake_rules`` (reads from three cycles before to three after the
       first cycle in force, on a new fall and on an ``EN`` set),
       ``brake_corners``
   * - BR-14
     - low
     - The catch-up bit took D, DD and ``m_clk_ratio`` of one cycle, but
       ``m_clk_ratio`` of cycle c shows the D formed a cycle earlier, and
       the ``HYST`` of cycle c is not the one that formed it. The two
       readings differ only at ``TICK_CYCLES`` of 5 or less, or in the cycle
       in which a ``HYST`` commit lands.
     - The bit takes ``m_clk_ratio`` of cycle c, the D and DD that it shows,
       the targets behind those, and the ``HYST`` that formed that D.
     - ``brake_rules`` (``HYST`` commits moved one cycle at a time across
       the steps at ``TICK_CYCLES`` 1 and 3), and the scoreboard compare of
       the cores in every brake test
   * - BR-15
     - low
     - The pin bound was stated as holding "in every other configuration"
       without saying which.
     - It holds whatever the other registers hold, with ``EN`` set and a
       cap below the core's target.
     - ``brake_latency``, ``brake_enable``
   * - CL-01
     - high
     - Back-off settling with ``SHIFT`` 3, KP 160, KI 32, ``ICC_SUSTAINED``
       500, ``LIMIT`` 625, a sample every 64 cycles and a step to 1.5 times
       ``LIMIT``. Each trip holds the plane through the cap, the release
       and the dwell, and the next sample trips again, so a run is unheld
       only when its cycle 1 falls in about 70 of every 560 cycles. Held
       runs leave u alone, so every trip's Amax is the same u and the
       back-off gives the same value each time. The tripping samples take
       the average to 730, it undershoots to 444, and it settles only after
       116 runs.
     - A back-off lowers the output at once, to the lower of u and the
       lowered integrator, and judges the source again. A run whose
       integrator read (cycle 6 + 2z) did not see a back-off writes the
       lower of its u and the backed-off u at the end of cycle RL, so
       trips walk the cap down by ``BACKOFF`` each.
     - ``icc_backoff``, ``icc_backoff_window`` (unit bench)
   * - CL-02
     - high
     - Reset caps (``BRAKE_CAP`` and ``CAP_CURRENT`` 8 and 16), plane 3
       enabled and its regulator silent, so its peak source stays in force
       through the stale flag. After a brake the first step gives P 16 and
       Q 18, and the gate's compare (peak cap 8 below P) keeps the gate
       closed until telemetry returns. Every core stays at 16 and 18/32,
       and U of 0 freezes the loops. Without a brake, plane 3's h stays
       set, so U stays below N for good.
     - A peak source in force by the stale flag alone is an own limit of
       the plane's cores, out of the hold's events and the gate's compare,
       and part of the own cap, the own duty and the allocator's cap. In
       force by the peak state it stays an event. The limiter gives the
       resolver both flags at edge 4.
     - ``icc_stale``, ``icc_peak_trip`` (a stale plane's own limit at the
       top), ``icc_backoff_window`` (unit bench)
   * - CL-03
     - medium
     - ``ICC_SUSTAINED`` 700 with g of 4 to 6 and a step of 1.5 asks for
       1,050 codes. The code saturates at 1023, at ``LIMIT`` 1023, so the
       peak trips with ``CAP_CURRENT`` and ``BACKOFF`` left open. Back-off
       settling asked for 1.875 times ``ICC_SUSTAINED``, 1,500 codes at 800.
     - The regulator model clamps its code at 1023. The settling
       conditions take ``ICC_SUSTAINED`` of 400 to 660 (at most 992 codes),
       back-off settling 400 to 480 (at most 900), and every condition
       states ``CAP_CURRENT`` 60 and 16 and ``BACKOFF`` 8.
     - ``icc_settle``, ``icc_backoff`` (unit bench)
   * - CL-04
     - medium
     - After reset R15 is 8. One commit of a table with R15 240, ``EN``,
       ``LOOP_EN`` and KP and KI of 0 at a taken tick: the formulas take I
       of ``8 << 8``, pinning u at 8 for good, while Disabled planes said
       that the loop starts from ``R15 << 8``.
     - A run of an enabled loop whose previous run found it not enabled, or
       the first run since reset, starts from ``I = R15 << 8`` and u = R15
       with its own R15.
     - ``icc_enable_commit`` (unit bench), ``icc_telemetry``
   * - CL-05
     - medium
     - The design's back-off flag was cleared by every write, not at the
       read, so a back-off of plane 1 in cycle 3 (large build, read in
       cycle 8) still lowered the run's write.
     - The flags are cleared at the plane's integrator read, as the
       stated window has it.
     - ``icc_backoff_window`` (unit bench, a rise at every cycle of a run)
   * - CL-06
     - medium
     - The specification took the held flag from h of the same cycle,
       while the design notes formed it beside the plane need, in one or
       two stages, and registered it. The raise flag differed the same
       way.
     - The specification gives the cycles of the design: the held flag of
       cycle k is the OR of h of cycle k, and the raise flag compares the
       plane need and the ceiling register of cycle k. The resolver sends
       both without a register.
     - no test yet (known issues, Missing features)
   * - CL-07
     - medium
     - ``STATUS.ICC_FLOOR`` was defined as a run sitting at point 0 with an
       error that asks for less in the status table, and as an unclamped
       output below R0 in the loop's formulas.
     - The unclamped output below R0, in both places.
     - ``icc_floor`` (unit bench)
   * - CL-08
     - medium
     - The allocator's design notes did not say when a run reads the
       current caps, nor that a changed cap starts a run.
     - A run latches every plane's cap once, in the cycle after its start,
       and a changed cap starts a run or waits, with ``ALLOC_OVERRUN``, as
       a changed budget does.
     - ``icc_alloc_caps``
   * - CL-09
     - medium
     - R15 100 and u 100, not in force. A table commit with R15 240 at a
       taken tick while PROCHOT holds the plane: the held run writes no u,
       and "below the R15 of the run that wrote it" had no answer.
     - Every run judges the source again with its own R15 and the u it
       leaves, held and frozen runs included. The resolver and the
       allocator see 255 while the source is not in force.
     - ``icc_held``, ``icc_random`` (unit bench, held flags and table
       ratios changed at random)
   * - CL-10
     - medium
     - A sample at or above ``LIMIT`` measured before a PROCHOT cap reaches
       ``m_clk_ratio``: Amax is ``CAP_PROCHOT``, the back-off cuts the
       integrator to R0, the tripping sample is not eligible, and the plane
       stays near R0 after PROCHOT.
     - No back-off while the plane is held in the cycle of the rise.
     - ``icc_random`` (unit bench, held flags at random)
   * - CL-11
     - low
     - Stale wording: ``STATUS`` bit 11 left out the current cap, the design
       notes gave ten residency banks and 390 event sources, and "latest
       run" for the back-off's R0 did not say when a run in progress
       counts.
     - Bit 11 names the current cap, the notes give twelve banks and 414
       sources (74 in the small build), and a run in progress counts from
       its cycle 3, after it takes R0 and R15 in cycle 2.
     - text only
   * - CL-12
     - low
     - The ``ICC_PEAK`` field rule said that a ``HYST`` at or above
       ``LIMIT`` releases at a sample of 0, while Peak limit clears the
       state only below the release level, which is then 0.
     - Peak limit stands. The field rule says that such a ``HYST`` keeps a
       set peak state set until a commit changes ``LIMIT`` or ``HYST``.
     - ``icc_peak_hyst`` (unit bench)
   * - CL-13
     - low
     - Residency slots 10 and 11 are counters, but Telemetry still gave
       ten counters and slots 10 to 15 as reading 0.
     - A low-word read of slots 0 to 11 loads the high-word latch. Slots
       12 to 15 read 0 in both words and leave the latch unchanged.
     - ``icc_telemetry``
   * - CL-14
     - high
     - ``TICK_CYCLES`` and ``DWELL`` 425, ``ICC_SUSTAINED`` 600, ``LIMIT``
       700, ``CAP_CURRENT`` 60, ``BRAKE_CAP`` 136, ``PERIOD`` 10, ``STEP``
       8. A load step during a brake takes the current at P to about 730.
       The brake holds every core, so every plane is held and gets no
       back-off, each trip closes the ramp gate, and the cores trip again
       at P after each dwell. P never rises, for 320 ticks in the small
       build.
     - A plane whose cores have caught up under the brake backs off at a
       trip (Current limiter, Peak back-off), so the cap falls below P, and
       no run raises a cap while P or Q is below its maximum (Held plane).
       The gate does not wait on the ratio of a core below P by its own cap
       (Ramp gate), and a sample is eligible only when its whole interval
       was free of holds (CL-20 to CL-27).
     - ``icc_backoff_settle`` (``+ICC_RAMP=1`` and ``2``, both builds),
       ``icc_backoff_brake`` and ``icc_backoff_caught_up`` (unit bench)
   * - CL-15
     - high
     - The first rule judged the catch-up bits in the cycle of the rise.
       A sample toggled just after the cores reached P still shows the
       current at the ratio before the brake, so a rise two to four
       cycles later backs the loop off to P - ``BACKOFF``, and with the
       reset caps to R0, for the whole brake.
     - The brake bit that first closed this case was dropped with CL-20,
       because a tripping sample that spans the cores' return from
       ``CAP_CURRENT`` never had it. The back-off now judges whether the
       plane is held in the rise's cycle, so this case backs the loop off to
       P - ``BACKOFF`` again. It is in the known issues (Weaknesses).
     - no test
   * - CL-16
     - high
     - A plane whose loop is not enabled trips at P after each dwell, so
       the gate stays open only from the cores' catch-up to the next trip,
       and a ramp with a longer ``PERIOD`` does not end while the load
       lasts.
     - None in the design. Back-off settling states that the ramp ends
       under repeated trips only through the loop, and the case is in the
       known issues.
     - no test
   * - CL-17
     - high
     - A sample at or above ``LIMIT``, then the telemetry stops. A stale
       plane keeps comparing its held sample, so the peak state stays set
       and, as a throttle event, closes the ramp gate until reset, against
       the rule that lost telemetry never holds a brake ramp.
     - While the plane is stale its peak source is in force by the stale
       flag alone, an own limit, whatever the peak state.
     - ``icc_stale_peak`` (unit bench)
   * - CL-18
     - medium
     - A commit that enables a loop at a taken tick, with a back-off in the
       first enabled run: the start of the loop at R15 and the rule that a
       back-off stands against a held run gave two outcomes.
     - The outcome is given in Limiter requests that meet.
     - text only
   * - CL-19
     - low
     - The ramp length of Back-off settling left out the ticks that a dwell
       spanning a tick costs, Q's steps and the raises, and several
       sentences still said that only an unheld plane backs off.
     - The length is a lower bound with those terms, and the sentences
       name the rule of Held plane.
     - text only
   * - CL-20
     - high
     - The stalled case of CL-14 with the regulator reporting every 1,024
       cycles. After a back-off to 128, below P (136), the cores leave the
       brake's hold, and a run with the full formulas on an average still
       below ``ICC_SUSTAINED`` lifts the cap to 240. The cores return to
       P, trip, and back off to 128 again, about every five ticks, and P
       never rises.
     - While P is below 255, a run bounds its output by the larger of P - 1
       and its output before the run, and its integrator likewise, so no
       run lifts a cap from below P to P or above and a back-off at P
       stands (Held plane).
     - ``icc_backoff_settle`` (``+ICC_RAMP=1`` and ``2``, both builds),
       ``icc_run_capped`` (unit bench)
   * - CL-21
     - high
     - A 40-cycle PROCHOT pulse to ratio 8 during a ramp, with the plane's
       current cap at 110 below P (144). During the dwell back to 110 the
       gate's exemption counted the cores as caught up, so the plane
       counted as caught up under the brake, a sample at ratio 8 entered
       the average, and a trip from a sample taken before the pulse backed
       the cap off to R0.
     - The gate's exemption needs the core's h clear (Ramp gate), so a
       core that is still catching up after an event is waited on and its
       plane stays held.
     - ``brake_gate_own_cap`` (both builds, a core whose h is set after the
       brake's hold gets no exemption) and the resolver checker's gate bit
       assertion; the PROCHOT case itself is not run
   * - CL-22
     - medium
     - A run with a positive error on a plane caught up under the brake
       used ``min(e, 0)`` while the full formulas applied once the cap
       fell below P, so the cap swung about P (120 and 195 at I of 120 and
       e of 100) and each climb closed the gate.
     - Closed by CL-29: a plane that the brake holds is held for its runs,
       and the bound of CL-20 replaces the ``min(e, 0)`` rule.
     - ``icc_run_capped`` (unit bench)
   * - CL-23
     - medium
     - Samples taken at P entered the average under the first rule, so
       after a long brake at a low load the average lagged the ramp, and
       the loop's cap ended 11 above its value before the brake.
     - A sample is eligible only when the held flag, the raise flag and
       the stale flag were clear over its whole interval, so the average
       holds through the brake (Capture and validity).
     - ``icc_brake_no_windup`` (both builds), ``icc_eligible_interval``
       (unit bench)
   * - CL-24
     - low
     - Ramp gate still said that a step waits for every core, that the
       ramp waits while any core counts a dwell, and that the catch-up bit
       and the hold test differ in four ways.
     - The text names the exemption as the fifth difference and limits
       the waits to the cores that a step can lift.
     - text only
   * - CL-25
     - low
     - Back-off settling said that every tripping sample enters the
       average, and that a plane whose loop is not enabled keeps the gate
       closed at any ``PERIOD``. A trip's first sample after a hold spans
       the hold, and the gate is open from the catch-up to the next trip.
     - Both sentences now say so.
     - text only
   * - CL-26
     - medium
     - A stale plane is capped as an own limit, not held, so the first
       sample after lost telemetry, a mean over the stale interval at
       ``CAP_CURRENT``, was eligible and pulled the average down.
     - The stale flag also clears eligibility over the interval. The
       flag clears a cycle after the capture, so the first two samples
       after lost telemetry are not eligible.
     - ``icc_eligible_stale`` (unit bench)
   * - CL-27
     - low
     - The interval of a sample starts at the previous capture, two cycles
       after its toggle, while the code may describe those cycles too.
     - Capture and validity states the gap and its small share of a mean.
     - text only
   * - CL-28
     - low
     - HYST 10, STEP 16, P from 232 to 248, D 223 and an own cap of 247.
       HYST is committed to 0 and the step to 255 comes before the dwell
       ends, because the gate does not wait on the exempt core. D rises by
       24, above the bound of 16 that the window's HYST gives.
     - The bound takes H from the last step that raised the core's target
       (Ramp gate).
     - text only
   * - CL-29
     - high
     - With a plane caught up under the brake counted as not held, its
       runs used ``min(e, 0)`` on an average that the brake froze. An
       average frozen at 523 against ``ICC_SUSTAINED`` 490 walked the cap
       from 160 to 98 in 15 runs, and a long brake would take it to R0.
     - A plane that the brake holds is held again, so its runs leave the
       integrator and the output alone. The brake's exception is kept to
       the back-off (Peak back-off).
     - ``icc_brake_no_windup`` (both builds)
   * - CL-30
     - high
     - ``icc_backoff_settle`` (large, ``+ICC_RAMP=1``) with every run under
       the brake limited to ``min(e, 0)``: the average lagged the trips at
       P, so the capped runs walked plane 0's integrator down while it was
       above ``ICC_SUSTAINED`` (507 against 436), and could not raise it
       again until the ramp ended. The cap fell to 30, and the plane took
       86 runs to settle after the ramp against the target of 50.
     - Runs under the brake apply the full formulas, bounded below P as in
       CL-20, so the loop recovers from an undershoot during the ramp.
     - ``icc_backoff_settle`` (``+ICC_RAMP=1`` and ``2``, both builds)
   * - CL-31
     - high
     - The stalled case with instantaneous reports spaced so that a run
       falls between the cores' return to 127 after a back-off and the next
       sample. With every sample under the brake and the trips' holds left
       out of the average, the average stays at 530 against 600, the run
       lifts the cap to P - 1 (135), the next sample trips there and spans
       the return's hold, and no sample is ever eligible. P stays at 136.
     - A back-off sets a flag, and a run with the flag set uses
       ``min(e, 0)`` until an eligible sample has been captured (Peak
       back-off), so the average sees the backed-off cap before any run
       can raise it.
     - ``icc_backoff_flag`` (unit bench), ``icc_backoff_settle``
       (``+ICC_RAMP=1`` and ``2``, both builds)
   * - CL-32
     - medium
     - A loop that trails P - 1 at a low load is frozen by heavy droop or a
       raise of its voltage while the ramp steps on, because the gate waits
       on neither. Its first free run lifts the cap by several steps at
       once (167 to 207 at ``PERIOD`` 1 and ``STEP`` 8).
     - Not changed. The loop's own rises are not bounded by the ramp, as
       without a brake, where a large error moves the cap by its
       proportional term at once. It is in the known issues.
     - no test
   * - CL-33
     - low
     - A mean report that spans the brake's onset (the loop at 240, 1,010
       codes before, 594 at P) reads 716 and trips after the cores have
       caught up at P, so the plane backs off to P - 8 although the
       current at P is below ``LIMIT``.
     - Not changed. The back-off of CL-15 returns in this form. It costs
       the plane its cap above P until the ramp ends and is in the known
       issues.
     - no test
   * - CL-34
     - note
     - A VRHOT cap of 130 on a plane whose own cap is 120, with P at 136,
       keeps the gate closed, although it caps no core.
     - Not changed. The gate compares the other events with P, as stated
       under Ramp gate, and the case is in the known issues.
     - no test
   * - CL-35
     - low
     - P lowered during a run (a new assertion) let the run's bound, taken
       from P of cycle 1, leave a cap above the new P.
     - The text names P of cycle 1 and says that a lowering during a run
       is not seen by it.
     - text only
   * - CL-36
     - low
     - P - 1 for a P of 0, and a cap that a table commit left below a new
       R0, were not defined under the bound.
     - P - 1 is 0 for a P of 0, and the bound never raises a value.
     - text only
   * - CL-37
     - note
     - A code that gives the current of an instant in the cycles between a
       toggle and its capture can show a held current and be eligible.
     - Stated under Capture and validity.
     - text only
   * - CL-38
     - low
     - Held plane said that the brake holds every core, Back-off settling
       that it holds every core in both cases, and Peak back-off left out
       the raise flag in its summary.
     - The sentences name the cores whose own caps lie above P or Q, and
       the summary the plane held only by a brake that it has caught up
       with.
     - text only
   * - CL-39
     - low
     - Back-off settling did not fix the ratio at which the loop settles
       before the brake, so a plane settled at or below 136 would not meet
       the brake at all.
     - The brake cases start from a loop settled at 150 to 180, as the
       test does.
     - text only
   * - CL-40
     - note
     - A plane in its fault state counts as caught up, so its samples at
       the fault's ceiling are eligible and the loop winds its cap up to
       R15.
     - Not changed by this change, and it is in the known issues.
     - no test
