Layout
======

We place and route the small build (16 cores, 2 planes, 8 sensors) on the
ASAP7 PDK with the stock OpenROAD-flow-scripts in ``$FLOW_HOME``. The large
build is not laid out. The small build is itself past 40,000 cells, but the
flow takes it whole in a few minutes, so it is not split into units.

``make pnr`` runs the whole step and writes everything to ``build/pnr``:

* synthesis of the small build at the slow corner against ``syn/kpu.sdc``,
  with the same libraries and excluded cells as ``make synth``
* floorplan, placement, clock tree, routing and the final report, with the
  synthesized netlist handed to the flow in place of its own synthesis
* timing at both corners on the extracted parasitics of the routed design
* the equivalence proof of the routed netlist against the RTL

The target fails when any net is left unrouted, the router reports a DRC
violation, an input or output lacks a minimum or maximum delay, a timing
endpoint is unconstrained, the worst setup or hold slack is negative at
either corner, the proof does not end in a pass, or any figure is missing or
unparsed in the summary. It also fails at once when a tool or
``$FLOW_HOME`` is missing. The tools that
run each step are listed in the tools notes, Steps. Gate-level simulation of
the synthesized netlist is a target of its own, ``make gatesim`` (see below).

Settings
--------

The settings are in ``syn/pnr/config.mk``. The layout uses the same
constraints as synthesis, so there is no separate SDC.

======================  ==========================================  ===========================================
Variable                Value                                       Reason
======================  ==========================================  ===========================================
``CORNERS``             ``WC BC``                                   slow (SS, 0.63 V, 100 C) and fast (FF,
                                                                    0.77 V, 25 C) corners, both timed and
                                                                    repaired
``CORNER``              ``WC``                                      the steps that time one corner use the
                                                                    slow libraries
``ADDITIONAL_LEFS``,    ``fakeregfile_64x64``                       the two RAM macros of the small build (event
``ADDITIONAL_LIBS``                                                 log and residency counters)
``GDS_ALLOW_EMPTY``     ``fake.*``                                  the ASAP7 register files have no GDS
``MACRO_PLACE_HALO``    ``2 2``                                     the macros are small (8.4 um by 28 um)
``CORE_UTILIZATION``    45                                          routes without overflow, using 17 % of the
                                                                    global routing resources
``PLACE_DENSITY``       0.60                                        the platform's value
``NUM_CORES``           ``nproc``, or ``JOBS``                      parallelism of the flow
======================  ==========================================  ===========================================

``syn/pnr/summary.tcl`` runs after the final report and writes
``summary.txt``, the worst paths at each corner (``paths_setup_WC.rpt`` and
the like) and the worst slack per path group into the flow's reports folder.
It also runs the timer's constraint check three times, for inputs without a
minimum or maximum delay, for outputs without one and for unconstrained
endpoints, and writes each count with the ports or pins behind it
(``check_inputs.txt``, ``check_outputs.txt`` and ``check_endpoints.txt``).
A line of the check in any other form makes its count unparsed.
``syn/pnr/check.py`` reads the summary, prints the table below and applies
the limits.

The constraint counts were tried on the routed design of the run below,
timed again against planted copies of the constraints. Each copy failed the
limits:

=============================================  ===================================
Copy                                           Counted
=============================================  ===================================
constraints without the limiter's ports        22 inputs (``vr_imon``,
                                               ``vr_imon_toggle``)
``m_clk_ack`` left out of its group            16 inputs
no minimum delay on the asynchronous inputs    116 inputs
``irq`` left out of the outputs                1 output, 1 endpoint
check output replaced by a line of another     unparsed, all three
form
=============================================  ===================================

A copy of the summary without the endpoint count failed as missing. The
unplanted constraints gave the figures of the run, with all three counts at
0.

Results
-------

Measured with ``make pnr`` on eight cores, on the present RTL (the current
limiter with its held-plane, eligibility, back-off flag and bound below P
rules, and the ramp gate that does not wait on a core below P by its own
cap) and the constraints of ``syn/kpu.sdc`` (Timing exceptions).
The last column is the earlier run on the RTL with the power brake and
without the limiter, whose constraints left ``sensor_code`` untimed.

======================================  =================  =================
Figure                                  Small build        Before limiter
======================================  =================  =================
cells (without fill and tap cells)      151,981            135,692
cell area                               21,395.0 um2       19,315.8 um2
utilization of the core                 47.8 %             47.6 %
routed signal nets                      158,324 (0         141,844 (0
                                        unrouted)          unrouted)
router DRC violations                   0                  0
inputs and outputs without a delay,     0, 0, 0            not checked
unconstrained endpoints
worst setup slack, WC                   +460.0 ps          +256.8 ps
worst hold slack, WC                    +47.5 ps           +44.3 ps
worst setup slack, BC                   +730.8 ps          +618.6 ps
worst hold slack, BC                    +14.7 ps           +12.2 ps
equivalence with the RTL                proved             proved
runtime, synthesis and layout           3.5 min            5.6 min
runtime, equivalence                    0.6 min            2.0 min
======================================  =================  =================

The clock is 2353 ps at both corners, with the port delays of
``syn/kpu.sdc``. The worst setup path at the slow corner runs from
``s_apb_paddr`` into the register window address (``u_reg.u_apb.win_addr_reg``).
The narrowest hold margin at the fast corner is at the pins of the event log
RAM (``u_telem.u_log.u_ram``), from the timebase's microsecond count. The macro's Liberty asks for 50 ps
of hold there, so the flow places hold buffers in front of it.

Timing exceptions
-----------------

Every input has a minimum and a maximum delay and a driving cell, the
asynchronous inputs included. The layout adds no exception, and
``syn/kpu.sdc`` holds two, each with its reason:

* a false path from the pins that reach only the first flop of a two-flop
  synchronizer (``prochot_n_i``, ``pwrbrk_n_i``, ``vrhot_n_i``,
  ``m_vr_ack``, ``sensor_toggle`` and ``vr_imon_toggle``)
* a maximum delay of one clock period from the bundled codes
  (``sensor_code`` and ``vr_imon``), counted from the input delay and
  without clock latency. Their capture flop loads a code on the third edge
  after its toggle reaches the synchronizer, two periods or more after the
  code has settled at the pins.

The codes' hold is timed against the minimum input delay, as for the other
inputs, so the flow places hold buffers on their paths (11 on the worst
``sensor_code`` path and 12 on the worst ``vr_imon`` path, counted in the
first layout with these constraints). The codes' worst setup slacks were read
again in the run above, from its path reports. Their hold slacks are from
that first layout: in the run above no code path is among the ten worst
hold paths at the fast corner, whose last is above +15 ps.

================  =====================  ====================
Code              setup slack, WC        hold slack, BC
================  =====================  ====================
``sensor_code``   +1,248.1 ps            +65.5 ps (first
                                         layout)
``vr_imon``       +1,247.4 ps            +76.4 ps (first
                                         layout)
================  =====================  ====================

Equivalence
-----------

The proof compares the routed netlist, with fill and tap cells removed,
against a reference written from the same copy of the RTL that synthesis
read. Registers are matched freely rather than one to one, both designs
start from one clock cycle with ``rst_n`` low, and the two RAM macros are
compared at their pins.

An x of the reference is not taken as a don't-care. The droop enable word
index of the register read multiplexer (``kpu_reg_apb``) is sized to the
build, so the small build's reference holds no x there, and the proof passes
without that relaxation. The checker's verdict still names what the claim
rests on: registers matched freely, a start from one reset cycle, a
reference that powers up in whatever state serves, the form of the
reference's control logic not examined, and the two macros compared at their
pins. Its guard against pulses on clocks and clears is best-effort only. The
block has one clock and no clock gates, so there is no clock crossing to sign
off.

Synthesis of the large build
----------------------------

``make synth`` synthesizes the large build at the slow corner with the same
libraries, exclusions and constraints, and is not laid out. It fails on a
negative worst setup slack, a total negative slack other than 0, a slack
figure that is missing or unparsed, and a constraint that synthesis cannot
apply. Measured with ``make synth`` on eight threads, on the present RTL with
the current limiter and the constraints above:

======================================  =================
Figure                                  Large build
======================================  =================
cells                                   427,583
registers                               78,216
cell area                               61,733 um2
worst setup slack, WC                   +7.9 ps
total negative slack                    0
runtime                                 about 1 min
======================================  =================

The three worst setup paths, at +7.9, +19.7 and +30.4 ps, run in the current
limiter's loop from its plane index register (``sum_plane_reg``) into the
clamp sum (``u_icc.u_loop.clamp_sum_reg``). The next end in the power
estimate's leakage partial products (+109.6 ps), and the headroom limit's
``low_high_reg`` is at +140.2 ps. The first endpoint in the resolver is a
plane's ``shared_duty_reg``, at +163.0 ps. No path from a bundled code is
among the 40 worst endpoints that synthesis lists. Stage 0 forms its
minimum for the brake's caps with and without a ramp step and lets the
boundary select last, because the path from the timebase tick through the
ramp step and a single minimum missed the clock by 114.5 ps.

The check failed, as it should, on copies of the slack figures with a
negative worst slack, a total of -3.0 ps, a missing line, and a figure that
is not a number. Two copies of the tree also failed ``make synth``, one with
the clock at 1,500 ps (worst setup slack -275.1 ps) and one whose code bound
used an option that synthesis does not take.

The headroom limit's products were split into smaller ones and its
divider's subtract made a carry-select when the loops were first closed.
Before the loop outputs were compared with their upper limits by the sign
of one add, the path from the floor difference through the output add into
``u_loop.u_pi``'s output registers missed by 20.2 ps.

Gate-level simulation
---------------------

``make gatesim`` simulates the small build's synthesized netlist, as
``make pnr`` leaves it in ``build/pnr/synth``, with the platform's ASAP7
cell models and the RAM models of ``rtl/macros``. It is a target of its own,
outside CI, and fails at once when the netlist or the cell models are
missing. Every register starts as x (four states, no random two-state
start), and the cells' timing is left out, since timing is signed off by the
layout's analysis.

The reset check (``dv/tb/tb_reset.sv``) holds ``rst_n`` low for 8 cycles
from time 0 with quiet inputs and an idle bus. Every output is driven from a
register with a synchronous reset, so from the first rising edge with
``rst_n`` low the check expects the reset values of the interface
specification (Ports and Reset):

=================  ====================
Output             Reset value
=================  ====================
``prochot_n_oe``   0
``thermtrip_n``    1
``m_vr_req``       0 on every plane
``m_vr_vid``       0x40 on every plane
``m_clk_ratio``    8 on every core
``core_clk_en``    1 on every core
``core_skip``      0 on every core
``irq``            0
``s_apb_pready``   0
``s_apb_pslverr``  0
=================  ====================

After the release it checks for 2,000 cycles, over two APB reads, that each
of these outputs stays known. The check runs on the RTL first and then on
the netlist. It failed, as it should, on two copies of the netlist with a
planted fault (``prochot_n_oe`` inverted, and the D input of the
``thermtrip_n`` register tied to x).

Then twelve top-level tests of the small build run on the netlist, one seed
each, with the testbench self-checking through the scoreboard at the ports:
``res_prochot_path``, ``res_thermtrip``, ``res_overlap_random``,
``duty_frame``, ``pin_prochot_latency``, ``sensor_rc_random``,
``dvfs_raise_lower``, ``dvfs_random``, ``droop_latency``, ``pwr_estimate``,
``telem_log`` and ``reg_access``. A copy of the netlist with one bit of a
core's ratio stuck at 0 failed ``res_prochot_path`` on a scoreboard
mismatch.

The define ``KPU_NETLIST`` adapts the testbench to a flat netlist:

* The DUT is instantiated without parameters, because the netlist's build is
  fixed.
* The checkers bound into internal modules (``kpu_reg``, ``kpu_pin``,
  ``kpu_sensor``, ``kpu_resolve_slice``, ``kpu_duty``, ``kpu_droop``,
  ``kpu_dvfs``, ``kpu_power``, ``kpu_loop``, ``kpu_alloc`` and
  ``kpu_telem``) are left out, because those modules and their nets are
  gone. The three checkers bound at the ports of ``kpu_top`` (top, safety
  and APB) stay, and take their sizes from the port widths.
* The scoreboard's sample of the allocator output (``power_ratio``) is an
  internal net, so it is set to x. The model then skips its check of the
  cycle at which the power caps switch, and keeps its caps at the reset
  value. A test in which the allocator caps a core therefore fails on the
  netlist by a mismatch rather than passing unchecked.

``make gatesim`` passed on the netlist of the layout run above, the tests
running one after another.

Not run
-------

* The large build.
* A sign-off DRC or LVS of the GDS. The PDK has no deck for them beyond the
  router's own checks.
* The typical corner.
* Gate-level simulation of the routed netlist, and any gate-level simulation
  with cell delays. The routed netlist is proved equal to the RTL instead.
* Gate-level simulation of the large build.
