Gilding-EVB implementation
==========================

Gilding-EVB is built for IHP SG13G2 with its SRAM macros and one 80 MHz clock (12.5 ns). We
synthesize the whole block at the slow corner (1.08 V, 125 C), and we lay it out unit by unit
at the slow and fast (1.32 V) corners. The commands of each tool stand in ``tools/``, whose
README names the tools and their versions.


Constraints
-----------

``syn/gld_top.sdc`` is the one constraint file, for the top level and for each unit that is
laid out alone. It creates ``clk`` at 12.5 ns and gives each port a maximum and a minimum
delay.

=======================  ==========  ==========================================================
Constraint               Value       Reason
=======================  ==========  ==========================================================
Clock ``clk``            12.5 ns     80 MHz, twice the bunch-crossing clock
Input delay, maximum     2.5 ns      the sending logic (PHY, timing receiver, APB master or a
                                     neighbouring unit) uses at most 2.5 ns of the cycle
Input delay, minimum     0.5 ns      the sender holds its outputs 0.5 ns past the edge
Output delay, maximum    2.5 ns      the receiver needs its data 2.5 ns before the next edge
Output delay, minimum    -0.5 ns     the receiver needs 0.5 ns of hold
=======================  ==========  ==========================================================

The minimum output delay is negative because the hold check at an output asks for an arrival
no earlier than minus that delay. A receiver that needs 0.5 ns of hold is therefore written as
-0.5 ns. A flop that drives an output directly changes it about 0.1 ns after its clock pin at
the fast corner, so the layout's hold repair must bring such a path, clock tree included, to
0.5 ns plus its margin. The interface specification gives the same budgets to the integrator
(section Ports).

``rst_n`` gets the same input budget. At the top level it reaches only the two flops of the
reset synchronizer, and a unit laid out alone receives it from that synchronizer. Its release
is therefore a timed event in both cases. Before placement the synchronized reset is one
unbuffered net to all registers, and a recovery check on it would only measure that net.
Synthesis therefore times data pins only. It sets the Tcl variable ``before_placement``, under
which the constraints cut the paths to asynchronous reset pins. The layout flow does not set
it, and recovery and removal are therefore timed there once placement has buffered the net.

The constraints hold no other exception and no multicycle path.


Synthesis
---------

``make synth`` synthesizes ``gld_top`` from ``rtl/gld_top.f`` against the standard cell Liberty
at the slow corner, followed by the slow Liberty of the five macro types. The technology LEF
and cell LEF give the synthesis its wire estimate in place of a wire-load model. Registers keep
the polarity of the RTL, because the equivalence check pairs stored values. The cells that the
kit's layout flow bars (``sg13g2_lgcp_1``, ``sg13g2_sighold``, ``sg13g2_slgcp_1`` and
``sg13g2_dfrbp_2``) are barred here too. The netlist and reports land in ``build/syn/gld_top``,
and ``summary.txt`` there holds the figures below. The target fails if either slack figure is
negative.

Synthesis gives two setup figures. The first times the netlist with an estimate of the layout
(wires, clock tree, port buffers, and the repair that placement does). The second times it
with ideal clocks and wires by fan-out alone, before any repair, which is the pessimistic
view.

The figures below were measured by ``make synth`` on commit ``59a0281``, the release 1.0
commit.

==========================================  ==================  =============
Figure (``make synth``, full size, slow)    Value               Target
==========================================  ==================  =============
Cells                                       236,869
Registers (flip-flops)                      31,628
SRAM macros                                 6
Area, cells and macros                      4,823,990 um2
Worst setup slack, layout estimate          +0.04 ns            >= 0
Worst setup slack, ideal clocks             -1.51 ns            >= 0
Total negative slack, ideal clocks          -71.7 ns
==========================================  ==================  =============

The layout estimate meets the clock, but the ideal-clock figure misses it, so ``make synth``
fails on this commit. The failing endpoints are the ``work`` registers of the record unpackers,
where the select of the record shifter drives its bits through chains of single inverters that
synthesis leaves to layout. The parser synthesized alone meets both figures (+0.97 ns and
+1.02 ns), and its layout meets both corners with more than 6 ns to spare (see Layout). The
miss appeared with the FIFO read port that no longer reads past the array end. The port gives
the same values as before at every pointer a FIFO can hold, yet the full-size synthesis then
builds the unpackers differently. Four forms of that read port gave -2.18 ns (twice), -1.84 ns
and -1.51 ns, and the release keeps the last. The commit before the change, ``1af66b5``, gave +0.19 ns and +0.002 ns.
The miss is listed in the known issues.

Three earlier misses were fixed in the RTL:

* The event table reads the bound entry's chip state, its expired bit and the mask of older
  entries one cycle ahead, from the matcher's third stage, and merges the requests of that edge
  into the registered copy. The apply then uses registers alone, and the bind latency is
  unchanged.
* The event deficit is charged with the registered packet length on the edge after the packet
  start. The descriptor that answers in the start cycle then reaches only the compare, and the
  next pick comes long after the charge.
* The counters keep the registered step, and the upper 12 bits take the carry of the lower sum
  bit by bit, which leaves no 32-bit carry chain in the cycle.

Two later misses in the fragment buffer, -0.14 ns and -0.06 ns with ideal clocks in ``make synth``,
were fixed in the same way and gave +2.65 ns and +1.98 ns on commit ``f5455aa``. The page
allocator forms each candidate of the next lost count from registers beside the strand decision,
which then only selects one, where the compare, the chip priority and a carry chain had run in
series. The buffer port arbiter steers the SRAM address and write by the reader's win, which
does not wait on the writers' round robin as the writer's win does, and since the two wins
exclude each other the port behaves as before.

The present design was synthesized by ``make synth`` on ``522c116``, whose RTL is that of
``2cc3f29``: 762,905 cells, 75,902 registers and seven macros, +0.64 ns by the layout estimate
and -0.53 ns with ideal clocks (total negative slack -10.3 ns). All 17,939 protected bits sit
in three copies (53,817 flops). The worst path runs inside the formatter of uplink 1, from its
packet state through the start decision, which now includes the payload lead, into the CRC
state. The uplink scheduler synthesized alone meets both figures (+0.40 ns and +0.83 ns) and
its layout meets the slow corner with +4.81 ns. Two misses on the way there were fixed in the
RTL. A first read straight from a new read command ran from the scheduler's command queue
through the reader and the buffer arbiter into the SRAM address (-2.99 ns), and was taken back.
The reader's offer reached the formatter's start decision in the same cycle (-0.50 ns), and the
formatter now counts only the queued words. On ``24e06bc`` the worst path was a writer's path
from its length count into its page chain (-0.82 ns), in logic that had not changed. The miss
is listed in the README's known issues.


Layout
------

The top level is far above 40,000 cells and holds ten macros. ``make pnr`` therefore lays it
out unit by unit, every unit of the top level in one call. Each unit is synthesized alone with the same script, libraries and
constraints, and then runs through the stock OpenROAD-flow-scripts flow for ``ihp-sg13g2`` from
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
``gld_regs``               registers, counters, CAM staging, in ``gld_regs_config``,
                           ``gld_regs_cam_staging``, ``gld_regs_control``,
                           ``gld_regs_status`` and ``gld_regs_counters``
``gld_frag_buffer``        four writers, page allocator, two readers, descriptors and all
                           ten SRAM macros
``gld_trigger_throttle``   busy marks
``gld_glue``               reset synchronizer and trigger input register of the top level
=========================  ==============================================================

The per-chip units are laid out once with their default ``Chip``, because the top level holds
four copies that differ only in that constant, and each value is proved by ``make equiv``.
``gld_top`` itself holds only wiring and the gates that merge the units' upset flags and the
bit-error flags of each chip, which are in no layout and are proved by the top-level part of
``make equiv``. The paths between units are covered only by the port budgets of section
Constraints, not by a layout of the whole. Each budget is taken at the unit's own ``clk`` port,
so the skew of the top level's clock tree between two units is not covered either.

``syn/config.mk`` sets ``CORNERS = slow fast`` and a hold margin of 0.2 ns. Units without
macros get 45% core utilization. The fragment buffer gets a 2200 x 1800 um die (2000 x 1700 um
up to the second uplink), the macros' LEF, Liberty (slow, typical and fast) and GDS, and the
power grid of ``syn/pdn_macros.tcl``.
That grid takes the kit's standard cell grid and adds Metal5 stripes over each macro, which
join the macros' Metal4 pins ``VDD!``, ``VDDARRAY!`` and ``VSS!`` to ``VDD`` and ``VSS`` and
reach TopMetal1.

The flow repairs setup and hold after clock tree synthesis and again after global routing, at
both corners. Its hold repair covers the paths from the inputs and to the outputs as well as
those between registers.

The targets are all nets routed, no DRC violation after detailed routing, and no negative setup
or hold slack at either corner.

The figures below were measured by ``make pnr`` with three cores for the layout and three
threads a tool: the link front end, the fragment parser, the hit filter and the registers on
commit ``4c2566b``, one unit per call (``PNR_UNITS``), the event core on ``fb3786f``, and the
uplink scheduler and the fragment buffer in one call on ``522c116``. The RTL of each unit is
the same on ``2cc3f29``. Slack is in ns, from
the parasitics that the flow extracted after routing, and cells and flops are those of the
unit's synthesis. The column Outputs is the worst fast-corner hold slack of a path that ends at
an output port. Hold cells counts the cells that the hold repair inserted after clock tree
synthesis and after global routing together, as the repair reports them. A run took from
46 s (the link front end) to 691 s (the event core, of which 275 s in the equivalence check)
of wall clock, beside other work on the 8 cores.

=====================  =======  ======  ===========  ======  ======  ======  ======  =========  =====
Unit                   Cells    Flops   Die (um)     Setup   Hold    Setup   Hold    Outputs    Hold
                                                     slow    slow    fast    fast    hold fast  cells
=====================  =======  ======  ===========  ======  ======  ======  ======  =========  =====
``gld_link_frontend``  2,250    358     313 x 313    +7.928  +0.371  +9.124  +0.191  +0.191     151
``gld_frag_parser``    17,176   1,925   821 x 821    +6.304  +0.260  +8.461  +0.192  +0.192     274
``gld_hit_filter``     61,582   5,350   1354 x 1354  +5.050  +0.290  +8.046  +0.177  +0.177     839
``gld_event_core``     193,789  19,915  2430 x 2430  +2.329  +0.317  +6.622  +0.206  +0.342     714
``gld_uplink_sched``   79,178   9,179   1593 x 1593  +4.806  +0.275  +6.530  +0.199  +0.213     668
``gld_regs``           51,009   6,129   1296 x 1296  +3.745  +0.348  +5.954  +0.183  +0.183     640
``gld_frag_buffer``    94,378   10,225  2200 x 1800  +2.803  +0.279  +7.115  +0.141  +0.426     2,001
=====================  =======  ======  ===========  ======  ======  ======  ======  =========  =====

Every unit met every target (exit 0) at its first run, and ``syn/config.mk`` was left as it
was. All nets were routed, the router reported no DRC violation, the routed netlist of every
unit was proved equivalent to its RTL (exit 0, the buffer's seven macros compared at their
pins), and every copy flop lies in a band row of its index with no two copies abutting. The
closest two copies of one bit are 7.56 um apart, in the event core and the fragment buffer.

The hold repair aims at 0.2 ns. After routing the fast-corner hold slack ends slightly below
that on six units (+0.141 ns on the fragment buffer, into the data pins of its SRAM macros),
but none is negative. With that margin a path to an output must arrive 0.7 ns after the edge at
the unit's ``clk`` port. Where the clock tree is short, the repair puts delay cells between
the output buffer and the port. The front end received 151 hold cells, of which at least 142
sit on such chains to its outputs (all 70 outputs have one). In the fragment buffer and the
event core the clock tree alone takes 0.70 ns and 0.54 ns at the fast corner (``4c2566b``), so
no output there received a hold cell, and their worst output paths keep +0.426 ns and
+0.342 ns.

The table below gives the end of each unit's worst output path at the fast corner and the
outputs that received a hold cell between their last gate and the port, on ``4c2566b``. For
comparison, the same commit was laid out with a minimum output delay of +0.5 ns, through copies of the
constraints and of ``syn/config.mk`` (which names the constraint file for the layout). The
event core, the registers and the fragment buffer ended with fewer hold cells at -0.5 ns than
at +0.5 ns. Their repair took another course through the whole unit, which we did not follow
further. The runs at +0.5 ns repeat to the last digit the slack figures of the last layouts of
the link front end (``9ad6fb2``) and of the five units laid out on ``73a5869``, so the flow
repeats its results from the same inputs. The fragment parser's own sources have not changed since
``9ad6fb2``, but its synthesis has (17,176 cells against 16,999), with the FIFO and the copy
register that it shares with other units.

=====================  ======================  ======  ============  ==========  ==========
Unit                   Worst output, fast      Slack   Outputs with  Hold cells  Hold cells
                                                       hold cells    at +0.5 ns  at -0.5 ns
=====================  ======================  ======  ============  ==========  ==========
``gld_link_frontend``  ``block[64]``           +0.191  70 of 70      19          151
``gld_frag_parser``    ``bind_req[2]``         +0.192  186 of 214    24          274
``gld_hit_filter``     ``cam_read_entry[14]``  +0.177  77 of 165     682         839
``gld_event_core``     ``writer_truncate[2]``  +0.285  0 of 428      1,034       352
``gld_uplink_sched``   ``read_cmd[39]``        +0.251  44 of 351     623         829
``gld_regs``           ``cfg_now[128]``        +0.183  298 of 854    712         640
``gld_frag_buffer``    ``ecc_report[18]``      +0.406  0 of 827      1,773       1,600
=====================  ======================  ======  ============  ==========  ==========

Outputs that leave a register and go straight to another unit now carry delay cells for the
receiver's hold, for example the registered CAM read of the hit filter (``cam_read_entry``) and
the configuration and CAM load of the registers (``cfg_now``, ``cam_load``). Two units also
pass an input to an output without a register: the registers from ``link_locked`` to
``prdata`` (+0.253 ns at the fast corner), and the uplink scheduler from ``readback_valid`` to
``counts`` (+0.309 ns). At the top level such a path crosses two boundaries in one cycle, the
first from the link front end or the fragment parser and the second to the APB master or the
registers' counters.

The layout tables of the later sections were measured with a minimum output delay of +0.5 ns,
under which no hold check at an output can fail. Their hold figures therefore cover only the
paths that end inside a unit.


Equivalence
-----------

Each netlist is checked against a reference of its RTL, with the SRAM macros compared at their
pins as black boxes. Only a proof passes. The check runs in mode replace, in which each start
state of the netlist must act as some start state of the RTL. Where the RTL can produce an x
(an index past the end of an array), the netlist may give any value there. ``make pnr`` checks
the routed netlist of each unit, and ``make equiv`` checks the full-size design part by part.

We prove the design in the parts in which it is laid out. Each of the seven units and the
trigger throttle is synthesized alone, from the same sources, constraints and libraries as the
full-size synthesis, and proved against its RTL. The hit filter is synthesized and proved once
for each value of its parameter ``Chip`` (0 to 3), because the four instances differ in it. The
top level is then synthesized with its 17 instances of these as black boxes and proved against
its RTL with the same boxes, so this part covers the wiring between the units, the reset
synchronizer and the trigger register. Because every part is proved at the pins that the top
level connects, a netlist assembled from the parts, as the layout assembles the units, is equal
to the RTL. ``make equiv`` runs the parts ``JOBS`` at a time, writes one line per part to
``build/equiv/verdicts.txt`` and fails unless all twelve are proved. A black box cannot take a type parameter, so the top
level instantiates its units without the type parameters, which all equal the defaults.

Before upset protection the flat netlist of ``make synth`` was proved whole (commit
``59a0281``). With upset protection it is not proved, and the gate-level test is the only check
of that netlist. On it the check ends without an answer (exit 2): its control rule finds no
partner of its own in the reference for ``u_uplink_sched.u_formatter.u_tmr_packet.copies[1][1]``.
That flop is a copy of a protected bit whose reset value is 1. The kit's only flop with a set
pin is barred, so synthesis stores the complement of such a bit in a flop with a clear. The
clear of every copy is driven by the vote of the three reset synchronizer chains, and the rule
pairs a flop whose clear comes from logic with a register of the reference that has the same
control. A copy that stores the complement has no such register. In a unit the same copies take
their clear from the reset port, and they are proved. The top level with the throttle inside
failed in the same way on the throttle's ``busy`` copies (reset value 1), and passed once the
throttle was boxed.

Synthesis also packs the stages of the flat design, which guide the check, in a form that the
checker does not read, so the first runs had no guide at all. The equivalence hook now unpacks
them. In a run that read all stages, with a larger memory budget than the hook sets, the same
finding remained after 19 minutes. The event core's stages are packed too and are unpacked in
``make equiv``. Storing each copy as its XOR with the reset value would give every copy flop a
clear and a reset value of 0, and might let the flat netlist pass. It would change every
protected register and the tests that read the copies, and it was not tried.

The figures below were measured by ``make equiv`` (``JOBS=3``) on commit ``f2941ca``. Times are
wall-clock for the synthesis and the proof of each part, on 8 cores shared with other runs (load
average 45 to 50). The target took 26 minutes, set by the event core (1,585 s, of which the
check itself took 555 s).

==========================================  ==========================================  ========
Part                                        Result                                      Time
==========================================  ==========================================  ========
``gld_link_frontend``                       equivalent, exit 0                          9 s
``gld_frag_parser``                         equivalent, exit 0, any value at x          93 s
``gld_hit_filter``, ``Chip`` 0              equivalent, exit 0                          518 s
``gld_hit_filter``, ``Chip`` 1              equivalent, exit 0                          77 s
``gld_hit_filter``, ``Chip`` 2              equivalent, exit 0                          119 s
``gld_hit_filter``, ``Chip`` 3              equivalent, exit 0                          129 s
``gld_event_core``                          equivalent, exit 0                          1,585 s
``gld_uplink_sched``                        equivalent, exit 0                          414 s
``gld_regs``                                equivalent, exit 0                          159 s
``gld_frag_buffer``                         equivalent, exit 0, six macros as boxes     580 s
``gld_trigger_throttle``                    equivalent, exit 0                          54 s
``gld_top`` with 17 instances as boxes      equivalent, exit 0                          108 s
==========================================  ==========================================  ========

``make equiv`` was run again on commit ``e3b5ed8``, whose RTL is that of ``9ad6fb2`` (the
buffer, event core, register, parser and uplink changes of the sections below). All twelve
parts were proved (exit 0) in 20 minutes of wall clock with ``JOBS=8`` beside other heavy
runs, the event core again the longest at 1,197 s.

The routed netlists of the seven units with upset protection were proved by ``make pnr`` on
commit ``b5788c5`` (exit 0 each), and those of the five units that changed since on
``9ad6fb2``. The trigger throttle and the top level were not laid out and have no routed
netlist.

The present design changed three parts after that run: the uplink scheduler, the fragment
buffer and the wiring of ``gld_top``. ``make equiv-part`` proved each of them on ``522c116``
(RTL of ``2cc3f29``) with one thread a tool: the top level with the units as boxes in 6 s, the
uplink scheduler in 130 s and the fragment buffer in 216 s. The event core changed before that
and was proved on ``fb3786f`` (228 s), whose event core is that of ``2cc3f29``. The other parts were
last proved by ``make equiv`` on ``73a5869`` and have not changed since.

Gate-level test
---------------

``make gls`` runs ``GLS_TEST`` from the test list, with its first seed, on the synthesized
netlist of ``make synth`` in place of the RTL. Up to release 1.0 and through the second uplink
that test was ``gld_top_single_event``. It is now ``gld_top_gls_two_uplinks``, which sends
events on both uplinks (section Second uplink). The testbench is built with ``GLD_TB_NETLIST``
defined, which keeps it away from names inside the top level that the netlist does not have.
The standard cells run from the kit's Verilog models with timing off, and the macros from the
project's models. The file list is written to ``build/gls``. All registers start at x, and
``dv/gls/gld_gls_known_check.sv`` is bound into the testbench. From the first edge after
``rst_n`` rises it fails the run on an unknown ``busy``, ``up_valid`` of either uplink,
``pready``, ``pslverr`` or ``resync_req``, and it fails a run that does not leave reset.

The figures below were measured by ``make gls`` on commit ``59a0281``.

==========================================  ==========================================
Figure (``make gls``)                       Result
==========================================  ==========================================
``gld_top_single_event``, seed 1            passed (561 cycles, one event, 24 words)
Control outputs after reset                 known on all 554 edges checked
==========================================  ==========================================

The same run also puts errors into the fragment buffer's SRAM models, through hierarchical
paths into the netlist's macro instances and the flip and watch functions of
``dv/macros/gld_sram_model.sv``. Each entry of ``GLS_SRAM_FLIPS``, which the Makefile takes from
the test's ``+gls_sram_flips`` in the test list, names a single or a double error and a buffer
word, counted in writes from the first L1 accept, and the error lands on that word between the
edge that wrote it and the next. Each word must be a full buffer word, because a fragment's
partial last word is never read, and the test's RTL run in ``make test`` checks this. A single
error flips one check bit in the check-bit macro. A double error flips two data bits of one
codeword, one in each data macro, and the reference model is told the word as it was stored.
When the design reads the word, the testbench raises its expected ``ECC_CORRECTED`` or
``ECC_UNCORRECTABLE`` by one. At the end it reads both registers back, and the reference model
checks the event data and the corrupted-fragment bit of the trailer. The target also requires
every planned flip to have been made and read, and none overwritten.

An entry can also name the reader that must read its word (``single@9:1``). The generated
module then takes the reader from the in-flight tag of each reader (``u_tmr_inflight``, by
the vote of its copies), which holds a word from the SRAM on exactly the edge after that
reader's access, and fails the run when another reader took the word or none did. With one
entry pointed at the wrong reader on purpose, the run failed with ``buffer word 0 read by
reader 0, planned for reader 1``.


The present design passed ``make gls`` on the netlist of ``522c116`` (RTL of ``2cc3f29``):
``gld_top_gls_two_uplinks`` with three events on each uplink, all 17 planned upsets stored and
repaired, the five SRAM errors read by the readers planned for them, and the control outputs
known on all 1,418 edges after reset. Each uplink sends on the same edges as before.

Protected registers
-------------------

Every control register is a ``gld_tmr_reg``, which holds three copies and their bitwise vote,
and the reset synchronizer has three chains of two flops. The implementation checks that the
copies reach the netlist as three flops, keeps them apart in the layout, and upsets single
copies in the gate-level test.

After synthesis, ``syn/tmr_census.py`` groups the copy flops of the netlist by register and bit
and compares them with the widths of an elaboration of the same sources. A bit passes when it
has exactly three flops. One next-state cone feeds the three copies by design, so copies that
load from one data net are counted but do not fail the check. ``make synth`` fails on a bit
that does not pass, and the lines below go into ``summary.txt``.

==============================  ==========================================================
Line                            Meaning
==============================  ==========================================================
``tmr_wrappers_rtl``            protected registers and reset synchronizers in the RTL
``tmr_wrappers``                those of them with at least one copy flop in the netlist
``tmr_bits_rtl``                protected bits in the RTL, the sum of ``$bits(T)`` plus two
                                per reset synchronizer
``tmr_bits``                    protected bits with at least one copy flop in the netlist
``tmr_bits_removed``            the difference, bits that synthesis found constant or unread
``tmr_flops``                   copy flops in the netlist
``tmr_flops_expected``          three times ``tmr_bits``
``tmr_groups_short``            bits with fewer than three copy flops, must be 0
``tmr_groups_shared_data``      bits with two copies on one data net, reported
``tmr_names_unmatched``         copy flops that fit no register of the elaboration, must
                                be 0
==============================  ==========================================================

In the layout, the copies of one bit are kept apart in two ways, both with OpenROAD's own
commands. Right after the floorplan, ``syn/tmr_bands.tcl`` makes one region and group per copy
index and puts every copy flop into the group of its index. The rows of the core repeat in the
order copy 0, gap, copy 1, gap, copy 2, gap (``TMR_BAND_GAP_ROWS`` is 1), so two copies of one
bit always sit at least two rows (7.56 um) apart. The placer keeps every other cell out of a
region, so a band row is not given whole to the copies. It is cut into segments on a 40 um
pitch (``TMR_BAND_PITCH_UM``), each just wide enough for its copies at half density
(``TMR_BAND_DENSITY``) and for the widest cell that sizing may swap in. The segments of the
three indices are shifted by a third of the pitch, and the rest of each band row stays open to
other logic. On top of the bands, every copy flop gets ``TMR_PAD_SITES`` empty sites (2) on
each side, so no two copy flops abut in a row. The padding is set again before each step that
places cells, because the placer does not keep it in the database. The fragment parser is
mostly copy flops, and at the usual 45% utilization its band segments were too full for
detailed placement, so ``syn/config.mk`` gives it 35%.

The bands are drawn right after the floorplan, before the macros are placed, and a macro then
covers the band rows under it. ``syn/tmr_bands.tcl`` therefore divides the density by the share
of the core that the macros and their halos leave open. In the fragment buffer that share is
0.46, and a segment is 34.56 um of the 39.84 um pitch. Units without macros keep the segments
they had.

After routing, ``syn/tmr_distance.tcl`` reports the smallest centre-to-centre distance between
two copies of one bit, with the names of that pair, as ``tmr_copy_distance_min_um`` and
``tmr_copy_distance_pair`` in the unit's ``summary.txt``. ``tmr_placed_groups_short`` counts
bits with fewer than three placed copies, ``tmr_copy_pairs_abutting`` the copy pairs that touch
in a row, and ``tmr_copies_outside_band`` the copy flops outside the band rows of their index.
``make pnr`` fails unless the first and the last are 0. The specification gives no smallest
distance, so the distance itself is reported and is not a target.

In ``make gls``, ``dv/gls/gls_upsets.py`` picks one copy flop for each entry of
``GLS_UPSETS`` in the Makefile and writes a module into ``build/gls``. Counted from the first L1
accept, on the given edge, the module forces the data input of that flop to the complement of
the value that the other copies load, and releases it one cycle later. The force goes on
``delayed_D`` inside the kit's flop model. A force on the ``D`` pin itself was seen to reach
the other copies where they share the data net, and the test then failed. The log names each
flop and the cycle. The test passes only if the run passes and every planned copy took the
wrong value while the others kept the right one, and was rewritten on the next edge. The
entries cover a fragment parser FIFO pointer, a reset chain, the event table's tail and head,
a fragment writer queue, reader 0's prefetch queue, two queues of uplink 0, the job count of
uplink 1 and the page walk of reader 1. The event of the test goes to uplink 0 (the reset
value of ``UPLINK_MAP``), and the two queues of uplink 0 and the head are upset while it is
sent. Uplink 1 and reader 1 are idle in this test, so their upsets show only that an idle copy
is rewritten and that uplink 1 then sends nothing, which the test checks in its counters.

Figures with upset protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were measured on the design with upset protection, commit ``1399c13`` for
``make synth``, ``make equiv`` and ``make gls``, and ``b5788c5`` for ``make pnr``. No RTL
changed between the two. The release 1.0 figures above stand beside them for comparison.

==========================================  ==================  ==================  =========
Figure (``make synth``, full size, slow)    Release 1.0         Upset protection    Target
==========================================  ==================  ==================  =========
Cells                                       236,869             562,961
Registers (flip-flops)                      31,628              64,618
Area, cells and macros                      4,823,990 um2       9,071,001 um2
Worst setup slack, layout estimate          +0.04 ns            +0.02 ns            >= 0
Worst setup slack, ideal clocks             -1.51 ns            -2.69 ns            >= 0
Total negative slack, ideal clocks          -71.7 ns            -446.3 ns
Protected registers (``tmr_wrappers``)                          546 of 546
Protected bits (``tmr_bits``)                                   15,044 of 15,044
Copy flops (``tmr_flops``)                                      45,132 of 45,132
Short groups (``tmr_groups_short``)                             0                   0
Copies on one data net (reported)                               11,097
==========================================  ==================  ==================  =========

Every protected bit reaches the netlist as exactly three flops, and synthesis removed none. The
copies take 45,132 of the 64,618 flops. The layout estimate still meets the clock, but the
ideal-clock figure misses it, so ``make synth`` fails. All of the 200 worst endpoints are in
the fragment buffer: the page allocator's charged-page count of a chip, reached from the
writer's fragment length through the admission decision (-2.69 ns), and the writers' share
credit and chain registers (down to -2.44 ns). The matcher's second stage follows at -0.80 ns.

The voters first put four other paths over the clock, and each was shortened in the RTL. The
formatter now takes a job only from the job queue's registers, which cuts the descriptor
answer out of the CRC path and adds one cycle from release to the first uplink word (the
latency still stays within its bound). The record unpacker counts a record from the registered
record pulse. The event table keeps its full and empty flags in a protected register of their
own, so the release handshake no longer depends on the entry count. The registers check each
configuration write ahead of the address select, so ``paddr`` only selects.

Two restructurings of the fragment writer were tried for its paths. They stored the cost of a
kept record and the record length to be added on the next cycle, and registered the page
charge. The unit's ideal-clock slack went from -2.14 ns to -1.18 ns and then to -0.37 ns, but
the full-size figure got worse (-3.69 ns), and the registered page charge lets the quota use
counts three cycles old, which would loosen the guarantee. Neither was kept. The redesign in
the next section removes these paths from the cycle.

``make pnr`` laid out every unit with the bands and padding above, one unit at a time. Slack
is in ns after routing. Cells and flops are those of the unit's synthesis.

=====================  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========
Unit                   Cells    Flops   Die (um)     Setup   Hold    Setup   Hold    Unrouted  DRC  Copies
                                                     slow    slow    fast    fast                   apart (um)
=====================  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========
``gld_link_frontend``  2,250    358     313 x 313    +7.867  +0.427  +9.103  +0.197  0         0    14.59
``gld_frag_parser``    18,416   1,853   840 x 840    +6.435  +0.306  +8.562  +0.196  0         0    9.22
``gld_hit_filter``     63,768   5,326   1361 x 1361  +4.117  +0.259  +6.129  +0.199  0         0    14.59
``gld_event_core``     164,402  18,472  2282 x 2282  +2.920  +0.344  +6.079  +0.200  0         0    7.56
``gld_uplink_sched``   31,431   3,516   1001 x 1001  +5.895  +0.216  +6.846  +0.200  0         0    9.22
``gld_regs``           42,083   5,270   1184 x 1184  +2.904  +0.322  +5.623  +0.198  0         0    14.59
``gld_frag_buffer``    65,707   7,410   2000 x 1700  +3.200  +0.307  +6.361  +0.174  0         0    14.59
=====================  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========

Every unit meets both corners, every copy flop lies in a band row of its index, and no two
copies abut. The smallest distance between two copies of one bit is 7.56 um in the event core,
which is the two rows that the bands guarantee, against 3.78 um (one row) with padding alone.
The routed netlist of every unit was proved equivalent to its RTL (exit 0). The event core's
synthesis missed the clock alone by -0.30 ns on the matcher's second stage and met it after
placement and repair with +2.92 ns.

``make gls`` passed on the full-size netlist: ``gld_top_single_event`` (seed 1, 561 cycles)
with the eight single-copy upsets of ``GLS_UPSETS``, each stored in its copy and rewritten on
the next edge (``upsets planned 8, stored 8, repaired 8``), and the control outputs known on
all 554 edges after reset.

``make gls`` passed again on the netlist of ``make synth`` at ``9ad6fb2``, with the same eight
upsets stored and repaired and the control outputs known on all 554 edges after reset. The
directed upset test's forces on signals inside the units are now compiled only into the upset
tests' build, because the netlist has no such names.

``make equiv`` of the flat full-size netlist did not pass, and the design is now proved part
by part (section Equivalence).

Fragment buffer with the quota at the grant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The worst path above was 45 gate levels, two carry chains in series from a writer's fragment
length through the record decision and ``page_take`` into its chip's charged-page count. We
changed the buffer so that no record decision reaches the allocator or the share credit in the
same cycle. The interface specification (section Buffer space and share credit) gives the rule
as seen at the ports.

* The allocator charges a page to its chip when it grants the writer its spare, and uncharges
  it when the reader frees it or the writer hands it back unused. Taking the spare into a chain
  only moves a page that the chip already pays for, so the take no longer reaches the counts.
* The quota is decided at the grant. Because the counts are registered, the decision sees them
  up to three cycles old. To keep it exact, a chip is granted nothing while its own count moved
  in the last three cycles, and no pool page is granted within three cycles of another. A
  writer without its spare waits unless its chip is refused. Unlike the registered page charge
  tried before, the decision can therefore never grant a page that the rule refuses, and with
  ``QUOTA`` unchanged the pool in use never exceeds the pool, which the assertion
  ``pool_within_size_a`` checks in every test.
* The writer registers the length of a kept record and takes it from the balance on the next
  cycle. The next record is checked against the refill less that pending spend, which needs
  only the low bits.
* The record decision compares the record's hit count with limits prepared from registers
  (credit, depth, page room and size limit), so no adder sits between the token and the
  decision. The credit, the fragment length and the charged count take a carry only into an
  incremented or decremented copy of their high bits that is ready from the register. Those
  copies carry the ``keep`` attribute, because synthesis otherwise folds the select back into
  one carry chain.

The figures below were measured by ``make synth`` on commit ``9f727be`` (writer and quota at
the grant) and on commit ``3bc4e6c`` (the allocator's count select and pool total, the current
design). The column for upset protection repeats the figures above.

==========================================  ==============  ==============  ==============  =======
Figure (``make synth``, full size, slow)    Upset           ``9f727be``     ``3bc4e6c``     Target
                                            protection
==========================================  ==============  ==============  ==============  =======
Cells                                       562,961         559,791         558,987
Registers (flip-flops)                      64,618          64,405          64,420
Area, cells and macros                      9,071,001 um2   9,044,554 um2   9,044,461 um2
Worst setup slack, layout estimate          +0.02 ns        +0.05 ns        +0.24 ns        >= 0
Worst setup slack, ideal clocks             -2.69 ns        -0.76 ns        -1.35 ns        >= 0
Total negative slack, ideal clocks          -446.3 ns       -56.1 ns        -92.9 ns
Worst fragment buffer endpoint, ideal       -2.69 ns        -0.39 ns        +0.13 ns        >= 0
Protected bits (``tmr_bits``)               15,044 of       14,973 of       14,978 of
                                            15,044          14,973          14,978
Short groups (``tmr_groups_short``)         0               0               0               0
==========================================  ==============  ==============  ==============  =======

On ``3bc4e6c`` no endpoint of the fragment buffer has negative slack. Its worst, +0.13 ns, is
the descriptor store's bypass register, reached from a writer's pack stage. ``make synth`` still
fails, on paths of other units:

=============================================================  ================  ================
Path (ideal clocks)                                            ``9f727be``       ``3bc4e6c``
=============================================================  ================  ================
``paddr`` to ``prdata``, register read, port to port           -0.76 to -0.01    -1.35 ns
Event table head to the head L1 ID and skip mask               -0.76 ns          -0.84 ns
Counters, ``chip_value`` carry into the upper bits             -0.76 to -0.01    -0.82 ns
Page allocator charged count, from a writer's request          -0.39 ns          met
Page allocator pool total, from the configuration              -0.13 ns          met
Matcher's second stage (event core)                            above -0.01       above +0.13
=============================================================  ================  ================

On ``9f727be`` the report lists the 200 worst endpoints, all negative down to -0.01 ns, and
the register read and the counters were among them. Their own figures were not kept.
"Above" means that the path was not among those 200. The register read and the counters moved
between the two runs although their RTL did not change, so their figures vary from run to run
by several tenths of a nanosecond. On both runs synthesis reported that the clock looks loose
and that it trades spare time for area.

``make pnr PNR_UNITS=gld_frag_buffer`` laid out the fragment buffer alone on ``3bc4e6c`` with
the flow and settings above. The row of the upset protection table above stands beside it.
Slack is in ns after routing.

=====================  =======  ======  ======  ======  ======  ======  ======  ========  ===
Fragment buffer        Cells    Flops   Ideal   Setup   Hold    Setup   Hold    Unrouted  DRC
                                        synth.  slow    slow    fast    fast
=====================  =======  ======  ======  ======  ======  ======  ======  ========  ===
Upset protection       65,707   7,410   -2.14   +3.200  +0.307  +6.361  +0.174  0         0
``3bc4e6c``            45,222   7,212   +0.83   +3.232  +0.278  +6.634  +0.136  0         0
=====================  =======  ======  ======  ======  ======  ======  ======  ========  ===

The unit's own synthesis now meets the clock with ideal clocks (+0.83 ns, layout estimate
+0.32 ns), and it has 31% fewer cells. Where synthesis saved them was not examined. The layout
meets both corners. After routing, the fast-corner hold
slack is +0.136 ns, below the 0.2 ns that the hold repair aims at but not negative. Every copy
flop lies in a band row of its index, no copies abut, and the smallest distance between two
copies of one bit is 14.59 um. The routed netlist was proved equivalent to the RTL (exit 0,
six macros compared at their pins).

With the fragment buffer met, the full-size report showed the paths of other units, and each
was shortened in the RTL with no change at the ports:

* The matcher finds the lowest matching entry by a tree. Written as a loop it became a chain
  through all 64 entries, and its stale flag no longer waits for the encoder.
* The APB registers decode the address on every edge into registered one-hot selects. APB
  holds ``paddr`` from the setup phase through the access phase, so the access phase reads
  through registers and no wait state is added.
* The counters' upper bits take the carry of the lower sum one edge later, and a read adds the
  held carry back.
* The event table keeps a protected mask of the entries at or above the head. The skip mask,
  the release fields and the next head's L1 ID come through it.
* The uplink scheduler adds the descriptor's word count to the length sum from registers
  alone, and the release handshake only selects the result.

``make synth`` on commit ``9ad6fb2`` then met the clock on both figures:

==========================================  ==================  ==================  =========
Figure (``make synth``, full size, slow)    Upset protection    ``9ad6fb2``         Target
==========================================  ==================  ==================  =========
Cells                                       562,961             566,823
Registers (flip-flops)                      64,618              64,883
Area, cells and macros                      9,071,001 um2       9,108,333 um2
Worst setup slack, layout estimate          +0.02 ns            +1.70 ns            >= 0
Worst setup slack, ideal clocks             -2.69 ns            +0.31 ns            >= 0
Total negative slack, ideal clocks          -446.3 ns           0
Protected bits (``tmr_bits``)               15,044 of 15,044    15,153 of 15,153
Copy flops (``tmr_flops``)                  45,132              45,459
Short groups (``tmr_groups_short``)         0                   0                   0
==========================================  ==================  ==================  =========

The worst endpoint is the uplink scheduler's 32-bit count of sent events, from ``up_ready``
(+0.31 ns), followed by the event table's entry fields from the epoch register (+0.50 ns).
The figures move by a few tenths of a nanosecond from run to run. An earlier run on
``449b678`` with the same fragment buffer put a writer's link register at -0.39 ns, and the
run on ``9ad6fb2`` listed no fragment buffer endpoint among its 200 worst, so the margin
there is small.

``make pnr`` then laid out every unit that changed, on commit ``9ad6fb2``, with the flow and
settings above. The link front end and the hit filter did not change, and their rows in the
upset protection table stand. Slack is in ns after routing, and cells and flops are those of
the unit's synthesis.

=====================  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========
Unit                   Cells    Flops   Die (um)     Setup   Hold    Setup   Hold    Unrouted  DRC  Copies
                                                     slow    slow    fast    fast                   apart (um)
=====================  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========
``gld_frag_parser``    16,999   1,925   818 x 818    +6.566  +0.277  +8.568  +0.187  0         0    8.09
``gld_event_core``     173,882  18,709  2324 x 2324  +2.618  +0.414  +6.091  +0.206  0         0    7.56
``gld_uplink_sched``   31,206   3,516   998 x 998    +5.286  +0.237  +6.593  +0.200  0         0    9.22
``gld_regs``           42,630   5,400   1194 x 1194  +4.372  +0.363  +6.216  +0.201  0         0    14.59
``gld_frag_buffer``    45,222   7,212   2000 x 1700  +3.232  +0.278  +6.634  +0.136  0         0    14.59
=====================  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========

Every unit meets both corners, every copy flop lies in a band row of its index, no copies abut,
and the routed netlist of every unit was proved equivalent to its RTL (exit 0). The event
core's synthesis alone missed the clock with ideal clocks (-0.63 ns) and met it after placement
and repair with +2.62 ns. The fragment buffer's figures equal those of ``3bc4e6c`` above, as
its RTL did not change.

Error correction
----------------

The fragment buffer now protects each of its SRAMs with a SECDED code (specification, section
Error correction). A 128-bit buffer word is stored as two codewords of 64 data bits and 8 check
bits each, and the 16 check bits of a word go into a seventh macro, ``RM_IHPSG13_1P_1024x32``,
two words to a row. The link table, the returned-page FIFO and the descriptors keep their check
bits in the spare columns of their own macros. The registers and the uplink scheduler gained
the error correction registers and the trailer's corrupted-fragment bits, and the trigger
throttle holds ``busy`` while ``CTRL.RECLAIM`` is set.

For the flow, the Makefile (``SRAM_MACROS``) and ``syn/config.mk``
(``UNIT_MACROS_gld_frag_buffer``) list the 1024x32 macro, so synthesis reads its slow Liberty
and the layout its LEF, its Liberty at the three corners and its GDS. The power grid script
picks the macros by the pattern ``RM_IHPSG13_.*`` and needed no change. The seven macros fit
the 2000 x 1700 um die, and the die and core were kept. The first layout of the buffer stopped
in global placement because copy 1's band region was 101.6% full once the macros covered part
of its rows. The bands now allow for the macros (section Protected registers), and the regions
are 45% to 48% full.

The figures were measured on two commits. ``8261274`` holds the error correction of the buffer
with a SECDED encoder and decoder of its own (extended Hamming). ``42dc28a`` is the present
design, in which the buffer uses the shared codec (a Hsiao code), the fragment writer is split
into a record packer, a page chain and a share credit, and the pages behind a broken link are
lost as the walk stops. Between the two only the buffer's RTL changed. The layout and the
gate-level test of the first ran on ``73ead3e`` and ``b53fb2c``, whose RTL is that of
``8261274``. The latest runs of each part below were made on ``a55dd0e``, whose RTL is that of
``0f3194d``, the quota count change of ``5225107`` with a comment added.

Synthesis
~~~~~~~~~

The column without error correction repeats the ``make synth`` figures of ``9ad6fb2`` above.

==========================================  ================  ================  ================  =======
Figure (``make synth``, full size, slow)    ``9ad6fb2``       ``8261274``       ``42dc28a``       Target
                                            without ECC       own codec         present design
==========================================  ================  ================  ================  =======
Cells                                       566,823           583,436           580,268
Registers (flip-flops)                      64,883            66,325            66,175
SRAM macros                                 6                 7                 7
Macro area                                  1,314,018 um2     1,454,200 um2     1,454,200 um2
Area, cells and macros                      9,108,333 um2     9,459,902 um2     9,437,223 um2
Worst setup slack, layout estimate          +1.70 ns          +0.16 ns          +0.05 ns          >= 0
Worst setup slack, ideal clocks             +0.31 ns          -2.24 ns          -2.14 ns          >= 0
Total negative slack, ideal clocks          0                 -59.4 ns          -80.7 ns
Negative endpoints                          0                 108               141
Protected bits (``tmr_bits``)               15,153 of 15,153  15,450 of 15,450  15,400 of 15,400
Copy flops (``tmr_flops``)                  45,459            46,350            46,200
Short groups (``tmr_groups_short``)         0                 0                 0                 0
==========================================  ================  ================  ================  =======

Every protected bit reaches the netlist as exactly three flops, and every copy flop fits a
register of the elaboration (``tmr_names_unmatched`` 0). The layout estimate meets the clock
but the ideal-clock figure misses it, so ``make synth`` fails on both commits. All negative
endpoints but the formatter's CRC state are in the fragment buffer, and the worst four paths
are new with error correction.

=================================================  =========================================  ========  ========  ======
Endpoint (ideal clocks)                            Start                                      8261274   42dc28a   Levels
=================================================  =========================================  ========  ========  ======
Lost-page count (``u_tmr_loss``)                   a writer's state (``u_tmr_state``)         -2.24 ns  -2.14 ns  48
Used-page count (``u_tmr_used_pages``)             returned-page FIFO macro, read port        -1.41 ns  -1.36 ns  28
Reader's page queue, slot 0 (``u_page_queue``)     link table macro, read port                met       -0.91 ns  17
Buffer's error report (``u_tmr_report``)           link table macro, read port                met       -0.74 ns
Quota of chips 0 and 2 (``u_tmr_quota``)           a writer's state                           -0.92 ns  -0.46 ns
Writer 0 link register (``u_tmr_link``)            chip 0 hit filter output (``out_region``)  -0.31 ns  met
Writer 3 chain register (``u_tmr_chain``)          writer 3 share credit (``u_tmr_credit``)   -0.22 ns  met
Formatter's CRC state (``u_crc``)                  monitoring queue 3 (``u_tmr_control``)     met       -0.14 ns
=================================================  =========================================  ========  ========  ======

The lost-page count adds, in one cycle, the dropped FIFO entry, the drained page, the stranded
charge of a chip (its charged count less the pages that its chain holds) and an abandoned
amount. The stranded chip is chosen from the grants and uncharges of the same cycle, so the
path runs from a writer's state through that choice, a subtractor and the four-input sum. The
used-page count adds the double-error flag of the FIFO's decoder in the cycle that the macro's
read data arrive, 6.43 ns after the edge at the slow corner. Both paths lie inside
``gld_page_alloc``, but a register on either one would move a count by a cycle, which changes
behaviour, so the RTL was left as it is. The reader's page queue takes a page in the cycle that
the link entry arrives from its macro, and since the pages behind a broken link are given up
as the walk stops, the push also waits for the decoder's double-error flag and the
allocator's ready. Levels are the cells after the start point (after the macro on the macro
paths) on ``42dc28a``, counted only for the paths that the report shows in full. The writer's
link and chain registers met the clock once the writer was split. The formatter's RTL did not
change, and its CRC state had +0.41 ns on the run before (``cf6c40c``), so that miss is the
run-to-run spread of several tenths of a nanosecond seen before.

``gld_frag_buffer`` synthesized alone (in ``make pnr``) misses the clock by less. On
``42dc28a`` it gives -1.24 ns with ideal clocks into the lost-page count and +0.05 ns by the
layout estimate, and a writer's record packer (``pack_record``, from its input port) misses by
-1.10 ns. On ``8261274`` it gave -0.69 ns and +0.11 ns. Its layout meets both corners with
more than 3 ns to spare (below).

Since then the reader registers the link entry before its decoder, the allocator moves stranded
and abandoned charges from register values, and a dropped FIFO entry counts as lost a cycle
later. ``make synth`` on ``c2e621e``, which holds those changes, still missed the clock, now in
the charged counts of the quota alone. In ``5225107`` the stay, rise and fall values of each
charged count are kept nets, so the grant and the uncharge only select among them, and
behaviour is unchanged.

==========================================  ================  ================  =======
Figure (``make synth``, full size, slow)    ``c2e621e``       ``5225107``       Target
==========================================  ================  ================  =======
Cells                                       579,806           584,980
Registers (flip-flops)                      66,194            66,194
Area, cells and macros                      9,442,669 um2     9,462,594 um2
Worst setup slack, layout estimate          +0.97 ns          +1.04 ns          >= 0
Worst setup slack, ideal clocks             -2.29 ns          -0.15 ns          >= 0
Total negative slack, ideal clocks          -70.3 ns          -19.0 ns
Negative endpoints                          80                183
Protected bits (``tmr_bits``)               15,401 of 15,401  15,401 of 15,401
==========================================  ================  ================  =======

On ``c2e621e`` 66 endpoints were the charged counts of the four chips (``u_tmr_quota``, from a
writer's state through the grant, -2.29 ns), and 14 were chip 3's CAM entries in the hit filter,
from writer 1's pending link entry through the writers' ``token_ready`` (-0.05 ns). The lost-page
count, the used-page count, the reader's page queue and the buffer's error report met the clock.
On ``5225107`` no endpoint of the fragment buffer or the hit filter misses it. Every negative
endpoint is a field register of the event table, from its epoch register, whose RTL did not
change, so ``make synth`` still fails, on a path outside the buffer.

The netlist that ``make gls`` synthesized on ``a55dd0e`` gave the figures of ``5225107`` above
to the last digit (584,980 cells, 66,194 flops, +1.04 ns by the layout estimate, -0.15 ns and
-18.96 ns total with ideal clocks, 15,401 protected bits as 46,203 copy flops, no short group).

The writer paths from the ``token`` port that the buffer alone showed are an artefact of the
2.5 ns input budget. In the full design the token comes straight from the hit filter's output
registers, and no writer endpoint was among the 200 worst of ``c2e621e`` (all above +0.17 ns).
The buffer alone gave -1.38 ns on ``c2e621e`` and +0.62 ns on ``5225107``, a spread of the same
size as the change.

Layout
~~~~~~

``make pnr`` laid out the units whose RTL changed. The rows without error correction repeat
those of ``9ad6fb2``. The registers and the uplink scheduler ran on ``8261274``, before the band
change of ``73ead3e``, which leaves units without macros as they were. Slack is in ns after
routing, and cells and flops are those of the unit's synthesis.

=====================  ===========  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========
Unit                   Commit       Cells    Flops   Die (um)     Setup   Hold    Setup   Hold    Unrouted  DRC  Copies
                                                                  slow    slow    fast    fast                   apart (um)
=====================  ===========  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========
``gld_frag_buffer``    ``9ad6fb2``  45,222   7,212   2000 x 1700  +3.232  +0.278  +6.634  +0.136  0         0    14.59
``gld_frag_buffer``    ``73ead3e``  51,436   8,029   2000 x 1700  +3.060  +0.305  +6.727  +0.155  0         0    7.56
``gld_frag_buffer``    ``42dc28a``  62,500   7,879   2000 x 1700  +3.040  +0.320  +6.488  +0.169  0         0    7.56
``gld_frag_buffer``    ``a55dd0e``  75,597   7,898   2000 x 1700  +3.081  +0.266  +6.574  +0.163  0         0    7.56
``gld_regs``           ``9ad6fb2``  42,630   5,400   1194 x 1194  +4.372  +0.363  +6.216  +0.201  0         0    14.59
``gld_regs``           ``8261274``  45,677   5,715   1231 x 1231  +3.999  +0.346  +6.036  +0.202  0         0    14.59
``gld_uplink_sched``   ``9ad6fb2``  31,206   3,516   998 x 998    +5.286  +0.237  +6.593  +0.200  0         0    9.22
``gld_uplink_sched``   ``8261274``  30,737   3,642   998 x 998    +5.473  +0.251  +6.651  +0.197  0         0    8.48
=====================  ===========  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========

Every unit meets both corners with all nets routed and no router DRC violation. Every copy
flop lies in a band row of its index, no copies abut, and the routed netlist of each unit was
proved equivalent to its RTL (exit 0, the buffer's seven macros compared at their pins). In the
buffer the smallest distance between two copies of one bit fell from 14.59 um to 7.56 um, the
two rows that the bands guarantee, because the wider segments fill more of each band row. The
fast-corner hold slack of the buffer (+0.169 ns) is again below the 0.2 ns that the hold
repair aims at, but not negative. The link front end, the fragment parser, the hit filter and
the event core did not change and were not laid out again.

``make pnr PNR_UNITS=gld_frag_buffer`` on ``a55dd0e`` met every target of the unit (exit 0).
All 77,482 signal nets were routed, the router reported no DRC violation, and the routed
netlist was proved equivalent to the RTL with the seven macros as boxes (exit 0). The 1,820
protected bits were placed as 5,460 copy flops, none outside its band and no two copies
abutting, and the closest pair (7.56 um) is again two rows apart, in writer 0's share credit.
The unit's own synthesis gave +0.62 ns with ideal clocks and +0.16 ns by the layout estimate.
The buffer has about 13,100 cells more than on ``42dc28a`` for about the same flops, and we have
not looked into where they come from. The setup slack at the slow corner is within 0.05 ns of
that run. Hold at the fast corner (+0.163 ns)
is still below the repair's 0.2 ns aim and still positive. The registers and the uplink
scheduler were not laid out again, because ``rtl/regs`` and ``rtl/uplink`` are the same on
``8261274`` and ``a55dd0e``.

Equivalence
~~~~~~~~~~~

``make equiv`` (``JOBS=3``) proved all twelve parts on ``73ead3e``, whose RTL is that of
``8261274``, in about 16 minutes of wall clock on 8 cores shared with other runs. On
``42dc28a`` the buffer and the top level, whose sources changed, were run again with
``make equiv-part``, and the other ten stand, because their RTL is the same.

==========================================  ==========================================  ========  ========
Part                                        Result                                      73ead3e   42dc28a
==========================================  ==========================================  ========  ========
``gld_link_frontend``                       equivalent, exit 0                          9 s
``gld_frag_parser``                         equivalent, exit 0, any value at x          52 s
``gld_hit_filter``, ``Chip`` 0              equivalent, exit 0                          206 s
``gld_hit_filter``, ``Chip`` 1              equivalent, exit 0                          204 s
``gld_hit_filter``, ``Chip`` 2              equivalent, exit 0                          133 s
``gld_hit_filter``, ``Chip`` 3              equivalent, exit 0                          131 s
``gld_event_core``                          equivalent, exit 0                          893 s
``gld_uplink_sched``                        equivalent, exit 0                          79 s
``gld_regs``                                equivalent, exit 0                          141 s
``gld_frag_buffer``                         equivalent, exit 0, seven macros as boxes   114 s     63 s
``gld_trigger_throttle``                    equivalent, exit 0                          3 s
``gld_top`` with 17 instances as boxes      equivalent, exit 0                          5 s       7 s
==========================================  ==========================================  ========  ========

On ``0f3194d`` ``make equiv-part PART=gld_frag_buffer`` proved the buffer equivalent again
(exit 0, seven macros as boxes, 157 s).

Since ``73ead3e`` the RTL changed only in the buffer, in the shared codec and in the package's
function for the check width, which only the buffer and the codec call. ``gld_top.sv`` did not
change. On ``a55dd0e`` we therefore ran ``make equiv-part`` for the buffer and for the top level
with its boxes, and the other ten parts stand from ``73ead3e``.

============================================  ==========================================  ========
Part (``make equiv-part``, ``a55dd0e``)       Result                                      Time
============================================  ==========================================  ========
``gld_frag_buffer``                           equivalent, exit 0, seven macros as boxes   100 s
``gld_top`` with 17 instances as boxes        equivalent, exit 0                          6 s
============================================  ==========================================  ========

In these runs the checker proved the buffer without the synthesis stages as hints, because the
equivalence hook dropped the black box mark of one macro from the declarations that it adds to
the stages. With that mended in ``24ccdc6`` (RTL unchanged), ``make equiv-part
PART=gld_frag_buffer`` took the hints and proved the buffer again in 97 s. The routed netlist of
``make pnr`` above was also proved without them.

Gate-level test
~~~~~~~~~~~~~~~

``make gls`` passed on ``b53fb2c`` with the netlist of ``make synth`` on ``8261274``, on
``42dc28a`` and on ``a55dd0e``, each with its own netlist. All three runs gave the figures
below. The log prints the two error counts, and the test checks every counter and every uplink
word against the reference model, which is told of both errors.

==========================================  ==========================================
Figure (``make gls``)                       Result
==========================================  ==========================================
``gld_top_single_event``, seed 1            passed (581 cycles, one event, 24 words)
Control outputs after reset                 known on all 574 edges checked
Copy upsets                                 8 planned, 8 stored, 8 repaired
SRAM errors                                 2 planned, 2 made, 2 read, none overwritten
Single error (check bit, buffer word 0)     ``ECC_CORRECTED`` 1, event data as sent
Double error (two data bits, word 13)       ``ECC_UNCORRECTABLE`` 1, chip 1's fragment
                                            marked corrupted in the trailer
                                            (``FRAGMENTS_CORRUPTED`` 1)
==========================================  ==========================================

To see that the check can fail, a copy of the generated module that did not tell the reference
model of the double error was run once on the netlist of ``8261274``. That run failed on three
uplink words of the event, among them the trailer word with the corrupted-fragment bit, and on
chip 1's ``FRAGMENTS_CORRUPTED``.


Formal proofs
~~~~~~~~~~~~~

``make formal`` (``JOBS=4``) ran all 19 proofs on ``a55dd0e``, and all passed in 1518 s of wall
time with four proofs at a time, on 8 cores shared with other runs (load average between 12 and
35). In ``bash .ci/run`` on ``4cbfa6b`` all 19 passed again in 1,171 s with eight jobs, where
``page_alloc_8`` took 1,157 s and ``page_alloc_8_lost`` 425 s. With the second release pointer
the full-size ``event_order`` took 5,162 s at depth 16 in the last CI run.

``make formal`` must finish within 20 minutes of wall time with three jobs on an idle machine,
and every proof must pass. We changed the engines and one depth for that, and left every
property and harness constraint as it was, apart from the new properties of the event table
(Formal proofs README, section Two uplinks).

==============================  =====================  ==============================
Proof                           Before                 Now
==============================  =====================  ==============================
``page_alloc_8``                smtbmc, Yices          smtbmc, Bitwuzla
``page_alloc_8_lost``           ABC ``bmc3``           smtbmc, Bitwuzla
``secded_36``                   smtbmc, Yices          smtbmc, Bitwuzla
``event_order``                 depth 16               depth 10
==============================  =====================  ==============================

Each choice came from runs of the proof alone with ``sby``, three at a time on 8 cores loaded by
other work (load average 55 to 77), where the processor time says more than the wall time.
``page_alloc_8`` took 15 s of processor time with Bitwuzla, ``page_alloc_8_lost`` 51 s, and
``secded_36`` 42 s against 213 s with Yices. At 64 bits the two solvers were alike (158 s with
Yices and 165 s with Bitwuzla), so ``secded_64`` stays with Yices. Bitwuzla was slower than
ABC's ``bmc3`` on the full-size ``event_deadline``. ABC's ``scorr`` ahead of ``bmc3`` took about
4 minutes on ``event_order`` and left its steps no faster. PDR on the 8-page allocator had
proved 4 of its 13 assertions after 4 minutes, and after 8 minutes with ``scorr``. ``scorr``
ahead of PDR gave ``fifo_depth12`` no gain (94 s of processor time against 100 s). The full-size
``event_order`` reached depth 10 in about 6 minutes and had not finished depth 11 after 10
minutes, so it is bounded at 10, where it allocates up to 9 entries.

The results of ``make formal JOBS=3`` on ``32178ce`` are below. The machine was shared
with other runs (load average 73 to 90), so the times are longer than on an idle machine.

===========================  ===================  ====================================  ===================  =====
Proof (``make formal``)      Size                 Kind                                  Engine               Time
===========================  ===================  ====================================  ===================  =====
``fifo_depth4``              4 slots              unbounded                             ABC PDR              6 s
``fifo_depth3``              3 slots              unbounded                             ABC PDR              6 s
``fifo_depth12``             12 slots             unbounded                             ABC PDR              240 s
``event_order_entries4``     4 entries            unbounded                             ABC scorr, then PDR  272 s
``event_deadline_entries4``  4 entries            unbounded, k-induction over 12 steps  Bitwuzla             98 s
``event_wrap_entries4``      4 entries            cover, depth 20                       Yices                88 s
``event_order``              64 entries           bounded, depth 10                     ABC BMC3             617 s
``event_deadline``           64 entries           bounded, depth 16                     ABC BMC3             704 s
``page_alloc_8``             8 pages              unbounded, k-induction over 3 steps   Bitwuzla             55 s
``page_alloc_8_cover``       8 pages              cover, depth 20                       Yices                23 s
``page_alloc``               512 pages            bounded, depth 12                     Yices                64 s
``page_alloc_8_lost``        8 pages, lost pages  bounded, depth 15                     Bitwuzla             199 s
``page_alloc_8_lost_cover``  8 pages, lost pages  cover, depth 24                       Yices                11 s
``tmr_reg``                  4-bit type, upsets   unbounded                             ABC PDR              3 s
``tmr_reg_cover``            4-bit type, upsets   cover, depth 6                        Yices                4 s
``secded_64``                64 data bits         unbounded                             Yices                229 s
``secded_36``                36 data bits         unbounded                             Bitwuzla             118 s
``secded_11``                11 data bits         unbounded                             Yices                34 s
``secded_9``                 9 data bits          unbounded                             Yices                6 s
===========================  ===================  ====================================  ===================  =====

All 19 passed in 997 s of wall time. Together they used 959 s of processor time, of which
``event_deadline`` took 228 s and ``event_order`` 200 s, so three jobs on an idle machine should
need well under the 20 minutes. That is an estimate from the processor times, since we had no
idle machine to measure on.

The page allocator's proofs had not run since the quota count change, and both took far
longer than in earlier runs. ``page_alloc_8`` spent all but a second of its 1189 s in the
induction step, against 31 s in the run of the verification document (section Formal
proofs), and ``page_alloc_8_lost`` took 589 s against the one and a half minutes of the Formal
proofs README. To find the change that slowed the 8-page proof, we ran it alone with ``sby`` on
copies of the RTL and harness of earlier commits, up to three at a time beside other work (load
average about 12).

===========  ======================================================  ====================
Commit       Allocator change                                        ``page_alloc_8``
===========  ======================================================  ====================
``9225c6a``  before the changes below                                35 s
``000b346``  stranded and abandoned charges leave from registers,    52 s
             and the proof's no-dropped-entry assertion
``f19f579``  idle condition from registers only                      594 s
``c2e621e``  the grant selects the charged count last                552 s
``a55dd0e``  keep attributes on the charged count (``5225107``)      541 s
===========  ======================================================  ====================

The keep attributes are not the cause, since the proof was as slow on ``c2e621e``, and alone
it took 541 s on ``a55dd0e`` against 1189 s beside three other proofs. Nor is the idle condition
of ``f19f579``, although the time came with it. The 8-page harness ties ``reader_idle`` low, so
``idle`` is constant false in the proof before and after the change. We built the proof's model
from ``000b346`` and from ``f19f579`` and found the same cells by type and count after the
frontend's optimization, numbered in another order. Yices took 52 s on one and 594 s on the
other in the runs above. We read this as its time on the induction step depending on how one
netlist is numbered, although the two models were compared by their cells and not proved
equivalent. Bitwuzla proves the present model in seconds.

The corrupted-fragment count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A corrupted descriptor and a corrupted chain of one chip found on the same edge were ORed into
one count step, so ``FRAGMENTS_CORRUPTED`` rose by one for two fragments. In ``e6cab94`` the
step of that counter is two bits wide in the package's count struct and the buffer adds its two
sources. The registers take the wider step into their counter sum, and the other units drive
the new bit with a constant zero. We ran the implementation targets again on ``e6cab94``, whose
RTL is that of the commit the CI figures were measured on (later commits change only tests and
documents), on 8 cores shared with the tests of other work (load average 30 to 100).

==========================================  ==========================================
Figure, ``e6cab94``                         Result
==========================================  ==========================================
``make synth``, cells and registers         580,675 and 66,198, 7 macros
``make synth``, layout estimate             +1.41 ns
``make synth``, ideal clocks                -0.44 ns (total -3.13 ns), missed
``make synth``, protected bits              15,401 of 15,401 as 46,203 copy flops
``make pnr``, ``gld_frag_buffer``           met: 75,424 cells, 7,898 flops, setup/hold
                                            +1.542/+0.321 ns slow and +6.534/+0.159 ns
                                            fast, 0 unrouted, 0 DRC, routed netlist
                                            equivalent, copies 7.56 um apart
``make pnr``, ``gld_regs``                  met: 43,847 cells, 5,723 flops, setup/hold
                                            +4.243/+0.348 ns slow and +6.142/+0.196 ns
                                            fast, 0 unrouted, 0 DRC, routed netlist
                                            equivalent, copies 14.59 um apart
``make equiv``                              all twelve parts proved (exit 0), 3,271 s of
                                            wall clock, the event core the longest
``make gls``                                passed, 8 of 8 copy upsets repaired, one
                                            single and one double SRAM error read,
                                            control outputs known on 574 edges
``make targets`` (``4cbfa6b``)              passed, no good-chip region lost over
                                            100,000 triggers of the babbling-chip run
                                            (4,363 s)
==========================================  ==========================================

The ideal-clock miss of ``make synth`` moved to chip 2's record unpacker (``u_tmr_increments``,
from its command FIFO's control, 47 cells deep), whose RTL has not changed since release 1.0.
We read this as the same run-to-run spread of synthesis as above, and made no third attempt.
The buffer's slow-corner setup slack fell from +3.08 ns to +1.54 ns with no change to its
paths but the two-bit sum. The worst path of the routed buffer now starts at the ``rst_n``
input port, under its port budget, and ends in a slot of the reader's page queue. The unit's own
synthesis gave +0.67 ns with ideal clocks and +0.77 ns by the layout estimate.

Second uplink
-------------

The second uplink (specification, section Uplink) changed four units. The event table keeps a
release pointer per uplink, the fragment buffer gained a second reader and an eight-slot port
frame, the uplink scheduler holds one scheduler, job queue and formatter per uplink, and the
registers gained ``UPLINK_MAP``, ``UPLINK_CTRL`` and counters per uplink. ``up_data``, ``up_valid`` and ``up_ready``
of the top level are arrays over ``NumUplinks`` (2). We ran ``make synth``, ``make pnr`` of the
four units, ``make equiv`` and ``make gls`` on ``f4f7279``, where the feature is complete. The
runs shared 8 cores with other work (load average 40 to 85), and together they used at most
four threads. The wall-clock times below are therefore long.

Synthesis
~~~~~~~~~

==========================================  ================  ================  ================  ================  =======
Figure (``make synth``, full size, slow)    ``e6cab94``       ``f4f7279``       ``8255e68``       ``9077917``       Target
                                            one uplink        two uplinks       rebuild fix       skid buffer
==========================================  ================  ================  ================  ================  =======
Cells                                       580,675           623,182           624,858           783,052
Registers (flip-flops)                      66,198            73,533            73,536            74,696
SRAM macros                                 7                 7                 7                 7
Area, cells and macros                                        10,141,027 um2    10,160,932 um2    11,804,305 um2
Worst setup slack, layout estimate          +1.41 ns          +1.59 ns          +0.89 ns          +0.55 ns          >= 0
Worst setup slack, ideal clocks             -0.44 ns          -0.82 ns          -0.30 ns          -0.06 ns          >= 0
Total negative slack, ideal clocks          -3.13 ns          -7.56 ns          -8.13 ns          -0.06 ns
Negative endpoints                                            25                42                1
Protected bits (``tmr_bits``)               15,401 of 15,401  17,408 of 17,408  17,409 of 17,409  17,585 of 17,585
Copy flops (``tmr_flops``)                  46,203            52,224            52,227            52,755
Short groups (``tmr_groups_short``)         0                 0                 0                 0                 0
==========================================  ================  ================  ================  ================  =======

The layout estimate meets the clock, but the ideal-clock figure misses it, so ``make synth``
fails on ``f4f7279``. Both groups of negative endpoints are in the fragment buffer.

=================================================  ==========================================  ========  ======
Endpoint (ideal clocks)                            Start                                       Slack     Levels
=================================================  ==========================================  ========  ======
Lost-page count (``u_page_alloc.u_tmr_loss``),     chip 0's chain register                     -0.82 ns  35
9 endpoints                                        (``gen_chip_chains[0].u_tmr_chains``)
Check-bit macro, bit-mask pins ``A_BM``,           writer 2's state (``u_tmr_state``)          -0.18 ns  29
16 endpoints
=================================================  ==========================================  ========  ======

The lost-page count adds the stranded charge of one chip to the count. The chip is chosen
from registers alone, and the path runs through that choice (to 7.5 ns), through the select
of the chosen chip's charged count less its held pages, and then through a ripple sum of about
20 cells. The path into the check-bit macro spends 3.7 ns in its last two cells, an
``a221oi_1`` that drives 20 pins and an ``inv_1`` that drives 16, which placement buffers, and
we expect it to close after layout. Chip 3's record unpacker, the worst endpoint outside the
buffer, has +0.44 ns, and chip 2's unpacker, which missed on ``e6cab94``, is not among the 200
worst.

The second attempt shortened the lost-page count without a change of behaviour. For each
chip, the sum with that chip's stranded charge was formed beside the choice, and the choice
then only selected one of five sums (one per chip, and one with no stranded charge). This
costs four more 10-bit sums and no register. The changed ``gld_page_alloc`` was proved
equivalent to the one above at full size by eqy (k-induction, depth 2, all 186 partitions, with
the returned-page macro's outputs as shared free inputs), and every buffer unit test passed on
it. ``make synth`` of the change then gave -0.55 ns with ideal clocks and +1.07 ns for the layout
estimate, with 623,873 cells. The worst path moved into the event table, from the epoch register
through the new entry's timeout choice and the deadline adder into the entry fields (48 levels),
whose RTL was unchanged, and every one of the 200 reported endpoints was there, between -0.44
and -0.55 ns. Since the total negative slack grew from -7.56 ns to -181.5 ns and the estimate fell,
we did not take the change. The miss is listed with -0.55 ns as its best figure.

The lost-page rebuild fix (``626d264``) adds one protected bit to the allocator, which is the
third column. ``make synth`` ran on ``8255e68``, the merged feature, in 10 min 48 s of wall
clock and 401 s of processor time, with two synthesis threads beside other heavy work. It
fails again on the ideal-clock figure, by -0.30 ns. Every protected bit has its three copies,
and synthesis removed none. The 42 negative endpoints fall into three groups.

===============================================  =============================================  ========  ======
Endpoint (ideal clocks, ``8255e68``)             Start                                          Slack     Levels
===============================================  =============================================  ========  ======
Chip 0's hot-pixel CAM entries                   writer 0's fragment entry                      -0.30 ns  42
(``g_chip[0].u_filter.u_cam.entries``),          (``gen_writer[0].u_writer.u_tmr_frag_entry``)
35 endpoints
Lost-page count (``u_page_alloc.u_tmr_loss``),   the allocator's abandon register               -0.14 ns
6 endpoints                                      (``u_page_alloc.u_tmr_abandon``)
Check-bit macro's half select                    writer 2's state (``u_tmr_state``)             -0.06 ns
(``u_check.gen_2048x16.read_half``), 1 endpoint
===============================================  =============================================  ========  ======

The report gives the cells of the 20 worst paths only, all of them into the CAM, so the levels
of the other two groups are not known. The worst path leaves the fragment buffer and ends in
chip 0's hit filter, and its cells carry no names. We read it as running from the writer's
state through ``token_ready`` into the filter, where the stall of the pipeline decides whether
a header passes the CAM, and a header is where the CAM takes its staged entries. That is a
path between two units, which the unit layouts cover only through the 2.5 ns port budgets. It
was not among the 200 worst endpoints on ``f4f7279``, where the lost-page count led with
-0.82 ns. By the layout estimate the worst path now runs from chip 0's quota register into the
lost-page count (+0.89 ns, 40 cells).

The fourth column is the change that gives each writer a two-entry skid buffer with a registered
ready at its token input (architecture, section Fragment buffer). ``make synth`` ran on
``9077917`` in about 10 minutes of wall clock beside the tests of the change. It still fails on
the ideal-clock figure, by -0.06 ns on one endpoint, the check-bit macro's half select, which
is now reached from writer 1's state in 30 levels. As before, the path spends 3.7 ns in its last
two cells, an ``a221oi_1`` that drives 19 pins and an ``inv_1`` that drives 17, which
placement buffers. No CAM entry and no lost-page count is among the 200 worst endpoints. These
reach +0.45 ns and are mostly the event table's entry fields and the descriptor store's bypass
register (+0.04 ns).

The netlist grew by 158,194 cells, although the skid buffers add only 1,160 flops. Synthesis
gave the copies of 538 protected registers gates of their own, against 392 on ``8255e68``, among
them registers of the filters, the parsers, the front ends and the health unit, whose copies
shared their next-state gates there. We read this as synthesis spending the slack that the cut
freed on separate gates for the copies, and have not looked into it further. A first run of the
change, in which the writer still counted the hit map behind the buffer, grew the same way and
missed by -1.53 ns on a path from the buffer's hit map through the population count into
writer 3's link register. The writer therefore counts a record's length and hits as the record
enters the buffer.

Layout
~~~~~~

``make pnr PNR_UNITS="gld_event_core gld_frag_buffer gld_uplink_sched gld_regs"`` laid out
the four units one after another. The fragment buffer stopped in global placement, because its
cells with their padding took 105% of the rows that the 2000 x 1700 um die left outside the
macros and bands, and global placement refused that. ``syn/config.mk`` now gives the buffer a 2200 x 1800 um die,
and ``make pnr PNR_UNITS=gld_frag_buffer`` laid it out on that die, where the same region is
64% full. Slack is in ns after routing, and cells and flops are those of the unit's synthesis.

=====================  ===========  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========
Unit                   Commit       Cells    Flops   Die (um)     Setup   Hold    Setup   Hold    Unrouted  DRC  Copies
                                                                  slow    slow    fast    fast                   apart (um)
=====================  ===========  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========
``gld_event_core``     ``f4f7279``  191,240  19,513  2407 x 2407  +2.424  +0.307  +5.729  +0.212  0         0    7.56
``gld_uplink_sched``   ``f4f7279``  80,912   8,645   1596 x 1596  +4.538  +0.266  +6.299  +0.198  0         0    7.80
``gld_regs``           ``f4f7279``  45,311   6,066   1238 x 1238  +3.812  +0.374  +6.050  +0.202  0         0    14.59
``gld_frag_buffer``    ``f4f7279``  84,708   9,083   2200 x 1800  +2.907  +0.347  +6.003  +0.164  0         0    7.58
``gld_frag_buffer``    ``8255e68``  84,622   9,086   2200 x 1800  +2.992  +0.211  +6.220  +0.116  0         0    7.58
=====================  ===========  =======  ======  ===========  ======  ======  ======  ======  ========  ===  ========

The three units of the first call met every target (exit 0), and the buffer met them in its
own call. Every unit meets both corners with all nets routed and no router DRC violation, every
copy flop lies in a band row of its index, no copies abut, and the routed netlist of every unit
was proved equivalent to its RTL (exit 0, the buffer's seven macros compared at their pins).
Each unit met the clock alone in synthesis too, with ideal clocks and by the layout estimate
(event core +0.55 ns and +0.98 ns, buffer +0.59 ns and +0.08 ns, uplink scheduler +1.25 ns and
+0.16 ns, registers +0.52 ns and +2.06 ns).

The units grew with the second uplink. The uplink scheduler has about 2.6 times the cells of
``8261274`` (30,737) and the buffer about 9,300 cells more than on ``e6cab94`` (75,424). The
worst setup path of the routed buffer runs from data macro 0 to reader 0's read word
(+2.91 ns), so the path into the check-bit macro that missed in the full-size synthesis meets
after layout. Fast-corner hold of the buffer (+0.164 ns) and of the uplink scheduler
(+0.198 ns) is again below the 0.2 ns that the hold repair aims at, but not negative.

The lost-page rebuild fix (``626d264``) came after these runs and added one protected bit to
the page allocator, the only change of RTL up to ``8255e68``. We laid the buffer out again on
``8255e68`` with ``make pnr PNR_UNITS=gld_frag_buffer``, three cores for the layout and three
threads a tool, and it met every target (exit 0). The run took 10 minutes 14 s of wall clock
and 470 s of processor time, with a load average of 10 to 60 on the 8 cores. The unit's
synthesis has 86 cells fewer than on ``f4f7279`` and three flops more, the copies of the new
bit, and it met the clock with +0.54 ns with ideal clocks and +0.33 ns by the layout
estimate. All 1,992 protected bits were placed with three copies, none outside its band and
none abutting. The closest two copies of one bit are again 7.58 um apart (reader 1's release
pointer). The routed netlist was proved equivalent to its RTL (exit 0, seven macros compared
at their pins).

The worst setup path still runs from a data macro to reader 0's read word (+2.99 ns). The
fast-corner hold slack fell from +0.164 ns to +0.116 ns, on the path from writer 0's write
data register into the data input of data macro 1, whose hold time is 0.36 ns. It is further
below the 0.2 ns that the hold repair aims at, but not negative. Global placement ended with
an overflow of 0.108 against its goal of 0.10 in this run and on ``f4f7279`` (0.108), because
the cells need a density of 0.66 (0.64 on ``f4f7279``) in the rows that the macros leave open
and ``syn/config.mk`` asks for 0.55. Detailed placement then legalized every cell in both
runs.

Equivalence
~~~~~~~~~~~

``make equiv`` ran on ``f4f7279`` with ``JOBS=1`` and one thread a tool, in 84 minutes of
wall clock. ``EQUIV_PARTS`` was given on the command line with the same twelve parts, the
changed ones first. Eleven of the twelve parts were proved. The event core was
not decided. After 1,800 s, the checker's wall-clock budget that the equivalence hook sets,
the check ended without an answer (exit 2) with 344 compare points still open, so the target
failed. The routed event core of ``make pnr``, checked with two threads, was proved in about 15
minutes of the same budget. ``make equiv-part PART=gld_event_core`` with
two threads then proved the event core (exit 0) in 1,037 s, of which the check took about
8 minutes, so every part of the design is proved on ``f4f7279``, though not in one call of
``make equiv``.

After the lost-page rebuild fix, ``make equiv-part PART=gld_frag_buffer`` with three threads
proved the buffer again on ``8255e68`` (exit 0) in 177 s of wall clock and 120 s of processor
time, of which the check took 112 s. The other parts' RTL did not change with the fix, and they
were not run again.

==========================================  ==========================================  ========
Part (``make equiv``, ``f4f7279``)          Result                                      Time
==========================================  ==========================================  ========
``gld_top`` with 17 instances as boxes      equivalent, exit 0                          21 s
``gld_uplink_sched``                        equivalent, exit 0                          255 s
``gld_regs``                                equivalent, exit 0                          156 s
``gld_frag_buffer``                         equivalent, exit 0, seven macros as boxes   519 s
``gld_event_core``                          not decided, exit 2, budget exhausted       2,842 s
``gld_event_core`` (``make equiv-part``)    equivalent, exit 0, two threads             1,037 s
``gld_frag_buffer`` (``8255e68``)           equivalent, exit 0, seven macros as boxes   177 s
                                            (``make equiv-part``, three threads)
``gld_link_frontend``                       equivalent, exit 0                          13 s
``gld_frag_parser``                         equivalent, exit 0, any value at x          96 s
``gld_trigger_throttle``                    equivalent, exit 0                          3 s
``gld_hit_filter``, ``Chip`` 0              equivalent, exit 0                          340 s
``gld_hit_filter``, ``Chip`` 1              equivalent, exit 0                          324 s
``gld_hit_filter``, ``Chip`` 2              equivalent, exit 0                          281 s
``gld_hit_filter``, ``Chip`` 3              equivalent, exit 0                          203 s
==========================================  ==========================================  ========

``make equiv JOBS=2`` then ran on ``8255e68``, the merged feature with the lost-page rebuild
fix, with one thread a tool and the parts in the Makefile's order. All twelve parts were
proved in this one call (exit 0), the event core included, so no separate run of the event
core was needed. The target took 34 min 33 s of wall clock and 1,149 s of processor time on
8 cores shared with other runs (load average 37 to 65 where we looked). The event core's
synthesis took about 7 minutes and its check about 26 minutes, close to the checker's budget
of 1,800 s, so it can still run out of time on a busier machine.

==========================================  ==========================================  ========
Part (``make equiv``, ``8255e68``)          Result                                      Time
==========================================  ==========================================  ========
``gld_link_frontend``                       equivalent, exit 0                          8 s
``gld_frag_parser``                         equivalent, exit 0, any value at x          75 s
``gld_event_core``                          equivalent, exit 0                          2,002 s
``gld_uplink_sched``                        equivalent, exit 0                          314 s
``gld_regs``                                equivalent, exit 0                          306 s
``gld_frag_buffer``                         equivalent, exit 0, seven macros as boxes   486 s
``gld_trigger_throttle``                    equivalent, exit 0                          4 s
``gld_hit_filter``, ``Chip`` 0              equivalent, exit 0                          222 s
``gld_hit_filter``, ``Chip`` 1              equivalent, exit 0                          226 s
``gld_hit_filter``, ``Chip`` 2              equivalent, exit 0                          229 s
``gld_hit_filter``, ``Chip`` 3              equivalent, exit 0                          211 s
``gld_top`` with 17 instances as boxes      equivalent, exit 0                          13 s
==========================================  ==========================================  ========

Gate-level test
~~~~~~~~~~~~~~~

The gate-level known-value check now takes ``up_valid`` of both uplinks. Before, its port was
one bit wide and the bind kept only uplink 0. In a short stand-alone run of the check with
``up_valid`` of uplink 1 at x, it reported the edge and failed. The upsets that named the reader
and the uplink queues moved into their generate blocks (``gen_reader[0]``, ``g_uplink[0]``),
and two were added, on the job count of uplink 1 and on the page walk of reader 1. The event of
``gld_top_single_event`` goes to uplink 0, which sends its 24 words on edges 97 to 120 of the
upset count, so the upset of uplink 0's command queue moved from edge 125 to 110. ``make gls``
ran on ``6930b8e``, whose RTL is that of ``f4f7279``, with the netlist of ``make synth`` above.

==========================================  ==========================================
Figure (``make gls``)                       Result
==========================================  ==========================================
``gld_top_single_event``, seed 1            passed (589 cycles, one event)
Control outputs after reset                 known on all 582 edges checked
Copy upsets                                 10 planned, 10 stored, 10 repaired
SRAM errors                                 2 planned, 2 made, 2 read, none overwritten
Error counts at the end                     ``ECC_CORRECTED`` 1, ``ECC_UNCORRECTABLE`` 1
==========================================  ==========================================

Uplink 1 and reader 1 carry nothing in this test. Their upsets show that an idle copy is
rewritten, and the test's counters show that uplink 1 sent nothing.

The gate-level test now runs ``gld_top_gls_two_uplinks``, which sets the even map
(``0xAAAA``) and sends six triggers 200 cycles apart, except that the third and fourth come
two cycles apart. Three events go to each uplink, both uplinks send at once between edges 534
and 555, and both uplinks' words are checked against the reference model as in every
top-level test. The test prints the edges on which each event was sent, and the upset edges
of ``GLS_UPSETS`` are placed in those windows. Eight of the 17 upsets hit uplink 1 or reader 1
while that uplink sends or that reader reads: the page walk, the prefetch control and the
fetch word of reader 1, and the job count, both queues and the formatter's data and word count
of uplink 1. The five SRAM errors land on words that each name their reader, two read by
reader 0 and three by reader 1, and two of them (words 73 and 112, one per reader) are read
while both uplinks send.

The test passed at the RTL in the simulator (``make test``) before the gate-level run, and
under Verilator (``make verilate-test``) after it, because the Verilator build took 1 h 48 min
with one job on the loaded machine. Verilator draws other random numbers for the same seed, so
its events had other sizes and other send windows (uplink 1 from edge 307 to 339, for example).
The upset edges therefore fit the simulator's run with seed 1 only. ``make gls`` ran on
``0f27471``, whose RTL is that of
``8255e68``, with the netlist of ``make synth`` above, in 71 s of wall clock and 33 s of
processor time.

==========================================  ==========================================
Figure (``make gls``, ``0f27471``)          Result
==========================================  ==========================================
``gld_top_gls_two_uplinks``, seed 1         passed (1,425 cycles, three events on each
                                            uplink, 107 and 93 words)
Control outputs after reset                 known on all 1,418 edges checked
Copy upsets                                 17 planned, 17 stored, 17 repaired
SRAM errors                                 5 planned, 5 made, 5 read, none overwritten,
                                            each by the reader named for it (2 by reader
                                            0, 3 by reader 1)
Error counts at the end                     ``ECC_CORRECTED`` 3, ``ECC_UNCORRECTABLE`` 2
==========================================  ==========================================

On the same netlist, ``gld_top_single_event`` with the ten upsets and two SRAM errors of the
previous table still passed (10 stored and repaired, 2 errors read, control outputs known on
all 582 edges). From ``144a798`` to ``c1e35b9`` the testbench did not build against the
netlist, because a cover point read ``dut.uplink_counts``, which the netlist lacks. Both runs
above build with that fix.


Unit boundaries
---------------

The layouts of the units meet their port budgets, but nothing bounds a path that starts in one
unit and ends in another. Full-size synthesis found such a path: a writer formed its
``token_ready`` from its own state in the same cycle, and the hit filter's second stage advanced
on it, so one path ran through the logic of both units. We therefore keep one rule at every
valid/ready and request/answer crossing of ``gld_top``. In each direction the signal either
leaves a register of the sending unit or goes straight into a register of the receiving unit,
so neither unit's logic waits on the other's in the same cycle.

A signal counts as leaving a register when it is the vote of a protected register, the head of a
FIFO (its read select) or a flag decoded from one register, such as a FIFO's count compared
with full. Signals without a handshake (link status, health, occupancy, ``busy`` and the counter
pulses) are not listed, and neither are the crossings inside the fragment buffer and the event
core, for example between a writer and the page allocator. The table was drawn up by reading
the port logic of both sides of each crossing. The 200 worst endpoints of ``make synth`` on
``1d82988``, before the changes below, hold three paths between units. Two of them cross
boundaries that the table marks as fixed: writer 0's entry into chip 0's CAM entries through
``token_ready`` (-0.30 ns), and the event table's entry states into the scheduler's job slots
through the release handshake (+0.28 ns). The third runs from the parser's bind FIFO into the
matcher's first stage (+0.19 ns). It leaves the parser's registers directly, which the rule
allows, and it remains.

==================  ==================  ==================  ==============================  ============================  ======================
Crossing            From                To                  Signals                         Register                      Result
==================  ==================  ==================  ==============================  ============================  ======================
Blocks              link front end      parser              ``block_valid``, ``block``      front end's block register    registered
Bind request        parser              event core          ``bind_req_valid``,             parser's bind FIFO            registered
                                        (matcher)           ``bind_req``
Bind ready          event core          parser              ``bind_req_ready``              matcher's skid registers      fixed, was the
                    (matcher)                                                                                             round-robin grant
Bind answer         event core          hit filter          ``bind_rsp_valid``,             matcher's answer registers    registered
                    (matcher)                               ``bind_rsp``
Tokens              parser              hit filter          ``token_valid``, ``token``      unpacker's token register     registered
Filtered tokens     hit filter          writer              ``out_valid``, ``out_token``    filter's output register      registered
Token ready         writer              hit filter          ``token_ready``                 writer's registered ready at  fixed, was formed from
                                                                                            its token input               the writer's state
Truncation request  writer              event core (table)  ``writer_active``,              writer's fragment registers   registered
                                                            ``writer_entry``
Truncation order    event core (table)  writer              ``writer_truncate``             table's truncation register   fixed, was formed from
                                                                                                                          the writer's entry
Done                fragment buffer     event core (table)  ``done_valid``, ``done``        descriptor store's done       registered
                                                                                            register
Release             event core (table)  uplink scheduler    ``release_valid``,              scheduler's release copy      fixed, was used by the
                                                            ``release_event``                                             scheduler's logic
Release ready       uplink scheduler    event core (table)  ``release_ready``               scheduler's accept register   fixed, was formed from
                                                                                                                          the offer
Descriptor request  uplink scheduler    fragment buffer     ``desc_req_valid``,             scheduler's request register  fixed, was the
                                                            ``desc_req``                                                  uplinks' round robin
Descriptor answer   fragment buffer     uplink scheduler    ``desc_rsp_valid``,             descriptor store's response   registered
                                                            ``desc_rsp``,                   registers
                                                            ``desc_rsp_corrupt``
Read command        uplink scheduler    fragment buffer     ``read_cmd_valid``,             scheduler's command FIFO      registered
                                        (reader)            ``read_cmd``
Read command ready  fragment buffer     uplink scheduler    ``read_cmd_ready``              reader's command skid         fixed, was the link
                    (reader)                                                                register                      port's grant
Payload             fragment buffer     uplink scheduler    ``read_valid``, ``read_data``,  reader's prefetch FIFOs       registered
                    (reader)                                ``read_corrupt``
Payload ready       uplink scheduler    fragment buffer     ``read_ready``                  scheduler's payload FIFO      registered
                                        (reader)
Readback            parser              uplink scheduler    ``readback_valid``,             parser's readback register    registered
                                                            ``readback``
CAM read index      registers           hit filter          ``cam_read_index``              CAM's read register           registered
CAM read entry      hit filter          registers           ``cam_read_entry``              CAM's read register           fixed, was the CAM's
                                                                                                                          read mux
CAM load            registers           hit filter          ``cam_load_valid``,             registers' staging registers  registered
                                                            ``cam_load``,
                                                            ``commit_pending``
Commit request      registers           event core (table)  ``commit_request``              registers' pulse register     registered
Commit epoch        event core (table)  registers           ``epoch``                       table's epoch register        registered
Old epoch open      event core (table)  registers           ``old_epoch_open``              table's old-epoch register    fixed, was decoded
                                                                                                                          from the entry bits
Epoch busy          uplink scheduler    registers           ``sched_epoch_busy``            scheduler's epoch counts      registered
Error injection     registers           fragment buffer     ``ecc_inject``,                 registers' inject and write   registered
                                                            ``ecc_inject_written``          registers
Injection taken     fragment buffer     registers           ``ecc_inject_taken``            buffer's take register        fixed, was formed from
                                                                                                                          the arbiter's write
Rebuild request     registers           fragment buffer     ``reclaim``                     registers' control register   registered
Rebuild report      fragment buffer     registers           ``ecc_report``                  buffer's report register      registered
Trigger             top level           event core,         ``trigger_valid``, ``trigger``  top level's trigger register  registered
                                        throttle
Reset               reset synchronizer  every unit          ``core_rst_n``                  vote of the three chains'     registered
                                                                                            last flops
==================  ==================  ==================  ==============================  ============================  ======================

Six of the crossings that passed through both units are now registered, and none of them
changes what the ports show beyond the latencies given below.

* The matcher keeps a skid register per chip. A parser's request goes straight to the round
  robin, and one that loses waits in the skid register, whose empty flag is the ready. A
  request is granted on the same edge as before, and the parser's queue frees its head when the
  skid register takes it. The unit testbench of the event core now starts its model of a header
  at the matcher's grant rather than at the port handshake, because the two no longer coincide.
* The fragment reader keeps a command skid register in the same way. A command goes to the
  walker when the link port grants its head page and waits in the register otherwise, so no
  cycle is added.
* The uplink scheduler works on a registered copy of the table's offer and answers with a
  registered ready on the edge after its accept. The table holds its offer until it sees the
  ready, so the copy always matches the offer. An event enters its epoch count with the
  handshake, while the table counts it as open until then, so the commit always finds it in
  one of the two. This adds one cycle from the offer to the first descriptor request, and an uplink
  takes an event at most every third cycle instead of every cycle.
* The scheduler sends its descriptor requests from a register, so an answer comes three
  cycles after the request is chosen instead of two.
* The event table keeps the truncation order in a register, loaded from the writer's entry and
  the next values of the expired bits and of the chip's health. When a writer opens a fragment,
  the register holds the order for the previous entry for one more cycle, and the writer
  ignores the order in its first open cycle. A deadline therefore reaches the writer on the same
  edge as before, and a silent chip's close keeps its timing. A set ``FORCE_QUARANTINE`` bit
  now reaches the order with the chip's move to quarantined, one cycle later than before. The
  specification counts the truncation bound from the first cycle of the order and sets no
  latency from the control write to the order, so the bound still holds.
* The table also stores ``old_epoch_open`` in a register loaded from the next values of the
  entry bits and of the epoch. The register file sees the same value on the same edge as
  before.

Together the scheduler's two registers add two cycles from a complete event to its job for an
event with descriptors to read, and one for an event without. The specification allows 32
cycles from the last trailer to the first uplink word and 16 from the deadline. The scheduler's
unit testbench holds the time from ``release_valid`` to the first word to a budget of the
pipeline, which grew by the same two cycles.

The buffer's unit testbench checks the five-cycle case of a truncated writer only while every
write of that writer is granted. With the changed read traffic, ``gld_frag_buffer_truncate_bound``
met a truncation in which writer 0's link entry was refused for three cycles by the other
writers' link entries, and its done came after six cycles. The check now also leaves out a
writer whose link write was refused, because that write was not granted either.

Every unit test of the event core, the fragment buffer and the uplink scheduler passed with
``make test`` (132 runs, of which the scheduler's 31 and the truncation bound's 3 ran again on
``f970544``, and the rest ran before the last comment and line-wrap edits of the matcher and the
scheduler). Of the top-level tests, 39 that cross these units passed on ``f970544`` in 79 runs,
among them the latency, silent chip, backlog, two-uplink random and upset tests. They measured
at most 28 cycles from the last trailer to the first uplink word (21 to 26 before), 8 cycles
from the deadline to a silent chip's close (6 before), and 100% payload with backlog on each
uplink.

Two more crossings are registered since, and neither changes what the APB port shows.

* The registers send the CAM index straight from ``paddr`` in the setup phase, and each CAM
  registers its read. The CAM looks the entry up as it will stand after the edge, with a load
  taking the place of the pending writes, so the access phase reads the same word as before and
  the transfer still completes without a wait state. The path now runs from ``paddr`` through
  the CAM's read mux into its read register, and from that register through the staging
  overlay and the read mux to ``prdata``.
* The buffer reports a take from a protected register, and ``ARMED`` clears one edge later than
  before. While the report is up, the buffer treats the request as spent, and a read of
  ``ECC_INJECT`` shows ``ARMED`` clear. A protected register in the registers marks the cycle
  after a write of ``ECC_INJECT`` and goes to the buffer as ``ecc_inject_written``. In that
  cycle the report belongs to the old request, so the registers ignore it and the buffer keeps
  the new one armed. The flip goes into the first full buffer word stored on or after the edge
  after the write, and a write on the edge of a take still wins.

The unit testbenches of the registers, the hit filter and the buffer model the registered CAM
read and take. The registers' testbench also reads ``ECC_INJECT`` in the cycle after a take.

The last two, the truncation order and ``old_epoch_open``, are registered in the event table
from the next values of the expired bits, the health unit's next exclusion and the entry bits,
so they reach the writers and the registers on the same edges as before. A forced quarantine
(``FORCE_QUARANTINE``) now reaches a writer one cycle later, together with the move to
quarantined, which the specification's truncation bound allows because it counts from the
first cycle of the order. No crossing of the table above passes through both units now.

The two registers of the event table were checked on ``00778fd``. The event core's unit tests
(42 runs) and 24 runs of ``make test`` on the buffer's truncation tests and on the top-level
silent chip, commit, quarantine, tag wrap, random traffic and upset tests passed, and so did the
five event table proofs of ``make formal``. ``gld_top_upset_sweep`` hit all 670 protected
registers. Synthesis was not run with them, so the figures below do not include them.

``make synth`` on ``f970544``, with the first four fixes above but without the registered ready
at the writer's token input, gave the figures below beside those of ``1d82988``. It ran with one
thread on a shared machine.

==========================================  ================  ================  =======
Figure (``make synth``, full size, slow)    ``1d82988``       ``f970544``       Target
==========================================  ================  ================  =======
Cells                                       624,858           632,355
Registers (flip-flops)                      73,536            74,412
Protected bits, each in three copies        17,409            17,701            all
Worst setup slack, layout estimate          +0.89 ns          +1.05 ns          >= 0
Worst setup slack, ideal clocks             -0.30 ns          -0.10 ns          >= 0
Total negative slack, ideal clocks          -8.13 ns          -3.47 ns
==========================================  ================  ================  =======

The ideal-clock figure still misses the clock, so the target fails. Its worst path now stays
inside writer 0, 38 cells from its length register to its page chain's link register
(-0.10 ns). Writer 0's entry into chip 0's CAM entries follows at -0.05 ns, the crossing that
the writer's registered ready removes. No endpoint of the event core or the uplink scheduler
is among the 200 worst, where the release handshake gave +0.28 ns before. By the layout
estimate the worst path runs from the returned-page FIFO's macro into the buffer's error report
register (+1.05 ns).

Figures with every boundary registered
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two more groups were fixed in the RTL before the figures below. The returned-page FIFO's
decode comes straight from its macro (6.4 ns at the slow corner), so the error report now adds
its corrected and uncorrectable flags last, as a choice between two sums formed from the other
arrays, and the report is the same function as before. The monitoring class offers its packet
from a register, loaded from the round robin only while empty, so the formatters' pick and the
queues' pop no longer meet in one cycle (their path missed by -0.81 ns in one synthesis run).
A readback keeps its place in its chip's queue of four until its packet is taken, as the
specification requires, and a status record waiting in the offer register is refreshed in
place at a period end. A monitoring packet therefore appears one cycle later on a quiet uplink.
Runs of ``make synth`` between these changes moved the worst ideal-clock path from unit to unit
and by up to a nanosecond with small changes elsewhere. Synthesis notes that it trades the slack
that its layout estimate shows for area, which we take to be the reason, though we did not
check it.

``make synth``, ``make equiv``, ``make pnr`` of the five units whose RTL changed, and ``make
gls`` ran on ``73a5869``, whose RTL is that of main. Synthesis took 12 min 51 s of wall clock
beside the other runs, the twelve equivalence parts ran with four jobs and one thread a tool,
and each layout with two cores.

==========================================  ================  ================  =======
Figure (``make synth``, full size, slow)    ``1d82988``       ``73a5869``       Target
==========================================  ================  ================  =======
Cells                                       624,858           757,493
Registers (flip-flops)                      73,536            75,749
Protected bits, each in three copies        17,409            17,888            all
Worst setup slack, layout estimate          +0.89 ns          +1.58 ns          >= 0
Worst setup slack, ideal clocks             -0.30 ns          +0.26 ns          >= 0
Total negative slack, ideal clocks          -8.13 ns          0
==========================================  ================  ================  =======

The worst ideal-clock path now runs inside uplink 1's formatter, from its class arbiter into its
CRC state (+0.26 ns), and the next from ``pstrb`` into the shadow configuration (+0.31 ns).
The netlist has about 133,000 cells more than on ``1d82988``, of which the new registers are a
small part. Synthesis gave 541 protected registers' copies gates of their own where it gave 392
before, in the filters, parsers, front ends and health unit, and the four skid buffers and the
offer register add their copies.

All twelve parts of ``make equiv`` were proved (exit 0), the event core in 1,280 s, the
fragment buffer in 602 s and the uplink scheduler in 391 s.

=====================  ==========  ==========  ==========  ==========  ==============  =========
``make pnr``           Setup slow  Hold slow   Setup fast  Hold fast   Closest copies  Equivalent
=====================  ==========  ==========  ==========  ==========  ==============  =========
``gld_frag_buffer``    +2.871 ns   +0.164 ns   +7.105 ns   +0.146 ns   7.56 um         exit 0
``gld_uplink_sched``   +5.083 ns   +0.326 ns   +6.651 ns   +0.198 ns   7.70 um         exit 0
``gld_regs``           +3.856 ns   +0.353 ns   +6.021 ns   +0.201 ns   14.59 um        exit 0
``gld_hit_filter``     +5.310 ns   +0.301 ns   +8.176 ns   +0.198 ns   14.59 um        exit 0
``gld_event_core``     +2.871 ns   +0.128 ns   +6.285 ns   +0.211 ns   7.56 um         exit 0
=====================  ==========  ==========  ==========  ==========  ==============  =========

Every layout routed every net with no router DRC violation, and no copy of a protected bit lies
outside its band or abuts another copy of the same bit.

``make gls`` passed on the netlist of ``73a5869``: 17 of 17 copy upsets stored and repaired,
five SRAM errors each read by the reader planned for it, and both uplinks' control outputs
known on all 1,418 edges after reset. The test's events now leave three edges later than
before on each uplink (uplink 0 from edge 108, 516 and 710, uplink 1 from 311, 537 and 912),
and every upset timed into an uplink's window still falls inside it.

Partial last word in the descriptor
-----------------------------------

Each fragment's partial last buffer word now travels in its descriptor, the reader reads only
full buffer words, and the formatter starts an event once its reader has made one read of it.
Four full-size synthesis runs led to the RTL below, and each moved its worst ideal-clock path
to a part that the change had not touched. The descriptor store's response first waited for the
(141,132) decoder's double-error flag (-0.22 ns); it now stores the corrected word and clears it
with the registered corrupt mark. The table's head after a rejected trigger built the L1 ID after
the newest trigger as one 32-bit increment (-0.01 ns to -0.39 ns between runs); it now adds two
16-bit halves with the carry from a protected register. The page allocator's read-ahead counted
on a grant's pop behind the writers' spare-page requests (-1.44 ns); it now counts on it only
when no requesting chip holds a returned spare in its slot. Last, the walker took the head page's
shape from the command's length with an adder behind the scheduler's command queue, and a page's
emptiness reached the abandon request through the walker's entry multiplexer, a path that never
carries a value (-1.21 ns). The scheduler now works out the shape when it answers the
descriptor, and the walker's push reads its own registers only.

``make synth`` ran on ``e4b552a``, ``make pnr`` of the fragment buffer on ``ba90852`` and of the
uplink scheduler on ``e4b552a``, whose RTL is that of the buffer's layout, and of the event core
and the fragment parser on ``bd811de``, whose RTL of those units is unchanged since. ``make
equiv-part PART=gld_top_glue`` ran on ``566d7aa``. Each layout ran with three or four cores
beside other runs.

==========================================  ================  =======
Figure (``make synth``, full size, slow)    ``e4b552a``       Target
==========================================  ================  =======
Cells                                       797,762
Registers (flip-flops)                      81,620
Protected bits, each in three copies        18,309            all
Worst setup slack, layout estimate          +0.61 ns          >= 0
Worst setup slack, ideal clocks             +0.25 ns          >= 0
Total negative slack, ideal clocks          0                 0
==========================================  ================  =======

The worst ideal-clock path runs from writer 0's state into the check macro's half select
(+0.25 ns), and the next into the allocator's fresh-page count (+0.45 ns). The earlier runs
show that small changes elsewhere move these figures by up to a nanosecond, so the margin is
thin.

=====================  ==========  ==========  ==========  ==========  ==============  =========
``make pnr``           Setup slow  Hold slow   Setup fast  Hold fast   Closest copies  Equivalent
=====================  ==========  ==========  ==========  ==========  ==============  =========
``gld_frag_buffer``    +2.777 ns   +0.149 ns   +7.123 ns   +0.073 ns   9.22 um         exit 0
``gld_uplink_sched``   +4.843 ns   +0.283 ns   +6.576 ns   +0.191 ns   9.80 um         exit 0
``gld_event_core``     +2.460 ns   +0.350 ns   +5.779 ns   +0.209 ns   7.56 um         exit 0
``gld_frag_parser``    +6.387 ns   +0.287 ns   +8.518 ns   +0.185 ns   8.09 um         exit 0
=====================  ==========  ==========  ==========  ==========  ==============  =========

The fragment buffer holds ten macros now (the descriptors take four 256x32 and one 256x16) and
is laid out on a die of 2,460 x 2,160 um. Its fast-corner hold of +0.073 ns is into the data pins
of its SRAM macros, below the 0.2 ns that the hold repair aims at but not negative. Every layout
routed every net with no router DRC violation, and no copy of a protected bit lies outside its
band or abuts another copy of the same bit. The top level with the units as boxes was proved
equivalent (exit 0).

Full buffer words for ECC_INJECT
--------------------------------

A flip from ``ECC_INJECT`` went into the first word written while armed, which could be a
fragment's partial last word, and such a word is never read. Each write now carries a full flag
beside its address in the record packer's protected write queue, set for a word that filled and
for a flush that reached its fourth lane, and the arbiter hands it on with the writer's address.
The buffer takes the request and flips check bits only on a full write. The flag adds 8 protected
bits (two queue slots in each of four writers).

``make synth`` and ``make pnr PNR_UNITS=gld_frag_buffer`` ran on ``5668001``, with four threads
beside other runs. ``92ec3ac`` changes only a comment, and its full-size and unit netlists are the
same as those of ``5668001``. ``make gls``, ``make equiv-part PART=gld_frag_buffer`` and ``make
equiv-part PART=gld_top_glue`` passed on both.

==========================================  ================  ================  =======
Figure (``make synth``, full size, slow)    ``e4b552a``       ``5668001``       Target
==========================================  ================  ================  =======
Cells                                       797,762           805,311
Registers (flip-flops)                      81,620            81,644
Protected bits, each in three copies        18,309            18,317            all
Worst setup slack, layout estimate          +0.61 ns          +0.74 ns          >= 0
Worst setup slack, ideal clocks             +0.25 ns          -0.27 ns          >= 0
Total negative slack, ideal clocks          0                 -1.91 ns          0
==========================================  ================  ================  =======

The ideal-clock miss is not on the changed logic. The worst path starts at the returned-page
FIFO's macro output, which arrives at 6.44 ns, and runs through its decode and eight more gates
into bit 2 of the error report's uncorrectable count (-0.27 ns, bit 1 at -0.23 ns). The next runs
from the allocator's prefetch control into its fresh-page count (-0.13 ns). On ``e4b552a`` the
same report path had +0.65 ns, where synthesis kept the FIFO's flag as a late select between two
sums. Two attempts in the synthesis-only branch of the constraints did not mend it. A 0.3 ns setup
margin on the whole clock gave -2.15 ns at 12.5 ns, with the worst path moved to a record
unpacker, and a 0.5 ns margin on the report and fresh-count registers alone gave -0.47 ns, with
the fresh-page count built as a ripple incrementer. Both were taken back.

=====================  ==========  ==========  ==========  ==========  ==============  =========
``make pnr``           Setup slow  Hold slow   Setup fast  Hold fast   Closest copies  Equivalent
=====================  ==========  ==========  ==========  ==========  ==============  =========
``gld_frag_buffer``    +2.716 ns   +0.190 ns   +7.067 ns   +0.103 ns   9.22 um         exit 0
=====================  ==========  ==========  ==========  ==========  ==============  =========

The buffer routed all 112,780 nets with no router DRC violation, its worst output hold at the
fast corner is +0.462 ns, and its unit synthesis gives 104,959 cells and 11,326 registers. The
fast-corner hold of +0.103 ns runs from writer 1's data register into a data macro's input. The
gate-level test passed with 17 of 17 copy upsets repaired and five SRAM errors in full words,
each read by its planned reader.

Deadline store in the event table
---------------------------------

With the fragment buffer's paths set aside, the thinnest paths of the full-size synthesis ran
from the table's epoch register into the deadline bits of the entry fields. A new entry's
deadline (the time counter plus its epoch's timeout, less one) was formed in the cycle of the
accept and written into the entry on the same edge. The path ran from the epoch register
through the choice of the new entry's epoch and of its timeout, through the 17-bit adder, and
then fanned out to the three copies of all 64 entries, about 40 levels in all. Synthesis of
``bfe19e9`` with the arguments of ``make synth`` put 169 such endpoints between +0.07 ns and
+0.17 ns, bits 15 and 16 of the fields, and the earlier runs moved such margins by up to a
nanosecond.

The table now writes the new deadline into a protected store register (a valid bit, the
entry and the 17-bit deadline, 24 bits) instead of into the entry. On the next edge the entry's
deadline loads from the store. The deadline is now a protected register of its own beside the
other fields. In the cycle between, the entry's compare uses one compare of the store against the
time counter, and the merge's bind lookup reads the store's deadline when it looks at that
entry. The deadline that every compare sees is therefore the same on every cycle as before, and
nothing changes at the ports. The epoch choice and the adder now end at the store's three flops.
The fanout to the entries starts at a register.

By our reading of the matcher, it cannot look up an entry in the cycle after its allocation,
because its tag extension needs the accept one cycle before its compare, so the lookup's read of
the store is not reached from the top level. We kept it so that the table stays correct for any
lookup on its own ports.

==================================  ==================  ==================
Event-core endpoint (ideal clocks)  ``bfe19e9``         ``14d247b``
==================================  ==================  ==================
Worst                               +0.07 ns, entry     +1.22 ns, deadline
                                    fields from the     store from the
                                    epoch register      epoch register
Matcher's first stage               +0.87 ns            +1.52 ns
Health's tag offset                 +1.43 ns            +1.67 ns
Entry fields and entry deadlines    +0.07 ns            above +5.1 ns
==================================  ==================  ==================

These figures are of the full-size design at the slow corner. They come from the synthesis script
with the arguments of ``make synth`` and one more report of the 3,000 worst endpoints into the
event core. The run's other reports equal those of ``make synth`` on the same commit.
``make synth`` on ``14d247b`` still fails on the fragment buffer, by -0.94 ns from writer 1's
state into the allocator's fresh-page count, and no event-core endpoint is among its 200 worst,
which reach +1.30 ns. It gives 818,963 cells, 81,716 registers, +1.07 ns by the layout estimate
and 18,341 protected bits, each with its three copies. The unit synthesis of the event core gives
207,102 cells against 194,015 before and +0.75 ns with ideal clocks (the matcher's first stage
from the ``bind_req_valid`` port, which has the 2.5 ns budget). The store is +2.16 ns there. Of
the additional cells, the 72 flops of the store and the per-entry select are a small part.
Synthesis also gave the copies of more entry fields and deadlines gates of their own (744 bits
against 434).

We also tried to add both epochs' timeouts and pick the sum after the adders. Synthesis shared
the two adders and put the epoch choice back in front of one. In a synthesis of the table
alone the path from ``commit_request`` ran through the choice into the adder, so we took that
back. It was never committed.

The store adds the assertions ``store_entry_a``, ``store_written_a``, ``store_landed_a`` and
``deadline_seen_a`` to the table. The deadline proofs of the formal set now check the deadline
as the compare sees it, with the store standing in for the new entry. ``event_deadline``,
``event_deadline_entries4``, ``event_order``, ``event_order_entries4`` and
``event_wrap_entries4`` pass. Leaving out the compare's read of the store fails
``event_deadline_entries4`` at step 4. We also ran a bounded check, not kept in the
repository, that places the table of ``bfe19e9`` and the new one on the same free inputs with
four entries and timeouts below 6. All their outputs were equal through step 8 from reset, and
the check was stopped during step 9. Leaving out the lookup's read of the store made them
differ at step 3. The same fault passed the six event unit tests that we ran on it
(``gld_event_deadline``, ``gld_event_random``, ``gld_event_merge``, ``gld_event_truncate`` and
the two ``_sva`` runs), as expected from the matcher's timing above.

=====================  ==========  ==========  ==========  ==========  ==============  =========
``make pnr``           Setup slow  Hold slow   Setup fast  Hold fast   Closest copies  Equivalent
=====================  ==========  ==========  ==========  ==========  ==============  =========
``gld_event_core``     +2.503 ns   +0.330 ns   +6.069 ns   +0.202 ns   7.56 um         exit 0
=====================  ==========  ==========  ==========  ==========  ==============  =========

The layout ran on ``14d247b`` with three cores and routed all 213,498 signal nets with no router
DRC violation. No copy of a protected bit lies outside its band or abuts another copy of the
same bit.
``make equiv-part PART=gld_event_core`` proved the unit on ``14d247b`` (exit 0) in 367 s with
three threads. ``make test`` passed 383 of 383 runs on the same RTL (three jobs).

Not run
-------

* Layout of the link front end, the fragment parser and the hit filter with the second uplink,
  because their own sources did not change (the package gained the uplink types and the
  configuration field ``uplink_map``).
* A full-size synthesis of the proposed change to the lost-page count, and the buffer's tests
  on it.
* Layout of the uplink scheduler after ``8261274``, because its RTL did not change, and of the
  units that only gained the constant bit of the count struct on ``e6cab94``.
* Layout of the link front end, the fragment parser, the hit filter and the event core on the
  error correction commits, because their RTL did not change.
* The error correction tests of the test list at gate level. Only ``gld_top_gls_two_uplinks``
  runs on the netlist, with three single and two double errors in buffer words. No error was
  put into the link table, the returned-page FIFO or the descriptors at gate level.
* Layout of the fragment buffer with the rebuild fix (``626d264``). Its last layout above is
  that of ``f4f7279``.
* The top level as one layout, and the paths between units after layout.
* Layout of ``gld_trigger_throttle`` alone.
* Gate-level runs of the other top-level tests, and of the routed netlists.
* DRC and LVS of the merged GDS with the kit's sign-off rule decks. Only the router's DRC was
  read.
* Timing at the typical corner.
* Layout of the link front end and the fragment parser with the registered unit boundaries,
  because their RTL did not change. Their last layouts are those of ``9ad6fb2``.
* The readers' SRAM windows in the gate-level test after the boundary registers. The uplink
  windows were printed again, the readers' were not.
* With the deadline store, the proofs of ``make formal`` other than the five of the event
  table, ``make mutants-ci``, ``make coverage``, ``make gls`` and ``make targets``.

Late selects kept, and every unit laid out
------------------------------------------

Full-size synthesis with ideal clocks missed the clock on ``5668001`` (-0.27 ns) on paths that
that change had not touched, and the same buffer RTL gave -0.94 ns once the event table gained
its deadline store. Both times synthesis had folded a late flag back into an adder: the
returned-page FIFO's decode, which leaves its macro at 6.44 ns, into the error report's sums,
and the allocator's grant into the fresh-page count. The error report's sums with and without
the FIFO's decode, the incremented fresh-page count and the reader's abandoned-page count are
now kept nets, so the late flag only selects between finished sums. The abandon register loads
its owner and amount on every cycle that it is empty and counts only with its valid bit, which
the readers' late request alone steers. Nothing changes at the buffer's ports.

The top level's own registers, the reset synchronizer and the trigger input register with their
upset flag, moved into ``gld_glue``, so that ``gld_top`` holds only wiring and the gates that
merge flags. ``make pnr`` now lays out all nine units in one call, the trigger throttle and
``gld_glue`` among them. ``gld_glue`` is mostly copy flops and gets 20% core utilization, for
the room that its copies need in their row bands. Sign-off also counts clock nets among the
nets that must be routed.

Plain ``make synth`` and then plain ``make pnr`` ran on a clean clone of ``f65c8be`` with eight
cores, beside the gate-level test. Synthesis took 3 min 31 s and the layouts 28 min.

==========================================  ================  =======
Figure (``make synth``, full size, slow)    ``f65c8be``       Target
==========================================  ================  =======
Cells                                       818,685
Protected bits, each in three copies        18,341            all
Worst setup slack, layout estimate          +1.33 ns          >= 0
Worst setup slack, ideal clocks             +0.45 ns          >= 0
Total negative slack, ideal clocks          0                 0
==========================================  ================  =======

The worst endpoints with ideal clocks are the write mask of the check-bit macro from a writer's
write queue (+0.45 ns) and the error report (+0.51 ns). The fresh-page count has +0.82 ns.

=========================  ==========  ==========  ==========  ==========  ==============  =========
``make pnr``               Setup slow  Hold slow   Setup fast  Hold fast   Closest copies  Equivalent
=========================  ==========  ==========  ==========  ==========  ==============  =========
``gld_link_frontend``      +7.928 ns   +0.371 ns   +9.124 ns   +0.191 ns   14.59 um        exit 0
``gld_frag_parser``        +6.387 ns   +0.287 ns   +8.518 ns   +0.185 ns   8.09 um         exit 0
``gld_hit_filter``         +5.050 ns   +0.290 ns   +8.046 ns   +0.177 ns   14.59 um        exit 0
``gld_event_core``         +2.503 ns   +0.330 ns   +6.069 ns   +0.202 ns   7.56 um         exit 0
``gld_uplink_sched``       +4.843 ns   +0.283 ns   +6.576 ns   +0.191 ns   9.80 um         exit 0
``gld_regs``               +3.745 ns   +0.348 ns   +5.954 ns   +0.183 ns   14.59 um        exit 0
``gld_frag_buffer``        +2.814 ns   +0.220 ns   +7.090 ns   +0.146 ns   9.22 um         exit 0
``gld_trigger_throttle``   +8.043 ns   +0.501 ns   +9.185 ns   +0.201 ns   15.00 um        exit 0
``gld_glue``               +7.876 ns   +0.268 ns   +9.113 ns   +0.182 ns   7.58 um         exit 0
=========================  ==========  ==========  ==========  ==========  ==============  =========

Every unit routed all its nets with no router DRC violation. ``make gls`` passed on the same
netlist. ``make equiv-part PART=gld_top_glue`` proved the top level's wiring with its 18 unit
instances as boxes on ``2a8198f``. The later commits change the buffer's synthesis structure
and sign-off, and the layouts above include them. ``make equiv`` as a whole and ``make targets``
were not run again.
