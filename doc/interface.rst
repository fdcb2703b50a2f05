Gilding-EVB interface specification
===================================

Gilding-EVB takes the readout of four pixel chips on four 1.28 Gb/s links, matches their
fragments to the L1 accepts of the timing system, and sends whole events on two 2.56 Gb/s
uplinks, each event on the uplink that its L1 ID selects. A testbench and a reference model
can be built from this specification alone.

Everything runs on one clock, ``clk``, at 80 MHz. A cycle below is one ``clk`` period and an
edge is a rising edge of ``clk``. An event time is 80 cycles, the mean spacing of L1 accepts
at the nominal 1 MHz rate.


Ports
-----

The top module is ``gld_top``. Chip-indexed and uplink-indexed ports are packed arrays with
chip or uplink 0 in the low slice (``link_data[c]`` is chip ``c``'s word and ``up_data[u]``
uplink ``u``'s word). The package constant ``NumUplinks`` is 2.

.. list-table::
   :header-rows: 1
   :widths: 18 10 8 64

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 80 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset of the whole block
   * - ``link_data``
     - in
     - 4 x 16
     - deserialized chip link words, bit 0 is the earliest bit on the link
   * - ``link_valid``
     - in
     - 4
     - a word is presented on this edge, with no backpressure
   * - ``resync_req``
     - out
     - 4
     - one-cycle pulse asking the chip to resynchronize
   * - ``l1a_valid``
     - in
     - 1
     - L1 accept on this edge, with no backpressure
   * - ``l1a_id``
     - in
     - 32
     - L1 ID of the accept
   * - ``l1a_bcid``
     - in
     - 12
     - bunch-crossing ID of the accept
   * - ``busy``
     - out
     - 1
     - trigger throttle request, high during reset
   * - ``up_data``
     - out
     - 2 x 32
     - uplink words
   * - ``up_valid``
     - out
     - 2
     - ``up_data[u]`` holds a word
   * - ``up_ready``
     - in
     - 2
     - serializer ``u`` takes the word on this edge
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write byte strobes
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``pslverr``
     - out
     - 1
     - APB4 error, valid with ``pready``

Each uplink has its own backpressure. A transfer on uplink ``u`` happens on an edge where
``up_valid[u]`` and ``up_ready[u]`` are both high. While ``up_valid[u]`` is high and
``up_ready[u]`` is low, ``up_data[u]`` and ``up_valid[u]`` hold. The one exception is an uplink
that software disables, whose ``up_valid`` falls without a transfer (see Enabling and disabling
an uplink).
The APB
port follows AMBA APB4 and completes each transfer with no wait state. ``pready`` is therefore
high in each access phase once the block is out of reset.

The neighbouring logic (link PHY, timing receiver, serializer and APB master) is given 2.5 ns of
each 12.5 ns cycle, which gives these budgets at every port except ``clk``:

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Budget
     - Value
     - Meaning
   * - input delay
     - 2.5 ns
     - an input is valid at most 2.5 ns after the edge
   * - input hold
     - 0.5 ns
     - an input changes no earlier than 0.5 ns after the edge
   * - output delay
     - 2.5 ns
     - an output must be valid 2.5 ns before the next edge
   * - output hold
     - 0.5 ns
     - an output changes no earlier than 0.5 ns after the edge


Reset
-----

``rst_n`` resets the whole block asynchronously. Its release is synchronized inside the block,
and the logic leaves reset on the second edge after ``rst_n`` rises. Until then, and while
``rst_n`` is low, the block accepts no transfer: ``pready`` and both ``up_valid`` bits are low,
``l1a_valid`` and ``link_valid`` are ignored, and ``busy`` is high. On the first edge after
that, all ports work normally, and an APB access, an L1 accept and a link word on that edge are
all taken.

After reset the registers hold their reset values, the counters are zero, all 512 buffer pages
are free and none is lost, the event table is empty, no chip is locked, all chips are in the normal health state
with a tag offset of zero, and both configuration epochs hold the reset values.

Each chip's receive path can also be held in reset alone by ``CTRL.CHIP_RESET[c]``. While the
bit is set, chip ``c``'s link words are ignored, its block lock is lost (this is not counted as
a lock loss), any fragment it has open is closed as truncated, and nothing else in the block is
disturbed. A block whose last word arrived on the third edge before the bit takes effect, or
later, is lost with the path, readbacks included, and earlier blocks are delivered. Events
still wait for the chip and time out as usual. Software that resets a chip for long should
therefore also quarantine it. When the bit is cleared the chip hunts for block lock from
scratch.


Chip link
---------

Each link carries a continuous bit stream of 66-bit blocks. The deserializer hands over 16 bits
per valid edge, earliest bit in ``link_data[c][0]``. Block boundaries are not aligned to words,
and the block builder finds them by itself (see Block lock).

Blocks
~~~~~~

A block is a 2-bit sync header followed by 64 payload bits. The header is written here in
order of arrival:

* ``01`` (first bit 0, second bit 1) is a data block.
* ``10`` is a control block.
* ``00`` and ``11`` are invalid.

In the package these are ``SyncData = 2'b10`` and ``SyncControl = 2'b01`` with bit 0 first.
Payload bit ``i`` is the ``i``-th payload bit in arrival order. Payload byte ``k`` is bits
``8k`` to ``8k+7``, with bit ``8k`` as its least significant bit.

Scrambler
~~~~~~~~~

The payload bits are scrambled by the self-synchronous scrambler x^58 + x^39 + 1, which runs
over payload bits only and skips sync headers. With ``d[n]`` the n-th payload bit before
scrambling and ``s[n]`` the bit on the link, ``s[n] = d[n] xor s[n-39] xor s[n-58]``. The
receiver computes ``d[n] = s[n] xor s[n-39] xor s[n-58]``, so its first 58 payload bits
after it starts are unreliable. The chip model starts its scrambler with all ones.

Control blocks
~~~~~~~~~~~~~~

Payload byte 0 of a control block is its type. Multi-byte fields are little-endian (lowest byte
first). Reserved bytes are sent as zero and ignored on receipt.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Block
     - Type
     - Bytes 1 to 7
   * - idle
     - ``0x1E``
     - reserved
   * - fragment header
     - ``0x78``
     - byte 1 L1 tag, bytes 2 and 3 BCID (bits 11:0, bits 15:12 zero), bytes 4 to 7 reserved
   * - trailer
     - ``0xB4``
     - bytes 1 and 2 region count, byte 3 L1 tag, bytes 4 to 7 CRC-32
   * - register readback
     - ``0xD2``
     - bytes 1 and 2 register address, byte 3 reserved, bytes 4 to 7 register data

A control block of any other type is ignored and counted as a bit error.

A chip's L1 tag is the low byte of the L1 ID plus the chip's tag offset, modulo 256. The
offset is zero after reset and is learned again when a chip rejoins after a resync.

Fragments
~~~~~~~~~

A chip sends one fragment per L1 accept it received, in accept order: a header block, zero
or more data blocks, and a trailer block. Idle and readback blocks can stand anywhere, also
inside a fragment, and do not belong to it.

The payload of the data blocks of a fragment is one stream of region records. A record is the
15-bit region address, the 8-bit hit map and one 4-bit ToT for each set hit map bit, in
ascending pixel order, so it is 27 to 55 bits long. Each field is sent least significant bit
first. For example, region ``0x1234`` with hit map ``0x05`` (pixels 0 and 2) and ToT values 9
and 3 is the 31-bit sequence address bits 0 to 14, then ``1, 0, 1, 0, 0, 0, 0, 0``, then
``1, 0, 0, 1``, then ``1, 1, 0, 0``.

Records follow each other with no gap and can straddle into the next data block of the same
fragment. There are two padding rules, and the chip applies them as follows:

* A record only starts where at least 23 bits (address and hit map) remain in the current
  data block. Where fewer remain, they are zero and the next record starts at bit 0 of the
  next data block.
* A record whose hit map is zero is padding. It and the rest of its data block are
  discarded, and the next record starts at bit 0 of the next data block.

The chip pads the end of its last data block with zeros. A record still incomplete when the
trailer arrives is discarded, and the fragment is marked with a CRC error.

The trailer's region count is the number of records the chip sent in the fragment, padding
excluded. Its CRC is zlib's CRC-32 (``crc32(0, buf, len)``) over the 8 payload bytes of the
header block followed by the 8 payload bytes of each data block of the fragment, in link order.
The CRC field holds it little-endian. A fragment whose CRC, region count (modulo 65,536) or
trailer tag disagrees with what was received is marked with a CRC error. Its records are still
delivered.

Block lock
~~~~~~~~~~

The receiver is locked after 32 valid sync headers in a row at one alignment. While it hunts,
each invalid sync header makes it slip by one bit and start counting again. Once locked, each
invalid sync header counts as a bit error, and if 16 invalid headers fall in one window of 64
blocks the lock is lost, the lock loss is counted, and the receiver hunts again from the
alignment where lock was lost. Windows are counted from the moment of lock. The first window
starts with the first decoded block. While the receiver is not locked, no block is decoded.
The first block decoded is the one after the 32nd valid header, and a block with an invalid
header is not decoded. ``link_valid`` may drop at any time, and words that are not valid are
simply absent from the bit stream.


Fragment reception
------------------

The receive path of a chip handles its fragments one after another at full link rate. It does
not stop the link. Each region a chip sends is counted as received when its record is unpacked
inside a fragment, and it then ends once, as kept (it appears on its uplink, or would have in a
discarded event), masked, truncated or dropped, as described below. The counters named here are
listed under Registers.

Framing errors
~~~~~~~~~~~~~~

* A data block outside a fragment is dropped and counted in ``DATA_OUTSIDE``. So is a trailer
  outside a fragment.
* A header while a fragment is open closes the open fragment as truncated and starts a new one.
  The closed fragment's missing regions are unknown and are not counted.
* A lock loss while a fragment is open closes it as truncated. The path then discards all
  blocks until the next header or trailer. A header ends the discard, counts the closed
  fragment in ``FRAGMENTS_LOST`` and starts a new fragment. A trailer ends the discard. If its
  L1 tag equals the tag of the closed fragment, its region count minus the regions received
  before the lock loss is added to ``REGIONS_TRUNCATED`` (nothing if negative). Otherwise the
  closed fragment is counted in ``FRAGMENTS_LOST`` and the trailer's region count is added to
  ``REGIONS_DROPPED``, because those regions belong to a fragment whose header was not seen.

Blocks discarded after a lock loss are not counted in ``DATA_OUTSIDE``, and readback blocks are
delivered in all states. A path reset (``CTRL.CHIP_RESET``) during the discard ends it without
counting a lost fragment.

A fragment closed as truncated is counted once in ``FRAGMENTS_TRUNCATED``, whatever the cause.

Hit filter
~~~~~~~~~~

Records are filtered in this order:

#. The hot-pixel CAM of the chip holds 64 entries, each a region address, an 8-bit pixel mask
   and a valid bit. The masks of all valid entries whose address equals the record's are ORed,
   and the masked pixels are cleared from the hit map along with their ToT.
#. Hits whose ToT is below ``FILTER.TOT_THRESHOLD`` are cleared. With the reset value 0 nothing
   is cleared.
#. A record left with an empty hit map is dropped and counted in ``REGIONS_MASKED``, also after
   its fragment has been cut.
#. The first ``FILTER.REGION_CAP`` surviving records of a fragment are kept. Each later one is
   counted in ``REGIONS_TRUNCATED`` and the fragment is marked truncated. A cap of zero keeps
   no record.

A record that loses some but not all hits keeps its place and is re-encoded with its
shorter length.

Buffer space and share credit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Kept records are stored in the shared fragment buffer of 512 pages of 64 bytes. A record needs
buffer space and share credit. If either is short, that record and the fragment's later
surviving records are counted in ``REGIONS_TRUNCATED`` and the fragment is marked truncated.
Kept records are therefore always a prefix of the fragment's surviving records.

Each chip is guaranteed ``QUOTA.GUARANTEE`` pages (48 after reset). The pages above
``4 x GUARANTEE`` form a shared pool. While a chip has a fragment open and has not cut a record
of it, the chip's writer asks for one spare page ahead of need, and a record that needs a new
page takes that spare. The quota is decided when the spare is granted. For the quota, a page
counts from that grant until it is free again, which is when its last word has been read for
the uplink, or when the fragment closes if the spare was never taken. A fragment with no kept
record has no page of its own, but its spare counts while it is open.

A chip that holds fewer than ``GUARANTEE`` pages is granted a spare when a page is free. A
chip that holds ``GUARANTEE`` pages or more is granted one only while its pool pages (those
above its guarantee) number fewer than alpha times the free pool pages, with
alpha = 2^(``QUOTA.POOL_ALPHA`` - 3) from 1/8 to 8 (1 after reset). The decision may still count
a page of another chip that was freed up to three cycles earlier, which can refuse a page but
never grant one beyond the rule. As long as ``QUOTA`` is not changed, the pool pages in use
therefore never exceed the pool, and a chip below its guarantee always finds a free page as long
as the lost pages fit in the pool (see Error correction).

A record that needs a new page is kept only if the spare is there. If it is not, the record
waits while the chip is not refused and a page is free, and it is cut otherwise. For example,
with the reset values (a pool of 320 pages, alpha 1) and one chip alone, the chip is granted
pool pages while it holds fewer than 160 of them. It can therefore hold 208 pages, and its
record that needs a 209th page is cut.

The used pages that ``OCCUPANCY``, the status packet and the throttle see are all pages that
are not free: pages in a fragment, pages being read, and the spare page each writer holds while
it has a fragment open. A page is free again once its last word has been read, or once the
writer hands back an unused spare. A spare that reaches a writer on or after the edge that
closes its fragment is handed back too, so a block with no fragment open and every event sent
has no used page.

The share credit keeps one chip to its part of the uplink. Each chip has a balance in
sixteenths of a bit. It starts full, at ``CREDIT.DEPTH`` times 512 (that is, DEPTH 32-bit
words), grows by ``CREDIT.RATE`` each cycle up to that depth, and each kept record spends its
length in bits times 16. A record is kept only if the balance covers it. The reset values
(RATE 120, which is 7.5 bits a cycle or a quarter of the event share of the uplink, and DEPTH
1024 words) let a chip send bursts of 24 triggers of 15 words each without loss, while a chip
sending at full link rate is held to about 19 words per event time.

The rate is meant to hold one chip to a quarter of the event share of the busier uplink, and
the right value therefore depends on ``UPLINK_MAP``. Software sets ``CREDIT.RATE`` together
with the map and commits both at once. A map with ``k`` of its 16 bits set sends ``k`` of every
16 L1 IDs to uplink 1, so the busier uplink takes ``max(k, 16 - k)`` of them, and the rate to
use is ``1920 / max(k, 16 - k)`` rounded down:

.. list-table::
   :header-rows: 1
   :widths: 34 16 30 20

   * - Map
     - Bits set
     - Events on the busier uplink
     - ``CREDIT.RATE``
   * - ``0x0000`` (reset), ``0xFFFF``
     - 0 or 16
     - all
     - 120
   * - ``0xAAAA`` or any even map
     - 8
     - one half
     - 240
   * - ``0x8888`` and the like
     - 4 or 12
     - three quarters
     - 160

With the even map and twice the reset rate, a chip at full link rate sends each uplink about
as many words as it sends the single uplink with the reset map and rate. The rate takes effect
within two edges of the commit and the map with the first accept of the new epoch, so the
events in between see the new rate with the old map.

Buffer port
~~~~~~~~~~~

The buffer SRAM has one port for the four writers and the two uplink readers. It grants each
writer at least one access in every eight consecutive cycles and each reader at least one in
every four, as long as the requester asks in each of those cycles. A slot that its owner leaves
unused goes to another requester. No requester therefore waits more than eight cycles, which is
what the writers' queues are sized for.

A buffer word holds four payload words, and each fragment starts a new buffer word. The writer
stores every buffer word of its fragment, and it also puts the one to three payload words of a
partial last word into the fragment's descriptor. A reader reads only the full buffer words of
a fragment, ``floor(n / 4)`` of them for a fragment of ``n`` payload words, and the payload
words of a partial last word come from the descriptor. A reader therefore needs at most ``n``
cycles of its own slots for ``n`` payload words, which its uplink takes at least as long to
send. These guarantees are inside the block. At the ports they mean that no record is cut for
want of the port, and that a reader with its own slots alone keeps its uplink busy.

Because whether a given record fits depends on timing, the reference model can only check that
kept records form a prefix and that each cut record is counted.


Event building
--------------

Event table
~~~~~~~~~~~

Each L1 accept on an edge where the block is out of reset allocates one entry in a ring of 64,
in accept order. An accept that finds 64 entries allocated is rejected. It is counted in
``TRIGGERS_REJECTED``, and no event is built for it. An accept on the edge where the oldest
slot of a full table is freed is still rejected, because the slot is free only after that
edge. Accepts at least two cycles apart are required (one bunch crossing). The L1 ID of each
accept, rejected or not, is one more than that of the accept before it, modulo 2^32. ``busy``
does not change what the table does. The timing system is expected to hold accepts while it is
high.

An entry holds the L1 ID, the BCID, the deadline, the configuration epoch, its uplink, and for
each chip one of these states:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - waiting
     - no fragment has been bound yet
   * - bound
     - a fragment has been bound and is being written
   * - done
     - the fragment is written and its descriptor stored
   * - skipped
     - the chip's fragment for a newer entry was bound first
   * - timed out
     - the deadline passed while the chip was waiting
   * - quarantined
     - the chip was quarantined while waiting, or when the entry was allocated

An entry starts with all chips waiting, except a chip that is quarantined at that moment, which
starts quarantined. An entry is complete when no chip is waiting or bound.

The uplink of an entry is fixed when it is allocated. It is bit ``l1id[3:0]`` of the
``UPLINK_MAP`` of the entry's epoch (see Uplink), and it does not change afterwards, whatever
software writes. For example, with the map at ``0xAAAA`` the entry of L1 ID 1001 belongs to
uplink 1 and that of 1002 to uplink 0.

Release
~~~~~~~

Each uplink has a release pointer of its own. The pointer moves through the ring from the
oldest entry towards the newest by at most one entry per cycle, passes over entries of the other
uplink and entries it has released, and stops at the oldest unreleased entry of its uplink.
That entry is released when it is complete and its uplink's scheduler takes it, which it does
while it is still sending up to four earlier events. Events therefore reach each uplink in
accept order, and an event in the table is never held back by an unsent event of the other
uplink.

A released entry keeps its slot until every older entry has been released as well. Slots are
freed from the oldest, at most one per cycle, so they are still freed in accept order and a
descriptor is never overwritten before its event has read it. An entry is allocated from the
edge after its accept until its slot is freed, and open until it is released. ``OCCUPANCY``,
the status packet and the throttle count allocated entries, released or not, because these are
what limits new accepts. With one uplink in use each released entry is the oldest, so its slot
is freed right after the release and ``OCCUPANCY`` reads as it did with a single uplink.

The deadline of an entry is ``TIMEOUT`` cycles after the edge of its L1 accept. On that edge
each waiting chip becomes timed out and is counted in that chip's ``TIMEOUTS``, and a chip
still bound has its fragment truncated (see below). ``TIMEOUT`` ranges from 1 to 65,535 with
2,000 after reset. The deadline holds however long either uplink stalls, and it is compared
exactly at each release pointer as well as in every entry.

Matching
~~~~~~~~

Each fragment header is matched to an entry. Its tag minus the chip's tag offset is extended to
a full L1 ID against the newest L1 accept received, rejected ones included. The result is the
newest L1 ID whose low byte equals the tag and that is not newer than that accept. This is
right as long as the chip lags the timing system by fewer than 256 accepts. After reset the
newest accept counts as L1 ID ``0xFFFFFFFF``. The head below is the oldest allocated entry, or
when no entry is allocated, the L1 ID after the newest accept. Because L1 IDs are compared on
all 32 bits, entries that span more than 65,536 IDs after a long stall cannot alias.

The header is then classified by the first rule that applies:

.. list-table::
   :header-rows: 1
   :widths: 6 50 20 24

   * - #
     - Condition
     - Outcome
     - Counter
   * - 1
     - the chip is quarantined, or the entry is not released and holds it quarantined
     - dropped while quarantined
     - ``FRAGMENTS_QUARANTINED``
   * - 2
     - the L1 ID is older than the head, its entry has been released, or the entry holds the
       chip timed out
     - late
     - ``FRAGMENTS_LATE``
   * - 3
     - the L1 ID is not older than the head but has no allocated entry
     - rejected trigger
     - ``FRAGMENTS_UNMATCHED``
   * - 4
     - the entry holds the chip bound, done or skipped
     - duplicate
     - ``FRAGMENTS_DUPLICATE``
   * - 5
     - the BCID differs from the entry's
     - desync
     - ``FRAGMENTS_DESYNC``
   * - 6
     - otherwise
     - bound
     -

A bound fragment moves its chip to bound in the entry. In the same step each older entry still
waiting for that chip marks it skipped, because a chip sends its fragments in accept order and
that fragment will not come. All other outcomes drop the fragment, and all of its records are
counted in ``REGIONS_DROPPED`` (none as masked). ``CRC_ERRORS`` counts each fragment whose
checks failed, bound or not.

A desync whose BCID equals the BCID of the next newer allocated entry, released or not, means
that the chip has missed an accept. When the next newer accept was rejected, there is no such
entry and the header is only a desync. It is counted as a desync, the chip is quarantined on the
same edge (each entry still waiting for it then marks it quarantined), and a resync is
requested. A chip counts as quarantined in rule 1 while it is quarantined or resyncing and while
``FORCE_QUARANTINE`` is set. The header that lets a resyncing chip rejoin is therefore itself
dropped while quarantined. A header whose entry is released while it is being matched is late.

A fragment for a released entry is late exactly as if the entry had been freed. Whether the
slot is still held because an older entry waits for the other uplink does not change the
outcome, which is why rule 1 looks at the quarantine marks of unreleased entries only. A header for a rejected
trigger is the one case whose counter still depends on the ring head, and so on the other
uplink's lag. It counts as late when its L1 ID is older than the head and as unmatched
otherwise, and either way it is dropped without a health error. For example, with the map at ``0xAAAA``, entry 1001 released on uplink 1 and entry
1000 still waiting on a stalled uplink 0, a header for 1001 is late, and one for 1000 from a
chip that 1000 still waits for is bound.

The table is the only place that changes entry state. When requests meet on one entry and chip
in one cycle, they are applied in this order, the first winning: deadline, quarantine, skip,
bind. A header that reaches the table in its deadline cycle is therefore late, and one that
meets its chip's quarantine is dropped while quarantined. A writer's done does not conflict
with these, because it only moves a bound chip to done, and the others only change waiting
chips. A deadline or quarantine that meets a done in the same cycle cuts nothing. Each header
gets a single outcome, and outcomes are given one per cycle in header order. An entry allocated
on an edge takes the chip states written on that edge. A quarantine or a rejoin on that edge
therefore already applies to it.

Truncation of a bound fragment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the chip's writer moves a bound chip to done. When the deadline passes or the chip is
quarantined while its fragment is bound, the writer is told to stop. It keeps the records it
has stored, counts the fragment's later surviving records in ``REGIONS_TRUNCATED`` and marks
the fragment truncated. It then writes the words it still holds to the buffer and reports
done, and the event closes as usual with this chip present and truncated. The time to done is
counted from the first cycle of the order to the cycle in which the done reaches the table.

A closing writer is urgent at the buffer port, as is one whose write queue is full. Urgent
writers take the slots that their owners leave unused ahead of the readers and the other
writers, by turns among themselves. A writer that is the only one closing and is granted every
write it asks for, buffer words and link-table entries alike, is done within 5 cycles. This is
the usual case while the readers and the other writers leave slots unused. The link table takes
one entry a cycle from the writers by turns, so another writer's entry can hold it too.

When both readers and the other writers ask for every slot of their own, the closing writer has
only its own access once in every eight cycles (see Buffer port). In the worst case it holds
three words when told to stop: one in its write queue, one leaving its pack stage, and the
partial word. The partial word is flushed only once the two-word queue has room again. The
writer's own slot can first come 6 cycles after the order and then again 8 and 16 cycles later,
and the done reaches the table 2 cycles after the last write. A lone closing writer is therefore
done within 24 cycles (6 + 2 x 8 + 2). It cannot hold three words with its own slot 7 cycles
away. Its previous slot then came in the cycle before the order, the writer takes a record
only while its queue has room, and a record of at most 55 bits never completes two 128-bit
words in consecutive cycles.

Other closing writers do not lengthen the worst case, because each writer keeps its own slot.
They share the spare slots, which can make the usual case slower, up to that bound. Done
requests are taken one per cycle by turns, and each other writer whose done request is taken
first adds one cycle. A second closing writer therefore gives at most 25 cycles, and four
writers closing together give at most 27.

Event flags
~~~~~~~~~~~

Each chip has five flags in its event. ``present`` is set when the chip ends done. ``missing``
is the inverse of ``present``. ``truncated`` and ``crc_error`` are set when the stored fragment
was marked so. ``quarantined`` is set when the chip ends quarantined in the entry.

Latencies at the ports
~~~~~~~~~~~~~~~~~~~~~~

The rules above are applied inside the block. At the ports they mean the following, where
``h`` is the edge of the link word that carries the last bit of a header block, ``a`` the
edge of the event's L1 accept and ``D = a + TIMEOUT`` its deadline. An uplink word appears on
the first edge on which ``up_valid`` is high with it. An uplink is idle for an event when no
packet goes out on it from the edge of the event's last trailer, or from ``D`` for an event that
leaves at its deadline, until the event's first word.

* A header reaches the table between 4 and 16 cycles after ``h``. If ``h + 16 < D`` and the
  chip is waiting, it is bound. If ``h + 4 >= D`` it is late. In between, either outcome is
  correct.
* With its uplink idle and this event the oldest unsent event of that uplink, its first uplink
  word appears at most 32 cycles after the edge of the link word that carries the last bit of
  its last trailer.
* An event whose chips are all done or final except a silent chip leaves at its deadline. With
  its uplink idle, its first uplink word appears at most 16 cycles after ``D``.
* The release pointer can lag behind these two bounds after a run of entries of the other
  uplink, because it passes one entry per cycle. With ``f`` the edge on which the first word of
  the previous event of the same uplink appeared and ``n`` the number of entries allocated
  between the two events, the first word also appears at most 16 cycles after ``f + n``, and
  the later of the two bounds applies. For example, with the map at ``0x0001`` (only L1 IDs
  ending in 0 on uplink 1), ``n`` is up to 15 between two events of uplink 1.
* Because a bind makes older waiting entries skipped in the same step, an event with one silent
  chip closes as soon as that chip's next fragment is bound.


Uplink
------

The block has two uplinks of the same kind, and each event goes whole to one of them.
``UPLINK_MAP`` names the uplink of each event from the four lowest bits of its L1 ID: bit ``i``
of the map gives the uplink of the events whose L1 ID ends in ``i``. With the reset value
``0x0000`` every event goes to uplink 0 and uplink 1 stays idle, so a module with one fiber
needs no set-up. With ``0xAAAA`` even L1 IDs go to uplink 0 and odd ones to uplink 1. A receiver
can therefore tell from an L1 ID and the map alone which fiber carries its event.

The map belongs to the configuration epoch like ``TIMEOUT`` and ``FILTER``. Each event takes
the map of its own epoch, so a new map applies from the first accept of the new epoch, and
events accepted before the commit keep their uplink.

Every accepted trigger yields exactly one event on the uplink that its map names, or one event
counted in ``EVENTS_DISCARDED`` of that uplink, and each uplink carries its events in L1 ID
order. There is no order between the two uplinks: an event on uplink 1 can leave before an
older one on uplink 0.

Each uplink carries packets of 32-bit words, with the same formats on both. The first word of
each packet gives its type and length, which lets the stream be parsed with no other framing.
Packets are not interleaved.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits of word 0
     - Field
   * - 31:28
     - packet type: 1 event, 2 register readback, 3 status
   * - 27:16
     - reserved, zero
   * - 15:0
     - packet length in words, this word and the trailer included

Each packet ends with a two-word trailer. The second trailer word is zlib's CRC-32 over all
earlier words of the packet, from word 0 to the first trailer word, each word taken as four
bytes with bits 7:0 first.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits of the first trailer word
     - Field
   * - 31:20
     - reserved, zero
   * - 19:16
     - in an event packet, bit ``16 + c`` is set when chip ``c``'s fragment is corrupted (see
       Error correction). Zero in monitoring packets.
   * - 15:0
     - packet length in words, as in word 0

Event packet
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Word
     - Contents
   * - 0
     - type 1 and length
   * - 1
     - L1 ID
   * - 2
     - bits 11:0 BCID, then for chip ``c`` its five flags at bits ``12+5c`` to ``16+5c``
   * - 3 on
     - the fragments of chips 0, 1, 2 and 3 in that order
   * - last two
     - trailer

A chip's five flags are, from its lowest bit: present, missing, truncated, CRC error,
quarantined.

Each chip has a fragment in each event, even when it has no data. A fragment is one header word
and its payload words:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits of the fragment header
     - Field
   * - 31:30
     - chip number
   * - 29:25
     - the chip's five flags, as in word 2
   * - 24:13
     - number of records kept
   * - 12:0
     - number of payload words that follow

The payload holds the kept records in the order the chip sent them, packed back to back as
on the chip link: record bit ``k`` of the fragment's stream is bit ``k mod 32`` of payload
word ``k / 32``. There is no padding between records. The last word is padded with zeros. A
fragment with no kept record has no payload word. An event of four empty fragments is 9
words long.

Monitoring packets
~~~~~~~~~~~~~~~~~~

A register readback packet is 5 words: word 0, then bits 17:16 the chip and bits 15:0 the
register address, then the register data, then the trailer. Each chip's readbacks wait in a
queue of four, and a readback stops taking a place once the first word of its packet is
offered on the uplink. A readback that finds its chip's queue full is dropped and counted in
``READBACK_OVERFLOWS``. The four queues and the status packet are served by round robin. The
round robin picks the next monitoring packet as soon as the previous one has started, among the
sources waiting then, and the packet it picks starts next however long its uplink stalls.

A status packet is 7 words, sent every ``STATUS_PERIOD`` cycles when that register is not zero.
Word 1 holds the four chips' health states at bits ``2c+1:2c`` (0 normal, 1 suspect, 2
quarantined, 3 resyncing), their lock status at bits 11:8 and ``busy`` at bit 12. Word 2 holds
the used pages at bits 9:0 and the allocated entries at bits 22:16. Words 3 and 4 are the
numbers of events sent on uplinks 0 and 1 since reset. Discarded events are not in them, and
``CTRL.COUNTER_CLEAR`` does not clear them. A status packet is due ``STATUS_PERIOD`` cycles
after reset or after the register becomes non-zero, and every period after that. It holds the
values of the cycle in which it became due. A status packet that is still waiting when the next
period ends is not repeated, and its contents are refreshed instead.

Sharing an uplink
~~~~~~~~~~~~~~~~~

Monitoring packets go on the uplink named by ``UPLINK_CTRL.MONITOR`` (0 after reset), and the
other uplink carries events only. On the monitoring uplink, event packets and monitoring
packets form two classes. When both have packets waiting, a
deficit round robin in words with quanta of 240 for events and 16 for monitoring gives the
monitoring class at least one sixteenth of that uplink. A class with nothing waiting gives its
share to the other, and its deficit returns to zero. Events always leave in accept order, and
monitoring packets do not split an event.

With packets waiting for it, an uplink's word is valid on each cycle. There is no idle cycle
between packets or inside one. An event is waiting from the edge by which Latencies at the ports
would have its first word appear on an idle uplink: the later of its completion bound (32 cycles
after its last trailer, or 16 after its deadline for a silent chip) and its pointer bound
(``f + n + 16``). An event that completes while the packet before it is still going out thus
starts on the edge after that packet's last word is taken, unless it completed too late to be
set up by then, in which case it starts by those bounds. For example, with a backlog on an
uplink and every chip's trailers arriving well ahead, each packet's word 0 follows the previous
packet's CRC word on the next edge where the previous packet has at least ``n + 17`` words. A
shorter packet can be followed by idle edges up to the pointer bound.

Enabling and disabling an uplink
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``UPLINK_CTRL.ENABLE`` has one bit per uplink, both set after reset. It is not part of the
configuration epoch and acts at once, because it is the way out when a serializer no longer
takes words. After a write that clears ``ENABLE[u]``, uplink ``u`` can still transfer a word on
the edge that completes the write and on the edge after it. From then on ``up_valid[u]`` is low,
also in the middle of a packet and while ``up_ready[u]`` is low, and the uplink drains its
events inside the block as if ``up_ready[u]`` were high. Its events are released in L1 ID order,
their pages are read and freed, and each event packet whose last word is dropped rather than
sent is counted in ``EVENTS_DISCARDED[u]``. An event packet that was under way is dropped whole
from that edge and counted there too, while the words it had already sent stay counted in
``UPLINK_WORDS[u]``. A monitoring packet that was under way is dropped and not counted, and a
disabled uplink starts no monitoring packet.

When ``ENABLE[u]`` is set again, the uplink finishes dropping the packet it is draining and
sends from the next packet on, from its first word. A receiver therefore never sees a packet
begin in the middle, although it sees the packet that was cut by the disable end early.

Which events around a change of ``ENABLE`` are sent and which are discarded depends on timing
inside the block. Every event of the uplink is either received whole or discarded, each uplink
keeps L1 ID order among the events it sends, and ``EVENTS_SENT[u] + EVENTS_DISCARDED[u]``
equals the number of accepted triggers mapped to ``u`` once the block is idle (with no counter
clear in between).

Moving the monitoring class
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The monitoring class has one owner at a time, the uplink named by ``MONITOR``. A readback or
status packet leaves its queue when its first word is offered on the owning uplink, and from
then on belongs to that uplink alone.

A write that changes ``MONITOR`` hands every monitoring packet that the old uplink has not
started by the edge after the write to the new uplink, which can start it at once. The old uplink
finishes only the packet it has started, however long its serializer holds it. No packet is
split, repeated or lost by the change, and a stalled old uplink never holds monitoring back.
The monitoring deficit of the old uplink returns to zero as for a class with nothing waiting.

Readbacks of one chip keep their order on each uplink. Around a change, a readback whose
packet started on the old uplink can arrive after a newer readback on the new uplink, because
the two fibers are not aligned. A receiver that needs the order puts the readbacks of both
fibers in sequence by itself, or software waits for the old uplink's packet to arrive before it
asks for the next readback.

While ``MONITOR`` names a disabled uplink, no monitoring packet starts. Readbacks wait in their
queues, where a full queue drops and counts them in ``READBACK_OVERFLOWS`` as usual, and a due
status packet waits and is refreshed. Software that disables the monitoring uplink should
therefore move ``MONITOR`` first.

A stalled uplink
~~~~~~~~~~~~~~~~

When serializer ``u`` holds ``up_ready[u]`` low, uplink ``u`` stops with the word it holds.
Its events are still built and wait complete in the table, holding their slots and pages, and
its release pointer stops once its scheduler holds four events. The other uplink goes on
sending its own events, because its pointer passes over the waiting ones. Slots are freed in
accept order, so the oldest unsent event of the stalled uplink keeps every newer slot
allocated. ``busy`` rises when the allocated entries or used pages reach their high marks, and
accepts that find 64 entries allocated are rejected as usual. The other uplink then sends the
events it still has and goes idle. Deadlines keep running, so no event waits for a chip
longer than its timeout.

The block recovers from this without a reset in two ways. When the serializer takes words
again, both uplinks go on where they stopped. When software clears ``ENABLE[u]`` instead, the
stalled uplink drains its events as discards at full rate, slots and pages are freed, ``busy``
falls at the low marks, a pending commit is taken at the next allocation, and the other uplink
carries on. Monitoring packets wait while the monitoring uplink is stalled, until software
moves ``MONITOR``. With the reset map nothing goes to uplink 1, so a module whose second fiber is
stalled or absent works exactly as with one uplink.


Chip health
-----------

Each chip is normal, suspect, quarantined or resyncing. A lock loss, a bit error, a CRC error,
a desync, a duplicate and a timeout are health errors, and each source counts separately when
several come in one cycle. The first error moves a normal chip to suspect and opens a window.
The error that opens a window counts in it. That window holds the errors of its opening cycle
and of the ``HEALTH.WINDOW`` cycles after it, and each later window holds those of ``WINDOW``
cycles. ``HEALTH.ERRORS`` errors within one window quarantine the chip (an ERRORS value of 0
acts as 1). A window that ends with no error in it returns the chip to normal, and otherwise a
new window opens. A lone error therefore returns the chip to normal when the second window
ends. A lock loss quarantines the chip when the link is still unlocked on the
``LOCK_LOSS_LIMIT + 1``-th edge after it. A missed accept (see Matching) and
``CTRL.FORCE_QUARANTINE`` also quarantine the chip. ``QUARANTINES`` counts each move into the
quarantined state. While a chip is quarantined or resyncing, health errors, lock losses and
missed accepts leave its state unchanged, and no further resync is requested.

When a chip is quarantined, each open entry still waiting for it marks it quarantined, its bound
fragment is truncated, and later headers are dropped while quarantined. The chip becomes
resyncing on the edge after it is quarantined (after a forced quarantine, on the edge on which
the release acts), and ``resync_req[c]`` is high for the one cycle after that edge. Once the
link is locked again, the first header from the chip whose last link word arrives after the edge
on which ``resync_req[c]`` is high is compared by BCID with the 16 most recent L1 accepts,
rejected ones included, whether their entries are still open or not. A unique match sets the
chip's tag offset and the chip returns to normal for each entry allocated after that moment.
Entries allocated before still hold it quarantined. The chip's older fragments are therefore
dropped while quarantined, or counted late once their entries have left the table, and cause no
health error. Without a unique match the chip stays resyncing and tries again with its next
header. A chip quarantined by ``FORCE_QUARANTINE`` stays quarantined while the bit is set and
after it is cleared, until software writes ``CTRL.RELEASE[c]``, which moves it to resyncing and
pulses ``resync_req[c]``. A release while the bit is still set is ignored, and so is a release
of a chip that is not quarantined. A forced quarantine that takes effect on the edge on which
the rejoining header reaches the table wins, and the chip stays quarantined.

A header whose last word arrives on the edge of the ``resync_req[c]`` pulse or earlier is never
compared, even when it reaches the table after the chip has become resyncing. It is dropped
while quarantined like the chip's other headers. For example, with ``resync_req[c]`` high on
edge 100, a header whose last word arrives on edge 98 reaches the table between edges 102 and
114 and is dropped, while a header whose last word arrives on edge 101 can rejoin the chip.

Because the offset is taken from the first header that arrives after the resync request, a chip
must not change its tag counter for fragments it has already queued when it resyncs, or it must
send no such fragment after the request. A header that the chip sent before it saw the request
but that arrives after it (one still on the link) would otherwise set a wrong offset, and the
chip would be missing from later events until its health quarantines it again.


Trigger throttle
----------------

``busy`` rises on the edge after the used pages reach ``BUSY_PAGES.HIGH`` or the allocated
entries reach ``BUSY_ENTRIES.HIGH``, and falls on the edge after both are at or below their LOW
marks. An L1 accept counts in the allocated entries from the edge after it, so ``busy`` rises on
the second edge after the accept that brings them to ``BUSY_ENTRIES.HIGH``. ``CTRL.RECLAIM``
acts like a reached high mark, so ``busy`` rises on the edge after the bit is set and stays high
while it is set. ``busy`` is high during reset and counted in ``BUSY_CYCLES`` in each cycle it
is high after reset.


Upset protection
----------------

Gilding-EVB works in a radiation field. Every register whose upset could break event order,
page ownership, uplink framing or progress is therefore held in three copies. Each such
register is a ``gld_tmr_reg`` cell with a bitwise two-of-three vote at its output, and one next
value is written into all three copies on every edge. A register that holds its value writes
the voted value back, so an upset copy is repaired on the next edge and cannot join a later
upset of another copy to outvote the good one. A single upset of a stored bit therefore never
shows at any port.

What is protected
~~~~~~~~~~~~~~~~~

Everything but payload is protected. Payload is record and word data, CRC state, the SRAM read
registers and the statistics counters. The protected state is:

* the whole event table, with its open, expired, epoch, uplink and released bits, the per-chip
  entry states, the L1 ID, BCID and deadline fields, head, tail and count, both release
  pointers, the time counter, the trigger history, the commit state, pending timeouts and the
  bind lookup registers
* every state machine register
* FIFO pointers and counts, page allocator counters and pointers, charged pages, writer chain
  pointers, page room and fragment length, both readers' chain positions, the buffer port's
  slot counter, share credit, uplink deficits, both formatters' length, word and read counters, the
  monitoring owner, health states, windows, lock timers and tag offsets
* every field carried between units that names an entry, chip, page, epoch, token kind or
  length or carries a valid bit, in pipeline stages, flop FIFOs and the writers' registers
* both uplink output stages (each ``up_valid`` bit and ``up_data`` register) and the trigger
  input register
* the configuration shadow, both epoch banks and the live copy (the map included), the ``CTRL``
  and ``UPLINK_CTRL`` fields and pulses,
  the commit state, and the chip, index and valid fields of the CAM staging queue
* ``ECC_INJECT``, ``STATUS.ECC_FATAL`` and ``ECC_ERROR_INFO``, the lost and stored-fragment
  counts of the buffer, and the corrupted-fragment marks that travel with uplink words and
  descriptors to the trailer
* the reset synchronizer, as three chains each reset by ``rst_n`` and voted once before the
  reset tree

What is not protected
~~~~~~~~~~~~~~~~~~~~~

* Transients in combinational logic, in the voters themselves and in the clock and reset trees.
* Two upsets that hit two copies of one bit between two edges.
* Payload registers, the statistics counters and ``STATUS.TMR_UPSET``. An upset there acts
  like a bit error on the link and stays within one fragment of one chip. In the record
  unpacker's work buffer, which holds bits that the CRC has already checked, it can misframe
  the records of that fragment without a CRC error.
* The CAM contents, also while they wait in the staging queue. Software can read them back and
  rewrite them.
* The SRAMs, which hold the fragment buffer, the page link table, the returned-page FIFO and
  the descriptors. They carry an error correcting code instead (see Error correction).

Reporting
~~~~~~~~~

Each protected register raises a mismatch flag while its copies differ. Each unit ORs the flags
of its registers and registers the result. The registers OR these unit flags and register them
again, and ``TMR_CORRECTIONS`` counts each cycle in which that last flag is set. An upset is
therefore counted on the third edge after the copy changed. For example, a copy that flips
between edges k and k+1 is counted on edge k+3, and a read of ``TMR_CORRECTIONS`` shows it from
the access that completes on edge k+4. An upset of a first-stage flop of the reset synchronizer
reaches the compared second stage on the next edge, so it is counted one edge later. A mismatch
changes no behaviour.

One upset counts exactly one cycle, since the copy is repaired on the next edge. Upsets in
several registers in one cycle count once. ``STATUS.TMR_UPSET`` is set with every count and
stays set until ``CTRL.COUNTER_CLEAR``, which clears it together with the counter. An upset
that lands while the block is in reset, or within three cycles before the reset asserts, may go
uncounted, because the reset clears the flag pipeline.


Error correction
----------------

Every SRAM of the block stores its words with a single-error-correcting, double-error-detecting
(SECDED) Hamming code. A word is always written whole, together with its check bits, and is
decoded when it is read. One flipped bit in a codeword is corrected, and two flipped bits in one
codeword are detected. The rule of the upset protection holds here too: a detected double error
may cost payload, but never event order, packet framing or page ownership.

.. list-table::
   :header-rows: 1
   :widths: 26 14 20 40

   * - Array
     - Data bits
     - Code
     - Codewords per word
   * - fragment buffer
     - 128
     - (72,64)
     - two, one over the even and one over the odd data bits
   * - fragment descriptors
     - 132
     - (141,132)
     - one, over the descriptor and the payload words of the fragment's partial last word
   * - page link table
     - 11
     - (16,11)
     - one
   * - returned-page FIFO
     - 9
     - (14,9)
     - one

Because the two codewords of a buffer word are interleaved bit by bit, two neighbouring flipped
columns fall in different codewords and are both corrected. Codeword 0 holds the even data bits
of the word and codeword 1 the odd ones. The decoder also corrects an upset in the flops that
take the buffer's read data.

Normal operation
~~~~~~~~~~~~~~~~

A corrected error changes nothing at the ports except ``ECC_CORRECTED``, which counts corrected
codewords. A buffer word with one flipped bit in each of its two codewords therefore counts 2.
Every uplink word stays exactly as it would have been without the upset.

A double error is acted on as follows. Each codeword with a double error that is acted on counts
once in ``ECC_UNCORRECTABLE``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Where
     - What the block does with a double error
   * - buffer word
     - The uplink words taken from it go out as read. The chip's trailer bit is set.
   * - descriptor
     - The chip's fragment goes out with no payload word and its trailer bit is set. The
       fragment's pages cannot be found and are stranded (see Lost pages).
   * - link table entry
     - The reader frees the page it is on and stops following the chain. The rest of the
       fragment's full buffer words go out as zero words, so the fragment has the length its
       header gives, and the chip's trailer bit is set. The payload words of a partial last
       word come from the descriptor and go out as stored, so where the pages left hold only
       that word, no payload is lost and the trailer bit stays clear. The pages left in the
       chain are lost.
   * - returned-page FIFO entry
     - The entry is dropped, so that no page that may still be in use is granted. That page is
       lost.

A double error in the descriptors, the link table or the returned-page FIFO is a fatal error. It
sets ``STATUS.ECC_FATAL``, and the first one after a clear is recorded in ``ECC_ERROR_INFO``
with its array and address. The address is ``4 x entry + chip`` for a descriptor, the page for a
link table entry, and the FIFO slot for a returned-page FIFO entry. When two arrays report a
fatal error in one cycle, the descriptor is recorded before the link table, and the link table
before the FIFO. A fatal error does not stop the block.

Decodes that count
~~~~~~~~~~~~~~~~~~

A decode is counted and acted on only when the word was written for the read that fetched it.
Slots that were never written, or that hold a stale fragment, may hold any bits after power-up,
and their decodes are ignored. This gives three rules:

* The scheduler decodes the descriptors of the chips that the released entry holds done, and
  never those of missing, timed-out, skipped or quarantined chips.
* A reader acts on the link entry of a page only where the chain goes on past that page. The
  entry of a fragment's last page is not decoded. Both readers decode alike, and they share the
  link table's read port, so at most one link entry is decoded in a cycle.
* Only the full buffer words of a fragment are decoded. A partial last word is never read,
  because its payload words come from the descriptor (see Buffer port), so an upset in its
  buffer copy is never seen. Each full buffer word of a fragment is read once, so each upset is
  counted once. The full words that are not read are those of a fragment whose descriptor had a
  double error, and those on the pages after a link entry with a double error (see Normal
  operation).

A run with no upset therefore leaves ``ECC_CORRECTED``, ``ECC_UNCORRECTABLE``,
``FRAGMENTS_CORRUPTED``, ``PAGES_LOST``, ``STATUS.ECC_FATAL`` and
``STATUS.GUARANTEE_AT_RISK`` at zero, whatever the SRAMs held after power-up.

Corrupted fragments
~~~~~~~~~~~~~~~~~~~

A fragment is corrupted when a double error was acted on in one of its buffer words or in its
descriptor, or in its chain with full buffer words left behind the break. Its chip's bit in the first trailer word of the event packet is set
(bit ``16 + c`` for chip ``c``, see Uplink), and it counts once in the chip's
``FRAGMENTS_CORRUPTED``, however many errors it had. The receiver sees the error only in that
bit, because the packet CRC covers the words as sent.

A fragment with an intact descriptor keeps its header as usual, record count included, and
only its payload words are suspect. A fragment whose descriptor had a double error goes out as
a header with no payload, with ``present`` set and ``missing``, ``truncated``, ``crc_error`` and
``quarantined`` clear, and a record count and length of zero. Word 2 of the event packet carries
the same flags.

The records of a corrupted fragment are packed across buffer words and cannot be counted on the
uplink. The region identity of the section Registers therefore holds per chip over the
fragments not counted in ``FRAGMENTS_CORRUPTED``. The regions that a corrupted fragment
received, and those it lost to masking or truncation, are left out of both sides.

Lost pages
~~~~~~~~~~

Every page is free, charged to a chip, or lost, and the three always sum to 512. ``PAGES_LOST``
shows the lost count. It is kept by the buffer and is cleared only by reset and by a rebuild,
never by ``CTRL.COUNTER_CLEAR``. Lost pages are not free, so they count as used pages in
``OCCUPANCY``, in the status packet and for the throttle.

Pages become lost in three ways:

* A dropped returned-page FIFO entry loses its page at once.
* A link table entry with a double error loses the pages that follow it in the chain at once,
  and their charge leaves the chip.
* A descriptor with a double error strands its chain. The buffer keeps a count of each chip's
  stored fragments, which falls when the last page of a chain reaches the free store, or when
  its descriptor is read with a double error. When that count is zero, the chip's writer has no
  fragment with pages open and none of the chip's pages is on its way back to the free store,
  every page still charged to the chip beyond its writer's spare page is stranded. That charge
  moves to lost, so a lost descriptor costs the chip's guarantee only until its stored
  fragments have been read.

The buffer rebuilds its free store when pages are lost and it is idle, that is when no chip has
a stored fragment, no writer has a fragment with pages open, the reader has finished, and no
page is on its way back to the free store. The rebuild puts every page that no writer holds
into the free store and sets the lost count to zero. Only the writers' spare pages then stay
charged.

Lost pages shrink the shared pool and leave each chip's guarantee whole as long as they fit in
the pool, that is as long as ``PAGES_LOST <= 512 - 4 x GUARANTEE``. While more pages are lost,
``STATUS.GUARANTEE_AT_RISK`` is set, and a chip below its guarantee may be refused a page. The
bit follows the lost count and the active ``GUARANTEE`` and is not sticky.

Software can force a rebuild with ``CTRL.RECLAIM``. While the bit is set, ``busy`` is held high
as if a high mark were reached, and the buffer rebuilds its free store the next time it is idle,
even with no page lost. The rebuild clears the bit on the edge after it happens, and from then
on ``busy`` follows the marks again (see Trigger throttle). Events still wait for their chips and
time out as usual, so the buffer becomes idle once the timing system holds its accepts.

Error injection
~~~~~~~~~~~~~~~

``ECC_INJECT`` lets software check the error path in the chip. A write with ``ARMED`` set arms a
one-shot flip of check bits in a buffer word. ``CODEWORD`` picks the codeword (0 even data bits,
1 odd data bits), ``CHECK_BIT`` the check bit (0 to 7), and ``DOUBLE`` a second flip of check bit
``CHECK_BIT + 1`` modulo 8 of the same codeword. The flip is applied to the first full buffer
word that a writer stores in the buffer SRAM on or after the edge after the write, and ``ARMED``
clears when it is applied. A fragment's partial last word is never read (see Decodes that count), so it takes no
flip and the request stays armed past it. For example, a request armed while the chips are quiet
is still armed after an event whose only payload is a fragment of three payload words, and a
following fragment of 12 payload words takes the flip in its first buffer word. A fragment of
exactly four payload words takes it in its only buffer word, which is full. The word itself is
unchanged, and only its stored check bits differ. When that word is read, a single flip is
corrected and counted in ``ECC_CORRECTED``, and a double flip is a double error in a buffer word.
A flip whose ``ARMED`` has cleared has therefore been counted by the time its event has been sent
or discarded, unless a double error ended the reads of its fragment first (see Decodes that
count).

Requests that meet
~~~~~~~~~~~~~~~~~~

* ``CTRL.COUNTER_CLEAR`` clears ``ECC_CORRECTED``, ``ECC_UNCORRECTABLE`` and
  ``FRAGMENTS_CORRUPTED`` like every counter, and an increment in the same cycle as the clear is
  lost. It also clears ``STATUS.ECC_FATAL`` and ``ECC_ERROR_INFO``, but a fatal error reported
  in the cycle of the clear sets the bit and is recorded, because a fatal error must not be
  missed.
* A write to ``ECC_INJECT`` while it is armed replaces the request with the written fields, and a
  write with ``ARMED`` clear cancels it. When the flip is applied on the edge that completes a
  write, the flip uses the old fields and the written value stays, so a write with ``ARMED`` set
  arms a new flip.
* A write that sets ``CTRL.RECLAIM`` on the edge on which a rebuild clears it wins, and the bit
  stays set until the next rebuild. Software can also clear the bit itself, which ends the hold
  of ``busy`` without a rebuild.

What is not covered
~~~~~~~~~~~~~~~~~~~

* Three or more flipped bits in one codeword, which can be taken for a single error and
  miscorrected, or pass as no error.
* Flop arrays, which are protected registers where the upset protection says so and payload
  otherwise: the writers' record queues, the scheduler's payload queue and the monitoring
  queues hold their data in flops.
* Upsets in payload flops other than the buffer's read registers.
* Faults of an SRAM macro's address decoder or control logic, which write or read the wrong word
  with a valid code.


Registers
---------

The APB port addresses 32-bit registers at word-aligned byte addresses. A transfer to an
address not listed, a misaligned address, a write to a read-only register, or a write of a
value the table calls illegal completes with ``pslverr`` high and changes nothing (a refused
``CTRL`` write changes none of its fields). Reads of such addresses return zero. Reserved bits
read as zero and are ignored on writes. Byte strobes apply to writes. Unstrobed bytes keep
their value, and the legality check applies to the resulting value.

Configuration and epochs
~~~~~~~~~~~~~~~~~~~~~~~~

Configuration registers (``TIMEOUT`` to ``UPLINK_MAP`` and the CAM) are written into a
shadow copy, and reads return the shadow. ``CTRL`` and ``UPLINK_CTRL`` are not shadowed, and
their fields act on the edge after the write. Writing 1 to ``CTRL.COMMIT`` makes the shadow
active:

* ``TIMEOUT``, ``FILTER``, ``UPLINK_MAP`` and the CAM shape events and therefore follow the
  configuration epoch. The table takes the commit at its next allocated accept (a rejected
  accept takes none), or at once when no entry is open. An accept on the edge that completes the commit write, or later, belongs to the
  new epoch, and each earlier accept keeps the old one, on all chips. ``STATUS.EPOCH`` toggles
  when the commit is taken.
* All other configuration registers take effect within two edges after the commit write.

``STATUS.COMMIT_PENDING`` is set by the commit and clears when every event of the previous epoch
has been sent or discarded on its uplink, whichever uplink finishes last. A commit written while it is set completes with
``pslverr`` and is ignored.

CAM entries are written into a staging queue of eight writes that the commit moves into the
CAMs at the epoch boundary. A ninth CAM write before a commit completes with ``pslverr``.
A CAM read returns the entry as it will be after the pending writes.

Each accepted CAM write takes a place in the queue, also one that repeats an entry or has no
strobe set, and the later of two writes to one entry wins. A write with partial strobes merges
with the entry as a read returns it, and reserved bits are stored as zero. The queue is empty
again from the access after the commit, which lets writes for the next commit be staged while
the commit is pending. Each chip's CAM takes the committed writes as the header of the first
bound fragment of the new epoch reaches its mask stage. A chip that sends no such fragment
takes them when ``STATUS.COMMIT_PENDING`` clears, since no fragment of the old epoch is left in
it by then. A commit with no CAM writes leaves the CAMs as they are.

Counters
~~~~~~~~

Counters are 32-bit, read-only and wrap. Writing 1 to ``CTRL.COUNTER_CLEAR`` clears all of them.
``EVENTS_SENT``, ``UPLINK_WORDS`` and ``EVENTS_DISCARDED`` are kept per uplink, and on a block
with one fiber ``EVENTS_SENT[0]`` and ``UPLINK_WORDS[0]`` read as the single counters did
before, at the same addresses. An increment in the same cycle as the clear is lost. A read
returns the value before any increment of the same edge. ``ECC_CORRECTED`` and
``ECC_UNCORRECTABLE`` can grow by more than one in a cycle.

Register map
~~~~~~~~~~~~

Access types: RW read and write, RO read only, W1 write 1 to act (reads zero).

.. list-table::
   :header-rows: 1
   :widths: 12 22 12 18 36

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x474C4403``
     - block identifier and version 3
   * - 0x004
     - ``CTRL``
     - RW, W1
     - ``0x00000000``
     - 0 ``COMMIT`` (W1), 1 ``COUNTER_CLEAR`` (W1), 4 ``RECLAIM`` (cleared by the rebuild),
       11:8 ``CHIP_RESET``, 19:16 ``FORCE_QUARANTINE``, 23:20 ``RELEASE`` (W1)
   * - 0x008
     - ``STATUS``
     - RO
     - ``0x00000002``
     - 0 ``COMMIT_PENDING``, 1 ``BUSY``, 2 ``EPOCH``, 3 ``TMR_UPSET`` (sticky), 4 ``ECC_FATAL``
       (sticky), 5 ``GUARANTEE_AT_RISK``, 11:8 ``LOCKED``, 23:16 health states (2 bits a chip)
   * - 0x00C
     - ``OCCUPANCY``
     - RO
     - ``0x00000000``
     - 6:0 allocated entries, released or not, 25:16 used pages
   * - 0x010
     - ``TIMEOUT``
     - RW
     - ``0x000007D0``
     - 15:0 deadline in cycles, 0 is illegal
   * - 0x014
     - ``FILTER``
     - RW
     - ``0x00FF0000``
     - 3:0 ``TOT_THRESHOLD``, 27:16 ``REGION_CAP``
   * - 0x018
     - ``QUOTA``
     - RW
     - ``0x00030030``
     - 8:0 ``GUARANTEE`` (4 x GUARANTEE above 512 is illegal), 18:16 ``POOL_ALPHA`` (7 is
       illegal)
   * - 0x01C
     - ``CREDIT``
     - RW
     - ``0x04000078``
     - 11:0 ``RATE`` in sixteenths of a bit per cycle, 31:16 ``DEPTH`` in words
   * - 0x020
     - ``BUSY_PAGES``
     - RW
     - ``0x018001C0``
     - 9:0 ``HIGH``, 25:16 ``LOW`` (LOW above HIGH is illegal)
   * - 0x024
     - ``BUSY_ENTRIES``
     - RW
     - ``0x00300038``
     - 6:0 ``HIGH``, 22:16 ``LOW`` (LOW above HIGH is illegal)
   * - 0x028
     - ``STATUS_PERIOD``
     - RW
     - ``0x00000000``
     - 15:0 cycles between status packets, 0 off
   * - 0x02C
     - ``HEALTH``
     - RW
     - ``0x00042000``
     - 15:0 ``WINDOW`` in cycles, 19:16 ``ERRORS``
   * - 0x030
     - ``LOCK_LOSS_LIMIT``
     - RW
     - ``0x00001000``
     - 15:0 cycles
   * - 0x034
     - ``UPLINK_MAP``
     - RW
     - ``0x00000000``
     - 15:0 ``MAP``, bit ``i`` the uplink of L1 IDs whose four lowest bits are ``i``
   * - 0x040
     - ``ECC_INJECT``
     - RW
     - ``0x00000000``
     - 2:0 ``CHECK_BIT``, 8 ``CODEWORD``, 9 ``DOUBLE``, 16 ``ARMED`` (cleared when the flip is
       applied)
   * - 0x044
     - ``ECC_ERROR_INFO``
     - RO
     - ``0x00000000``
     - first fatal error since the last clear: 8:0 address, 17:16 array (0 descriptors, 1 page
       link table, 2 returned-page FIFO), valid while ``STATUS.ECC_FATAL`` is set
   * - 0x048
     - ``PAGES_LOST``
     - RO
     - ``0x00000000``
     - 9:0 lost pages
   * - 0x04C
     - ``UPLINK_CTRL``
     - RW
     - ``0x00000300``
     - 0 ``MONITOR``, the uplink of the monitoring class, 9:8 ``ENABLE``, bit ``8 + u`` for
       uplink ``u``
   * - 0x080
     - ``TRIGGERS_ACCEPTED``
     - RO
     - 0
     - counter
   * - 0x084
     - ``TRIGGERS_REJECTED``
     - RO
     - 0
     - counter
   * - 0x088
     - ``EVENTS_SENT[0]``
     - RO
     - 0
     - counter, event packets whose last word was sent on uplink 0
   * - 0x08C
     - ``UPLINK_WORDS[0]``
     - RO
     - 0
     - counter, words sent on uplink 0, of all packet types
   * - 0x090
     - ``BUSY_CYCLES``
     - RO
     - 0
     - counter
   * - 0x094
     - ``MONITOR_PACKETS``
     - RO
     - 0
     - counter, readback and status packets sent, on either uplink
   * - 0x098
     - ``TMR_CORRECTIONS``
     - RO
     - 0
     - counter, cycles in which any protected register had differing copies
   * - 0x09C
     - ``ECC_CORRECTED``
     - RO
     - 0
     - counter, codewords corrected
   * - 0x0A0
     - ``ECC_UNCORRECTABLE``
     - RO
     - 0
     - counter, codewords with a double error acted on
   * - 0x0A4
     - ``EVENTS_SENT[1]``
     - RO
     - 0
     - counter, event packets whose last word was sent on uplink 1
   * - 0x0A8
     - ``UPLINK_WORDS[1]``
     - RO
     - 0
     - counter, words sent on uplink 1, of all packet types
   * - 0x0AC
     - ``EVENTS_DISCARDED[0]``
     - RO
     - 0
     - counter, event packets of uplink 0 dropped while it was disabled
   * - 0x0B0
     - ``EVENTS_DISCARDED[1]``
     - RO
     - 0
     - counter, event packets of uplink 1 dropped while it was disabled
   * - 0x100 + 0x80 c
     - chip counters
     - RO
     - 0
     - see below
   * - 0x400 + 0x100 c + 4 i
     - ``CAM[c][i]``
     - RW
     - 0
     - 14:0 region address, 23:16 pixel mask, 31 valid

Chip ``c``'s counters sit at ``0x100 + 0x80 c + 4 n``:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - n
     - Counter
     - Counts
   * - 0
     - ``LOCK_LOSSES``
     - lock losses
   * - 1
     - ``BIT_ERRORS``
     - invalid sync headers while locked, and control blocks of unknown type
   * - 2
     - ``CRC_ERRORS``
     - fragments marked with a CRC error
   * - 3
     - ``REGIONS_RECEIVED``
     - records unpacked inside a fragment
   * - 4
     - ``REGIONS_MASKED``
     - records emptied by the CAM or the ToT threshold
   * - 5
     - ``REGIONS_TRUNCATED``
     - records cut by the cap, buffer space, credit, deadline, quarantine or lock loss
   * - 6
     - ``REGIONS_DROPPED``
     - records of fragments that were not bound
   * - 7
     - ``FRAGMENTS_LATE``
     - headers classified late
   * - 8
     - ``FRAGMENTS_DUPLICATE``
     - headers classified duplicate
   * - 9
     - ``FRAGMENTS_UNMATCHED``
     - headers of rejected triggers
   * - 10
     - ``FRAGMENTS_DESYNC``
     - headers classified desync
   * - 11
     - ``FRAGMENTS_QUARANTINED``
     - headers dropped while quarantined
   * - 12
     - ``FRAGMENTS_TRUNCATED``
     - fragments closed or marked truncated
   * - 13
     - ``FRAGMENTS_LOST``
     - fragments whose trailer was lost after a lock loss
   * - 14
     - ``DATA_OUTSIDE``
     - data and trailer blocks outside a fragment
   * - 15
     - ``TIMEOUTS``
     - entries in which the chip timed out
   * - 16
     - ``QUARANTINES``
     - moves into the quarantined state
   * - 17
     - ``READBACK_OVERFLOWS``
     - readbacks dropped on a full queue
   * - 18
     - ``FRAGMENTS_CORRUPTED``
     - fragments with a double error in their data, descriptor or chain

Region accounting holds per chip once the block is idle: ``REGIONS_RECEIVED`` plus the amounts
taken from trailers after a lock loss equals the records kept on the uplinks (those of
discarded events included) plus
``REGIONS_MASKED``, ``REGIONS_TRUNCATED`` and ``REGIONS_DROPPED``. The trailer amounts are
regions the chip sent that were not received (see Framing errors). Fragments counted in
``FRAGMENTS_CORRUPTED`` are left out (see Error correction). Software sees the register
map in the C header ``gld_regs.h``.
