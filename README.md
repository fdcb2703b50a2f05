# Gilding-EVB

Gilding-EVB is a four-chip pixel data aggregator and event builder for a 130 nm
data-concentrator ASIC (IHP SG13G2, one 80 MHz clock). It takes four 1.28 Gb/s chip links,
matches each chip's fragments to the L1 accepts of the timing system, and sends whole events in
L1 ID order on two 2.56 Gb/s uplinks, balanced by the low bits of the L1 ID (out of reset every
event goes to uplink 0). A chip that misbehaves loses only its data. Each chip has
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
- Two uplinks (`up_data`, `up_valid`, `up_ready` over `NumUplinks = 2`), each with its own
  backpressure, release pointer, job queue of four events, buffer reader and formatter.
  `UPLINK_MAP` names the uplink of each event from the four lowest bits of its L1 ID and is
  applied per configuration epoch, with the reset value 0x0000 sending everything to uplink 0.
  Each uplink keeps L1 ID order, and a stalled uplink holds only its own events.
  `UPLINK_CTRL.ENABLE` turns an uplink off at once, and its events are then drained and counted
  in `EVENTS_DISCARDED`. `UPLINK_CTRL.MONITOR` moves the monitoring class between the uplinks
  without splitting or repeating a packet. The buffer SRAM port gives each reader one access in
  every four cycles and each writer one in every eight.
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
corrupted-fragment bits 19:16 to the first trailer word of every packet. A corrupted
descriptor and a corrupted chain of one chip found on the same edge count as two fragments in
`FRAGMENTS_CORRUPTED` (they counted as one before `e6cab94`), and the specification now gives
a truncated writer 5 cycles to done only while it is granted every write it asks for, and up to
24 cycles when both readers and the other writers claim their own slots of the buffer port, plus
one cycle for each other writer's done request taken first.

The second uplink then came as the third feature after release 1.0. It raised the ID
register's version to 3, made the status packet 7 words long with the events sent on each
uplink, split `EVENTS_SENT` and `UPLINK_WORDS` per uplink and added `UPLINK_MAP`,
`UPLINK_CTRL` and `EVENTS_DISCARDED`. At the reset map every event goes to uplink 0,
with `up_valid[1]` low. The figures below were
measured on the present design (the commit is named with each figure in the verification and implementation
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

A full run of `bash .ci/run` on a clean clone of `4cbfa6b` passed in 60 minutes on this
machine's cores (see the known issues for how the cores were shared). The tools behind each step, their versions and their commands are in
`tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Tests | all pass | 313 runs of 143 tests on `3f03b1d`: 311 pass, and `gld_top_ecc_up2_random` and `gld_top_ecc_mixed_map0` failed on seed 1 by the rebuild fault, listed as known failures there. With the rebuild fix and its test (`626d264`, `a9e060d`) those two pass on all seeds, with every `gld_top_ecc_*` run and every buffer unit test, and the new `gld_frag_buffer_ecc_rebuild_race` fails without the fix. Before two uplinks, 225 runs of 106 tests passed on `4cbfa6b` | `make test` |
| Trailer to first uplink word, uplink idle | at most 32 cycles | 21 to 26 cycles over all tests; with two uplinks 21 to 26 cycles on each (`gld_top_up2_*`, `make test` in `.ci/run` on `910cdd0`) | `make test` |
| Uplink payload with backlog | at least 95% of cycles | 100%, and 100% on each uplink with both backlogged (`gld_top_up2_stall_reject`) | `make test` |
| Silent chip, close after the deadline | at most 16 cycles | 6 cycles, and 6 cycles on each uplink (`gld_top_up2_silent_chip`) | `make test` |
| Latency growth of other events, silent or skipping chip | at most one event time (80 cycles) | 22 to 47 cycles; with two uplinks no event of either uplink passed the 32-cycle baseline, so the figure stayed at its floor of -1 | `make test` |
| Regions lost by good chips with one chip babbling | none | none over 23,000 triggers, also with upsets injected over 1,000 (`make test` on `4cbfa6b`); none over 100,000 triggers (`make targets` on `4cbfa6b`, every target of that step met) | `make test`, `make targets` |
| Single-copy upsets | no effect at any port, each counted in `TMR_CORRECTIONS` | every event word equal to the reference model and every count exact in all upset runs, every protected register flipped in traffic by `gld_top_upset_sweep` | `make test` |
| Single SRAM errors | corrected, no effect at any port but `ECC_CORRECTED` | every event word equal to the reference model and `ECC_CORRECTED` exact over flips in every array (`gld_top_ecc_random`, `gld_frag_buffer_ecc`) | `make test` |
| Double SRAM errors | order, framing and page ownership kept | each outcome of the specification's table checked word for word, free and lost pages summing to 512, every page free again after a rebuild | `make test` |
| ECC counters and status from random SRAM contents, no injection | all zero | all zero (`gld_top_ecc_random_start`) | `make test` |
| RTL line and branch coverage | at least 90% | not measured with two uplinks (known issues); 99.6% of lines (2,107 of 2,115), 98.6% of branch arms (507 of 514), 43 of 43 cover points on `4cbfa6b` with one | `make coverage` |
| Mutants | every one killed, at most two waived | 57 rows with the 12 of the second uplink's draw (M059 to M070): 48 killed, 7 proved equivalent, 2 waived. In one `make mutants-ci` on `68471d9` with three jobs under load, 48 were killed and 4 proved, and the proofs of M035, M039 and M057 passed the 900 s limit and passed alone on the same commit (292 s), so the step has not passed in one run with two uplinks (known issues) | `make mutants-ci` |
| Proofs | all pass | 19 of 19 on `32178ce` (997 s with three jobs under load) and again after the rebuild fix on `626d264`, with the event table's two release pointers (each release on its epoch's uplink, with its accept's L1 ID, slots freed in order and only when released), the SECDED codec at all four widths and the page allocator with lost pages and the rebuild | `make formal` |
| Setup slack, full-size synthesis at the slow corner | not negative | +1.59 ns (layout estimate), -0.82 ns (ideal clocks) on `f4f7279` with two uplinks, missed (known issues); +1.41 ns and -0.44 ns on `e6cab94` with one | `make synth` |
| Copies of every protected bit in the netlist | three | three for all 17,408 bits (52,224 flops) on `f4f7279` | `make synth` |
| Unit layouts at the slow and fast corners | all nets routed, no DRC, no negative slack | met on all seven units; the event core, the fragment buffer with its seven macros (2200 x 1800 um), the uplink scheduler and the registers on `f4f7279`, the other three on `9ad6fb2` | `make pnr` |
| Smallest distance between two copies of one bit | reported | 7.56 um (two rows), no copies abutting | `make pnr` |
| Equivalence of synthesized and routed netlists | proved | all twelve parts of the full-size design on `f4f7279`, eleven in one `make equiv` and the event core, which ran out of the checker's time there, in `make equiv-part` with two threads; every routed unit proved; the flat netlist not proved (known issues) | `make equiv`, `make equiv-part`, `make pnr` |
| Gate-level test with upsets and SRAM errors | passes | passed on the netlist of `f4f7279`, 10 of 10 copy upsets repaired (two on uplink 1 and reader 1, idle in that test), one single error corrected and one double error flagged, control outputs of both uplinks known on all 582 edges after reset | `make gls` |

The verification and implementation documents give the details and say what was not run.

## Known issues

- `make synth` misses the clock with ideal clocks, after two attempts with two uplinks. The
  first gave -0.82 ns on `f4f7279` (layout estimate +1.59 ns, 25 endpoints), at the page
  allocator's lost-page count, from a chip's chain register through the strand choice and a
  ripple sum, and at the bit-mask pins of the check-bit macro (-0.18 ns), whose path meets
  after layout. The second formed each chip's sum beside the choice, a change proved
  equivalent to the allocator it replaced. It gave the best figure, -0.55 ns (estimate
  +1.07 ns), but moved the worst path into the event table's deadline adder, whose RTL had not
  changed, and the total negative slack grew from -7.6 ns to -181.5 ns, so we did not take it.
  With one uplink the miss was -0.44 ns on `e6cab94`, in chip 2's record unpacker. Every
  unit meets both corners after layout.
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
  there can spoil one read. The error correction does not cover three or more flips in one
  codeword, the flop arrays, or faults of a macro's address decoder (specification, section
  Error correction).
- `PAGES_LOST` is checked during traffic only in two top-level tests, and at idle at the end of
  every other top-level test. Two chains ending on adjacent edges with pages lost are tested in
  the buffer unit (`gld_frag_buffer_chain_pair`), not at the top level.
- The 24-cycle truncation bound is derived by hand from the RTL and checked in simulation only.
  The buffer test checks every truncation against it, and against the 5 cycles where every
  write was granted. `make test T=gld_frag_buffer_truncate_bound` sweeps each writer over the
  frame phases with the port full and reaches 24 cycles, but no formal proof covers the bound.
- The error correction as it first landed carried a fault in the lost-page rebuild. A writer
  could be granted its spare page on the cycle that asked for the rebuild, so the drain ran with
  a page out, held that writer's next grant and never ended, and traffic stopped. The allocator
  now holds grants for a cycle and starts the drain only if the buffer is still idle.
  `gld_frag_buffer_ecc_rebuild_race` fails on the design before the fix, also on `d524b1a`, and
  `gld_top_ecc_up2_random` seed 1 found it at the top level. The layout, the routed-netlist
  proof and the part-by-part equivalence of the fragment buffer were run on the design before
  this fix, which added one protected bit.
- The buffer unit test `gld_frag_buffer_ecc` expects every fatal SRAM error to be reported on
  its own, while the specification reports only the descriptor when a descriptor and a link
  entry fail on one edge. A changed random stream showed this on seed 2. The present seeds do
  not meet it, so the testbench fault is hidden, not fixed.
- The two-uplink babbling-chip run of `make targets` (`gld_top_up2_babble_long`, 100,000
  triggers with the even map and twice the reset credit rate) was not run to its end. Its
  2,000-trigger form `gld_top_up2_babble_short` passes in `make test` with no region lost by
  the good chips.
- `make model` was not run end to end with its final run sizes and limits. Each of its five
  runs passed on its own at those sizes under load (protocol model document), and the smaller
  sizes leave out chip faults together with stalls, and rejects in the cycle model.
- The gate-level test sends no event on uplink 1, so its upsets of uplink 1's and reader 1's
  state only show that an idle copy is repaired. The upset tests at the RTL flip every target
  of the new state while uplink 1 sends (`gld_top_upset_up2_sweep`).
- `make equiv` did not prove the event core in one call with one thread a part: the checker
  ran out of its 1,800 s there, and `make equiv-part PART=gld_event_core` with two threads
  proved it in 1,037 s.
- The top level has not been laid out as a whole. Each unit is laid out alone from one
  configuration and one constraint file, and the paths between units are covered only by the
  port budgets of that file. No DRC or LVS beyond the router's checks has been run.
- The fragment buffer synthesized alone grew from 45,222 to about 75,600 cells with the writer
  split and the error correction, for 7,898 flops against 7,212, while the full-size netlist
  grew by only about 18,000 cells. Where the unit's synthesis spends them was not examined.
- A header that a chip sent before it saw a resync request but that arrives after it can set a
  wrong tag offset at rejoin. The specification puts the remedy on the chip (keep the tag
  counter for queued fragments). Headers that arrived before the request no longer count.
- A rejoining header that meets a quarantine by the chip's own health (lock loss) on the same
  edge has no test. The forced case is tested and the quarantine wins.
- The quota at the spare grant has no formal property. The event table and page allocator are
  proved unbounded at 4 entries and 8 pages only. At full size their proofs are bounded and
  reach neither a ring wrap nor a reused page, and the event table's order proof with two
  release pointers is bounded at depth 10 (it was 16 with one), because depth 11 took more
  than ten minutes.
- Mutant M034 left the table because its line is gone in the fragment writer's redesign, and
  no row was drawn in its place. Two mutants are waived with their reasons in the verification
  document (section Waivers), and the rest that survive are proved equivalent by eqy in each
  run.
- CI misses both of its times, after a second attempt. `bash .ci/run` on a clean clone of
  `4cbfa6b` passed in 60 minutes with up to 8 cores against the half hour (tests 1,176 s on six
  cores, coverage 1,262 s, then the mutants beside the proofs, whose 8-page allocator proof took
  1,157 s alone). Held to two cores (`taskset -c 0,1`) it had run 114 minutes when its coverage
  step ended (tests 3,188 s, coverage 3,674 s) and was stopped there, against 100. The tests
  and coverage need 93 minutes of two fully busy cores, so a machine with two cores would run
  CI past two hours (verification document, section Run order). With two uplinks no complete `bash .ci/run`
  was timed. The test list grew to 313 runs of 143 tests, and a run on a loaded machine was
  stopped in its test step (verification document, section Run order).
- `make mutants-ci` with two uplinks has not passed in one run. With three jobs on a loaded
  machine, three equivalence proofs passed the step's 900 s limit and passed alone afterwards.
  The step runs its proofs beside its mutant runs, so under load they share the cores.
- `make coverage` was not measured on the two-uplink design. A run on `910cdd0` was still
  compiling its top-level testbenches when the figures were written, because the two-uplink
  design makes Verilator's largest generated file (about 12 MB) take more than 20 processor
  minutes at `-O1`. The new tests' unit testbenches pass under Verilator (the buffer, uplink,
  event and register tests); the top-level two-uplink tests have not been run under it, and
  the seven new cover points of the two uplinks have not been seen hit.
- Coverage runs each test on its first seed and starts from zeroed registers except in the
  random-start tests. `gld_top_babble_rejoin`, `gld_top_random_traffic_sva` and the seven
  upset tests stay out of coverage for their run time (`dv/coverage_skip.txt`). A coverage run on
  `1bc4c82` with the upset tests put back missed the same lines and arms, so none is reached
  only by them, but `gld_top_upset_random` passed the wall-clock limit there and its share was
  not measured. No run with all seeds was made on the present RTL.
