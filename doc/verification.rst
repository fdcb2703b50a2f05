Gilding-EVB verification
========================

The block is verified in simulation against a C reference model, measured for line, branch and
cover point coverage under Verilator, and its ordering and ownership rules are proved with
SymbiYosys. The top-level testbench and its model are described in the test plan. The hardest
units (link front end, fragment parser, hit filter, event core, fragment buffer, uplink
scheduler, registers) also have unit testbenches under ``dv/unit``.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Target
     - What it runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the shipped build, each waiver with its reason
   * - ``make test``
     - the tests of ``dv/tests.txt``, each on its listed seeds in the simulator, assertions on
   * - ``make elab``
     - synthesis reads the design and refuses latches, loops, undriven and multiply driven nets,
       and array reads whose index can pass the end of the array
   * - ``make coverage``
     - the same test list under Verilator, each test on its first seed, with line, branch and
       covergroup coverage, merged with ``verilator_coverage``
   * - ``make formal``
     - all proofs in ``dv/formal``, in parallel

CI (``.ci/run``) starts lint, elab, coverage and the proofs beside the tests, and runs the joined
mutants once coverage is done. The tests take every core. Coverage and the proofs start with a
quarter of the cores each (at least one), because the top-level coverage builds and the longest
proofs are single long processes that would otherwise run alone at the end of CI. When the tests
end, CI writes the full core count into ``build/ci_coverage.jobs``, which ``make coverage``
reads as its job count while it runs (``COVER_JOBS_FILE``). The cores are thus shared by more
jobs than there are cores while the tests run, so the wall-clock limit of a test run is 3,600 s.
Each step's log is kept in ``build/ci_STEP.log``, and a step that ran beside another is printed
once it is done.

Run order
~~~~~~~~~

A step that ends with one long run alone wastes the other cores, so ``make test`` and ``make
coverage`` start the longest runs first. The expected time of a run is the processor time that
it took in the last run of the same step (``times.txt`` in the step's build folder) or, in a
fresh clone, the one in ``dv/run_times.txt``. That file is written by ``make run-times`` from
the last ``make test`` and ``make coverage`` and is committed with the test list. Coverage orders
a run that has no coverage time by its time in the simulator. A run that has no time at all goes
first, because it may be a new long test.

``make coverage`` puts builds and runs on one pool of ``JOBS`` slots. A run starts as soon as its
own build is done, and a build goes ahead of the waiting runs when its build time plus its
longest run is the longest path left. A top-level testbench builds with half the slots even when
fewer are free, because Verilator compiles in as many files as it has jobs. ``make formal``
starts the proofs that took longest in the last run first, and ``make mutants-ci`` starts the
rows whose test takes longest in ``dv/run_times.txt`` first and runs the equivalence proofs
beside the mutant runs.

The upset access modules are bound only into the testbenches of the upset tests
(``dv/tb/gld_tb_upset.f`` and ``dv/unit/top/top_upset_unit.f``). Every other top-level test builds
from ``dv/tb/gld_tb.f`` and runs without the slowdown of the bound access.

Every step takes its job count from the cores it may use, which is what ``nproc`` prints under
the affinity mask of the process (``JOBS`` in the Makefile), and never from the machine's core
count. The test runner and coverage fall back to the same count through
``os.sched_getaffinity``, a coverage build passes the slots it holds to Verilator as ``-j``, and
the mutant step and the proofs take ``JOBS`` as well. CI held to two cores (``taskset -c 0,1
bash .ci/run``) thus runs two test jobs, one coverage job and one proof job at first, and
coverage takes two jobs once the tests end. Note that the mutant step runs its equivalence
proofs beside its mutant runs, so there each has ``JOBS`` jobs and the cores are shared between
them.

CI aims at half an hour on 8 cores, and it must also pass within 100 minutes on a machine that
has only two. Most of its processor time goes into the tests and the coverage builds, so ``make
coverage`` runs each test on its first seed only, leaves out the upset tests and compiles its
builds at ``-O1``, with the generated files over 8 MB at ``-O0`` (see Coverage below). Nothing
is taken out of ``make test``. CI figures count only from a run with nothing else on the
machine, because a run's processor seconds beside other heavy work were about two and a half
times those of an idle machine.

A run of ``bash .ci/run`` on a clean clone of ``813cd0c`` with an empty ``HOME`` on an otherwise
idle machine was reported to pass in 14 min 39 s on eight cores (``make test`` 535 s, ``make
coverage`` 725 s beside it) and in 52 min 27 s held to two cores (``taskset -c 0,1``). We did
not repeat it. Those figures met both targets, and the earlier statement that CI missed them
had come from runs beside other work.

On a clean clone of ``1611667`` (RTL of ``73a5869``) with an empty ``HOME``, alone on the
eight cores of an idle machine (load average 0.08 at the start), ``bash .ci/run`` passed in
71 min 42 s and used 21,199 processor seconds. Both targets are missed.

============================  ===========  ==========================================
Step (``bash .ci/run``)       Wall clock   Result
============================  ===========  ==========================================
``make test`` (eight jobs)    1,647 s      325 of 325 runs passed
``make lint``                 79 s         passed, beside the tests
``make elab``                 2 s          passed, beside the tests
``make coverage``             3,963 s      137 runs, lines 99.7%, branch arms 98.6%,
                                           50 of 50 cover points, beside the tests
``make formal`` (two jobs)    1,454 s      29 of 29, beside the tests and coverage
``make mutants-ci``           339 s        48 killed, 7 proved equivalent, 2 waived
============================  ===========  ==========================================

Coverage set the length of the run. Its top-level build of ``dv/tb/gld_tb.f`` took 2,361 s of
wall clock, most of it one GCC compile of ``Vtb_vm_classes_0.cpp``. Verilator writes such
files, which include several generated files each, when a build has few jobs, and this one
includes the 13 MB ``Vtb___024root__1.cpp``. ``dv/coverage_large.mk`` compiles the files over
8 MB at ``-O0`` by name, so it does not reach that file inside the group, which compiled at
``-O1``. The error correction testbench's build took 1,498 s. The run
held to two cores was not made, for lack of time. From the processor seconds above it would
take about three hours, past both its target and the two hours that CI may take. The runs
reported on ``813cd0c`` took about a third of these times, which we have not explained.

On a clean clone of ``057a583``, whose RTL and tests are those of the partial last word in the
descriptor, with an empty ``HOME`` and alone on the eight cores of an idle machine (load average
0.02 at the start), ``bash .ci/run`` took 28 min 12 s. It failed in one place: under Verilator the
gate-level test's check that its SRAM errors lie in full buffer words does not hold, because that
list is timed to the simulator's random stream, and ``5ffcb53`` leaves the test out of coverage.
On a clean clone of ``1423083``, with the same RTL and tests, the run then passed in 24 min 3 s
(``make test`` 832 s, coverage 1,223 s with 153 of 153 runs, the proofs 1,031 s, the mutants
220 s). Nothing else ran, but it started 13 s after a ``make targets`` run had ended, so its load
average at the start was still above 1.

============================  ===========  ==========================================
Step (``bash .ci/run``)       Wall clock   Result
============================  ===========  ==========================================
``make test`` (eight jobs)    943 s        372 of 372 runs passed
``make lint``                 55 s         passed, beside the tests
``make elab``                 2 s          passed, beside the tests
``make coverage``             1,360 s      153 of 154 runs, lines 99.6%, branch arms
                                           98.8%, 50 of 50 cover points, beside the tests
``make formal`` (two jobs)    1,190 s      31 of 31, beside the tests and coverage
``make mutants-ci``           332 s        57 killed, 8 proved equivalent, 2 waived
============================  ===========  ==========================================

Held to two cores (``taskset -c 0,1``) on a clean clone of ``5ffcb53``, alone on the machine,
the run had finished 87 of the 372 test runs after 31 minutes, with coverage and the proofs
started beside the tests on the same two cores, and we stopped it there. At that pace the tests
alone would take over two hours, so the two-core target is missed.

The whole list passed on ``69e9334`` in ``make test JOBS=6`` under ``taskset -c 2-7``, whose
mask was widened to all eight cores after 14 minutes when the two-core run above was stopped:
323 of 323 runs in 1,612 s of wall clock and 8,402 processor seconds, beside two test jobs of
other work for its first part. ``e59a747`` changed only the error correction testbench and added
``gld_top_ecc_mixed_fatal``, and all 24 runs of the ``gld_top_ecc_*`` tests passed on it.
``make coverage JOBS=8`` on ``1dafb89``, alone on the idle machine, passed all 137 runs under
Verilator, the new tests among them, in 619 s of wall clock (the two top-level builds 189 s and
225 s on four jobs each), with the coverage figures of ``8255e68``: lines 2,239 of 2,247, branch
arms 543 of 550 and 50 of 50 required cover points.

Requirement targets
-------------------

``make targets`` measures the requirement targets. It runs the measuring tests of
``dv/tests.txt`` on their listed seeds (``gld_top_random_traffic``, ``gld_top_stall_reject``,
``gld_top_silent_chip``, ``gld_top_skip_trigger`` and ``gld_top_babble_short``), then the two
runs of ``dv/tests_long.txt`` with a wall-clock limit of 7,200 s each, and prints every
``FIGURE`` line. Both long runs send 100,000 triggers with chip 0 babbling and fail if a good
chip loses a region. ``gld_top_babble_long`` has one uplink, and ``gld_top_up2_babble_long`` has
the map ``0xAAAA`` and twice the reset credit rate. Since ``d794593`` the step also runs the
two-uplink measuring tests (``gld_top_up2_latency``, ``gld_top_up2_silent_chip``,
``gld_top_up2_stall_reject`` and ``gld_top_up2_babble_short``). The run below predates that, so
its figures of each uplink come from ``make test``.

``make targets JOBS=8`` on ``057a583``, whose RTL is that of the partial last word in the
descriptor, passed alone on an idle machine in 24 min: all 17 runs of the target tests, and both
100,000-trigger runs (1,367 s and 1,370 s) with no region of a good chip lost, every event's
first word at most 28 cycles after its last trailer and no wait between packets.

We ran ``make targets JOBS=2`` on ``8255e68`` under ``taskset -c 2-7``, beside ``make model``
with one verifier thread and other work. The load average rose from 7 to 35 in the first
minutes and stayed between 20 and 58 after that. The ten measuring runs passed in 435 s of
wall clock and 467 processor seconds, with these figures:

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Figure
     - Target
     - Measured
   * - ``latency_max_cycles``
     - at most 32
     - 22 to 25 over the ten runs, none over the bound (all on uplink 0)
   * - ``backlog_uplink_busy_percent``
     - at least 95
     - 100.00 on both seeds of ``gld_top_stall_reject`` (1,995 and 2,033 cycles)
   * - ``silent_close_after_deadline_cycles``
     - at most 16
     - 6 on both seeds of ``gld_top_silent_chip``
   * - ``silent_other_latency_growth_cycles``
     - at most 80
     - 24 and 22
   * - ``skip_latency_growth_cycles``
     - at most 80
     - 47 and 46
   * - ``babble_good_chip_regions_lost``
     - 0
     - 0 over 2,000 triggers (``gld_top_babble_short``)

The two long runs then passed side by side. Each delivered all 100,000 events, the good chips
lost no region, and the worst latency was 25 cycles (on each uplink in the two-uplink run):

.. list-table::
   :header-rows: 1
   :widths: 30 34 18 18

   * - Run
     - Good-chip regions lost
     - Wall clock
     - Processor time
   * - ``gld_top_babble_long``
     - 0 over 100,000 triggers, 8,019,121 cycles
     - 6,809 s
     - 2,609 s
   * - ``gld_top_up2_babble_long``
     - 0 over 100,000 triggers, 50,000 events on each uplink, 7,997,649 cycles
     - 6,607 s
     - 2,426 s

``make targets`` ended with exit status 0 after 7,245 s of wall clock and 5,502 processor
seconds. Every target of the step was met. The long runs got a little under 40% of a core each,
and they ended 391 s and 593 s before their limit of 7,200 s. A busier machine can therefore
stop them at the limit, although neither needs more than 2,610 processor seconds. The ``make
model`` run beside this step failed at its time limits (protocol model document, section Sizes
and results).

Coverage
--------

``make coverage`` builds each distinct testbench once and runs all its tests from that build,
``JOBS`` at a time (one per core by default). Each test runs on the first seed that
``dv/tests.txt`` lists for it (``--first-seed`` of ``dv/coverage.py``), because the later seeds
cost about half the runs of the step. A test listed in ``dv/known_failures.txt`` is skipped and
named. The target fails if a build or a run fails, if RTL line or branch coverage is under
90%, or if a required cover point is unhit and not listed as a known gap.

Only files under ``rtl/`` count. A line counts as hit when a line or branch point that spans it
was hit in any instance and any run. Each branch arm that Verilator instruments counts
separately. Exclusions are listed, each with its reason, in ``dv/coverage_waivers.txt``. The
required cover points, listed in ``dv/cover_points.txt``, are the bins of the testbench's
covergroups that the test plan (Cover points) names, and they are read from the merged coverage
database.

The runs start from zeroed state (``+verilator+rand+reset+0``), except a test that asks for a
random start (``random_init``), which gets random values everywhere. The simulator's runs in
``make test`` start from unknown values.

Eleven tests of the list are left out of ``make coverage``, each with its reason in
``dv/coverage_skip.txt``, and still run in ``make test``. A line that only these reach shows as
missed.

* ``gld_top_babble_rejoin`` runs 23,000 triggers in up to 2.4 million cycles, about twelve
  times the triggers of ``gld_top_babble_short``. It can only start once the top-level testbench
  is built, and would then run alone for several minutes after every other run of the step has
  ended.
* ``gld_top_random_traffic_sva`` repeats the stimulus of ``gld_top_random_traffic`` seed 1 with
  the proofs' checkers bound in. The checkers lie outside ``rtl/``, so the run adds no RTL line
  or branch, and their assertions are checked in ``make test``. Its own top-level build is the
  most expensive of the step (see the table below).
* The nine upset tests (``gld_top_upset_units`` and the eight tests of
  ``dv/tb/gld_tb_upset.f``) need two top-level builds of their own, which took 2,400 processor
  seconds together, and their runs under Verilator took 100 s to 290 s each. Without them
  ``make coverage`` needs neither build. A line or arm that only they reach would show as
  missed. A measurement with one uplink found none (see below), and the two upset tests with two
  uplinks were not part of it.

.. list-table:: Processor time of the top-level coverage builds, measured with both tests put back and ``JOBS=3`` on commit ``1e44a5d``, on a machine loaded by other jobs
   :header-rows: 1
   :widths: 60 40

   * - Testbench
     - Build
   * - ``dv/formal/sva_top.f`` (only ``gld_top_random_traffic_sva``)
     - 1,797 s
   * - ``dv/tb/gld_tb_upset.f`` (the five upset tests)
     - 1,450 s
   * - ``dv/unit/top/top_upset_unit.f`` (``gld_top_upset_units``)
     - 953 s

The coverage builds compile the C++ that Verilator generates at ``-O1`` instead of Verilator's
default ``-Os`` (``COVER_BUILD`` in ``tools/tools.mk``). Almost all of a build's time goes into
that compile, since Verilator itself took under a minute for the top-level testbench, and at
``-O1`` the build took a third less processor time while the run was no slower. We measured this
with the build command of ``make coverage`` run by hand, with ``-j 2`` under ``taskset -c 0,1``
on commit ``bbd3271``, while other jobs ran on the other six cores.

.. list-table:: Processor time of the coverage build of ``dv/tb/gld_tb.f`` and of one run of ``gld_top_random_traffic`` (seed 1) from it
   :header-rows: 1
   :widths: 40 30 30

   * - Generated C++ compiled at
     - Build
     - Run
   * - ``-Os`` (Verilator's default)
     - 1,153 s
     - 25.3 s
   * - ``-O1``
     - 760 s
     - 24.6 s

With two uplinks, one generated file of each top-level testbench holds the timed initial
blocks of the testbench as a few huge coroutines (12.4 MB for ``dv/tb/gld_tb.f`` and 18.3 MB
for ``dv/tb/gld_tb_ecc.f``). GCC spent most of each build on that file at ``-O1``, and the file
compiles alone, so it set the length of the whole step. ``dv/coverage_large.mk`` therefore
compiles every generated file over 8 MB at ``-O0`` and the rest of the build at ``-O1``. The
runs from these builds are slower, but far less than the builds gained. Both columns below come
from ``make coverage`` on a machine loaded by other jobs, so the runs of the unit testbenches,
whose builds did not change, took 27% more processor time in the second one.

.. list-table:: Processor time of ``make coverage``, on commit ``8255e68`` with ``JOBS=8`` and with the largest files at ``-O0`` with ``JOBS=6``
   :header-rows: 1
   :widths: 40 30 30

   * - Part
     - All at ``-O1``
     - Largest files at ``-O0``
   * - Build of ``dv/tb/gld_tb.f``
     - 1,740 s
     - 482 s
   * - Build of ``dv/tb/gld_tb_ecc.f``
     - 3,150 s
     - 554 s
   * - All 20 builds
     - 6,091 s
     - 2,607 s
   * - 66 top-level runs
     - 713 s
     - 1,142 s
   * - 67 unit runs
     - 188 s
     - 240 s

In the second run seven unit builds failed because the machine's scratch disk was full for a
moment. Their nine tests were built and run again with the same build command, and the
coverage data of all 133 runs, merged, gave the same figures as the first column: RTL lines
2,239 of 2,247, branches 543 of 550 and all 50 required cover points.

.. list-table:: Figures measured by ``make coverage``: with two uplinks on commit ``8255e68`` with ``JOBS=8``, in ``bash .ci/run`` on commit ``4cbfa6b`` under ``taskset -c 0,1`` (``JOBS=2``, other jobs on the other six cores), and in ``bash .ci/run`` on ``e3b5ed8``, ``9cdaa3c`` (upset protection before this redesign) and release 1.0 (``59a0281``)
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Figure
     - ``8255e68``
     - ``4cbfa6b``
     - ``e3b5ed8``
     - ``9cdaa3c``
     - Release 1.0
   * - RTL lines
     - 2,239 of 2,247 (99.6%)
     - 2,107 of 2,115 (99.6%)
     - 1,858 of 1,867 (99.5%)
     - 1,761 of 1,766 (99.7%)
     - 1,889 of 1,904 (99.2%)
   * - RTL branch arms
     - 543 of 550 (98.7%)
     - 507 of 514 (98.6%)
     - 463 of 472 (98.1%)
     - 451 of 456 (98.9%)
     - 518 of 530 (97.7%)
   * - Required cover points hit
     - 50 of 50
     - 43 of 43
     - 43 of 43
     - 43 of 43
     - 34 of 34
   * - Runs merged
     - 133 (the first seed of each test, less the eleven tests of ``dv/coverage_skip.txt``)
     - 97 (the first seed of each test, less the nine tests of ``dv/coverage_skip.txt``)
     - 187 (the list less the two tests of ``dv/coverage_skip.txt``)
     - 175 (the list less the known failure and the same two tests)
     - 158 (all tests and seeds of the list, no known failure)
   * - Wall time
     - 3,837 s on 8 cores, with other jobs loading the machine (load average 35 to 58)
     - 3,674 s on two cores
     - 1,742 s on 8 cores, beside two layouts and an equivalence run on the same machine
     - 1,407 s on 8 cores, with no other job on the machine
     - 1,791 s on 8 cores, with other jobs loading the machine

On ``e4626be``, whose RTL is that of ``e3b5ed8``, the first seeds alone missed three lines and
one branch arm that all seeds had reached. No run with all seeds was made on the present RTL,
so the lines that only later seeds reach are not known today.

The run on ``8255e68`` passed all 133 runs, and the RTL on the present commit is that of
``8255e68``. ``gld_top_up2_mix``, ``gld_top_gls_two_uplinks`` and
``gld_frag_buffer_ecc_same_edge`` came to the list later and were not part of it.

The line count is lower than in release 1.0 mostly because the conversion moved the reset and
load lines of the registers into ``gld_tmr_reg``, whose lines count once for all its instances.
The mismatch paths have no line or branch of their own (the vote and the compare are
continuous assignments), so these figures say nothing about them. The upset tests check them
instead. The nine cover points of ``reset_sync_upset_cg`` record upsets of each reset chain
and stage, in traffic, in reset and at its release.

Exclusions stand in ``dv/coverage_waivers.txt``, each with its reason: the constant functions of
``gld_crc32`` and of the SECDED encoder and decoder that build their parity masks run only at
elaboration, ``clear`` of ``gld_crc32`` never comes without ``enable``, and the ``default`` arm
of the chip health ``case`` decodes no value. The lines and branch arms that no run of ``make
coverage`` on ``8255e68`` reaches are these, with their line numbers as measured. A branch arm
is named by the line of its condition.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - File
     - Lines
     - Arms
     - What they are
   * - ``buffer/gld_frag_writer.sv``
     - none
     - 232
     - the headroom of a fragment near its largest size
   * - ``buffer/gld_frag_writer.sv``
     - 320
     - 319
     - the final link written on the close cycle itself
   * - ``buffer/gld_share_credit.sv``
     - 58, 62
     - 57, 61
     - ``units_after_spend`` saturated high and at zero
   * - ``event/gld_chip_health.sv``
     - 245
     - 244
     - a chip's error total over the window saturated
   * - ``rx/gld_record_unpacker.sv``
     - none
     - 280
     - the ``else`` of the truncated region count after a lost fragment
   * - ``uplink/gld_monitor_queue.sv``
     - none
     - 258
     - the ``else`` of a readback check in the simulation-only model of the kept readbacks
   * - ``uplink/gld_uplink_formatter.sv``
     - 287 to 288, 371 to 372
     - none
     - ``default`` arms of fully decoded state ``case`` statements, unreachable by design

These are the cases that ``4cbfa6b`` missed with one uplink, moved by the lines that the second
uplink added.

To see which lines only the upset tests reach, we ran ``make coverage`` once on ``1bc4c82`` with
the seven upset lines taken out of ``dv/coverage_skip.txt``, under ``taskset -c 2-7`` beside
other jobs (10,088 s of wall clock). It missed exactly the lines and arms above, so no RTL line
or branch arm is reached only by the upset tests. In that run ``gld_top_upset_random`` (seed 1)
passed the 1,800 s wall-clock limit of a run and was not merged, so its own share was not
measured. The other six upset tests were merged. The RTL of ``1bc4c82`` differs from that of
``4cbfa6b`` only in the two-bit step of ``FRAGMENTS_CORRUPTED``, which adds no line.

Cover points of the two uplinks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second uplink adds seven required cover points to the top-level testbench. Packets are
sampled with the uplink that carried them, and drops on every cycle. A write of ``UPLINK_CTRL``
that moves ``MONITOR`` is sampled with the state of the old owner, where a monitoring packet is
under way from its first word offered to its last word taken. All seven were hit in ``make
coverage`` on ``8255e68``.

.. list-table:: Required cover points of the two uplinks, with their hits in ``make coverage`` on commit ``8255e68``
   :header-rows: 1
   :widths: 40 44 16

   * - Bin
     - Hit when
     - Hits
   * - ``packet_cg.uplink_class.uplink[0]_x_event_packet``
     - an event packet ends on uplink 0
     - 23,934
   * - ``packet_cg.uplink_class.uplink[1]_x_event_packet``
     - an event packet ends on uplink 1
     - 5,876
   * - ``packet_cg.uplink_class.uplink[0]_x_monitoring``
     - a readback or status packet ends on uplink 0
     - 510
   * - ``packet_cg.uplink_class.uplink[1]_x_monitoring``
     - a readback or status packet ends on uplink 1
     - 10
   * - ``drop_cg.discarded.event_discarded``
     - a discard pulse of either uplink steps ``EVENTS_DISCARDED``
     - 317
   * - ``drop_cg.cut.packet_cut``
     - the scoreboard drops a packet that a disable cut
     - 6
   * - ``monitor_move_cg.packet.under_way``
     - ``MONITOR`` moves while the old owner has a monitoring packet under way
     - 1

Some of these were hit thinly. The move under way was hit once, and every discard and cut
packet of that run came on uplink 1 (the bins of ``drop_cg`` per uplink, which are not
required, show none on uplink 0). ``gld_top_up2_mix`` disables both uplinks and moves
``MONITOR`` inside monitoring packets in every run, but it was not part of that run, so its
share of these bins has not been measured.

Under Verilator the buffer unit testbench stopped on a null handle in the waits of the chain
pair and of the truncation of all four writers. Verilator keeps the automatic arrays of these
tasks at module scope and evaluates a wait condition on every time step, also before the task
has filled the array. We reduced it to a task with a local array of two class handles, which
stops at time 0 on ``wait (pair[0].done_seen && pair[1].done_seen)``, while a wait on a member
of a single handle is guarded by Verilator itself. The tasks now clear their arrays on entry and
test each handle in the wait condition.

Upset tests
-----------

The upset tests of the test plan (section Upsets) run in ``make test`` with the upset file list,
which binds the injector's access module into every ``gld_tmr_reg`` and into the reset
synchronizer. The block has 670 protected registers and one reset synchronizer, 671 targets in
all. The random tests draw their bits over all protected bits and so leave many registers
unflipped, which ``gld_top_upset_sweep`` makes up for in traffic. Every test compares each
uplink word with the reference model and checks ``TMR_CORRECTIONS`` against the cycles in
which copies differed.

.. list-table:: Figures measured by ``make test T=...`` with ``JOBS=2`` on commit ``780c94a``
   :header-rows: 1
   :widths: 30 70

   * - Test and seeds
     - Result
   * - ``gld_top_upset_sweep``, 1 and 2
     - 546 of 546 targets flipped once each, every flip with an accepted event still to be
       sent, ``TMR_CORRECTIONS`` 546 as expected (28,808 and 27,364 cycles, 91 s and 51 s of wall
       clock on a loaded machine)
   * - ``gld_top_upset_directed``, 1 and 2
     - 12 flips each of the done request entry and head page and of the bind answer entry and
       result, each request held for four probes at its flip, ``TMR_CORRECTIONS`` 48 as
       expected after this part. A bind answer needed 5.5 to 11.6 holds of the token channels
       per flip on average
   * - ``gld_top_upset_random``, 1 to 3
     - 283, 273 and 268 of the 545 registers flipped, the reset synchronizer in none
   * - ``gld_top_upset_backpressure``, 1 and 2, and ``gld_top_upset_babble``, 1
     - 234, 239 and 238 of the 545 registers flipped

We checked that the queued case of ``gld_top_upset_directed`` can fail, on a copy of the
testbench outside the test list. With the four chips given latencies 15 cycles apart instead
of identical fragments, all 24 flips of done requests failed, each with the writer's queue
empty. With the token channels left free, the first flip of a bind answer failed with an empty
answer FIFO after 200 holds, and the run then met the cycle limit that the copy was given.

Error correction tests
----------------------

The error correction tests of the test plan (section Error correction) run in ``make test``
from ``dv/tb/gld_tb_ecc.f``. They flip bits in the SRAM macro models while the block runs and
check every event word against the reference model, the corrupted-fragment bits of each
trailer, ``FRAGMENTS_CORRUPTED`` of each chip, and at the end ``ECC_CORRECTED``,
``ECC_UNCORRECTABLE``, ``STATUS`` and ``ECC_ERROR_INFO`` against what was injected. Every other
top-level test checks the same registers against zero.

.. list-table:: Figures measured by ``make test T=...`` with ``JOBS=2`` on commit ``3b26fde``, with the wall time of each run
   :header-rows: 1
   :widths: 30 70

   * - Test and seeds
     - Result
   * - ``gld_top_ecc_random``, 1 and 2
     - every event exact, ``ECC_CORRECTED`` 217 and 250 as expected. Flips read: 66 and 70 buffer
       words, 65 and 34 link entries (8 and 4 of them on a page that the chain goes on from, the
       rest never decoded), 89 and 115 FIFO slots, 48 and 46 descriptors. 253 and 237 buffer
       words were seen written with their check half rows. 9 s each
   * - ``gld_top_ecc_random_start``, 1 and 2
     - all seven SRAMs filled with random bits, every ECC register and status bit zero on 163
       and 159 reads in traffic and at the end, no trailer bit set. 14 s each
   * - ``gld_top_ecc_inject``, 1 and 2
     - 8 injected words read (4 single, 4 double), 4 more flipped back and clean,
       ``ECC_CORRECTED`` 4 and ``ECC_UNCORRECTABLE`` 4. 8 s each
   * - ``gld_top_ecc_double_buffer``, 1 and 2
     - 8 double errors, each with its trailer bit and corrupted fragment, and 4 words with a
       flip in each codeword, ``ECC_CORRECTED`` 8. 11 s and 12 s
   * - ``gld_top_ecc_double_link``, 1 and 2
     - 4 double errors each, on pages 0 to 2 of a four-page chain. Zero words and trailer bits
       as the model predicts, and ``PAGES_LOST`` 3, 2 or 1 (the pages after the flipped one)
       once the entry is counted and again once its event is out. 9 s and 8 s
   * - ``gld_top_ecc_double_fifo``, 1
     - 6 of 6 double errors read, ``ECC_ERROR_INFO`` of the first. 12 s
   * - ``gld_top_ecc_double_descriptor``, 1 and 2
     - the fragment of entry 4 went out empty with its trailer bit, ``ECC_ERROR_INFO``
       ``0x00000011``, then 120 pages of chip 1 stored with no region cut. 9 s and 8 s
   * - ``gld_top_ecc_reclaim``, 1
     - ``PAGES_LOST`` 3 with ``STATUS.GUARANTEE_AT_RISK`` set, ``busy`` high with
       ``CTRL.RECLAIM``, the bit cleared by the rebuild, then 120 pages stored by each chip with
       no region cut. 11 s
   * - ``gld_top_ecc_clear_lost``, ``gld_top_ecc_release_race``, ``gld_top_ecc_head_stall``,
       ``gld_top_ecc_quarantine``, 1
     - pass in 10 s, 29 s, 20 s and 16 s

We checked that ``gld_top_ecc_random`` can fail, on copies outside the test list. These are
deliberate test bugs. A copy of ``dv/tb/gld_tb_ecc.svh`` of commit ``de83d4c`` that counts a
single flip only in codeword 0 of a buffer word, a wrong expectation, failed seeds 1 and 2 with
``ECC_CORRECTED`` 217 and 250 against 176 and 211 expected. An earlier form of the test, flipping data bits only, was run on the
tree of commit ``d212d72``, where the fragment buffer had no decoder yet. The first flipped word
that was read showed at the uplink (event word 26 was ``0x6d72c438`` for ``0x6572c438``, the
flipped bit in lane 3), and the run failed. For ``gld_top_ecc_double_descriptor`` we ran seed 1
on commit ``0441679`` with nine fragments of 15 pages (``+guarantee_fill=9``) instead of eight. The ninth then needs
pages beyond the guarantee of 128, and the run failed on its cut fragment. The eight fragments
of the test hold 120 pages, which fit only once the 16 pages that the lost descriptor stranded
are free again.

``gld_top_ecc_double_link`` failed on the fragment buffer of commit ``0bcf680``, which counted a
link entry with a double error in ``ECC_UNCORRECTABLE`` but showed the pages behind it in
``PAGES_LOST`` only once the event with the broken chain had gone out. The specification (Error
correction, Lost pages) loses them at once. On the buffer of ``000b346`` the pages are lost as
the walk stops, and the test passes. The walker reads link entries ahead of the uplink, so the
test takes the moment that ``ECC_UNCORRECTABLE`` counts the entry, not the SRAM read, and then
holds the uplink and reads ``PAGES_LOST``.

``gld_top_ecc_random`` seed 1 failed on the buffer of ``f19f579`` and later, at cycle 14912, with a
flipped link entry that no event could be tied to. The testbench was at fault, not the reader. The
entry belonged to the head page of a one-page fragment. The reader reads it when it takes the
command and does not decode it, since the chain ends there, as the specification allows (Error
correction, Decodes that count). The first buffer word of that page also held a single flip that
was not read yet, and the testbench handed the flipped word to the model, which found it in no
fragment. The testbench now hands over the word as written, and the seed passes. The reader of
``000b346`` reads link entries in the same order, so we take it that only the timing of the seed
changed. We did not rerun the older buffer to confirm this.

``make test T=gld_frag_buffer_ecc_collide`` on commit ``7fe10ad`` passed seeds 1 to 3, each with
one edge on which the reader's mark and a corrupt descriptor of chip 3, 2 and 1 met and the count
rose by two. On a copy of the buffer that ORs the two sources into one count, a deliberate test
bug, it failed all three seeds with a rise of one on that edge.

The ``ECC_INJECT`` tests below ran in ``make test`` in the CI run of ``1cd9499``, each test on
the seeds of the test list. On ``15c2888``, whose buffer put a flip into the first word written
while armed, partial last words included, each top-level test and each unit mode failed on every
seed: ``gld_top_ecc_inject_partial`` with ``ECC_INJECT`` at ``0x00000107`` after the short
fragment and ``ECC_CORRECTED`` 0 after the long one, ``gld_top_ecc_inject_sweep`` with 9, 17 and 10
arms cleared and never counted, and the unit modes with flips taken by partial last words.

.. list-table:: ``ECC_INJECT`` tests in the CI run of ``1cd9499``
   :header-rows: 1
   :widths: 34 66

   * - Test and seeds
     - Result
   * - ``gld_top_ecc_inject_partial``, 1 and 2
     - five cases, each request still armed after its short fragment with nothing counted and
       taken by the first word of the 12-word fragment: ``ECC_CORRECTED`` 3, ``ECC_UNCORRECTABLE``
       1, and the flipped-back word clean. 7 s each
   * - ``gld_top_ecc_inject_sweep``, 1, 2 and 4
     - seed 1: 26 arms, 21 single and 4 double cleared and counted, one cancelled, 13 passed over
       partial last words before their flip, 24 at their planned offset from the header. 15 s to
       17 s each
   * - ``gld_top_ecc_inject``, 1 and 2
     - 8 flips read (4 single, 4 double), 4 of them after a partial last word, 4 flipped back
       and clean. 17 s and 18 s
   * - ``gld_frag_buffer_ecc_inject_partial``, 1 to 3
     - short fragments passed by, flushes that reach the fourth lane taking the flip. 3 s each
   * - ``gld_frag_buffer_ecc_inject_random``, 1 to 3
     - seed 1: 1,415 requests, 196 written on a take's edge and 137 on the edge after, 784 single
       and 247 double takes, all read, 50 on flushes that reach the fourth lane. 7 s to 10 s

PAGES_LOST in traffic
~~~~~~~~~~~~~~~~~~~~~

The error correction tests read ``PAGES_LOST`` in traffic against the rule of the lost pages
(test plan, section Error correction). All 20 runs of these tests passed in ``make test`` on
commit ``f992df6``. Every run had reads where the count had to be zero, and where only FIFO
entries had failed the count never passed their number. The reads after a link entry or a
descriptor had failed are not checked, and they are the most in the random tests with two
uplinks.

.. list-table:: Reads of ``PAGES_LOST`` in traffic in ``make test`` on commit ``f992df6``
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Test and seeds
     - Reads
     - Required zero
     - Bounded by FIFO entries
     - Largest value
   * - ``gld_top_ecc_random``, 1 and 2
     - 138 and 148
     - 138 and 148
     - none
     - 0
   * - ``gld_top_ecc_inject``, 1 and 2
     - 54 and 66
     - 54 and 66
     - none
     - 0
   * - ``gld_top_ecc_double_buffer``, 1 and 2
     - 163 and 164
     - 163 and 164
     - none
     - 0
   * - ``gld_top_ecc_double_link``, 1 and 2
     - 52 and 31
     - 52 and 31
     - none
     - 0
   * - ``gld_top_ecc_double_fifo``, 1
     - 209
     - 74
     - 135
     - 2
   * - ``gld_top_ecc_double_descriptor``, 1 and 2
     - 36 and 42
     - 36 and 42
     - none
     - 0
   * - ``gld_top_ecc_reclaim``, 1
     - 76
     - 64
     - 12
     - 0
   * - ``gld_top_ecc_clear_lost``, 1
     - 21
     - 21
     - none
     - 0
   * - ``gld_top_ecc_release_race``, 1
     - 67
     - 18
     - 49
     - 4
   * - ``gld_top_ecc_head_stall``, 1
     - 83
     - 83
     - none
     - 0
   * - ``gld_top_ecc_quarantine``, 1
     - 17
     - 17
     - none
     - 0
   * - ``gld_top_ecc_up2_random``, 1 to 3
     - 479, 476 and 458
     - 10, 15 and 17
     - none
     - 3
   * - ``gld_top_ecc_mixed_map0``, 1
     - 479
     - 10
     - none
     - 4

Fatal errors on one edge
~~~~~~~~~~~~~~~~~~~~~~~~

The buffer testbench expected every fatal error to be reported on its own. When two arrays
report on one edge, the buffer reports only the first in the order descriptor, link table,
returned-page FIFO, as the interface specification (Error correction) records them. In a sweep
of the buffer's error correction tests over seeds 1 to 40 on commit ``8255e68``, the old
expectation failed 4 of the 181 runs made (``gld_frag_buffer_ecc`` seeds 4, 8 and 22 and
``gld_frag_buffer_ecc_pool0`` seed 4), and in each of them the design followed the
specification. The testbench now expects one report
in that order, and ``gld_frag_buffer_ecc_same_edge`` makes the errors meet on purpose (test
plan, section Error correction).

.. list-table:: Buffer tests with the expectation in the specification's order, on commit ``1ff1b51``
   :header-rows: 1
   :widths: 50 50

   * - Run
     - Result
   * - the six error correction tests of the buffer that existed before
       (``gld_frag_buffer_ecc`` to ``gld_frag_buffer_ecc_rebuild_race`` in ``dv/tests.txt``),
       seeds 1 to 40, in the simulator
     - 240 of 240 passed
   * - ``gld_frag_buffer_ecc_same_edge``, seeds 1 to 40, in the simulator
     - 40 of 40 passed
   * - ``make test`` of the 19 buffer unit tests on their listed seeds
     - 56 of 56 passed
   * - the same 56 runs under Verilator (``make verilate-test``)
     - 56 of 56 passed

In random traffic a link entry that a descriptor beat on one edge is recognized only by the
uncorrectable count of that edge, not by its address. The top-level testbench takes the
expected ``ECC_ERROR_INFO`` from the first fatal error in the order in which it handled the
reads. When two arrays meet on one edge, that order need not be the specification's, so the
check could fail on a correct design. This was found by reading the testbench, and the check
now accepts any fatal error that no other was surely reported before (known issues below). No
top-level run has failed on it, and no top-level test makes two fatal errors meet on purpose.

Two uplinks
-----------

The tests of the two uplinks (test plan, section Two uplinks) run in ``make test`` with the
rest of the list. ``gld_top_up2_mix`` puts their stimulus together at random. It passed seeds 1
to 3 in ``make test`` on commit ``a2dc1e5``, where it was added, and again on ``1e0fb51``. Seeds 4
to 20 were run outside the test list before the merge and passed, and so did one run under
Verilator. The commit of those runs was not recorded. Every run met all 19 of its kinds of
event.

The test found a fault of the reference model, fixed in ``d30e78f``. The model compared the
event counts of each status packet with those of the last status packet on either uplink and
failed when they fell. A status packet that the old owner started before a move of ``MONITOR``
can arrive after a newer one on the new owner, which the interface specification allows
(Moving the monitoring class). The model now keeps the counts of the last status packet per
uplink, and the counts must not fall on one uplink.

The looser checks of the mixed test are listed in the test plan. ``EVENTS_DISCARDED`` of each
uplink and the ``READBACK_OVERFLOWS`` of each chip are checked against ranges with exact sums,
the babbling chip is not held to strict truncation and ``HEALTH`` is lenient. The testbench's
common latency check counted an uplink as idle while it dropped a packet after a disable, and
in the first version of the test it reported a false violation of 38 cycles on seed 1. The
check now counts an uplink as busy while it holds, drops or is off (``7ae5285``, test plan,
section Two uplinks), and the mixed test uses it. Seeds 1 to 6 of the mixed test passed with it,
each leaving out 6 to 10 events of each uplink, and the figures of ``gld_top_up2_disable_midpacket``,
``gld_top_up2_stall_disable``, ``gld_top_up2_latency`` and the reset and monitoring tests were
unchanged, with 6 and 1 events left out in the two disable tests.

Latency growth
~~~~~~~~~~~~~~

The growth figures are taken over a counted set of events, and each test fails if fewer were
measured (test plan, section Targets). The figures below come from ``make test`` on commit
``f992df6``. The figures of section Requirement targets were measured on ``8255e68``, before
the silent test gained its late followers and before the events were counted.

.. list-table:: Latency growth and close after the deadline in ``make test`` on commit ``f992df6``
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Target
     - Seed 1
     - Seed 2
   * - ``silent_other_latency_growth_cycles``
     - at most 80
     - 22 (184 events)
     - 22 (184 events)
   * - ``silent_close_after_deadline_cycles``
     - at most 16
     - 6
     - 6
   * - ``skip_latency_growth_cycles``
     - at most 80
     - 47 (257 events)
     - 46 (258 events)
   * - ``up2_silent_other_latency_growth_cycles_uplink0``
     - at most 80
     - 6 (191 events)
     - 8 (191 events)
   * - ``up2_silent_other_latency_growth_cycles_uplink1``
     - at most 80
     - 5 (190 events)
     - 16 (190 events)
   * - ``up2_silent_close_after_deadline_cycles_uplink0`` and ``_uplink1``
     - at most 16
     - 6 and 6
     - 6 and 6

In ``up2_silent_chip`` the event with the next L1 ID after a silent one shares its uplink only
in the phase at ``0xCCCC``, and there it grew by 5 and 6 cycles (seeds 1 and 2). The other first
events behind a silent one, on either uplink, stayed 10 or 11 cycles under the baseline.

These tests send silent events of nominal size. A probe outside the test list with 32 regions
per chip in the silent event, about 140 uplink words, measured a growth of 97 cycles with two
uplinks and 116 with one, which is more than one event time. The event behind waits for the
silent event's own packet to be sent, so the growth follows the size of that packet (see Known
issues).

Formal proofs
-------------

The proofs, their harnesses and the contracts they assume are described in the Formal proofs
README (``dv/formal``). Each property is also a concurrent assertion in simulation. The
``*_sva`` tests of the test list run the unit and top-level testbenches with the checkers bound
in.

.. list-table:: Results of ``make formal JOBS=2`` on commit ``1a3c857``, with the wall time of each proof
   :header-rows: 1
   :widths: 22 16 13 21 12 8 8

   * - Proof
     - Module
     - Size
     - Kind
     - Engine
     - Result
     - Time
   * - ``fifo_depth4``
     - ``gld_fifo``
     - 4 slots
     - unbounded
     - ABC PDR
     - pass
     - 4 s
   * - ``fifo_depth3``
     - ``gld_fifo``
     - 3 slots
     - unbounded
     - ABC PDR
     - pass
     - 1 s
   * - ``fifo_depth12``
     - ``gld_fifo``
     - 12 slots
     - unbounded
     - ABC PDR
     - pass
     - 200 s
   * - ``event_order_entries4``
     - ``gld_event_table``
     - 4 entries
     - unbounded
     - ABC scorr, then PDR
     - pass
     - 63 s
   * - ``event_deadline_entries4``
     - ``gld_event_table``
     - 4 entries
     - unbounded, k-induction over 12 steps
     - Bitwuzla
     - pass
     - 42 s
   * - ``event_wrap_entries4``
     - ``gld_event_table``
     - 4 entries
     - cover, depth 20 (reached at steps 12 to 15)
     - Yices
     - pass
     - 24 s
   * - ``event_order``
     - ``gld_event_table``
     - 64 entries
     - bounded, depth 10
     - ABC BMC3
     - pass
     - 314 s
   * - ``event_deadline``
     - ``gld_event_table``
     - 64 entries
     - bounded, depth 16
     - ABC BMC3
     - pass
     - 357 s
   * - ``page_alloc_8``
     - ``gld_page_alloc``
     - 8 pages
     - unbounded, k-induction over 3 steps
     - Bitwuzla
     - pass
     - 16 s
   * - ``page_alloc_8_cover``
     - ``gld_page_alloc``
     - 8 pages
     - cover, depth 20 (reached at step 19)
     - Yices
     - pass
     - 11 s
   * - ``page_alloc``
     - ``gld_page_alloc``
     - 512 pages
     - bounded, depth 12
     - Yices
     - pass
     - 21 s
   * - ``page_alloc_8_lost``
     - ``gld_page_alloc``
     - 8 pages, lost pages
     - bounded, depth 15
     - Bitwuzla
     - pass
     - 61 s
   * - ``page_alloc_8_lost_cover``
     - ``gld_page_alloc``
     - 8 pages, lost pages
     - cover, depth 24 (reached at steps 6 and 7)
     - Yices
     - pass
     - 5 s
   * - ``tmr_reg``
     - ``gld_tmr_reg``
     - 4-bit type, upsets
     - unbounded
     - ABC PDR
     - pass
     - 1 s
   * - ``tmr_reg_cover``
     - ``gld_tmr_reg``
     - 4-bit type, upsets
     - cover, depth 6 (reached at steps 3 and 4)
     - Yices
     - pass
     - 2 s
   * - ``secded_64``
     - ``gld_secded_enc`` and ``gld_secded_dec``
     - 64 data bits
     - unbounded
     - Yices
     - pass
     - 102 s
   * - ``secded_36``
     - ``gld_secded_enc`` and ``gld_secded_dec``
     - 36 data bits
     - unbounded
     - Bitwuzla
     - pass
     - 39 s
   * - ``secded_11``
     - ``gld_secded_enc`` and ``gld_secded_dec``
     - 11 data bits
     - unbounded
     - Yices
     - pass
     - 14 s
   * - ``secded_9``
     - ``gld_secded_enc`` and ``gld_secded_dec``
     - 9 data bits
     - unbounded
     - Yices
     - pass
     - 3 s
   * - ``buf_arbiter``
     - ``gld_buf_arbiter``
     - full
     - unbounded
     - ABC PDR
     - pass
     - 5 s
   * - ``buf_arbiter_cover``
     - ``gld_buf_arbiter``
     - full
     - cover, depth 20
     - Yices
     - pass
     - 7 s
   * - ``buf_arbiter_truncate_writer0``
     - ``gld_frag_writer`` and ``gld_buf_arbiter``
     - writer 0
     - unbounded
     - ABC scorr, then PDR, beside a Yices base case to depth 40
     - pass
     - 29 s
   * - ``buf_arbiter_truncate_writer1``
     - ``gld_frag_writer`` and ``gld_buf_arbiter``
     - writer 1
     - unbounded
     - as ``writer0``
     - pass
     - 18 s
   * - ``buf_arbiter_truncate_writer2``
     - ``gld_frag_writer`` and ``gld_buf_arbiter``
     - writer 2
     - unbounded
     - as ``writer0``
     - pass
     - 19 s
   * - ``buf_arbiter_truncate_writer3``
     - ``gld_frag_writer`` and ``gld_buf_arbiter``
     - writer 3
     - unbounded
     - as ``writer0``
     - pass
     - 21 s
   * - ``buf_arbiter_truncate_closing4``
     - ``gld_frag_writer`` and ``gld_buf_arbiter``
     - writer 3, three other done requests
     - unbounded
     - as ``writer0``
     - pass
     - 27 s
   * - ``buf_arbiter_truncate_writer0_cover``
     - ``gld_frag_writer`` and ``gld_buf_arbiter``
     - writer 0
     - cover, depth 40 (24 cycles reached at step 37)
     - Yices
     - pass
     - 28 s
   * - ``buf_arbiter_truncate_closing4_cover``
     - ``gld_frag_writer`` and ``gld_buf_arbiter``
     - writer 3, three other done requests
     - cover, depth 40 (27 cycles reached at step 36)
     - Yices
     - pass
     - 27 s

``make formal JOBS=2`` passed all 28 proofs in 775 s of wall time and about 703 processor
seconds, with two proofs at a time at a load average of 16 to 35, so the times are longer than
on an idle machine. The step must finish within 20 minutes with three jobs on an idle machine.
Each proof of the event table, the FIFO and the page allocator reads ``gld_tmr_reg`` unchanged
and passes with no assumption on the copies. The upset model of ``tmr_reg`` is described in the
Formal proofs README, and the engine and depth choices in the implementation document (section
Formal proofs).

The nine proofs of the buffer port arbiter and the truncation bound each took under 10
processor seconds when run alone.

The arbiter proofs drive every input of ``gld_buf_arbiter`` freely, with no contract on the
requesters. They show that at most one requester is granted in a cycle and only one that asks,
that the port follows the grant, that each slot goes to its owner whenever it asks, and that a
slot its owner leaves unused goes to another requester, an urgent writer first. A reader waits
at most 3 cycles and is granted in the fourth, and a writer at most 7 and is granted in the
eighth, which is the one access in four and in eight cycles of the interface specification
(Buffer port). The cover run reaches each of these worst cases.

The truncation proofs put one ``gld_frag_writer`` with its packer, page chain and share credit
in front of the arbiter, with the round robins of the link table and the descriptor store. They
prove the 24 cycles of the interface specification (Truncation of a bound fragment) for each of
the four writers closing alone, and 27 cycles for writer 3 while the three other writers send
done requests freely, and the covers reach exactly 24 and 27 cycles. These proofs leave open:

* the 27-cycle bound for writers 0 to 2, and the 25 cycles of two writers closing together on
  their own (the 27-cycle proof covers two closing writers with the larger bound),
* urgent writers taking the spare slots by turns,
* the event table, which is assumed to hold its order to stop while the fragment stays open,
* the descriptor store, of which only its round robin and output register are modelled, as read
  from the RTL,
* the descriptor of the done and the words written.

These proofs were also run on copies outside the repository with deliberate test bugs, twelve
in the arbiter and a bound lowered by one in the checker and in the truncation harness. Each of
the six proofs with assertions failed on at least one of them (Formal proofs README, sections
Buffer port arbiter, Truncation bound and Deliberate test bugs).

Known issues
------------

* The model leaves open which of late, duplicate, unmatched, desync and quarantined counts each
  unbound header, and it predicts a missed-accept quarantine only where a test names it. The
  head of the table and the missed-accept rule are therefore checked by the directed tests
  alone.
* The ports do not show when an event becomes waiting, so an event held back with its uplink
  idle is caught only once it passes the latency bounds.

* ``make coverage`` runs each test on its first seed and leaves out the upset tests. Against
  the full run on ``e3b5ed8`` it misses three more lines and one more branch arm (see Coverage),
  and which of the left-out runs reached them has not been measured.
* The coverage runs start from zeroed state, apart from the ``random_init`` tests. Starting all
  runs from Verilator's random values has not been tried on the whole list.
* A coverage build needs the forced include ``dv/coverage_forward.h``, because the classes that
  Verilator generates for the testbench package name the interface class before it is declared.
* The event table and page allocator are proved unbounded at 4 entries and 8 pages. At full
  size their proofs are bounded (depth 10 for the table's order, 16 for its deadline and 12 for
  the allocator) and reach neither a ring wrap nor a reused page. That the small sizes stand
  for the full ones is argued, not proved (Formal proofs README, section Limits).
* Upsets are proved only on a single ``gld_tmr_reg`` with a 4-bit type, as flips of the flops.
  The proofs of the units run without upsets, so the units' handling of an upset, their
  ``tmr_mismatch`` outputs and the ``TMR_CORRECTIONS`` count are checked in simulation only.
* The truncation bound is proved for each writer closing alone (24 cycles) and for writer 3 with
  the three others' done requests first (27 cycles). The 27 cycles of writers 0 to 2, the 25
  cycles of two writers on their own and the turns of urgent writers in the spare slots are not
  proved, and the event table's order to stop is assumed to hold (section Formal proofs).
* The latency growth target is met by silent events of nominal size only. A probe outside the
  test list with a silent event of about 140 uplink words measured 97 cycles of growth with two
  uplinks and 116 with one, more than one event time (section Two uplinks).
* ``skip_latency_growth_cycles`` leaves out the events between the skipped accept and chip 1's
  rejoin, because chip 1 is missing from them. Their latency is not measured.
* The common latency check leaves out an event behind a rejected trigger near a disable, since
  the ports do not tell a rejected trigger from a discarded event. The growth helpers count the
  first word one edge later than the specification's wording of the bound, so a growth figure
  can pass one cycle high.
* ``gld_top_up2_mix`` checks ``EVENTS_DISCARDED`` of each uplink and ``READBACK_OVERFLOWS`` of
  each chip against ranges (their sums are exact), does not hold the babbling chip to strict
  truncation, and checks ``HEALTH`` leniently.
* The top-level error correction tests expected ``ECC_ERROR_INFO`` to hold the first fatal
  error read rather than the first decoded, and within one edge in the reverse of the
  specification's order. They now accept any fatal error that no other was surely reported
  before (``ad91f3c``). No run had failed on it, because each test but
  ``gld_top_ecc_mixed_fatal`` makes fatal errors in one array only, and in that test the first
  fatal error was always an isolated descriptor. No top-level test puts a link and a
  descriptor double error close together, and the one-edge rule is checked only in the buffer
  unit test. A sweep of seeds 3 to 10 also found ``gld_top_ecc_double_fifo`` failing on seeds
  6 and 7, where a flipped FIFO entry was written again before it was read, which the
  specification allows. The test now flips such an entry again (``c5a226f``).
* The two-uplink cover point of a ``MONITOR`` move under way was hit once in ``make coverage`` on
  ``8255e68``, and no discard or cut packet came on uplink 0 in that run. The two upset tests
  with two uplinks have not been run for coverage. The tests added since then were, on
  ``1dafb89`` (section Run order), with the same line, arm and cover point figures.
* ``gld_frag_buffer_truncate_bound`` held a closing writer to the 5-cycle bound when its buffer
  writes were all granted, but did not count a wait of its final link entry in the link table's
  round robin. The writer's token skid buffer moved the timing of seed 3 onto such a close (6
  cycles, 3 of them waiting for the link table), and a probe outside the test list found the
  same on seeds 6 and 13 of the design before the skid buffer. A link write that waits now
  counts as a refused write, as the specification's "every write it asks for" reads. The 24- and
  27-cycle bounds hold on these closes.
* The top-level upset tests flip the writer's token skid buffer in the sweep at a random time,
  and in ``gld_top_upset_units`` with the block idle. No directed test flips a token while it
  waits in that buffer.

Mutation testing
----------------

We check the tests themselves by planting one-line faults in the RTL and making sure that a
test catches each one. These are deliberate test bugs. Each is applied to a copy of the RTL
under ``build/mutants/`` and not to the design in ``rtl/``.

The faults stand in ``dv/mutants/mutants.tsv``, one row each with the file, the line, the old
and new text, the unit and the test that must catch it. ``dv/mutants/draw.sh`` draws the lines
with ``shuf``, whose random bytes come from a fixed key (``dv/mutants/seed.txt`` and the number
of rows already in the table), which makes a draw repeatable. It draws from all unit RTL files
except the packages and the top level, with the common cells and RAM wrappers counted as one
unit. Given a base commit, it draws only from the lines added since that commit, which is how
a feature gets a draw of its own. Half of a draw comes from control logic, which is any line
inside an ``always_ff`` or ``always_comb`` block that assigns or tests a condition. The other
half comes from the remaining lines with an operator. Assertions and the simulation-only blocks
are not drawn. The fault on each line is picked by ``dv/mutants/candidates.py`` from a fixed
list of operators (comparison and logic operators swapped, ``+`` and ``-`` swapped, ``<``
widened to ``<=``, constants flipped, an inversion dropped, an index moved by one, or a
register holding its value).

Every draw was committed with its catching tests before any mutant was run, and the tests were
chosen by reading the line. When the first test missed its row, another test that catches it
was put in, and the row's note names the tests that missed. A row leaves the table only if it
does not build or its line is gone, and then it stays as a comment with the reason. When a
statement is rewritten in another form, its row is re-pointed at the new form with the same
fault. Later draws only add rows. When edits above a line move it, ``dv/mutants/run.sh``
follows the old text to the nearest line within 50 that holds it alone.

A mutant counts as killed only when its test fails by its checks, an assertion or its cycle
watchdog. A build error or a wall-clock time-out is not a kill. ``make mutants-ci`` runs all
rows of the units listed in ``dv/mutants/joined_units.txt`` (now all seven), one row per job
with ``MUTANT_JOBS`` jobs at a time (``JOBS`` by default, one per core). It fails on any
survivor that is neither waived in ``dv/mutants/waivers.txt`` nor proved equivalent in the
same run (see Equivalent mutants below).

Mutation results
~~~~~~~~~~~~~~~~

M001 to M034 were drawn up to release 1.0, and M035 to M046 were drawn over the lines that the
upset protection adds (``dv/mutants/draw.sh 12 59a0281``). Twelve of these 46 rows have left
the table (see the list below it), so 34 remain. Rows whose lines only moved carry their new
line numbers. M008, M012, M014 and M032 now point at the next-state assignment that replaced
their register assignment, with the same fault as before.

``MUTANT_JOBS=3 make mutants-ci`` on commit ``d0f440d`` reports 29 rows killed, three proved
equivalent and two waived, with no row left that is neither killed nor accepted. The run took
329 s of wall clock, of which the proofs took 124 s, while other jobs were loading the machine.
In ``bash .ci/run`` on commit ``e3b5ed8``, after the fragment writer's redesign took out the
line of M034, the step reported 28 rows killed, three proved equivalent and two waived in 249 s.
Later work has moved many lines since, and the notes in ``dv/mutants/mutants.tsv`` say which
rows were re-pointed and why. The tables in this section give every row's file and line as they
stood in the last full run, on commit ``8934551`` (see the draw over the partial last word
below).

.. list-table::
   :header-rows: 1
   :widths: 5 6 22 24 24 14 10

   * - ID
     - Unit
     - Line
     - Old text
     - New text
     - Catching test
     - Result
   * - M006
     - buffer
     - buffer/gld_record_packer.sv:104
     - ``rank = rank + 1;``
     - ``rank = rank - 1;``
     - gld_frag_buffer_exact
     - killed
   * - M007
     - event
     - event/gld_chip_health.sv:251
     - ``if (force_quarantine[c]) begin``
     - ``if (force_quarantine[c + 1]) begin``
     - gld_event_random
     - killed
   * - M008
     - event
     - event/gld_event_ring.sv:100
     - ``count_next = count_q + 1'b1;``
     - ``count_next = count_q - 1'b1;``
     - gld_event_alloc
     - killed
   * - M009
     - regs
     - regs/gld_regs_cam_staging.sv:75
     - ``cam_view = staging.writes[slot].entry;``
     - ``cam_view = staging.writes[slot + 1].entry;``
     - gld_regs_unit
     - killed
   * - M012
     - buffer
     - buffer/gld_frag_writer.sv:396
     - ``fsm_next.flush_due = 1'b0;``
     - ``fsm_next.flush_due = 1'b1;``
     - gld_frag_buffer_deadline_flush
     - killed
   * - M014
     - event
     - event/gld_chip_health.sv:219
     - ``history_next.valid = {history_q.valid[History-2:0], 1'b1};``
     - ``history_next.valid = {history_q.valid[History-2:0], 1'b0};``
     - gld_event_health
     - killed
   * - M015
     - regs
     - regs/gld_regs.sv:138
     - ``strobe_mask[byte_index*8+:8] = {8{pstrb[byte_index]}};``
     - ``strobe_mask[byte_index*8+:8] = {8{pstrb[byte_index + 1]}};``
     - gld_regs_unit
     - killed
   * - M016
     - event
     - event/gld_event_matcher.sv:338
     - ``assign next_allocated = allocate && (tail_entry == next_entry);``
     - ``assign next_allocated = allocate && (tail_entry != next_entry);``
     - gld_event_classify
     - killed
   * - M017
     - buffer
     - buffer/gld_frag_buffer.sv:220
     - ``.buf_write_ready   (buf_write_ready[chip]),``
     - ``.buf_write_ready   (buf_write_ready[chip + 1]),``
     - gld_frag_buffer_exact
     - killed
   * - M019
     - buffer
     - buffer/gld_frag_buffer.sv:201
     - ``.token_valid       (token_valid[chip]),``
     - ``.token_valid       (token_valid[chip + 1]),``
     - gld_frag_buffer_exact
     - killed
   * - M022
     - buffer
     - buffer/gld_frag_buffer.sv:200
     - ``.chip_reset        (chip_reset[chip]),``
     - ``.chip_reset        (chip_reset[chip + 1]),``
     - gld_frag_buffer_reset
     - killed
   * - M023
     - common
     - mem/gld_ram_2p.sv:131
     - ``.A_BIST_EN  (1'b0),``
     - ``.A_BIST_EN  (1'b1),``
     - gld_frag_buffer_exact
     - killed
   * - M024
     - buffer
     - buffer/gld_frag_buffer.sv:205
     - ``.writer_entry      (writer_entry[chip]),``
     - ``.writer_entry      (writer_entry[chip + 1]),``
     - gld_frag_buffer_pressure
     - killed
   * - M025
     - buffer
     - buffer/gld_buf_arbiter.sv:103
     - ``assign urgent_any = (urgent_request != '0);``
     - ``assign urgent_any = (urgent_request == '0);``
     - gld_frag_buffer_pressure
     - killed
   * - M026
     - buffer
     - buffer/gld_frag_reader.sv:434
     - ``assign fetch_last_word = (fetch_word == page_head.last_word);``
     - ``assign fetch_last_word = (fetch_word != page_head.last_word);``
     - gld_frag_buffer_exact
     - killed
   * - M027
     - common
     - mem/gld_ram_2p.sv:132
     - ``.A_BIST_MEN (1'b0),``
     - ``.A_BIST_MEN (1'b1),``
     - gld_frag_buffer_exact
     - waived
   * - M028
     - filter
     - filter/gld_hit_filter.sv:385
     - ``assign s2_trailer = s2_token.kind == TokenTrailer;``
     - ``assign s2_trailer = s2_token.kind != TokenTrailer;``
     - gld_hit_filter_unit
     - killed
   * - M029
     - buffer
     - buffer/gld_frag_buffer.sv:202
     - ``.token_ready       (token_ready[chip]),``
     - ``.token_ready       (token_ready[chip + 1]),``
     - gld_frag_buffer_exact
     - killed
   * - M031
     - event
     - event/gld_chip_health.sv:414
     - ``chip_excluded[c] = (health_q[c] == HealthQuarantined) ||``
     - ``chip_excluded[c + 1] = (health_q[c] == HealthQuarantined) ||``
     - gld_event_health
     - killed
   * - M032
     - rx
     - rx/gld_block_lock.sv:80
     - ``state_next.locked = 1'b0;``
     - ``state_next.locked = 1'b1;``
     - gld_link_frontend_unit
     - killed
   * - M033
     - event
     - event/gld_event_merge.sv:226
     - ``for (int unsigned c = 0; c < NumChips; c++) begin``
     - ``for (int unsigned c = 0; c <= NumChips; c++) begin``
     - gld_event_random
     - waived
   * - M034
     - buffer
     - buffer/gld_frag_writer.sv:158
     - ``low = {1'b0, value[CostW-1:0]} - {1'b0, cost};``
     - ``low = {1'b1, value[CostW-1:0]} - {1'b0, cost};``
     - gld_frag_buffer_credit
     - left the table
   * - M035
     - uplink
     - uplink/gld_uplink_formatter.sv:475
     - ``packet_next.active = 1'b0;``
     - ``packet_next.active = 1'b1;``
     - gld_uplink_random
     - proved equivalent
   * - M036
     - regs
     - regs/gld_regs.sv:416
     - ``tmr_mismatch <= 1'b0;``
     - ``tmr_mismatch <= 1'b1;``
     - gld_regs_unit
     - killed
   * - M037
     - rx
     - rx/gld_link_frontend.sv:107
     - ``block_payload <= '0;``
     - ``block_payload <= block_payload;``
     - gld_link_frontend_reset_state
     - killed
   * - M038
     - buffer
     - buffer/gld_frag_reader.sv:536
     - ``assign fetch_release = page_pop && !page_head.fill;``
     - ``assign fetch_release = 1'b0;``
     - gld_frag_buffer_exact
     - killed
   * - M039
     - event
     - event/gld_chip_health.sv:150
     - ``for (int unsigned c = 0; c < NumChips; c++) begin``
     - ``for (int unsigned c = 0; c <= NumChips; c++) begin``
     - gld_event_health
     - proved equivalent
   * - M040
     - regs
     - gld_trigger_throttle.sv:40
     - ``busy_next = 1'b0;``
     - ``busy_next = 1'b1;``
     - gld_trigger_throttle_unit
     - killed
   * - M041
     - event
     - event/gld_chip_health.sv:334
     - ``.load    (1'b1),``
     - ``.load    (1'b0),``
     - gld_event_merge
     - killed
   * - M042
     - regs
     - gld_trigger_throttle.sv:46
     - ``.RESET_VALUE(1'b1)``
     - ``.RESET_VALUE(1'b0)``
     - gld_trigger_throttle_unit
     - killed
   * - M043
     - common
     - common/gld_tmr_reg.sv:29
     - ``word_t copy_word  [Copies];``
     - ``word_t copy_word  [Copies + 1];``
     - gld_tmr_reg_unit
     - proved equivalent
   * - M044
     - uplink
     - uplink/gld_uplink_sched.sv:405
     - ``.load    (1'b1),``
     - ``.load    (1'b0),``
     - gld_uplink_random
     - killed
   * - M045
     - uplink
     - uplink/gld_monitor_queue.sv:68
     - ``.tmr_mismatch(queue_mismatch[chip])``
     - ``.tmr_mismatch(queue_mismatch[chip + 1])``
     - gld_top_upset_directed
     - killed
   * - M046
     - event
     - event/gld_chip_health.sv:170
     - ``.load    (1'b1),``
     - ``.load    (1'b0),``
     - gld_event_health
     - killed

M047 to M058 were drawn over the lines that the error correction adds
(``dv/mutants/draw.sh 12 bbadbd9``) and committed with their tests in ``1478550`` before any of
them was run. Each row was run alone with ``dv/mutants/run.sh`` on that commit. Eight were
killed by their first test. The other four survived. Three of them are proved equivalent, and
M048 is killed by a directed test written for it.

* M051 widens the column match loop of the SECDED decoder by one pass, which writes only past
  the end of ``data_hit``. eqy proves it equivalent with the decoder at each width in use (64,
  36, 11 and 9 data bits, ``dv/mutants/secded_dec_widths.sv``). The killed row M055 run through
  the same harness was reported not equivalent.
* M047 widens the loop over the global counters by one pass, which writes only past the end of
  their arrays. The first proof, on the whole of ``gld_regs_counters``, ran past the limit of
  900 s, because the induction also carried the registers of the 76 chip counters. The proof
  now runs on a harness that leaves the chip counters unread
  (``dv/mutants/regs_counters_global.sv``), so synthesis removes them, and their constant
  inputs are left out of the name match. The chip counters are therefore not compared, which
  holds here because the row changes only the loop over the global counters and no chip counter
  reads a global register. The proof passes in about 30 s. To see that it can fail, we ran a
  copy of the tree whose loop stops one counter short through the same harness, and eqy
  reported it not equivalent. That copy is a deliberate test bug.
* M057 ties the BIST write enable of the check macro high. The macro takes its BIST inputs
  only while ``A_BIST_EN`` is high, and that pin is tied low, so no simulation can see the
  fault. The proof compares the 2048 x 16 wrapper with a stand-in of the macro that keeps the
  BIST multiplexer and folds every multiplexed input into its output
  (``dv/mutants/ram_1p_2048x16_proof.sv``). The net ``A_BIST_WEN`` itself is left out of the
  name match, and eqy proves the ports and registers equal. No killed row was run through this
  harness to see it fail.
* M048 moves the stranded charge's fall value to the next chip, so the stranded chip's own
  fall value keeps whatever it held before. That value is used only when the chip's spare comes
  back with no grant on the same edge on which its stranded charge moves to lost. The chip is
  then left charged with its old count less one, the next cycle strands that charge again, and
  ``PAGES_LOST`` counts the chain twice. ``gld_frag_buffer_ecc``,
  ``gld_frag_buffer_ecc_directed``, ``gld_frag_buffer_ecc_pool0`` and
  ``gld_top_ecc_double_descriptor`` all missed it, since none of them times a spare return
  against a stranding. ``gld_frag_buffer_ecc_strand_race`` was written for it and kills it. On
  chip 1 and on chip 3, where the mutant writes past the end of the array, the test strands a
  chain of 40 records by a double error in its descriptor and sends an empty fragment whose
  spare comes back at its trailer. The descriptor read is swept over 21 delays after the empty
  fragment's header, so that one step brings the strand onto the edge of the spare's return,
  and the test fails if no step does. Every cycle it checks that free, charged and lost pages
  sum to 512 and that ``PAGES_LOST`` stays within the chain's pages, and after the rebuild that
  no page is used. On M048 it failed all three seeds, with 8 pages lost for a chain of 4.

.. list-table::
   :header-rows: 1
   :widths: 5 6 22 24 24 14 10

   * - ID
     - Unit
     - Line
     - Old text
     - New text
     - Catching test
     - Result
   * - M047
     - regs
     - regs/gld_regs_counters.sv:168
     - ``counter < AllGlobal``
     - ``counter <= AllGlobal``
     - gld_regs_unit
     - proved equivalent
   * - M048
     - buffer
     - buffer/gld_page_alloc.sv:589
     - ``charged_fall[chip] = held_down[chip];``
     - ``charged_fall[chip + 1] = held_down[chip];``
     - gld_frag_buffer_ecc_strand_race
     - killed
   * - M049
     - buffer
     - buffer/gld_page_alloc.sv:743
     - ``chip < NumChips``
     - ``chip <= NumChips``
     - gld_frag_buffer_ecc
     - killed
   * - M050
     - buffer
     - buffer/gld_page_alloc.sv:727
     - ``&& !release_valid``
     - ``&& release_valid``
     - gld_frag_buffer_ecc
     - killed
   * - M051
     - common
     - common/gld_secded_dec.sv:58
     - ``bit_index < DataW``
     - ``bit_index <= DataW``
     - gld_secded_unit
     - proved equivalent
   * - M052
     - regs
     - regs/gld_regs_control.sv:45
     - ``ctrl_word[CtrlReclaim] = reclaim;``
     - ``ctrl_word[CtrlReclaim + 1] = reclaim;``
     - gld_regs_unit
     - killed
   * - M053
     - buffer
     - buffer/gld_page_alloc.sv:529
     - ``+ CountW'(queue.fetch_inflight)``
     - ``- CountW'(queue.fetch_inflight)``
     - gld_frag_buffer_exact
     - killed
   * - M054
     - buffer
     - buffer/gld_desc_store.sv:286
     - ``desc_rsp_valid && status.corrected``
     - ``desc_rsp_valid || status.corrected``
     - gld_frag_buffer_ecc
     - killed
   * - M055
     - common
     - common/gld_secded_dec.sv:68
     - ``|syndrome && !single_error``
     - ``|syndrome || !single_error``
     - gld_secded_unit
     - killed
   * - M056
     - buffer
     - buffer/gld_frag_buffer.sv:245
     - ``assign chain_stored[chip] = ...``
     - ``assign chain_stored[chip + 1] = ...``
     - gld_frag_buffer_ecc
     - killed
   * - M057
     - common
     - mem/gld_ram_1p.sv:95
     - ``.A_BIST_WEN (1'b0),``
     - ``.A_BIST_WEN (1'b1),``
     - gld_frag_buffer_exact
     - proved equivalent
   * - M058
     - buffer
     - buffer/gld_page_alloc.sv:811
     - ``PoolTotalW'(loss.lost) > pool_size``
     - ``PoolTotalW'(loss.lost) >= pool_size``
     - gld_frag_buffer_ecc_pool0
     - killed

Before the draw, the rows of the registers, the throttle and the uplink were re-pointed at
their lines as they stand after the error correction. M036 had moved 162 lines, beyond the
reach of ``run.sh``, and now points at line 914 of ``gld_regs.sv`` with the same text, where
``gld_regs_unit`` kills it.

``taskset -c 2-7 make mutants-ci MUTANT_JOBS=3`` on commit ``f5026bc`` reports 38 rows killed,
five proved equivalent (M039, M043, M047, M051, M057) and two waived, with no row left that is
neither killed nor accepted. The run took 871 s of wall clock, of which the proofs took 680 s
beside the mutant runs, while other jobs were loading the machine. The M047 proof took 81 s of
that. On commit ``7ce8972`` the same step had failed on M047, whose proof ran past 900 s and
set the wall clock at 909 s, and on M048, which no test caught yet. In that run M035 pointed at
the first of the two ``packet_next.active = 1'b0;`` lines of the packet walk, where
``gld_uplink_random`` kills it, because the lines had moved by 19 and the search for the old
text found the nearer copy. The row now points at line 347 again, the default arm that it was
drawn on, where it survives ``gld_uplink_random`` and eqy proves it equivalent as before. With
M035 back on its line the table holds 37 killed rows, six proved equivalent (M035, M039, M043,
M047, M051, M057) and two waived. M035's run and proof were repeated alone (``dv/mutants/run.sh``
and ``dv/mutants/prove.sh``) after the change.

M059 to M070 were drawn over the lines that the second uplink adds
(``dv/mutants/draw.sh 12 d524b1a``), six from control logic and six from the datapath, and
committed with their tests in ``1a599d2`` before any of them was run. Each row was then run
alone with ``dv/mutants/run.sh``, three rows at a time. Eleven were killed by their first test.
M063 survived and is proved equivalent (see Equivalent mutants below).

.. list-table::
   :header-rows: 1
   :widths: 5 6 22 24 24 14 10

   * - ID
     - Unit
     - Line
     - Old text
     - New text
     - Catching test
     - Result
   * - M059
     - uplink
     - uplink/gld_uplink_sched.sv:684
     - ``uplink_counts[u].event_sent = event_sent;``
     - ``uplink_counts[u + 1].event_sent = event_sent;``
     - gld_uplink_dual
     - killed
   * - M060
     - uplink
     - uplink/gld_uplink_sched.sv:699
     - ``events_counted <= '0;``
     - ``events_counted <= events_counted;``
     - gld_uplink_monitor
     - killed
   * - M061
     - event
     - event/gld_event_ring.sv:99
     - ``if (allocate && !free) begin``
     - ``if (allocate && free) begin``
     - gld_event_alloc
     - killed
   * - M062
     - uplink
     - uplink/gld_uplink_sched.sv:686
     - ``uplink_counts[u].uplink_word = uplink_word;``
     - ``uplink_counts[u + 1].uplink_word = uplink_word;``
     - gld_uplink_dual
     - killed
   * - M063
     - regs
     - regs/gld_regs_counters.sv:123
     - ``uplink < NumUplinks``
     - ``uplink <= NumUplinks``
     - gld_regs_uplink
     - proved equivalent
   * - M064
     - event
     - event/gld_event_release.sv:167
     - ``release_event[u].epoch = release_epoch;``
     - ``release_event[u + 1].epoch = release_epoch;``
     - gld_event_random_uplinks
     - killed
   * - M065
     - buffer
     - buffer/gld_buf_arbiter.sv:150
     - ``assign ram_enable = reader_wins || writer_wins;``
     - ``assign ram_enable = reader_wins && writer_wins;``
     - gld_frag_buffer_dual
     - killed
   * - M066
     - regs
     - regs/gld_regs.sv:132
     - ``|| is_uplink_ctrl;``
     - ``&& is_uplink_ctrl;``
     - gld_regs_uplink
     - killed
   * - M067
     - uplink
     - uplink/gld_uplink_formatter.sv:150
     - ``assign drop_word = !enable || (active && dropping);``
     - ``assign drop_word = enable || (active && dropping);``
     - gld_uplink_enable
     - killed
   * - M068
     - buffer
     - buffer/gld_frag_buffer.sv:439
     - ``uplink < NumUplinks``
     - ``uplink <= NumUplinks``
     - gld_frag_buffer_dual
     - killed
   * - M069
     - buffer
     - buffer/gld_frag_buffer.sv:455
     - ``.link_read_grant   (link_read_grant[uplink]),``
     - ``.link_read_grant   (link_read_grant[uplink + 1]),``
     - gld_frag_buffer_dual
     - killed
   * - M070
     - uplink
     - uplink/gld_uplink_sched.sv:266
     - ``command_claim < (CommandCountW + 1)'(CommandDepth)``
     - ``command_claim < (CommandCountW - 1)'(CommandDepth)``
     - gld_uplink_random
     - killed

The kills of M060, M064, M065, M068 and M069 come from assertions in the RTL, the others from
the testbench checks, and M070 from the watchdog of ``gld_uplink_random``, since the truncated
depth leaves no room for a command and no event goes out. M063 widens the loop over the word
and event counts of the uplinks after the first by one pass. The extra pass writes the steps of
the two ``EVENTS_DISCARDED`` counters, and the discard loop below it writes those steps again
on the same edge, so the last write stands. ``gld_regs_uplink``, ``gld_regs_unit``,
``gld_top_registers`` and ``gld_top_up2_registers`` all missed it, as no test can see it.

Before the draw, every row was applied to a copy of the merged design and its line compared
with the line it had on ``d524b1a``. Seventeen rows had only moved and now carry their new line
numbers, and the other 23 had not moved. Five needed more than the search of ``run.sh``:

* M025 had moved 59 lines down when the buffer port arbiter took its frame of eight slots, and
  M036 52 lines down. Both now point at their old text on its new line.
* M035 would again have gone to the nearer of the two ``packet_next.active = 1'b0;`` lines, and
  now points at the default arm on line 372.
* M044 faulted the load of the length sum register, which now stands once per uplink in the
  scheduler's generate block. The nearest ``.load    (1'b1),`` to its old line is the load of
  the request state register, so the row now points at line 340 of the length sum register.
* M050 dropped the inversion of the release term of the strand condition. That term no longer
  compares the owner of the released page and waits for the release path to be empty, so the
  row now drops the inversion of ``!release_valid`` on line 615.

The proof harness of the global counters (``dv/mutants/regs_counters_global.sv``) now drives
the counts of both uplinks and reads all 15 global counters.

The first run of the new rows counted M063 as killed. That kill was false, because the register
test now reads the software header (``sw/gld_regs.h``), and the copies held only ``rtl``,
``dv``, ``tools`` and the Makefile, so every register test failed on the missing header. The
copies now take ``sw`` as well. M036, M063 and M066 were run again alone, and the other
register rows ran in the CI run below. To check that the copies are complete, all 27 catching
tests (73 seeds) were run on an unmutated copy made the same way, and every seed passed.

``MUTANT_JOBS=3 taskset -c 2-7 make mutants-ci`` on commit ``68471d9`` ran all 57 rows and
failed. It reported 48 rows killed, four proved equivalent (M043, M047, M051, M063) and two
waived (M027, M033). The proofs of M035, M039 and M057 ran past their limit of 900 s, so these
three rows survived their tests with no proof passed in the run, and the step counts them as
neither killed nor accepted. The run took 2,981 s of wall clock, of which the proofs took
1,717 s beside the mutant runs. Note that with ``MUTANT_JOBS=3`` the script runs up to three
proofs beside three mutant jobs, and other jobs were loading the machine, whose load average
stood between 34 and 47 when the run ended. The three proofs were then repeated alone with
``dv/mutants/prove.sh`` on the same commit, three at a time, and all of them passed within
292 s. The table therefore holds 48 killed rows, seven proved equivalent (M035, M039, M043, M047,
M051, M057, M063) and two waived. The CI run of ``8255e68`` on eight cores passed as a whole,
``make mutants-ci`` with it, so the step has passed on the full table in one run. That run's log
is not kept, so its count per row is not given here.

M071 to M080 were drawn over the lines added by the partial last word in the descriptor, the
reader of full words, the exact start count, the release FIFOs and the timing fixes that came
with them (``dv/mutants/draw.sh 10 c6518ce``), five from control logic and five from the
datapath. The draw was committed in ``bedf953`` and its catching tests in ``3bfdffe``, before any
of the rows was run. Each row was then run alone with ``dv/mutants/run.sh``, three rows at a
time. Eight were killed by their first test. The other two survived. M079 is killed by another
existing test, and M074 is proved equivalent.

* M079 lets a reader pop its release FIFO whenever it offers a release, whether the release is
  taken or not. ``gld_frag_buffer_exact`` missed it, because with one reader the release
  arbiter always grants that reader and the allocator takes a release on every cycle, so nothing
  changes. With both readers (``gld_frag_buffer_dual``) the reader that loses the round robin
  drops its release. The reader's assertion that an offered release holds, and the testbench's
  check of the pages each chain frees, then fail on all three seeds.
* M074 moves the stranded chip's two-page fall value to the next chip, in the same charge update
  as M048. That value is taken only on an edge with a release and a spare return of the chip and
  no grant, and a strand waits for an empty release path, so on a strand edge the chip's own
  entry is never read. The next pass of the loop writes the next chip's entry again, and the
  pass of the last chip writes past the end. The simulator keeps the old value in the entry that
  the mutant leaves unwritten, but the SystemVerilog reader of eqy turns that path into a
  combinational loop, which eqy refuses. The proof therefore cuts ``charged_fall_two`` in the
  gate, so that it takes a free value on every cycle, and a pass then holds for whatever value
  the loop keeps. ``held_down_two`` is left out of the name match as well, because the gate no
  longer reads its entry of the last chip and synthesis removes that driver. The proof runs on
  the whole allocator at 512 pages with the formal model of the RAM macro. eqy takes the RAM
  array out of the partition, so that both sides read the same data from it, and proves the
  array's inputs equal in partitions of their own. Run alone, the proof passes at depth 1 in
  about 145 s. To see that it can fail, we ran the killed row M048, which leaves the one-page
  fall value unwritten in the same way, through the same script with a proof line of its own
  that cuts ``charged_fall`` instead. Its induction step failed on the next charge of chip 3,
  and the script reported it unproven.

.. list-table::
   :header-rows: 1
   :widths: 5 6 22 24 24 14 10

   * - ID
     - Unit
     - Line
     - Old text
     - New text
     - Catching test
     - Result
   * - M071
     - uplink
     - uplink/gld_uplink_formatter.sv:447
     - ``if (remaining.tail != '0) begin``
     - ``if (remaining.tail == '0) begin``
     - gld_uplink_random
     - killed
   * - M072
     - uplink
     - uplink/gld_uplink_formatter.sv:445
     - ``remaining_next.full = remaining.full - 1'b1;``
     - ``remaining_next.full = remaining.full + 1'b1;``
     - gld_uplink_random
     - killed
   * - M073
     - buffer
     - buffer/gld_page_alloc.sv:348
     - ``chip < NumChips``
     - ``chip <= NumChips``
     - gld_frag_buffer_exact
     - killed
   * - M074
     - buffer
     - buffer/gld_page_alloc.sv:590
     - ``charged_fall_two[chip] = held_down_two[chip];``
     - ``charged_fall_two[chip + 1] = held_down_two[chip];``
     - gld_frag_buffer_ecc_strand_race
     - proved equivalent
   * - M075
     - uplink
     - uplink/gld_uplink_formatter.sv:215
     - ``if (event_waiting && monitor_offered) begin``
     - ``if (event_waiting || monitor_offered) begin``
     - gld_uplink_monitor
     - killed
   * - M076
     - buffer
     - buffer/gld_frag_writer.sv:315
     - ``assign take_page = take_ready && credit_ok;``
     - ``assign take_page = take_ready || credit_ok;``
     - gld_frag_buffer_exact
     - killed
   * - M077
     - buffer
     - buffer/gld_frag_reader.sv:683
     - ``&& !read_tag.valid && ...``
     - ``&& read_tag.valid && ...``
     - gld_frag_buffer_ecc_directed
     - killed
   * - M078
     - uplink
     - uplink/gld_uplink_formatter.sv:672
     - ``assign reads_clear = (read_count == '0);``
     - ``assign reads_clear = (read_count != '0);``
     - gld_uplink_random
     - killed
   * - M079
     - buffer
     - buffer/gld_frag_reader.sv:573
     - ``assign release_take = release_valid && release_ready;``
     - ``assign release_take = release_valid || release_ready;``
     - gld_frag_buffer_dual
     - killed
   * - M080
     - buffer
     - buffer/gld_frag_reader.sv:274
     - ``... && (command_single || !head.open);``
     - ``... && (command_single || head.open);``
     - gld_frag_buffer_exact
     - killed

M078 is caught by an assertion in the scheduler alone, and M077 and M080 by the cycle watchdog
alone. The other six killed rows fail both assertions in the RTL and the testbench checks, and
runs of M071, M072, M076 and M079 also end on the watchdog. M073 reads past the end of the slot
array, where the four-state simulator gives X, so the count of the spares in slots and with it
the free page count become unknown. With M077 the reader no longer reports idle when it is
empty, so the rebuild that the test asks for at idle never starts. With M080 a command for a
chain of more than one page is taken only while a head page is open, and only such a command
opens one, so the first long chain waits for ever and no fragment is read.

``MUTANT_JOBS=3 make mutants-ci`` on commit ``8934551`` ran all 67 rows and passed. It reports
57 rows killed, eight proved equivalent (M035, M039, M043, M047, M051, M057, M063, M074) and two
waived (M027, M033), with no row left that is neither killed nor accepted. Every row stood at
its line, and every older row was killed or proved as before. The run took 241 s of wall clock,
of which the proofs took 198 s beside the mutant runs, on a machine with a load average of
about 1.4 when it started.

These rows have left the table because their lines are gone:

* M001 to M005, M010, M011 and M013 faulted asynchronous reset assignments. Their registers
  are now protected register cells (``gld_tmr_reg``), whose reset value is a parameter of the
  cell, so the assignments no longer exist. M042 plants the same kind of fault in the new form,
  a wrong ``RESET_VALUE`` on the busy register of the trigger throttle.
* M030 left when the fragment writer stopped closing a fragment on a chip reset.
* M018, M020 and M021 left when the share credit, the counters and the bind lookup were
  reworked for timing. M031 to M034 were drawn in place of these four and M030.
* M034 left when the share credit began to take the cost of a kept record on the cycle after
  the record. No row was drawn in its place, and 33 rows remain.

Five of the killed rows were missed by the test first chosen for them. M007 and M024 were then
caught by other unit tests (``gld_event_random`` and ``gld_frag_buffer_pressure``), and M041
by ``gld_event_merge``. M012 survived all fragment buffer tests and the top-level tests we
tried, and M037 survived ``gld_link_frontend_unit``, which checks only the valid flag and the
status in reset. We wrote directed checks for these two in ``dv/unit/mutants/``, next to the
earlier ones for M010, M011 and M018. All of them run in ``make test`` as well, including the
checks whose rows have left the table.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Catches
   * - gld_frag_buffer_deadline_flush
     - With all four chips streaming, chip 0 is truncated by its deadline on
       a cycle when its write queue is full and a word is part filled. The
       partial word must be flushed later and the done request must follow
       within 200 cycles.
     - M012
   * - gld_link_frontend_reset_state
     - Every output of the link front end is zero in reset and for 20 idle
       cycles after it, both from time zero and after a reset that cuts into
       locked traffic with a payload on the block bus.
     - M037
   * - gld_frag_buffer_reset_state
     - All outputs of the fragment buffer and all registers that a writer
       resets are known after reset, with no traffic.
     - M010, M011 (left the table)
   * - gld_frag_buffer_credit_refill
     - With a credit refill above the cost of a record, no record of a
       back-to-back fragment is cut. At half that rate some but not all are
       cut, to show that the limit bites.
     - M018 (left the table)

No existing test closed a fragment by its deadline while the write queue was full, so the
deferred flush in M012 was not exercised.

Equivalent mutants
~~~~~~~~~~~~~~~~~~

Three rows of the draw over the upset protection survive their tests because they do not change
the design, and we prove this with eqy instead of spending a waiver on them. The proofs are
listed in ``dv/mutants/equivalent.txt``. For each one, ``dv/mutants/prove.sh`` writes an
``.eqy`` file into ``build/mutants/equiv/`` that compares the unit read from plain copies
(gold) with the unit read with the row applied to its copy (gate). Every matched net is bound,
so no register is cut and the unit is proved as one sequential partition by k-induction over
the registers of both designs (the ``sby`` strategy with bitwuzla). A pass is an unbounded
proof. Note that the gold registers are unknown until the first reset, and eqy accepts any gate
output while the gold output is unknown. The SystemVerilog reader has no ``$onehot``, so the
script rewrites it into plain operators in gold and gate alike. ``make mutants-ci`` runs the
proofs of the rows that survive and accepts a row only when eqy passes every proof of it. In the
run given under Mutation results the proofs took 124 s of the 329 s of wall clock. To see that
a proof can fail, we ran the killed row M041 through the same script with a proof line of its
own, and eqy reported the two designs not equivalent.

M063 is proved on the same harness as M047. To see that this proof can fail, we ran a copy of
the tree in which the row starts the loop at the first uplink instead, which overwrites the
steps of the two ECC counters. That copy is a deliberate test bug, and eqy reported it not
equivalent.

A mutant that leaves a variable unwritten on some path through an ``always_comb`` block keeps
the old value in the simulator, but the SystemVerilog reader of eqy makes a combinational loop
of it, and eqy stops on the loop. The ``cut`` column of ``dv/mutants/equivalent.txt`` names
such nets of the compared module. ``prove.sh`` cuts each of them in the gate only, so that the
net takes a free value on every cycle. A pass then holds for any value the loop could keep,
which is a stronger claim than the one we need. M074 is the only row proved this way (see the
draw over the partial last word under Mutation results).

.. list-table::
   :header-rows: 1

   * - ID
     - Compared module
     - Why it is equivalent
     - Proof
   * - M035
     - gld_uplink_formatter
     - The mutated default arm of the packet walk runs only while produce is high, which the
       word multiplexer never allows for an unused step.
     - unbounded, k-induction depth 2
   * - M039
     - gld_chip_health
     - The extra loop pass writes only past the end of ``lock_armed_next`` and
       ``lock_timer_next``.
     - unbounded, k-induction depth 2
   * - M043
     - gld_uplink_formatter, and gld_tmr_reg with its default one-bit type
     - The extra element of ``copy_word`` is neither driven nor read. Because the mutant
       changes the shape of ``copy_word``, that net is left out of the name match, and the
       ports and registers are still compared.
     - unbounded, k-induction depth 2
   * - M063
     - regs_counters_global (the event counters with the chip counters unread)
     - The extra loop pass writes the steps of the two ``EVENTS_DISCARDED`` counters, which the
       discard loop writes again later in the same block.
     - unbounded, k-induction depth 2
   * - M074
     - gld_page_alloc
     - The stranded chip's two-page fall value, which the mutant leaves unwritten, is taken only
       with a release, and a strand waits for an empty release path. The gate's
       ``charged_fall_two`` is cut, and ``held_down_two`` is left out of the name match.
     - unbounded, k-induction depth 1

Waivers
~~~~~~~

M027 ties the BIST memory enable of the descriptor RAM macro high. The macro reads that pin
only while its BIST enable is high, which is tied low and checked by the macro model's
assertion (that check kills M023). No functional test can therefore see the pin.

M033 widens a loop over the chips to read a fifth chip past the end of the state array. The
four-state simulator gives X there, the condition is not taken and the table behaves as before.
No test in that simulator can therefore see it. In a netlist the read could return any value,
which is why the original bound matters.

No mutant run showed a fault in the RTL itself.
