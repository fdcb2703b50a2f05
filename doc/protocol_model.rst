Protocol models
===============

Event ordering and page ownership are the protocol that the event table, the matcher, the
writers, the reader and the two uplink schedulers share. We check it with two small Murphi
models in ``dv/protocol``, run by ``make model`` with rumur. ``gld_events.m`` models the
messages between the units, one message at a time in any order. ``gld_bind_pipeline.m``
models the matcher, the table and the schedulers cycle by cycle, with the writers, the done
drain, the descriptor store, the page allocator, the walkers and the output stages around
them. Both are written from the interface specification and the architecture, not from the
RTL.

Both models check the same properties:

* Each accepted trigger gives exactly one event, on the uplink that the map of its epoch names
  for its L1 ID, or one event counted as discarded on that uplink. Events leave each uplink
  in L1 ID order.
* Slots are freed from the ring head in L1 ID order, and only once released. No descriptor
  is read after its entry was released, so none is read from a slot that a newer entry may
  already hold.
* A header whose entry has been released is late, whether its slot is still held behind an
  entry of the other uplink or already free.
* ``COMMIT_PENDING`` stays set while an event of the old epoch is in the table, with either
  scheduler or in either output stage, so no epoch bank is loaded under an event that still
  needs it.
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
* There is no deadlock, also with one uplink stalled, which is checked differently in each
  model (see below).

The message model also checks that each readback is sent once and whole, or dropped with the
packet under way when its uplink is disabled.

Two uplinks in the models
-------------------------

Both models use the maps ``0x0000`` (reset) and ``0xAAAA`` (even L1 IDs on uplink 0, odd ones
on uplink 1). The message model also commits ``0xFFFF``. A run starts with either map, which
stands for a commit before the first trigger, and software can commit another map during
traffic. The commit loads the bank of the epoch that is not running, the table takes it at
the next allocation or at once when no entry is open, and ``COMMIT_PENDING`` clears when no
event of the old epoch is left. An entry takes its uplink from its epoch's map when it is
allocated.

Each uplink has a release pointer that stops at its oldest unreleased entry and passes over the
other uplink's entries and released ones. The entry at the pointer is released when it is
complete and its scheduler has read its descriptors. A released slot is freed when it reaches
the ring head. A disabled uplink takes its entries at the same pointer, walks and frees their
chains and counts each event discarded. Disabling an uplink drops the packet under way, which
counts as discarded, and a re-enabled uplink starts with the next packet.

Message model
-------------

Each rule of ``gld_events.m`` is one message or one step of one unit:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - What it does
   * - trigger
     - allocates an entry at the tail, with its epoch and uplink, or rejects the trigger.
       Each chip takes it or, once, the faulty chip misses it (slip)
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
     - the oldest unreleased entry that still waits for a chip and has not expired times out
   * - software forces quarantine, resync and relock
     - health moves between normal, quarantined and relearning. The first header while
       relearning sets the tag offset by BCID and is dropped while quarantined
   * - writer step
     - takes an answered fragment, writes one record into a page, closes the fragment and
       queues done
   * - descriptor write and table done
     - the done request is written to the descriptor store and the chip becomes done
   * - scheduler takes its entry
     - the scheduler of one uplink reads the descriptors of the complete entry at its
       pointer, releases it, walks and frees its chains, and sends the event, counts it
       discarded (uplink disabled), or leaves it in the output stage (serializer stalled).
       Released slots at the ring head are freed
   * - uplink starts a readback
     - the uplink named by ``MONITOR`` takes the readback from its source as the packet
       starts
   * - serializer stalls
     - one uplink's ``up_ready`` stays low from now on, until software disables the uplink
   * - software disables or enables the uplink, moves monitoring, commits a map
     - the register writes of ``UPLINK_CTRL`` and ``CTRL.COMMIT``

No-deadlock is shown with a progress measure. Each rule except the idle one at the end must
lower a bounded weighted count of the work left (triggers to come, fragments pending and in
flight, unreleased entries and their deadlines, allocated slots, packets in the output
stages, a pending commit, health steps and the chip faults, stalls and software actions
still allowed), and the verifier's deadlock check fails any state other than the drained end
state in which no rule is enabled. Each run therefore drains within a bounded number of steps.
We started with rumur's liveness property instead, but its proof took several times longer
than the search itself.

Software disables a stalled uplink only once nothing else can move: no trigger is left, the
chips, writers and done requests are idle, every unreleased entry belongs to the stalled
uplink, and the other uplink has nothing to send. Until then the rest of the block must make
progress on its own, so a state where the other uplink's work waits behind the stalled one is
a deadlock. After the disable, every entry must drain and a pending commit must be taken. This
is the case of a serializer on uplink 1 that stops taking words with the even map: the ring
fills with entries for uplink 1, software disables it, and both uplinks recover without a
reset.

A run has at most two special steps: chip faults (at most one), a stall, and software
actions. Disabling the stalled uplink is not counted, because it is forced.

Cycle model
-----------

``gld_bind_pipeline.m`` has one rule, the clock. Its parameters are the inputs of the cycle:
a trigger (or one that the faulty chip misses), at most one header arrival with its region
count, a repeated header, a deadline pulse for the oldest entry that still waits for a chip,
a forced quarantine, ``up_ready`` of each uplink, and one software action (flip ``ENABLE`` of
an uplink or commit the other map). To keep the search small, a serializer holds ``up_ready``
low, and software acts, only in cycles without a trigger, header, deadline or forced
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
     - each release pointer moves by one entry a cycle. A scheduler that finds the entry at
       its pointer complete reads its descriptors, one read a cycle shared by both
       schedulers by round robin. The entry is released on the edge after the last read, and
       its slot is freed on a later edge when it is at the ring head
   * - walk
     - the two walkers share the link table port by round robin, one page a cycle, and free
       each page as they leave it. The walked event goes to its uplink's output stage when
       that is empty, or is counted discarded when the uplink is disabled
   * - output
     - a packet of two words leaves on cycles with ``up_ready`` high. Clearing ``ENABLE``
       drops the packet under way

The table merges, per entry and chip, in this order: deadline, quarantine, skip, bind. A done
only changes a bound chip. Health changes on the edge of the slip or forced quarantine, and the
table applies the quarantine one cycle later. The interface specification applies both on the
same edge. The model's extra cycle lets a bind request meet the quarantine in the table, which
the merge order then resolves. The page allocator grants one page a cycle by round robin to
writers that have no spare.

No-deadlock is checked in each state by a rule that runs the block forward on a copy and
leaves the state as it was. With all inputs held idle and both serializers ready, the model
must reach, within 24 cycles, a state where no work is left inside the block and each
unreleased entry waits only for a header or its deadline. It must also reach, with one
serializer holding ``up_ready`` low, a state where only that uplink has work left, and after
software then disables that uplink, the fully drained state, within 24 cycles each. The
stalled runs are skipped for an uplink whose output stage stays empty in the first run,
because the stall then changes nothing. Because the deadline is an input, a silent chip's
entry always closes.

Sizes and results
-----------------

Both models use two chips, chip 0 faulty and chip 1 well behaved, a ring of two entries,
four pages (one spare per writer and two free), one region per page, and one readback in the
message model. Chip 0 sends 0 to 2 regions per fragment and chip 1 always one.
``run_models.sh`` checks each model twice. The two-uplink runs use the models as written. The
single-uplink runs keep the reset map, take no uplink action and no stall, and in the message
model have room for a third trigger, which fills the ring and reuses a slot.

.. list-table::
   :header-rows: 1
   :widths: 28 10 32 14 16

   * - Run
     - Triggers
     - Faults and actions per run
     - States
     - Check time
   * - ``gld_events``
     - 2
     - two of: one chip fault, a stall, software actions
     - 17,234,288
     - 2,881 s
   * - ``gld_events_single``
     - 3
     - one chip fault
     - 7,553,900
     - 1,543 s
   * - ``gld_bind_pipeline``
     - 2
     - backpressure, one software action, no chip fault
     - 2,061,821
     - 2,479 s
   * - ``gld_bind_pipeline_single``
     - 2
     - one chip fault
     - 1,269,077
     - 1,049 s

The figures come from the verifiers that ``run_models.sh`` builds (the same rumur options,
compiled with ``-O2 -mcx16``), run on six cores of the shared eight-core machine at a load
average between 30 and 65 and without the 300 s limit. At that load the message model
explored 5,000 to 6,000 states a second and the cycle model about 1,000, against 115,000 a
second for the single-uplink message model before the extension (6,006,202 states in 52 s).
``make model`` itself, with its limit of 300 s a run, was therefore not run to the end on
that machine, and we have no figures from a quiet machine yet.

What the models leave out
-------------------------

* Larger sizes. The message model at three entries and four triggers ran past 100 million
  states with one uplink, and the cycle model at three triggers past 4 million in 15 minutes.
  The two-uplink runs have two triggers, so they never fill the ring past two entries, never
  reject a trigger and never reuse a slot. Reuse and the rejected trigger are checked only in
  the single-uplink message run. A trigger rejected on the release edge is checked only in the
  message model, where release and allocation do not meet in one step.
* Chip faults in the two-uplink cycle run. Its states grew too fast with them, so the bind and
  quarantine races with two uplinks are checked only in the message model. In that run a
  stall cycle or a software action never coincides with a trigger, a header, a deadline or a
  quarantine, and software acts once per run.
* Two chip faults in one run, faults of the good chip, and a second slip.
* Tag wrap. Tags are small integers, and the extension is exact while a chip lags by fewer than
  256 triggers, which these sizes do not reach.
* BCID collisions. Each trigger has a distinct BCID, which makes the history match unique.
* Lock loss inside a fragment and the trailer tag rule. They only decide how the lost regions
  are counted in the parser and do not touch the table or the pages.
* Quotas, the share credit and the region cap. In the models a page request is denied only when
  no page is free, and each of these only truncates, as a denial does. ``CREDIT.RATE`` is
  therefore not part of the epoch in the models.
* Health windows. Duplicates and desyncs are health errors, but only a slip or software
  quarantines the chip.
* Epoch settings other than the map, and ``TIMEOUT`` in particular. A commit that shortens the
  timeout makes deadlines leave allocation order, which neither model has.
* The SRAM port arbiter and its slot guarantees, the job queues (the models hold at most one
  event per uplink between release and the serializer, the RTL four), the deficit round robin
  and the status packet. In the message model a record and its link entry are written in one
  step. The cycle model writes them one cycle before done is queued.
* Monitoring in the cycle model, and a readback dropped with its packet is not counted. The
  specification must say what happens to it.
* Words of a packet. In the message model a packet is sent whole in the step that takes its
  entry, unless its serializer has stalled. In the cycle model a packet is two words.
* Latency. Neither model checks that skip closes an event early, or that a pointer finds its
  entry within a bounded number of cycles. A test bug that does not skip passed the
  single-uplink message model (5,977,062 states), because skip only shortens latency.

What they found
---------------

Two counterexamples changed the protocol while the models had one uplink:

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

With two uplinks the message model found one more:

3. Quarantined chip in a released entry (message model). An earlier version of the model with
   three triggers found it after 1,237,463 states, and the present one finds it again as test
   bug M13 below. Software
   quarantines chip 0, which then resyncs. Trigger 0 is allocated for uplink 0 with chip 0
   quarantined, and chip 1 times out in it, so entry 0 is complete. Software commits the even
   map, and trigger 1 is allocated for uplink 1, again with chip 0 quarantined. Chip 0's header
   for trigger 0 is its rejoin header and sets its offset. Chip 1 times out in entry 1, and
   uplink 1's scheduler releases entry 1 while entry 0 still waits for uplink 0's scheduler,
   so slot 1 stays allocated. Chip 0's header for trigger 1 then matches the released entry,
   which still holds chip 0 quarantined, and rule 1 of the classification drops it while
   quarantined. Had uplink 0 released entry 0 first, slot 1 would have been free and the header
   late. The specification's own rule ("a fragment for a released entry is late exactly as if
   the entry had been freed") and its rule table disagree here, because rule 1 is tested
   before rule 2. Fix: rule 1 looks only at an entry that is not released, so a header for a
   released entry is always late. Both models now classify that way.

While building the models we also hit errors in the models themselves, not in the protocol:
a lookup that read an undefined entry when the L1 ID was not in the table, a duplicate check
that was too broad, a truncate order for a fragment still in the writer's FIFO that did not
count its regions, a bind answer that did not carry its entry, and an ownership count that
missed chains during the descriptor reads. Each was fixed in the model.

Deliberate test bugs
--------------------

To make sure the checks can fail, we applied deliberate test bugs to copies of the models (not
to the models in ``dv/protocol``) and ran them. The first table lists those of the
single-uplink models, which were run at the single-uplink sizes before the models had a second
uplink. They have not been run again on the present models.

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

The second table lists the deliberate test bugs for the two-uplink checks, M for the message
model and C for the cycle model. Each was applied to a copy of the model and run at the size
of its two-uplink run. The last column gives the states explored until the checker stopped.

.. list-table::
   :header-rows: 1
   :widths: 10 40 34 16

   * - Case
     - Test bug
     - Caught by
     - States
   * - M1
     - the release pointer takes an entry's uplink from the running epoch's map instead of the
       uplink stored in the entry
     - event on the wrong uplink (after a commit in traffic)
     - 3,736
   * - M2
     - a packet dropped by a disable is not counted discarded
     - one event per accepted trigger
     - 378,262
   * - M3
     - the release pointer stops at the oldest complete entry of its uplink, not the oldest
       unreleased one
     - event out of L1 ID order on its uplink
     - 168,105
   * - M4
     - a released entry at the tail of the ring is freed before the head
     - slots freed out of order
     - 2,737
   * - M5
     - the ring head is freed once its uplink is disabled, released or not
     - slot freed before its release
     - 42
   * - M6
     - the release pointer stops at an entry of the other uplink
     - deadlock (uplink 0 stalled, uplink 1's event waits behind it)
     - 426,914
   * - M7
     - the deadline is compared only at the ring head, with no sweep
     - deadlock (a slipped chip's entry waits behind a complete entry of a stalled uplink)
     - 27,060
   * - M8
     - the matcher classifies against a released entry held in the ring as if it were open
     - header for a released entry not late
     - 463,450
   * - M9
     - ``COMMIT_PENDING`` ignores uplink 1's output stage
     - commit pending while an event of the old epoch is left
     - 560,267
   * - M10
     - the monitoring source gives up a readback only when its packet ends. The copy has no
       progress check, because a readback that is not given up lowers no measure
     - readback sent twice (uplink 0 stalls inside a readback, monitoring moves to uplink 1,
       which sends the same readback)
     - 2,347,547
   * - M11
     - a disabled uplink does not take its entries
     - deadlock
     - 327,787
   * - M12
     - a commit loads the bank of the running epoch
     - epoch bank changed under its event
     - 1,702
   * - M13
     - rule 1 tests the quarantined state also in a released entry, as the specification's rule
       table reads
     - header for a released entry not late (counterexample 3)
     - 241,993
   * - C1
     - an entry is released when its scheduler takes it, before the descriptor reads
     - descriptor read after its slot is reused (the entry is already released when its
       descriptors are read)
     - 122
   * - C2
     - the release pointer stops at an entry of the other uplink
     - block does not drain without input (uplink 1's complete event waits behind uplink 0's
       open entry)
     - 29
   * - C3
     - the ring head is freed once its uplink is disabled, released or not
     - slot freed under a release pointer
     - 17
   * - C4
     - clearing ``ENABLE`` counts the packet under way discarded but leaves it in the output
       stage
     - block does not drain without input (the disabled output stage never empties)
     - 32,028
   * - C5
     - ``COMMIT_PENDING`` ignores uplink 1's scheduler and output stage
     - not caught. The run was stopped at its limit of 1,200 s with no error found, compiled
       without optimization under load. M9 shows the check failing in the message model
     - not finished
   * - C6
     - a walked event goes to the other uplink's output stage
     - event on the wrong uplink
     - 159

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

The second uplink adds these:

11. Rule 1 of the classification ("the entry holds it quarantined") applies only to an entry
    that is not released. A header for a released entry is late whatever state the entry
    holds for its chip. (New, counterexample 3.)
12. ``COMMIT_PENDING`` clears only when no event of the old epoch is left unreleased in the
    table, with either scheduler, or in either output stage. Waiting for the newest event of
    the old epoch to leave is not enough with two uplinks, because it can leave uplink 0 while
    an older one still waits for uplink 1. An event discarded on a disabled uplink has left.
    (New.)
13. A commit is taken at the next allocation, or at once when no entry is open, and a released
    entry is not open. With the ring full of entries for a stalled uplink, the commit therefore
    waits until that uplink is disabled and its entries drain. Whether a rejected accept takes
    the commit is not said anywhere. The models take it only at an allocation. (Open.)
14. The deadline is compared at each release pointer, and the oldest entry that still waits for
    a chip times out even while an older complete entry waits for a stalled uplink (already
    stated for the release pointers).
15. A packet under way when its uplink is disabled counts in that uplink's
    ``EVENTS_DISCARDED``, so every accepted trigger gives exactly one event or one discard.
    (New.)
16. A readback under way when its uplink is disabled is lost. The specification must say
    whether it is counted. While the uplink named by ``MONITOR`` is disabled, the models start
    no monitoring packet, so readbacks wait (and would overflow in the RTL) until software moves
    ``MONITOR`` or enables the uplink again. (Open.)

Cases for the testbench
-----------------------

Each counterexample and each deliberate test bug of the single-uplink models gives one directed
test.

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

The second uplink adds this case for the top-level test, from counterexample 3. It needs a
released entry whose slot is held by an older entry of the other uplink, which in the RTL
means that uplink's scheduler is not taking entries, so we fill its job queue first.

.. list-table::
   :header-rows: 1
   :widths: 14 30 28 28

   * - Case
     - Stimulus
     - Expected
     - Seen in the model
   * - quarantined chip, released entry
     - Map ``0xAAAA`` and ``up_ready[0]`` low. Send enough even L1 IDs to fill uplink 0's job
       queue and output stage. Quarantine chip 0 and start its resync. Send L1 IDs n (even)
       and n + 1 (odd), with the other chips sending both fragments. Once event n + 1 has
       left on uplink 1, let chip 0 relock and send its headers for n and n + 1.
     - The header for n rejoins the chip and is dropped while quarantined. The header for
       n + 1 is late (``FRAGMENTS_LATE`` of chip 0 + 1, its regions in
       ``REGIONS_DROPPED``), with no quarantine count. After ``up_ready[0]`` rises, uplink 0
       sends its events in L1 ID order, n last, with chip 0 quarantined in n.
     - with the rule table as the specification now orders it, the header for n + 1 is
       dropped while quarantined (``FRAGMENTS_QUARANTINED`` + 1), while the same header after
       n had been released would have been late
