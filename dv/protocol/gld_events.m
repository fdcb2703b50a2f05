-- Gilding-EVB event building protocol: messages between triggers, chips,
-- matcher, event table, writers, page allocator, health monitor and reader

const
  CHIPS: 2;
  ENTRIES: 2;
  TRIGGERS: 3;
  PAGES: 4;
  MAX_REGIONS: 2;
  LINK_DEPTH: 2;
  FAULTS: 1;
  FAULTY_CHIP: 0;
  GOOD_REGIONS: 1;

type
  chip_t: 0..CHIPS-1;
  entry_t: 0..ENTRIES-1;
  fill_t: 0..ENTRIES;
  trigger_t: 0..TRIGGERS-1;
  trigger_count_t: 0..TRIGGERS;
  tag_t: 0..TRIGGERS;
  offset_t: -TRIGGERS..TRIGGERS;
  l1_t: -TRIGGERS..2*TRIGGERS;
  page_t: 0..PAGES-1;
  page_count_t: 0..PAGES;
  region_t: 0..MAX_REGIONS;
  total_t: 0..TRIGGERS*MAX_REGIONS;
  slot_t: 0..LINK_DEPTH-1;
  depth_t: 0..LINK_DEPTH;
  fault_t: 0..FAULTS;
  potential_t: 0..TRIGGERS*100;

  chip_state_t: enum { WAITING, BOUND, DONE, SKIPPED, TIMED_OUT, QUARANTINED };
  health_t: enum { NORMAL, QUARANTINE, RELEARN };
  stage_t: enum { ASKED, ANSWER_BOUND, ANSWER_DROP };
  owner_t: enum { FREE, SPARE, CHAIN };

  entry_rec_t: record
    valid: boolean;
    l1: trigger_t;
    bcid: trigger_t;
    expired: boolean;
    chip: array [chip_t] of chip_state_t;
  end;

  -- one fragment between the parser and the writer
  fragment_t: record
    tag: tag_t;
    bcid: trigger_t;
    regions: region_t;
    truth: trigger_t;
    repeat: boolean;
    stage: stage_t;
    entry: entry_t;
    l1: trigger_t;
    truncate: boolean;
  end;

  writer_t: record
    open: boolean;
    entry: entry_t;
    l1: trigger_t;
    left: region_t;
    written: region_t;
    head: page_t;
    tail: page_t;
    truncate: boolean;
    spare: page_t;
  end;

  descriptor_t: record
    valid: boolean;
    l1: trigger_t;
    head: page_t;
    pages: region_t;
  end;

  reader_t: record
    busy: boolean;
    l1: trigger_t;
    next: array [chip_t] of page_t;
    left: array [chip_t] of region_t;
  end;

var
  -- triggers and table
  next_trigger: trigger_count_t;
  accepted: array [trigger_t] of boolean;
  rejected: array [trigger_t] of boolean;
  table: array [entry_t] of entry_rec_t;
  head: entry_t;
  fill: fill_t;

  -- chips and links
  pending: array [chip_t] of array [trigger_t] of boolean;
  chip_tag: array [chip_t] of array [trigger_t] of tag_t;
  counter: array [chip_t] of tag_t;
  link: array [chip_t] of array [slot_t] of fragment_t;
  link_fill: array [chip_t] of depth_t;
  faults: fault_t;

  -- health
  health: array [chip_t] of health_t;
  offset: array [chip_t] of offset_t;

  -- writers, pages, descriptors
  writer: array [chip_t] of writer_t;
  done_queue: array [chip_t] of descriptor_t;
  descriptor: array [entry_t] of array [chip_t] of descriptor_t;
  owner: array [page_t] of owner_t;
  next_page: array [page_t] of page_t;
  page_l1: array [page_t] of trigger_t;
  page_chip: array [page_t] of chip_t;

  -- reader and uplink
  reader: reader_t;
  sent_event: array [trigger_t] of boolean;
  last_event: -1..TRIGGERS-1;

  -- regions sent by a chip and not yet delivered, truncated or dropped
  unaccounted: array [chip_t] of total_t;

-- table helpers

function slot_of(i: fill_t): entry_t;
begin
  return (head + i) % ENTRIES;
end;

function find_entry(l1: l1_t): fill_t;
begin
  for i: 0..ENTRIES-1 do
    if i < fill & table[slot_of(i)].l1 = l1 then
      return i;
    end;
  end;
  return ENTRIES;
end;

-- with no entry open, every header is older than the head
function head_l1(): l1_t;
begin
  if fill = 0 then
    return next_trigger;
  end;
  return table[head].l1;
end;

function entry_complete(e: entry_t): boolean;
begin
  for c: chip_t do
    if table[e].chip[c] = WAITING | table[e].chip[c] = BOUND then
      return false;
    end;
  end;
  return true;
end;

-- link FIFO helpers

procedure pop_link(c: chip_t);
begin
  for i: slot_t do
    if i < LINK_DEPTH - 1 then
      link[c][i] := link[c][i + 1];
    end;
  end;
  undefine link[c][LINK_DEPTH - 1];
  link_fill[c] := link_fill[c] - 1;
end;

procedure push_link(c: chip_t; tag: tag_t; t: trigger_t; regions: region_t; repeat: boolean);
begin
  alias f: link[c][link_fill[c]] do
    f.repeat := repeat;
    f.tag := tag;
    f.bcid := t;
    f.truth := t;
    f.regions := regions;
    f.truncate := false;
  end;
  link_fill[c] := link_fill[c] + 1;
  unaccounted[c] := unaccounted[c] + regions;
end;

procedure drop_fragment(c: chip_t; i: slot_t);
begin
  link[c][i].stage := ANSWER_DROP;
  undefine link[c][i].entry;
  undefine link[c][i].l1;
end;

-- truncate order for a bound chip; ignored once the writer has queued done
procedure truncate_order(c: chip_t; e: entry_t);
begin
  if writer[c].open & writer[c].entry = e then
    writer[c].truncate := true;
  else
    for i: slot_t do
      if i < link_fill[c] then
        if link[c][i].stage = ANSWER_BOUND & link[c][i].entry = e then
          link[c][i].truncate := true;
        end;
      end;
    end;
  end;
end;

procedure quarantine(c: chip_t);
begin
  health[c] := QUARANTINE;
  undefine offset[c];
  for i: 0..ENTRIES-1 do
    if i < fill then
      alias s: table[slot_of(i)].chip[c] do
        if s = WAITING then
          s := QUARANTINED;
        elsif s = BOUND then
          truncate_order(c, slot_of(i));
        end;
      end;
    end;
  end;
end;

-- page ownership: every page is free, a writer's spare, or in exactly one chain

procedure count_chain(var refs: array [page_t] of 0..PAGES+1; start: page_t; pages: region_t);
var p: page_t;
begin
  p := start;
  for k: 1..MAX_REGIONS do
    if k <= pages then
      refs[p] := refs[p] + 1;
      if k < pages then
        p := next_page[p];
      end;
    end;
  end;
end;

function ownership_ok(): boolean;
var refs: array [page_t] of 0..PAGES+1;
begin
  for p: page_t do
    refs[p] := 0;
  end;
  for c: chip_t do
    if !isundefined(writer[c].spare) then
      if owner[writer[c].spare] != SPARE then return false; end;
      refs[writer[c].spare] := refs[writer[c].spare] + 1;
    end;
    if writer[c].open & writer[c].written > 0 then
      count_chain(refs, writer[c].head, writer[c].written);
    end;
    if done_queue[c].valid & done_queue[c].pages > 0 then
      count_chain(refs, done_queue[c].head, done_queue[c].pages);
    end;
    for e: entry_t do
      if descriptor[e][c].valid & descriptor[e][c].pages > 0 then
        count_chain(refs, descriptor[e][c].head, descriptor[e][c].pages);
      end;
    end;
    if reader.busy & reader.left[c] > 0 then
      count_chain(refs, reader.next[c], reader.left[c]);
    end;
  end;
  for p: page_t do
    if owner[p] = FREE & refs[p] != 0 then return false; end;
    if owner[p] != FREE & refs[p] != 1 then return false; end;
  end;
  return true;
end;

function quiescent(): boolean;
begin
  if next_trigger < TRIGGERS | fill > 0 | reader.busy then return false; end;
  for c: chip_t do
    if link_fill[c] > 0 | writer[c].open | done_queue[c].valid then return false; end;
    for t: trigger_t do
      if pending[c][t] then return false; end;
    end;
  end;
  return true;
end;

-- progress measure: every rule but the idle one lowers it, so together with
-- the deadlock check every run drains within a bounded number of steps
function potential(): potential_t;
var sum: potential_t;
begin
  sum := (TRIGGERS - next_trigger) * 30 + (FAULTS - faults) * 20;
  for e: entry_t do
    if table[e].valid then
      sum := sum + 2;
      if !table[e].expired then sum := sum + 1; end;
    end;
  end;
  if reader.busy then sum := sum + 1; end;
  for c: chip_t do
    for t: trigger_t do
      if pending[c][t] then sum := sum + 9; end;
    end;
    for i: slot_t do
      if i < link_fill[c] then
        sum := sum + 5;
        if link[c][i].stage = ASKED then sum := sum + 1; end;
      end;
    end;
    if writer[c].open then sum := sum + writer[c].left + 2; end;
    if done_queue[c].valid then sum := sum + 1; end;
    if health[c] = QUARANTINE then sum := sum + 2; end;
    if health[c] = RELEARN then sum := sum + 1; end;
  end;
  return sum;
end;

startstate
begin
  next_trigger := 0;
  head := 0;
  fill := 0;
  faults := 0;
  last_event := -1;
  for t: trigger_t do
    accepted[t] := false;
    rejected[t] := false;
    sent_event[t] := false;
  end;
  for e: entry_t do
    table[e].valid := false;
    undefine table[e].l1;
    undefine table[e].bcid;
    undefine table[e].expired;
    undefine table[e].chip;
  end;
  for c: chip_t do
    for t: trigger_t do
      pending[c][t] := false;
      undefine chip_tag[c][t];
    end;
    counter[c] := 0;
    undefine link[c];
    link_fill[c] := 0;
    health[c] := NORMAL;
    offset[c] := 0;
    undefine writer[c];
    writer[c].open := false;
    writer[c].spare := c;
    undefine done_queue[c];
    done_queue[c].valid := false;
    for e: entry_t do
      undefine descriptor[e][c];
      descriptor[e][c].valid := false;
    end;
    unaccounted[c] := 0;
  end;
  for p: page_t do
    if p < CHIPS then
      owner[p] := SPARE;
    else
      owner[p] := FREE;
    end;
    undefine next_page[p];
    undefine page_l1[p];
    undefine page_chip[p];
  end;
  undefine reader;
  reader.busy := false;
end;

-- L1 accept: allocate or reject; each chip takes the trigger or slips it
ruleset slip: boolean do
  rule "trigger"
    next_trigger < TRIGGERS & (!slip | faults < FAULTS)
  ==>
  var before: potential_t;
      t: trigger_t;
  begin
    before := potential();
    t := next_trigger;
    if fill < ENTRIES then
      alias n: table[slot_of(fill)] do
        n.valid := true;
        n.l1 := t;
        n.bcid := t;
        n.expired := false;
        for c: chip_t do
          if health[c] = NORMAL then
            n.chip[c] := WAITING;
          else
            n.chip[c] := QUARANTINED;
          end;
        end;
      end;
      fill := fill + 1;
      accepted[t] := true;
    else
      rejected[t] := true;
    end;
    for c: chip_t do
      if slip & c = FAULTY_CHIP then
        faults := faults + 1;
      else
        pending[c][t] := true;
        chip_tag[c][t] := counter[c];
        counter[c] := counter[c] + 1;
      end;
    end;
    next_trigger := next_trigger + 1;
    assert potential() < before "rule made no progress";
  end;
end;

function truly_late(c: chip_t; t: trigger_t): boolean;
var k: fill_t;
begin
  if t < head_l1() then return true; end;
  k := find_entry(t);
  return k < fill & table[slot_of(k)].chip[c] = TIMED_OUT;
end;

-- matcher: classify the oldest unclassified header of a chip
function first_stage(c: chip_t; s: stage_t): depth_t;
begin
  for i: slot_t do
    if i < link_fill[c] & link[c][i].stage = s then return i; end;
  end;
  return LINK_DEPTH;
end;

procedure classify(c: chip_t; i: slot_t);
var l1: l1_t;
    k: fill_t;
    e: entry_t;
    newer: fill_t;
begin
  alias f: link[c][i] do
    if health[c] = QUARANTINE then
      drop_fragment(c, i);
    elsif health[c] = RELEARN then
      -- BCID match against the trigger history sets the new offset
      assert f.bcid < next_trigger "history misses the header's trigger";
      offset[c] := f.tag - f.bcid;
      health[c] := NORMAL;
      drop_fragment(c, i);
    else
      l1 := f.tag - offset[c];
      assert l1 < next_trigger "tag extension ahead of newest trigger";
      k := find_entry(l1);
      if k < fill then
        e := slot_of(k);
      end;
      if k < fill & table[e].chip[c] = QUARANTINED then
        drop_fragment(c, i);
      elsif l1 < head_l1() | (k < fill & table[e].chip[c] = TIMED_OUT) then
        assert l1 != f.truth | truly_late(c, f.truth) "late for a fragment that is on time";
        drop_fragment(c, i);
      elsif k >= fill then
        assert rejected[l1] "unmatched header for an accepted trigger";
        drop_fragment(c, i);
      elsif table[e].chip[c] != WAITING then
        -- duplicate: a health error
        assert l1 != f.truth | f.repeat "duplicate without a repeated header";
        drop_fragment(c, i);
      elsif f.bcid != table[e].bcid then
        assert l1 != f.truth "desync on a correctly tagged header";
        newer := k + 1;
        drop_fragment(c, i);
        if newer < fill & table[slot_of(newer)].bcid = f.bcid then
          quarantine(c);
        end;
      else
        assert l1 = f.truth "bind to the wrong trigger";
        f.stage := ASKED;
        f.entry := e;
        f.l1 := l1;
      end;
    end;
  end;
end;

-- chip sends the fragment of its oldest pending trigger, in one of three ways
function oldest_pending(c: chip_t): trigger_count_t;
begin
  for t: trigger_t do
    if pending[c][t] then return t; end;
  end;
  return TRIGGERS;
end;

ruleset c: chip_t; regions: region_t do
  rule "chip sends fragment"
    oldest_pending(c) < TRIGGERS & link_fill[c] < LINK_DEPTH
    & (c = FAULTY_CHIP | regions = GOOD_REGIONS)
  ==>
  var before: potential_t;
      t: trigger_t;
  begin
    before := potential();
    t := oldest_pending(c);
    push_link(c, chip_tag[c][t], t, regions, false);
    classify(c, link_fill[c] - 1);
    pending[c][t] := false;
    undefine chip_tag[c][t];
    assert potential() < before "rule made no progress";
  end;
end;

-- a bit error repeats the header: the first copy is closed by the second
ruleset c: chip_t; second: 0..1 do
  rule "chip sends duplicate header"
    c = FAULTY_CHIP & oldest_pending(c) < TRIGGERS & link_fill[c] = 0 & faults < FAULTS
  ==>
  var before: potential_t;
      t: trigger_t;
      first: region_t;
  begin
    before := potential();
    first := 1;
    t := oldest_pending(c);
    push_link(c, chip_tag[c][t], t, first, false);
    classify(c, link_fill[c] - 1);
    push_link(c, chip_tag[c][t], t, second, true);
    classify(c, link_fill[c] - 1);
    pending[c][t] := false;
    undefine chip_tag[c][t];
    faults := faults + 1;
    assert potential() < before "rule made no progress";
  end;
end;

ruleset c: chip_t do
  rule "chip is silent for one trigger"
    c = FAULTY_CHIP & oldest_pending(c) < TRIGGERS & faults < FAULTS
  ==>
  var before: potential_t;
      t: trigger_t;
  begin
    before := potential();
    t := oldest_pending(c);
    pending[c][t] := false;
    undefine chip_tag[c][t];
    faults := faults + 1;
    assert potential() < before "rule made no progress";
  end;
end;

-- table: merged answer to a bind request
ruleset c: chip_t do
  rule "table answers bind"
    first_stage(c, ASKED) < LINK_DEPTH
  ==>
  var before: potential_t;
      i: slot_t;
      e: entry_t;
  begin
    before := potential();
    i := first_stage(c, ASKED);
    alias f: link[c][i] do
      e := f.entry;

      -- the request carries its L1 ID because the slot can be released meanwhile
      if !table[e].valid | table[e].l1 != f.l1 then
        assert truly_late(c, f.l1) "late answer for a fragment on time";
        drop_fragment(c, i);
      elsif table[e].chip[c] = WAITING then
        table[e].chip[c] := BOUND;
        f.stage := ANSWER_BOUND;
        for j: 0..ENTRIES-1 do
          if j < fill & table[slot_of(j)].l1 < f.l1 & table[slot_of(j)].chip[c] = WAITING then
            table[slot_of(j)].chip[c] := SKIPPED;
          end;
        end;
      else
        drop_fragment(c, i);
      end;
    end;
    assert potential() < before "rule made no progress";
  end;
end;

-- deadline of the oldest entry that has not expired
function next_deadline(): fill_t;
begin
  for i: 0..ENTRIES-1 do
    if i < fill & !table[slot_of(i)].expired then return i; end;
  end;
  return ENTRIES;
end;

-- an entry with no chip waiting or bound ignores its deadline
rule "deadline"
  next_deadline() < fill & !entry_complete(slot_of(next_deadline()))
==>
var before: potential_t;
    e: entry_t;
    found: boolean;
begin
  before := potential();
  found := false;
  for i: 0..ENTRIES-1 do
    if !found & i < fill & !table[slot_of(i)].expired then
      e := slot_of(i);
      found := true;
    end;
  end;
  table[e].expired := true;
  for c: chip_t do
    if table[e].chip[c] = WAITING then
      table[e].chip[c] := TIMED_OUT;
    elsif table[e].chip[c] = BOUND then
      truncate_order(c, e);
    end;
  end;
  assert potential() < before "rule made no progress";
end;

-- health: forced quarantine, resync and relock
ruleset c: chip_t do
  rule "software forces quarantine"
    c = FAULTY_CHIP & health[c] = NORMAL & faults < FAULTS
  ==>
  var before: potential_t;
  begin
    before := potential();
    faults := faults + 1;
    quarantine(c);
    assert potential() < before "rule made no progress";
  end;

  rule "resync and relock"
    health[c] = QUARANTINE
  ==>
  var before: potential_t;
  begin
    before := potential();
    health[c] := RELEARN;
    assert potential() < before "rule made no progress";
  end;
end;

-- page allocator: the lowest free page refills a writer's spare
procedure refill_spare(c: chip_t);
var found: boolean;
begin
  found := false;
  if isundefined(writer[c].spare) then
    for p: page_t do
      if !found & owner[p] = FREE then
        owner[p] := SPARE;
        writer[c].spare := p;
        found := true;
      end;
    end;
  end;
end;

-- writer: each step takes a fragment, writes at most one record and closes
-- the fragment once it is finished or truncated
procedure write_record(c: chip_t);
var p: page_t;
begin
  alias w: writer[c] do
    -- a denied request leaves no spare, which truncates the fragment
    if isundefined(w.spare) then
      w.truncate := true;
    else
      p := w.spare;
      undefine w.spare;
      owner[p] := CHAIN;
      page_l1[p] := w.l1;
      page_chip[p] := c;
      if w.written = 0 then
        w.head := p;
      else
        next_page[w.tail] := p;
      end;
      w.tail := p;
      w.written := w.written + 1;
      w.left := w.left - 1;
      refill_spare(c);
    end;
  end;
end;

procedure close_fragment(c: chip_t);
begin
  alias w: writer[c] do
    unaccounted[c] := unaccounted[c] - w.left;
    done_queue[c].valid := true;
    done_queue[c].l1 := w.l1;
    done_queue[c].pages := w.written;
    if w.written > 0 then
      done_queue[c].head := w.head;
    else
      undefine done_queue[c].head;
    end;
    w.open := false;
    undefine w.entry;
    undefine w.l1;
    undefine w.left;
    undefine w.written;
    undefine w.head;
    undefine w.tail;
    undefine w.truncate;
  end;
end;

ruleset c: chip_t do
  rule "writer step"
    !done_queue[c].valid
    & (writer[c].open | link_fill[c] > 0 & link[c][0].stage != ASKED)
  ==>
  var before: potential_t;
  begin
    before := potential();
    if !writer[c].open then
      refill_spare(c);
      alias f: link[c][0] do
        if f.stage = ANSWER_DROP then
          unaccounted[c] := unaccounted[c] - f.regions;
        else
          writer[c].open := true;
          writer[c].entry := f.entry;
          writer[c].l1 := f.l1;
          writer[c].left := f.regions;
          writer[c].written := 0;
          writer[c].truncate := f.truncate;
        end;
      end;
      pop_link(c);
    end;

    -- the chain starts with the first record, so an empty fragment owns no page
    if writer[c].open then
      if !writer[c].truncate & writer[c].left > 0 then
        write_record(c);
      end;
      if writer[c].left = 0 | writer[c].truncate then
        close_fragment(c);
      end;
    end;
    assert potential() < before "rule made no progress";
  end;

  rule "descriptor write and table done"
    done_queue[c].valid
  ==>
  var before: potential_t;
      k: fill_t;
      e: entry_t;
  begin
    before := potential();
    k := find_entry(done_queue[c].l1);
    assert k < fill "done for an entry that is not open";
    e := slot_of(k);
    assert table[e].chip[c] = BOUND "done for a chip that is not bound";
    descriptor[e][c] := done_queue[c];
    table[e].chip[c] := DONE;
    undefine done_queue[c];
    done_queue[c].valid := false;
    assert potential() < before "rule made no progress";
  end;
end;


-- release of the complete head entry; the slot is free after the descriptor read
rule "release head entry"
  fill > 0 & !reader.busy & entry_complete(head)
==>
var before: potential_t;
begin
  before := potential();
  reader.busy := true;
  reader.l1 := table[head].l1;
  for c: chip_t do
    if table[head].chip[c] = DONE then
      alias d: descriptor[head][c] do
        assert d.valid & d.l1 = table[head].l1 "stale descriptor";
        reader.left[c] := d.pages;
        if d.pages > 0 then
          reader.next[c] := d.head;
        else
          undefine reader.next[c];
        end;
      end;
    else
      reader.left[c] := 0;
      undefine reader.next[c];
    end;
    undefine descriptor[head][c];
    descriptor[head][c].valid := false;
  end;
  table[head].valid := false;
  undefine table[head].l1;
  undefine table[head].bcid;
  undefine table[head].expired;
  undefine table[head].chip;
  head := (head + 1) % ENTRIES;
  fill := fill - 1;
  assert potential() < before "rule made no progress";
end;

rule "reader walks chains and sends event"
  reader.busy
==>
var before: potential_t;
    p: page_t;
begin
  before := potential();
  for c: chip_t do
    for k: 1..MAX_REGIONS do
      if reader.left[c] > 0 then
        p := reader.next[c];
        assert owner[p] = CHAIN "reader on a page outside a chain";
        assert page_l1[p] = reader.l1 & page_chip[p] = c "region in the wrong event";
        unaccounted[c] := unaccounted[c] - 1;
        reader.left[c] := reader.left[c] - 1;
        if reader.left[c] > 0 then
          reader.next[c] := next_page[p];
        end;
        owner[p] := FREE;
        undefine next_page[p];
        undefine page_l1[p];
        undefine page_chip[p];
      end;
    end;
  end;
  assert accepted[reader.l1] & !sent_event[reader.l1] "event sent twice";
  assert reader.l1 > last_event "event out of L1 ID order";
  sent_event[reader.l1] := true;
  last_event := reader.l1;
  undefine reader;
  reader.busy := false;
  assert potential() < before "rule made no progress";
end;

rule "idle after the last event"
  quiescent()
==>
begin
end;

invariant "page ownership"
  ownership_ok();

invariant "one event per accepted trigger and regions accounted"
  quiescent() ->
    (forall t: trigger_t do accepted[t] = sent_event[t] end
     & forall c: chip_t do unaccounted[c] = 0 end
     & forall p: page_t do owner[p] != CHAIN end);

invariant "no chip waited for while quarantined"
  forall c: chip_t do
    health[c] = NORMAL | forall e: entry_t do !table[e].valid | table[e].chip[c] != WAITING end
  end;

