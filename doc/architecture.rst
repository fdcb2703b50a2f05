Gilding-EVB microarchitecture
=============================

Gilding-EVB sits on the pixel module between four readout chips and one uplink. Each chip has a
separate receive path, buffer guarantee and state in each event, and a chip that misbehaves can
lose only its data. A health state lets the event builder stop waiting for it. Three resources
are shared: the event table, the fragment buffer with its page allocator, and the uplink. Each
is arbitrated with a bound that does not depend on what another chip sends.

::

   link[c] 16b  +-----------+   +---------+   +--------+   +-----------------+
   ------------>| link      |-->| fragment|-->| hit    |-->| writer[c]       |--+
                | front end |   | parser  |   | filter |   | (frag buffer)   |  |
                +-----------+   +---------+   +--------+   +-----------------+  |
                     |  lock       | bind req     ^ bind answer   | done        v
                     v             v              |               v      +------------+
   resync_req <-- chip health <-- event matcher --+--> event table       | SRAM pages |
                                      ^                    | release     | 2048 x 128 |
                    l1a (L1 ID, BCID) +                    v             +------------+
                                                    uplink scheduler <-- reader  |
   APB <-> registers and counters                   and formatter               |
           busy <- trigger throttle                       | up_data 32b          |
                                                          v                      v

The whole block runs on ``clk`` at 80 MHz with one asynchronous active-low reset, released
through ``gld_reset_sync``. The top level, ``gld_top``, holds the units below and nothing but
their wiring and a few gates that merge flags. Its own registers, the reset synchronizer and the
trigger input register, sit in ``gld_glue``, so that every register is in a unit that is laid out.


Receive path
------------

The link PHY hands over 16 bits a cycle with no flow control, and each per-chip stage must keep
up with the link and not stall it. A 66-bit block completes on 8 of every 33 cycles, and the
payload carries at most 0.57 records a cycle at the shortest record length. One record a cycle
in the parser therefore leaves margin.

``gld_link_frontend`` builds 66-bit blocks out of the 16-bit words, hunts for block lock by
slipping one bit per bad sync header, and descrambles the payload. It reports lock, lock loss
and bit errors.

``gld_frag_parser`` decodes control blocks, runs the CRC-32 over the header and data payloads,
and unpacks records from a bit accumulator that is refilled one data block at a time. It sends
a bind request to the matcher for each header and pushes an ordered stream of tokens (one
header, the records, one trailer) towards the filter. Each fragment it opens is closed by a
single trailer token, also when it is cut short by a second header, a lock loss or a path
reset, which keeps the later stages simple.

``gld_hit_filter`` holds the header token until the matcher answers. The bind answer can arrive
before its header reaches the head of the token FIFO. Answers therefore wait in a small queue
and pair with headers in order. The token FIFO in front of the filter covers the matcher's
latency at full link rate. A bound fragment is filtered with the settings of its event's
configuration epoch. Hot pixels and low ToT hits are cleared, emptied records are dropped as
masked, and records past the region cap are cut. An unbound fragment is dropped whole and its
records are counted.


Event table and matcher
-----------------------

The event table is a ring of 64 entries held in flops, allocated at the tail in accept order
and released from the head. Events therefore leave in L1 ID order without sorting. The table is
the only writer of entry state. The matcher, the writers, the deadline logic, the health state
and the scheduler all send it requests, and it merges same-cycle requests on one entry in a
fixed order (deadline, quarantine, skip, bind). The bind answer is the merged result, and the
filter only learns of binds that the table applied.

Rejected triggers leave gaps in the L1 IDs of the open entries, and the 8-bit tag alone is
therefore not unique. The matcher turns the tag back into a full L1 ID against the newest
accept it has seen, rejected ones included, and compares it with all open entries in parallel
on all 32 bits. Extending against the newest accept rather than the chip's last bind matters
after a long uplink stall: with 300 rejected triggers and no binds in between, a reference that
stayed at the last bind would put each later tag 256 IDs too low, and healthy chips would not
bind again.

The head that tells a late header from one for a rejected trigger is the oldest allocated
entry. With no entry allocated it is the L1 ID after the newest trigger, rejected or not, so
the table takes it from the same register as the tag extension.

A desync whose BCID is that of the next accept's entry means a missed accept. Each entry
carries a gap bit, set when a trigger was rejected between the previous allocation and its own.
The matcher reads the slot after the matched entry, or the entry allocated on that edge, and
takes it as the next accept's only when its gap bit is clear. Otherwise the next accept was
rejected, the slot holds a later one, and the header stays a plain desync. A single bit per
entry keeps this check off the BCID stage's critical path, which a 32-bit L1 ID compare would
lengthen.

Because a chip sends its fragments in accept order, a bind also marks older entries still
waiting for that chip as skipped. An event with one silent chip therefore closes as soon as
that chip's next fragment binds, and at its deadline at the latest.

Only a writer's done moves a chip out of bound. The deadline and a quarantine change waiting
chips only, and tell a bound chip's writer to stop. This ties each page chain to a single live
entry, and an entry cannot be released while one of its fragments is still being written.

Each open entry compares its 17-bit deadline with a free-running time counter each cycle and
sets a sticky expired bit on its deadline edge. An uplink stall longer than the counter's range
therefore cannot make an old deadline look fresh. We first planned a sweep that visits one
entry a cycle, but a swept entry past its deadline could be marked skipped or quarantined
before the sweep reached it, and its timeout would be lost. Sixty-four equality compares of 17
bits cost less than the bookkeeping that would avoid that.

A new entry's deadline (the time of its accept plus the timeout of its epoch, less one) is
formed in the cycle of the accept, but it is written into the entry only on the following edge,
from a protected store register. In the cycle between, the entry's compare and the bind lookup
read the store instead of the entry. The epoch choice and the deadline adder then end at the
store, and not at the inputs of all 64 entries.

``gld_event_table`` holds the entry registers, the time counter with the deadline compares, the
epoch and the trigger history, and places three modules of its own for the rest. Each carries
the assertions on its own logic. The upset tests and the gate-level upset list reach the
protected registers of these modules by their instance names, for example
``u_event_core.u_table.u_ring.u_tmr_tail``.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Module
     - Instance
     - Contents
   * - ``gld_event_ring``
     - ``u_ring``
     - head, tail, count, full and empty flags, head mask, and the free of a released head slot
   * - ``gld_event_release``
     - ``u_release``
     - one pointer per uplink with its offer, the fields at the pointer, and the entries
       released on each edge
   * - ``gld_event_merge``
     - ``u_merge``
     - bind classification and answer, the chip state read a cycle ahead, the same-cycle merge
       into the chip states, and the timeout count of each chip


Fragment buffer
---------------

The buffer is 512 pages of 64 bytes, stored as 2,048 words of 128 bits in two
``RM_IHPSG13_1P_2048x64`` macros side by side. The macro's read data arrives about 9.3 ns after
the clock at the slow corner and is therefore registered straight away. The single port is
shared by an arbiter. The reader has priority while its prefetch FIFO has room, and the
writers, which need about half a word a cycle together, are served within a bound their write
queues cover.

Free pages come from a fresh-page counter until all 512 have been used once, and after that
from a FIFO of returned pages. Reset therefore needs no initialization sweep. The link table
holds the next page of each page. Both sit in two-port macros behind ``gld_ram_2p``, and their
users do not read and write one address in the same cycle.

Each writer re-encodes the filtered records, packs them into 128-bit words and holds one spare
page so that a page boundary does not wait on the allocator. An empty fragment owns no page
because a chain starts only with its first word. At the end of a fragment the writer flushes
its partial word, and only once its last word and link entry are in the macros does it queue
its done request. The four writers' done requests drain by round robin into the descriptor
store, and the table hears of a done only after the descriptor is written. The scheduler
therefore cannot read a stale descriptor.

A writer takes its tokens through a two-entry skid buffer (``gld_skid``). The writer decides
whether it can take a token from its state, the deadline order, the room in its write queue and
link port, the wait for its spare page and the age of its share credit. The filter's last two
stages advance on that ready, and the second one also decides whether a header lets the
hot-pixel CAM take its staged entries. Without the buffer this chain ran from the writer's
registers into the CAM entries in one cycle and was the worst path of the full-size synthesis.
The buffer's ready is its empty skid entry and its output is its output entry, both registers,
so neither unit waits on the other's logic. A token passes in one cycle when the writer takes
every token, and the writer still takes one token a cycle. When the writer stops, the output
entry holds the token it did not take and the skid entry catches the one the filter sent on the
same edge, after which the filter sees the ready low.

The buffer adds one cycle between the filter and the writer. The writer treats a token that
waited in the buffer as one that arrived on the cycle it is taken. A deadline or quarantine
order that comes while a token waits stops the writer before it takes that token, and a record
taken during a chip reset is cut, wherever it waited. The writer counts a record's length and
hits as the record enters the buffer, which keeps the population count of the hit map off the
path to the keep decision. The valid bits, the token's kind, entry and trailer flags and the two
counts sit in protected registers, and the region is payload, as in the filter's stages.

A chip reset does not close the writer's fragment. The parser still ends it with a trailer,
marked truncated when the parser had the fragment open, and the writer keeps taking tokens but
cuts each record it takes meanwhile. The fragment then closes on its trailer like any other,
and is counted in ``FRAGMENTS_TRUNCATED`` by the unit that marked it. The parser or the filter
counts it when the trailer arrives marked, and the writer counts it otherwise if it cut a
record.

The page allocator enforces the per-chip guarantee and the shared pool with its dynamic
threshold when it grants a writer its spare page, and the page is charged to the chip from that
grant. A record that takes the spare into its chain therefore leaves the counts alone, and the
record decision stays inside the writer. The allocator takes a reader's release and every spare
return on the cycle they are offered and uncharges the chip there, so a returned spare counts as
free in every chip's decisions within three cycles, as the specification asks (section Buffer
space and share credit). The FIFO of returned pages has one write
port, and a release takes it first. A returned spare therefore waits in a protected slot of its
chip for a cycle without a release, or goes straight back to its own writer when the chip is
granted a page first. The slot is always empty when its writer returns a spare, because the
writer gets a new spare only by a grant, which empties the slot. Pages in the slots count as
free, and a rebuild empties them. Each writer also holds a share credit that keeps its chip to a
fair part of the uplink. The cost of a kept record is registered and taken from the balance on
the next cycle, and the next record is checked against the balance less that cost. Both limits
cut only the fragment of the chip that is short.

A reader reads only the full buffer words of a fragment, ``floor(words / 4)`` of them. The
writer still stores a partial last word, but it also copies its one to three payload words into
the descriptor, and the formatter takes them from there. A page that holds only such a word is
freed without a read. For a fragment of one to three words the walker frees the page as it takes
the command, and the next command follows on the next cycle. A longer chain keeps such a last
page in its page queue, and the fetcher frees it in one cycle when it comes up, so its release,
which ends the chain, follows every other page of the chain. For example, a fragment of 17
words is read as the four buffer words of its head page, and its second page is freed after the
head page without a read. ``read_fetched`` pulses once for each buffer word issued, read or fill,
and every word goes to the scheduler as four payload words. The scheduler works out the head
page's shape (one page or more, no full word, the last word to read) as it answers the
descriptor and sends it with the command, so the walker takes a command straight from the
scheduler's queue with no arithmetic on that path.

Error correction in the buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every SRAM word of the buffer is stored with SECDED check bits and decoded where it is read. A
buffer word carries two (72,64) codewords, one over its even data bits and one over its odd
ones. Their 16 check bits sit in an ``RM_IHPSG13_1P_1024x32`` macro with two words to a row:
address bit 0 picks the half, and the bit mask writes only that half. The check macro is
enabled with the data macros on every access, so the arbiter is unchanged. Read data and check
bits go straight into a register stage, and the decoder sits in the stage after it, in front of
the prefetch FIFO, whose room now counts both stages in flight. The walker also registers each
link entry before decoding it, so a page takes three cycles to walk. The walker queues the head
page of every fragment in the cycle it takes the command, without waiting for a link read, and
the head page's link entry then decides only what follows it. The fetcher reads only from the
page queue, so an idle reader offers the first word of any fragment four cycles after taking its
command when its slot comes at once. The fetcher does not wait for the head page's decode. A
head page finished before it goes into the release FIFO marked, and is offered to the allocator
once the decode has set its chain end. The walker takes a chain's command only after the
previous chain's head page has left with its chain end, so one protected register holds the
decision. An injected flip from ``ECC_INJECT`` is XORed into the check bits of the next full
word that the arbiter writes. Each write carries a full flag beside its address in the writer's
protected write queue, and a partial last word, which is never read, goes without it and leaves
the request armed.

The link table (16,11), the returned-page FIFO (14,9) and the descriptors (141,132, with the
payload words of a fragment's partial last word) keep their check bits in the spare columns of
their macros and are decoded in the cycle after the read,
where these small codes fit behind the two-port macros' clock-to-output. The descriptor word
also holds a flag in three copies that says whether the slot holds a chain. A descriptor with a
double error no longer gives its page count, but the flag still tells whether the chip's count
of stored chains must fall. The scheduler answers such a descriptor with zero words and the
corrupt mark.

The reader takes each page's owner from the read command, which carries the chip, so a broken
link entry never leaves a page without an owner. A link entry is decoded only where the chain
goes on past its page. When the entry has a double error, the walker hands the number of pages
left in the chain to the allocator at once, and the page it is on is freed after its words as
the chain's last. For a head page, which is queued before the decode, the release takes that
mark from the head register, and only once the allocator has taken the pages given up, so the
stranding check never sees the chain end first. The walker then queues fill pages for the
fragment's remaining full words, and the fetcher turns them into zero words marked corrupt
without a buffer read. When the pages left hold only the partial last word, no fill word
follows and nothing is marked, because the descriptor carries that word. The fragment is then
not counted as corrupted, while the link error is counted and reported. A fragment is counted as
corrupted when its first corrupt word leaves the decoder, so a fragment with several bad words
counts once.

The allocator keeps free, charged and lost pages summing to 512, and counts lost pages as used.
For each chip it counts the pages its writer holds (grants, less spare returns, less the pages of
each chain handed to the descriptor store) and the chains the chip has stored. The stored count
rises when a done with pages is accepted and falls when the allocator accepts the page that the
reader marked as the last of its chain, or when the chain's descriptor is read with a double
error. A chip whose stored count is zero and that has no page in the release path holds only
its writer's pages, so any charge beyond them is stranded and moves to lost in one step. For
example, a lost descriptor of a 28-page fragment leaves those 28 pages charged until the chip's
other stored fragments have been read, and then the chip has its whole guarantee again. The
charge behind a broken link moves to lost on the next cycle, and a second broken link waits
until then. Both moves are decided from register values, and a grant or spare return of the same
cycle still moves the chip's charge by one, so the late grant stays out of the count adders. A
returned-page FIFO entry with a double error is not pushed into the prefetch FIFO, so its page
is lost, and it is counted lost one cycle later to keep the decoder behind the macro's late read
data out of the count adders.

When pages are lost or ``reclaim`` is set, and the buffer is idle (no stored chain, no page held
by any writer, the reader finished and nothing in the release path), the allocator stops its
FIFO reads, drains the prefetch FIFO into the lost count and then rebuilds. The fresh-page
counter starts again at zero, the FIFO empties, and every charge and the lost count return to
zero. The rebuild waits three cycles for the quota counts to settle, which also gives the
registers time to clear ``CTRL.RECLAIM`` before it could start a second rebuild.

The idle condition comes from registers, but a grant is decided late in the cycle, so a writer
that opens a fragment at an idle moment can still be granted its spare on the cycle that asks
for the rebuild. The allocator therefore holds grants from the next cycle on and checks idle
once more before it drains. If the grant took the buffer out of idle, the attempt is dropped
and grants go on a cycle later, and the next idle moment asks again. Without that second look
the drain would run with a spare out, hold the writer's next grant for ever, and the writer
would wait with its fragment open, so the buffer never got idle again.

Two choices differ from the specification's wording in ways that software cannot tell apart at
idle. The stranded charge moves once the chip has nothing stored, even while its writer has a
fragment open, because the writer's open chain is among the pages it holds and keeps its
charge. The rebuild also waits until the writers hold no spare page, since a writer that is not
inside a fragment returns its spare at once, and then every page is free after it.


Uplink scheduler and formatter
------------------------------

The scheduler takes the oldest complete event from the table, reads its four fragment
descriptors, and formats the packet: header, the four fragments in chip order, and the trailer
with the length and a CRC-32 computed one word a cycle. Descriptor reads, page-chain reads and
the next event's set-up run ahead of the output to keep the uplink carrying a word each cycle
while packets are waiting. Monitoring packets (chip register readbacks and the periodic status
record) share the uplink with events through a deficit round robin in words at 15 to 1. Packets
are not split.

A buffer word holds four payload words, and the reader hands over only a fragment's full buffer
words, ``floor(words / 4)`` of them. The one to three payload words of a partial last word come
with the fragment's descriptor, in its ``tail`` field. The scheduler keeps each answered tail in
plain flops and moves the event's four tails beside its job through the job queue, unprotected
like the payload queue. In the payload step of chip ``c`` the formatter sends
``4 * floor(words / 4)`` words from the payload queue and then ``words mod 4`` words from the
job's tail, which it loads into a small shift register as it sends the fragment header. For
example, a fragment of 9 words takes 8 words from the payload queue and its last word from the
tail, and a fragment of 3 words takes all of them from the tail.

The buffer marks a descriptor answer or a read word as corrupt when its decoder found a double
error. We keep the mark of a descriptor in the job, and the scheduler then uses none of the
descriptor's fields, its tail included, issues no read command, and queues an empty fragment.
The marks of the read words travel to the formatter in a small protected queue beside the
payload queue, which stays unprotected, and the formatter gathers them per chip while it sends
the event. The first trailer word takes the gathered bits at 19:16, and the CRC covers them like
any other word.

The payload of a packet must never wait for the buffer, so an event with full buffer words
starts only once its reader has read the first of them. While the descriptor answers arrive, the
scheduler sums the event's reads into the job as it sums the length, ``floor(words / 4)`` for
each chip. The formatter keeps a count of the reader's reads (``read_fetched``, one pulse per
buffer word, fill words included) less the reads of every event it has started, and starts an
event once that count, with the pulse of the same cycle, is at least one. An event without a
full buffer word starts at once, because its payload is all in the job. Between packets every
read of the started events has been made, so the count is what the reader has already read of
the events to come.

One read is enough because of the timing of both sides:

.. list-table::
   :header-rows: 1
   :widths: 60 12 28

   * - Step
     - Cycles
     - Constant
   * - word 0 to chip 0's first payload word (three header words and a fragment header)
     - 4
     - ``PayloadStart``
   * - read grant to its first lane in the payload queue (inflight tag, read flops, prefetch
       FIFO, payload queue)
     - 4
     - ``ReadLatency``
   * - longest wait of a reader that asks on every cycle, after which it gets one grant in
       every four cycles
     - 3
     - ``ReadWait``

With word 0 in cycle ``t``, the read shown by the pulse in ``t`` was granted by ``t - 1``, and its
lanes are queued by ``t + 3``, a cycle before the first payload word can leave. A reader that
asks on every cycle from ``t`` on is granted by ``t + 3`` and then every four cycles, so the
event's read ``k + 1`` is queued by ``t + 7 + 4k``. Its first lane leaves in ``t + 8 + 4k`` at the
earliest, behind four lanes for each earlier read, and fragment headers and tail words only put
it later. The reader asks whenever it has a page with a full word queued and room in its
prefetch path. A page with no full word costs its fetcher one cycle without a request, and the
tail words of that fragment and the next fragment header give the formatter at least two cycles
for it. The formatter checks the constants when it is built.

On its own slots a reader needs at most ``P`` cycles for an event of ``P`` payload words, which
its uplink takes ``P + 9`` cycles to send. In a backlog the reader therefore gets ahead, and each
event starts on the cycle after the previous CRC word. An event is held only when its first
read is late, for instance when it reaches an idle uplink with its first full word in chip 3.

A held event does not hold the monitoring class back. While the head event is held, a waiting
monitoring packet starts in its place outside the round, so neither deficit changes and the
turn stays where it was. We do not treat the held event as a class with nothing waiting,
because resetting the deficits would give the event class a fresh quantum after each hold and
could cut the monitoring share below its sixteenth when holds are frequent.

The count is a protected register. An assertion checks that it is zero whenever the formatter
is between packets, the job queue is empty and no read of the event whose descriptors are being
read has been counted. The reader's own idle signal does not reach the uplink unit, but these
conditions leave no read uncharged whatever the reader does.


Registers, throttle and health
------------------------------

Configuration is written into a shadow copy and made active by a commit. The settings that
shape an event follow a configuration epoch. The table takes a commit at its next allocation
and stores the epoch bit in the entry. The bind answer and the release carry the bit, and the
filter and formatter switch at the first event of the new epoch. Two banks of ``gld_cfg_t``
hold the epochs. A second commit waits until the old epoch has drained, which software sees as
``COMMIT_PENDING``.

The CAMs follow the same rule without a second copy. CAM writes collect in a staging queue of
eight in the registers, and the commit broadcasts them to the four filters, which hold them as
pending writes. A filter applies its pending writes on the edge where the first header of the
new epoch enters its mask stage, which keeps them from records of old-epoch fragments. A chip
that sends nothing in the new epoch applies them once the old epoch has drained. A CAM read
returns the entry with the pending and staged writes laid over it. The CAM takes the read
index from ``paddr`` in the setup phase and answers from a register in the access phase.

Each unit reports counter increments in one ``gld_chip_counts_t`` per chip, and the registers
sum the increments of all sources. No unit needs to know where its counts end up.

``gld_regs`` itself decodes the APB address, merges the write data under the strobes, decides
whether an access is refused and reads through the one-hot selects. Its registers sit in four
parts, and the register map is the package ``gld_regs_pkg``.

=========================  ======================  ==============================================
Module                     Instance                Contents
=========================  ======================  ==============================================
``gld_regs_config``        ``u_config``            configuration shadow, epoch banks, commit
``gld_regs_cam_staging``   ``u_cam_staging``       CAM staging queue
``gld_regs_control``       ``u_control``           ``CTRL``, its pulses, ``UPLINK_CTRL``,
                                                   ``ECC_INJECT``
``gld_regs_status``        ``u_status``            event counters (``gld_regs_counters``,
                                                   ``u_counters``), fatal error record, status
                                                   words
=========================  ======================  ==============================================

The throttle raises ``busy`` on page or entry occupancy with hysteresis, and ``CTRL.RECLAIM``
counts as a reached high mark until the buffer's rebuild clears it. The chip health state
decides which chips the table waits for.

The buffer reports its error correction every cycle in one ``gld_ecc_report_t``. The corrected
and uncorrectable codeword counts feed two more counters that can step by up to seven a cycle,
and the lost-page count and the guarantee warning are read straight from the report. A fatal
error passes one protected stage before it is recorded, the same delay as a counter step, so
that the counter clear meets it there and keeps it rather than dropping it like an increment.
``ECC_INJECT`` is a protected register that the buffer clears through ``ecc_inject_taken``,
which leaves a register of the buffer. ``ARMED`` therefore clears on the edge after the report,
and while the report is up, both the buffer and a read of ``ECC_INJECT`` treat it as clear. A
report in the cycle after a write of ``ECC_INJECT`` belongs to the old request and is ignored,
which the registers signal to the buffer with ``ecc_inject_written``.

A resyncing chip rejoins on the first header that came after its resync request, and the
health unit only sees headers when they reach the matcher, 4 to 16 cycles after the link. To
tell which header came after the request, the health unit counts each chip's requests modulo 8
and the parser stamps every bind request with that count as it stood when the header's last
word was on the link. The parser delays the count by four edges for this: three for the front
end, from the last word of a block to the decoder, and one because ``resync_req`` shows at the
port one edge after the count steps. The health unit takes a header for a rejoin only when its
stamp equals the current count. A header already inside the block when the request goes out
therefore can never set the tag offset, which release 1.0 allowed.


Unit interfaces with two uplinks
--------------------------------

The second uplink doubles the path from the table to the port and leaves the receive path as
it is. The event core, the fragment buffer, the uplink unit and the registers keep their
boundaries, and only the signals below change or are added. Every other port keeps its name,
width and handshake. Uplink-indexed signals are packed arrays over ``NumUplinks`` with uplink
0 in the low slice, and every valid/ready pair transfers on an edge where both are high, with
the payload held while valid is high and ready is low, as today. The package holds
``NumUplinks``, ``gld_uplink_t``, ``uplink_of()``, the map field ``uplink_map`` of
``gld_cfg_t``, ``gld_uplink_ctrl_t`` and ``gld_uplink_counts_t``.

The uplink of an entry comes from ``uplink_of(cfg_epoch[e].uplink_map, l1id[3:0])`` for the
entry's epoch ``e`` at allocation, and nothing downstream of the table computes it again. An
event reaches a unit of uplink ``u`` only through port ``u``, so ``gld_release_t``,
``gld_desc_req_t`` and ``gld_read_cmd_t`` carry no uplink field.

Event core to the uplink unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 22 10 44

   * - Signal
     - Type
     - From
     - Meaning
   * - ``release_valid``
     - ``[NumUplinks-1:0]``
     - core
     - the entry at release pointer ``u`` is complete
   * - ``release_event``
     - ``gld_release_t [NumUplinks-1:0]``
     - core
     - that entry, unchanged fields
   * - ``release_ready``
     - ``[NumUplinks-1:0]``
     - uplink
     - scheduler ``u`` has read the descriptors and queued the job
   * - ``open_entries``
     - ``[EntryCountW-1:0]``
     - core
     - allocated entries, released or not (same name and width)

Each scheduler reads descriptors while ``release_valid[u]`` is high, with
``release_event[u].entry`` stable, working on a copy of the offer registered one edge earlier.
It takes the event in the cycle its last answer is in and the job queue has room, queues the
job then, and raises ``release_ready[u]`` from a register on the next edge. The table marks the
entry released on that edge and moves the pointer on the next cycle. Inside the core, the matcher takes ``release_fire`` as
``[NumUplinks-1:0]`` and a new ``entry_released [NumEntries-1:0]`` beside ``entry_open``, which
keeps its meaning of an allocated slot. A hit on an entry with ``entry_released`` set is late.
The core's configuration ports are unchanged, because the table already receives both epoch
banks. ``old_epoch_open`` now means an unreleased entry of the old epoch, because a released
entry's event is counted by the scheduler's ``epoch_busy`` and its slot may be held long after by
the other uplink.

Uplink unit to the fragment buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor port stays single. The uplink unit arbitrates its two schedulers by round robin,
issues at most one ``desc_req`` a cycle from a register, and routes each answer to the scheduler
that asked by its own lookup pipeline, three cycles from the choice of the request. The buffer therefore does not
know which uplink asked, and ``desc_rsp_corrupt`` keeps its timing. The read command and word
ports become one per uplink, each with today's handshake:

.. list-table::
   :header-rows: 1
   :widths: 24 22 10 44

   * - Signal
     - Type
     - From
     - Meaning
   * - ``read_cmd_valid``, ``read_cmd_ready``
     - ``[NumUplinks-1:0]`` each
     - uplink, buffer
     - command handshake of reader ``u``
   * - ``read_cmd``
     - ``gld_read_cmd_t [NumUplinks-1:0]``
     - uplink
     - chain to walk for scheduler ``u``
   * - ``read_valid``, ``read_ready``
     - ``[NumUplinks-1:0]`` each
     - buffer, uplink
     - word handshake of reader ``u``
   * - ``read_data``
     - ``[NumUplinks-1:0][UpW-1:0]``
     - buffer
     - payload word for uplink ``u``, four from each full buffer word of a fragment and none
       from a partial last word
   * - ``read_corrupt``
     - ``[NumUplinks-1:0]``
     - buffer
     - the word comes from a double error, as today
   * - ``read_fetched``
     - ``[NumUplinks-1:0]``
     - buffer
     - reader ``u`` read a buffer word on the last edge

Reader ``u`` feeds only scheduler ``u``'s payload and mark queues, and the formatter of uplink
``u`` pops them with today's ``payload_valid``, ``payload_pop`` and ``payload_corrupt``. Each
payload queue keeps its eight words, so a reader with one slot in four still fills it ahead of
the formatter. The formatter also counts the reader's reads (``read_fetched``), from which it
decides when an event may start (see Uplink scheduler and formatter).

Readers and writers to the buffer arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gld_buf_arbiter`` takes the reader ports as arrays. The writer ports, including
``writer_urgent``, and the SRAM side are unchanged. The grant is given in the request's cycle
and the read data returns to both readers on the same lines, so each reader takes only the
words of its own grants, with today's latency.

.. list-table::
   :header-rows: 1
   :widths: 24 22 10 44

   * - Signal
     - Type
     - From
     - Meaning
   * - ``reader_request``
     - ``[NumUplinks-1:0]``
     - reader
     - reader ``u`` asks for the address below
   * - ``reader_address``
     - ``[NumUplinks-1:0][BufAddrW-1:0]``
     - reader
     - buffer word address, held until granted
   * - ``reader_grant``
     - ``[NumUplinks-1:0]``
     - arbiter
     - the access takes place in this cycle

We plan a frame of eight slots counted by a protected counter: slots 0 and 4 belong to reader 0,
slots 2 and 6 to reader 1, and slots 1, 3, 5 and 7 to writers 0 to 3. A slot whose owner does
not ask goes to the other reader if it asks, then to an urgent writer, then to the writers by
round robin. This meets the guarantee of the specification (one access in every eight cycles
for a writer and one in four for a reader) however the spare slots are given away, so the
arbiter's designer may change the order of the spare slots but not the owned ones.

The arbiter as built gives a spare slot to an urgent writer first, by round robin among the
urgent writers, then to a reader, then to the writers by round robin. A closing writer is
urgent, so it takes the spare slots first, and while it is granted every write it asks for it is
done within 5 cycles, as with a single reader. With every owner asking it has only its own slot,
and a lone truncation can take up to 24 cycles (specification, section Truncation of a bound
fragment).

Link table read port and page release path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two walkers share the link table's read port, and the two readers share the allocator's
release and abandon ports. The link port and the abandon port are shared by round robin with no
storage, so a request waits in its reader until granted. The allocator takes every release on
the cycle it is offered, and ``gld_release_arb`` picks one reader a cycle. The reader's link port
gains a grant, and its release port a fill flag:

.. list-table::
   :header-rows: 1
   :widths: 24 22 10 44

   * - Signal
     - Type
     - From
     - Meaning
   * - ``link_read_request``
     - 1
     - reader
     - replaces ``link_read_enable``, held with its page until granted
   * - ``link_read_page``
     - ``[PageW-1:0]``
     - reader
     - page whose link entry is read
   * - ``link_read_grant``
     - 1
     - buffer
     - the read takes place in this cycle, and ``link_read_data`` follows on the next one
   * - ``release_valid``, ``release_ready``, ``release_page``
     - 1, 1, ``gld_page_free_t``
     - reader, buffer
     - head of the reader's release FIFO, and ``release_ready`` when the arbiter picks it
   * - ``release_urgent``
     - 1
     - reader
     - the release FIFO holds more than two entries
   * - ``abandon_valid``, ``abandon_ready``, ``abandon_owner``, ``abandon_pages``
     - as today
     - reader, buffer
     - as today, shared the same way
   * - ``idle``
     - 1
     - reader
     - as today; the allocator's ``reader_idle`` is the AND of both

Each reader keeps its freed pages in a four-entry release FIFO, so a read never waits for the
allocator. A page freed without a read goes in only while the FIFO holds fewer than two
entries, and a page freed by a read goes in at any fill. The arbiter takes first from a reader
whose FIFO holds more than two entries, and otherwise alternates. One read is granted a cycle
over both readers, so the two FIFOs together hold at most one entry above two, and each keeps
room for every read (proof ``release_fifos``). A page freed without a read can wait while its
FIFO holds two entries, and the allocator then takes one of them at least every other cycle
unless the other reader is above two, which takes a read of a page's last word on each of those
cycles. The formatter never waits for such a page itself, because its payload words come with
the descriptor.

The pages in a reader's FIFOs are part of its ``idle``, so the rebuild waits for them. The
stranding check sees only the offered release, but every page still in a reader belongs to a
chain that stays stored until that chain's last page is taken, because each chain's pages leave
in order with the chain end last. The page of a fragment of one to three words may pass the
pages of an earlier chain, which is stored on its own.
Only one link entry is decoded in a cycle, so the buffer's ``link_corrected``,
``link_uncorrectable`` and ``link_error_page`` come from the granted reader, and the error report
sums ``word_corrected`` and ``word_uncorrectable`` of both readers. The report's three-bit
counts still hold the sum, because one buffer word is read in a cycle.

Each reader's ``fragment_corrupted`` marks must count separately, because two fragments of
one chip can be marked in the same cycle. The buffer therefore gives three sets of chip counts:
source ``SourceBuffer`` with the writers and reader 0, ``SourceSecondReader`` with reader 1,
and ``SourceDescriptors`` with the descriptor store's corrupt marks. The registers' source
count becomes 8 when the top is wired.

Uplink unit to the top's ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gld_uplink_sched`` stays the one uplink unit. It holds a scheduler, job queue of four events,
read command queue, payload and mark queues and a ``gld_uplink_formatter`` per uplink, and a
single ``gld_monitor_queue``.

.. list-table::
   :header-rows: 1
   :widths: 24 22 10 44

   * - Signal
     - Type
     - From
     - Meaning
   * - ``up_data``
     - ``[NumUplinks-1:0][UpW-1:0]``
     - uplink
     - to the top's ports, straight from each output register
   * - ``up_valid``
     - ``[NumUplinks-1:0]``
     - uplink
     - straight from each protected valid register
   * - ``up_ready``
     - ``[NumUplinks-1:0]``
     - top
     - from the serializers
   * - ``uplink_ctrl``
     - ``gld_uplink_ctrl_t``
     - registers
     - ``MONITOR`` and ``ENABLE``
   * - ``uplink_counts``
     - ``gld_uplink_counts_t [NumUplinks-1:0]``
     - uplink
     - event sent, event discarded and word sent, one pulse each per cycle
   * - ``monitor_packet``, ``epoch_busy``, ``counts``
     - as today
     - uplink
     - over both uplinks, ``epoch_busy`` the OR of both schedulers

The outputs ``event_sent`` and ``uplink_word`` go, replaced by ``uplink_counts``. Each
formatter gains an input ``enable``. While it is low, the output stage loads no word into the
valid register and pops words as if ``up_ready`` were high, and the last word of an event packet
pulses ``event_discarded`` instead of ``event_sent``, and ``sent_epoch`` with it, so that
``epoch_busy`` falls for a discarded event as for a sent one. The formatter does not start a
monitoring packet then. Each formatter also gains ``monitor_owner``, and the unit gives ``monitor_valid``
only to the formatter of the owning uplink and takes ``packet_ready`` only from it, so a packet
leaves the queue when its first word enters that output register, as today. The owner is
``uplink_ctrl.monitor`` as registered in the registers, with no copy in the unit.

The monitor queue's ``events_sent`` input becomes ``[NumUplinks-1:0][CounterW-1:0]`` from the
two formatters' own counts. The status body grows to four words, so ``MonitorBodyWords``
becomes 4 in the uplink package and ``StatusPacketWords`` becomes 7 in ``gld_pkg``, together
with the formatter change. They stay at 3 and 6 until then, because the present formatter sizes
its deficit counters from them.

Registers to the other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 22 10 44

   * - Signal
     - Type
     - From
     - Meaning
   * - ``cfg_epoch``, ``cfg_now``
     - ``gld_cfg_t``
     - registers
     - with the new ``uplink_map`` field, written at ``UPLINK_MAP``
   * - ``uplink_ctrl``
     - ``gld_uplink_ctrl_t``
     - registers
     - protected, reset to ``UplinkCtrlReset`` (monitor 0, both enabled)
   * - ``uplink_counts``
     - ``gld_uplink_counts_t [NumUplinks-1:0]``
     - uplink
     - steps ``EVENTS_SENT[u]``, ``EVENTS_DISCARDED[u]`` and ``UPLINK_WORDS[u]``
   * - ``chip_counts``
     - ``[CounterSources-1:0][NumChips-1:0]``
     - units
     - eight sources, see above
   * - ``open_entries``
     - ``[EntryCountW-1:0]``
     - core
     - allocated entries for ``OCCUPANCY``, unchanged port

``event_sent`` and ``uplink_word`` leave ``gld_global_counts_t`` when the registers take
``uplink_counts``, and the remaining fields keep their counters. ``ID`` reads ``0x474C4403``.
The throttle and the chip health unit need no change.

The top wires the arrays above and nothing else. Its ``up_data``, ``up_valid`` and ``up_ready``
become ``[NumUplinks-1:0]`` arrays, with ``up_data`` as ``[NumUplinks-1:0][UpW-1:0]``.
