Formal proofs
=============

We prove the rules that simulation misses most easily with SymbiYosys, using
Yosys with its read_slang front end. Each proof runs one unit at a small size
inside a harness in ``formal/``. The harness holds reset low in the first
cycle, leaves every other input free unless an assumption below says
otherwise, and checks each rule as an immediate assertion on the values of one
cycle against registered copies of the cycle before.

``make formal`` runs every job in parallel and writes the logs and traces to
``build/formal``. The target fails when a proof fails, ends undecided, times
out (``FORMAL_TIMEOUT``, 900 s per job) or cannot start because a tool is
missing. The whole set takes a little over four minutes on eight cores,
most of it in the DVFS ratio proof.

Results
-------

A bounded proof covers every input sequence of the stated number of cycles
from reset. An unbounded proof holds in every reachable state.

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
every frame with a steady duty d and slot      kpu_duty            start slot 31, SLOT_CYCLES 0 to 3  smtbmc yices     200 cycles         pass
length k enables exactly d times k cycles
request starts only with the synchronized      kpu_dvfs            2 planes of 2 cores                abc pdr          unbounded          pass
acknowledge low, and ``m_vr_vid`` is stable
while ``m_vr_req`` is high
``m_vr_vid`` holds the requested VID in the    kpu_dvfs            2 planes of 2 cores                abc pdr          unbounded          pass
cycle before ``m_vr_req`` rises
no core is given, or still runs at, a ratio    kpu_dvfs            2 planes of 2 cores, small tables  smtbmc yices     24 cycles          pass
above the accepted table's ratio at the
regulator's lowest possible VID
every event that arrives is written exactly    kpu_telem_log       2 cores, 2 planes, 2 sensors       abc pdr          unbounded          pass
once, lowest pending source first                                  (33 sources in two groups)
``LOG_DROPPED`` is the saturating count of     kpu_telem_log       2 cores, 2 planes, 2 sensors       smtbmc yices     k-induction, k=6   pass
every dropped event, four cycles late
active copies change only in the cycle after   kpu_reg             small build                        smtbmc yices     k-induction, k=2   pass
a commit, and a commit comes exactly at an
interval boundary with ``PENDING`` set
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
  ratios below 16 and at most four distinct points, and no table is committed
  once a plane has booted or requested. The ratio check starts three cycles
  after the accepted table changes.
* Event-log RAM. The RAM is replaced by a stub that keeps the write port and
  returns any read data, so the proofs judge what is written, not what is
  read back.
* Register unit. The base case of two cycles cannot reach a commit from reset
  at the reset ``TICK_CYCLES``, so the proof rests on the induction step,
  which starts from any state.

What is left out
----------------

* The duty frame is proved to 200 cycles, which covers at least two whole
  frames for every slot length up to 3. PDR did not converge on the frame
  count within 10 minutes.
* The ratio proof is bounded at 24 cycles. The boot handshake followed by a
  completed raise or lowering fits in that depth (a lowering acknowledge is
  first reachable at cycle 14).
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
raise rule                         ``a_ratio_raise_after_dwell``, ``a_ratio_raise_on_time``
                                   and the duty pair (resolver)
duty frame                         ``a_frame_count`` (duty)
DVFS handshake                     ``a_request_ack_low``, ``a_vid_stable`` (DVFS)
DVFS ratio                         ``a_ratio_at_voltage``, ``a_lowering_settled`` (DVFS)
event entries and order            ``a_pick_lowest``, ``a_pick_clears`` (telemetry)
drop count                         ``a_drop_count`` (telemetry)
active copies and commit           ``a_active_only_at_commit``, ``a_commit_on_interval``,
                                   ``a_commit_at_first_interval`` (register)
=================================  ==========================================================

The immediate lowering of D, the VID lead before the request and the
written-once count of the event log have no checker assertion yet.
