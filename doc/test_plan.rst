Gilding-EVB top-level test plan
===============================

The top-level testbench drives ``gld_top`` through its ports only and checks it against a
transaction-level reference model in C, written from the Gilding-EVB interface specification.
It uses plain SystemVerilog classes (no UVM), runs in the simulator and also builds under
Verilator with ``--binary --timing --assert`` for coverage. Each run uses a fixed seed, and
``$urandom`` is the only source of randomness.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Role
   * - ``dv/tb/tb.sv``
     - the top: clock, ``gld_top``, the cycle loop, reset, drain, counter checks, figures and
       cover points
   * - ``dv/tb/gld_tb_pkg.sv``
     - chip, timing, serializer and APB models and the scoreboard
   * - ``dv/tb/gld_tb_tests.svh``
     - the tests, chosen with ``+test=NAME``
   * - ``dv/model/gld_model.c``
     - the reference model over DPI, with zlib's ``crc32`` for both CRCs

One loop drives all inputs half a cycle before an edge and samples all outputs just before that
edge. A handshake is therefore seen as the block sees it. Edges are numbered from the start of
simulation, and each time below (accept ``a``, header ``h``, trailer, first uplink word) is
such an edge number.

Chip model
~~~~~~~~~~

Each chip keeps a trigger counter and tags each fragment with ``(counter + offset) mod 256``. A
chip that misses an accept therefore carries the wrong tag from then on, as a real chip would.
Its fragments come from a hit model, are packed, framed and scrambled as the specification's
Chip link section says, and are sent at 16 bits a cycle with idle blocks between fragments.

* Nominal occupancy: a Poisson number of regions per fragment with mean 4, a random 15-bit
  address, a random non-zero hit map and a random ToT of 0 to 15 per hit. That is about 160
  bits, or three data blocks, per fragment, and about 29 uplink words per event with all four
  chips, against the 80 words an event time the uplink carries.
* Packing: records run across data blocks, a record starts only where 23 bits remain, and with
  a 10% chance a padding record (zero hit map) ends a block early. The last block is padded
  with zeros.
* Link: sync headers ``01`` (data) and ``10`` (control) in arrival order, the x^58 + x^39 + 1
  scrambler started with all ones, bit 0 of a word earliest.
* Readout latency: uniform 20 to 60 cycles after the accept, not before the chip's previous
  fragment.
* Error knobs: a wrong CRC, a skipped accept, a silent fragment, a duplicated fragment with an
  invalid sync header on an idle block before the copy, a babbling chip (17 records of eight
  hits per accept, about 90% of the link at 1 MHz), a lock loss inside a fragment (31 blocks
  with invalid sync headers, then 400 idle blocks for the path to relock), a lock loss whose
  trailer does not come, one whose trailer survives, and one that runs into the next fragment
  so that a trailer with another tag ends the discard, a late fragment (latency set against the
  deadline), register readback blocks, and ``link_valid`` gaps.
* On ``resync_req`` the chip drops the fragments it has not started and counts from a new
  random value. Its tag offset must then be learned again.

The model is told, for each fragment, the data blocks the receiver will see, the header and
trailer edges, and the lock-loss kind. It unpacks the blocks by the specification's rules and
checks them against the records the chip meant to send (a testbench self-check), and it
computes the fragment CRC with zlib over the received payload bytes.

Timing model
~~~~~~~~~~~~

L1 accepts come at a 1 MHz average. The gaps are exponential with a mean of 80 cycles and are
not closer than 2 cycles. The L1 ID increments by one for each accept, rejected or not, from
``0x00001000`` (``0xFFFFFF40`` in the tag wrap test, where the 32-bit ID wraps too). The BCID
is the edge number divided by 2, modulo 3,564, and two accepts therefore do not share a BCID
within an orbit. The timing system honours ``busy`` with a latency of 2 cycles. An accept is
held while ``busy`` was high on either of the two previous edges. Tests that must overfill the
table turn this off. Each accept goes to all four chip models, and to the reference model when
the block is out of reset.

Serializer and APB
~~~~~~~~~~~~~~~~~~

``up_ready`` is always high, random (60% or another set share), long stalls (runs of 100 to
1,500 ready cycles between stalls of 200 to 2,000), or held low by the test. The APB driver
runs APB4 transfers with byte strobes and no idle cycle between them. The model predicts the
``pslverr`` of each write and the exact value of each configuration and CAM read, and status
and counter reads are checked for their response.

Reference model and scoreboard
------------------------------

The scoreboard cuts the uplink stream into packets by word 0, checks the trailer length and the
zlib CRC of each packet, and hands each event packet to the model. The model predicts the whole
packet: L1 ID, BCID, the five flags of each chip, each chip's fragment header, the kept records
after the CAM, ToT threshold and region cap of the event's configuration epoch, re-packed back
to back, the length and the trailer CRC. The scoreboard then compares each word. Readback
packets are matched to the readback blocks the chips sent, in order, and status packets are
checked for length and plausible fields.

Where the specification lets the outcome depend on timing, the model accepts either outcome
but checks it is self-consistent:

* A header with ``h + 16 < D`` is bound if its chip is waiting, one with ``h + 4 >= D`` is
  late, and in between either is accepted.
* Buffer space and share credit may cut a fragment in any test that sets it non-strict. The
  kept records must then be a prefix of the surviving records and the fragment must be flagged
  truncated. Tests at nominal occupancy are strict and accept no such cut.
* A fragment still open within 40 cycles of its deadline, or when its chip is quarantined, may
  be cut to a prefix.
* A trigger with no event is accepted as rejected only if at least 64 triggers were outstanding
  (accepted by the timing system less events fully sent) at its accept.
* Around a quarantine (24 cycles after the cause), a rejoin (4 to 16 cycles after the header)
  and a ``CHIP_RESET`` window (up to 2,500 cycles after release for the path to relock), an
  entry's chip may be quarantined, missing or bound. Because a chip waits until its header
  reaches the table or its deadline passes, a quarantine window that holds the deadline also
  allows the chip to be missing. This is common, because the timeout that quarantines a chip is
  that very deadline.
* A resyncing chip rejoins only at a header whose BCID has a unique match among the 16 most
  recent accepts. A babbling chip's first header after ``resync_req`` is often one it queued
  before, for an accept long gone, and the chip then rejoins at its next header. An accept that
  arrives between such a header and its arrival at the table and changes the match is reported
  as a model error, because the testbench has already taken its decision.

Invariants
~~~~~~~~~~

* Each accepted trigger yields a single event packet, in L1 ID order, and no event comes for a
  trigger that was not accepted.
* Each region a chip sends is received and then kept, masked, truncated or dropped, once. At
  the end of each test the model reads all counters over APB, checks ``REGIONS_RECEIVED``
  against the exact count, and checks that kept (counted on the uplink) plus
  ``REGIONS_MASKED``, ``REGIONS_TRUNCATED`` and ``REGIONS_DROPPED`` equals it plus the regions
  that a lock-loss trailer added without their being received.
* Each header that was not bound is counted once as late, duplicate, unmatched, desync or
  quarantined, and the other chip counters fall in the ranges the model works out.
* ``TRIGGERS_ACCEPTED``, ``TRIGGERS_REJECTED``, ``EVENTS_SENT``, ``UPLINK_WORDS`` and
  ``MONITOR_PACKETS`` match what the scoreboard saw.
* ``ECC_CORRECTED``, ``ECC_UNCORRECTABLE``, ``STATUS.ECC_FATAL`` and ``ECC_ERROR_INFO`` match
  the upsets that the test injected, which is none outside the error correction tests. At
  idle ``PAGES_LOST`` and the used pages are zero and ``STATUS.GUARANTEE_AT_RISK`` is clear.
  The first trailer word of every packet holds the length in bits 15:0 and zeros above, except
  the corrupted-fragment bits of an event.
* After each test the block drains to no open entry and no used page (``OCCUPANCY`` is zero),
  which also shows that all pages came back to the free list.
* A word offered on the uplink holds until taken. During reset ``busy`` is high and ``pready``
  and ``up_valid`` are low. Out of reset no control output is unknown.
* From word 0 of a packet to its CRC word ``up_valid`` is high on every edge, unless a disable
  cuts the packet.
* Once an event is waiting, its uplink shows a word on every edge up to the event's word 0. The
  ports do not show when an event starts waiting, so the scoreboard takes the latest edge by
  which the interface specification (Sharing an uplink, Latencies at the ports) has it waiting:
  the edge after the one that took the previous packet's last word, 32 edges after the event's
  last trailer, 16 edges after its deadline when a chip's fragment is not in it, and 16 edges
  after ``f + n``, where ``n`` counts the L1 IDs between the two events. Word 0 must show on
  that edge or earlier. The trailer edges are those of the fragments that the model puts in the
  event. Events are left out near a disable or a cut packet by the rules of the latency figure
  (see ``up2_mix`` below), and after a reset only packets since the reset count.
* Chips that should stay healthy are in the normal state at the end.

For a chip whose counters cannot be predicted (a chip held in ``CHIP_RESET``, quarantined, or
babbling) the fragment counters and ``REGIONS_RECEIVED`` are not checked, but its events, the
region accounting and ``REGIONS_MASKED`` still are.

Tests
-----

Each test is a line in ``dv/tests.txt`` (``gld_top_NAME``) and runs with ``make test``. The
100,000-trigger run is in ``dv/tests_long.txt``.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Stimulus
     - Covers
   * - ``single_event``
     - one trigger, nominal hits
     - first bring-up
   * - ``chip_alone``
     - 25 triggers with hits on each chip in turn, empty fragments on the others
     - chip order, empty fragments
   * - ``random_traffic``
     - 1,500 triggers at 1 MHz, random ``up_ready`` (60%)
     - invariants, target (a)
   * - ``stall_backpressure``
     - 1,200 triggers, long uplink stalls, ``busy`` honoured
     - backpressure, throttle
   * - ``tag_wrap``
     - 700 triggers from ``0xFFFFFF40``, uplink held until 64 entries are open, then trickling
     - 64 outstanding, tag and L1 ID wrap
   * - ``empty_masked``
     - CAM masks all of chip 0's regions and half the pixels of chip 2's, ToT threshold 8, cap
       5, empty fragments on chip 1, then cap 0
     - R4, filter
   * - ``same_cycle_trailers``
     - four chips with identical fragments and latency, random backpressure
     - R2
   * - ``stall_reject``
     - uplink held, ``busy`` ignored, 364 triggers (at least 256 rejected) with chips sending,
       then release and 300 more triggers
     - R5, second review (1), target (b)
   * - ``late_fragment``
     - ``TIMEOUT`` 300, chip 2's header landing from 30 cycles before to 40 after the deadline
     - R7, R1 (headers at D-1, D, D+1)
   * - ``silent_chip``
     - chip 3 silent for 8 single triggers among 20, the last four of them followed by an empty
       fragment from chip 3 one event time late, then silent for the last 3
     - target (c), latency growth
   * - ``skip_trigger``
     - chip 1 misses one accept
     - R10, desync, resync and rejoin
   * - ``lockloss_lost``
     - lock loss after the first data block of chip 0, trailer not sent
     - R8
   * - ``lockloss_survives``
     - the same, with the rest of the fragment and its trailer after relock
     - R8
   * - ``lockloss_relock``
     - lock loss running into the next fragment, relock inside it, its trailer (other tag) ends
       the discard
     - R8, second review (4)
   * - ``duplicate_header``
     - chip 2 sends a fragment with a bad CRC, then an invalid sync header and the same
       fragment again, while the other chips hold the entry open
     - duplicate after a bit error
   * - ``crc_errors``
     - two fragments with a bad CRC from each chip in turn, the others nominal
     - CRC error flag and counter on each chip
   * - ``buffer_fill``
     - mean 18 regions per chip, uplink ready 40%, ``busy`` ignored, non-strict truncation
     - buffer filling as fragments land, accounting
   * - ``reset_midtraffic``
     - reset during traffic, then an APB read completing, an L1 accept and a link word on the
       first working edge, then 200 triggers
     - reset, first edge after reset
   * - ``chip_reset``
     - ``CTRL.CHIP_RESET[1]`` for ten triggers in mid-traffic, ``TIMEOUT`` 600
     - per-chip reset
   * - ``commit_midtraffic``
     - six commits of ``FILTER``, ``TIMEOUT`` and a CAM entry during 1,200 triggers
     - R3, epochs
   * - ``burst_24``
     - 24 triggers 41 cycles apart, 12 records of four hits (15 words) on each chip, reset
       credit settings, strict
     - second review (3)
   * - ``quarantine_all``
     - ``FORCE_QUARANTINE`` on all four chips for 30 triggers, then release
     - second review (2), R1
   * - ``babble_short``
     - chip 0 babbling, three chips at nominal occupancy, 2,000 triggers
     - R9, target (d) for CI
   * - ``babble_rejoin``
     - ``babble_short`` with ``+triggers=23000``, enough for a rejoin whose first header after
       ``resync_req`` was already queued on the link and matches no recent accept
     - R9, rejoin rule
   * - ``babble_long``
     - the same, 100,000 triggers (``dv/tests_long.txt``)
     - target (d)
   * - ``registers``
     - reset values, strobes, illegal values, read-only, misaligned and unlisted addresses, CAM
       staging and the ninth write, commit while pending, counter clear
     - register rules
   * - ``monitoring``
     - status packets every 500 cycles and readbacks from all chips during traffic, a burst of
       ten readbacks with the uplink held
     - monitoring class, readback overflow
   * - ``backlog_rejoin``
     - accepts every 80 cycles, chip 1 answering 960 to 1,000 cycles late and chip 3 later
       still, chip 1 misses an accept, resyncs and rejoins with 13 headers still to send
     - R6 with a backlog
   * - ``backlog_rejoin_released``
     - the same without the slower chip 3. The entries holding chip 1 quarantined have then
       left the table when its backlog arrives (``+entries_released``)
     - R6, matching of released entries
   * - ``resync_stale_header``
     - chip 2 forced into quarantine, then ``CTRL.RELEASE[2]`` written on the edge before the
       last word of one of its headers, which makes ``resync_req`` follow a header already on
       the link
     - rejoin rule, resync hazard
   * - ``rejoin_after_request``
     - chip 1 released seven times, each time with the last word of one of its headers 6 to 0
       edges before ``resync_req``
     - rejoin rule
   * - ``clear_midtraffic``
     - ``COUNTER_CLEAR`` with fragments on the links of chips 0 to 2 and events open, the
       timing system and the uplink quiet for 8 cycles around the clear and chip 3's link idle
     - counter clear in traffic
   * - ``link_gaps``
     - 800 triggers at 1 MHz, ``link_valid`` low on 15% of the cycles of each chip, random
       ``up_ready``
     - block lock and reception with gaps
   * - ``chip_reset_release``
     - ``CTRL.CHIP_RESET[1]`` set 24 cycles or more into a bound fragment, cleared ten event
       times later with an L1 accept, an APB read of ``STATUS`` and link words on the first
       edge after the clear
     - per-chip reset, ``FRAGMENTS_TRUNCATED``
   * - ``status_fields``
     - ``STATUS_PERIOD`` 300 with the block idle, then 150 triggers, then the uplink held
       behind an event for three periods
     - status packet fields and period
   * - ``readback_flood``
     - 12 readbacks from chip 2 and 3 from each other chip behind a held event, six from chip 1
       with the idle uplink held, then readbacks from each chip against a backlog of about 50
       events
     - readback queues, overflow count, sharing the uplink
   * - ``packet_no_idle``
     - 300 triggers at 1 MHz with headers 10 to 120 cycles after the accept and 0 to 5 records,
       then bursts of six accepts 12 cycles apart with 1, 5 or 9 payload words on each chip,
       first with the reset map and then with ``0xAAAA``
     - no idle edge inside a packet, latency bounds
   * - ``late_after_reject``
     - chips silent, accepts 0 to 63 two cycles apart and 64 rejected, every entry timed out,
       then a fragment for L1 ID 64 from each chip
     - head of an empty table, rule 2 for a rejected trigger
   * - ``desync_after_reject``
     - the same with ``TIMEOUT`` 500, accept 65 allocated once entry 0 has left, then two
       fragments tagged 63 from each chip with the BCIDs of accepts 64 and 65
     - missed accept only for the accept right after the header's
   * - ``epoch_edges``
     - commits whose write completes on the edge before, on and after an L1 accept, with
       timeout, filter and uplink map changed at each commit
     - the epoch of each event at its accept edge, checked against the reference model
   * - ``epoch_status``
     - ``STATUS.EPOCH`` around commits, and commits refused while one is pending
     - epoch status and refused commits
   * - ``epoch_full_table``
     - commits among back-to-back accepts with 64 events open and the tags wrapping
     - epochs at a full table across the tag wrap
   * - ``epoch_random``
     - commits at random edges in random traffic
     - every event's configuration against the reference model

``gld_top_random_init`` runs ``random_traffic`` with all registers of ``gld_top`` started from
random two-state values (the test line's ``random_init=gld_top`` option), on seeds 1 and 2.

Upsets
~~~~~~

The upset tests flip single copies of protected registers while the block runs. A module bound
into every ``gld_tmr_reg`` and into the reset synchronizer registers it with the testbench and
writes the copy, so the flips reach the design's own flops. An upset lands between two edges at
a random point of the cycle. A register is not flipped again until its copies agree, because two
flipped copies of one bit are outside the protection. After each upset the testbench checks that
the copies agree again one edge later (two for a first-stage flop of the reset synchronizer).
The test then reads ``TMR_CORRECTIONS`` and ``STATUS`` once every upset has had time to be counted
and compares them with the cycles in which copies differed. The counter check restarts after
each reset, and an upset counted on the edge of a ``COUNTER_CLEAR`` may or may not remain. Every
other check of the test that the upsets run on stays in force, so an upset that shows at a port
fails the test like any other error.

The access modules are bound only in the upset tests' own file list (``dv/tb/gld_tb_upset.f``,
the testbench's list plus the two bind files). All other top-level tests build from
``dv/tb/gld_tb.f`` without them, because under Verilator the bound access slows every run about
sevenfold even when no upset is injected. An upset test that finds no bound register fails.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Stimulus
     - Covers
   * - ``upset_random``
     - ``random_traffic`` with an upset every 250 cycles on average, 10% of them in two
       registers on one edge (``+upset_every``, ``+upset_pairs``)
     - masking in traffic, upsets in several registers counted once
   * - ``upset_backpressure``
     - ``stall_backpressure`` with an upset every 250 cycles
     - masking with queues full
   * - ``upset_babble``
     - ``babble_short`` with 1,000 triggers and an upset every 200 cycles
     - masking with a babbling chip
   * - ``upset_reset``
     - 250 triggers with an upset every 60 cycles, then two resets in traffic, with upsets on
       every edge from six edges before each reset until its release and 200 triggers after it
     - counter cleared by reset, upsets in reset
   * - ``upset_directed``
     - the entry and head page of done requests and the entry and result of bind answers while
       each request is held in its queue (below), the uplink output stage and formatter
       counters while a word is held, and each stage of each reset synchronizer chain in
       traffic
     - T1 to T3 of the design review, ``TRIGGERS_ACCEPTED`` and ``TIMEOUT`` kept through a
       flipped reset chain
   * - ``upset_sweep``
     - ``random_traffic`` with one flip about every 40 cycles (``+upset_every``), which walks
       every protected register and the reset synchronizer once in random order, only while an
       accepted event is still to be sent, and at least five edges apart
     - every register masked in traffic, each flip counted once

For the queued case of T1, a request must be waiting when its field is flipped. The testbench
reads the queue's protected register through the injector after each edge and flips only once
the same request has been seen there on four probes in a row, or it fails the test. A writer's
done request is held by the descriptor store's round robin. One event at a time is sent with
four identical fragments whose trailers close on one edge, so three requests wait behind the
first. We found no stimulus at the ports that holds a bind answer, because its header is
always at the head of the token FIFO before the answer arrives, and the answer is taken on the
next edge. This held with a free, a stalled and a held uplink, with identical fragments and
with bursts of short ones. The testbench therefore stalls the token channel between each filter and its writer for up to 24
cycles at a time (the filter sees ``out_ready`` low and the writer no ``token_valid``), which
is the stall a closing writer causes. It lets go early if a token FIFO reaches 12 of its 16
places. Without the cloned fragments or without the stall the flips fail the test, as the
verification document shows (section Upset tests). The stall delays events, so
``upset_directed`` does not measure the latency figure.

Two more tests check the reporting path with the block idle and the reset synchronizer on its
own. ``gld_top_upset_units`` instantiates ``gld_top`` with the same bound modules and no traffic.
It flips each copy of one register in every unit (the link front end, parser and hit filter of
each chip, the event core, fragment buffer, uplink, trigger throttle, registers, trigger input
register and both stages of a reset synchronizer chain) and reads ``TMR_CORRECTIONS`` back to
back. The count must appear in the read that completes on edge k+4 for a flip between edges k
and k+1 (k+5 for a first stage) and not in the one before, and it must rise by exactly one.
It then flips one copy of every protected register and of both stages of each reset chain, one
at a time, and each flip must count exactly once. This shows that no register's mismatch flag
is left out of its unit's report. Flips in all units on one edge must count once,
``STATUS.TMR_UPSET`` must be set, and ``COUNTER_CLEAR`` must clear both. The random tests cannot
stand in for this, because a register of one bit, such as the throttle's, is hit by a random
upset about once in 15,000.

The reset synchronizer also has a unit test, ``gld_reset_sync_unit``. It asserts and releases
``rst_n`` at random and flips one stage of one chain at a time, in about 4,000 of 20,000
cycles. The internal reset must follow a single chain without upsets, and the mismatch flag
must be high for exactly one cycle per flip that the reset does not clear first.

Error correction
~~~~~~~~~~~~~~~~

The error correction tests flip bits in the SRAMs while the block runs. The macro models
(``gld_sram_model``) are the testbench's own, so the injector lives there and the RTL has no
hook for it. Each model keeps a flag per word that is set by a write and cleared by a read, and
the testbench calls its functions by hierarchical path to pick a word that was written and not
yet read, to flip bits of it, and to watch it. A watched word reports its next read (or a write
that overwrote the flip) in the sample phase after the edge, and the scoreboard then knows what
the block must show. Flips land between the sample phase and the next edge. With
``+sram_random_fill`` every model starts from random bits instead of unknown values.

All knowledge of the storage layout sits in one table at the top of ``dv/tb/gld_tb_ecc.svh``:

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Array
     - Macros
     - Codeword columns
   * - buffer word ``a``
     - both 2048x64 data macros (bits 63:0 and 127:64), and half a row of the 1024x32 check
       macro (row ``a >> 1``, bits 15:0 for even ``a``)
     - codeword ``k`` is data bits ``2i + k`` and check bits ``8k`` to ``8k + 7`` of the half row.
       Uplink word ``l`` of the buffer word is bits ``32l + 31`` to ``32l``, and page ``p`` holds
       buffer words ``4p`` to ``4p + 3``
   * - link entry of page ``p``
     - the 512x16 link macro, address ``p``
     - all 16 columns, the next page in columns 8:0 (zero on a chain's last page)
   * - returned-page FIFO slot
     - the 512x16 FIFO macro
     - columns 13:0
   * - descriptor (entry, chip)
     - four 256x32 slices and one 256x16 slice, address ``4 x entry + chip``
     - columns 140:0 of the 144 (slice ``k`` of the four holds ``32k + 31:32k``)

The specification does not give the columns, so the table was read off the design's behavior.
``gld_top_ecc_random`` checks at its start that every buffer word is written together with its
half row of check bits. The rest was found once with single and paired flips, when the descriptor was 48 columns: each
of descriptor columns 0 to 42 counted one correction and columns 43 to 47 none. The 144-column
descriptor was not measured that way again, and the tests flip its columns 0 to 140 as the
codeword. A data bit of
codeword 0 flipped with check column ``c`` is a double error for ``c`` from 0 to 7 and two
corrections for ``c`` from 8 to 15.

Single flips must leave every uplink word as the model predicts, and ``ECC_CORRECTED`` must equal
the flipped codewords read, one per codeword, so a buffer word with one flip in each codeword
counts two. A link entry is decoded only where its chain goes on, and the testbench cannot tell
that from the link table, so it hands the first buffer word of the entry's page to the model as it
was written. The walk reads a page's link entry before any of its words are fetched, so a flip of
that word may still be in the macro and is left out of the copy. The model finds that word at a
page boundary of the fragment that goes out and decides whether the entry counted. The entry of a
chain's last page holds next page zero and is never decoded, and a fragment of one page has its
entry never read, so the random tests flip only unread entries whose next page is not zero. Such
an entry stays unread only until the walk reaches it, so ``gld_top_ecc_mixed_fatal`` waits up to
one flip period for one. Flips that are never read (a free page's FIFO slot at the end of a test)
count nothing.

A fragment's partial last buffer word, the one that holds its last 1 to 3 payload words, is never
read, because those words travel in the descriptor. A flip there must count nothing, set no
trailer bit and change no uplink word. Such words stay unread on free pages, so nearly every
unread buffer word is a partial one, and a flip of a random unread word is almost never read.
The random tests and ``ecc_double_buffer`` therefore pick a word that is surely full: an unread
word whose next word in the same page was written after it. A fragment owns its pages and
stores its words in order from the start of its first page, so such a word is not the
fragment's last. The last word of a page is never picked this way. The model must then find
each such word among the full words, or the test fails. In the random tests, 10% of the buffer
flips still take any unread word, and ``ecc_partial_words`` puts flips in partial words on
purpose. Whether a flipped word was a full or a partial word is known only
once its event is out, so at the end of each test the model looks up the word as it was stored
among the buffer words of the fragments that went out. A flip found in a partial word fails the
test if the word was read, and its count is left out of the expected ``ECC_CORRECTED`` and
``ECC_UNCORRECTABLE``. Such a word stays unread until its page is written again, which is no
error, while a flip in a full word that is written again before its read still fails the tests
that do not allow it. Tests that need a number of flips read expect only those in full words.

A double error is handed to the model when its read is seen:

* Buffer word: the model looks for the word's stored uplink words among the full buffer words
  of the fragments it predicts, applies the flipped data bits to the words it finds, and sets
  the chip's trailer bit. A flip of check bits only, as from ``ECC_INJECT``, changes no word.
* Link entry: the model finds the page as above, and where the chain goes on it expects zero
  words from the next page on and the trailer bit, else nothing.
* Descriptor: the event of table entry ``n mod 64``, for the ``n``-th event since reset, must
  show the chip present with no payload word and a record count of zero, and its trailer bit.
* Returned-page FIFO slot: nothing at the uplink. The page is lost until the next rebuild.

Each corrupted fragment counts once in the chip's ``FRAGMENTS_CORRUPTED``, every double error
acted on once in ``ECC_UNCORRECTABLE``, and the first fatal one (link entry, FIFO slot,
descriptor) sets ``STATUS.ECC_FATAL`` and ``ECC_ERROR_INFO``. The region identity still holds,
since a fragment with an intact descriptor shows its record count, and a fragment whose
descriptor failed may have kept anything from its prefix to all of its surviving records. A
double error that no event showed by the end fails the test.

Every test of ``dv/tb/gld_tb_ecc.f`` also reads ``PAGES_LOST`` in traffic, about every 200
cycles, against the rule of the lost pages. Only a double error in a descriptor, a link entry or
a returned-page FIFO entry loses pages, and a rebuild clears the count once the block is idle.
The count must therefore read zero until such a word has been read since the block was last
idle with every page free. Where only FIFO entries have failed since then, it may be at most
their number, since each loses one page. Where a link entry or a descriptor has failed, the read
is counted but not checked. A test fails if none of its reads came where zero was required.

The tests that reach the macros by name build from ``dv/tb/gld_tb_ecc.f``, which defines
``GLD_TB_ECC``, so the gate-level test, whose netlist has no such hierarchy, still builds from
``dv/tb/gld_tb.f``.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Stimulus
     - Covers
   * - ``ecc_random``
     - 400 triggers with random ``up_ready`` and chip 3 at a mean of 10 regions, so that some
       chains go on past a page, a single flip about every 100 cycles in a random array (buffer
       data or check bits, link entry, FIFO slot, descriptor), 10% of the buffer flips with one
       bit in each codeword
     - correction everywhere, E6 (two counts)
   * - ``ecc_random_start``
     - ``random_traffic`` with 800 triggers from random SRAM contents and random registers, no
       upset, chip 2 silent for 100 cycles eight times so that entries time out with its
       descriptor slot unwritten. ``STATUS``, ``PAGES_LOST`` and both ECC counters are read
       every 200 to 600 cycles and must stay zero, and no trailer bit may be set
     - E3, E7 (nothing lost without an upset)
   * - ``ecc_inject``
     - ``ECC_INJECT`` in each of single and double on codeword 0 and 1, three times each with
       random check bits, on a fragment of one chip with the others empty, then a cancel. The
       register must read back armed until a full word is stored and with ``ARMED`` clear
       after. The first round takes a full word and counts. In the second, a fragment of 1 to 3
       payload words, whose one buffer word is a partial last word, must leave the request
       armed and count nothing, and the flip then goes into the first full word of the next
       fragment and counts. In the third round the testbench flips the named check bits back as
       soon as the word is stored, and the word must then read clean
     - the injection path, E6, partial words
   * - ``ecc_inject_partial``
     - five cases from reset with the chips quiet. ``ECC_INJECT`` is armed, then an accept is
       answered by one chip with 1, 2 or 3 payload words and by the others with empty fragments,
       then one with 12 payload words. After the short event ``ECC_INJECT`` must still read
       armed with nothing counted. After the long one ``ARMED`` must read clear and the flip be
       counted once, in ``ECC_CORRECTED`` for a single flip, and for the double flip of one case
       in ``ECC_UNCORRECTABLE``, the chip's trailer bit and its ``FRAGMENTS_CORRUPTED``. In the
       last case the testbench flips the named bits back in the long fragment's first word,
       which must then count nothing
     - partial words passed by
   * - ``ecc_inject_sweep``
     - traffic on both uplinks, half the run at ``UPLINK_MAP`` ``0xAAAA`` and half at the reset
       map, with fragments of 1 to 13 payload words and random back-pressure. 24 arms, every
       sixth a double flip, are written at offsets of -8 to +27 edges from a fragment's header,
       each once the previous one reads clear, and two more with only partial last words
       following. The first full word stored on or after the edge after each write must hold
       exactly the requested flip and no other word may differ from the code. ``ARMED`` must not
       read clear while only partial words were stored since the write, and at the end
       ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` must equal the single and double arms that
       cleared, with the trailer bits and ``FRAGMENTS_CORRUPTED`` of the double flips
     - partial words passed by in traffic
   * - ``ecc_partial_words``
     - two rounds of eight fragments of 1, 2, 3, 5, 7, 11, 14 and 18 payload words held behind
       a 16-page event, with single, double and split flips in each partial last word and a
       single or double flip in a full word of each fragment that has one. The 18-word
       fragment's second page holds only its partial word
     - partial words never read, E6
   * - ``ecc_double_buffer``
     - 400 triggers, 12 full buffer words with two flips, eight within a codeword and four
       across. All 12 must be read and the eight double errors counted
     - trailer bit, E4, E6
   * - ``ecc_double_link``
     - five chains of four pages per case (49 payload words, so the fourth page holds only the
       partial last word) with the uplink held, a double flip in a link entry that the walk
       will act on, then the uplink trickling until ``ECC_UNCORRECTABLE`` counts it. Case ``k``
       takes page ``k mod 3`` of a chain where that entry is still unread. ``PAGES_LOST`` must
       show the pages after it then, with the uplink held, and again once the event is out,
       while a later chain holds pages. The event's trailer bit must be set for a break behind
       page 0 or 1 and clear for a break behind page 2, which leaves only the partial last word
     - zero words, lost pages, E4
   * - ``ecc_double_fifo``
     - six double flips in the FIFO slot that the allocator takes next, in traffic
     - dropped entry, lost page, rebuild at idle
   * - ``ecc_double_descriptor``
     - ``GUARANTEE`` 128, a 16-page fragment of chip 1 whose descriptor takes a double flip with
       the uplink held, then eight 15-page fragments of chip 1 stored at once
     - E1, no region of the chip truncated
   * - ``ecc_reclaim``
     - ``GUARANTEE`` 128, three FIFO slots lost while a held event keeps the buffer busy,
       ``STATUS.GUARANTEE_AT_RISK``, ``CTRL.RECLAIM`` in traffic (``busy`` high until the
       rebuild clears it), then ten 12-page fragments on every chip stored at once
     - E2
   * - ``ecc_clear_lost``
     - a FIFO slot lost with a held event, ``COUNTER_CLEAR``, then ``PAGES_LOST`` still one,
       ``ECC_FATAL``, ``ECC_ERROR_INFO`` and ``ECC_UNCORRECTABLE`` zero, and no page used at idle
     - E5
   * - ``ecc_release_race``
     - four identical fragments per trigger, so that four writers close on one edge and their
       chains end back to back, with four FIFO slots lost in traffic and the rebuilds between
       events, then 300 more triggers with nothing injected and ``PAGES_LOST`` read every 37
       cycles. With one reader, two chains cannot end on one edge, so this is the nearest case
     - E7
   * - ``ecc_head_stall``
     - three events of one chip held on the uplink, a double flip in the oldest one's first
       unread word, then long stalls
     - double error on the head event
   * - ``ecc_quarantine``
     - ``FORCE_QUARANTINE`` on chip 2 while it writes a long fragment with a double flip in one
       of its stored words, three times
     - double error in a cut fragment

The SECDED codec has a unit test of its own, ``gld_secded_unit``, with the encoder and decoder
back to back at each width in use (64, 132, 11 and 9 data bits). For each word it checks the
word with no flip, every single flip in the codeword and either every pair of flips or 64
random pairs. The 64-bit and 132-bit widths flip every pair on their first 8 and 4 words, and
the 11-bit and 9-bit widths on every word, where the 9-bit width takes all 512 values. A single
flip must return the original data with only ``single_error`` set, and a pair must set only
``double_error``. The expected result comes from the flips the test made, never from the
design. The test also decodes an all-zero codeword given as constants, checks that a zero word
encodes to zero check bits, and checks that the check bits of the XOR of two words are the XOR
of their check bits. The checker of the codec proofs is instantiated at each width and runs as
concurrent assertions.

The fragment buffer's unit test ``gld_frag_buffer_ecc_collide`` times the read of a descriptor
with a double error so that its corrupt response lands on the edge on which the reader marks a
chain of the same chip with a double error, and fails unless the two meet and the chip's count
rises by two on that edge.

``gld_frag_buffer_ecc_rebuild_race`` strands a chain of one chip with a double error in its
descriptor and sends a 40-record fragment on another chip a swept number of cycles after that
descriptor read, so that the writer's first grant lands on the cycle on which the idle buffer
asks for its rebuild. It fails if the drain runs while the buffer is not idle, if the fragment
is not done within 2,000 cycles or loses a record, if there is not exactly one rebuild per step,
if any page is used afterwards, and if no step of the sweep met that cycle. The sweep runs with
chip 0 losing and chip 3 writing, then chip 3 losing and chip 1 writing.

When fatal errors of two arrays meet on one edge, the buffer reports only the first of them in
the order descriptor, link table, returned-page FIFO, which is the order in which the interface
specification (Error correction) records them. The buffer testbench expects exactly one report
on such an edge in every test. ``gld_frag_buffer_ecc_same_edge`` makes the errors meet. Each
step flips two of a link entry, a descriptor and a FIFO entry, or all three, and starts their
reads a set number of cycles apart, and the offset is swept from -12 to 12 for each pair and for
all three. The test checks the reported array, the count of uncorrectable codewords, the
corrupted-fragment count of each chip, the words marked corrupt and the lost pages. Free,
charged and lost pages must sum to 512 on every cycle, and every page must be free again after
the rebuild. No buffer word is flipped, so the uncorrectable count of the edge shows a link
entry that a descriptor beat. The test prints how many steps met for each kind and fails if a
kind never met.

Two uplinks
~~~~~~~~~~~

The testbench has a serializer model on each uplink, each with its own random backpressure, and
a scoreboard per uplink. The reference model gives each accept its uplink from its L1 ID and
the ``UPLINK_MAP`` of its epoch, and checks each uplink's events in L1 ID order. Events and
triggers that a disabled uplink passes over are counted as rejected or discarded, and the
fragments of a discarded event were bound and their regions count as kept. At the reset map
every event goes to uplink 0, so every test above runs unchanged with ``up_ready[1]`` random
and uplink 1 idle.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Stimulus
     - Covers
   * - ``up2_registers``
     - ``UPLINK_MAP``, ``UPLINK_CTRL``, the per-uplink counters and the ID version
     - register rules
   * - ``up2_random_even``
     - random traffic with the map at ``0xAAAA``, independent random ``up_ready`` on each uplink
     - order per uplink, balance
   * - ``up2_all_uplink1``
     - map ``0xFFFF``, every event on uplink 1 and status packets on uplink 0
     - one uplink idle, monitoring apart from events
   * - ``up2_map_changes``
     - maps changed by commits while accepts keep coming, an accept on the commit edge included
     - map epoch
   * - ``up2_tag_wrap``
     - 64 entries allocated across both uplinks, 32-bit L1 ID wrap
     - release pointers passing each other's entries
   * - ``up2_silent_chip``
     - chip 3 silent for single triggers on each uplink, first with the map at ``0xAAAA`` and
       then at ``0xCCCC``, where the next event shares the silent event's uplink, then silent
       for the last three
     - target (c) per uplink
   * - ``up2_released_late``
     - the example of the specification: entry 1001 released on uplink 1 while 1000 waits for
       chip 3 on uplink 0, then a second header for 1001 and chip 3's header for 1000
     - matching of released entries
   * - ``up2_reset_midtraffic``
     - reset with both uplinks busy, then every port on the first edge after it
     - reset, first edge
   * - ``up2_latency``
     - single events on each uplink with that uplink idle
     - target (a) per uplink
   * - ``up2_disable_midpacket``
     - uplink 1 disabled several times inside an event packet and enabled again
     - cut packets, discards, restart at a packet
   * - ``up2_babble``
     - chip 0 babbling with the even map and twice the reset credit rate, 2,000 triggers
       (``gld_top_up2_babble_short``) and 100,000 (``gld_top_up2_babble_long`` in
       ``dv/tests_long.txt``)
     - target (d), U3
   * - ``up2_stall_disable``
     - ``up_ready[1]`` low with the map at ``0xAAAA`` until ``busy`` and rejected triggers and
       a pending commit, then uplink 1 disabled
     - U1
   * - ``up2_stall_reject``
     - 300 rejected triggers with both uplinks mapped and stalled, then the backlogs drain
     - U2, target (b) per uplink
   * - ``up2_port_saturated``
     - backlogs of 30 events on each uplink whose fragments have 1 or 5 payload words, sent first
       while all four chips send long fragments at full link rate and then again with the chips
       quiet, which must leave no wait between packets in either phase
     - buffer port slots, target (b) per uplink
   * - ``up2_monitor_move``
     - ``MONITOR`` moved to uplink 1 inside a readback packet that uplink 0 holds
     - U4
   * - ``up2_mix``
     - 2,500 triggers with both uplinks under independent random backpressure and long stalls,
       and the actions below at random moments
     - U1 to U4 together
   * - ``gls_two_uplinks``
     - six events with the map at ``0xAAAA``, two of them accepted two cycles apart so that
       both uplinks send at once
     - the gate-level run, both uplinks
   * - ``up2_random_late_answers``
     - 4,000 accepts about 20 cycles apart with ``HEALTH`` ``0x000F0001``, ``TIMEOUT`` 400 and
       the map at ``0xAAAA``. Each chip answers 95% of them with 0 to 6 records 5 to 150 cycles
       after the accept and stays silent for the rest
     - no idle edge inside a packet, wait between packets, silent chips, target (b)
   * - ``up2_answer_bursts``
     - 100 bursts of six accepts 12 cycles apart, 300 cycles between bursts, every chip
       answering with 1, 5 or 9 payload words, ``CREDIT`` ``0xFFFF0FFF``, the map at ``0xAAAA``
       from the 19th burst on
     - the same, target (a) on a busy uplink
   * - ``up2_backlog_bursts``
     - the answers of ``up2_answer_bursts`` with the map at ``0xAAAA`` in three rounds of 120
       accepts 12 cycles apart, both uplinks held for the first 30 accepts of each round
     - wait between packets in a draining backlog, target (b)

``up2_mix`` deals its actions from a shuffled deck, every kind once in each round and the
common ones twice. The actions are map commits (``0x0000``, ``0xFFFF``, ``0xAAAA`` and random
maps, with an accept on the commit edge), disables of either uplink (plain, inside an event
packet, and while the uplink holds a word), moves of ``MONITOR`` (also inside a monitoring
packet), long stalls of either uplink, both uplinks held with ``busy`` ignored until triggers
are rejected, a silent chip, a babbling chip and readback bursts, with status packets
throughout. The test checks every event, readback and status packet against the model, the
counters of each uplink and their discards, and 512 free pages at the end. It fails if any of its 19 kinds of event (the list
``mix_required``) never happened. Some of its checks are looser than in the directed tests:

* ``EVENTS_DISCARDED`` of each uplink is checked against a range, and only the sum over both
  uplinks is exact.
* A disable that cuts a readback packet loses a readback whose chip the testbench cannot always
  tell, so each chip's ``READBACK_OVERFLOWS`` is a range and only their sum is exact.
* The babbling chip is not held to strict truncation, and ``HEALTH`` is checked leniently.
* The common latency check of the testbench holds an event to the 32-cycle bound only while its
  uplink was idle. It leaves out, and counts as ``left_out``, an event when another packet showed
  a word between its last trailer and its first word, when a packet was cut after the previous
  one finished, when its uplink was off at the trailer or before the first word was due, or when
  the uplink was off between the previous packet and the first word while an accept of that
  uplink went unsent. The ports do not tell a rejected trigger from a discarded event, so near a
  disable an event behind a rejected trigger is left out though its uplink may have been idle.

The last three tests keep both fragment readers busy while events start. Each fails unless the
latency figure was taken over enough events with the uplink idle and enough events were waiting
when the packet before them ended. They also print the share of backlog edges on which each
uplink took a word, while ``up_ready`` is high. An edge has a backlog while a packet is under way
or while an event is waiting by the bounds of the wait check and has not shown word 0.
``up2_backlog_bursts`` prints it per round, from the release of ``up_ready`` until the round's
events are out.

``gls_two_uplinks`` is the test of the gate-level run (implementation document, section
Gate-level test), and it also runs in ``make test`` on the RTL. It fails unless three events
went out on each uplink, and it prints the edges on which each event was sent. The upsets and
SRAM errors of the gate-level run are timed against these edges, so its trigger times must stay
as they are. The SRAM errors are listed in its ``+gls_sram_flips``. On the RTL the test prints
every buffer word written with its event, uplink and read edge, and it fails unless each SRAM
error lies in a full buffer word of an event on the uplink of its reader, since a partial last
word is never read.

Three more runs put the error correction and the upset protection on the second uplink's
path. ``gld_top_ecc_up2_random`` flips single and double errors into buffer words and
descriptors with the even map and both uplinks under random backpressure, and fails unless
each uplink's events took flips of each kind. ``gld_top_ecc_mixed_map0`` is the same at the
reset map. ``gld_top_ecc_mixed_fatal`` puts double errors into descriptors, link entries and
returned-page FIFO entries in one run with both uplinks busy, and fails unless a double error
in a link entry was decoded. Where fatal errors of different
arrays come close, the ECC tests accept in ``ECC_ERROR_INFO`` any of them that no other was
surely reported before: one whose event had left on the uplink before the other's read, or an
earlier FIFO entry, which the allocator takes in ring order. ``gld_top_upset_up2_sweep`` sweeps every protected register with the even map
(``+upset_even_map``) and fails unless each of the 57 targets of uplink 1's scheduler,
formatter, reader and release pointer was flipped while ``up_valid[1]`` was high, and
``gld_top_upset_up2_random`` adds random upsets to 800 triggers with both uplinks busy.

Review findings
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Finding
     - Test
   * - R1
     - ``quarantine_all`` (forced quarantine with fragments bound), ``late_fragment`` (headers
       at D-1, D and D+1), and the drain check of each test (no used page at the end)
   * - R2
     - ``same_cycle_trailers``
   * - R3
     - ``commit_midtraffic``
   * - R4
     - ``empty_masked``, ``late_fragment`` (deadline just after a bind)
   * - R5
     - ``stall_reject``
   * - R6
     - ``skip_trigger`` and ``quarantine_all`` check that a rejoined chip stays normal with a
       latency of 20 to 60 cycles. ``backlog_rejoin`` covers the backlog of a dozen triggers,
       and ``backlog_rejoin_released`` the same backlog once its entries have left.
   * - R7
     - ``late_fragment``
   * - R8
     - ``lockloss_lost``, ``lockloss_survives``, ``lockloss_relock``
   * - R9
     - ``babble_short``, ``babble_long``
   * - R10
     - ``skip_trigger``
   * - U1
     - ``up2_stall_disable``, ``up2_disable_midpacket``
   * - U2
     - ``up2_stall_reject``
   * - U3
     - ``up2_babble`` (short and long)
   * - U4
     - ``up2_monitor_move``

Weak spots
~~~~~~~~~~

Eight cases need directed tests beyond the random runs. Their tests and checks are as follows.

* R6 with a backlog (``backlog_rejoin``): the rejoin header's accept is the 13th newest when it
  reaches the table. ``STATUS`` is polled every 20 cycles after the rejoin and must show chip 1
  normal. Headers of entries allocated before the rejoin must be counted in
  ``FRAGMENTS_QUARANTINED`` (the exact number from the chip model, with one either way for an
  accept inside the rejoin window), ``FRAGMENTS_LATE`` must stay zero, the only health error is
  the one desync, and chip 1 must be present in each event allocated after the rejoin.
* Released entries (``backlog_rejoin_released``): the matching table only drops a header as
  quarantined while its entry holds the chip quarantined. Once the entry has left, rule 2
  applies and the header is late, although the interface specification (Chip health) calls
  these fragments dropped while quarantined. The test checks only that late and quarantined
  headers together match the backlog and that the chip stays normal, since neither outcome is a
  health error.
* Resync hazard (``resync_stale_header``): the release write completes one edge before the
  header's last word, and ``resync_req`` follows one edge after that word. The header reaches
  the table while the chip is resyncing. The test was written for release 1.0, which took the
  first header that reached the table after that moment, and it expects the chip to rejoin with
  its old tag offset while the chip counts from a new value, to be normal 24 cycles after the
  header and to be missing from each later event until software quarantines it again. The
  interface specification (Chip health) compares only a header whose last word arrives after
  the edge of the ``resync_req`` pulse, and the design now drops this header. The test is
  therefore a known failure until its expectation follows the specification.
* Rejoin after the request (``rejoin_after_request``): chip 1 is forced into quarantine and
  released seven times, each time with the last word of one of its headers 6, 5, 4, 3, 2, 1 or
  0 edges before the ``resync_req`` pulse. Accepts are 100 cycles apart and the chip answers
  after 30 cycles, so its next header is about 100 cycles away. ``STATUS`` must show the chip
  resyncing 20 cycles after the header, and the chip, which counts from a new value after each
  request, must then rejoin with its next header and be present in each later event. On release
  1.0 the test fails from the first case on, where the dropped header rejoins the chip with its
  old offset.
* Counter clear in traffic (``clear_midtraffic``): the model counts an increment after the
  clear only if all moments at which the block may make it fall after the clear edge, and
  counts it as possible if any moment does. With chip 3's link idle for 60 cycles before the
  clear and until its next fragment, its counters come out exact, and so do
  ``TRIGGERS_ACCEPTED``, ``EVENTS_SENT``, ``UPLINK_WORDS`` and ``MONITOR_PACKETS``. The
  counters of chips 0 to 2 must fall in their ranges.
* Link gaps (``link_gaps``): the chip model's gap knob on all four chips, with all checks of
  ``random_traffic``.
* Chip reset release (``chip_reset_release``): the cut fragment's event must show chip 1
  present and truncated, ``FRAGMENTS_TRUNCATED`` must equal the number of events with chip 1
  truncated, ``LOCK_LOSSES`` stays zero, and ``STATUS.LOCKED`` read in the first access after
  the clear must show chip 1 hunting. The other three chips must show all counters zero except
  ``REGIONS_RECEIVED``, which must equal the regions each chip sent.
* Status packets (``status_fields``): with the block idle, five packets in five periods, the
  first at most 16 cycles after it is due, consecutive ones one period apart, and the words
  ``0x00000F00``, 0 and the events sent so far. The 16 cycles are our allowance because the
  specification gives no delay from the due cycle to the first word. In traffic, word 1 must
  show all chips normal and locked and word 3 must lie between the events sent one period
  before the packet and those sent when it appeared. After a hold of three periods a single
  packet must follow, holding the values of the last due cycle.
* Readback flood (``readback_flood``): behind a held event no readback can start. Chip 2 must
  therefore keep its first four readbacks and count eight overflows, and the other chips none.
  With the idle uplink held the offered readback may or may not count as started, and one or
  two overflows of six are therefore accepted. With events backlogged the shares are measured
  over whole rounds, from the end of the first monitoring turn to the end of the last one. In
  ``N`` rounds the monitoring class must send ``16 N`` words within 4 and the event class
  ``240 N`` words within its longest packet.

Second review: case (1) is ``stall_reject``, case (2) ``quarantine_all``, case (3)
``burst_24`` and case (4) ``lockloss_relock``.

Targets
-------

Each measuring test prints one ``FIGURE name=value`` line and fails if its target is missed.
A word appears on the first edge on which it can be taken, as the specification's latency
rules count it.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Figure
     - Target
     - Tests
   * - ``latency_max_cycles``
     - at most 32, (a)
     - all tests, over events with all four chips present and the uplink idle
   * - ``backlog_uplink_busy_percent``
     - at least 95, (b)
     - ``stall_reject``
   * - ``random_late_answers_backlog_busy_percent_uplink0``, the same for ``answer_bursts`` and
       ``backlog_bursts_round0`` to ``round2``, and ``_uplink1``
     - at least 95, (b)
     - ``up2_random_late_answers``, ``up2_answer_bursts``, ``up2_backlog_bursts``
   * - ``packet_wait_max_cycles_uplink0`` and ``_uplink1``
     - 0, and no event's word 0 after its bound (interface specification, Sharing an uplink)
     - all tests, over events waiting when the packet before them ended
   * - ``silent_close_after_deadline_cycles``
     - at most 16, (c)
     - ``silent_chip``, and ``up2_silent_chip`` per uplink
   * - ``silent_other_latency_growth_cycles``, ``skip_latency_growth_cycles``
     - at most 80 (one event time), (c)
     - ``silent_chip``, ``skip_trigger``
   * - ``up2_silent_other_latency_growth_cycles_uplink0`` and ``_uplink1``
     - at most 80 on each uplink, (c)
     - ``up2_silent_chip``
   * - ``babble_good_chip_regions_lost``
     - 0, (d)
     - ``babble_short``, ``babble_long``

The latency growth of an event is the number of edges from its last trailer to its first
uplink word, less one and less the baseline of 32 cycles. It is taken over the events with all
four chips present, so a silent or skipping chip's own events stay out, and the figure line
also prints the number of events measured (``events=``). A test fails if that number is below
what it expects, because the largest growth could hide in the events left out. ``silent_chip``
and ``up2_silent_chip`` expect every event with all four chips present, and ``skip_trigger``
every event accepted before the skipped one or more than 16 cycles after chip 1's rejoining
header. The events in between lack chip 1 and are not measured. Both silent tests also
check that the first event behind each silent one on each uplink in use is in the figure. With
the map at ``0xAAAA`` that event is always on the other uplink, so ``up2_silent_chip`` repeats
the phase at ``0xCCCC``, where a silent event that is first of its pair of L1 IDs has its
follower on its own uplink. The late empty fragments after the last four silent triggers make
the follower complete just as the silent event is released ahead of it, where the silent event
delays it most.

Cover points
------------

The testbench's covergroups sample each event chip outcome (present, present and truncated,
present with a CRC error, missing, missing and quarantined) crossed with the chip number, each
packet type (event, readback, status), an uplink word held by ``up_ready``, and ``busy`` high
out of reset. With two uplinks they also sample event and monitoring packets on each
uplink, an event discarded by a disabled uplink, a packet cut by a disable, and a change of
``MONITOR`` while a monitoring packet is under way. The figures above also record that 64 entries were open at once
(``tag_wrap_peak_entries``), that four trailers met on one edge
(``same_cycle_trailer_cycles``), the peak of used pages (``buffer_peak_pages``) and readback
overflows (``monitoring``). The weak-spot tests print the headers dropped after a rejoin
(``backlog_rejoin_dropped_headers``), the events lost to a stale rejoin
(``resync_stale_events_lost``) and the words of each class over whole rounds
(``readback_flood_monitor_words``). ``+trace_packets`` lists each uplink packet with its type,
length and edges.

The reset synchronizer's unit test samples each flip by chain, and by stage crossed with the
phase of the reset (working, in reset, or releasing) in ``reset_sync_upset_cg``.
