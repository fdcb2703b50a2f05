Protocol models
===============

Event ordering and page ownership are the protocol that the event table, the matcher, the
writers and the reader share. We check it with two small Murphi models in ``dv/protocol``,
run by ``make model`` with rumur. ``gld_events.m`` models the messages between the units, one
message at a time in any order. ``gld_bind_pipeline.m`` models the matcher and the table cycle
by cycle, with the writers, the done drain, the descriptor store, the page allocator and the
reader around them. Both are written from the interface specification and the architecture,
not from the RTL.

Both models check the same properties:

* Each accepted trigger gives a single uplink event, and events leave in L1 ID order.
* Each page is free, a writer's spare, or in a single chain (being written, waiting in a done
  request or a descriptor, or being read). We check this by counting the references to each
  page in each state.
* Each region a chip sends is delivered once in its event or counted as truncated or dropped,
  and each page the reader walks belongs to the event and chip it is reading.
* Each classification is correct for what the chip really sent. A header is bound only to its
  trigger, counted duplicate only if the chip repeated it, late only if its entry has left or
  timed out for that chip, unmatched only if its trigger was rejected, and a desync only if the
  chip's tag is really off.
* No entry waits for a quarantined chip.
* There is no deadlock, which is checked differently in each model (see below).

Message model
-------------

Each rule of ``gld_events.m`` is one message or one step of one unit:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - What it does
   * - trigger
     - allocates an entry at the tail or rejects the trigger. Each chip takes it or, once,
       the faulty chip misses it (slip)
   * - chip sends fragment
     - the oldest pending fragment, with 0 to 2 regions, is classified by the matcher
       against the table as it is at that moment
   * - chip sends duplicate header
     - the faulty chip repeats a header. The first copy keeps one region and the rest goes
       with the copy
   * - chip is silent
     - the faulty chip does not send one fragment
   * - table answers bind
     - the table applies a bind request, skips older waiting entries, and answers with the
       merged state
   * - deadline
     - the oldest entry that has not expired times out
   * - software forces quarantine, resync and relock
     - health moves between normal, quarantined and relearning. The first header while
       relearning sets the tag offset by BCID and is dropped while quarantined
   * - writer step
     - takes an answered fragment, writes one record into a page, closes the fragment and
       queues done
   * - descriptor write and table done
     - the done request is written to the descriptor store and the chip becomes done
   * - release head entry, reader walks chains
     - the scheduler reads the descriptors, frees the slot, walks each chain, frees the
       pages and sends the event

No-deadlock is shown with a progress measure. Each rule except the idle one at the end must
lower a bounded weighted count of the work left (triggers to come, fragments pending and in
flight, open entries, unexpired deadlines, health steps), and the verifier's deadlock check
fails any state other than the drained end state in which no rule is enabled. Each run
therefore drains within a bounded number of steps. We started with rumur's liveness property
instead, but its proof took several times longer than the search itself.

Cycle model
-----------

``gld_bind_pipeline.m`` has one rule, the clock. Its parameters are the inputs of the cycle:
a trigger (or one that the faulty chip misses), at most one header arrival with its region
count, a repeated header, a deadline pulse for the oldest unexpired entry, and a forced
quarantine. The pipeline is:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - h
     - the header arrives. It is registered for the matcher, and its records join the
       writer's FIFO
   * - h+1
     - the matcher extends the tag and classifies against the table registers of this cycle
   * - h+2
     - the table applies the merged requests of this cycle and registers the answer, also
       for a header that the matcher dropped
   * - h+3
     - the writer sees the answer. It then writes one record a cycle, flushes, and queues
       done the cycle after its last write
   * - done
     - done requests drain by round robin into the descriptor store, one a cycle. The table
       marks the chip done one cycle after the descriptor write
   * - release
     - the scheduler sees the head complete, reads one descriptor a cycle, frees the slot on
       the edge after the last read, then walks one page a cycle

The table merges, per entry and chip, in this order: deadline, quarantine, skip, bind. A done
only changes a bound chip. Health changes on the edge of the slip or forced quarantine, and the
table applies the quarantine one cycle later. The interface specification applies both on the
same edge. The model's extra cycle lets a bind request meet the quarantine in the table, which
the merge order then resolves. The page allocator grants one page a cycle by round robin to
writers that have no spare.

No-deadlock is checked in each state. With all inputs held idle, the model must reach, within
24 cycles, a state where no work is left inside the block and each open entry waits only for a
header or its deadline. Because the deadline is an input, a silent chip's entry always closes.

Sizes and results
-----------------

Both models use two chips, chip 0 faulty and chip 1 well behaved, a ring of two entries,
four pages (one spare per writer and two free), one region per page, and at most one fault
per run (a slip, a duplicate header, a silent trigger or a forced quarantine). Chip 0 sends 0
to 2 regions per fragment and chip 1 always one.

.. list-table::
   :header-rows: 1
   :widths: 25 15 20 20

   * - Model
     - Triggers
     - States
     - Check time
   * - ``gld_events.m``
     - 3
     - 6,006,202
     - 52 s
   * - ``gld_bind_pipeline.m``
     - 2
     - 1,120,043
     - 51 s

The figures come from ``make model`` on a shared eight-core machine under heavy load, where
the check times varied between about 50 and 90 seconds from run to run. Generating and
compiling the two verifiers takes another minute or so.

What the models leave out
-------------------------

* Larger sizes. We cut the models to the sizes above because the message model at three entries
  and four triggers ran past 100 million states, and the cycle model at three triggers past 4
  million in 15 minutes. The cycle model therefore does not fill the ring, and a trigger
  rejected on the release edge is checked only in the message model, where release and
  allocation do not meet in one step.
* Two faults in one run, faults of the good chip, and a second slip.
* Tag wrap. Tags are small integers, and the extension is exact while a chip lags by fewer than
  256 triggers, which these sizes do not reach.
* BCID collisions. Each trigger has a distinct BCID, which makes the history match unique.
* Lock loss inside a fragment and the trailer tag rule. They only decide how the lost regions
  are counted in the parser and do not touch the table or the pages.
* Quotas, the share credit and the region cap. In the models a page request is denied only when
  no page is free, and each of these only truncates, as a denial does.
* Health windows. Duplicates and desyncs are health errors, but only a slip or software
  quarantines the chip.
* Configuration epochs, the SRAM port arbiter and the uplink formatter. In the message model a
  record and its link entry are written in one step. The cycle model writes them one cycle
  before done is queued.
* Latency. Neither model checks that skip closes an event early. A test bug that does not skip
  passed the message model (5,977,062 states), because skip only shortens latency.

What they found
---------------

Two counterexamples changed the protocol:

1. Bind to a released slot (message model). Chip 1 sends the header of trigger 0, and the
   matcher finds entry 0 waiting and sends a bind request. The deadline times out both chips,
   the entry is complete and released, and the bind request then reaches a free slot, which a
   later trigger could have taken. Fix: the bind request carries the full L1 ID, and the table
   answers late when the slot no longer holds that ID. In the cycle model the latency from
   classification to table is fixed and this cannot happen (an assertion there checks it), but
   the compare is kept, because it costs little and stays correct if that latency grows.
2. Lost bind answer (cycle model). Chip 0 sends a header for trigger 0 and repeats it on the
   next cycle. In the cycle where the table answers the first header (bound), the matcher drops
   the repeat as a duplicate and answers it directly. Both answers target the one answer
   register, the drop is lost, and chip 0's writer waits for it forever. The no-input drain
   check failed after three cycles. Fix: each header is answered by the table stage, one answer
   a cycle, in header order, and a dropped header passes through the table stage with its drop
   outcome.

While building the models we also hit errors in the models themselves, not in the protocol:
a lookup that read an undefined entry when the L1 ID was not in the table, a duplicate check
that was too broad, a truncate order for a fragment still in the writer's FIFO that did not
count its regions, a bind answer that did not carry its entry, and an ownership count that
missed chains during the descriptor reads. Each was fixed in the model.

Deliberate test bugs
--------------------

To make sure the checks can fail, we applied these deliberate test bugs to copies of the models
(not to the models in ``dv/protocol``) and ran them at the sizes above:

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Case
     - Test bug
     - Caught by
   * - R4
     - the writer takes its spare as chain head when the fragment starts, also with no
       records
     - page ownership (the empty fragment's page is in no chain)
   * - R2
     - the chip is marked done when the writer closes, before the descriptor is written
     - stale descriptor read at release
   * - R7
     - a timed-out chip is not tested in the late rule and falls to the duplicate rule
     - duplicate without a repeated header
   * - R1
     - a quarantine moves a bound chip to quarantined at once
     - done for a chip that is not bound (the entry left before the writer finished)
   * - R6
     - the quarantined-entry test is removed from rule 1
     - duplicate without a repeated header (a backlog header after rejoin)
   * - 1
     - the table does not compare the L1 ID of a bind request
     - done for an entry that is not open
   * - 2
     - the matcher answers drops directly (the original pipeline)
     - block does not drain without input
   * - merge
     - a bind wins over a deadline in the same cycle
     - fragment bound at or after its deadline
   * - pages
     - a page freed on an edge can be granted on the same edge
     - page ownership
   * - progress
     - a deadline that does not mark its entry expired, which lets it fire again
     - rule made no progress (message model, two triggers)

One further test bug passed: marking the chip done in the same cycle as its descriptor write
(916,502 states, no error). Because the scheduler reads a descriptor at least one cycle after
it has seen the entry complete, the extra cycle is not needed for correctness. We keep it, as
the architecture says.

Rules the specification must state
----------------------------------

Some of these are already in the interface specification (sections "Event table" and
"Matching"), and the models confirm them. The others are new.

1. A bind request carries the full L1 ID. If its slot no longer holds that ID when the request
   reaches the table, the header is late (already stated as "a header whose entry is released
   while it is being matched is late").
2. The table stage gives each header a single answer, in header order, one a cycle, including
   the headers that the matcher drops. (New.)
3. Requests on one entry and chip in one cycle merge in the order deadline, quarantine, skip,
   bind, and the bind answer is the merged result (already stated).
4. A deadline or quarantine that meets a done for the same chip in the same cycle sends no
   truncate order. A truncate order that reaches a writer whose fragment is already closed is
   ignored and not applied to a later fragment of the same slot. (New.)
5. An entry allocated on an edge takes the chip health written on that edge. A quarantine or a
   rejoin on the allocation edge therefore applies to the new entry. (New. The specification
   says "allocated after that moment", which leaves the edge itself open.)
6. A trigger on the edge where the head is released still finds the ring full and is rejected
   (already stated).
7. A writer without a spare requests a page on each cycle until it is granted. A record that
   needs a page while the writer has no spare truncates the fragment. A page freed on an edge
   can be granted from the next edge. (New.)
8. With no entry open, the head is the L1 ID after the newest accept, and each header is then
   late or unmatched (already stated).
9. A resync does not change the chip's tag counter between fragments it has already queued, and
   the offset learned from a backlog header therefore also holds for the newer ones. If a chip
   resets its counter at resync, the offset must be learned from a header of a trigger received
   after the resync. (New, a requirement on the chip model.)
10. A slip is confirmed only when the next newer entry is open. If the trigger after the missed
    one was rejected, the slip shows as a desync, the following header is dropped as unmatched,
    and the chip is quarantined only through its health window. (New.)

Cases for the testbench
-----------------------

Each counterexample and each deliberate test bug above gives one directed test.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Case
     - Stimulus
     - Expected outcome
   * - bind after release
     - Set ``TIMEOUT`` so that a header reaches the table in the cycle after its deadline,
       with the other chips already final, and send the next L1 accept right after the
       release.
     - The header is late (``FRAGMENTS_LATE`` + 1, its regions in ``REGIONS_DROPPED``). The
       new event is built normally, without that chip's fragment.
   * - answer collision
     - Chip 0 sends a header for an open entry and repeats it one header slot later (a
       duplicate). Repeat with chip 1 sending a header for a rejected trigger instead.
     - The first fragment is bound and stored, the repeat is a duplicate, and both chips
       carry on with their next fragments. No writer hangs.
   * - empty fragment
     - Header and trailer with no records from each chip, also fully masked and cut to
       zero by the region cap.
     - Each chip is present with zero words, and the free page count returns to 512 at idle.
   * - done from two chips
     - Chips 0 and 2 close fragments of one event on the same cycle while the reader is
       busy.
     - Both fragments appear once in that event, and no page is read twice or leaked.
   * - header after timeout
     - A header one cycle after its chip timed out in the head entry, and again after the
       event has left.
     - Late both times, not duplicate, and no health error.
   * - quarantine while bound
     - Force quarantine of a chip in the middle of a bound fragment of the head entry.
     - The event waits for that writer, the fragment is present and truncated, and the
       free page count returns to 512.
   * - rejoin with backlog
     - Quarantine a chip with a dozen fragments queued, resync, and let it send the backlog.
     - The backlog is dropped while quarantined (or late), the chip stays normal, and later
       events carry its data.
   * - bind at the deadline
     - A header that reaches the table on its entry's deadline edge.
     - Late, and the entry records the chip as timed out.
   * - freed page reuse
     - Fill the buffer so that the only free page is one the reader frees in the cycle a
       writer requests.
     - The writer gets the page one cycle later, or truncates its fragment, and the page
       count stays consistent.
