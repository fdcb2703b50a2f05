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
  in L1 ID order. An event counts as sent only once the receiver has its last word, so a
  packet cut by a disable counts as discarded on its own uplink.
* Slots are freed from the ring head in L1 ID order, and only once released. No descriptor
  is read after its entry was released, so none is read from a slot that a newer entry may
  already hold.
* A header whose entry has been released is late, whether its slot is still held behind an
  entry of the other uplink or already free. More generally, a header for an accepted trigger
  gets the outcome that its own entry gives it (late once released, otherwise from the chip's
  state in the entry and the BCID), so the outcome never depends on how far the other uplink
  lags.
* ``COMMIT_PENDING`` stays set while an event of the old epoch is unreleased in the table,
  with either scheduler or in either output stage, so no epoch bank is loaded under an event
  that still needs it.
* A commit is taken at an allocation, or at once when no entry is open. A rejected accept
  takes none, so the epoch moves with old entries still open only when the new epoch has an
  entry of its own, and a requested commit never waits once no entry is open.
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
event of the old epoch is left on either uplink. An accept that finds the ring full is
rejected and leaves the commit waiting. An entry takes its uplink from its epoch's map when it is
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

Both models use two chips, chip 0 faulty and chip 1 well behaved, two triggers, four pages
(one spare per writer and two free), one region per page, and one readback in the message
model. The sizes as written in the models are a ring of two entries, up to two regions from
chip 0 and one from chip 1, two special steps and one chip fault, and a start with either
map. ``run_models.sh`` checks five runs, each with its own constants and time limit:

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Run
     - Constants and what they mean
     - Covers
   * - ``gld_events``
     - ``FAULTS=0 MAX_REGIONS=1``. Two uplinks, two special steps from stalls and software
       actions, no chip fault, chip 0 sends 0 or 1 region
     - stalls, disables, commits in traffic, monitoring moves, open questions (a) and (c)
   * - ``gld_events_faults``
     - ``SPECIALS=1 UPLINK_ACTIONS=0``. One chip fault, no stall or software action, either
       map from the start
     - bind and quarantine races with one and with two uplinks, counterexample 3
   * - ``gld_events_full``
     - ``ENTRIES=1 FAULTS=0 MAX_REGIONS=1``. A ring of one entry, so the second trigger is
       rejected unless the first has left, two special steps, no chip fault
     - rejected accepts while a commit waits, slot reuse, open question (b)
   * - ``gld_bind_pipeline``
     - ``GOOD_REGIONS=0 MAX_REGIONS=1 FIFO_DEPTH=1``. Two uplinks, backpressure and one
       software action, no chip fault, chip 0 sends 0 or 1 region and chip 1 empty fragments,
       and a chip's next header waits until its writer has taken the previous fragment
     - cycle timing of release, walk, output and commit with two uplinks
   * - ``gld_bind_pipeline_faults``
     - ``FAULTS=1 UPLINK_ACTIONS=0 GOOD_REGIONS=0 MAX_REGIONS=1``. One chip fault, no
       backpressure or software action, either map from the start
     - the bind pipeline's races with chip faults, with one and with two uplinks

Every run starts with either map, and the runs that start with the reset map and commit
nothing check the block as it works with one uplink.

The message runs were measured by ``make model``, which checks one run at a time on six cores
of the shared eight-core machine. The script set no thread count then, so the verifier ran eight
threads, one for each hardware thread of the machine, which rumur reads when it generates the
verifier and which the core mask does not change. The cycle runs were measured afterwards by
the same script with ``run_models.sh gld_bind_pipeline gld_bind_pipeline_faults``, after the
cut to ``FIFO_DEPTH=1``, because the first ``make model`` stopped ``gld_bind_pipeline`` at the limit
it had then (300 s without that cut). Beside each of them ran the deliberate test bugs below,
one at a time, and other work on the machine, which kept the load average between 50 and 70
during the message runs and between 20 and 40 during the cycle runs. At that load the verifiers
explored about 10,000 states a second in the message model and 1,500 to 3,000 in the cycle
model, several times slower than on a quiet machine. Each limit in ``run_models.sh`` is about
one and a half times the check time below. The limits add up to 1,720 s, just under 30
minutes, and the five compile steps come on top of that. After these runs the cycle model's
bind answer got an index variable of its own, so that it builds with a ring of one entry. This
changes nothing at the sizes above, and the runs without a limit below reached the same state
counts.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - States
     - Check time
     - Limit
   * - ``gld_events``
     - 3,377,720
     - 348 s
     - 520 s
   * - ``gld_events_faults``
     - 843,784
     - 88 s
     - 150 s
   * - ``gld_events_full``
     - 1,102,361
     - 101 s
     - 150 s
   * - ``gld_bind_pipeline``
     - 371,302
     - 248 s
     - 380 s
   * - ``gld_bind_pipeline_faults``
     - 773,062
     - 344 s
     - 520 s

``make model`` now passes ``JOBS`` to rumur as the verifier's thread count. We ran ``make model
JOBS=1`` end to end on ``1e23373`` (the models and RTL of ``8255e68``, with that thread count
added) under ``taskset -c 2-7``, beside ``make targets JOBS=2`` and other work that kept the load
average between 35 and 58 after the first minutes. It failed with exit status 2, because all five runs reached their
limits. The step took 2,494 s of wall clock (1,720 s of checks, the rest in the five compile
steps) and 526 processor seconds, so it had about a fifth of a core over its length.

We then ran the five verifiers of that step one after the other without a time limit, under the
same mask and at a load average between 20 and 45, to tell a limit from a fault in a model.
Each ended with no error found, at the state count of the table above. The states at the limit
are from the last progress line, which the verifier prints every 10,000 states.

.. list-table::
   :header-rows: 1
   :widths: 28 12 18 18 12 12

   * - Run
     - Limit
     - States at the limit
     - States without a limit
     - Wall time
     - Processor time
   * - ``gld_events``
     - 520 s
     - 1,070,000
     - 3,377,720
     - 612 s
     - 251 s
   * - ``gld_events_faults``
     - 150 s
     - 580,000
     - 843,784
     - 211 s
     - 56 s
   * - ``gld_events_full``
     - 150 s
     - 720,000
     - 1,102,361
     - 227 s
     - 61 s
   * - ``gld_bind_pipeline``
     - 380 s
     - 140,000
     - 371,302
     - 990 s
     - 262 s
   * - ``gld_bind_pipeline_faults``
     - 520 s
     - 240,000
     - 773,062
     - 1,633 s
     - 598 s

With one thread, ``gld_bind_pipeline_faults`` took 598 processor seconds against its limit of
520 s, so it would pass on one core only if an idle machine ran it at least 15% faster than
this loaded one. The other four need between 37% and 69% of a core over their limits, more than
the load left them. The limits are wall-clock
times set from runs with eight threads, so they hold only with several threads on a lightly
loaded machine. We have not raised a limit or cut a size for this.

With six threads the step passes. ``make model JOBS=6`` on ``d04a502`` (the same models) under
``taskset -c 2-7``, beside two test jobs of other work at a load average of about 16, ended with
exit status 0 after 1,009 s of wall clock, 672 s of them in the checks. Every run found no
error at the state count of the first table, within its limit:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - States
     - Time
     - Limit
   * - ``gld_events``
     - 3,377,720
     - 46 s
     - 520 s
   * - ``gld_events_faults``
     - 843,784
     - 11 s
     - 150 s
   * - ``gld_events_full``
     - 1,102,361
     - 26 s
     - 150 s
   * - ``gld_bind_pipeline``
     - 371,302
     - 212 s
     - 380 s
   * - ``gld_bind_pipeline_faults``
     - 773,062
     - 377 s
     - 520 s

The step is therefore not fit for one core, and the limits hold with six threads beside light
load. It was not measured with two threads or on an idle machine.

Before we cut the sizes, the two-uplink message run with chip faults and stalls together
(the model as written) took 17,234,288 states and 1,580 s alone at a load average between 50
and 75, and the two-uplink cycle run with two regions from each chip had taken 2,061,821
states in 2,479 s, so neither fits a limit that keeps ``make model`` under 30 minutes on this
machine.

What the models leave out
-------------------------

* Larger sizes. The message model at three entries and four triggers ran past 100 million
  states with one uplink, and the cycle model at three triggers past 4 million in 15 minutes.
  With two triggers and two entries the ring never fills, so rejects and slot reuse are
  checked only in ``gld_events_full``, with a ring of one entry and without chip faults. The
  third trigger of the former single-uplink message run (7,553,900 states), which reused a
  slot with a chip fault in the run, is no longer checked. The cycle model never rejects a
  trigger.
* Chip faults together with stalls or software actions. No run has both, so a slipped or
  silent chip whose entry waits behind a complete entry of a stalled uplink is not checked
  any more. Test bug M7 (the deadline compared only at the ring head) needs exactly that
  case, so we expect it to pass the present runs (we have not run it again). The deadline
  itself is still a free step of the message model and an input of the cycle model in every
  run.
* Multi-page chains in the two-uplink message run and in the cycle model. With
  ``MAX_REGIONS=1`` every chain there is one page long, and with ``GOOD_REGIONS=0`` only chip
  0's writer takes pages in the cycle model, so the page grant round robin and a walker's step
  from page to page are checked only in ``gld_events_faults``, where chip 0 sends up to two
  regions. Test bug "pages" (a page freed on an edge granted on the same edge) was caught in
  the cycle model with two regions from each chip and has not been run at these sizes.
* In the two-uplink cycle run a stall cycle or a software action never coincides with a
  trigger, a header, a deadline or a quarantine, and software acts once per run. With
  ``FIFO_DEPTH=1`` there, a chip never has two fragments between the header and its writer,
  so two headers of one chip are never in the matcher and table stages together.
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
* Monitoring in the cycle model.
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
   three triggers found it after 1,237,463 states, and the model before the cuts found it again
   as test bug M13 below (M18 at the present sizes). Software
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

Settling the open questions of the two-uplink models gave no new counterexample. The present
runs pass with the three new checks below, and each check caught its deliberate test bug
(M14 to M18 and C7 to C11). C8 needed the cycle model with a ring of one entry, which no run
in ``make model`` has, so in the cycle model a rejected accept is checked only by this test
bug.

* A commit waits for an open entry only, and the epoch moves only at an allocation or with
  no entry open, so a rejected accept takes no commit (question (b)).
* An event counts as sent only once it has been received whole (question (c)). A packet cut
  by a disable is then counted discarded on its own uplink by the checks that were already
  there.
* A header for an accepted trigger gets the outcome of its own entry, whatever the ring head
  is. This is the check that the outcome no longer depends on the other uplink's lag.

Question (a) was already checked by the invariant on ``COMMIT_PENDING``, which now also
caught its test bug in the cycle model (C7), not only in the message model (M9 and M14).
Reading the specification against the models gave three points of wording, listed as rules
12, 13 and 17 below.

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
its two-uplink run had before the cuts described above, and none has been run again at the
present sizes. The last column gives the states explored until the checker stopped.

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

The third table lists the deliberate test bugs for the checks of the open questions and of the
quarantine rule. Each was applied to a copy of the present model and run with the constants in
the second column.

.. list-table::
   :header-rows: 1
   :widths: 8 22 34 24 12

   * - Case
     - Constants
     - Test bug
     - Caught by
     - States
   * - M14
     - as ``gld_events_full``
     - ``COMMIT_PENDING`` ignores uplink 1's output stage
     - commit pending while an event of the old epoch is left
     - 196,932
   * - M15
     - as ``gld_events_full``
     - a rejected accept takes a requested commit
     - epoch moved only at an allocation or with no entry open
     - 159
   * - M16
     - as ``gld_events_full``
     - a commit is taken only at an allocation
     - pending commit waits only for an open entry
     - 9
   * - M17
     - as ``gld_events_full``
     - a packet cut by a disable is counted sent
     - event counted sent only when received whole
     - 41,104
   * - M18
     - as ``gld_events_faults``
     - rule 1 tests the quarantine mark also in a released entry, which keeps its chip states
     - header outcome depends on the ring head
     - 191,028
   * - C7
     - ``GOOD_REGIONS=0 MAX_REGIONS=1``
     - ``COMMIT_PENDING`` ignores uplink 1's scheduler and output stage (C5 again)
     - commit pending while an event of the old epoch is left
     - 240,823
   * - C10
     - ``GOOD_REGIONS=0 MAX_REGIONS=1``
     - a packet cut by a disable is counted sent
     - event counted sent only when received whole
     - 6,463
   * - C11
     - as ``gld_bind_pipeline_faults``
     - rule 1 tests the quarantine mark also in a released entry, which keeps its chip states
     - header outcome depends on the ring head
     - 57,576
   * - C9
     - ``ENTRIES=1 GOOD_REGIONS=0 MAX_REGIONS=1``
     - a commit is taken only at an allocation
     - pending commit waits only for an open entry
     - 4
   * - C8
     - ``ENTRIES=1 GOOD_REGIONS=0 MAX_REGIONS=1``
     - a rejected accept takes a requested commit
     - epoch moved only at an allocation or with no entry open
     - 292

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
    The specification ("Configuration and epochs") says that the bit clears "when the last
    event of the previous epoch has been sent or discarded on its uplink". We read "last" as
    the last to leave, not the newest, and the models check that reading. The sentence should
    say so.
13. A commit is taken at the next allocation, or at once when no entry is open, and a released
    entry is not open. A rejected accept does not take it. With the ring full of entries for a
    stalled uplink, the commit therefore waits until that uplink is disabled and its entries
    drain, and the next accept after that is in the new epoch. This is what the specification
    describes for a stalled uplink ("a pending commit is taken at the next accept" once the
    disabled uplink has drained) and what the architecture's register section says ("at its
    next allocation"). The sentence in "Configuration and epochs" ("at its next L1 accept")
    should say allocation, because a rejected trigger is also an L1 accept there. Since an
    accept after the commit write belongs to the new epoch whichever way, the two readings
    differ only in when ``STATUS.EPOCH`` toggles.
14. The deadline is compared at each release pointer, and the oldest entry that still waits for
    a chip times out even while an older complete entry waits for a stalled uplink (already
    stated for the release pointers).
15. A packet under way when its uplink is disabled counts in that uplink's
    ``EVENTS_DISCARDED``, not in ``EVENTS_SENT``, even when some of its words have left, so
    every accepted trigger gives exactly one event or one discard. The specification states
    this in "Enabling and disabling an uplink".
16. A readback under way when its uplink is disabled is lost and not counted, as the
    specification now says in "Enabling and disabling an uplink". While the uplink named by
    ``MONITOR`` is disabled, the models start no monitoring packet, so readbacks wait (and
    overflow in the RTL) until software moves ``MONITOR`` or enables the uplink again.
17. A header for a rejected trigger is unmatched while its L1 ID is not older than the head,
    and late once it is. With two uplinks the head can be an old entry that waits for a
    stalled uplink, so whether such a header counts in ``FRAGMENTS_UNMATCHED`` or in
    ``FRAGMENTS_LATE`` depends on the other uplink, as the rule table says. Both drop the
    fragment with no health error, and a testbench must accept either count. The models check
    the independence of the outcome only for headers of accepted triggers.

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
     - with the rule table as the specification ordered it before rule 1 was limited to
       unreleased entries, the header for n + 1 is dropped while quarantined (``FRAGMENTS_QUARANTINED`` + 1), while the same header after
       n had been released would have been late

The checks added for the open questions and for the quarantine rule found no counterexample,
so they add no case of their own. Two points they pin down are worth a check at the ports: that
``STATUS.EPOCH`` does not toggle while accepts are rejected with a commit pending, and that a
packet cut by a disable counts in ``EVENTS_DISCARDED`` and not in ``EVENTS_SENT``. The test
list has tests named for a stalled uplink with rejects, for a disable after a stall and for a
disable inside a packet. We have not read or run them for this document, so whether they check
these two points is open.
