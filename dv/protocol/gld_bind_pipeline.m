-- Gilding-EVB matcher and event table pipeline, one rule firing per clock cycle

const
  CHIPS: 2;
  ENTRIES: 2;
  TRIGGERS: 2;
  PAGES: 4;
  MAX_REGIONS: 2;
  FIFO_DEPTH: 2;
  FAULTS: 1;
  FAULTY_CHIP: 0;
  GOOD_REGIONS: 1;
  DRAIN_CYCLES: 24;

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

  chip_state_t: enum { WAITING, BOUND, DONE, SKIPPED, TIMED_OUT, QUARANTINED };
  health_t: enum { NORMAL, QUARANTINE, RELEARN };
  answer_t: enum { PENDING, ANSWER_BOUND, ANSWER_DROP };
  owner_t: enum { FREE, SPARE, CHAIN };
  reader_state_t: enum { IDLE, READ_DESCRIPTORS, WALK };

  entry_rec_t: record
    valid: boolean;
    l1: trigger_t;
    bcid: trigger_t;
    expired: boolean;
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
    chip: chip_t;
    l1: trigger_t;
    next: array [chip_t] of page_t;
    left: array [chip_t] of region_t;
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

    reader: reader_t;
    sent_event: array [trigger_t] of boolean;
    last_event: -1..TRIGGERS-1;
    unaccounted: array [chip_t] of total_t;
  end;

var
  d: design_t;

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

function truly_late(c: chip_t; t: trigger_t): boolean;
var k: fill_t;
begin
  if t < head_l1() then return true; end;
  k := find_entry(t);
  return k < d.fill & d.table[slot_of(k)].chip[c] = TIMED_OUT;
end;

function oldest_pending(c: chip_t): trigger_count_t;
begin
  for t: trigger_t do
    if d.pending[c][t] then return t; end;
  end;
  return TRIGGERS;
end;

function next_deadline(): fill_t;
begin
  for i: 0..ENTRIES-1 do
    if i < d.fill & !d.table[slot_of(i)].expired then return i; end;
  end;
  return ENTRIES;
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
    if d.reader.state != IDLE & !isundefined(d.reader.left[c]) & d.reader.left[c] > 0 then
      count_chain(refs, d.reader.next[c], d.reader.left[c]);
    end;
  end;
  for p: page_t do
    if d.owner[p] = FREE & refs[p] != 0 then return false; end;
    if d.owner[p] != FREE & refs[p] != 1 then return false; end;
  end;
  return true;
end;

function quiescent(): boolean;
begin
  if d.next_trigger < TRIGGERS | d.fill > 0 | d.reader.state != IDLE then return false; end;
  if d.match_stage.valid | d.bind.valid | d.answer_chip < CHIPS then return false; end;
  for c: chip_t do
    if d.fifo_fill[c] > 0 | d.writer[c].open | d.done_queue[c].valid then return false; end;
    if oldest_pending(c) < TRIGGERS then return false; end;
    for e: entry_t do
      if d.done_message[c][e] then return false; end;
    end;
  end;
  return true;
end;

startstate
begin
  d.next_trigger := 0;
  d.head := 0;
  d.fill := 0;
  d.faults := 0;
  d.last_event := -1;
  for t: trigger_t do
    d.accepted[t] := false;
    d.rejected[t] := false;
    d.sent_event[t] := false;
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
  undefine d.reader;
  d.reader.state := IDLE;
end;

-- no work inside the block: every open entry waits only for a header or
-- its deadline
function waiting_on_inputs(): boolean;
begin
  if d.match_stage.valid | d.bind.valid | d.answer_chip < CHIPS | d.reader.state != IDLE then
    return false;
  end;
  for c: chip_t do
    if d.quarantine_request[c] | d.health[c] = QUARANTINE then return false; end;
    if d.writer[c].open | d.done_queue[c].valid then return false; end;
    if isundefined(d.writer[c].spare) & exists p: page_t do d.owner[p] = FREE end then
      return false;
    end;
    for i: slot_t do
      if i < d.fifo_fill[c] then return false; end;
    end;
    for e: entry_t do
      if d.done_message[c][e] | d.truncate_order[c][e] then return false; end;
      if d.table[e].valid then
        if d.table[e].chip[c] = BOUND then return false; end;
      end;
    end;
  end;
  return d.fill = 0 | !entry_complete(d.head);
end;

procedure cycle(trigger: 0..2; sender: chip_or_none_t; regions: region_t; repeat: boolean;
                deadline: boolean; force: boolean);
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
  freed: array [page_t] of boolean;
  l1: l1_t;
  k: fill_t;
  e: entry_t;
  c: chip_t;
  p: page_t;
  t: trigger_t;
  won: boolean;
  descriptor_write_entry: entry_t;
  descriptor_write_chip: chip_t;
  descriptor_write: boolean;
  release: boolean;
  granted: boolean;
begin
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
  release := false;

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
        l1 := h.tag - d.offset[c];
        assert l1 < d.next_trigger "tag extension ahead of newest trigger";
        k := find_entry(l1);
        if k < d.fill then
          e := slot_of(k);
        end;
        if k < d.fill & d.table[e].chip[c] = QUARANTINED then
        elsif l1 < head_l1() | (k < d.fill & d.table[e].chip[c] = TIMED_OUT) then
          assert l1 != h.truth | truly_late(c, h.truth) "late for a fragment on time";
        elsif k >= d.fill then
          assert d.rejected[l1] "unmatched header for an accepted trigger";
        elsif d.table[e].chip[c] != WAITING then
          assert l1 != h.truth | h.repeat "duplicate without a repeated header";
        elsif h.bcid != d.table[e].bcid then
          assert l1 != h.truth "desync on a correctly tagged header";
          if k + 1 < d.fill then
            if d.table[slot_of(k + 1)].bcid = h.bcid then
              next_health[c] := QUARANTINE;
              next_quarantine_request[c] := true;
            end;
          end;
        else
          assert l1 = h.truth "bind to the wrong trigger";
          next_bind.drop := false;
          next_bind.entry := e;
          next_bind.l1 := l1;
          next_bind.repeat := h.repeat;
        end;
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
          if next_table[e].chip[x] = WAITING then
            next_table[e].chip[x] := QUARANTINED;
          elsif d.table[e].chip[x] = BOUND & !d.done_message[x][e] then
            next_order[x][e] := true;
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
      won := next_table[b.entry].chip[b.chip] = WAITING;
      assert !won | !next_table[b.entry].expired "fragment bound at or after its deadline";
      if won then
        next_table[b.entry].chip[b.chip] := BOUND;
        for i: 0..ENTRIES-1 do
          if i < d.fill then
            e := slot_of(i);
            if d.table[e].l1 < b.l1 & next_table[e].chip[b.chip] = WAITING then
              next_table[e].chip[b.chip] := SKIPPED;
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
        assert d.table[y].chip[x] = BOUND "done for a chip that is not bound";
        next_table[y].chip[x] := DONE;
      end;
    end;
  end;

  -- bind answer to the writer, registered last cycle
  if d.answer_chip < CHIPS then
    c := d.answer_chip;
    k := FIFO_DEPTH;
    for i: slot_t do
      if k = FIFO_DEPTH & i < d.fifo_fill[c] & d.fifo[c][i].answer = PENDING then k := i; end;
    end;
    assert k < FIFO_DEPTH "bind answer with no fragment waiting";
    if d.answer_bound then
      d.fifo[c][k].answer := ANSWER_BOUND;
      d.fifo[c][k].entry := d.answer_entry;
      d.fifo[c][k].l1 := d.answer_l1;
    else
      d.fifo[c][k].answer := ANSWER_DROP;
      undefine d.fifo[c][k].entry;
      undefine d.fifo[c][k].l1;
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

  -- reader: release handshake reads one descriptor per cycle, then walks
  -- one page per cycle and frees it
  if d.reader.state = IDLE & d.fill > 0 then
    if entry_complete(d.head) then
      d.reader.state := READ_DESCRIPTORS;
      d.reader.chip := 0;
      d.reader.l1 := d.table[d.head].l1;
    end;
  elsif d.reader.state = READ_DESCRIPTORS then
    c := d.reader.chip;
    assert !(descriptor_write & descriptor_write_entry = d.head & descriptor_write_chip = c)
      "descriptor read and write on one address";
    if d.table[d.head].chip[c] = DONE then
      alias desc: d.descriptor[d.head][c] do
        assert desc.valid & desc.l1 = d.table[d.head].l1 "stale descriptor";
        d.reader.left[c] := desc.pages;
        if desc.pages > 0 then
          d.reader.next[c] := desc.head;
        end;
      end;
    else
      d.reader.left[c] := 0;
    end;
    undefine d.descriptor[d.head][c];
    d.descriptor[d.head][c].valid := false;
    if c < CHIPS - 1 then
      d.reader.chip := c + 1;
    else
      d.reader.state := WALK;
      d.reader.chip := 0;
      release := true;
    end;
  elsif d.reader.state = WALK then
    c := d.reader.chip;
    if d.reader.left[c] > 0 then
      p := d.reader.next[c];
      assert d.owner[p] = CHAIN "reader on a page outside a chain";
      assert d.page_l1[p] = d.reader.l1 & d.page_chip[p] = c "region in the wrong event";
      d.unaccounted[c] := d.unaccounted[c] - 1;
      d.reader.left[c] := d.reader.left[c] - 1;
      if d.reader.left[c] > 0 then
        d.reader.next[c] := d.next_page[p];
      else
        undefine d.reader.next[c];
      end;
      freed[p] := true;
    end;
    if d.reader.left[c] = 0 then
      if c < CHIPS - 1 then
        d.reader.chip := c + 1;
      else
        assert d.accepted[d.reader.l1] & !d.sent_event[d.reader.l1] "event sent twice";
        assert d.reader.l1 > d.last_event "event out of L1 ID order";
        d.sent_event[d.reader.l1] := true;
        d.last_event := d.reader.l1;
        undefine d.reader;
        d.reader.state := IDLE;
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

  -- release frees the slot at the end of the handshake; a trigger in the
  -- same cycle still sees the ring full
  if trigger > 0 then
    t := d.next_trigger;
    if d.fill < ENTRIES then
      alias n: next_table[slot_of(d.fill)] do
        n.valid := true;
        n.l1 := t;
        n.bcid := t;
        n.expired := false;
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
  if release then
    undefine next_table[d.head];
    next_table[d.head].valid := false;
    d.head := (d.head + 1) % ENTRIES;
    d.fill := d.fill - 1;
  end;

  if d.faults = FAULTS then
    undefine d.last_tag;
    undefine d.last_truth;
  end;

  -- register updates
  d.table := next_table;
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
end;

-- One firing is one clock cycle. The inputs of the cycle are:
--   trigger: 0 none, 1 L1 accept, 2 L1 accept that the faulty chip misses
--   sender: chip whose header arrives, or CHIPS for none
--   regions: record count of that fragment
--   repeat: the header repeats the chip's previous header
--   deadline: the oldest unexpired entry reaches its deadline
--   force: software quarantines the faulty chip
ruleset trigger: 0..2; sender: chip_or_none_t; regions: region_t; repeat: boolean;
        deadline: boolean; force: boolean do
  rule "clock"
    (trigger = 0 | d.next_trigger < TRIGGERS)
    & (trigger != 2 | d.faults < FAULTS)
    & (sender = CHIPS -> regions = 0 & !repeat)
    & (sender < CHIPS & !repeat -> oldest_pending(sender) < TRIGGERS & d.fifo_fill[sender] < FIFO_DEPTH)
    & (sender < CHIPS & repeat -> sender = FAULTY_CHIP & d.faults < FAULTS & !isundefined(d.last_tag[sender])
                                  & d.fifo_fill[sender] < FIFO_DEPTH & regions <= 1)
    & (sender < CHIPS & sender != FAULTY_CHIP -> regions = GOOD_REGIONS)
    & (!deadline | next_deadline() < d.fill)
    & (!force | d.faults < FAULTS & d.health[FAULTY_CHIP] = NORMAL)
    & !(trigger = 2 & (repeat | force)) & !(repeat & force)
  ==>
  var saved: design_t;
      drained: boolean;
  begin
    cycle(trigger, sender, regions, repeat, deadline, force);

    -- with no further input the block drains within DRAIN_CYCLES
    saved := d;
    drained := false;
    for i: 1..DRAIN_CYCLES do
      if !drained then
        if waiting_on_inputs() then
          drained := true;
        else
          cycle(0, CHIPS, 0, false, false, false);
        end;
      end;
    end;
    assert drained | waiting_on_inputs() "block does not drain without input";
    d := saved;
  end;
end;

invariant "page ownership"
  ownership_ok();

invariant "one event per accepted trigger and regions accounted"
  quiescent() ->
    (forall t: trigger_t do d.accepted[t] = d.sent_event[t] end
     & forall c: chip_t do d.unaccounted[c] = 0 end
     & forall p: page_t do d.owner[p] != CHAIN end);

invariant "no chip waited for while quarantined"
  forall c: chip_t do
    d.health[c] = NORMAL | d.quarantine_request[c]
    | forall e: entry_t do !d.table[e].valid | d.table[e].chip[c] != WAITING end
  end;

