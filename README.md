# Gilding-EVB

Gilding-EVB is a four-chip pixel data aggregator and event builder for a 130 nm
data-concentrator ASIC (IHP SG13G2, one 80 MHz clock). It takes four 1.28 Gb/s chip links,
matches each chip's fragments to the L1 accepts of the timing system, and sends whole events in
L1 ID order on one 2.56 Gb/s uplink. A chip that misbehaves loses only its data. Each chip has
a buffer guarantee and a state in each event, and a health state lets the event builder stop
waiting for it.

```
 link[c] 16b  +-----------+   +---------+   +--------+   +-------------+
 ------------>| link      |-->| fragment|-->| hit    |-->| writer[c]   |---+   (x4)
              | front end |   | parser  |   | filter |   |             |   |
              +-----------+   +---------+   +--------+   +-------------+   v
                   | lock         | bind         ^ answer      | done  +------------+
                   v              v              |             v       | fragment   |
 resync_req <- chip health <- event matcher -----+---> event table     | buffer     |
                                  ^                       | release    | 512 pages  |
                 l1a (L1 ID, BCID)+                       v            +------------+
                                              uplink scheduler <-- reader    |
 APB <-> registers and counters               and formatter                  |
         busy <- trigger throttle                 | up_data 32b valid/ready
                                                  v
```

## Features

- Four link front ends: 16-to-66-bit gearbox, block lock with slip, x^58+x^39+1
  descrambler, lock-loss and bit-error counts.
- Fragment parsers that unpack one region record per cycle, with header, trailer, region
  count and CRC-32 checks, and truncation and lost-fragment accounting after a lock loss.
- Hit filters with a 64-entry hot-pixel CAM per chip, a ToT threshold and a per-fragment region
  cap that truncates rather than stalls.
- A 64-entry event table in L1 ID order with full L1 ID matching of 8-bit tags, per-entry
  deadlines (1 to 65,535 cycles, 2,000 after reset), skip marking and same-cycle merge rules.
- A 32 KiB fragment buffer of 512 pages in SRAM macros, with per-chip guarantees, a shared pool
  under a dynamic threshold and a per-chip share credit on the uplink.
- Chip health (normal, suspect, quarantined, resyncing) with resync requests and rejoin at an
  event boundary.
- An uplink scheduler that formats events and monitoring packets with a CRC-32 trailer and
  shares the uplink 15 to 1 by deficit round robin.
- APB4 registers with shadowed configuration applied per event, and per-chip and global
  counters. The C register header is `sw/gld_regs.h`.
- Upset protection: the event table, every state machine, the pointers, counts and credits,
  every field carried between units that names an entry, chip, page, epoch or length, the
  uplink output stage and the configuration are held in three copies with a bitwise vote that
  repairs an upset copy on the next edge. The reset synchronizer has three voted chains.
  Corrections are counted in `TMR_CORRECTIONS` and flagged in `STATUS.TMR_UPSET`. In the
  layout, the three copies of a bit sit in row bands of their own.
- Error correction on every SRAM: the buffer words as two interleaved (72,64) SECDED
  codewords with their check bits in a seventh macro, and the page link table, the
  returned-page FIFO and the descriptors in the spare bits of their macros. Single errors are
  corrected and counted, a double error marks the chip's fragment in the event trailer, and
  pages cut off by a lost descriptor or link are counted as lost and given back by a rebuild of
  the free store when the buffer is idle (`CTRL.RECLAIM` forces one).

The block is specified by the Gilding-EVB interface specification. The microarchitecture, the
design review, the protocol models, the test plan, and the verification and implementation
results are the other documents in `doc/`.

## Release

Release 1.0 was cut from commit `59a0281`. Since then the upset protection and the error
correction of the SRAMs have been added, the fragment buffer decides its quota when a writer is
granted its spare page, and the rejoin after a resync takes only headers from after the
request. The error correction raised the ID register's version to 2 and added the
corrupted-fragment bits 19:16 to the first trailer word of every packet. The figures below were measured on the
present design (the commit is named with each figure in the verification and implementation
documents), beside those of release 1.0 where they differ, and the known issues below stand
for it.

Release 1.0 carried a fault in the chip health unit. A resyncing chip could rejoin on a header
whose last word had arrived up to a few edges before its `resync_req` pulse, while the header was
still inside the block. A chip that counts anew at the request then rejoined with its old tag
offset and was missing from later events until its health quarantined it again, and the reference
model's region count for it no longer balanced. The design now stamps each header with the
chip's resync count at the link and rejoins only on a header from after the request, as the
specification (Chip health) requires. `gld_top_rejoin_after_request` fails on release 1.0 and
passes now, and `gld_top_quarantine_release` passes on the seeds that failed.

## Building and testing

The test command is `bash .ci/run`. It installs the Debian packages it needs, checks that the
tools are on PATH, and runs lint, the tests, the elaboration checks, coverage, the proofs and
the mutants. The make targets can also be run one by one:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make test` | unit and top-level tests on fixed seeds in the simulator, assertions on |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets, and reads that can pass the end of an array |
| `make coverage` | the test list under Verilator, each test on its first seed, with line, branch and cover point coverage, less the tests of `dv/coverage_skip.txt` |
| `make formal` | SymbiYosys proofs of the FIFO, the event table, the page allocator with lost pages and the rebuild, the protected register and the SECDED codec |
| `make mutants-ci` | the deliberate one-line faults of the mutation table, each against its test, and the equivalence proofs of those that no test can catch |
| `make model` | the two Murphi protocol models (rumur, not run in CI) |
| `make targets` | the tests that measure the requirement targets, with the 100,000-trigger run |
| `make synth` | full-size synthesis at the slow corner |
| `make pnr`, `make equiv`, `make gls` | unit-by-unit layout, equivalence part by part, and the gate-level test |

A full run of `bash .ci/run` on a clean clone of `0473e47` passed in 43 minutes on 8 cores with
no other job on the machine (tests 722 s with lint 81 s and elab 1 s beside them, coverage
1,516 s, mutants 277 s with the proofs beside them, 333 s). An earlier run on `e3b5ed8`, with two
layouts and an equivalence run sharing the machine, took 53 minutes. The tools behind each step, their versions and their commands are in
`tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Tests | all pass | 189 runs of 88 tests pass in `.ci/run` on `0473e47`; 20 further seeds of every quarantine and resync test pass | `make test` |
| Trailer to first uplink word, uplink idle | at most 32 cycles | 21 to 26 cycles over all tests | `make test` |
| Uplink payload with backlog | at least 95% of cycles | 100% | `make test` |
| Silent chip, close after the deadline | at most 16 cycles | 6 cycles | `make test` |
| Latency growth of other events, silent or skipping chip | at most one event time (80 cycles) | 22 to 47 cycles | `make test` |
| Regions lost by good chips with one chip babbling | none | none over 2,000 triggers, also with upsets injected over 1,000 (`make test`); none over 100,000 in release 1.0 (`make targets`, not rerun) | `make test`, `make targets` |
| Single-copy upsets | no effect at any port, each counted in `TMR_CORRECTIONS` | every event word equal to the reference model and every count exact in all upset runs, every protected register flipped in traffic by `gld_top_upset_sweep` | `make test` |
| RTL line and branch coverage | at least 90% | 99.5% of lines, 98.1% of branch arms, 43 of 43 cover points on `e3b5ed8` (release 1.0: 99.2% and 97.7%) | `make coverage` |
| Mutants | every one killed, at most two waived | 28 killed, 3 proved equivalent, 2 waived on `e3b5ed8` | `make mutants-ci` |
| Proofs | all pass | 13 of 13 on `e3b5ed8`, with single-copy upsets on the protected register | `make formal` |
| Setup slack, full-size synthesis at the slow corner | not negative | +1.70 ns (layout estimate), +0.31 ns (ideal clocks), met; with upset protection before the redesign +0.02 ns and -2.69 ns | `make synth` |
| Copies of every protected bit in the netlist | three | three for all 15,153 bits (45,459 flops) | `make synth` |
| Unit layouts at the slow and fast corners | all nets routed, no DRC, no negative slack | met on all seven units, the five that changed laid out again on `9ad6fb2` | `make pnr` |
| Smallest distance between two copies of one bit | reported | 7.56 um (two rows), no copies abutting | `make pnr` |
| Equivalence of synthesized and routed netlists | proved | all twelve parts of the full-size design proved (every unit alone, the hit filter for each chip, the throttle, the top level with these as boxes) on `e3b5ed8`; every routed unit proved; the flat netlist not proved (known issues) | `make equiv`, `make pnr` |
| Gate-level test with single-copy upsets | passes | passed on the netlist of `9ad6fb2`, 8 of 8 upsets repaired, control outputs known on all 554 edges after reset | `make gls` |

The verification and implementation documents give the details and say what was not run.

## Known issues

- The flat full-size netlist with upset protection is not proved equivalent. The check's
  control rule finds no partner for copy flops whose reset value is 1: synthesis stores them
  inverted in flops with a clear, and at the top level that clear comes from the vote of the
  reset synchronizer chains, not from a port. `make equiv` therefore proves the design part by
  part (every unit alone, the hit filter for each chip, the trigger throttle, and the top level
  with these as boxes), and fails unless every part is proved.
- The bind-answer case of the directed upset test holds its request in the queue by forcing the
  filter's output ready and the writer's token valid low for up to 24 cycles, because no
  stimulus at the ports was found that holds a bind answer there.
- An upset of a payload register is not corrected. In the record unpacker's work buffer it can
  misframe the records of one fragment without a CRC error (specification, section Upset
  protection). Upsets are proved formally only on the protected register cell itself, and the
  units' handling of them is checked in simulation. The registered read selects of the APB
  registers are not protected either, because they are reloaded on every edge, so an upset
  there can spoil one read.
- The top level has not been laid out as a whole. Each unit is laid out alone from one
  configuration and one constraint file, and the paths between units are covered only by the
  port budgets of that file. No DRC or LVS beyond the router's checks has been run.
- A header that a chip sent before it saw a resync request but that arrives after it can set a
  wrong tag offset at rejoin. The specification puts the remedy on the chip (keep the tag
  counter for queued fragments). Headers that arrived before the request no longer count.
- A rejoining header that meets a quarantine by the chip's own health (lock loss) on the same
  edge has no test. The forced case is tested and the quarantine wins.
- The quota at the spare grant has no formal property, and the page allocator proof covers
  ownership only. The event table and page allocator are proved unbounded at 4 entries and 8
  pages only. At full size their proofs are bounded (depths 16 and 12) and reach neither a ring
  wrap nor a reused page.
- Mutant M034 left the table because its line is gone in the fragment writer's redesign, and
  no row was drawn in its place. Two mutants are waived with their reasons in the verification
  document (section Waivers), and the rest that survive are proved equivalent by eqy in each
  run.
- CI takes 43 minutes on an idle 8-core machine (`.ci/run` on `0473e47`), over the half hour
  it aims at, against 41 to 47 before the upset binds left the ordinary builds. Most of it is
  coverage (1,516 s), whose top-level Verilator builds take most of the step, and the tests
  (722 s), which end with `gld_top_babble_rejoin` (about 560 s alone).
- Coverage runs start from zeroed registers except in the random-start tests.
  `gld_top_babble_rejoin` and `gld_top_random_traffic_sva` stay out of coverage for its run
  time (`dv/coverage_skip.txt`), and `gld_top_babble_rejoin` can pass the simulator's
  wall-clock limit of a run on a heavily loaded machine.
- Error correction on the SRAMs of the fragment buffer is not built yet. An upset in the
  fragment buffer, the link table, the returned-page FIFO or the descriptors is not covered.
  The SECDED encoder and decoder are in `rtl/common` with their unit test and proofs, but no
  array uses them yet.
