Gilding-EVB implementation
==========================

Gilding-EVB is built for IHP SG13G2 with its SRAM macros and one 80 MHz clock (12.5 ns). We
synthesize the whole block at the slow corner (1.08 V, 125 C), and we lay it out unit by unit
at the slow and fast (1.32 V) corners. The commands of each tool stand in ``tools/``, whose
README names the tools and their versions. This document covers the constraints, how each
step runs, and what it measured.


Constraints
-----------

``syn/gld_top.sdc`` is the one constraint file, for the top level and for every unit that is
laid out alone. It creates ``clk`` at 12.5 ns and gives every port a maximum and a minimum
delay.

=======================  ==========  ==========================================================
Constraint               Value       Reason
=======================  ==========  ==========================================================
Clock ``clk``            12.5 ns     80 MHz, twice the bunch-crossing clock
Input delay, maximum     2.5 ns      the sending logic (PHY, timing receiver, APB master or a
                                     neighbouring unit) uses at most 2.5 ns of the cycle
Input delay, minimum     0.5 ns      the sender holds its outputs 0.5 ns past the edge
Output delay, maximum    2.5 ns      the receiver needs its data 2.5 ns before the next edge
Output delay, minimum    0.5 ns      the receiver asks 0.5 ns of hold
=======================  ==========  ==========================================================

``rst_n`` gets the same input budget. At the top level it reaches only the two flops of the
reset synchronizer, and a unit laid out alone receives it from that synchronizer, so its
release is a timed event in both cases. Before placement the synchronized reset is one
unbuffered net to every register, and a recovery check on it would only measure that net.
Synthesis therefore times data pins only. It sets the Tcl variable ``before_placement``,
under which the constraints cut the paths to asynchronous reset pins. The layout flow never
sets it, so recovery and removal are timed there once placement has buffered the net.

The constraints hold no other exception and no multicycle path.


Synthesis
---------

``make synth`` synthesizes ``gld_top`` from ``rtl/gld_top.f`` against the standard cell Liberty
at the slow corner, followed by the slow Liberty of the four macro types. The technology LEF
and cell LEF give the synthesis its wire estimate, so no wire-load model is used. Registers
keep the polarity of the RTL, because the equivalence check pairs stored values. The cells
that the kit's layout flow bars (``sg13g2_lgcp_1``, ``sg13g2_sighold``, ``sg13g2_slgcp_1`` and
``sg13g2_dfrbp_2``) are barred here too. The netlist and reports land in ``build/syn/gld_top``,
and ``summary.txt`` there holds the figures below. The target fails if either slack figure is
negative.

Synthesis gives two setup figures. The first times the netlist with an estimate of the layout
(wires, clock tree, port buffers, and the repair that placement does). The second times it
with ideal clocks and wires by fan-out alone, before any repair, which is the pessimistic
view.

==========================================  ==================  =============
Figure (``make synth``, full size, slow)    Value               Target
==========================================  ==================  =============
Cells                                       237,239
Registers (flip-flops)                      31,628
SRAM macros                                 6
Area, cells and macros                      4,829,774 um2
Worst setup slack, layout estimate          +0.19 ns            >= 0
Worst setup slack, ideal clocks             -2.17 ns            >= 0, missed
Total negative slack, ideal clocks          -82.9 ns
==========================================  ==================  =============

The ideal-clock timing still fails in one place, the record unpacker of the third chip
(``g_chip[2]``), with 94 failing endpoints. The RTL of the unpacker is the same in all four
chips, and the other three copies meet the clock. In the failing copy synthesis drives two
high fan-out nets through chains of seven and eight single inverters, which add about 7 ns
to the path. The unpacker did not appear among the 200 worst endpoints in the run before the
last change, which touched only the counters, so we read this as a structuring choice of
synthesis rather than a path that is too long in the RTL.

=====================================================  ========  ============================
Path (start to end)                                    Slack     RTL
=====================================================  ========  ============================
``g_chip[2].u_parser.u_unpacker.work`` to itself       -2.17 ns  ``gld_record_unpacker``
=====================================================  ========  ============================

The event table, the uplink class arbiter and the counters no longer appear among the 200
worst endpoints, so each of them has at least +0.50 ns. They were fixed as follows.

* The event table reads the bound entry's chip state, its expired bit and the mask of older
  entries one cycle ahead, from the matcher's third stage, and merges the requests of that
  edge into the registered copy. The apply then uses registers alone, and the bind latency
  is unchanged.
* The event deficit is charged with the registered packet length on the edge after the
  packet start. The descriptor that answers in the start cycle then reaches only the
  compare, and the next pick comes long after the charge.
* The counters keep the registered step, and the upper 12 bits take the carry of the lower
  sum bit by bit, so no 32-bit carry chain is left in the cycle.


Layout
------

The top level is far above 40,000 cells and holds six macros, so ``make pnr`` lays it out unit
by unit. Every unit is synthesized alone with the same script, libraries and constraints, and
then runs through the stock OpenROAD-flow-scripts flow for ``ihp-sg13g2`` from
``syn/config.mk``. The routed design is then timed at both corners from its extracted
parasitics by ``syn/signoff.tcl``, and the routed netlist is proved equal to the unit's RTL.

=========================  ==============================================================
Unit                       Contents
=========================  ==============================================================
``gld_link_frontend``      gearbox, block lock, descrambler, one chip
``gld_frag_parser``        record unpacker, CRC, header and trailer checks, one chip
``gld_hit_filter``         hot-pixel CAM, ToT threshold, region cap, one chip
``gld_event_core``         event table, matcher and chip health
``gld_uplink_sched``       scheduler, monitoring queue and formatter
``gld_regs``               registers, counters, CAM staging
``gld_frag_buffer``        four writers, page allocator, reader, descriptors and all six
                           SRAM macros
=========================  ==============================================================

The per-chip units are laid out once, because the top level holds four identical copies.
``gld_trigger_throttle`` (48 lines) and the wiring of ``gld_top`` are not laid out alone. The
paths between units are covered only by the 2.5 ns port budgets, not by a layout of the whole.

``syn/config.mk`` sets ``CORNERS = slow fast`` and a hold margin of 0.2 ns. Units without
macros get 45% core utilization. The fragment buffer gets a 2000 x 1700 um die, the macros'
LEF, Liberty (slow, typical and fast) and GDS, and the power grid of ``syn/pdn_macros.tcl``.
That grid takes the kit's standard cell grid and adds Metal5 stripes over every macro, which
join the macros' Metal4 pins ``VDD!``, ``VDDARRAY!`` and ``VSS!`` to ``VDD`` and ``VSS`` and
reach TopMetal1.

The targets are every net routed, no DRC violation after detailed routing, and no negative
setup or hold slack at either corner.

The figures below were measured by the layout hook of ``make pnr``, one unit at a time. The
hit filter was laid out at the RTL that added the hot-pixel CAM, and the other units at the RTL
of the commit that added ``make synth``, which the CAM left unchanged for them. Slack is in
ns, from the parasitics that the flow extracted after routing.

=====================  ======  ======  ===========  ======  ======  ======  ======  ========  =====
Unit                   Cells   Flops   Die (um)     Setup   Hold    Setup   Hold    Unrouted  DRC
                                                    slow    slow    fast    fast
=====================  ======  ======  ===========  ======  ======  ======  ======  ========  =====
``gld_link_frontend``  1,548   299     276 x 276    +8.72   +0.47   +9.49   +0.20   0         0
``gld_frag_parser``    5,421   786     464 x 464    +2.30   +0.39   +6.80   +0.20   0         0
``gld_hit_filter``     31,395  3,504   1022 x 1022  +3.91   +0.26   +6.03   +0.20   0         0
``gld_event_core``     42,847  6,058   1237 x 1237  +4.77   +0.32   +6.39   +0.20   0         0
``gld_frag_buffer``    22,948  3,536   2000 x 1700  +2.95   +0.21   +6.59   +0.15   0         0
=====================  ======  ======  ===========  ======  ======  ======  ======  ========  =====

Cells and flops are those of the unit's synthesis. The parser's and the fragment buffer's
synthesis missed the clock with ideal clocks (-0.60 ns and -2.02 ns), and both met it after
placement and repair with margin at the slow corner. The hold margin of 0.2 ns was not quite
reached on the fragment buffer at the fast corner (+0.15 ns), but no hold slack is negative.


Equivalence
-----------

Every netlist is checked against a reference of its RTL, with the SRAM macros compared at their
pins as black boxes. The check runs on the routed netlist of each unit in ``make pnr`` and on
the full-size synthesized netlist in ``make equiv``. Only a proof passes. The check runs in
mode replace: every start state of the netlist must act as some start state of the RTL. Where
the RTL can produce an x (an index past the end of an array), the netlist may give any value
there.

=============================================  ==========================================
Netlist (make target)                          Result
=============================================  ==========================================
``gld_link_frontend``, routed (``make pnr``)   equivalent, exit 0
``gld_frag_parser``, routed (``make pnr``)     equivalent, exit 0
``gld_frag_buffer``, routed (``make pnr``)     equivalent, exit 0, six macros as boxes
``gld_hit_filter``, routed (``make pnr``)      equivalent, exit 0
``gld_event_core``, routed (``make pnr``)      no answer yet, so not passed
``gld_top``, synthesized (``make equiv``)      no answer yet, so not passed
=============================================  ==========================================

On the full-size netlist the check cannot use the synthesis stages as hints, because the
stages do not declare the macros, and it searches without them.


Gate-level test
---------------

``make gls`` runs ``gld_top_single_event`` (seed 1) from the test list on the synthesized
netlist of ``make synth`` in place of the RTL. The standard cells run from the kit's Verilog
models with timing off, and the macros from the project's models. The file list is written to
``build/gls``. Every register starts at x, and ``dv/gls/gld_gls_known_check.sv`` is bound
into the testbench. From the first edge after ``rst_n`` rises it fails the run on an unknown
``busy``, ``up_valid``, ``pready``, ``pslverr`` or ``resync_req``, and it fails a run that never
leaves reset.

==========================================  ==========================================
Figure (``make gls``)                       Result
==========================================  ==========================================
``gld_top_single_event``, seed 1            passed (561 cycles, one event, 24 words)
Control outputs after reset                 known on all 554 edges checked
==========================================  ==========================================


Not run
-------

* Layout of ``gld_uplink_sched`` and ``gld_regs``. Their runs had not finished when these
  figures were written down, so their targets are open.
* A finished equivalence proof of the routed event core and of the full-size synthesized
  netlist.
* The top level as one layout, and the paths between units after layout.
* Layout of ``gld_trigger_throttle`` alone.
* Gate-level runs of the other top-level tests, and of the routed netlists.
* KLayout DRC and LVS of the merged GDS. Only the router's own DRC was read.
* Timing at the typical corner.
