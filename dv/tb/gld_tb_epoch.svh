// Tests of the configuration epoch at the ports, chosen by +test=NAME

// The epoch-bound registers of one commit, with at most one CAM write
typedef struct {
  int unsigned timeout;
  int unsigned filter;
  int unsigned map;
  int unsigned cam_address;
  int unsigned cam_value;
} epoch_setting_t;

// Every commit the block took, with the edge that completed its write. An accept on that edge or
// later belongs to it, an earlier one to the commit before (specification, Configuration and
// epochs). The first entry stands for the configuration the test started from.
longint         epoch_edges[$];
epoch_setting_t epoch_settings[$];
bit             epoch_status_base;
int             epoch_refused;
// Checked events, and those whose accept lay within one edge of a commit edge
int             epoch_events_checked;
int             epoch_events_near;

function automatic epoch_setting_t epoch_setting(int unsigned timeout, int unsigned filter, int unsigned map,
                                                 int unsigned cam_address = 0, int unsigned cam_value = 0);
  epoch_setting_t s;
  s.timeout = timeout;
  s.filter = filter;
  s.map = map;
  s.cam_address = cam_address;
  s.cam_value = cam_value;
  return s;
endfunction

function automatic int unsigned epoch_filter(int threshold, int cap);
  return {4'b0, 12'(cap), 12'b0, 4'(threshold)};
endfunction

// Starts the log from the active configuration, with the block idle and no commit pending
task automatic epoch_start(epoch_setting_t active);
  int unsigned status;
  wait_commit_clear();
  reg_read(RegStatus, status);
  epoch_status_base = status[2];
  epoch_edges.delete();
  epoch_settings.delete();
  epoch_edges.push_back(0);
  epoch_settings.push_back(active);
  epoch_refused = 0;
endtask

// Shadow writes only, which are allowed while a commit is pending
task automatic epoch_write(epoch_setting_t s);
  reg_write(RegTimeout, s.timeout);
  reg_write(RegFilter, s.filter);
  reg_write(RegUplinkMap, s.map);
  reg_write(RegCredit, 32'h0400_0000 | rate_for_map(s.map));
  if (s.cam_address != 0) reg_write(s.cam_address, s.cam_value);
endtask

// The commit write alone. The edge that completed it and whether it was refused come back.
task automatic epoch_post_commit(output longint commit_edge, output bit refused);
  int request = apb.post(1, RegCtrl, 32'h1, 'hF);
  apb.wait_done(request);
  commit_edge = apb.done_cycle[request];
  refused = apb.error_seen[request];
endtask

function automatic void epoch_taken(longint commit_edge, epoch_setting_t s);
  epoch_edges.push_back(commit_edge);
  epoch_settings.push_back(s);
  if (s.timeout > timeout_cycles) timeout_cycles = s.timeout;
endfunction

// A commit while STATUS.COMMIT_PENDING was read clear must be taken
task automatic epoch_commit_clear(epoch_setting_t s, output longint commit_edge);
  bit refused;
  epoch_post_commit(commit_edge, refused);
  if (refused) tb_error($sformatf("cycle %0d: commit refused with COMMIT_PENDING read clear", commit_edge));
  else epoch_taken(commit_edge, s);
endtask

// The epoch of an accept on edge `t`
function automatic int epoch_of(longint t);
  for (int k = epoch_edges.size() - 1; k > 0; k--) if (t >= epoch_edges[k]) return k;
  return 0;
endfunction

// Offset of edge `t` from the nearest commit edge, for commits after the first entry
function automatic int epoch_offset(longint t);
  longint best = 1 << 30;
  for (int k = 1; k < epoch_edges.size(); k++) begin
    longint offset = t - epoch_edges[k];
    if ((offset < 0 ? -offset : offset) < (best < 0 ? -best : best)) best = offset;
  end
  return int'(best);
endfunction

// STATUS.EPOCH once every commit so far has been taken
task automatic epoch_check_status(string where);
  int unsigned status;
  bit expected = epoch_status_base ^ ((epoch_edges.size() - 1) % 2);
  reg_read(RegStatus, status);
  if (status[2] != expected)
    tb_error($sformatf("%s: STATUS.EPOCH %0d after %0d commits, expected %0d", where, status[2],
                       epoch_edges.size() - 1, expected));
endtask

function automatic bit epoch_event_seen(int unsigned id);
  foreach (boards[u]) if (boards[u].event_chip_headers.exists(id)) return 1;
  return 0;
endfunction

// Every event against the epoch of its accept edge: its uplink from the epoch's map, each chip's
// kept records within the epoch's region cap, and with `slow_chip` set, that chip present exactly
// when the epoch's timeout is long enough for its readout latency.
function automatic void epoch_check_events(int slow_chip = -1, int unsigned slow_timeout = 0);
  epoch_events_checked = 0;
  epoch_events_near = 0;
  foreach (boards[u]) begin
    foreach (boards[u].event_ids[i]) begin
      int unsigned id = boards[u].event_ids[i];
      epoch_setting_t s;
      int k, offset;
      if (!accept_cycles.exists(id)) begin
        tb_error($sformatf("event 0x%08h on uplink %0d has no accept", id, u));
        continue;
      end
      k = epoch_of(accept_cycles[id]);
      s = epoch_settings[k];
      offset = epoch_offset(accept_cycles[id]);
      epoch_events_checked++;
      if (offset >= -1 && offset <= 1) epoch_events_near++;
      if (s.map[id[3:0]] != u)
        tb_error($sformatf("event 0x%08h accepted on edge %0d (commit edge %0d) on uplink %0d, its epoch's map 0x%04h names uplink %0d",
                           id, accept_cycles[id], offset, u, s.map[15:0], s.map[id[3:0]]));
      for (int c = 0; c < NumChips; c++) begin
        bit [31:0] header = boards[u].event_chip_headers[id][32*c+:32];
        if (header[24:13] > s.filter[27:16])
          tb_error($sformatf("event 0x%08h accepted on edge %0d (commit edge %0d): chip %0d kept %0d records, its epoch's cap is %0d",
                             id, accept_cycles[id], offset, c, header[24:13], s.filter[27:16]));
        if (c == slow_chip && header[25] != (s.timeout >= slow_timeout))
          tb_error($sformatf("event 0x%08h accepted on edge %0d (commit edge %0d): slow chip %0d %s with its epoch's timeout %0d",
                             id, accept_cycles[id], offset, c, header[25] ? "present" : "missing", s.timeout));
      end
    end
  end
  $display("epoch: %0d events checked against %0d commits, %0d accepted within one edge of a commit edge",
           epoch_events_checked, epoch_edges.size() - 1, epoch_events_near);
endfunction

task automatic wait_table_empty(int limit = 20000);
  int unsigned occupancy;
  longint start = cycle;
  do begin
    reg_read(RegOccupancy, occupancy);
    if (occupancy[6:0] == 0) return;
    wait_cycles(10);
  end while (cycle - start < limit);
  tb_error($sformatf("the table did not empty in %0d cycles (OCCUPANCY 0x%08h)", limit, occupancy));
endtask

// Accepts placed on planned edges must have happened there
function automatic void epoch_expect_accepts(longint planned[$], string where);
  foreach (planned[p]) begin
    bit found = 0;
    for (int i = accept_ids.size() - 1; i >= 0 && i >= accept_ids.size() - 12; i--)
      if (accept_cycles[accept_ids[i]] == planned[p]) found = 1;
    if (!found) tb_error($sformatf("%s: no accept on the planned edge %0d", where, planned[p]));
  end
endfunction

// A commit on edge E with accepts planned relative to E, written with the APB idle: the write is
// posted two edges before it completes
task automatic epoch_commit_at(epoch_setting_t s, int offsets[$], string where);
  longint base, commit_edge, planned[$];
  wait_cycles(1);
  base = cycle;
  foreach (offsets[k]) begin
    trig.directed.push_back(base + 6 + offsets[k]);
    planned.push_back(base + 6 + offsets[k]);
  end
  wait_cycles(4);
  epoch_commit_clear(s, commit_edge);
  if (commit_edge != base + 6) tb_error($sformatf("%s: commit completed on edge %0d, planned %0d", where, commit_edge, base + 6));
  while (cycle <= planned[$] + 1) wait_cycles(1);
  epoch_expect_accepts(planned, where);
endtask

// Commit edges with accepts on the edge before, on it and after, against four configurations that
// differ in the uplink map, the deadline, the ToT threshold, the region cap and a CAM entry
localparam int EpochSlowLatency = 420;
localparam int EpochPatterns = 7;

// Offsets from the commit edge, and whether the table is empty before the first of them
function automatic void epoch_pattern(int pattern, output int offsets[$], output bit empty);
  empty = pattern < 5;
  case (pattern)
    0: offsets = '{-1};
    1: offsets = '{0};
    2: offsets = '{1};
    3: offsets = '{-1, 1};
    4: offsets = '{-2, 0};
    5: offsets = '{-2, 0, 2};
    default: offsets = '{-3, -1, 1, 3};
  endcase
endfunction

task automatic test_epoch_edges();
  epoch_setting_t settings[4];
  int order[8] = '{1, 0, 2, 3, 1, 2, 0, 3};
  int rounds = 8 * EpochPatterns;
  int near_planned = 0;
  void'($value$plusargs("epoch_rounds=%d", rounds));
  bring_up();
  lenient_health();
  foreach (chips[c]) begin
    chips[c].regions_low = 3;
    chips[c].regions_high = 6;
  end
  chips[1].address_base = 'h0300;
  chips[1].address_mask = 'h3;
  // Chip 3 answers after the short deadline and well before the long one
  chips[3].latency_min = EpochSlowLatency;
  chips[3].latency_max = EpochSlowLatency + 40;
  settings[0] = epoch_setting(2000, 32'h00FF_0000, 32'h0000, RegCam + 'h100, 32'h0000_0301);
  settings[1] = epoch_setting(300, epoch_filter(7, 2), 32'hFFFF, RegCam + 'h100, 32'h80F0_0301);
  settings[2] = epoch_setting(300, epoch_filter(3, 4), 32'h0000, RegCam + 'h100, 32'h800F_0302);
  settings[3] = epoch_setting(2000, epoch_filter(9, 255), 32'hAAAA, RegCam + 'h100, 32'h0000_0301);
  epoch_start(settings[0]);
  for (int r = 0; r < rounds; r++) begin
    int offsets[$];
    bit empty;
    string where;
    epoch_pattern(r % EpochPatterns, offsets, empty);
    where = $sformatf("round %0d, offsets %p%s", r, offsets, empty ? ", table empty" : "");
    foreach (offsets[k]) near_planned += offsets[k] >= -1 && offsets[k] <= 1;
    epoch_write(settings[order[r % 8]]);
    wait_commit_clear();
    epoch_check_status($sformatf("round %0d", r));
    if (empty) begin
      wait_table_empty();
    end else begin
      // An older entry stays open across the commit
      trig.directed.push_back(cycle + 3);
      wait_cycles(40);
    end
    // A later accept of the new epoch, so that the commit is surely taken by the next round
    offsets.push_back(60);
    epoch_commit_at(settings[order[r % 8]], offsets, where);
  end
  wait_commit_clear();
  epoch_check_status("end");
  drain();
  check_counters();
  foreach (accept_ids[i])
    if (!epoch_event_seen(accept_ids[i])) tb_error($sformatf("no event for accept 0x%08h", accept_ids[i]));
  epoch_check_events(3, 1000);
  if (epoch_events_near != near_planned)
    tb_error($sformatf("%0d events accepted within one edge of a commit, planned %0d", epoch_events_near, near_planned));
endtask

// STATUS.EPOCH and COMMIT_PENDING: a commit taken at once with no entry open, one that waits for
// the next allocated accept, refused commits while one is pending, and rejected accepts at a
// full table, which take no commit
task automatic test_epoch_status();
  int unsigned status, occupancy, rejected_before, rejected;
  epoch_setting_t s;
  longint commit_edge, start, sent_before, events_before;
  bit refused, epoch_now;
  int accepts_planned = 0, rejected_planned = 0;
  bring_up();
  foreach (chips[c]) begin
    chips[c].regions_low = 0;
    chips[c].regions_high = 2;
  end
  epoch_start(epoch_setting(2000, 32'h00FF_0000, 32'h0000));

  // Table empty: taken at once
  reg_read(RegStatus, status);
  epoch_now = status[2];
  s = epoch_setting(1900, epoch_filter(2, 255), 32'h0000);
  epoch_write(s);
  epoch_commit_clear(s, commit_edge);
  wait_cycles(4);
  reg_read(RegStatus, status);
  if (status[2] == epoch_now) tb_error("commit with the table empty: STATUS.EPOCH did not toggle at once");
  wait_commit_clear();
  epoch_check_status("empty table");

  // Three events complete and taken by the held uplink's scheduler, none open: taken at once,
  // pending until they are sent, and a second commit refused meanwhile. With one uplink in use a
  // released entry's slot is freed at once, so OCCUPANCY reads zero.
  serializers[0].hold = 1;
  gm_uplink_held(1);
  events_before = boards[0].events_seen;
  for (int k = 0; k < 3; k++) trig.directed.push_back(cycle + 5 + 100 * k);
  accepts_planned += 3;
  wait_cycles(700);
  reg_read(RegOccupancy, occupancy);
  if (occupancy[6:0] != 0 || boards[0].events_seen != events_before)
    tb_error($sformatf("three events held: OCCUPANCY 0x%08h and %0d events sent, expected none allocated and none sent",
                       occupancy, boards[0].events_seen - events_before));
  reg_read(RegStatus, status);
  epoch_now = status[2];
  s = epoch_setting(1800, epoch_filter(4, 255), 32'h0000);
  epoch_write(s);
  epoch_commit_clear(s, commit_edge);
  wait_cycles(4);
  reg_read(RegStatus, status);
  if (status[2] == epoch_now) tb_error("commit with every entry released: STATUS.EPOCH did not toggle at once");
  if (!status[0]) tb_error("commit with three events unsent: COMMIT_PENDING clear");
  epoch_write(epoch_setting(1700, epoch_filter(6, 255), 32'hFFFF));
  epoch_post_commit(commit_edge, refused);
  if (!refused) tb_error($sformatf("cycle %0d: commit while COMMIT_PENDING was set was taken", commit_edge));
  else epoch_refused++;
  wait_cycles(4);
  reg_read(RegStatus, status);
  if (status[2] == epoch_now) tb_error("a refused commit toggled STATUS.EPOCH");
  gm_uplink_held(0);
  serializers[0].hold = 0;
  wait_commit_clear();
  epoch_check_status("three released events");

  // Twelve events held: the scheduler takes at most five, so seven or more stay open and the
  // commit waits for the next allocated accept. The new map sends that accept's event to uplink 1.
  serializers[0].hold = 1;
  gm_uplink_held(1);
  for (int k = 0; k < 12; k++) trig.directed.push_back(cycle + 5 + 30 * k);
  accepts_planned += 12;
  wait_cycles(700);
  reg_read(RegOccupancy, occupancy);
  if (occupancy[6:0] < 7 || occupancy[6:0] > 11)
    tb_error($sformatf("twelve events held: OCCUPANCY 0x%08h, expected 7 to 11 entries", occupancy));
  reg_read(RegStatus, status);
  epoch_now = status[2];
  s = epoch_setting(2000, epoch_filter(1, 255), 32'hFFFF);
  epoch_write(s);
  epoch_commit_clear(s, commit_edge);
  wait_cycles(60);
  reg_read(RegStatus, status);
  if (status[2] != epoch_now) tb_error("commit with entries open and no accept: STATUS.EPOCH toggled");
  if (!status[0]) tb_error("commit with twelve events unsent: COMMIT_PENDING clear");
  trig.directed.push_back(cycle + 3);
  accepts_planned++;
  wait_cycles(10);
  reg_read(RegStatus, status);
  if (status[2] == epoch_now) tb_error("STATUS.EPOCH did not toggle at the first accept after the commit");
  gm_uplink_held(0);
  serializers[0].hold = 0;
  wait_commit_clear();
  epoch_check_status("twelve open events");

  // A full table on uplink 1, 64 entries allocated and up to five more taken by the scheduler:
  // accepts after the commit are rejected and take none, and the first one allocated after some
  // slots are freed takes it, with the new map's uplink 0
  serializers[1].hold = 1;
  gm_uplink_held(1);
  reg_read(RegTriggersRejected, rejected_before);
  for (int k = 0; k < 70; k++) trig.directed.push_back(cycle + 5 + 6 * k);
  accepts_planned += 70;
  wait_cycles(2400);
  reg_read(RegOccupancy, occupancy);
  reg_read(RegTriggersRejected, rejected);
  if (occupancy[6:0] != 64 || rejected < rejected_before + 1 || rejected > rejected_before + 6)
    tb_error($sformatf("70 accepts with uplink 1 held: OCCUPANCY 0x%08h and %0d rejected, expected 64 and 1 to 6",
                       occupancy, rejected - rejected_before));
  rejected_planned += rejected - rejected_before;
  rejected_before = rejected;
  reg_read(RegStatus, status);
  epoch_now = status[2];
  s = epoch_setting(1900, epoch_filter(3, 255), 32'h0000);
  epoch_write(s);
  epoch_commit_clear(s, commit_edge);
  for (int k = 0; k < 3; k++) trig.directed.push_back(cycle + 5 + 10 * k);
  accepts_planned += 3;
  rejected_planned += 3;
  wait_cycles(40);
  reg_read(RegTriggersRejected, rejected);
  if (rejected != rejected_before + 3)
    tb_error($sformatf("%0d of three accepts at the full table rejected", rejected - rejected_before));
  reg_read(RegStatus, status);
  if (status[2] != epoch_now) tb_error("rejected accepts after a commit toggled STATUS.EPOCH");
  serializers[1].hold = 0;
  start = cycle;
  sent_before = boards[1].events_seen;
  while (boards[1].events_seen < sent_before + 8 && cycle - start < 5000) wait_cycles(1);
  serializers[1].hold = 1;
  wait_cycles(40);
  reg_read(RegOccupancy, occupancy);
  if (occupancy[6:0] >= 64 || occupancy[6:0] < 40)
    tb_error($sformatf("after eight events sent: OCCUPANCY 0x%08h, expected 40 to 63 entries", occupancy));
  reg_read(RegStatus, status);
  if (status[2] != epoch_now) tb_error("slots freed with entries still open: STATUS.EPOCH toggled");
  trig.directed.push_back(cycle + 3);
  accepts_planned++;
  wait_cycles(10);
  reg_read(RegTriggersRejected, rejected);
  if (rejected != rejected_before + 3) tb_error("the accept after slots were freed was rejected");
  rejected_before = rejected;
  reg_read(RegStatus, status);
  if (status[2] == epoch_now) tb_error("STATUS.EPOCH did not toggle at the first allocated accept after the commit");
  gm_uplink_held(0);
  serializers[1].hold = 0;
  wait_commit_clear();
  epoch_check_status("full table");

  // A commit at a full table whose every later accept is rejected, then the table drains and a
  // second commit follows before any accept: the accepts after it take the second configuration.
  // Whether the first one toggled STATUS.EPOCH when the table emptied is left open, so the
  // expected value is taken again afterwards.
  serializers[0].hold = 1;
  for (int k = 0; k < 70; k++) trig.directed.push_back(cycle + 5 + 6 * k);
  accepts_planned += 70;
  wait_cycles(2400);
  reg_read(RegOccupancy, occupancy);
  reg_read(RegTriggersRejected, rejected);
  if (occupancy[6:0] != 64) tb_error($sformatf("70 accepts with uplink 0 held: OCCUPANCY 0x%08h", occupancy));
  rejected_planned += rejected - rejected_before;
  rejected_before = rejected;
  s = epoch_setting(1900, epoch_filter(5, 3), 32'hFFFF);
  epoch_write(s);
  epoch_commit_clear(s, commit_edge);
  for (int k = 0; k < 2; k++) trig.directed.push_back(cycle + 5 + 10 * k);
  accepts_planned += 2;
  rejected_planned += 2;
  wait_cycles(40);
  reg_read(RegTriggersRejected, rejected);
  if (rejected != rejected_before + 2)
    tb_error($sformatf("%0d of two accepts at the full table rejected", rejected - rejected_before));
  rejected_before = rejected;
  serializers[0].hold = 0;
  wait_table_empty();
  wait_commit_clear();
  s = epoch_setting(2000, epoch_filter(2, 4), 32'h5555);
  epoch_write(s);
  epoch_commit_clear(s, commit_edge);
  for (int k = 0; k < 10; k++) trig.directed.push_back(cycle + 5 + 50 * k);
  accepts_planned += 10;
  wait_cycles(600);
  wait_commit_clear();
  reg_read(RegStatus, status);
  $display("epoch: STATUS.EPOCH toggled %s for the commit whose accepts were all rejected",
           (status[2] ^ epoch_status_base ^ ((epoch_edges.size() - 1) % 2)) ? "not at all" : "as well");
  epoch_status_base = status[2] ^ ((epoch_edges.size() - 1) % 2);

  drain();
  check_counters();
  if (accept_ids.size() != accepts_planned) tb_error($sformatf("%0d accepts, planned %0d", accept_ids.size(),
                                                               accepts_planned));
  if (events_seen_all() != accepts_planned - rejected_planned)
    tb_error($sformatf("%0d events, expected %0d", events_seen_all(), accepts_planned - rejected_planned));
  epoch_check_events();
endtask

// A random configuration. Chips 1 and 2 send from eight regions each, so that CAM entries hit.
function automatic epoch_setting_t epoch_random_setting(bit short_timeouts);
  int unsigned maps[] = '{32'h0000, 32'hFFFF, 32'hAAAA, 32'h5555, 32'h0001, 32'h8888, 32'h00FF};
  int chip = uniform(1, 2);
  int unsigned map = $urandom_range(maps.size()) == maps.size() ? $urandom & 'hFFFF : maps[$urandom_range(maps.size() - 1)];
  int unsigned timeout = short_timeouts && $urandom_range(1) ? uniform(150, 600) : uniform(1500, 3000);
  int cap = $urandom_range(2) == 0 ? 255 : uniform(0, 6);
  return epoch_setting(timeout, epoch_filter(uniform(0, 9), cap), map, RegCam + 'h100 * chip + 4 * uniform(0, 7),
                       {$urandom_range(1) == 1, 7'b0, 8'($urandom), 1'b0, 15'('h0100 * chip + uniform(0, 7))});
endfunction

function automatic void epoch_narrow_chips();
  for (int c = 1; c <= 2; c++) begin
    chips[c].address_base = 'h0100 * c;
    chips[c].address_mask = 'h7;
  end
endfunction

// Bursts of accepts two to three cycles apart that fill the table to 64 entries with both uplinks
// held and go a few accepts past it, the L1 ID and the tags wrapping. A new configuration is
// committed at a random accept of a burst whenever none is pending, also once the table is full,
// and otherwise a commit is tried and must be refused. Between bursts the uplinks drain part of
// the table, and a commit there is taken by the next burst's first allocated accept.
task automatic epoch_burst_commit(int position, output bit taken);
  epoch_setting_t s = epoch_random_setting(0);
  longint commit_edge;
  bit refused;
  longint first = trig.accepts_sent;
  epoch_write(s);
  while (trig.accepts_sent < first + position && trig.remaining > 0) wait_cycles(1);
  epoch_post_commit(commit_edge, refused);
  taken = !refused;
  if (refused) tb_error($sformatf("cycle %0d: commit refused with COMMIT_PENDING read clear", commit_edge));
  else epoch_taken(commit_edge, s);
endtask

task automatic test_epoch_full_table();
  int unsigned status, occupancy;
  int peak = 0, bursts = 30, full_commits = 0, pause_commits = 0;
  longint commit_edge, held_since;
  bit refused, taken;
  int near_accepted = 0, near_rejected = 0, shortest = 1 << 30, epochs_short = 0;
  void'($value$plusargs("epoch_bursts=%d", bursts));
  trig.next_id = 32'hFFFF_FE80;
  bring_up();
  lenient_health();
  foreach (chips[c]) begin
    chips[c].regions_low = 0;
    chips[c].regions_high = 3;
  end
  epoch_narrow_chips();
  epoch_start(epoch_setting(2000, 32'h00FF_0000, 32'h0000));
  trig.honour_busy = 0;
  trig.mean_gap = 2.0;
  for (int b = 0; b < bursts; b++) begin
    int length, free_entries, target;
    hold_uplinks(1);
    held_since = cycle;
    wait_cycles(24);
    reg_read(RegOccupancy, occupancy);
    free_entries = 64 - int'(occupancy[6:0]);
    length = free_entries + uniform(1, 4);
    reg_read(RegStatus, status);
    trig.start(length);
    if (!status[0]) begin
      // A third of the commits come once the table is full
      int position = $urandom_range(2) == 0 ? uniform(free_entries, length - 1) : uniform(0, length - 1);
      epoch_burst_commit(position, taken);
      if (taken && position >= free_entries) full_commits++;
    end else begin
      // Nothing has left since the hold, so the commit is still pending
      wait_cycles(uniform(0, 2 * length));
      gm_uplink_held(1);
      epoch_post_commit(commit_edge, refused);
      gm_uplink_held(0);
      if (!refused)
        tb_error($sformatf("cycle %0d: commit taken while COMMIT_PENDING was set with both uplinks held", commit_edge));
      else epoch_refused++;
    end
    while (trig.remaining > 0) wait_cycles(2);
    reg_read(RegOccupancy, occupancy);
    if (occupancy[6:0] > peak) peak = occupancy[6:0];

    // Drain to a random depth while the chips catch up
    uplinks_random(60, 50);
    hold_uplinks(0);
    target = $urandom_range(3) == 0 ? 0 : uniform(8, 48);
    forever begin
      bit lagging = 0;
      wait_cycles(20);
      foreach (chips[c]) if (chips[c].pending.size() > 4) lagging = 1;
      reg_read(RegOccupancy, occupancy);
      if (!lagging && occupancy[6:0] <= target) break;
    end
    reg_read(RegStatus, status);
    if (!status[0] && $urandom_range(1)) begin
      epoch_setting_t s = epoch_random_setting(0);
      epoch_write(s);
      epoch_commit_clear(s, commit_edge);
      pause_commits++;
    end
  end
  drain();
  check_counters();
  epoch_check_events();

  // Accepts on the edge before, on and after each commit edge, and the shortest epoch in accepts
  for (int k = 1; k < epoch_edges.size(); k++) begin
    int in_epoch = 0;
    foreach (accept_ids[i]) begin
      longint t = accept_cycles[accept_ids[i]];
      if (t >= epoch_edges[k] - 1 && t <= epoch_edges[k] + 1) begin
        if (epoch_event_seen(accept_ids[i])) near_accepted++;
        else near_rejected++;
      end
      if (epoch_of(t) == k) in_epoch++;
    end
    if (k + 1 < epoch_edges.size()) begin
      if (in_epoch < shortest) shortest = in_epoch;
      if (in_epoch <= 8) epochs_short++;
    end
  end
  $display("FIGURE epoch_full_table_commits=%0d in_bursts=%0d at_full_table=%0d between_bursts=%0d refused=%0d near_accepted=%0d near_rejected=%0d shortest_epoch=%0d epochs_of_8_or_fewer=%0d peak_entries=%0d accepts=%0d",
           epoch_edges.size() - 1, epoch_edges.size() - 1 - pause_commits, full_commits, pause_commits, epoch_refused,
           near_accepted, near_rejected, shortest, epochs_short, peak, accept_ids.size());
  if (peak < 64) tb_error($sformatf("only %0d entries were open at once, expected 64", peak));
  if (epoch_edges.size() - 1 - pause_commits < 8) tb_error("fewer than eight commits inside bursts");
  if (full_commits == 0) tb_error("no commit at a full table");
  if (pause_commits == 0) tb_error("no commit between bursts");
  if (epoch_refused == 0) tb_error("no commit was refused while one was pending");
  if (near_accepted < 5) tb_error($sformatf("only %0d allocated accepts within one edge of a commit", near_accepted));
  if (near_rejected == 0) tb_error("no rejected accept within one edge of a commit");
  if (trig.next_id >= 32'hFFFF_FE80) tb_error("the L1 ID did not wrap");
endtask

// Random commits under random traffic: timeouts short and long, a slow chip now and then, filters,
// CAM entries and maps, with about half of the commit edges given an accept within two edges
task automatic test_epoch_random();
  int unsigned status;
  longint commit_edge, base;
  int commits_aimed = 0, triggers = 2000;
  void'($value$plusargs("triggers=%d", triggers));
  bring_up();
  lenient_health();
  foreach (chips[c]) chips[c].mean_regions = 3.0;
  epoch_narrow_chips();
  chips[3].latency_max = 300;
  uplinks_random(70, 60);
  epoch_start(epoch_setting(2000, 32'h00FF_0000, 32'h0000));
  trig.mean_gap = 40.0;
  trig.start(triggers);
  while (trig.remaining > 0) begin
    epoch_setting_t s;
    wait_cycles(uniform(20, 1200));
    reg_read(RegStatus, status);
    if (status[0]) continue;
    s = epoch_random_setting(1);
    epoch_write(s);
    reg_read(RegStatus, status);
    if (status[0]) begin
      tb_error("COMMIT_PENDING set again with no commit written");
      continue;
    end
    if ($urandom_range(1)) begin
      // The timing system is held for the random accepts and one accept is placed near the edge
      trig.hold = 1;
      wait_cycles(1);
      base = cycle;
      trig.directed.push_back(base + 6 + int'($urandom_range(4)) - 2);
      wait_cycles(4);
      epoch_commit_clear(s, commit_edge);
      if (commit_edge != base + 6) tb_error($sformatf("commit completed on edge %0d, planned %0d", commit_edge, base + 6));
      wait_cycles(4);
      trig.hold = 0;
      commits_aimed++;
    end else begin
      epoch_commit_clear(s, commit_edge);
    end
  end
  drain();
  check_counters();
  epoch_check_events();
  $display("FIGURE epoch_random_commits=%0d aimed=%0d events_near_commit=%0d events=%0d", epoch_edges.size() - 1,
           commits_aimed, epoch_events_near, epoch_events_checked);
  if (epoch_edges.size() - 1 < 20) tb_error($sformatf("only %0d commits", epoch_edges.size() - 1));
  if (epoch_events_near < 10) tb_error($sformatf("only %0d events accepted within one edge of a commit", epoch_events_near));
endtask
