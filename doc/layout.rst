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
violation, the worst setup or hold slack is negative at either corner, the
proof does not end in a pass, or any figure is missing from the summary. It
also fails at once when a tool or ``$FLOW_HOME`` is missing. The tools that
run each step are listed in ``tools/README.rst``.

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
``syn/pnr/check.py`` reads the summary, prints the table below and applies
the limits.

Results
-------

Measured with ``make pnr`` on eight cores shared with other jobs. The
synthesized netlist has 106,757 cells, 23,436 of them registers.

======================================  =================
Figure                                  Small build
======================================  =================
cells (without fill and tap cells)      115,886
cell area                               16,431 um2
utilization of the core                 47.6 %
routed signal nets                      120,568 of 120,568
router DRC violations                   0
worst setup slack, WC                   +401.2 ps
worst hold slack, WC                    +43.2 ps
worst setup slack, BC                   +714.2 ps
worst hold slack, BC                    +13.3 ps
equivalence with the RTL                proved
runtime, synthesis and layout           4.1 min
runtime, equivalence                    1.9 min
======================================  =================

The clock is 2353 ps at both corners, with the port delays of
``syn/kpu.sdc``. The worst setup path at the slow corner runs from
``s_apb_paddr`` into the register window address (``u_reg.u_apb.win_addr_reg``).
The narrowest hold margin at the fast corner is at the write data pins of the
event log RAM (``u_telem.u_log.u_ram``). The macro's Liberty asks for 50 ps
of hold there, so the flow places hold buffers in front of it.

Timing exceptions
-----------------

The layout adds none. The only exception is the false path from the
asynchronous inputs in ``syn/kpu.sdc``, whose reason is given there.

Equivalence
-----------

The proof compares the routed netlist, with fill and tap cells removed,
against a reference written from the same copy of the RTL that synthesis
read. Registers are matched freely rather than one to one, both designs
start from one clock cycle with ``rst_n`` low, and the two RAM macros are
compared at their pins.

In the small build the read of ``droop_en_shadow`` in ``kpu_reg_apb`` (the
droop enable words of the register read multiplexer) has a 2-bit word index
into a single word. The address range check rules the out-of-range indexes
out, but the reference still holds an x there. The proof therefore treats an
x of the reference as a don't-care, which is a weaker claim than full
equality. Sizing the index to the number of words in the RTL would remove
the x and allow the stricter proof.

Not run
-------

* The large build.
* A sign-off DRC or LVS of the GDS. The PDK has no deck for them beyond the
  router's own checks.
* The typical corner, and gate-level simulation of the routed netlist.
