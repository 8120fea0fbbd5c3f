Formal proofs
=============

We prove the rules that simulation misses most easily with SymbiYosys, using
Yosys with its read_slang front end. Each proof runs one unit at a small size
inside a harness in ``formal/``. The harness holds reset low in the first
cycle, leaves every other input free unless an assumption below says
otherwise, and checks each rule as an immediate assertion on the values of one
cycle against registered copies of earlier cycles.

``make formal`` runs every job in parallel and writes the logs and traces to
``build/formal``. The target fails when a proof fails, ends undecided, times
out (``FORMAL_TIMEOUT``, 1,800 s per job), cannot start because a tool is
missing, or leaves a log whose last result is not a pass. With one job at a
time on a shared machine (``make formal JOBS=1``) the whole set took 533 s.
The longest job, the duty frame proof, took 216 s, and it bounds the time of
the set when every job has a core of its own.

Results
-------

A bounded proof covers every input sequence of the stated number of cycles
from reset. An unbounded proof holds in every reachable state. For a proof by
k-induction the depth is the length of the induction step, and any length at
which the step closes gives the full proof. The step has to span the
resolver's three cycles from its input to ``m_clk_ratio``, and for the DVFS
ratio rule the path from the ceiling register to ``m_clk_ratio`` with the core
check behind it (four cycles), so the jobs run with 5 and 8.

=============================================  ==================  =================================  ===============  =================  ======
Property                                       Unit                Size                               Engine           Depth              Result
=============================================  ==================  =================================  ===============  =================  ======
PROCHOT_N drive is the registered              kpu_pin             one plane, 16-bit widths           abc pdr          unbounded          pass
``out_en & (therm_hot | force)``, and two
copies that differ only in ``prochot_n_i``
and ``vrhot_n_i`` drive alike
filter never flips before W consecutive        kpu_filter          3-bit count                        abc pdr          unbounded          pass
differing samples, always flips at W, and
holds asserted while held
D lowers to T at once, never rises before      kpu_resolve_raise   4-bit value, 3-bit dwell           abc pdr          unbounded          pass
DWELL qualifying cycles, then takes the
lowest T of the dwell
every active ratio and duty cap holds 3        kpu_resolve         one slice and its plane's cap      smtbmc yices     k-induction, k=5   pass
cycles after it reaches the resolver (the                          stage (1 core, 1 plane)
ceiling 2), and a lowest cap below D is
taken exactly; an event cap below the own
cap sets the hold and window bits with the
own cap as the usable ratio, a clear
hold bit gives the applied ratio, and the
ramp gate bit follows the catch-up test,
with its ratio terms waived while the own
cap is below P and h is clear
the current peak source is in force in         kpu_icc and         2 planes, 1 core each, sustained   smtbmc yices     k-induction, k=8   pass
cycle k + 1 exactly when ``EN`` was set in     kpu_resolve         loop cut
cycle k and the peak state or stale flag of
k + 1 is set, and every core of its plane
has its ratio and duty target at or below
``CAP_CURRENT`` 3 cycles later. The back-off
follows the raise, held and caught-up flags,
each sample's eligibility the held, raise and
stale flags over its interval, a run's row
the held and raise flags, and the back-off
flag sets at a back-off and clears at the
next eligible capture. The error reaches the
multiplier unchanged, or as ``min(e, 0)``
when the run took the flag set. While P is
below 255, a run's integrator and output are
at most the larger of P - 1 and their values
at its integrator read
every frame with a steady duty d and slot      kpu_duty            start slot 31, SLOT_CYCLES 0 to 3  smtbmc yices     200 cycles         pass
length k enables exactly d times k cycles
request starts only with the synchronized      kpu_dvfs            2 planes of 2 cores                abc pdr          unbounded          pass
acknowledge low, and ``m_vr_vid`` is stable
while ``m_vr_req`` is high
``m_vr_vid`` holds the requested VID in the    kpu_dvfs            2 planes of 2 cores                abc pdr          unbounded          pass
cycle before ``m_vr_req`` rises
no core is given, or still runs at, a ratio    kpu_dvfs            2 planes of 2 cores, small tables  smtbmc yices     k-induction, k=8   pass
above the accepted table's ratio at the
regulator's lowest possible VID, with table
commits in any cycle
every event that arrives is written exactly    kpu_telem_log       2 cores, 2 planes, 2 sensors       abc pdr          unbounded          pass
once, lowest pending source first                                  (42 sources in two groups)
``LOG_DROPPED`` is the saturating count of     kpu_telem_log       2 cores, 2 planes, 2 sensors       smtbmc yices     k-induction, k=6   pass
every dropped event, four cycles late
active copies change only in the cycle after   kpu_reg             small build                        smtbmc yices     k-induction, k=2   pass
a commit, and a commit comes exactly at an
interval boundary with ``PENDING`` set
the brake's present caps P and Q rise only at  kpu_resolve_brake   2 planes, gate depth 2             smtbmc yices     40 cycles          pass
a period boundary with the gate open and by
at most the programmed step, take the lower
of themselves and ``BRAKE_CAP`` in force,
fall out of force only to a lowered field,
rest at 255 and 32 while idle, and equal the
next values of the cycle before
=============================================  ==================  =================================  ===============  =================  ======

Assumptions and models
----------------------

* Resolver model (DVFS). The ceiling is registered at the resolver input and
  each core's ratio is the lower of it and a free desired ratio, as in the
  resolver slice. D holds at the boot ratio for the two cycles after reset. A
  core reports settled only when its ratio has held for four samples, which
  the resolver checker asserts in simulation. A core is taken to run at any
  ratio presented since it last settled, and at any ratio before its first
  settle after reset.
* Regulator contract (handshake proof only). The acknowledge rises only while
  ``m_vr_req`` is high, but may be high when reset ends. Without it a request
  can start with the synchronized acknowledge high, because the request
  follows the VID by one cycle without a second look at the acknowledge.
* Tables (ratio proof only). Committed V-F tables have VIDs on a grid of 0x40,
  ratios below 16 and at most four distinct points. A commit may come in any
  cycle, in flight included. The rule is judged against the table that the
  sequencer accepted, whose acceptance the DVFS checker models in simulation.
* Ratio rule (ratio proof). ``m_clk_ratio`` is checked from the third cycle
  after the accepted table changes, which is the commit cycle plus 5 (the
  ceiling register at C + 3 and the clamp 2 cycles later). The ratio a core
  may still run at is checked in every cycle once the plane has booted or
  requested, except for a core that has not settled since the table last
  changed. Such a core cannot be held to a table that was lowered under it
  before its clock generator settles, so it is checked when the rail can go
  down instead: at every request below the acknowledged VID and at the boot
  request. A lowering goes out when its target is put on ``m_vr_vid`` (the
  interface specification, Voltage sequencing), so a lowering whose table
  changed from that cycle on is in flight and is not judged at its request.
* Clamp timeout (ratio proof). The wait for a low acknowledge never runs
  out in the lowering clamp. Such a timeout takes the lowering's target as
  the acknowledged VID with no handshake, so a later raise can lower the
  rail while a core that never settled still runs at its older ratio
  (interface specification, Waits for a low acknowledge, and the known
  issues). Timeouts of that wait in the boot wait and in idle keep the
  acknowledged VID and stay in the proof.
* Induction (ratio proof). The step rests on invariants that are proved with
  the rule: the harness's synchronizer, table check and handshake models agree
  with the sequencer, the accepted table keeps the committed form, the request
  and setup flags match the state, the safe VID is the acknowledged VID or the
  lowering target, and while a lowering or the boot request is out its cores
  sit at or below a steady ceiling.
* Resolver caps (resolver proof). The caps in force are those of the Sources
  and caps table of the interface specification, with the plane's zone as its
  thermal zone. The bound of 3 cycles from the resolver input is the
  resolver's share of every row of the Latency bounds table (a commit's active
  copy reaches the resolver one cycle after the commit cycle, for the stated
  4, and the heavy droop state at edge 2, for the stated 5). The ceiling
  reaches ``m_clk_ratio`` 2 cycles after the ceiling register. The check that
  a lowest cap is taken exactly reads D from the slice. The current peak and
  current caps are free inputs, the current peak counted among the events of
  the hold and the sustained cap in the own cap. A lemma on the stage 0
  shared minimum is proved beside the checks, because without it the
  seven-input minimum kept the solver past the proof's time-out. The gate
  bit's catch-up test reads T, D and the ceiling flag from the slice, while
  the own cap, P and the other events are formed from the ports, and a
  second lemma ties the plane's copy of P to the brake's next value. The
  waiver's h is the slice's own, which the hold checks tie to the events.
* Current peak (limiter proof). The sustained loop's cap and its in-force
  flag are cut to free values in every cycle, so the proof holds for any cap
  the loop can give. The harness models the capture, the stale count, the
  peak state and the stale flag from the interface specification (Current
  limiter, Capture and validity and Peak limit). The toggle holds its level
  in reset and in the first three cycles after it, where the plane's
  synchronizers still fill and a change cannot be told from the level
  present when reset ends. Lemmas tie the model's capture, code and stale
  count to the plane's registers, so the induction step starts from a
  reachable state. The check reads the resolver's duty target, not
  ``core_clk_en``, whose frames the duty proof covers.
* Event-log RAM. The RAM is replaced by a stub that keeps the write port and
  returns any read data, so the proofs judge what is written, not what is
  read back.
* Brake (brake proof). The harness forms the ramp, the period count and the
  gate from the module's ports as the interface specification gives them
  (Power brake, Release ramp and Ramp gate), with ``plane_caught_up`` taken
  as each plane's AND of its cores' catch-up bits, and judges P and Q
  against them. The configuration, the lowered flags, the filtered state
  and ``tick`` are free in every cycle, so every spacing of commits and
  ticks is covered.
* Register unit. The base case of two cycles cannot reach a commit from reset
  at the reset ``TICK_CYCLES``, so the proof rests on the induction step,
  which starts from any state.

What is left out
----------------

* The duty frame is proved to 200 cycles, which covers at least two whole
  frames for every slot length up to 3. PDR did not converge on the frame
  count within 10 minutes.
* The brake proof is bounded to 40 cycles, which holds several ramps with
  a tick in every cycle. PDR did not converge within 15 minutes, and
  induction needs the harness's period count tied to the module's own,
  which the harness does not read. The cores' ratios and duties against P
  and Q are checked in simulation only, by the brake checker.
* The ratio proof does not hold a core to a table committed after a lowering
  went out. Its cores are clamped at the commit cycle plus 5, but the rail may
  fall while they still run at the old ceiling (see Weaknesses in the known
  issues).
* The resolver proof has one core, so the per-plane fan-out of the shared caps
  and the plane need tree are checked in simulation only, as is the cause
  vector.
* The limiter proof leaves out the sustained loop, the back-off and the
  cores' enables. The duty against ``CAP_CURRENT`` on ``core_clk_en`` is
  checked in simulation only, by the limiter caps checker.
* The register proof shows that nothing but a commit moves an active copy. The
  value that a commit loads is checked in simulation only.
* Window reads, entry stamps and the residency counters of telemetry, and the
  sensor, droop, power, loop and allocator units have no proofs.

Simulation counterparts
-----------------------

Each proved rule is also a concurrent assertion in the unit's bound checker:

=================================  ==========================================================
Proof                              Checker assertions
=================================  ==========================================================
PROCHOT_N drive                    ``a_drive_cause``, ``a_drive_request`` (pin)
deglitch filter                    ``a_flip``, ``a_no_early_flip``, ``a_hold`` (pin)
raise rule                         ``a_ratio_lowered_at_once``, ``a_ratio_raise_after_dwell``,
                                   ``a_ratio_raise_on_time`` and the duty set (resolver)
resolver caps                      ``a_cap_bound``, ``a_duty_cap_bound``, ``a_cap_taken``,
                                   ``a_duty_cap_taken`` (resolver caps), ``a_hold_on_event``,
                                   ``a_usable_when_clear``, ``a_usable_when_held``,
                                   ``a_window`` (resolver)
duty frame                         ``a_frame_count`` (duty)
DVFS handshake                     ``a_request_ack_low``, ``a_vid_stable`` (DVFS)
VID lead                           ``a_vid_setup`` (DVFS)
DVFS ratio                         ``a_ratio_at_voltage``, ``a_running_at_voltage``,
                                   ``a_lowering_running``, ``a_lowering_settled`` (DVFS)
event entries and order            ``a_written_once``, ``a_write_has_arrival``,
                                   ``a_pick_lowest``, ``a_pick_clears`` (telemetry)
drop count                         ``a_drop_count`` (telemetry)
active copies and commit           ``a_active_only_at_commit``, ``a_commit_on_interval``,
                                   ``a_commit_at_first_interval`` (register)
current peak source                ``a_peak_in_force``, ``a_peak_ratio``, ``a_peak_duty``
                                   (limiter caps)
brake present caps                 ``a_ratio_rise``, ``a_duty_rise``, ``a_ratio_in_force``,
                                   ``a_duty_in_force``, ``a_ratio_fall``, ``a_duty_fall``,
                                   ``a_rest_when_idle``, ``a_next_ratio``, ``a_next_duty``
                                   (brake caps)
=================================  ==========================================================

The resolver caps are checked on every core by a second checker bound to the
resolver. The checker sees D only through ``m_clk_ratio``, so it checks that a
cap is taken exactly when the cap is below the core's previous ratio, which the
proof also checks.

Each of these assertions was seen to fire on a one-line fault in a copy of the
RTL, run with ``make test``:

======================================  ====================================================  ==========================
Assertions                              Fault                                                 Test
======================================  ====================================================  ==========================
``a_ratio_lowered_at_once``             raise unit: a lower target lowers D by one a cycle    ``res_sw_caps``
``a_cap_bound``, ``a_cap_taken``        slice: software ratio cap replaced by the power cap   ``res_sw_caps``
``a_duty_cap_bound``,                   resolver: PROCHOT duty cap never in force             ``res_prochot_path``
``a_duty_cap_taken``
``a_vid_setup``                         sequencer: ``m_vr_vid`` shows the acknowledged VID    ``dvfs_raise_lower``
                                        until ``m_vr_req`` rises
``a_running_at_voltage``,               sequencer: lowering request without the core check    ``dvfs_raise_lower``
``a_lowering_running``
``a_written_once``                      event log: every group's lowest pending bit cleared   ``telem_log``
                                        in each pick
``a_write_has_arrival``                 event log: entry write held on once started           ``telem_log``
======================================  ====================================================  ==========================
