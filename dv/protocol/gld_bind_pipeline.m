-- Gilding-EVB matcher, event table and the two uplink schedulers, one rule
-- firing per clock cycle

const
  CHIPS: 2;
  ENTRIES: 2;
  TRIGGERS: 2;
  PAGES: 4;
  MAX_REGIONS: 2;
  FIFO_DEPTH: 2;
  FAULTS: 0;
  FAULTY_CHIP: 0;
  GOOD_REGIONS: 1;
  DRAIN_CYCLES: 24;
  UPLINKS: 2;
  PACKET_WORDS: 2;
  SOFTWARE_STEPS: 1;
  UPLINK_ACTIONS: 1;
  EVEN_START: 1;

type
  chip_t: 0..CHIPS-1;
  chip_or_none_t: 0..CHIPS;
  entry_t: 0..ENTRIES-1;
  fill_t: 0..ENTRIES;
  trigger_t: 0..TRIGGERS-1;
  trigger_count_t: 0..TRIGGERS;
  tag_t: 0..TRIGGERS;
  offset_t: -TRIGGERS..TRIGGERS;
  l1_t: -TRIGGERS..2*TRIGGERS;
  page_t: 0..PAGES-1;
  region_t: 0..MAX_REGIONS;
  total_t: 0..2*TRIGGERS*MAX_REGIONS;
  slot_t: 0..FIFO_DEPTH-1;
  depth_t: 0..FIFO_DEPTH;
  fault_t: 0..FAULTS;
  uplink_t: 0..UPLINKS-1;
  uplink_or_none_t: 0..UPLINKS;
  pointer_t: 0..ENTRIES;
  word_t: 0..PACKET_WORDS;
  epoch_t: 0..1;
  software_t: 0..SOFTWARE_STEPS;

  chip_state_t: enum { WAITING, BOUND, DONE, SKIPPED, TIMED_OUT, QUARANTINED };
  health_t: enum { NORMAL, QUARANTINE, RELEARN };
  answer_t: enum { PENDING, ANSWER_BOUND, ANSWER_DROP };
  owner_t: enum { FREE, SPARE, CHAIN };
  reader_state_t: enum { IDLE, READ_DESCRIPTORS, WALK, HANDOVER };

  -- UPLINK_MAP values: 0x0000 (reset) and 0xAAAA (even)
  map_t: enum { MAP_SINGLE, MAP_EVEN };
  commit_t: enum { COMMIT_IDLE, COMMIT_REQUESTED, COMMIT_TAKEN };
  outcome_t: enum { NO_EVENT, SENT, DISCARDED };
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

  -- header in the matcher stage
  header_t: record
    valid: boolean;
    chip: chip_t;
    tag: tag_t;
    bcid: trigger_t;
    truth: trigger_t;
    repeat: boolean;
  end;

  -- matcher result on its way to the table; a dropped header is answered
  -- by the table stage too, so that answers leave in header order
  bind_t: record
    valid: boolean;
    drop: boolean;
    chip: chip_t;
    entry: entry_t;
    l1: trigger_t;
    repeat: boolean;
  end;

  -- fragment waiting in the writer for its bind answer
  fragment_t: record
    regions: region_t;
    answer: answer_t;
    entry: entry_t;
    l1: trigger_t;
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
    flush: boolean;
    spare: page_t;
  end;

  descriptor_t: record
    valid: boolean;
    l1: trigger_t;
    head: page_t;
    pages: region_t;
  end;

  reader_t: record
    state: reader_state_t;
    entry: entry_t;
    chip: chip_t;
    l1: trigger_t;
    epoch: epoch_t;
    next: array [chip_t] of page_t;
    left: array [chip_t] of region_t;
  end;

  output_t: record
    words: word_t;
    l1: trigger_t;
    epoch: epoch_t;
  end;

  design_t: record
    next_trigger: trigger_count_t;
    accepted: array [trigger_t] of boolean;
    rejected: array [trigger_t] of boolean;
    table: array [entry_t] of entry_rec_t;
    head: entry_t;
    fill: fill_t;

    pending: array [chip_t] of array [trigger_t] of boolean;
    chip_tag: array [chip_t] of array [trigger_t] of tag_t;
    counter: array [chip_t] of tag_t;
    last_tag: array [chip_t] of tag_t;
    last_truth: array [chip_t] of trigger_t;
    faults: fault_t;

    health: array [chip_t] of health_t;
    offset: array [chip_t] of offset_t;
    quarantine_request: array [chip_t] of boolean;

    -- pipeline registers
    match_stage: header_t;
    bind: bind_t;
    answer_chip: chip_or_none_t;
    answer_bound: boolean;
    answer_entry: entry_t;
    answer_l1: trigger_t;
    truncate_order: array [chip_t] of array [entry_t] of boolean;
    done_message: array [chip_t] of array [entry_t] of boolean;
    done_pointer: chip_t;
    grant_pointer: chip_t;

    fifo: array [chip_t] of array [slot_t] of fragment_t;
    fifo_fill: array [chip_t] of depth_t;
    writer: array [chip_t] of writer_t;
    done_queue: array [chip_t] of descriptor_t;
    descriptor: array [entry_t] of array [chip_t] of descriptor_t;
    owner: array [page_t] of owner_t;
    next_page: array [page_t] of page_t;
    page_l1: array [page_t] of trigger_t;
    page_chip: array [page_t] of chip_t;

    -- release pointers as offsets from the ring head, schedulers and outputs
    pointer: array [uplink_t] of pointer_t;
    reader: array [uplink_t] of reader_t;
    output: array [uplink_t] of output_t;
    enabled: array [uplink_t] of boolean;
    descriptor_pointer: uplink_t;
    walk_pointer: uplink_t;

    -- configuration epochs
    epoch: epoch_t;
    bank: array [epoch_t] of map_t;
    commit: commit_t;
    commit_epoch: epoch_t;
    written_map: map_t;
    software: software_t;

    expected_uplink: array [trigger_t] of uplink_t;
    accept_map: array [trigger_t] of map_t;
    released_ghost: array [trigger_t] of boolean;
    outcome: array [trigger_t] of outcome_t;
    delivered: array [trigger_t] of boolean;
    last_event: array [uplink_t] of -1..TRIGGERS-1;
    unaccounted: array [chip_t] of total_t;
  end;

var
  d: design_t;

function uplink_of(m: map_t; l1: trigger_t): uplink_t;
begin
  if m = MAP_SINGLE then return 0; end;
  return l1 % 2;
end;

-- table helpers

function slot_of(i: fill_t): entry_t;
begin
  return (d.head + i) % ENTRIES;
end;

function find_entry(l1: l1_t): fill_t;
begin
  for i: 0..ENTRIES-1 do
    if i < d.fill & d.table[slot_of(i)].l1 = l1 then
      return i;
    end;
  end;
  return ENTRIES;
end;

-- the oldest allocated entry
function head_l1(): l1_t;
begin
  if d.fill = 0 then
    return d.next_trigger;
  end;
  return d.table[d.head].l1;
end;

function entry_complete(e: entry_t): boolean;
begin
  for c: chip_t do
    if d.table[e].chip[c] = WAITING | d.table[e].chip[c] = BOUND then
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
    if i < d.fill & !d.table[slot_of(i)].released then n := n + 1; end;
  end;
  return n;
end;

-- where the pointer of uplink u comes to rest
function oldest_own(u: uplink_t): pointer_t;
begin
  for i: 0..ENTRIES-1 do
    if i < d.fill then
      if !d.table[slot_of(i)].released & d.table[slot_of(i)].uplink = u then return i; end;
    end;
  end;
  return d.fill;
end;

function truly_late(c: chip_t; t: trigger_t): boolean;
var k: fill_t;
begin
  if t < head_l1() | d.released_ghost[t] then return true; end;
  k := find_entry(t);
  return k < d.fill & d.table[slot_of(k)].chip[c] = TIMED_OUT;
end;

-- The outcome that a header for an accepted trigger must get from that
-- trigger's own entry. Whether older entries still hold the ring, which depends
-- on the other uplink, must not matter.
function own_class(c: chip_t; l1: trigger_t; bcid: trigger_t): class_t;
var k: fill_t;
    e: entry_t;
begin
  if d.released_ghost[l1] then return LATE; end;
  k := find_entry(l1);
  assert k < d.fill "unreleased entry missing from the ring";
  e := slot_of(k);
  switch d.table[e].chip[c]
  case QUARANTINED: return DROP_QUARANTINED;
  case TIMED_OUT: return LATE;
  case WAITING:
    if bcid != d.table[e].bcid then return DESYNC; end;
    return BIND;
  else return DUPLICATE;
  end;
end;

function oldest_pending(c: chip_t): trigger_count_t;
begin
  for t: trigger_t do
    if d.pending[c][t] then return t; end;
  end;
  return TRIGGERS;
end;

-- the deadline compare at each release pointer reaches every entry that
-- still waits for a chip, whichever uplink holds up the ring head
function next_deadline(): fill_t;
var e: entry_t;
begin
  for i: 0..ENTRIES-1 do
    if i < d.fill then
      e := slot_of(i);
      if !d.table[e].released then
        if !d.table[e].expired & !entry_complete(e) then return i; end;
      end;
    end;
  end;
  return ENTRIES;
end;

function epoch_busy(e: epoch_t): boolean;
begin
  for i: 0..ENTRIES-1 do
    if i < d.fill then
      if !d.table[slot_of(i)].released & d.table[slot_of(i)].epoch = e then return true; end;
    end;
  end;
  for u: uplink_t do
    if d.reader[u].state != IDLE then
      if d.reader[u].epoch = e then return true; end;
    end;
    if d.output[u].words > 0 then
      if d.output[u].epoch = e then return true; end;
    end;
  end;
  return false;
end;

-- page ownership: every page is free, a spare, or in exactly one chain

procedure count_chain(var refs: array [page_t] of 0..PAGES+1; start: page_t; pages: region_t);
var p: page_t;
begin
  p := start;
  for k: 1..MAX_REGIONS do
    if k <= pages then
      refs[p] := refs[p] + 1;
      if k < pages then
        p := d.next_page[p];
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
    if !isundefined(d.writer[c].spare) then
      if d.owner[d.writer[c].spare] != SPARE then return false; end;
      refs[d.writer[c].spare] := refs[d.writer[c].spare] + 1;
    end;
    if d.writer[c].open & d.writer[c].written > 0 then
      count_chain(refs, d.writer[c].head, d.writer[c].written);
    end;
    if d.done_queue[c].valid & d.done_queue[c].pages > 0 then
      count_chain(refs, d.done_queue[c].head, d.done_queue[c].pages);
    end;
    for e: entry_t do
      if d.descriptor[e][c].valid & d.descriptor[e][c].pages > 0 then
        count_chain(refs, d.descriptor[e][c].head, d.descriptor[e][c].pages);
      end;
    end;
    for u: uplink_t do
      if d.reader[u].state != IDLE & !isundefined(d.reader[u].left[c]) then
        if d.reader[u].left[c] > 0 then
          count_chain(refs, d.reader[u].next[c], d.reader[u].left[c]);
        end;
      end;
    end;
  end;
  for p: page_t do
    if d.owner[p] = FREE & refs[p] != 0 then return false; end;
    if d.owner[p] != FREE & refs[p] != 1 then return false; end;
  end;
  return true;
end;

function pipeline_empty(): boolean;
begin
  if d.match_stage.valid | d.bind.valid | d.answer_chip < CHIPS then return false; end;
  for c: chip_t do
    if d.fifo_fill[c] > 0 | d.writer[c].open | d.done_queue[c].valid then return false; end;
    for e: entry_t do
      if d.done_message[c][e] then return false; end;
    end;
  end;
  return true;
end;

function quiescent(): boolean;
begin
  if d.next_trigger < TRIGGERS | d.fill > 0 | d.commit != COMMIT_IDLE | !pipeline_empty() then
    return false;
  end;
  for u: uplink_t do
    if d.reader[u].state != IDLE | d.output[u].words > 0 then return false; end;
  end;
  for c: chip_t do
    if oldest_pending(c) < TRIGGERS then return false; end;
  end;
  return true;
end;

-- software may commit the even map before the first trigger, which the table
-- takes at once
ruleset even: 0..EVEN_START do
  startstate
  begin
    d.next_trigger := 0;
    d.head := 0;
    d.fill := 0;
    d.faults := 0;
    for t: trigger_t do
      d.accepted[t] := false;
      d.rejected[t] := false;
      d.released_ghost[t] := false;
      d.outcome[t] := NO_EVENT;
      d.delivered[t] := false;
      undefine d.expected_uplink[t];
      undefine d.accept_map[t];
    end;
    for e: entry_t do
      undefine d.table[e];
      d.table[e].valid := false;
    end;
    undefine d.match_stage;
    d.match_stage.valid := false;
    undefine d.bind;
    d.bind.valid := false;
    d.answer_chip := CHIPS;
    d.answer_bound := false;
    undefine d.answer_entry;
    undefine d.answer_l1;
    d.done_pointer := 0;
    d.grant_pointer := 0;
    for c: chip_t do
      for t: trigger_t do
        d.pending[c][t] := false;
        undefine d.chip_tag[c][t];
      end;
      d.counter[c] := 0;
      undefine d.last_tag[c];
      undefine d.last_truth[c];
      d.health[c] := NORMAL;
      d.offset[c] := 0;
      d.quarantine_request[c] := false;
      undefine d.fifo[c];
      d.fifo_fill[c] := 0;
      undefine d.writer[c];
      d.writer[c].open := false;
      d.writer[c].spare := c;
      undefine d.done_queue[c];
      d.done_queue[c].valid := false;
      for e: entry_t do
        d.truncate_order[c][e] := false;
        d.done_message[c][e] := false;
        undefine d.descriptor[e][c];
        d.descriptor[e][c].valid := false;
      end;
      d.unaccounted[c] := 0;
    end;
    for p: page_t do
      if p < CHIPS then
        d.owner[p] := SPARE;
      else
        d.owner[p] := FREE;
      end;
      undefine d.next_page[p];
      undefine d.page_l1[p];
      undefine d.page_chip[p];
    end;
    for u: uplink_t do
      d.pointer[u] := 0;
      undefine d.reader[u];
      d.reader[u].state := IDLE;
      undefine d.output[u];
      d.output[u].words := 0;
      d.enabled[u] := true;
      d.last_event[u] := -1;
    end;
    d.descriptor_pointer := 0;
    d.walk_pointer := 0;
    d.epoch := 0;
    if even = 1 then
      d.bank[0] := MAP_EVEN;
    else
      d.bank[0] := MAP_SINGLE;
    end;
    d.bank[1] := MAP_SINGLE;
    d.written_map := d.bank[0];
    d.commit := COMMIT_IDLE;
    undefine d.commit_epoch;
    d.software := 0;
  end;
end;

-- the work inside the block that does not depend on inputs is done, except
-- the work of uplink skip, whose serializer holds up_ready low
function settled_except(skip: uplink_or_none_t): boolean;
var e: entry_t;
begin
  if !pipeline_empty() then return false; end;
  for c: chip_t do
    if d.quarantine_request[c] | d.health[c] = QUARANTINE then return false; end;
    if isundefined(d.writer[c].spare) & exists p: page_t do d.owner[p] = FREE end then
      return false;
    end;
    for x: entry_t do
      if d.truncate_order[c][x] then return false; end;
      if d.table[x].valid then
        if !d.table[x].released then
          if d.table[x].chip[c] = BOUND then return false; end;
        end;
      end;
    end;
  end;
  if d.commit = COMMIT_REQUESTED & open_entries() = 0 then return false; end;
  if d.commit = COMMIT_TAKEN then
    if !epoch_busy(d.commit_epoch) then return false; end;
  end;
  if d.fill > 0 then
    if d.table[d.head].released then return false; end;
  end;
  for u: uplink_t do
    if u != skip then
      if d.reader[u].state != IDLE | d.output[u].words > 0 then return false; end;
      if d.pointer[u] != oldest_own(u) then return false; end;
      if d.pointer[u] < d.fill then
        e := slot_of(d.pointer[u]);
        if entry_complete(e) then return false; end;
      end;
    end;
  end;
  return true;
end;

procedure record_outcome(u: uplink_t; t: trigger_t; o: outcome_t);
begin
  assert d.accepted[t] & d.outcome[t] = NO_EVENT "event sent twice";
  assert u = d.expected_uplink[t] "event on the wrong uplink";
  assert t > d.last_event[u] "event out of L1 ID order on its uplink";
  d.outcome[t] := o;
  d.last_event[u] := t;
  undefine d.expected_uplink[t];
  undefine d.accept_map[t];
end;

procedure take_commit();
begin
  d.commit_epoch := d.epoch;
  d.epoch := 1 - d.epoch;
  d.commit := COMMIT_TAKEN;
end;

-- the formatter hands a walked event to its output stage, or a disabled
-- uplink counts it discarded
procedure hand_over(u: uplink_t);
begin
  alias r: d.reader[u] do
    assert d.bank[r.epoch] = d.accept_map[r.l1] "epoch bank changed under its event";
    if !d.enabled[u] then
      record_outcome(u, r.l1, DISCARDED);
      undefine d.reader[u];
      d.reader[u].state := IDLE;
    elsif d.output[u].words = 0 then
      d.output[u].words := PACKET_WORDS;
      d.output[u].l1 := r.l1;
      d.output[u].epoch := r.epoch;
      undefine d.reader[u];
      d.reader[u].state := IDLE;
    else
      r.state := HANDOVER;
    end;
  end;
end;

procedure cycle(trigger: 0..2; sender: chip_or_none_t; regions: region_t; repeat: boolean;
                deadline: boolean; force: boolean; ready: array [uplink_t] of boolean;
                action: 0..UPLINKS+1);
var
  -- next values, computed from this cycle's registers
  next_table: array [entry_t] of entry_rec_t;
  next_health: array [chip_t] of health_t;
  next_quarantine_request: array [chip_t] of boolean;
  next_match: header_t;
  next_bind: bind_t;
  next_answer_chip: chip_or_none_t;
  next_answer_bound: boolean;
  next_answer_entry: entry_t;
  next_answer_l1: trigger_t;
  next_order: array [chip_t] of array [entry_t] of boolean;
  next_done_message: array [chip_t] of array [entry_t] of boolean;
  next_pointer: array [uplink_t] of pointer_t;
  freed: array [page_t] of boolean;
  l1: l1_t;
  k: fill_t;
  e: entry_t;
  c: chip_t;
  p: page_t;
  t: trigger_t;
  u: uplink_t;
  won: boolean;
  late: boolean;
  descriptor_write_entry: entry_t;
  descriptor_write_chip: chip_t;
  descriptor_write: boolean;
  granted: boolean;
  read_done: boolean;
  free_head: boolean;
  got: class_t;
  waiting: depth_t;
begin
  undefine got;
  next_table := d.table;
  next_health := d.health;
  next_match := d.match_stage;
  next_match.valid := false;
  undefine next_bind;
  next_bind.valid := false;
  next_answer_chip := CHIPS;
  next_answer_bound := false;
  for x: chip_t do
    next_quarantine_request[x] := false;
    for y: entry_t do
      next_order[x][y] := false;
      next_done_message[x][y] := false;
    end;
  end;
  for q: page_t do
    freed[q] := false;
  end;
  descriptor_write := false;

  -- software: ENABLE acts at once and drops the packet under way; a commit
  -- fills the bank of the epoch that is not running
  if action < UPLINKS then
    u := action;
    d.software := d.software + 1;
    d.enabled[u] := !d.enabled[u];
    if !d.enabled[u] & d.output[u].words > 0 then
      record_outcome(u, d.output[u].l1, DISCARDED);
      undefine d.output[u];
      d.output[u].words := 0;
    end;
  elsif action = UPLINKS then
    d.software := d.software + 1;
    if d.written_map = MAP_SINGLE then
      d.written_map := MAP_EVEN;
    else
      d.written_map := MAP_SINGLE;
    end;
    d.bank[1 - d.epoch] := d.written_map;
    d.commit := COMMIT_REQUESTED;
  end;

  -- health monitor: relock takes one cycle after the resync request
  for x: chip_t do
    if d.health[x] = QUARANTINE then
      next_health[x] := RELEARN;
    end;
  end;
  if force then
    d.faults := d.faults + 1;
    next_health[FAULTY_CHIP] := QUARANTINE;
    next_quarantine_request[FAULTY_CHIP] := true;
  end;

  -- matcher: classify the header against this cycle's table
  if d.match_stage.valid then
    alias h: d.match_stage do
      c := h.chip;
      next_bind.valid := true;
      next_bind.drop := true;
      next_bind.chip := c;
      if d.health[c] = QUARANTINE then
      elsif d.health[c] = RELEARN then
        -- BCID match in the trigger history sets the new offset
        d.offset[c] := h.tag - h.bcid;
        next_health[c] := NORMAL;
      else
        late := false;
        l1 := h.tag - d.offset[c];
        assert l1 < d.next_trigger "tag extension ahead of newest trigger";
        k := find_entry(l1);
        if k < d.fill then
          e := slot_of(k);
        end;
        if l1 >= 0 then
          if d.accepted[l1] then
            got := own_class(c, l1, h.bcid);
          end;
        end;

        -- a released entry counts as freed, also when it holds the chip quarantined
        if k < d.fill & !d.table[e].released & d.table[e].chip[c] = QUARANTINED then
          assert isundefined(got) | got = DROP_QUARANTINED "header outcome depends on the ring head";
        elsif l1 < head_l1() | (k < d.fill & (d.table[e].released | d.table[e].chip[c] = TIMED_OUT)) then
          assert l1 != h.truth | truly_late(c, h.truth) "late for a fragment on time";
          assert isundefined(got) | got = LATE "header outcome depends on the ring head";
          late := true;
        elsif k >= d.fill then
          assert d.rejected[l1] "unmatched header for an accepted trigger";
        elsif d.table[e].chip[c] != WAITING then
          assert l1 != h.truth | h.repeat "duplicate without a repeated header";
          assert isundefined(got) | got = DUPLICATE "header outcome depends on the ring head";
        elsif h.bcid != d.table[e].bcid then
          assert l1 != h.truth "desync on a correctly tagged header";
          assert isundefined(got) | got = DESYNC "header outcome depends on the ring head";
          if k + 1 < d.fill then
            if !d.table[slot_of(k + 1)].released & d.table[slot_of(k + 1)].bcid = h.bcid then
              next_health[c] := QUARANTINE;
              next_quarantine_request[c] := true;
            end;
          end;
        else
          assert l1 = h.truth "bind to the wrong trigger";
          assert isundefined(got) | got = BIND "header outcome depends on the ring head";
          next_bind.drop := false;
          next_bind.entry := e;
          next_bind.l1 := l1;
          next_bind.repeat := h.repeat;
        end;
        assert late | l1 != h.truth | l1 < 0 | !d.released_ghost[l1]
          "header for a released entry not late";
      end;
    end;
  end;

  -- table: merged writes, highest priority first (deadline, quarantine,
  -- skip, bind); done only applies to a bound chip
  if deadline then
    e := slot_of(next_deadline());
    next_table[e].expired := true;
    for x: chip_t do
      if d.table[e].chip[x] = WAITING then
        next_table[e].chip[x] := TIMED_OUT;
      elsif d.table[e].chip[x] = BOUND & !d.done_message[x][e] then
        next_order[x][e] := true;
      end;
    end;
  end;
  for x: chip_t do
    if d.quarantine_request[x] then
      for i: 0..ENTRIES-1 do
        if i < d.fill then
          e := slot_of(i);
          if !d.table[e].released then
            if next_table[e].chip[x] = WAITING then
              next_table[e].chip[x] := QUARANTINED;
            elsif d.table[e].chip[x] = BOUND & !d.done_message[x][e] then
              next_order[x][e] := true;
            end;
          end;
        end;
      end;
    end;
  end;
  if d.bind.valid & d.bind.drop then
    next_answer_chip := d.bind.chip;
  elsif d.bind.valid then
    alias b: d.bind do
      assert d.table[b.entry].valid & d.table[b.entry].l1 = b.l1 "bind reached a reused slot";
      assert !d.table[b.entry].released "bind reached a released entry";
      won := next_table[b.entry].chip[b.chip] = WAITING;
      assert !won | !next_table[b.entry].expired "fragment bound at or after its deadline";
      if won then
        next_table[b.entry].chip[b.chip] := BOUND;
        for i: 0..ENTRIES-1 do
          if i < d.fill then
            e := slot_of(i);
            if !d.table[e].released then
              if d.table[e].l1 < b.l1 & next_table[e].chip[b.chip] = WAITING then
                next_table[e].chip[b.chip] := SKIPPED;
              end;
            end;
          end;
        end;
      else
        assert b.repeat | truly_late(b.chip, b.l1) | next_table[b.entry].chip[b.chip] = QUARANTINED
               | next_table[b.entry].chip[b.chip] = TIMED_OUT
          "bind lost to an older state";
      end;
      next_answer_chip := b.chip;
      next_answer_bound := won;
      if won then
        next_answer_entry := b.entry;
        next_answer_l1 := b.l1;
      end;
    end;
  end;
  for x: chip_t do
    for y: entry_t do
      if d.done_message[x][y] then
        assert d.table[y].valid & !d.table[y].released "done for a released entry";
        assert d.table[y].chip[x] = BOUND "done for a chip that is not bound";
        next_table[y].chip[x] := DONE;
      end;
    end;
  end;

  -- bind answer to the writer, registered last cycle
  if d.answer_chip < CHIPS then
    c := d.answer_chip;
    waiting := FIFO_DEPTH;
    for i: slot_t do
      if waiting = FIFO_DEPTH & i < d.fifo_fill[c] & d.fifo[c][i].answer = PENDING then
        waiting := i;
      end;
    end;
    assert waiting < FIFO_DEPTH "bind answer with no fragment waiting";
    if d.answer_bound then
      d.fifo[c][waiting].answer := ANSWER_BOUND;
      d.fifo[c][waiting].entry := d.answer_entry;
      d.fifo[c][waiting].l1 := d.answer_l1;
    else
      d.fifo[c][waiting].answer := ANSWER_DROP;
      undefine d.fifo[c][waiting].entry;
      undefine d.fifo[c][waiting].l1;
    end;
  end;

  -- truncate orders from last cycle; an order for a closed fragment is ignored
  for x: chip_t do
    for y: entry_t do
      if d.truncate_order[x][y] then
        if d.writer[x].open & d.writer[x].entry = y then
          d.writer[x].truncate := true;
        end;
        for i: slot_t do
          if i < d.fifo_fill[x] then
            if d.fifo[x][i].answer = ANSWER_BOUND & d.fifo[x][i].entry = y then
              d.unaccounted[x] := d.unaccounted[x] - d.fifo[x][i].regions;
              d.fifo[x][i].regions := 0;
            end;
          end;
        end;
      end;
    end;
  end;

  -- done requests drain by round robin into the descriptor RAM
  for i: 0..CHIPS-1 do
    c := (d.done_pointer + i) % CHIPS;
    if !descriptor_write & d.done_queue[c].valid then
      k := find_entry(d.done_queue[c].l1);
      assert k < d.fill "done for an entry that is not open";
      descriptor_write_entry := slot_of(k);
      descriptor_write_chip := c;
      descriptor_write := true;
      d.descriptor[slot_of(k)][c] := d.done_queue[c];
      next_done_message[c][slot_of(k)] := true;
      undefine d.done_queue[c];
      d.done_queue[c].valid := false;
      d.done_pointer := (c + 1) % CHIPS;
    end;
  end;

  -- writers: a flushed fragment queues done one cycle after its last write
  for x: chip_t do
    alias w: d.writer[x] do
      if w.open & w.flush & !d.done_queue[x].valid then
        d.unaccounted[x] := d.unaccounted[x] - w.left;
        d.done_queue[x].valid := true;
        d.done_queue[x].l1 := w.l1;
        d.done_queue[x].pages := w.written;
        if w.written > 0 then
          d.done_queue[x].head := w.head;
        else
          undefine d.done_queue[x].head;
        end;
        w.open := false;
        undefine w.entry;
        undefine w.l1;
        undefine w.left;
        undefine w.written;
        undefine w.head;
        undefine w.tail;
        undefine w.truncate;
        undefine w.flush;
      elsif w.open & !w.flush then
        if w.truncate | w.left = 0 then
          w.flush := true;
        elsif isundefined(w.spare) then
          -- a record with no spare page truncates the fragment
          w.truncate := true;
          w.flush := true;
        else
          p := w.spare;
          undefine w.spare;
          d.owner[p] := CHAIN;
          d.page_l1[p] := w.l1;
          d.page_chip[p] := x;
          if w.written = 0 then
            w.head := p;
          else
            d.next_page[w.tail] := p;
          end;
          w.tail := p;
          w.written := w.written + 1;
          w.left := w.left - 1;
        end;
      elsif !w.open & d.fifo_fill[x] > 0 & d.fifo[x][0].answer != PENDING then
        if d.fifo[x][0].answer = ANSWER_DROP then
          d.unaccounted[x] := d.unaccounted[x] - d.fifo[x][0].regions;
        else
          w.open := true;
          w.entry := d.fifo[x][0].entry;
          w.l1 := d.fifo[x][0].l1;
          w.left := d.fifo[x][0].regions;
          w.written := 0;
          w.truncate := d.truncate_order[x][d.fifo[x][0].entry];
          w.flush := false;
        end;
        for i: slot_t do
          if i < FIFO_DEPTH - 1 then
            d.fifo[x][i] := d.fifo[x][i + 1];
          end;
        end;
        undefine d.fifo[x][FIFO_DEPTH - 1];
        d.fifo_fill[x] := d.fifo_fill[x] - 1;
      end;
    end;
  end;

  -- output stages: one word per cycle while the serializer is ready
  for x: uplink_t do
    if d.output[x].words > 0 & d.enabled[x] & ready[x] then
      d.output[x].words := d.output[x].words - 1;
      if d.output[x].words = 0 then
        record_outcome(x, d.output[x].l1, SENT);
        d.delivered[d.output[x].l1] := true;
        undefine d.output[x];
        d.output[x].words := 0;
      end;
    end;
  end;

  -- release pointers step over the other uplink's entries and released ones,
  -- one entry per cycle, on the registers of this cycle
  for x: uplink_t do
    next_pointer[x] := d.pointer[x];
    if d.pointer[x] < d.fill then
      e := slot_of(d.pointer[x]);
      if d.table[e].released | d.table[e].uplink != x then
        next_pointer[x] := d.pointer[x] + 1;
      end;
    end;
  end;

  -- schedulers: take the complete entry at the pointer, then one descriptor
  -- read per cycle for both by round robin; the entry is released on the
  -- edge after its last read
  read_done := false;
  for i: 0..UPLINKS-1 do
    u := (d.descriptor_pointer + i) % UPLINKS;
    if !read_done & d.reader[u].state = READ_DESCRIPTORS then
      read_done := true;
      d.descriptor_pointer := (u + 1) % UPLINKS;
      alias r: d.reader[u] do
        c := r.chip;
        e := r.entry;
        assert !(descriptor_write & descriptor_write_entry = e & descriptor_write_chip = c)
          "descriptor read and write on one address";
        assert d.table[e].valid & d.table[e].l1 = r.l1 & !d.table[e].released
          "descriptor read after its slot is reused";
        if d.table[e].chip[c] = DONE then
          alias desc: d.descriptor[e][c] do
            assert desc.valid & desc.l1 = r.l1 "stale descriptor";
            r.left[c] := desc.pages;
            if desc.pages > 0 then
              r.next[c] := desc.head;
            end;
          end;
        else
          r.left[c] := 0;
        end;
        undefine d.descriptor[e][c];
        d.descriptor[e][c].valid := false;
        if c < CHIPS - 1 then
          r.chip := c + 1;
        else
          r.state := WALK;
          r.chip := 0;
          next_table[e].released := true;
          d.released_ghost[r.l1] := true;
        end;
      end;
    end;
  end;

  -- walkers share the link table port by round robin and free one page a cycle
  granted := false;
  for i: 0..UPLINKS-1 do
    u := (d.walk_pointer + i) % UPLINKS;
    if !granted & d.reader[u].state = WALK then
      granted := true;
      d.walk_pointer := (u + 1) % UPLINKS;
      alias r: d.reader[u] do
        c := r.chip;
        if r.left[c] > 0 then
          p := r.next[c];
          assert d.owner[p] = CHAIN "reader on a page outside a chain";
          assert d.page_l1[p] = r.l1 & d.page_chip[p] = c "region in the wrong event";
          d.unaccounted[c] := d.unaccounted[c] - 1;
          r.left[c] := r.left[c] - 1;
          if r.left[c] > 0 then
            r.next[c] := d.next_page[p];
          else
            undefine r.next[c];
          end;
          freed[p] := true;
        end;
        if r.left[c] = 0 then
          if c < CHIPS - 1 then
            r.chip := c + 1;
          else
            hand_over(u);
          end;
        end;
      end;
    end;
  end;
  for x: uplink_t do
    if d.reader[x].state = HANDOVER then
      hand_over(x);
    end;
  end;

  for x: uplink_t do
    if d.reader[x].state = IDLE & d.pointer[x] < d.fill then
      e := slot_of(d.pointer[x]);
      if !d.table[e].released & d.table[e].uplink = x & entry_complete(e) then
        d.reader[x].state := READ_DESCRIPTORS;
        d.reader[x].entry := e;
        d.reader[x].chip := 0;
        d.reader[x].l1 := d.table[e].l1;
        d.reader[x].epoch := d.table[e].epoch;
      end;
    end;
  end;

  -- page allocator: a writer without a spare requests every cycle, one
  -- grant per cycle by round robin; a page freed in this cycle can be
  -- granted from the next one
  granted := false;
  for i: 0..CHIPS-1 do
    c := (d.grant_pointer + i) % CHIPS;
    if !granted & isundefined(d.writer[c].spare) then
      for q: page_t do
        if !granted & d.owner[q] = FREE then
          d.owner[q] := SPARE;
          d.writer[c].spare := q;
          granted := true;
        end;
      end;
      if granted then d.grant_pointer := (c + 1) % CHIPS; end;
    end;
  end;
  for q: page_t do
    if freed[q] then
      d.owner[q] := FREE;
      undefine d.next_page[q];
      undefine d.page_l1[q];
      undefine d.page_chip[q];
    end;
  end;

  -- header arrival: to the matcher register and to the writer FIFO
  if sender < CHIPS then
    c := sender;
    next_match.valid := true;
    next_match.chip := c;
    if repeat then
      next_match.tag := d.last_tag[c];
      next_match.truth := d.last_truth[c];
      next_match.repeat := true;
      d.faults := d.faults + 1;
    else
      t := oldest_pending(c);
      next_match.tag := d.chip_tag[c][t];
      next_match.truth := t;
      next_match.repeat := false;
      if c = FAULTY_CHIP & d.faults < FAULTS then
        d.last_tag[c] := d.chip_tag[c][t];
        d.last_truth[c] := t;
      end;
      d.pending[c][t] := false;
      undefine d.chip_tag[c][t];
    end;
    next_match.bcid := next_match.truth;
    d.fifo[c][d.fifo_fill[c]].regions := regions;
    d.fifo[c][d.fifo_fill[c]].answer := PENDING;
    d.fifo_fill[c] := d.fifo_fill[c] + 1;
    d.unaccounted[c] := d.unaccounted[c] + regions;
  end;

  -- the slot at the ring head is freed on this edge once its entry was
  -- released; a trigger on the same edge still sees the ring full
  free_head := false;
  if d.fill > 0 then
    free_head := d.table[d.head].released;
  end;
  if trigger > 0 then
    t := d.next_trigger;
    if d.fill < ENTRIES then
      -- an accept on the edge of the commit write or later is in the new epoch
      if d.commit = COMMIT_REQUESTED then
        take_commit();
      end;
      alias n: next_table[slot_of(d.fill)] do
        n.valid := true;
        n.l1 := t;
        n.bcid := t;
        n.expired := false;
        n.epoch := d.epoch;
        n.uplink := uplink_of(d.bank[d.epoch], t);
        n.released := false;
        for x: chip_t do
          -- the entry takes the health written in this cycle
          if next_health[x] = NORMAL then
            n.chip[x] := WAITING;
          else
            n.chip[x] := QUARANTINED;
          end;
        end;
      end;
      d.fill := d.fill + 1;
      d.accepted[t] := true;
      d.expected_uplink[t] := uplink_of(d.written_map, t);
      d.accept_map[t] := d.written_map;
    else
      d.rejected[t] := true;
    end;
    for x: chip_t do
      if trigger = 2 & x = FAULTY_CHIP then
        d.faults := d.faults + 1;
      else
        d.pending[x][t] := true;
        d.chip_tag[x][t] := d.counter[x];
        d.counter[x] := d.counter[x] + 1;
      end;
    end;
    d.next_trigger := d.next_trigger + 1;
  end;
  if free_head then
    for x: uplink_t do
      assert next_pointer[x] > 0 "slot freed under a release pointer";
      next_pointer[x] := next_pointer[x] - 1;
    end;
    for t2: trigger_t do
      assert t2 >= d.table[d.head].l1 | !d.accepted[t2] | d.released_ghost[t2]
        "slots freed out of order";
    end;
    undefine next_table[d.head];
    next_table[d.head].valid := false;
    d.head := (d.head + 1) % ENTRIES;
    d.fill := d.fill - 1;
  end;
  d.pointer := next_pointer;

  if d.faults = FAULTS then
    undefine d.last_tag;
    undefine d.last_truth;
  end;

  -- register updates
  d.table := next_table;
  for x: entry_t do
    if d.table[x].valid then
      if d.table[x].released then
        undefine d.table[x].expired;
        undefine d.table[x].bcid;
        undefine d.table[x].chip;
      end;
    end;
  end;
  for x: chip_t do
    if next_health[x] = QUARANTINE & d.health[x] = NORMAL then
      undefine d.offset[x];
    end;
  end;
  d.health := next_health;
  d.quarantine_request := next_quarantine_request;
  d.match_stage := next_match;
  if !d.match_stage.valid then
    undefine d.match_stage;
    d.match_stage.valid := false;
  end;
  d.bind := next_bind;
  d.answer_chip := next_answer_chip;
  d.answer_bound := next_answer_bound;
  if next_answer_bound then
    d.answer_entry := next_answer_entry;
    d.answer_l1 := next_answer_l1;
  else
    undefine d.answer_entry;
    undefine d.answer_l1;
  end;
  d.truncate_order := next_order;
  d.done_message := next_done_message;

  -- commit taken at once while no entry is open, pending until the old epoch
  -- has left both uplinks
  if d.commit = COMMIT_REQUESTED & open_entries() = 0 then
    take_commit();
  end;
  if d.commit = COMMIT_TAKEN then
    if !epoch_busy(d.commit_epoch) then
      d.commit := COMMIT_IDLE;
      undefine d.commit_epoch;
    end;
  end;
end;

-- One firing is one clock cycle. The inputs of the cycle are:
--   trigger: 0 none, 1 L1 accept, 2 L1 accept that the faulty chip misses
--   sender: chip whose header arrives, or CHIPS for none
--   regions: record count of that fragment
--   repeat: the header repeats the chip's previous header
--   deadline: the oldest entry still waiting for a chip reaches its deadline
--   force: software quarantines the faulty chip
--   ready: up_ready of each uplink, as a bit mask
--   action: software flips ENABLE of uplink 0 or 1, commits the other map
--     (2), or does nothing (3)
-- To keep the search small, a serializer holds up_ready low and software acts
-- only in cycles without a trigger, header, deadline or forced quarantine.
ruleset trigger: 0..2; sender: chip_or_none_t; regions: region_t; repeat: boolean;
        deadline: boolean; force: boolean; ready_mask: 0..3; action: 0..UPLINKS+1 do
  rule "clock"
    -- The conditions on the inputs alone come first. The verifier tries every
    -- input combination in every state, and this way most of them fail before
    -- the state is read.
    (sender = CHIPS -> regions = 0 & !repeat)
    & (sender < CHIPS & sender != FAULTY_CHIP -> regions = GOOD_REGIONS)
    & (repeat -> sender = FAULTY_CHIP & regions <= 1)
    & !(trigger = 2 & (repeat | force)) & !(repeat & force)
    & (ready_mask = 3 & action > UPLINKS | trigger = 0 & sender = CHIPS & !deadline & !force)
    & (ready_mask = 3 & action > UPLINKS | UPLINK_ACTIONS = 1)

    & (ready_mask = 3 | (d.output[0].words > 0 | d.output[1].words > 0))
    & (d.output[0].words > 0 & d.enabled[0] | ready_mask % 2 = 1)
    & (d.output[1].words > 0 & d.enabled[1] | ready_mask / 2 = 1)
    & (action > UPLINKS | d.software < SOFTWARE_STEPS)
    & (action != UPLINKS | d.commit = COMMIT_IDLE)
    & (trigger = 0 | d.next_trigger < TRIGGERS)
    & (trigger != 2 | d.faults < FAULTS)
    & (sender < CHIPS & !repeat -> oldest_pending(sender) < TRIGGERS & d.fifo_fill[sender] < FIFO_DEPTH)
    & (sender < CHIPS & repeat -> d.faults < FAULTS & !isundefined(d.last_tag[sender])
                                  & d.fifo_fill[sender] < FIFO_DEPTH)
    & (!deadline | next_deadline() < d.fill)
    & (!force | d.faults < FAULTS & d.health[FAULTY_CHIP] = NORMAL)
  ==>
  var ready: array [uplink_t] of boolean;
  begin
    ready[0] := ready_mask % 2 = 1;
    ready[1] := ready_mask / 2 = 1;
    cycle(trigger, sender, regions, repeat, deadline, force, ready, action);
  end;
end;

-- With no further input the block drains within DRAIN_CYCLES. With one
-- serializer holding up_ready low instead, the rest of the block drains as
-- well, and once software disables that uplink everything does. The check
-- leaves the state as it found it.
rule "block drains without input"
  true
==>
var saved: design_t;
    drained: boolean;
    ready: array [uplink_t] of boolean;
    used: array [uplink_t] of boolean;
begin
  saved := d;
  for x: uplink_t do
    ready[x] := true;
    used[x] := false;
  end;
  drained := false;
  for i: 1..DRAIN_CYCLES do
    if !drained then
      for x: uplink_t do
        used[x] := used[x] | d.output[x].words > 0;
      end;
      if settled_except(UPLINKS) then
        drained := true;
      else
        cycle(0, CHIPS, 0, false, false, false, ready, UPLINKS + 1);
      end;
    end;
  end;
  assert drained | settled_except(UPLINKS) "block does not drain without input";

  -- a stall changes nothing where the drain above left that output empty
  for stalled: uplink_t do
    if used[stalled] then
      d := saved;
      for x: uplink_t do ready[x] := x != stalled; end;
      drained := false;
      for i: 1..DRAIN_CYCLES do
        if !drained then
          if settled_except(stalled) then
            drained := true;
          else
            cycle(0, CHIPS, 0, false, false, false, ready, UPLINKS + 1);
          end;
        end;
      end;
      assert drained | settled_except(stalled) "a stalled uplink holds up the other";

      if d.enabled[stalled] then
        d.enabled[stalled] := false;
        if d.output[stalled].words > 0 then
          record_outcome(stalled, d.output[stalled].l1, DISCARDED);
          undefine d.output[stalled];
          d.output[stalled].words := 0;
        end;
      end;
      drained := false;
      for i: 1..DRAIN_CYCLES do
        if !drained then
          if settled_except(UPLINKS) then
            drained := true;
          else
            cycle(0, CHIPS, 0, false, false, false, ready, UPLINKS + 1);
          end;
        end;
      end;
      assert drained | settled_except(UPLINKS) "disabled uplink does not drain";
    end;
  end;
  d := saved;
end;

invariant "page ownership"
  ownership_ok();

invariant "one event per accepted trigger and regions accounted"
  quiescent() ->
    (forall t: trigger_t do d.accepted[t] = (d.outcome[t] != NO_EVENT) end
     & forall c: chip_t do d.unaccounted[c] = 0 end
     & forall p: page_t do d.owner[p] != CHAIN end);

invariant "commit pending while an event of the old epoch is left"
  d.commit = COMMIT_IDLE ->
    (forall e: entry_t do !d.table[e].valid | d.table[e].released | d.table[e].epoch = d.epoch end
     & forall u: uplink_t do
         (d.reader[u].state = IDLE | d.reader[u].epoch = d.epoch)
         & (d.output[u].words = 0 | d.output[u].epoch = d.epoch)
       end);

invariant "no chip waited for while quarantined"
  forall c: chip_t do
    d.health[c] = NORMAL | d.quarantine_request[c]
    | forall e: entry_t do
        !d.table[e].valid | d.table[e].released | d.table[e].chip[c] != WAITING
      end
  end;

-- A commit is taken at an allocation or once no entry is open. A rejected
-- accept takes none, so while the ring is full of old entries the epoch
-- stays, and the commit must not wait once nothing is open.
invariant "pending commit waits only for an open entry"
  d.commit = COMMIT_REQUESTED -> open_entries() > 0;

invariant "epoch moved only at an allocation or with no entry open"
  (d.commit = COMMIT_TAKEN
   & exists e: entry_t do
       d.table[e].valid & !d.table[e].released & d.table[e].epoch = d.commit_epoch
     end)
  -> exists e: entry_t do d.table[e].valid & d.table[e].epoch = d.epoch end;

invariant "event counted sent only when received whole"
  forall t: trigger_t do (d.outcome[t] = SENT) = d.delivered[t] end;
