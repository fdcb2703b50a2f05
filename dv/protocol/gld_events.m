-- Gilding-EVB event building protocol: messages between triggers, chips,
-- matcher, event table, writers, page allocator, health monitor, the two
-- uplink schedulers and software

const
  CHIPS: 2;
  ENTRIES: 2;
  TRIGGERS: 2;
  PAGES: 4;
  MAX_REGIONS: 2;
  LINK_DEPTH: 2;
  FAULTS: 1;
  FAULTY_CHIP: 0;
  GOOD_REGIONS: 1;
  UPLINKS: 2;
  READBACKS: 1;
  SPECIALS: 2;
  UPLINK_ACTIONS: 1;
  EVEN_START: 1;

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
  uplink_t: 0..UPLINKS-1;
  epoch_t: 0..1;
  readback_t: 0..READBACKS-1;
  readback_count_t: 0..READBACKS;
  special_t: 0..SPECIALS;

  chip_state_t: enum { WAITING, BOUND, DONE, SKIPPED, TIMED_OUT, QUARANTINED };
  health_t: enum { NORMAL, QUARANTINE, RELEARN };
  stage_t: enum { ASKED, ANSWER_BOUND, ANSWER_DROP };
  owner_t: enum { FREE, SPARE, CHAIN };

  -- UPLINK_MAP values: 0x0000 (reset), 0xAAAA (even) and 0xFFFF
  map_t: enum { MAP_SINGLE, MAP_EVEN, MAP_ALL };
  commit_t: enum { COMMIT_IDLE, COMMIT_REQUESTED, COMMIT_TAKEN };
  packet_t: enum { EVENT_PACKET, READBACK_PACKET };
  outcome_t: enum { NO_EVENT, SENT, DISCARDED };
  readback_outcome_t: enum { QUEUED, READBACK_SENT, READBACK_DROPPED };
  class_t: enum { DROP_QUARANTINED, LATE, UNMATCHED, DUPLICATE, DESYNC, BIND };

  entry_rec_t: record
    valid: boolean;
    l1: trigger_t;
    bcid: trigger_t;
    expired: boolean;
    epoch: epoch_t;
    uplink: uplink_t;
    released: boolean;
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

  -- the packet under way in an uplink's output stage
  output_t: record
    busy: boolean;
    kind: packet_t;
    l1: trigger_t;
    epoch: epoch_t;
    readback: readback_t;
  end;

var
  -- triggers and table
  next_trigger: trigger_count_t;
  accepted: array [trigger_t] of boolean;
  rejected: array [trigger_t] of boolean;
  table: array [entry_t] of entry_rec_t;
  head: entry_t;
  fill: fill_t;

  -- configuration epochs
  epoch: epoch_t;
  bank: array [epoch_t] of map_t;
  commit: commit_t;
  commit_epoch: epoch_t;
  written_map: map_t;

  -- chips and links
  pending: array [chip_t] of array [trigger_t] of boolean;
  chip_tag: array [chip_t] of array [trigger_t] of tag_t;
  counter: array [chip_t] of tag_t;
  link: array [chip_t] of array [slot_t] of fragment_t;
  link_fill: array [chip_t] of depth_t;
  faults: fault_t;

  -- a run has at most two chip faults, stalls or software actions, and at most
  -- one chip fault
  specials: special_t;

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

  -- uplinks
  output: array [uplink_t] of output_t;
  enabled: array [uplink_t] of boolean;
  stalled: array [uplink_t] of boolean;
  monitor: uplink_t;
  readbacks_started: readback_count_t;

  -- what the uplinks delivered, for the checks
  expected_uplink: array [trigger_t] of uplink_t;
  accept_map: array [trigger_t] of map_t;
  outcome: array [trigger_t] of outcome_t;
  delivered: array [trigger_t] of boolean;
  last_event: array [uplink_t] of -1..TRIGGERS-1;
  last_freed: -1..TRIGGERS-1;
  readback_outcome: array [readback_t] of readback_outcome_t;

  -- regions sent by a chip and not yet delivered, truncated or dropped
  unaccounted: array [chip_t] of total_t;

function uplink_of(m: map_t; l1: trigger_t): uplink_t;
begin
  switch m
  case MAP_SINGLE: return 0;
  case MAP_EVEN: return l1 % 2;
  else return 1;
  end;
end;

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

-- the oldest allocated entry; with none, every header is older than the head
function head_l1(): l1_t;
begin
  if fill = 0 then
    return next_trigger;
  end;
  return table[head].l1;
end;

-- an accepted trigger whose entry has been released, freed or not
function released_ghost(t: trigger_t): boolean;
var k: fill_t;
begin
  if !accepted[t] then return false; end;
  if t < head_l1() then return true; end;
  k := find_entry(t);
  return k < fill & table[slot_of(k)].released;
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

function open_entries(): fill_t;
var n: fill_t;
begin
  n := 0;
  for i: 0..ENTRIES-1 do
    if i < fill & !table[slot_of(i)].released then n := n + 1; end;
  end;
  return n;
end;

-- release pointer: the oldest unreleased entry of the uplink
function pointer(u: uplink_t): fill_t;
begin
  for i: 0..ENTRIES-1 do
    if i < fill & !table[slot_of(i)].released & table[slot_of(i)].uplink = u then
      return i;
    end;
  end;
  return ENTRIES;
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
    if i < fill & !table[slot_of(i)].released then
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
  end;
  for p: page_t do
    if owner[p] = FREE & refs[p] != 0 then return false; end;
    if owner[p] != FREE & refs[p] != 1 then return false; end;
  end;
  return true;
end;

-- an event of the epoch is still in the table or with a scheduler
function epoch_busy(e: epoch_t): boolean;
begin
  for i: 0..ENTRIES-1 do
    if i < fill & !table[slot_of(i)].released & table[slot_of(i)].epoch = e then
      return true;
    end;
  end;
  for u: uplink_t do
    if output[u].busy & output[u].kind = EVENT_PACKET then
      if output[u].epoch = e then return true; end;
    end;
  end;
  return false;
end;

function commit_pending(): boolean;
begin
  return commit != COMMIT_IDLE;
end;

-- the work that rules other than software's can still do
function chips_idle(): boolean;
begin
  for c: chip_t do
    if link_fill[c] > 0 | writer[c].open | done_queue[c].valid | health[c] = QUARANTINE then
      return false;
    end;
    for t: trigger_t do
      if pending[c][t] then return false; end;
    end;
  end;
  return true;
end;

function readbacks_left(): boolean;
begin
  return readbacks_started < READBACKS;
end;

-- nothing is left but the work of uplink u, which its stall holds up
function only_work_for(u: uplink_t): boolean;
var e: entry_t;
begin
  if next_trigger < TRIGGERS | !chips_idle() then return false; end;
  for i: 0..ENTRIES-1 do
    if i < fill then
      e := slot_of(i);
      if !table[e].released then
        if table[e].uplink != u then return false; end;
        if !entry_complete(e) & !table[e].expired then return false; end;
      end;
    end;
  end;
  for v: uplink_t do
    if v != u then
      if output[v].busy then return false; end;
      if readbacks_left() & monitor = v & enabled[v] then return false; end;
    end;
  end;
  return true;
end;

function quiescent(): boolean;
begin
  if next_trigger < TRIGGERS | fill > 0 | commit_pending() | !chips_idle() then return false; end;
  for u: uplink_t do
    if output[u].busy then return false; end;
  end;
  return !readbacks_left() | !enabled[monitor];
end;

-- progress measure: every rule but the idle one lowers it, so together with
-- the deadlock check every run drains within a bounded number of steps
function potential(): potential_t;
var sum: potential_t;
begin
  sum := (TRIGGERS - next_trigger) * 30 + (SPECIALS - specials) * 20
         + (READBACKS - readbacks_started) * 2;
  for e: entry_t do
    if table[e].valid then
      sum := sum + 2;
      if !table[e].released then
        sum := sum + 3;
        if !table[e].expired then sum := sum + 1; end;
      end;
    end;
  end;
  for u: uplink_t do
    if output[u].busy then sum := sum + 1; end;
    if stalled[u] then sum := sum + 1; end;
  end;
  if commit = COMMIT_REQUESTED then sum := sum + 2; end;
  if commit = COMMIT_TAKEN then sum := sum + 1; end;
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

-- epoch commit and slot release

procedure take_commit();
begin
  commit_epoch := epoch;
  epoch := 1 - epoch;
  commit := COMMIT_TAKEN;
end;

procedure free_head();
begin
  assert table[head].released "slot freed before its release";
  assert table[head].l1 > last_freed "slots freed out of order";
  last_freed := table[head].l1;
  undefine table[head];
  table[head].valid := false;
  head := (head + 1) % ENTRIES;
  fill := fill - 1;
end;

-- slots leave the ring head once released, and a commit is taken at once
-- while no entry is open
procedure settle();
begin
  for i: 0..ENTRIES-1 do
    if fill > 0 then
      if table[head].released then
        free_head();
      end;
    end;
  end;
  if commit = COMMIT_REQUESTED & open_entries() = 0 then
    take_commit();
  end;
  if commit = COMMIT_TAKEN then
    if !epoch_busy(commit_epoch) then
      commit := COMMIT_IDLE;
      undefine commit_epoch;
    end;
  end;
end;

-- software may commit the even map before the first trigger, which the table
-- takes at once
ruleset even: 0..EVEN_START do
  startstate
  begin
    next_trigger := 0;
    head := 0;
    fill := 0;
    faults := 0;
    epoch := 0;
    if even = 1 then
      bank[0] := MAP_EVEN;
    else
      bank[0] := MAP_SINGLE;
    end;
    bank[1] := MAP_SINGLE;
    written_map := bank[0];
    commit := COMMIT_IDLE;
    undefine commit_epoch;
    specials := 0;
    monitor := 0;
    readbacks_started := 0;
    last_freed := -1;
    for t: trigger_t do
      accepted[t] := false;
      rejected[t] := false;
      outcome[t] := NO_EVENT;
      delivered[t] := false;
      undefine expected_uplink[t];
      undefine accept_map[t];
    end;
    for r: readback_t do
      readback_outcome[r] := QUEUED;
    end;
    for e: entry_t do
      undefine table[e];
      table[e].valid := false;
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
    for u: uplink_t do
      undefine output[u];
      output[u].busy := false;
      enabled[u] := true;
      stalled[u] := false;
      last_event[u] := -1;
    end;
  end;
end;

-- L1 accept: allocate or reject; each chip takes the trigger or slips it
ruleset slip: boolean do
  rule "trigger"
    next_trigger < TRIGGERS & (!slip | faults < FAULTS & specials < SPECIALS)
  ==>
  var before: potential_t;
      t: trigger_t;
  begin
    before := potential();
    t := next_trigger;
    if fill < ENTRIES then
      -- the accept after a commit write belongs to the new epoch
      if commit = COMMIT_REQUESTED then
        take_commit();
      end;
      alias n: table[slot_of(fill)] do
        n.valid := true;
        n.l1 := t;
        n.bcid := t;
        n.expired := false;
        n.epoch := epoch;
        n.uplink := uplink_of(bank[epoch], t);
        n.released := false;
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
      accept_map[t] := written_map;
      expected_uplink[t] := uplink_of(written_map, t);
    else
      rejected[t] := true;
    end;
    for c: chip_t do
      if slip & c = FAULTY_CHIP then
        faults := faults + 1;
    specials := specials + 1;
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

-- a header is late if its entry has left or timed out for the chip; an
-- entry held in the ring behind the other uplink counts as left
function truly_late(c: chip_t; t: trigger_t): boolean;
var k: fill_t;
begin
  if t < head_l1() | released_ghost(t) then return true; end;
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

-- The outcome that a header for an accepted trigger must get from that
-- trigger's own entry. Whether older entries still hold the ring, which depends
-- on the other uplink, must not matter.
function own_class(c: chip_t; l1: trigger_t; bcid: trigger_t): class_t;
var k: fill_t;
    e: entry_t;
begin
  if released_ghost(l1) then return LATE; end;
  k := find_entry(l1);
  assert k < fill "unreleased entry missing from the ring";
  e := slot_of(k);
  switch table[e].chip[c]
  case QUARANTINED: return DROP_QUARANTINED;
  case TIMED_OUT: return LATE;
  case WAITING:
    if bcid != table[e].bcid then return DESYNC; end;
    return BIND;
  else return DUPLICATE;
  end;
end;

procedure classify(c: chip_t; i: slot_t);
var l1: l1_t;
    k: fill_t;
    e: entry_t;
    newer: fill_t;
    late: boolean;
    got: class_t;
begin
  late := false;
  undefine got;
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
      if l1 >= 0 then
        if accepted[l1] then
          got := own_class(c, l1, f.bcid);
        end;
      end;

      -- a released entry counts as freed, also when it holds the chip quarantined
      if k < fill & !table[e].released & table[e].chip[c] = QUARANTINED then
        assert isundefined(got) | got = DROP_QUARANTINED "header outcome depends on the ring head";
        drop_fragment(c, i);
      elsif l1 < head_l1() | (k < fill & (table[e].released | table[e].chip[c] = TIMED_OUT)) then
        assert l1 != f.truth | truly_late(c, f.truth) "late for a fragment that is on time";
        assert isundefined(got) | got = LATE "header outcome depends on the ring head";
        late := true;
        drop_fragment(c, i);
      elsif k >= fill then
        assert rejected[l1] "unmatched header for an accepted trigger";
        drop_fragment(c, i);
      elsif table[e].chip[c] != WAITING then
        -- duplicate: a health error
        assert l1 != f.truth | f.repeat "duplicate without a repeated header";
        assert isundefined(got) | got = DUPLICATE "header outcome depends on the ring head";
        drop_fragment(c, i);
      elsif f.bcid != table[e].bcid then
        assert l1 != f.truth "desync on a correctly tagged header";
        assert isundefined(got) | got = DESYNC "header outcome depends on the ring head";
        newer := k + 1;
        drop_fragment(c, i);
        if newer < fill then
          if !table[slot_of(newer)].released & table[slot_of(newer)].bcid = f.bcid then
            quarantine(c);
          end;
        end;
      else
        assert l1 = f.truth "bind to the wrong trigger";
        assert isundefined(got) | got = BIND "header outcome depends on the ring head";
        f.stage := ASKED;
        f.entry := e;
        f.l1 := l1;
      end;
      assert late | l1 != f.truth | l1 < 0 | !released_ghost(l1)
        "header for a released entry not late";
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
    c = FAULTY_CHIP & oldest_pending(c) < TRIGGERS & link_fill[c] = 0 & faults < FAULTS & specials < SPECIALS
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
    specials := specials + 1;
    assert potential() < before "rule made no progress";
  end;
end;

ruleset c: chip_t do
  rule "chip is silent for one trigger"
    c = FAULTY_CHIP & oldest_pending(c) < TRIGGERS & faults < FAULTS & specials < SPECIALS
  ==>
  var before: potential_t;
      t: trigger_t;
  begin
    before := potential();
    t := oldest_pending(c);
    pending[c][t] := false;
    undefine chip_tag[c][t];
    faults := faults + 1;
    specials := specials + 1;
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
      elsif table[e].released then
        assert truly_late(c, f.l1) "late answer for a fragment on time";
        drop_fragment(c, i);
      elsif table[e].chip[c] = WAITING then
        table[e].chip[c] := BOUND;
        f.stage := ANSWER_BOUND;
        for j: 0..ENTRIES-1 do
          if j < fill then
            alias o: table[slot_of(j)] do
              if !o.released & o.l1 < f.l1 & o.chip[c] = WAITING then
                o.chip[c] := SKIPPED;
              end;
            end;
          end;
        end;
      else
        drop_fragment(c, i);
      end;
    end;
    assert potential() < before "rule made no progress";
  end;
end;

-- the deadline is compared at each release pointer, so the oldest entry that
-- still waits for a chip times out whichever uplink holds up the ring head
function next_deadline(): fill_t;
var e: entry_t;
begin
  for i: 0..ENTRIES-1 do
    if i < fill then
      e := slot_of(i);
      if !table[e].released then
        if !table[e].expired & !entry_complete(e) then return i; end;
      end;
    end;
  end;
  return ENTRIES;
end;

rule "deadline"
  next_deadline() < fill
==>
var before: potential_t;
    e: entry_t;
begin
  before := potential();
  e := slot_of(next_deadline());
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
    c = FAULTY_CHIP & health[c] = NORMAL & faults < FAULTS & specials < SPECIALS
  ==>
  var before: potential_t;
  begin
    before := potential();
    faults := faults + 1;
    specials := specials + 1;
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
    assert !table[e].released "done for a released entry";
    assert table[e].chip[c] = BOUND "done for a chip that is not bound";
    descriptor[e][c] := done_queue[c];
    table[e].chip[c] := DONE;
    undefine done_queue[c];
    done_queue[c].valid := false;
    assert potential() < before "rule made no progress";
  end;
end;

-- each uplink's event sent whole, or discarded, once and in L1 ID order
procedure record_outcome(u: uplink_t; t: trigger_t; o: outcome_t);
begin
  assert accepted[t] & outcome[t] = NO_EVENT "event sent twice";
  assert u = expected_uplink[t] "event on the wrong uplink";
  assert t > last_event[u] "event out of L1 ID order on its uplink";
  outcome[t] := o;
  last_event[u] := t;
  undefine expected_uplink[t];
  undefine accept_map[t];
end;

procedure drop_output(u: uplink_t);
begin
  if output[u].busy then
    if output[u].kind = EVENT_PACKET then
      record_outcome(u, output[u].l1, DISCARDED);
    else
      assert readback_outcome[output[u].readback] = QUEUED "readback sent twice";
      readback_outcome[output[u].readback] := READBACK_DROPPED;
    end;
  end;
  undefine output[u];
  output[u].busy := false;
end;

ruleset u: uplink_t do
  -- the scheduler reads the descriptors of its complete entry, releases it and
  -- walks its chains; a disabled uplink counts the event discarded
  rule "scheduler takes its entry"
    pointer(u) < fill & !output[u].busy & entry_complete(slot_of(pointer(u)))
  ==>
  var before: potential_t;
      e: entry_t;
      t: trigger_t;
      next: array [chip_t] of page_t;
      left: array [chip_t] of region_t;
      p: page_t;
  begin
    before := potential();
    e := slot_of(pointer(u));
    t := table[e].l1;
    for c: chip_t do
      if table[e].chip[c] = DONE then
        alias d: descriptor[e][c] do
          assert d.valid & d.l1 = t "stale descriptor";
          left[c] := d.pages;
          if d.pages > 0 then
            next[c] := d.head;
          end;
        end;
      else
        left[c] := 0;
      end;
      undefine descriptor[e][c];
      descriptor[e][c].valid := false;
    end;
    assert bank[table[e].epoch] = accept_map[t] "epoch bank changed under its event";
    for c: chip_t do
      for k: 1..MAX_REGIONS do
        if left[c] > 0 then
          p := next[c];
          assert owner[p] = CHAIN "reader on a page outside a chain";
          assert page_l1[p] = t & page_chip[p] = c "region in the wrong event";
          unaccounted[c] := unaccounted[c] - 1;
          left[c] := left[c] - 1;
          if left[c] > 0 then
            next[c] := next_page[p];
          end;
          owner[p] := FREE;
          undefine next_page[p];
          undefine page_l1[p];
          undefine page_chip[p];
        end;
      end;
    end;
    -- a packet waits in the output stage only while its serializer stalls
    if !enabled[u] then
      record_outcome(u, t, DISCARDED);
    elsif stalled[u] then
      output[u].busy := true;
      output[u].kind := EVENT_PACKET;
      output[u].l1 := t;
      output[u].epoch := table[e].epoch;
    else
      record_outcome(u, t, SENT);
      delivered[t] := true;
    end;
    table[e].released := true;
    undefine table[e].expired;
    undefine table[e].bcid;
    undefine table[e].chip;
    settle();
    assert potential() < before "rule made no progress";
  end;

  -- the monitoring source gives up a readback when its packet starts
  rule "uplink starts a readback"
    monitor = u & enabled[u] & !output[u].busy & readbacks_left()
  ==>
  var before: potential_t;
  begin
    before := potential();
    assert readback_outcome[readbacks_started] = QUEUED "readback sent twice";
    if stalled[u] then
      output[u].busy := true;
      output[u].kind := READBACK_PACKET;
      output[u].readback := readbacks_started;
    else
      readback_outcome[readbacks_started] := READBACK_SENT;
    end;
    readbacks_started := readbacks_started + 1;
    assert potential() < before "rule made no progress";
  end;

  rule "serializer stalls"
    UPLINK_ACTIONS = 1 & enabled[u] & (forall v: uplink_t do !stalled[v] end)
    & specials < SPECIALS
  ==>
  var before: potential_t;
  begin
    before := potential();
    specials := specials + 1;
    stalled[u] := true;
    assert potential() < before "rule made no progress";
  end;

  -- software disables a stalled uplink once the ring is full of its entries
  -- or nothing else is left, and any other uplink at any time
  rule "software disables the uplink"
    enabled[u]
    & (stalled[u] & only_work_for(u) | UPLINK_ACTIONS = 1 & !stalled[u] & specials < SPECIALS)
  ==>
  var before: potential_t;
  begin
    before := potential();
    if !stalled[u] then
      specials := specials + 1;
    end;
    enabled[u] := false;
    stalled[u] := false;
    drop_output(u);
    settle();
    assert potential() < before "rule made no progress";
  end;

  rule "software enables the uplink"
    UPLINK_ACTIONS = 1 & !enabled[u] & specials < SPECIALS
  ==>
  var before: potential_t;
  begin
    before := potential();
    specials := specials + 1;
    enabled[u] := true;
    assert potential() < before "rule made no progress";
  end;

  rule "software moves monitoring"
    UPLINK_ACTIONS = 1 & monitor != u & specials < SPECIALS
  ==>
  var before: potential_t;
  begin
    before := potential();
    specials := specials + 1;
    monitor := u;
    assert potential() < before "rule made no progress";
  end;
end;

ruleset m: map_t do
  rule "software commits a map"
    UPLINK_ACTIONS = 1 & !commit_pending() & specials < SPECIALS & m != written_map
  ==>
  var before: potential_t;
  begin
    before := potential();
    specials := specials + 1;
    bank[1 - epoch] := m;
    written_map := m;
    commit := COMMIT_REQUESTED;
    settle();
    assert potential() < before "rule made no progress";
  end;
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
    (forall t: trigger_t do accepted[t] = (outcome[t] != NO_EVENT) end
     & forall c: chip_t do unaccounted[c] = 0 end
     & forall p: page_t do owner[p] != CHAIN end);

invariant "every readback sent once or dropped with its uplink"
  quiescent() ->
    forall r: readback_t do r >= readbacks_started | readback_outcome[r] != QUEUED end;

invariant "commit pending while an event of the old epoch is left"
  commit = COMMIT_IDLE ->
    (forall e: entry_t do !table[e].valid | table[e].released | table[e].epoch = epoch end
     & forall u: uplink_t do
         (!output[u].busy | output[u].kind != EVENT_PACKET | output[u].epoch = epoch)
       end);

invariant "no chip waited for while quarantined"
  forall c: chip_t do
    health[c] = NORMAL
    | forall e: entry_t do !table[e].valid | table[e].released | table[e].chip[c] != WAITING end
  end;

-- A commit is taken at an allocation or once no entry is open. A rejected
-- accept takes none, so while the ring is full of old entries the epoch
-- stays, and the commit must not wait once nothing is open.
invariant "pending commit waits only for an open entry"
  commit = COMMIT_REQUESTED -> open_entries() > 0;

invariant "epoch moved only at an allocation or with no entry open"
  (commit = COMMIT_TAKEN
   & exists e: entry_t do
       table[e].valid & !table[e].released & table[e].epoch = commit_epoch
     end)
  -> exists e: entry_t do table[e].valid & table[e].epoch = epoch end;

invariant "event counted sent only when received whole"
  forall t: trigger_t do (outcome[t] = SENT) = delivered[t] end;
