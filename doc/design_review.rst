Design review
=============

The tables below list failure cases that were worked through the design before the RTL was
written, each with the fix that went into the design and the test or run that covers it. The
second table holds four cases found in a later reading.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A chip is bound and writing pages when it is quarantined or its deadline passes. The
       entry is released without its data and the writer's later done leaks the pages or
       lands in the next event that reuses the slot.
     - high
     - Only a writer's done moves a chip out of bound. Deadline and quarantine change waiting
       chips only and tell the bound chip's writer to stop. An entry is complete only when no
       chip is waiting or bound.
     - ``gld_top_quarantine_all``, ``gld_top_late_fragment``, ``gld_event_truncate``, the drain
       check of each top-level test, and the protocol models
   * - R2
     - Two chips finish fragments for one entry in the same cycle. The entry is released and
       the formatter reads a descriptor before it is written.
     - high
     - A writer queues done only after its last word and link entry are written. Done
       requests drain by round robin into the descriptor store, and the chip is marked done
       only after its descriptor is written.
     - ``gld_top_same_cycle_trailers``, ``gld_frag_buffer_exact``, and the protocol models
   * - R3
     - A threshold commit lands while one chip is inside a fragment and another is idle. One
       event then mixes two settings.
     - medium
     - One configuration epoch per event, taken at the next allocation and carried in the
       bind answer. A second commit waits for the old epoch to drain.
     - ``gld_top_commit_midtraffic``, ``gld_event_epoch``, ``gld_hit_filter_unit``
   * - R4
     - A fragment with no records uses the writer's spare page as its head. The formatter reads
       zero words and does not free it, and empty fragments drain the buffer.
     - high
     - A chain exists only once its first word is written. A zero-word fragment owns no page
       and no chain is walked for it.
     - ``gld_top_empty_masked``, ``gld_top_late_fragment``, ``gld_frag_buffer_exact``, and the
       protocol models
   * - R5
     - After a long uplink stall with 256 or more rejected triggers, a good chip's header
       aliases an open entry with the same low byte and counts as a duplicate.
     - high
     - Tags are extended to full L1 IDs and matched on 16 bits or more. A fragment of a
       rejected trigger is dropped with no health error.
     - ``gld_top_stall_reject``, ``gld_event_rejected``
   * - R6
     - A chip that rejoins sends its backlog for entries that hold it quarantined, each counts
       as a duplicate, and the chip is quarantined again in a loop.
     - high
     - A header whose entry holds the chip quarantined is dropped while quarantined with no
       health error.
     - ``gld_top_backlog_rejoin``, ``gld_top_skip_trigger``, ``gld_top_quarantine_all``,
       ``gld_event_health``, and the protocol models
   * - R7
     - A header arrives one cycle after its chip timed out in an open entry and counts as a
       duplicate.
     - medium
     - Timed out is a separate state and the late test comes before the duplicate test.
     - ``gld_top_late_fragment``, ``gld_event_deadline``, and the protocol models
   * - R8
     - A chip loses lock in mid-fragment and relocks inside it. The rest of the fragment
       arrives outside a fragment and its regions are not counted.
     - medium
     - After a lock loss the parser discards until the next header or trailer, and a trailer
       adds its missing regions to the truncated count.
     - ``gld_top_lockloss_lost``, ``gld_top_lockloss_survives``, ``gld_frag_parser_unit``
   * - R9
     - A chip at full link rate takes about 36 of the 75 event words per event time and the
       backlog fills the table.
     - high
     - A per-chip share credit at the writer cuts that chip's fragments only.
     - ``gld_top_babble_short``, and ``gld_top_babble_long`` outside CI
   * - R10
     - A chip misses an accept. Its next header carries the previous tag, and two events wait
       for the deadline.
     - high
     - On a BCID mismatch the BCID is compared with the next newer open entry. A match
       quarantines the chip at once and requests a resync.
     - ``gld_top_skip_trigger``, ``gld_event_classify``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With tags extended against each chip's last bind, 300 rejected triggers leave each
       reference 300 IDs behind, and no healthy chip can bind again.
     - high
     - Tags are extended against the newest accept received, rejected ones included.
     - ``gld_top_stall_reject``, ``gld_event_rejected``
   * - S2
     - All four chips are quarantined together. Each new entry is complete at once and is
       released before a rejoining chip's first header arrives. No chip can then rejoin.
     - high
     - A rejoining chip's header is matched by BCID against the 16 most recent accepts,
       whether their entries are still open or not.
     - ``gld_top_quarantine_all``, ``gld_event_health``
   * - S3
     - A normal burst of 24 triggers in 12 us with 15-word fragments exceeds a share credit of
       eight event times, and a well-behaved chip is truncated.
     - medium
     - The credit depth is 1,024 words after reset, enough for such bursts, while the rate
       still holds a babbling chip to about 19 words per event time.
     - ``gld_top_burst_24``, ``gld_frag_buffer_credit``
   * - S4
     - After a lock loss, the next fragment's trailer is taken for the lost one and its region
       count is subtracted from the wrong fragment. The truncated count then goes backwards.
     - medium
     - The trailer carries the L1 tag. Its count is used only when the tag matches the closed
       fragment, and otherwise the fragment is counted as lost.
     - ``gld_top_lockloss_relock``, ``gld_frag_parser_unit``

Triple modular redundancy
-------------------------

The protection of the control state was worked through the same way, with single upsets,
resets, synthesis, layout and the injection test. These cases changed the design.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - One upset in the entry field of a writer's queued done request sends the descriptor and
       the done to another entry. The first entry keeps the chip bound and the head never
       completes. An upset in the head page frees a chain that another entry owns.
     - serious
     - Every field that names an entry, chip, page, epoch, token kind or length, or carries a
       valid bit, is protected, in pipeline stages, flop FIFOs and the writers.
     - ``gld_top_upset_directed`` (done request entry and head page, bind answer entry and
       result, each flipped while the request is held in its queue, which the test checks),
       ``gld_top_upset_sweep``, and the random upset tests with the drain check of free pages
   * - T2
     - An upset of ``up_valid`` while ``up_ready`` is high repeats or drops a word, and one in
       the length bits of a header word misframes every later packet.
     - serious
     - ``up_valid``, the output word register and the formatter's length and word counters are
       protected.
     - ``gld_top_upset_directed`` (output stage under backpressure),
       ``gld_top_upset_backpressure``
   * - T3
     - An upset in the reset synchronizer's output flop resets every unit for a cycle in
       mid-run.
     - serious
     - Three synchronizer chains, each reset by ``rst_n``, voted once before the reset tree.
     - ``gld_top_upset_directed`` (both stages of each chain in traffic, with no counter
       cleared and no event lost)
   * - T4
     - The three copies of a bit sit side by side, and one particle flips two of them.
     - serious
     - The layout gives copies 0, 1 and 2 row bands of their own with a free row between
       them, pads every copy flop so that no two copies abut, and ``make pnr`` reports the
       smallest distance between two copies of one bit and fails on a copy outside its band.
     - ``make pnr`` figures, 7.56 um or more on every unit against 3.78 um with padding alone
       (implementation document, section Protected registers)
   * - T5
     - The flop estimate left out the configuration, state machines, pointers, carried fields,
       voters and compares.
     - minor
     - Estimate redone, and the event core's timing taken from a new synthesis and layout.
     - ``make synth`` census (45,132 copy flops of 64,618) and ``make pnr`` figures, the event
       core met at both corners (implementation document, section Protected registers)
   * - T6
     - A reset in mid-traffic clears ``TMR_CORRECTIONS``, and upsets injected in reset or just
       before it are never counted, so the counter check fails on a correct design.
     - minor
     - The check counts per reset interval and leaves out upsets injected in reset or within
       the flag pipeline's depth before it.
     - ``gld_top_upset_reset``

Quota at the spare grant and rejoin after a resync
--------------------------------------------------

Two later changes were worked through the same way from the requirements, the architecture and
this specification: the quota decided when a writer is granted its spare page (with the share
credit spent on the next cycle), and the rejoin that only takes a header stamped after the
resync request. The guarantee, the pool threshold for every alpha, the babbling-chip budget,
the share credit on back-to-back records, truncation at the deadline, quarantine and reset with
a spare held, the buffer filling as an event's last fragment lands, and single-copy upsets of
the resync counts held. These cases were found.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - An empty fragment closes one edge after its writer asks for a spare, and the grant comes
       on or after the close. The specification gave that page no point at which it is free
       again, so a quiet block could show a used page at idle, or leak it.
     - medium
     - The specification now says that a spare reaching a writer on or after the close is
       handed back, so an idle block has no used page.
     - ``gld_top_spare_at_close`` (empty, masked and page-crossing fragments from all chips,
       idle checks of ``OCCUPANCY``, the status packet and ``busy``, also after a forced
       quarantine and a chip reset in an open fragment)
   * - J1
     - Eight releases of one chip within a header's flight of 16 cycles wrap the resync count
       modulo 8, so a header from before the first request matches the count again.
     - minor
     - None needed. A release of a chip that is not quarantined is ignored, which the
       specification now says, so each request needs a quarantine and a release, at least
       four cycles, and eight requests take longer than a header's flight.
     - ``gld_top_rejoin_meets_quarantine`` (a second release in the window makes no request)
   * - J2
     - A forced quarantine takes effect on the edge on which the rejoining header reaches the
       table. The specification gave no winner, and a rejoin would leave the chip normal with
       a resync request going out.
     - medium
     - The quarantine wins, and the specification says so.
     - ``gld_top_rejoin_meets_quarantine`` (the write swept over the header's 4 to 16 cycle
       flight, one edge more on each side). The same tie with a quarantine by the chip's own
       health (lock loss) has no test.

Error correction
----------------

The error correction of the fragment buffer was worked through the same way, with single and
double errors in each array, errors that meet a quarantine, a deadline or a stall, and the page
accounting. The code sizes, the SRAM ports, the trailer bit, the idle latency and the
decoder's depth held. These cases changed the design.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A descriptor of a 28-page fragment takes a double error, so its chain is never walked.
       Only the reader's frees lower a charge, and the chip's guarantee of 48 pages shrinks to
       20 until reset.
     - serious
     - Each chip keeps a protected count of its stored chains. Once that count is zero and the
       writer holds no open chain, the charge beyond the writer's own pages moves to lost.
     - ``gld_top_ecc_double_descriptor`` (a 16-page chain stranded at ``GUARANTEE`` 128, then
       120 pages of the same chip stored with ``REGIONS_TRUNCATED`` zero),
       ``gld_frag_buffer_ecc`` (descriptor double errors in traffic, lost pages counted exactly)
   * - E2
     - With a guarantee of 128 pages the pool is empty, and a single dropped returned-page
       entry makes the last chip's 128th page be refused. At 48 pages the same happens after
       about 320 lost pages, and only a reset gives them back.
     - serious
     - The free store is rebuilt when pages are lost and the buffer is idle.
       ``CTRL.RECLAIM`` holds ``busy`` until a rebuild, and ``STATUS.GUARANTEE_AT_RISK`` is set
       while the lost pages exceed the pool.
     - ``gld_top_ecc_reclaim`` (three pages lost at 128, the status bit, a rebuild forced in
       traffic, then every chip storing 120 pages), ``gld_frag_buffer_ecc_pool0``
   * - E3
     - After power-up the SRAMs hold random bits. When a chip times out before its descriptor
       is written, the stale descriptor decodes as a double error about two times in three,
       and a trailer bit and ``ECC_ERROR_INFO`` are set for a chip that sent nothing.
     - serious
     - Only descriptors of chips that the entry holds done are decoded and acted on. A link
       entry counts only where the chain goes on, and only words of the fragment are checked.
     - ``gld_top_ecc_random_start`` (all SRAMs filled with random bits, a chip silenced so that
       entries time out, every error register and status bit zero throughout)
   * - E4
     - A double error in the first link entry of a 40-record fragment replaces the rest with
       zero words. About 31 records are then neither sent nor counted as masked, truncated or
       dropped.
     - serious
     - ``FRAGMENTS_CORRUPTED`` counts such fragments per chip, and the region identity is
       stated over the other fragments only, because records packed across words cannot be
       counted.
     - ``gld_top_ecc_double_buffer``, ``gld_top_ecc_double_link`` and
       ``gld_top_ecc_double_descriptor``, each with the reference model's trailer bits and
       ``FRAGMENTS_CORRUPTED``
   * - E5
     - A counter clear after a link error zeroes ``PAGES_LOST`` while the pages are still
       missing, and free plus lost pages no longer add up to 512.
     - minor
     - ``PAGES_LOST`` is a read-only status field that mirrors the allocator's protected count,
       cleared only by reset or a rebuild.
     - ``gld_top_ecc_clear_lost``
   * - E6
     - A double flip of data bits 6 and 7 falls in two interleaved codewords, so both are
       corrected and no trailer bit is set. The count for one word with two single errors was
       not defined.
     - minor
     - ``ECC_CORRECTED`` counts codewords. Double flips from the testbench or from
       ``ECC_INJECT`` take both bits from one codeword, and ``ECC_INJECT`` names the codeword.
     - ``gld_top_ecc_random`` (words with a flip in each codeword count two),
       ``gld_top_ecc_double_buffer`` (flips within and across codewords), ``gld_top_ecc_inject``
       (single and double on each codeword), ``gld_secded_unit``
   * - E7
     - With pages already lost, two chains end in one cycle. Both stored-chain counts fall
       while one last page still waits on the release path, so the idle buffer rebuilds and
       that page enters the free store twice. Without any error the same window moves the
       waiting page's charge to lost.
     - serious
     - A release carries a last-page flag, and a stored-chain count falls only when the
       allocator accepts the last page. Stranding and the rebuild also wait for an empty
       release path.
     - ``gld_top_ecc_release_race`` (chains ending back to back with pages lost, then 300
       triggers with ``PAGES_LOST`` zero on every read), ``gld_top_ecc_random_start``, the
       bounded ``page_alloc_8_lost`` proof (depth 15, release path and rebuild), and the
       idle check of ``PAGES_LOST`` at the end of every top-level test. With two readers, the
       buffer test ``gld_frag_buffer_chain_pair`` sweeps two chains onto adjacent edges and
       both last pages into the release path at once, with and without pages lost.

Second uplink
-------------

The second uplink was worked through with two-uplink traffic, one uplink stalled, map and
monitoring changes, late fragments for released entries and the budgets. The share of the
buffer port (0.985 of the cycles against slots of one in eight and one in four), the read
ports of the descriptors and the link table, the 32-cycle latency and the silent-chip close at
each release pointer held. These cases changed the design.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - With the map reset to ``0xAAAA``, a module whose ``up_ready[1]`` is held low fills the
       ring with entries waiting for uplink 1. Every trigger is then rejected, uplink 0 goes
       idle, and a map commit waits for an allocation that never comes, so only ``rst_n``
       recovers.
     - serious
     - The map resets to ``0x0000`` (one uplink). ``UPLINK_CTRL.ENABLE`` has a bit per uplink
       and acts at once. A disabled uplink drains its events in order, frees their pages and
       counts them in its ``EVENTS_DISCARDED``.
     - ``gld_top_up2_stall_disable`` (``up_ready[1]`` low with the map at ``0xAAAA`` until
       ``busy`` and rejected triggers, then uplink 1 disabled, with the pending commit taken,
       uplink 0 carrying on, every discard counted and 512 free pages at the end),
       ``gld_top_up2_disable_midpacket``, ``gld_uplink_enable``
   * - U2
     - After 300 rejected triggers, extending a fragment's tag against the chip's last bound L1
       ID gives an L1 ID older than the head, and every chip's fragments go late.
     - serious in the plan, none in the design
     - The specification already extends tags against the newest accept received, rejected
       ones included.
     - ``gld_top_up2_stall_reject`` (300 rejected triggers with both uplinks mapped, then every
       chip bound on the next accepted trigger)
   * - U3
     - The share credit holds a chip to 16.5 words per event time. With both uplinks in use
       that cuts a third of each chip's regions while neither uplink is half full, and no single
       rate suits both the single and the even map.
     - minor
     - ``CREDIT.RATE`` sits in the epoch configuration with the map, so software sets both in
       one commit, and the specification gives the rate for each map.
     - ``gld_top_up2_babble_long`` in ``make targets`` (100,000 triggers, even map, twice the
       reset rate) beside ``gld_top_babble_long``, and ``gld_top_up2_babble_short``
   * - U4
     - A change of the monitoring uplink while uplink 0 is inside a readback packet lets
       uplink 1 send the chip's next readback first, and a per-word pop can split or repeat a
       packet. Waiting for uplink 0's packet end instead holds monitoring behind a stalled
       uplink.
     - medium
     - Monitoring has one owner, and a source gives up a packet only when the packet starts.
       The next packet goes to the new uplink at once and the old uplink finishes only the
       packet it started. Readbacks around a change may arrive in either order across the
       uplinks.
     - ``gld_top_up2_monitor_move`` (a change of ``MONITOR`` inside a readback packet with
       ``up_ready[0]`` low, every readback arriving once and whole), ``gld_uplink_handover``

Event start and the partial last word
-------------------------------------

The rule that starts an event only once its reader is far enough ahead was worked through twice
from the requirements, the specification and the architecture, first as an exact count of the
reader's reads over the old reader and then with the partial last word of each fragment carried
in its descriptor. These cases were found.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Map ``0xAAAA``, both uplinks drain a backlog of events whose four fragments have one
       payload word each, while the four chips send long fragments at 79% of link rate or more.
       Each fragment costs its reader a whole buffer access for one payload word, so the readers
       need 0.615 accesses a cycle and the writers 0.463, against one. The uplinks wait about two
       cycles before each packet and are busy 87% of the time.
     - high
     - The writer puts the one to three payload words of a partial last word into the
       descriptor, and the reader reads only full buffer words. A reader on its own slots then
       needs at most ``n`` cycles for ``n`` payload words.
     - ``gld_top_up2_port_saturated`` (no wait and 100% busy in both phases; 87% to 95% and up
       to 37 waits before the change)
   * - S2
     - A start rule that waits for up to three reads on the reader's own slots holds an event
       3 to 4 cycles longer than the port forces, and an event on an idle uplink starts 36 to
       37 cycles after its last trailer.
     - medium
     - With full words only, one read of the event made is enough, and an event with no full
       word starts at once. The reads are counted exactly from ``read_fetched``.
     - latency check of every top-level test, ``gld_top_packet_no_idle``,
       ``gld_top_up2_answer_bursts``, ``gld_top_up2_backlog_bursts``,
       ``gld_uplink_late_grant``, ``gld_uplink_late_spare``
   * - S3
     - An upset in a job's read count or in the formatter's count of reads leaves the count
       off for good, and the uplink never starts another event.
     - high
     - The read count sits in the protected job slots, the count of reads is protected, and an
       assertion checks it is zero whenever the formatter and the job queue are idle.
     - ``gld_top_upset_up2_sweep`` (flips every protected register), ``reads_counted_when_idle_a``
   * - S4
     - With the readers' releases ahead of the writers' spare returns, a return can wait longer
       than the three cycles in which a grant must count a freed page, so a chip at the pool
       threshold is refused and its record cut.
     - medium
     - Every spare return is taken and uncharged on the cycle it is offered, and its page waits
       in a slot of its chip, counted free, until the free-page FIFO can take it.
     - ``gld_frag_buffer_chain_pair``, ``gld_frag_buffer_reader_asks``, ``page_alloc_8``
   * - S5
     - "Waiting" from the moment an event is complete cannot be met: a descriptor answer comes
       three cycles after its request and a payload word four cycles after its read.
     - none in the design
     - The specification counts an event as waiting from the edge by which the latency bounds
       would have its first word on an idle uplink.
     - wait check of every top-level test
   * - S6
     - A 17-word fragment's last page holds only the partial word. Freed without a read, it can
       reach the allocator ahead of the page before it, and the stranding check then moves that
       page's charge to lost in a run with no upset.
     - medium
     - A page with no full word left is freed by the fetcher in chain order, behind the page
       before it.
     - ``gld_frag_buffer_full_words`` (each chain's pages freed in order, its end last)
   * - S7
     - Chips 0 and 1 send one word, chip 2 four and chip 3 is silent. If the fetcher spends a
       cycle on each short fragment and the other scheduler holds the descriptor port, word 0
       comes 19 cycles after the deadline, against 16.
     - medium
     - The walker frees the page of a fragment of one to three words as it takes the command,
       so such fragments cost the fetcher nothing.
     - ``gld_top_silent_chip``, ``gld_top_up2_silent_chip``, ``gld_frag_buffer_full_words``
   * - S8
     - A backlog of events with four empty fragments: each scheduler takes about 13 cycles per
       event with the descriptor port shared, against 9 words sent, so the uplink is busy about
       70% of the time.
     - low
     - None. The specification's pointer bound allows it and such events carry no payload; it
       is listed under known issues.
     - not tested
   * - S9
     - A monitoring packet that starts while an event is held delays that event by up to seven
       cycles past its bound.
     - none in the design
     - The latency bounds hold for an idle uplink, which the specification now defines as one
       with no packet going out in between. A held event lets a waiting monitoring packet go
       ahead outside the round robin, with no change of either deficit.
     - ``gld_uplink_held``
   * - S10
     - The example for "waiting" claimed packet after packet with no gap also for packets shorter
       than the pointer bound allows.
     - none in the design
     - The example now names packets of at least ``n + 17`` words.
     - specification text
   * - S11
     - An ``ECC_INJECT`` flip applied to a fragment's partial last word is never read, so
       ``ARMED`` clears and nothing is counted. Software's check of the error path then passes
       silently, and where every fragment has one to three payload words it never counts.
     - medium
     - Each buffer write carries a full flag beside its address in the writer's protected write
       queue, set for a word that filled and for a flush that reached its fourth lane (the rule
       that leaves the descriptor's partial words at zero). The buffer takes the request and
       flips check bits only on a full write, so a partial word keeps its true check bits and
       the request stays armed until a full word is stored.
     - ``gld_top_ecc_inject_partial``, ``gld_top_ecc_inject``, ``gld_top_ecc_inject_sweep``,
       ``gld_frag_buffer_ecc_inject_partial``, assertions ``inject_flip_taken_a`` and
       ``inject_partial_word_a``
   * - S12
     - The descriptor's codeword now also covers three payload words, so a double error there
       empties the whole fragment and is fatal, where the same error in a buffer word would cost
       only the trailer bit.
     - low
     - None. One codeword keeps the descriptor's error handling unchanged; a separate code for
       the payload words would need its own corrupt path to the trailer.
     - ``gld_top_ecc_double_descriptor``, ``gld_top_ecc_random``
   * - S13
     - A page freed "once its last word has been read" and the corrupted-fragment rule for a
       broken chain no longer fit pages that are never read.
     - none in the design
     - The specification now frees such a page when the reader passes it, and a break with
       only the partial word behind it loses no payload and leaves the trailer bit clear.
     - ``gld_frag_buffer_full_words``, ``gld_top_ecc_double_link``
