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
  every four cycles and each writer one in every eight. The payload words of a fragment's
  partial last buffer word travel in its descriptor, so a reader reads only full buffer words
  and keeps its uplink busy on its own slots under any traffic, and an event starts once its
  reader has read the first of them. No packet has an idle cycle inside it.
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
with `up_valid[1]` low. Each figure below names the commit it was measured on. Those of
`2cc3f29` and the commits named with it hold the present RTL, and the others were measured
before it and were not repeated, among them the 100,000-trigger runs of `make targets`. The
known issues below stand for the present design.

Since then every valid/ready and request/answer crossing between the units of `gld_top` starts
or ends at a register of one side, so no path runs through the logic of two units in one cycle
(implementation document, section Unit boundaries). Each writer takes its tokens through a
two-entry skid buffer with a registered ready, the matcher, the fragment reader and the uplink
scheduler take their requests through skid registers, the monitoring class offers its packet
from a register, and the CAM read, the injection take, the truncation order and
`old_epoch_open` are registered. At the ports this adds up to three cycles from an event's last
trailer to its first uplink word and two from the deadline to a silent chip's close, within the
specification's 32 and 16, and a forced quarantine reaches a bound writer one cycle later. The
event table and the register file are split into modules of their own with no change of
behaviour, and every RTL file is in Verible's format, which `make lint` checks.

Each fragment's partial last buffer word then moved into its descriptor. Before, each reader
read every buffer word, so a fragment of `4n - 3` payload words cost a whole port access for one
payload word. A backlog of such fragments drained while the chips sent long fragments needed more
port accesses than there are, so the uplinks waited between packets, and the formatter started
events on an estimate of its reader's lead that a wait of the reader at the page-release port
could break, which put idle cycles inside packets. Now the writer also puts the one to three
payload words of a partial last word into the descriptor, under its SECDED codeword, which grew
to (141,132) in five macros. The reader reads only full buffer words, frees a page with no full
word without reading it, and asks for the port whenever it has a word and room. The formatter
takes the partial words from the job and starts an event once its reader has made one read of
it, counted exactly from `read_fetched`. Software sees two changes: a flip in the buffer copy of
a partial last word is never read, and a double error in a descriptor also costs the partial
word's payload words (the fragment goes out empty, as before). An `ECC_INJECT` request therefore
passes over partial last words and goes into the next full buffer word, so that a flip whose
`ARMED` has cleared is read and counted once its event has been sent or discarded, unless a
double error ended the reads of its fragment first (specification, Error injection).
`gld_top_up2_port_saturated`, `gld_top_up2_random_late_answers`, `gld_top_up2_answer_bursts`
and `gld_top_up2_backlog_bursts` fail on the design before the change and pass now, and every
top-level test checks both the idle cycles inside packets and the wait between packets.

The error correction as it first landed carried a fault in the lost-page rebuild. A writer
could be granted its spare page on the cycle that asked for the rebuild, so the drain ran with a
page out, held that writer's next grant and never ended, and traffic stopped. Since `626d264`
the allocator holds grants for a cycle and starts the drain only if the buffer is still idle.
`gld_frag_buffer_ecc_rebuild_race` fails on the design before the fix.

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
| `make formal` | SymbiYosys proofs of the FIFO, the event table, the page allocator with lost pages and the rebuild, the protected register, the SECDED codec, the buffer port arbiter and the truncation bound |
| `make mutants-ci` | the deliberate one-line faults of the mutation table, each against its test, and the equivalence proofs of those that no test can catch |
| `make model` | the two Murphi protocol models (rumur, not run in CI; its limits are wall-clock times that need several verifier threads, `JOBS`) |
| `make targets` | the tests that measure the requirement targets, with the 100,000-trigger run |
| `make synth` | full-size synthesis at the slow corner, which fails on negative setup slack with ideal clocks or by the layout estimate |
| `make pnr`, `make equiv`, `make gls` | layout of each of the nine units at both corners, failing on any unit that misses, equivalence part by part, and the gate-level test |

CI starts coverage and the proofs beside the tests, each with a quarter of the cores, and gives
coverage every core once the tests end. The tools behind each step, their versions and their
commands are in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Tests | all pass | 383 of 383 runs of 169 tests passed in `make test` in the CI run of `1cd9499` (eight jobs, 682 s), with no known failure. Every top-level test checks that no packet has an idle cycle inside it and that no uplink waits between packets once the next event is due by the latency bounds (specification, Sharing an uplink) | `make test` |
| Trailer to first uplink word, uplink idle | at most 32 cycles | 24 to 31 cycles over all tests (`make test` in the CI run of `057a583`); 28 in both 100,000-trigger runs, with no wait between packets (`make targets` on `44e300f`) | `make test`, `make targets` |
| Uplink payload with backlog | at least 95% of cycles | 100% in every test that measures it, on each uplink with both backlogged (`gld_top_up2_stall_reject`), and with both readers draining backlogs of `4k - 3`-word fragments while the four chips send long fragments at full link rate (`gld_top_up2_port_saturated`, 87% to 95% before the partial last word moved into the descriptor), in `make test` in the CI run of `057a583` | `make test`, `make targets` |
| Silent chip, close after the deadline | at most 16 cycles | 8 and 9 cycles, and 8 on uplink 0 and 9 on uplink 1 (`gld_top_up2_silent_chip`), in the CI run of `057a583` | `make test`, `make targets` |
| Latency growth of other events, silent or skipping chip | at most one event time (80 cycles) | silent chip 25 cycles over 184 events; skipping chip 47 and 50 cycles over 258 and 257; with two uplinks 9 and 11 cycles on uplink 0 (191 events) and 7 and 19 on uplink 1 (190), with events right behind the silent one on its own uplink and on the other (`make test` in the CI run of `057a583`). A larger silent event grows it past the bound (known issues) | `make test` |
| Regions lost by good chips with one chip babbling | none | none over 100,000 triggers with one uplink, and none over 100,000 with two at the even map and twice the reset credit rate, 50,000 events on each uplink (`make targets` on `44e300f`, every target of that step met, 21 min on eight cores); none over 2,000 and 23,000 in `make test` in the CI run of `057a583` | `make targets`, `make test` |
| Single-copy upsets | no effect at any port, each counted in `TMR_CORRECTIONS` | every event word equal to the reference model and every count exact in all upset runs, every protected register flipped in traffic by `gld_top_upset_sweep`, and every target of the second uplink's state flipped while uplink 1 sends by `gld_top_upset_up2_sweep` | `make test` |
| Single SRAM errors | corrected, no effect at any port but `ECC_CORRECTED` | every event word equal to the reference model and `ECC_CORRECTED` exact over flips in every array, also on the second reader's path (`gld_top_ecc_random`, `gld_top_ecc_up2_random`, `gld_frag_buffer_ecc`) | `make test` |
| Double SRAM errors | order, framing and page ownership kept | each outcome of the specification's table checked word for word, fatal errors that meet on one edge reported in the specification's order (`gld_frag_buffer_ecc_same_edge`), `PAGES_LOST` read in traffic in every top-level ECC test, free and lost pages summing to 512, every page free again after a rebuild | `make test` |
| ECC counters and status from random SRAM contents, no injection | all zero | all zero (`gld_top_ecc_random_start`) | `make test` |
| RTL line and branch coverage | at least 90% | 99.6% of lines (2,455 of 2,464), 98.8% of branch arms (636 of 644), 50 of 50 required cover points, in the CI run of `1cd9499` (157 runs, 1,001 s beside the tests). The gate-level test is left out of coverage, because its own check that its SRAM errors lie in full buffer words holds only for the simulator's random stream | `make coverage` |
| Mutants | every one killed, at most two waived | 72 rows with the 5 drawn over the full-word flag of `ECC_INJECT` (M081 to M085): 62 killed, 8 proved equivalent, 2 waived, in the CI run of `1cd9499` (229 s with eight jobs, the proofs beside the mutant runs) | `make mutants-ci` |
| Proofs | all pass | 31 of 31 in the CI run of `1cd9499` (842 s with two jobs beside the tests and coverage), with the readers' release FIFOs (never more than one entry above the limit for pages freed without a read, so a read always finds room), with the event table's two release pointers, the SECDED codec at all four widths (the descriptor's at 132 bits), the page allocator with lost pages and the rebuild, the buffer port arbiter (one grant a cycle, each reader granted within 4 cycles and each writer within 8, unused slots to other requesters), the truncation bound of each writer (24 cycles alone, 27 with the other writers' done requests first) with the writers' token skid buffers, and the skid buffer as a two-entry FIFO, with covers that reach each bound | `make formal` |
| Setup slack, full-size synthesis at the slow corner | not negative | +1.33 ns with the layout estimate and +0.45 ns with ideal clocks, met, on `f65c8be` (818,685 cells, 3 min 31 s from a clean clone) | `make synth` |
| Copies of every protected bit in the netlist | three | three for all 18,341 bits (55,023 flops) on `f65c8be` | `make synth` |
| Unit layouts at the slow and fast corners | all nets routed, no DRC, no negative setup or hold slack, the outputs held to the receiver's 0.5 ns of hold | met on all nine units in one plain `make pnr` on a clean clone of `f65c8be` (28 min on eight cores): the link front end, fragment parser, hit filter, event core, uplink scheduler, registers, fragment buffer with its ten macros, trigger throttle and `gld_glue` (the top level's reset synchronizer and trigger register). Worst slow-corner setup +2.503 ns (event core), worst fast-corner hold +0.146 ns (fragment buffer), worst at an output +0.177 ns (hit filter), every routed netlist proved equal to its RTL | `make pnr` |
| Smallest distance between two copies of one bit | reported | 7.56 um (two rows, event core), no copies abutting, on `f65c8be` | `make pnr` |
| Equivalence of synthesized and routed netlists | proved | every routed unit proved in the `make pnr` of `f65c8be`; the top level's wiring with the nine units as boxes by `make equiv-part PART=gld_top_glue` on `2a8198f`; the event core alone by `make equiv-part` on `14d247b`; the hit filter for each chip number by `make equiv` on `73a5869`, unchanged since; the flat netlist not proved (known issues) | `make equiv`, `make pnr` |
| Gate-level test with upsets and SRAM errors | passes | passed on the netlist of `f65c8be` (and before on `5668001` and `92ec3ac`) with `gld_top_gls_two_uplinks`: three events on each uplink, 17 of 17 copy upsets repaired, five SRAM errors in full buffer words each read by the reader planned for it (two by reader 0, three by reader 1), control outputs of both uplinks known on all 1,418 edges after reset; each uplink sends on the edges that the Makefile's upset list names (known issues) | `make gls` |
| Protocol models | no invariant violated | five runs of the two models with two uplinks, each to the end of its state space with no error: `make model JOBS=6` passed on `d04a502` in 1,009 s (protocol model document). With one verifier thread on a loaded machine every run reached its wall-clock limit | `make model` |

The verification and implementation documents give the details and say what was not run.

## Known issues

- A backlog of events whose four fragments are all empty leaves the uplink busy about 70% of the
  time, by the design review's count (section Event start and the partial last word): each
  scheduler reads an event's four descriptors over the shared descriptor port in about 13 cycles
  and the packet has 9 words. The specification's pointer bound allows that wait, and such
  events carry no payload, but no test measures it.
- Where every fragment has one to three payload words, an `ECC_INJECT` request stays armed
  until a longer fragment is stored (specification, Error injection), so software that arms a
  flip sees no count until then.
- The upset sweeps flip one random bit of each protected register, so the full flag in the
  writers' write-queue slots is flipped in only about one slot in twelve, and no test is sure to
  flip it.
- A double error in a descriptor also costs the payload words of the fragment's partial last
  word, which the descriptor now carries: the fragment goes out empty with its trailer bit set,
  where the same error in a buffer word would cost only the trailer bit.
- A chain's last page that holds only a partial word is freed without a read, in chain order,
  and waits for room in its reader's release FIFO. While the other reader frees a page on every
  cycle, the reads behind that page wait too. No test saw a payload word late
  (`payload_in_time_a` in every test), and the wait ends once the other reader's prefetch path
  is full, but no bound is proved.
- The reference model leaves open whether an unbound header counts as late, duplicate,
  unmatched, desync or quarantined, so the head of the table and the missed-accept rule are
  checked by directed tests only (`gld_top_late_after_reject`, `gld_top_desync_after_reject`
  and the event unit's tests).
- The flat full-size netlist with upset protection is not proved equivalent. The check's
  control rule finds no partner for copy flops whose reset value is 1: synthesis stores them
  inverted in flops with a clear, and at the top level that clear comes from the vote of the
  reset synchronizer chains, not from a port. `make equiv` therefore proves the design part by
  part (every unit alone, the hit filter for each chip, the trigger throttle, and the top level
  with these as boxes), and fails unless every part is proved. The event core's check used
  about 1,577 s of its 1,800 s budget with one thread, so on a busier machine it can end
  undecided, as it did once on `f4f7279`.
- CI time on two cores is missed. On a clean clone of `1cd9499` with an empty `HOME`, alone on
  the eight cores of an idle machine (load average 0.01 at its start), `bash .ci/run` passed in
  20 min 30 s: `make test` 383 of 383 in 682 s, `make coverage` 157 runs in 1,001 s beside it,
  `make formal` 31 of 31 in 842 s beside both and `make mutants-ci` in 229 s after coverage. Held
  to two cores (`taskset -c 0,1`) on a clean clone of `5ffcb53`, alone on the machine, the run had
  finished 87 of the 372 test runs after 31 minutes, with coverage and the proofs sharing the
  same two cores, and was stopped there. At that pace it would take well over two hours, so the
  two-core target of 100 minutes is missed and a two-core machine could not land the work in
  CI's two hours.
- The equivalence proofs of `make mutants-ci` run beside its mutant runs with a 900 s limit
  each. With three jobs on a loaded machine three of them passed that limit on `68471d9` and
  passed alone afterwards, so under load the step can fail without a fault. It passed in the CI
  runs of `8255e68` and `057a583`.
- Events larger than one event time break the latency-growth bound behind a silent chip. The
  growth is the wait for the silent event's own packet, which the design releases on the next
  header as specified. A probe outside the test list with 32 regions from each answering chip
  in the silent event (about 140 words) grew the next event's latency by 97 cycles with two
  uplinks and 116 with one, against 80. The measuring tests send nominal occupancy, where it is
  at most 47 cycles.
- The testbench's latency check holds an event to the 32-cycle bound only while its uplink was
  idle, and leaves out events after a disable or a cut packet. The ports do not tell a rejected
  trigger from a discarded event, so near a disable an event behind a rejected trigger is left
  out though its uplink may have been idle. The growth figures count the first word one edge
  later than the specification's wording of the bound, so they can pass one cycle high.
- The reference model checks `EVENTS_DISCARDED` per uplink only within a range in the mixed
  test, because rejected triggers are not counted per uplink, and checks the totals exactly.
  The mixed test runs the babbling chip without strict truncation and with lenient health
  checks, so quarantine and resync are not exercised there.
- In random buffer traffic a link entry beaten by another fatal error on its edge is
  recognised only from `ECC_UNCORRECTABLE`, and only `gld_frag_buffer_ecc_same_edge`, with
  fixed timing, checks that it is never reported. At the top level the ECC tests accept in
  `ECC_ERROR_INFO` any fatal error that no other was surely reported before, because the
  specification gives no time from a read to its decode. No top-level test puts a link and a
  descriptor double error close together, and the one-edge order is checked only in the buffer
  unit.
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
- The truncation bound is proved with the fragment writer and the port arbiter, on the
  assumptions that the event table keeps its stop order while a fragment is open and that the
  descriptor store acts as its round robin with an output register, with valid tokens. The
  25-cycle case of two closing writers alone, urgent writers taking turns, and the 27-cycle
  bound for writers 0 to 2 are not proved, and the proof's checker fixes the planned slot
  layout from reset, which is more than the specification states.
- The gate-level test's upsets and SRAM errors are timed to the simulator's run of seed 1, and
  the target checks which reader reads each SRAM error but not that each upset lands while its
  uplink or reader is in use. From `144a798` until `c1e35b9` the gate-level build failed,
  because the testbench read a name inside the top level that the netlist lacks.
- Fast-corner hold of the routed fragment buffer is +0.146 ns (`make pnr` on `f65c8be`), below
  the 0.2 ns that the hold repair aims at but not negative, and six other units end between
  +0.177 ns and +0.202 ns.
- Full-size synthesis meets the clock with +0.45 ns with ideal clocks (`make synth` on
  `f65c8be`). That margin rests on the structure of a few late selects: the error report's sums
  with and without the returned-page FIFO's decode, and the incremented fresh-page count, are
  kept nets so that synthesis cannot fold the late flags back into the adders. Without them the
  same buffer RTL gave -0.27 ns on `5668001` and -0.94 ns beside the event table's deadline
  store, because unrelated changes moved the way synthesis built those paths. The worst
  endpoints are now the check-bit macro's write mask (+0.45 ns) and the error report (+0.51 ns).
- Sign-off times both corners from one set of parasitics, extracted with the kit's nominal
  rules, and does not run the timer's constraint checks (untimed endpoints, ports without a
  delay) in the routed layout. The kit's minimum and maximum extraction rules were not tried.
- On the RTL of `f65c8be`, `make synth`, `make pnr` and `make gls` ran, and `make equiv` as a
  whole and `make targets` did not (the event core alone, the top level's wiring and every
  routed unit were proved).
- Where every accept of a commit's epoch was rejected and the table later empties, the
  specification does not say whether `STATUS.EPOCH` toggles for that commit, and
  `gld_top_epoch_status` prints what happened without checking it. With an uplink held, the
  reference model can expect a refused commit after the design's pending commit has cleared, so
  the epoch tests avoid that case.
- `gld_top_epoch_full_table` is left out of coverage: under Verilator's random stream its seed 1
  puts no commit at a full table and no rejected accept next to a commit, so its own placement
  checks fail there (`dv/coverage_skip.txt`). It passes in `make test` on seeds 1 to 3.
- The top level is laid out unit by unit, not as a whole. `make pnr` lays out all nine units
  alone from one configuration and one constraint file, and the top level keeps only their
  wiring and the gates that merge the units' upset flags and each chip's bit-error flags, which
  are proved by `make equiv` but are in no layout. The paths between units are covered only by
  the port budgets of that file, each taken at the unit's own clock pin, so clock skew between
  units is not covered. The per-chip units are laid out once, with chip number 0. No DRC or LVS
  beyond the router's checks has been run.
- The fragment buffer synthesized alone grew from 45,222 to about 75,600 cells with the writer
  split and the error correction, for 7,898 flops against 7,212, while the full-size netlist
  grew by only about 18,000 cells. With the second reader it has about 84,600 cells and 9,086
  flops, and with the partial last word in the descriptor 104,959 cells and 11,326 registers
  (`make pnr` on `5668001`). Where the unit's synthesis spends them was not examined.
- Two chains ending on adjacent edges with pages lost are tested in the buffer unit
  (`gld_frag_buffer_chain_pair`), not at the top level.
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
- Coverage runs each test on its first seed and starts from zeroed registers except in the
  random-start tests. `gld_top_babble_rejoin`, `gld_top_random_traffic_sva` and the nine
  upset tests stay out of coverage for their run time (`dv/coverage_skip.txt`). A coverage run on
  `1bc4c82` with the upset tests put back missed the same lines and arms, so none is reached
  only by them there; the two-uplink upset tests were not run under coverage.
- The simulator restarted three runs on its own during the CI measurements, after an internal
  fault it reported, and each then passed. A wall-clock limit of one hour a run now stops a
  hung run, beside each test's cycle watchdog.
- The long runs of `make targets` took about 1,370 s each alone on an idle machine
  (`057a583`), but 391 s and 593 s inside their two-hour wall-clock limit at about a third of a
  core each on a loaded one, so a busier machine can stop them.
