// Tests of the top-level testbench, chosen by +test=NAME

// Directed upset cases. Each pattern is a glob (* and ?) or a substring of
// the instance path of the gld_tmr_reg to flip, for example
// "tb.dut.u_uplink.*u_word*".
typedef struct {
  string name;
  string pattern;
} upset_case_t;

// Uplink output stage and formatter, flipped while a word is held
upset_case_t upset_output_cases[$] = '{
  '{"up_valid", "u_formatter.u_tmr_up_valid"},
  '{"up_data register", "u_formatter.u_tmr_up_data"},
  '{"formatter length counter", "u_formatter.u_tmr_length"},
  '{"formatter word counter", "u_formatter.u_tmr_word_count"}
};

// Settings
task automatic set_strict(bit strict);
  for (int c = 0; c < NumChips; c++) gm_strict_truncation(c, strict);
endtask

task automatic wait_commit_clear(int limit = 20000);
  int unsigned status;
  longint start = cycle;
  do begin
    reg_read(RegStatus, status);
    if (!status[0]) return;
    wait_cycles(20);
  end while (cycle - start < limit);
  tb_error("STATUS.COMMIT_PENDING stayed set");
endtask

// Commit with the timing system quiet around the write, because an accept on
// the commit edge may fall in either epoch
task automatic commit();
  wait_commit_clear();
  trig.hold = 1;
  wait_cycles(4);
  reg_write(RegCtrl, 32'h1);
  wait_cycles(4);
  trig.hold = 0;
endtask

task automatic set_timeout(int unsigned value);
  reg_write(RegTimeout, value);
  commit();
  timeout_cycles = value;
endtask

// Few health errors quarantine nobody, for tests that make errors on purpose
task automatic lenient_health();
  reg_write(RegHealth, 32'h000F_0010);
  commit();
endtask

task automatic run_triggers(int count);
  trig.start(count);
  while (trig.remaining > 0) wait_cycles(10);
endtask

// The last fragment headers of a chip, for the directed checks
function automatic gld_fragment last_sent(int chip);
  return chips[chip].last_built;
endfunction

// Latency growth: how much later than `baseline` cycles after its last
// trailer an event's first word came. Only events with all chips present
// count, so a silent or skipping chip's own events stay out. The largest
// growth is taken over `events` events and means nothing where that is zero.
function automatic int growth_on(int uplink, int baseline, output int events);
  int worst = 0;
  gld_scoreboard b = boards[uplink];
  events = 0;
  foreach (b.event_ids[i]) begin
    int unsigned id = b.event_ids[i];
    int growth;
    if (!growth_measured(uplink, id)) continue;
    growth = int'(b.event_first_cycle[id] - 1 - last_trailer[id]) - baseline;
    if (events == 0 || growth > worst) worst = growth;
    events++;
  end
  return worst;
endfunction

function automatic bit growth_measured(int uplink, int unsigned id);
  gld_scoreboard b = boards[uplink];
  return b.event_all_present.exists(id) && b.event_all_present[id] && last_trailer.exists(id);
endfunction

// The figure of one uplink against one event time. A figure over fewer events
// than `expected` fails, since the largest growth may hide in the ones left out.
function automatic void growth_check(string name, int uplink, int baseline, int expected);
  int events;
  int worst = growth_on(uplink, baseline, events);
  if (events > 0) $display("FIGURE %s=%0d events=%0d", name, worst, events);
  else $display("FIGURE %s=none events=0", name);
  if (events < expected)
    tb_error($sformatf("%s: taken over %0d events, expected at least %0d", name, events, expected));
  if (events > 0 && worst > EventTime)
    tb_error($sformatf("uplink %0d: event latency grew by %0d cycles, more than one event time", uplink, worst));
endfunction

// Single uplink: every event on uplink 0
function automatic void growth_figure(string name, int baseline, int expected);
  growth_check(name, 0, baseline, expected);
endfunction

// The first event behind each silent one on every uplink in use is the one
// that can wait for it, so it must be in the figure. Followers on the silent
// event's own uplink wait for its release, the others must not.
function automatic void growth_followers(int unsigned silent[$], int unsigned map, int baseline, string name);
  int followers[2] = '{0, 0};
  int worst[2] = '{0, 0};
  foreach (silent[k]) begin
    int unsigned own = map[silent[k][3:0]];
    for (int u = 0; u < UplinksBuilt; u++) begin
      int unsigned next = silent[k] + 1;
      int growth, same;
      if (map[15:0] == (u == 0 ? 16'hFFFF : 16'h0000)) continue;
      while (map[next[3:0]] != u) next++;
      if (!growth_measured(u, next)) begin
        tb_error($sformatf("%s: event 0x%08h on uplink %0d, the first behind 0x%08h, is not in the figure", name, next,
                           u, silent[k]));
        continue;
      end
      same = u == own;
      growth = int'(boards[u].event_first_cycle[next] - 1 - last_trailer[next]) - baseline;
      if (followers[same] == 0 || growth > worst[same]) worst[same] = growth;
      followers[same]++;
    end
  end
  $display("%s: in the figure, %0d events right behind a silent one on its uplink (largest growth %0d cycles) and %0d on the other uplink (largest growth %0d cycles)",
           name, followers[1], worst[1], followers[0], worst[0]);
endfunction

// One accept for which the chip sends nothing. With `late_follower` the
// chip's next fragment is empty and comes an event time after the other
// chips' ones. The next event then completes with that header, just as the
// bind releases the silent event ahead of it, which is where the silent event
// delays it most.
task automatic silent_once(int chip, bit late_follower, inout int unsigned silent[$]);
  chips[chip].silent = 1;
  run_triggers(1);
  silent.push_back(trig.next_id - 1);
  chips[chip].silent = 0;
  if (late_follower) begin
    chips[chip].fixed_regions = 0;
    chips[chip].extra_latency_next = EventTime;
    run_triggers(1);
    chips[chip].fixed_regions = -1;
  end
endtask

// Directed: one trigger
task automatic test_single_event();
  bring_up();
  trig.directed.push_back(cycle + 10);
  drain();
  check_counters();
  if (board.events_seen != 1) tb_error($sformatf("%0d events, expected 1", board.events_seen));
endtask

// Each chip with hits alone, the others send empty fragments
task automatic test_chip_alone();
  bring_up();
  for (int alone = 0; alone < NumChips; alone++) begin
    for (int c = 0; c < NumChips; c++) chips[c].mean_regions = c == alone ? 6.0 : 0.0;
    run_triggers(25);
    wait_cycles(400);
  end
  drain();
  check_counters();
endtask

// Random traffic at 1 MHz with random uplink backpressure
task automatic test_random_traffic();
  bring_up();
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 60;
  run_triggers(1500);
  drain();
  check_counters();
endtask

// Long uplink stalls, busy honoured
task automatic test_stall_backpressure();
  bring_up();
  serializer.mode = ReadyStalls;
  run_triggers(1200);
  drain();
  check_counters();
endtask

// Tag wrap with 64 events outstanding, and the 32-bit L1 ID wrapping too
task automatic test_tag_wrap();
  int unsigned occupancy;
  int peak = 0;
  trig.next_id = 32'hFFFF_FF40;
  bring_up();
  trig.honour_busy = 0;
  serializer.hold = 1;
  trig.start(700);
  // Hold the uplink until 64 entries are open, then let it trickle
  while (trig.remaining > 0) begin
    reg_read(RegOccupancy, occupancy);
    if (occupancy[6:0] > peak) peak = occupancy[6:0];
    if (occupancy[6:0] >= 64) begin
      serializer.hold = 0;
      serializer.mode = ReadyRandom;
      serializer.ready_percent = 25;
    end else if (occupancy[6:0] < 60) begin
      serializer.hold = 1;
    end
    wait_cycles(20);
  end
  serializer.hold = 0;
  drain();
  check_counters();
  $display("FIGURE tag_wrap_peak_entries=%0d", peak);
  if (peak < 64) tb_error($sformatf("only %0d entries were open at once, expected 64", peak));
endtask

// Empty and fully masked fragments, partial masks, ToT threshold and a cap
task automatic test_empty_masked();
  bring_up();
  // Chip 0 hits land on four regions that the CAM masks fully
  chips[0].address_base = 'h0100;
  chips[0].address_mask = 'h3;
  for (int i = 0; i < 4; i++) reg_write(RegCam + 'h000 + 4 * i, 32'h80FF_0000 | ('h0100 + i));
  // Chip 2 loses pixels 0 to 3 on two regions
  chips[2].address_base = 'h0200;
  chips[2].address_mask = 'h1;
  for (int i = 0; i < 2; i++) reg_write(RegCam + 'h200 + 4 * i, 32'h800F_0000 | ('h0200 + i));
  reg_write(RegFilter, 32'h0005_0008);
  commit();
  chips[1].mean_regions = 0.0;
  chips[3].mean_regions = 7.0;
  run_triggers(300);
  drain();
  // Cap zero keeps no record
  reg_write(RegFilter, 32'h0000_0000);
  commit();
  run_triggers(40);
  drain();
  check_counters();
endtask

// All four trailers on one edge
task automatic test_same_cycle_trailers();
  int same = 0;
  longint counted = -1;
  bring_up();
  for (int c = 0; c < NumChips; c++) begin
    chips[c].latency_min = 40;
    chips[c].latency_max = 40;
    chips[c].padding_percent = 0;
    if (c > 0) chips[c].clone_source = chips[0];
  end
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 50;
  trig.start(300);
  while (trig.remaining > 0 || !chips_idle()) begin
    gld_fragment f[NumChips];
    for (int c = 0; c < NumChips; c++) f[c] = last_sent(c);
    if (f[0] != null && f[3] != null && f[0].trailer_cycle > 0 && f[0].trailer_cycle == f[1].trailer_cycle &&
        f[0].trailer_cycle == f[2].trailer_cycle && f[0].trailer_cycle == f[3].trailer_cycle &&
        f[0].trailer_cycle != counted) begin
      same++;
      counted = f[0].trailer_cycle;
    end
    wait_cycles(1);
  end
  drain();
  check_counters();
  $display("FIGURE same_cycle_trailer_cycles=%0d", same);
  if (same == 0) tb_error("no edge carried four trailers");
endtask

// The uplink stalls while 300 or more triggers are rejected, then recovers
longint release_cycle;

task automatic test_stall_reject();
  int unsigned rejected;
  longint backlog_words, window_start, window_end, transfers_before;
  bring_up();
  trig.honour_busy = 0;
  serializer.hold = 1;
  run_triggers(64 + 300);
  // Chips keep sending while rejected
  while (!chips_idle()) wait_cycles(10);
  wait_cycles(100);
  reg_read(RegTriggersRejected, rejected);
  $display("FIGURE stall_rejected_triggers=%0d", rejected);
  if (rejected < 256) tb_error($sformatf("only %0d triggers rejected", rejected));
  // Recovery: backlog throughput while the held events drain
  release_cycle = cycle;
  transfers_before = board.transfer_cycles;
  serializer.hold = 0;
  serializer.mode = ReadyAlways;
  window_start = cycle;
  while (board.events_seen < 64 && cycle - window_start < 20000) wait_cycles(1);
  window_end = cycle;
  begin
    real ratio = 100.0 * real'(board.transfer_cycles - transfers_before) / real'(window_end - window_start);
    $display("FIGURE backlog_uplink_busy_percent=%0.2f over %0d cycles", ratio, window_end - window_start);
    if (ratio < 95.0) tb_error($sformatf("uplink busy %0.2f%% with backlog, below 95%%", ratio));
  end
  // Every later event binds all four chips
  run_triggers(300);
  drain();
  check_counters();
endtask

// Fragments around their deadline: just before, one cycle after and later
task automatic test_late_fragment();
  int offsets[$] = '{-30, -12, -6, -3, -1, 0, 1, 2, 3, 5, 8, 12, 20, 40};
  bring_up();
  lenient_health();
  set_timeout(300);
  foreach (offsets[k]) begin
    gld_fragment f;
    // The header's last word lands about 5 cycles after the fragment is ready
    chips[2].latency_min = 300 + offsets[k] - 5;
    chips[2].latency_max = 300 + offsets[k] - 5;
    trig.directed.push_back(cycle + 5);
    wait_cycles(700);
    f = last_sent(2);
    if (f != null && accept_cycles.exists(f.l1id))
      $display("late_fragment: header at deadline plus %0d cycles", f.header_cycle - (accept_cycles[f.l1id] + 300));
  end
  drain();
  check_counters();
endtask

// A chip silent for single triggers, then silent at the end until deadlines pass
task automatic test_silent_chip();
  int close_max = -1;
  int unsigned silent_ids[$];
  bring_up();
  // Phase 1: isolated silent fragments are skipped by the next bind
  for (int k = 0; k < 8; k++) begin
    run_triggers(20);
    silent_once(3, k >= 4, silent_ids);
  end
  run_triggers(20);
  wait_cycles(500);

  // Every event with all four chips talking is measured
  growth_figure("silent_other_latency_growth_cycles", 32, accept_ids.size() - silent_ids.size());
  growth_followers(silent_ids, 32'h0000, 32, "silent_chip");

  // Phase 2: the last triggers close at their deadlines, and their timeouts
  // leave the chip suspect for a health window
  expect_health_normal = 4'b0111;
  chips[3].silent = 1;
  run_triggers(3);
  drain();
  // Only where the uplink was idle at the deadline
  foreach (board.event_ids[i]) begin
    int unsigned id = board.event_ids[i];
    if (i > 0 && id >= trig.next_id - 3 && accept_cycles.exists(id)) begin
      longint deadline = accept_cycles[id] + timeout_cycles;
      int late = int'(board.event_first_cycle[id] - 1 - deadline);
      if (board.event_done_cycle[board.event_ids[i-1]] < deadline && late > close_max) close_max = late;
    end
  end
  if (close_max < 0) tb_error("no silent-chip event closed with the uplink idle");
  $display("FIGURE silent_close_after_deadline_cycles=%0d", close_max);
  if (close_max > 16) tb_error($sformatf("silent-chip event closed %0d cycles after its deadline", close_max));
  check_counters();
endtask

// A chip misses one accept: desync, quarantine, resync and rejoin
task automatic test_skip_trigger();
  int unsigned skipped_id;
  int expected = 0;
  bring_up();
  gm_loose_counters(1);
  expect_health_normal = 4'b1101;
  run_triggers(60);
  skipped_id = trig.next_id;
  chips[1].skip_next = 1;
  run_triggers(1);
  // Its next header carries the skipped tag with the next BCID
  fork
    begin
      int unsigned target = trig.next_id;
      gld_fragment f;
      longint start = cycle;
      do begin
        wait_cycles(1);
        f = last_sent(1);
      end while ((f == null || f.l1id != target || f.header_cycle < 0) && cycle - start < 3000);
      if (f == null || f.header_cycle < 0) tb_error("skip_trigger: no header after the skipped accept");
      if (f != null && f.header_cycle >= 0) begin
        $display("skip_trigger: header of L1 ID 0x%08h with tag 0x%02h at cycle %0d", f.l1id, f.tag, f.header_cycle);
        gm_expect_quarantine(1, f.header_cycle + 4, f.header_cycle + 16 + 8);
        chips[1].rejoin_armed = 1;
        chips[1].rejoin_armed_at = f.header_cycle + 16;
      end
    end
  join_none
  run_triggers(200);
  drain();

  // Chip 1 is present in every event older than the skipped one and in every
  // event accepted after its rejoining header reached the table
  foreach (accept_ids[i])
    if (int'(accept_ids[i] - skipped_id) < 0 || accept_cycles[accept_ids[i]] > chips[1].rejoin_header_cycle + 16)
      expected++;
  growth_figure("skip_latency_growth_cycles", 32, expected);
  if (resync_seen[1].size() != 1) tb_error($sformatf("chip 1 resync_req pulsed %0d times, expected once",
                                                     resync_seen[1].size()));
  if (chips[1].rejoins != 1) tb_error("chip 1 sent no header after its resync");
  check_counters();
endtask

// Lock loss inside a fragment
task automatic lockloss_test(int mode);
  bring_up();
  lenient_health();
  chips[0].mean_regions = 10.0;
  run_triggers(30);
  chips[0].lockloss_next = 1;
  chips[0].lockloss_mode_next = mode;
  run_triggers(60);
  drain();
  gm_expect_counter(0, CntLockLosses, 1, 1);
  gm_expect_counter(0, CntBitErrors, 15, 31);
  gm_expect_counter(0, CntDataOutside, 0, 40);
  // A path that hunts over garbage may slip onto it and lose lock once more
  check_counters();
endtask

// A duplicate header after a bit error
task automatic test_duplicate_header();
  bring_up();
  lenient_health();
  run_triggers(20);
  chips[2].bad_crc_next = 1;
  chips[2].duplicate_next = 1;
  // The others are slow on this trigger, so its entry stays open
  chips[0].extra_latency_next = 400;
  chips[1].extra_latency_next = 400;
  chips[3].extra_latency_next = 400;
  run_triggers(40);
  drain();
  gm_expect_counter(2, CntFragmentsDuplicate, 1, 0);
  gm_expect_counter(2, CntBitErrors, 1, 1);
  check_counters();
endtask

// Two fragments with a bad CRC from every chip in turn
task automatic test_crc_errors();
  bring_up();
  lenient_health();
  run_triggers(10);
  for (int c = 0; c < NumChips; c++) begin
    chips[c].bad_crc_next = 2;
    run_triggers(15);
  end
  drain();
  check_counters();
endtask

// The buffer fills with many large fragments
task automatic test_buffer_fill();
  int unsigned occupancy;
  int peak = 0;
  bring_up();
  set_strict(0);
  for (int c = 0; c < NumChips; c++) chips[c].mean_regions = 18.0;
  trig.honour_busy = 0;
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 40;
  trig.start(400);
  while (trig.remaining > 0) begin
    reg_read(RegOccupancy, occupancy);
    if (occupancy[25:16] > peak) peak = occupancy[25:16];
    wait_cycles(16);
  end
  drain();
  check_counters();
  $display("FIGURE buffer_peak_pages=%0d", peak);
endtask

// Reset in mid-traffic, then every port on the first edge after it
task automatic test_reset_midtraffic();
  int unsigned id;
  bring_up();
  serializer.mode = ReadyRandom;
  trig.start(200);
  wait_cycles(4000);
  // Global reset with traffic running
  trig.remaining = 0;
  foreach (chips[c]) chips[c].flush();
  @(negedge clk);
  reset_low = 1'b1;
  working_from = 1 << 30;
  #1;
  vif.rst_n = 1'b0;
  wait_cycles(3);
  @(negedge clk);
  #2;
  reset_low = 1'b0;
  working_from = cycle + 1 + 2;
  gm_reset(cycle);
  accepts_since_reset = 0;
  events_at_reset = events_seen_all();
  foreach (boards[u]) boards[u].reset();
  uplink_ctrl = 32'h0000_0300;
  apb.queue.delete();
  apb.phase = 0;
  // APB access, L1 accept and link word on the first working edge
  trig.directed.push_back(working_from);
  foreach (chips[c]) chips[c].extra_latency_next = 1500;
  apb.early_from = working_from - 1;
  begin
    int request = apb.post(0, RegId, 0, 0);
    apb.wait_done(request);
    if (apb.done_cycle[request] != working_from)
      tb_error($sformatf("first APB access completed on edge %0d, expected %0d", apb.done_cycle[request],
                         working_from));
  end
  wait_locked();
  run_triggers(200);
  drain();
  check_counters();
endtask

// CTRL.CHIP_RESET on one chip in mid-traffic
task automatic test_chip_reset();
  bring_up();
  lenient_health();
  gm_loose_counters(1);
  expect_health_normal = 4'b1101;
  set_timeout(600);
  run_triggers(50);
  reg_write(RegCtrl, 32'h0000_0200);
  run_triggers(10);
  reg_write(RegCtrl, 32'h0000_0000);
  run_triggers(150);
  drain();
  check_counters();
endtask

// Configuration commits in mid-traffic
task automatic test_commit_midtraffic();
  bring_up();
  chips[1].address_base = 'h0300;
  chips[1].address_mask = 'h7;
  trig.start(1200);
  for (int k = 0; k < 6; k++) begin
    wait_cycles(uniform(2000, 6000));
    reg_write(RegFilter, {4'b0, 12'(uniform(2, 9)), 12'b0, 4'(uniform(0, 6))});
    reg_write(RegTimeout, uniform(1500, 3000));
    reg_write(RegCam + 'h100 + 4 * (k % 8), {1'b1, 7'b0, 8'($urandom), 1'b0, 15'('h0300 + k % 8)});
    commit();
  end
  drain();
  check_counters();
endtask

// Review case: a burst of 24 triggers in about 990 cycles with 15-word fragments
task automatic test_burst_24();
  bring_up();
  for (int c = 0; c < NumChips; c++) begin
    chips[c].fixed_regions = 12;
    chips[c].fixed_hits = 4;
    chips[c].padding_percent = 0;
  end
  trig.mean_gap = 41.0;
  trig.min_gap = 41;
  run_triggers(24);
  trig.mean_gap = 80.0;
  trig.min_gap = 2;
  drain();
  check_counters();
endtask

// Review case: all four chips quarantined together, then released
task automatic test_quarantine_all();
  bring_up();
  expect_health_normal = 4'hF;
  for (int c = 0; c < NumChips; c++) gm_loose_counters(c);
  run_triggers(40);
  reg_write(RegCtrl, 32'h000F_0000);
  run_triggers(30);
  reg_write(RegCtrl, 32'h0000_0000);
  reg_write(RegCtrl, 32'h00F0_0000);
  for (int c = 0; c < NumChips; c++) begin
    chips[c].rejoin_armed = 1;
    chips[c].rejoin_armed_at = cycle;
  end
  run_triggers(200);
  drain();
  for (int c = 0; c < NumChips; c++) if (chips[c].rejoins != 1) tb_error($sformatf("chip %0d never rejoined", c));
  check_counters();
endtask

// Babbling chip 0 and three chips at nominal occupancy
task automatic babble_test(int count);
  int unsigned lost = 0;
  int unsigned value;
  void'($value$plusargs("triggers=%d", count));
  bring_up();
  chips[0].babble = 1;
  chips[0].max_regions = 17;
  chips[0].latency_min = 2;
  chips[0].latency_max = 2;
  gm_strict_truncation(0, 0);
  gm_allow_health_quarantine(0);
  expect_health_normal = 4'b1110;
  run_triggers(count);
  drain();
  for (int c = 1; c < NumChips; c++) begin
    reg_read(RegChipCounters + 'h80 * c + 4 * CntRegionsTruncated, value);
    lost += value;
    reg_read(RegChipCounters + 'h80 * c + 4 * CntRegionsDropped, value);
    lost += value;
  end
  $display("FIGURE babble_good_chip_regions_lost=%0d triggers=%0d", lost, count);
  if (lost != 0) tb_error($sformatf("well-behaved chips lost %0d regions", lost));
  check_counters();
endtask

// Register access rules
task automatic test_registers();
  int unsigned value;
  bring_up();
  apb.check_reads = 1;
  // Reset values
  begin
    int addresses[] = '{RegId, RegCtrl, RegStatus, RegTimeout, RegFilter, RegQuota, RegCredit, RegBusyPages,
                        RegBusyEntries, RegStatusPeriod, RegHealth, RegLockLossLimit};
    foreach (addresses[i]) reg_read(addresses[i], value);
  end
  // Legal, strobed and illegal writes
  reg_write(RegTimeout, 32'h0000_1234);
  reg_write(RegTimeout, 32'h0000_0000);
  reg_write(RegTimeout, 32'h0000_5600, 'b0010);
  reg_write(RegTimeout, 32'h0000_0000, 'b0001);
  reg_read(RegTimeout, value);
  reg_write(RegQuota, 32'h0000_0081);
  reg_write(RegQuota, 32'h0007_0030);
  reg_write(RegQuota, 32'h0000_0080);
  reg_read(RegQuota, value);
  reg_write(RegBusyPages, 32'h0100_0080);
  reg_write(RegBusyEntries, 32'h0020_0010);
  reg_write(RegBusyEntries, 32'h0008_0010);
  reg_read(RegBusyEntries, value);
  reg_write(RegCredit, 32'h0200_0040, 'b1100);
  reg_read(RegCredit, value);
  reg_write(RegFilter, 32'hFFFF_FFFF);
  reg_read(RegFilter, value);
  // Read-only, misaligned and unlisted addresses
  reg_write(RegId, 32'h0);
  reg_write(RegStatus, 32'h0);
  reg_write(RegTriggersAccepted, 32'h1);
  reg_write(RegChipCounters + 4, 32'h1);
  reg_write(RegTimeout + 1, 32'h100);
  reg_read(RegTimeout + 2, value);
  reg_read('h040, value);
  reg_write('h040, 32'h1);
  reg_read('h148, value);
  reg_read('hFFC, value);
  // CAM staging: eight writes, a ninth is refused, reads show the staged value
  for (int i = 0; i < 9; i++) reg_write(RegCam + 'h300 + 4 * i, 32'h8011_0000 | i);
  for (int i = 0; i < 9; i++) reg_read(RegCam + 'h300 + 4 * i, value);
  reg_write(RegTimeout, 32'h0000_07D0);
  reg_write(RegFilter, 32'h00FF_0000);
  reg_write(RegBusyEntries, 32'h0030_0038);
  reg_write(RegQuota, 32'h0003_0030);
  reg_write(RegCredit, 32'h0400_0078);
  commit();
  reg_write(RegCam + 'h300 + 4 * 8, 32'h8022_0008);
  reg_read(RegCam + 'h300 + 4 * 8, value);
  commit();
  // Commit while the previous epoch is pending, with the uplink held so that
  // no event can leave
  serializer.hold = 1;
  gm_uplink_held(1);
  run_triggers(20);
  wait_cycles(200);
  reg_write(RegCtrl, 32'h1);
  reg_write(RegCtrl, 32'h1);
  gm_uplink_held(0);
  serializer.hold = 0;
  drain();
  // Counter clear at idle
  reg_write(RegCtrl, 32'h2);
  apb.check_reads = 0;
  for (int n = 0; n < 6; n++) begin
    reg_read(RegTriggersAccepted + 4 * n, value);
    if (n != 4 && value != 0) tb_error($sformatf("global counter %0d is %0d after COUNTER_CLEAR", n, value));
  end
  gm_reset_counters();
  board.monitor_words = 0;
  board.monitor_packets = 0;
  apb.check_reads = 1;
  check_counters();
endtask

// Readback and status packets sharing the uplink with events
task automatic test_monitoring();
  bring_up();
  reg_write(RegStatusPeriod, 32'd500);
  commit();
  trig.start(400);
  for (int k = 0; k < 40; k++) begin
    wait_cycles(uniform(100, 600));
    chips[k % 4].queue_readback(uniform(0, 'hFFFF), $urandom);
  end
  // A burst of readbacks with the uplink held overflows a queue
  serializer.hold = 1;
  for (int k = 0; k < 10; k++) chips[2].queue_readback('h100 + k, k);
  wait_cycles(200);
  serializer.hold = 0;
  while (trig.remaining > 0) wait_cycles(10);
  reg_write(RegStatusPeriod, 32'd0);
  commit();
  drain();
  for (int c = 0; c < NumChips; c++) begin
    gm_expect_counter(c, CntReadbackOverflows, board.readback_dropped[c] + chips[c].readback_sent.size(),
                      board.readback_dropped[c] + chips[c].readback_sent.size());
  end
  $display("FIGURE monitoring_status_packets=%0d readback_overflows_chip2=%0d", board.status_packets,
           board.readback_dropped[2] + chips[2].readback_sent.size());
  if (board.status_packets == 0) tb_error("no status packet was seen");
  check_counters();
endtask

// Counter checks that do not depend on the model
task automatic expect_counter_value(int chip, int which, int unsigned expected, string name);
  int unsigned value;
  reg_read(RegChipCounters + 'h80 * chip + 4 * which, value);
  if (value != expected) tb_error($sformatf("chip %0d %s is %0d, expected %0d", chip, name, value, expected));
endtask

task automatic expect_counter_range(int chip, int which, int unsigned low, int unsigned high, string name);
  int unsigned value;
  reg_read(RegChipCounters + 'h80 * chip + 4 * which, value);
  if (value < low || value > high)
    tb_error($sformatf("chip %0d %s is %0d, expected %0d to %0d", chip, name, value, low, high));
endtask

function automatic int chip_flags(int unsigned id, int chip);
  if (!board.event_word2.exists(id)) return -1;
  return int'(board.event_word2[id][12+5*chip+:5]);
endfunction

// Set by forked threads. They stay out of the tests' own variables, because
// a fork that writes a task's own variable breaks the coverage build.
longint desync_header = -1;
bit feeding;
int unsigned readback_serial;

// R6 with a backlog: chip 1 answers 12 event times late, misses an accept,
// resyncs, and still has a dozen headers to send when it rejoins
task automatic test_backlog_rejoin();
  longint rejoin_header;
  int unsigned status;
  bit resyncing_seen = 0;
  int quarantined_low = 0, quarantined_high = 0, later = 0, later_present = 0;
  int unsigned dropped, late;
  bit released = $test$plusargs("entries_released");
  bring_up();
  // Chip 3 answers later still, so the entries that hold chip 1 quarantined
  // are open when its backlog arrives. Without it they have left the table.
  if (!released) begin
    chips[3].latency_min = 12 * EventTime + 160;
    chips[3].latency_max = 12 * EventTime + 200;
  end
  // Regular accepts, so that the rejoin header's accept is the 13th newest
  trig.mean_gap = 0.0;
  trig.min_gap = EventTime;
  chips[1].latency_min = 12 * EventTime;
  chips[1].latency_max = 12 * EventTime + 40;
  run_triggers(30);
  chips[1].skip_next = 1;
  run_triggers(1);
  fork
    begin
      int unsigned target = trig.next_id;
      gld_fragment f;
      longint start = cycle;
      do begin
        wait_cycles(1);
        f = last_sent(1);
      end while ((f == null || f.l1id != target || f.header_cycle < 0) && cycle - start < 3000);
      if (f == null || f.header_cycle < 0) tb_error("backlog_rejoin: no header after the skipped accept");
      else begin
        desync_header = f.header_cycle;
        gm_expect_quarantine(1, f.header_cycle + 4, f.header_cycle + 24);
      end
    end
  join_none
  trig.start(80);
  while (chips[1].rejoins == 0 && trig.remaining > 0) begin
    reg_read(RegStatus, status);
    if (status[19:18] == 2'd3) resyncing_seen = 1;
    wait_cycles(40);
  end
  if (!resyncing_seen) tb_error("chip 1 was never seen resyncing");
  // From the rejoin on, the backlog must not move the chip out of normal
  rejoin_header = chips[1].rejoin_header_cycle;
  wait_cycles(20);
  while (trig.remaining > 0) begin
    reg_read(RegStatus, status);
    if (status[19:18] != 2'd0)
      tb_error($sformatf("cycle %0d: chip 1 health state %0d after its rejoin", cycle, status[19:18]));
    wait_cycles(20);
  end
  drain();
  $display("backlog_rejoin: desync header at %0d, resync at %p, rejoin header at %0d", desync_header,
           resync_seen[1], rejoin_header);
  // Headers after the desync: entries allocated before the rejoin hold the chip quarantined
  foreach (chips[1].built[i]) begin
    gld_fragment f = chips[1].built[i];
    longint accepted;
    if (f.header_cycle <= desync_header || !accept_cycles.exists(f.l1id)) continue;
    accepted = accept_cycles[f.l1id];
    if (accepted < rejoin_header + 4) begin
      quarantined_low++;
      quarantined_high++;
    end else if (accepted < rejoin_header + 16) begin
      quarantined_high++;
    end else begin
      later++;
      if (chip_flags(f.l1id, 1) == 1) later_present++;
    end
  end
  $display("FIGURE backlog_rejoin_dropped_headers=%0d to %0d later_events=%0d", quarantined_low, quarantined_high,
           later);
  if (quarantined_low < 12) tb_error($sformatf("only %0d backlog headers after the rejoin, expected 12 or more",
                                               quarantined_low));
  if (later < 10 || later_present != later)
    tb_error($sformatf("chip 1 present in %0d of %0d events allocated after its rejoin", later_present, later));
  if (resync_seen[1].size() != 1) tb_error($sformatf("chip 1 resync_req pulsed %0d times", resync_seen[1].size()));
  reg_read(RegChipCounters + 'h80 * 1 + 4 * CntFragmentsQuarantined, dropped);
  reg_read(RegChipCounters + 'h80 * 1 + 4 * CntFragmentsLate, late);
  $display("backlog_rejoin: chip 1 FRAGMENTS_QUARANTINED %0d, FRAGMENTS_LATE %0d", dropped, late);
  if (!released) begin
    if (dropped < quarantined_low || dropped > quarantined_high || late != 0)
      tb_error($sformatf("chip 1 dropped %0d headers while quarantined and %0d late, expected %0d to %0d and 0",
                         dropped, late, quarantined_low, quarantined_high));
  end else if (dropped + late < quarantined_low || dropped + late > quarantined_high) begin
    tb_error($sformatf("chip 1 dropped %0d headers while quarantined and %0d late, expected %0d to %0d in all",
                       dropped, late, quarantined_low, quarantined_high));
  end
  expect_counter_value(1, CntQuarantines, 1, "QUARANTINES");
  expect_counter_value(1, CntFragmentsDesync, 1, "FRAGMENTS_DESYNC");
  expect_counter_value(1, CntFragmentsDuplicate, 0, "FRAGMENTS_DUPLICATE");
  expect_counter_value(1, CntFragmentsUnmatched, 0, "FRAGMENTS_UNMATCHED");
  expect_counter_value(1, CntTimeouts, 0, "TIMEOUTS");
  expect_counter_value(1, CntCrcErrors, 0, "CRC_ERRORS");
  expect_counter_value(1, CntBitErrors, 0, "BIT_ERRORS");
  expect_counter_value(1, CntLockLosses, 0, "LOCK_LOSSES");
  gm_expect_counter(1, CntQuarantines, 1, 1);
  gm_expect_counter(1, CntFragmentsDesync, 1, 1);
  check_counters();
endtask

// A header already on the link when resync_req goes out reaches the table
// after the chip became resyncing. Its last word came before the request, so
// the rejoin rule passes it over and the chip rejoins with its next header.
task automatic test_resync_stale_header();
  gld_fragment stale;
  longint stale_header = -1, release_edge = -1, pulse;
  int unsigned status;
  bring_up();
  lenient_health();
  set_timeout(400);
  chips[2].latency_min = 30;
  chips[2].latency_max = 30;
  run_triggers(20);
  reg_write(RegCtrl, 32'h0004_0000);
  run_triggers(5);
  reg_write(RegCtrl, 32'h0000_0000);
  // Release so that the write completes on the edge before the header's last word
  trig.start(30);
  while (release_edge < 0 && trig.remaining > 0) begin
    gld_fragment next;
    longint h;
    @(posedge clk);
    h = chips[2].next_header_edge(cycle, next);
    if (h == cycle + 3) begin
      void'(apb.post(1, RegCtrl, 32'h0040_0000, 'hF));
      release_edge = cycle + 2;
      stale = next;
      stale_header = h;
    end
  end
  while (resync_seen[2].size() == 0 && cycle < release_edge + 200) @(posedge clk);
  if (resync_seen[2].size() == 0) begin
    tb_error("resync_stale_header: no resync_req after the release");
    return;
  end
  pulse = resync_seen[2][0];
  $display("resync_stale_header: release write on edge %0d, header of L1 ID 0x%08h at %0d, resync_req at %0d",
           release_edge, stale.l1id, stale_header, pulse);
  if (!(stale_header <= pulse && pulse + 1 <= stale_header + 4))
    tb_error("resync_stale_header: the header did not straddle the resync, the case was not built");

  // The stale header has reached the table and left the chip resyncing
  wait_cycles(int'(stale_header + 24 - cycle));
  reg_read(RegStatus, status);
  $display("resync_stale_header: chip 2 health state %0d at cycle %0d", status[21:20], cycle);
  if (status[21:20] != 2'd3)
    tb_error($sformatf("chip 2 health state %0d after the header that was sent before resync_req, expected resyncing",
                       status[21:20]));
  if (chips[2].rejoins != 0) tb_error("chip 2 rejoined with the header sent before resync_req");

  // The next header rejoins the chip, and every later event is exact
  while (trig.remaining > 0) wait_cycles(10);
  run_triggers(40);
  drain();
  reg_read(RegStatus, status);
  if (status[21:20] != 2'd0)
    tb_error($sformatf("chip 2 health state %0d at the end, expected normal", status[21:20]));
  if (chips[2].rejoins != 1) tb_error($sformatf("chip 2 rejoined %0d times, expected once", chips[2].rejoins));
  expect_counter_value(2, CntQuarantines, 1, "QUARANTINES");
  check_counters();
endtask

// COUNTER_CLEAR with fragments on the links of chips 0 to 2 and events open.
// The clear falls where no accept or uplink word is near it and chip 3's link
// is idle, so those counters are exact; the others are checked as ranges.
task automatic test_clear_midtraffic();
  longint clear_edge, busy_links = 0;
  int request;
  int unsigned value;
  longint chip3_received = 0, accepted_after = 0;
  bring_up();
  for (int c = 0; c < 3; c++) begin
    chips[c].mean_regions = 10.0;
    chips[c].latency_min = 100;
    chips[c].latency_max = 400;
  end
  chips[3].mean_regions = 2.0;
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 70;
  trig.start(400);
  wait_cycles(12000);
  trig.hold = 1;
  forever begin
    gld_fragment last3;
    longint queued = 0;
    @(posedge clk);
    for (int c = 0; c < 3; c++) queued += chips[c].blocks.size();
    // Chips 0 to 2 ran dry before chip 3 went quiet, so let a few more accepts through
    if (queued == 0) begin
      trig.hold = 0;
      wait_cycles(300);
      trig.hold = 1;
      continue;
    end
    last3 = chips[3].built.size() > 0 ? chips[3].built[$] : null;
    if (chips[3].idle() && (last3 == null || (last3.trailer_cycle >= 0 && last3.trailer_cycle < cycle - 60)) &&
        board.packet.size() == 0) break;
  end
  serializer.hold = 1;
  for (int c = 0; c < 3; c++) busy_links += chips[c].blocks.size();
  wait_cycles(8);
  request = apb.post(1, RegCtrl, 32'h2, 'hF);
  apb.wait_done(request);
  clear_edge = apb.done_cycle[request];
  gm_counter_clear_at(clear_edge);
  board.monitor_words = 0;
  board.monitor_packets = 0;
  $display("clear_midtraffic: COUNTER_CLEAR on edge %0d with %0d blocks queued on chips 0 to 2", clear_edge,
           busy_links);
  if (busy_links == 0) tb_error("clear_midtraffic: no chip was sending at the clear");
  wait_cycles(8);
  serializer.hold = 0;
  trig.hold = 0;
  drain();
  // Our own exact figures for the quiet chip and the triggers
  foreach (chips[3].built[i]) if (chips[3].built[i].header_cycle > clear_edge) chip3_received += chips[3].built[i].records.size();
  foreach (accept_cycles[id]) if (accept_cycles[id] > clear_edge) accepted_after++;
  expect_counter_value(3, CntRegionsReceived, chip3_received, "REGIONS_RECEIVED after the clear");
  reg_read(RegTriggersAccepted, value);
  if (value != accepted_after) tb_error($sformatf("TRIGGERS_ACCEPTED %0d after the clear, expected %0d", value,
                                                  accepted_after));
  check_counters();
endtask

// Random traffic with link_valid gaps on every chip
task automatic test_link_gaps();
  bring_up();
  for (int c = 0; c < NumChips; c++) chips[c].valid_percent = 85;
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 60;
  run_triggers(800);
  drain();
  check_counters();
endtask

// CTRL.CHIP_RESET[1] set inside a bound fragment, then cleared with an L1
// accept, an APB access and link words on the first edge after the clear
task automatic test_chip_reset_release();
  gld_fragment cut;
  longint set_edge, clear_edge;
  int request, status_request;
  int unsigned status, value;
  int truncated_events = 0;
  int unsigned clear_accept;
  bring_up();
  lenient_health();
  gm_loose_counters(1);
  expect_health_normal = 4'b1101;
  set_timeout(600);
  chips[1].mean_regions = 16.0;
  run_triggers(30);
  trig.start(60);
  // A fragment of chip 1 bound for some cycles and with blocks still to come
  forever begin
    @(posedge clk);
    cut = chips[1].last_built;
    if (cut != null && cut.header_cycle >= 0 && cycle >= cut.header_cycle + 24 && cut.trailer_cycle < 0 &&
        chips[1].blocks.size() >= 3)
      break;
  end
  request = apb.post(1, RegCtrl, 32'h0000_0200, 'hF);
  apb.wait_done(request);
  set_edge = apb.done_cycle[request];
  wait_cycles(10 * EventTime);
  // Clear: the write completes on the edge after next, the accept and the
  // next transfer's first phase land on the edge after it
  trig.hold = 1;
  wait_cycles(4);
  @(posedge clk);
  request = apb.post(1, RegCtrl, 32'h0000_0000, 'hF);
  status_request = apb.post(0, RegStatus, 0, 0);
  clear_accept = trig.next_id;
  trig.directed.push_back(cycle + 3);
  apb.wait_done(status_request);
  clear_edge = apb.done_cycle[request];
  status = apb.read_data[status_request];
  trig.hold = 0;
  if (apb.done_cycle[status_request] != clear_edge + 2)
    tb_error($sformatf("APB read after the clear completed on edge %0d, write on %0d", apb.done_cycle[status_request],
                       clear_edge));
  if (!accept_cycles.exists(clear_accept) || accept_cycles[clear_accept] != clear_edge + 1)
    tb_error($sformatf("no L1 accept on edge %0d, the first after the clear", clear_edge + 1));
  $display("chip_reset_release: set on edge %0d inside L1 ID 0x%08h (header %0d), cleared on edge %0d", set_edge,
           cut.l1id, cut.header_cycle, clear_edge);
  if (status[11:8] != 4'b1101)
    tb_error($sformatf("STATUS.LOCKED 0x%0h on edge %0d, expected chip 1 hunting and the others locked",
                       status[11:8], clear_edge + 2));
  while (trig.remaining > 0) wait_cycles(10);
  run_triggers(100);
  drain();
  // Every fragment closed as truncated is counted once
  foreach (board.event_word2[id]) if (chip_flags(id, 1) == 5'b00101) truncated_events++;
  if (chip_flags(cut.l1id, 1) != 5'b00101)
    tb_error($sformatf("event 0x%08h: chip 1 flags %05b, expected present and truncated", cut.l1id,
                       chip_flags(cut.l1id, 1)));
  expect_counter_value(1, CntFragmentsTruncated, truncated_events, "FRAGMENTS_TRUNCATED");
  expect_counter_value(1, CntLockLosses, 0, "LOCK_LOSSES");
  // The other chips are untouched
  for (int c = 0; c < NumChips; c++) begin
    if (c == 1) continue;
    expect_counter_value(c, CntRegionsReceived, chips[c].regions_sent, "REGIONS_RECEIVED");
    for (int n = 0; n < NumChipCounters; n++)
      if (n != CntRegionsReceived) expect_counter_value(c, n, 0, $sformatf("counter %0d", n));
  end
  check_counters();
endtask

// Status packets: exact fields and period with the block idle, consistent
// fields in traffic, and one refreshed packet after a long hold
task automatic test_status_fields();
  int period = 300;
  int request;
  longint period_edge, due, hold_start, uplink_release;
  int idle_events, first_status, count;
  bring_up();
  run_triggers(20);
  drain();
  idle_events = int'(board.events_seen);
  reg_write(RegStatusPeriod, period);
  wait_commit_clear();
  request = apb.post(1, RegCtrl, 32'h1, 'hF);
  apb.wait_done(request);
  period_edge = apb.done_cycle[request];
  first_status = board.status_first_cycle.size();
  wait_cycles(5 * period + 40);
  // Idle: every field is known
  count = board.status_first_cycle.size() - first_status;
  if (count != 5) tb_error($sformatf("%0d status packets in five periods", count));
  for (int k = first_status; k < board.status_first_cycle.size(); k++) begin
    longint first = board.status_first_cycle[k];
    if (k == first_status && (first < period_edge + period || first > period_edge + period + 16))
      tb_error($sformatf("first status packet at %0d, due at %0d", first, period_edge + 1 + period));
    if (k > first_status && first - board.status_first_cycle[k-1] != period)
      tb_error($sformatf("status packets at %0d and %0d, period %0d", board.status_first_cycle[k-1], first, period));
    if (board.status_fields[k][0] != 32'h0000_0F00 || board.status_fields[k][1] != 0 ||
        board.status_fields[k][2] != idle_events)
      tb_error($sformatf("idle status packet 0x%08h 0x%08h 0x%08h, expected 0x00000f00 0x00000000 0x%08h",
                         board.status_fields[k][0], board.status_fields[k][1], board.status_fields[k][2],
                         idle_events));
  end
  due = board.status_first_cycle[first_status];
  // Traffic: one packet per period, events sent as of the due cycle
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 70;
  first_status = board.status_first_cycle.size();
  run_triggers(150);
  for (int k = first_status; k < board.status_first_cycle.size(); k++) begin
    longint first = board.status_first_cycle[k];
    longint grid = due + ((first - due) / period) * period;
    int low = 0, high = 0;
    foreach (board.event_ids[i]) begin
      longint done = board.event_done_cycle[board.event_ids[i]];
      if (done < grid - period - 4) low++;
      if (done <= grid + 4) high++;
    end
    if (board.status_fields[k][0][11:8] != 4'hF || board.status_fields[k][0][7:0] != 0)
      tb_error($sformatf("status packet at %0d: word 1 0x%08h", first, board.status_fields[k][0]));
    if (board.status_fields[k][2] < low || board.status_fields[k][2] > high)
      tb_error($sformatf("status packet at %0d: %0d events sent, expected %0d to %0d", first,
                         board.status_fields[k][2], low, high));
  end
  count = board.status_first_cycle.size() - first_status;
  if (count == 0) tb_error("no status packet in traffic");
  drain();
  // A long hold behind an event: one packet, with the contents of the last due cycle
  idle_events = int'(board.events_seen);
  // Start just after a status packet, so that the event is offered first
  count = board.status_first_cycle.size();
  while (board.status_first_cycle.size() == count) wait_cycles(1);
  serializer.hold = 1;
  trig.directed.push_back(cycle + 2);
  while (vif.up_valid[0] !== 1'b1) wait_cycles(1);
  hold_start = cycle;
  first_status = board.status_first_cycle.size();
  wait_cycles(3 * period);
  serializer.hold = 0;
  uplink_release = cycle;
  wait_cycles(100);
  count = board.status_first_cycle.size() - first_status;
  if (count != 1) tb_error($sformatf("%0d status packets after a hold of three periods, expected 1", count));
  else if (board.status_fields[first_status][0] != 32'h0000_0F00 ||
           board.status_fields[first_status][2] != idle_events)
    tb_error($sformatf("status packet after the hold: 0x%08h, %0d events, expected 0x00000f00, %0d",
                       board.status_fields[first_status][0], board.status_fields[first_status][2], idle_events));
  $display("FIGURE status_packets=%0d", board.status_packets);
  reg_write(RegStatusPeriod, 32'd0);
  commit();
  drain();
  check_counters();
endtask

// A burst of readbacks from chip 2 with readbacks from the others, first
// behind a held event, then against a backlog of events
task automatic test_readback_flood();
  int unsigned value;
  int words_event, words_monitor, held_overflows;
  longint uplink_release, window_end, events_at_release;
  int log_start;
  bring_up();
  // Queues of four: nothing can start while an event word waits
  serializer.hold = 1;
  trig.directed.push_back(cycle + 2);
  while (vif.up_valid[0] !== 1'b1) wait_cycles(1);
  for (int k = 0; k < 12; k++) chips[2].queue_readback('h200 + k, 'h5000_0000 + k);
  for (int c = 0; c < NumChips; c++)
    if (c != 2) for (int k = 0; k < 3; k++) chips[c].queue_readback('h300 + k, 'h6000_0000 + 16 * c + k);
  wait_cycles(200);
  for (int c = 0; c < NumChips; c++)
    expect_counter_value(c, CntReadbackOverflows, c == 2 ? 8 : 0, "READBACK_OVERFLOWS behind a held event");
  serializer.hold = 0;
  wait_cycles(200);
  if (board.readback_packets[2] != 4 || chips[2].readback_sent.size() != 8 || board.readback_dropped[2] != 0)
    tb_error($sformatf("chip 2: %0d readbacks delivered, %0d undelivered, expected the first 4 and 8",
                       board.readback_packets[2], chips[2].readback_sent.size()));
  chips[2].readback_sent.delete();
  gm_expect_counter(2, CntReadbackOverflows, 8, 8);
  // With the uplink idle and held, a readback whose first word is offered may
  // or may not count as started
  serializer.hold = 1;
  for (int k = 0; k < 6; k++) chips[1].queue_readback('h400 + k, 'h7000_0000 + k);
  wait_cycles(200);
  reg_read(RegChipCounters + 'h80 * 1 + 4 * CntReadbackOverflows, value);
  held_overflows = int'(value);
  $display("readback_flood: six readbacks with the idle uplink held, %0d overflows", held_overflows);
  if (held_overflows < 1 || held_overflows > 2)
    tb_error($sformatf("%0d readback overflows of six with the uplink held, expected 1 or 2", held_overflows));
  serializer.hold = 0;
  wait_cycles(200);
  if (board.readback_packets[1] != 3 + 6 - held_overflows)
    tb_error($sformatf("chip 1: %0d readbacks delivered", board.readback_packets[1]));
  // Share: events backlogged behind a held uplink, every chip flooding readbacks
  serializer.hold = 1;
  trig.start(70);
  feeding = 1;
  fork
    while (feeding) begin
      for (int c = 0; c < NumChips; c++) begin
        if (chips[c].readback_queue.size() < 2) begin
          readback_serial = readback_serial + 1;
          chips[c].queue_readback('h500 + c, readback_serial);
        end
      end
      wait_cycles(4);
    end
  join_none
  wait_cycles(4400);
  events_at_release = board.events_seen;
  log_start = board.log_type.size();
  uplink_release = cycle;
  serializer.hold = 0;
  while (board.events_seen < events_at_release + 48) wait_cycles(1);
  window_end = cycle;
  feeding = 0;
  // Whole rounds only: from the end of the first monitoring turn to the end of
  // the last one, each turn a run of monitoring packets between event packets
  begin
    int first_end = -1, last_end = -1, turns = 0, longest = 0;
    for (int i = log_start + 1; i < board.log_type.size(); i++) begin
      bit monitor_here = board.log_type[i] != 1;
      bit event_next = i + 1 < board.log_type.size() && board.log_type[i+1] == 1;
      if (board.log_done[i] > window_end) break;
      if (monitor_here && event_next) begin
        if (first_end < 0) first_end = i;
        else turns++;
        last_end = i;
      end
    end
    words_event = 0;
    words_monitor = 0;
    for (int i = first_end + 1; i <= last_end; i++) begin
      if (board.log_type[i] == 1) begin
        words_event += board.log_length[i];
        if (board.log_length[i] > longest) longest = board.log_length[i];
      end else begin
        words_monitor += board.log_length[i];
      end
    end
    $display("FIGURE readback_flood_monitor_words=%0d event_words=%0d rounds=%0d share_percent=%0.2f", words_monitor,
             words_event, turns, 100.0 * words_monitor / (words_monitor + words_event));
    if (turns < 3) tb_error($sformatf("only %0d whole rounds with both classes waiting", turns));
    // Deficit round robin: each class gets its quantum a round, within one packet
    if (words_monitor < 16 * turns - 4 || words_monitor > 16 * turns + 4)
      tb_error($sformatf("monitoring class sent %0d words in %0d rounds, quantum 16", words_monitor, turns));
    if (words_event < 240 * turns - longest || words_event > 240 * turns + longest)
      tb_error($sformatf("event class sent %0d words in %0d rounds, quantum 240", words_event, turns));
    if (16 * words_monitor < words_monitor + words_event - 16 * 4 - longest)
      tb_error("the monitoring class got less than one sixteenth of the uplink with events backlogged");
  end
  while (trig.remaining > 0) wait_cycles(10);
  drain();
  for (int c = 0; c < NumChips; c++)
    gm_expect_counter(c, CntReadbackOverflows, board.readback_dropped[c] + chips[c].readback_sent.size(),
                      board.readback_dropped[c] + chips[c].readback_sent.size());
  check_counters();
endtask

// Upsets. The random ones run an existing test with upsets from the end of
// bring_up on, and every upset test checks TMR_CORRECTIONS at its end.
function automatic int upset_cases_named(upset_case_t cases[$], string group);
  int named = 0;
  foreach (cases[k]) begin
    if (cases[k].pattern == "") tb_error($sformatf("%s: no path pattern for the case \"%s\"", group, cases[k].name));
    else named++;
  end
  if (cases.size() == 0) tb_error($sformatf("%s: no case listed", group));
  return named;
endfunction

// Queued requests of the design review's case T1. A writer's done request
// waits in the writer while the state field of its state register (bits 6:5)
// is closing. A bind answer waits in the filter's answer FIFO while the count
// field of the FIFO's control register (bits 3:0) is nonzero, and the read
// pointer (bits 7:4) names the slot of the oldest answer.
localparam int WriterClosing = 2;

// A held token channel is let go once a token FIFO of 16 holds this many
// tokens (count field, bits 4:0 of its control register), so that no link
// word is lost
localparam int TokenGuard = 12;

// A done request with no other request ahead of it was gone by its fourth
// probe in our runs, and a bind answer by its second, so a request still
// there at the fourth probe was held off
localparam int HeldProbes = 4;

typedef struct {
  string name;
  bit    answer;
  string field;
  int    low;
  int    width;
} upset_queued_t;

// Field registers below the writer, or below the answer FIFO's slot storage
upset_queued_t upset_queued_cases[$] = '{
  '{"done request entry", 0, "u_tmr_frag_entry", 0, 6},
  '{"done request head page", 0, "u_tmr_done_request", 27, 9},
  '{"queued bind answer entry", 1, "u_tmr_slot", 1, 6},
  '{"queued bind answer result", 1, "u_tmr_slot", 7, 3}
};

function automatic gld_upset_target upset_named(string path);
  foreach (upset_targets[i]) if (upset_targets[i].path == path) return upset_targets[i];
  tb_error($sformatf("no protected register named %s", path));
  return null;
endfunction

function automatic string queue_scope(bit answer, int unit);
  if (answer) return $sformatf("tb.dut.g_chip[%0d].u_filter.u_answer_fifo", unit);
  return $sformatf("tb.dut.u_frag_buffer.gen_writer[%0d].u_writer", unit);
endfunction

// Stalls the token channel from a filter to its writer: the filter sees
// out_ready low and the writer sees no token_valid. Nothing that we drove at
// the ports held a bind answer in the answer FIFO past the edge after its
// push, because its header always waits for it at the head of the token
// FIFO. A writer that closes a fragment stalls the channel in the same way.
// Both are input ports, so a release gives them back their drivers at once.
task automatic hold_channel(int chip, bit hold);
`ifdef GLD_TB_UPSET
  case ({chip[1:0], hold})
    3'b001: begin
      force tb.dut.g_chip[0].u_filter.out_ready = 1'b0;
      force tb.dut.u_frag_buffer.gen_writer[0].u_writer.token_valid = 1'b0;
    end
    3'b011: begin
      force tb.dut.g_chip[1].u_filter.out_ready = 1'b0;
      force tb.dut.u_frag_buffer.gen_writer[1].u_writer.token_valid = 1'b0;
    end
    3'b101: begin
      force tb.dut.g_chip[2].u_filter.out_ready = 1'b0;
      force tb.dut.u_frag_buffer.gen_writer[2].u_writer.token_valid = 1'b0;
    end
    3'b111: begin
      force tb.dut.g_chip[3].u_filter.out_ready = 1'b0;
      force tb.dut.u_frag_buffer.gen_writer[3].u_writer.token_valid = 1'b0;
    end
    3'b000: begin
      release tb.dut.g_chip[0].u_filter.out_ready;
      release tb.dut.u_frag_buffer.gen_writer[0].u_writer.token_valid;
    end
    3'b010: begin
      release tb.dut.g_chip[1].u_filter.out_ready;
      release tb.dut.u_frag_buffer.gen_writer[1].u_writer.token_valid;
    end
    3'b100: begin
      release tb.dut.g_chip[2].u_filter.out_ready;
      release tb.dut.u_frag_buffer.gen_writer[2].u_writer.token_valid;
    end
    default: begin
      release tb.dut.g_chip[3].u_filter.out_ready;
      release tb.dut.u_frag_buffer.gen_writer[3].u_writer.token_valid;
    end
  endcase
`else
  tb_error("hold_channel needs the upset file list, whose build reaches the units by name");
`endif
endtask

function automatic bit channel_stalled(int chip);
`ifdef GLD_TB_UPSET
  case (chip)
    0: return tb.dut.u_frag_buffer.gen_writer[0].u_writer.token_valid === 1'b1
              && tb.dut.u_frag_buffer.gen_writer[0].u_writer.token_ready === 1'b0;
    1: return tb.dut.u_frag_buffer.gen_writer[1].u_writer.token_valid === 1'b1
              && tb.dut.u_frag_buffer.gen_writer[1].u_writer.token_ready === 1'b0;
    2: return tb.dut.u_frag_buffer.gen_writer[2].u_writer.token_valid === 1'b1
              && tb.dut.u_frag_buffer.gen_writer[2].u_writer.token_ready === 1'b0;
    default: return tb.dut.u_frag_buffer.gen_writer[3].u_writer.token_valid === 1'b1
              && tb.dut.u_frag_buffer.gen_writer[3].u_writer.token_ready === 1'b0;
  endcase
`else
  return 1'b0;
`endif
endfunction

// Holds all four channels. A writer that refuses a token on an edge must
// see it again on the next, so a channel is taken only 1 ns after an edge
// that sampled it without a refused token. The release also waits 1 ns, to
// keep clear of the flops' sampling.
task automatic hold_writers(bit hold);
  bit held[NumChips];
  if (!hold) begin
    #1;
    for (int c = 0; c < NumChips; c++) hold_channel(c, 0);
    return;
  end
  for (int tries = 0; tries < 40; tries++) begin
    bit stalled[NumChips];
    bit all = 1;
    @(negedge clk);
    for (int c = 0; c < NumChips; c++) stalled[c] = channel_stalled(c);
    @(posedge clk);
    #1;
    for (int c = 0; c < NumChips; c++) begin
      if (!held[c] && !stalled[c]) begin
        hold_channel(c, 1);
        held[c] = 1;
      end
      all &= held[c];
    end
    if (all) return;
  end
  tb_error("token channels not held within 40 cycles");
endtask

// Where a request waits and for how many probes
typedef struct {
  int unit;
  int slot;
  int age;
} upset_queued_seen_t;

// Waits up to `limit` cycles for a request that has been in its queue for
// HeldProbes probes. The probes go out after each edge and the answer comes
// back before any flip of the cycle.
task automatic upset_queued_wait(upset_queued_t c, int preferred, int limit, output upset_queued_seen_t seen);
  gld_upset_target queues[NumChips];
  gld_upset_target tokens[$];
  int age[NumChips];
  int slot[NumChips];
  longint start = cycle;
  seen = '{unit: -1, slot: -1, age: 0};
  foreach (queues[k]) begin
    queues[k] = upset_named({queue_scope(c.answer, k), c.answer ? ".u_tmr_control" : ".u_tmr_state"});
    if (queues[k] == null) return;
    age[k] = 0;
    slot[k] = -1;
    if (c.answer)
      tokens.push_back(upset_named($sformatf("tb.dut.g_chip[%0d].u_filter.u_token_fifo.u_tmr_control", k)));
  end
  forever begin
    bit full = 0;
    @(posedge clk);
    #0.2;
    foreach (queues[k]) queues[k].probe();
    foreach (tokens[k]) tokens[k].probe();
    #0.01;
    foreach (tokens[k]) if (tokens[k].value[4:0] >= TokenGuard) full = 1;
    foreach (queues[k]) begin
      bit [ProbeWidth-1:0] value = queues[k].value;
      bit held = c.answer ? value[3:0] != 0 : value[6:5] == WriterClosing;
      int oldest = c.answer ? int'(value[7:4]) : 0;
      age[k] = !held ? 0 : oldest == slot[k] ? age[k] + 1 : 1;
      slot[k] = held ? oldest : -1;
    end
    // The preferred unit first, else the lowest held one
    if (upset_mode() == ModeWorking) begin
      foreach (age[k])
        if (seen.unit < 0 && age[k] >= HeldProbes) seen = '{unit: k, slot: slot[k], age: age[k]};
      if (age[preferred] >= HeldProbes) seen = '{unit: preferred, slot: slot[preferred], age: age[preferred]};
    end
    if (seen.unit >= 0 || full || cycle - start >= limit) break;
  end
  if (seen.unit < 0) seen = '{unit: 0, slot: slot[0], age: age[0]};
endtask

// Flips one copy of one bit of the case's field in the request that `seen`
// names, in the cycle of the probe. The request must be there and held, so a
// stimulus that no longer holds the queue fails the test.
task automatic upset_queued_flip(upset_queued_t c, int copy, upset_queued_seen_t seen);
  gld_upset_target field;
  upset_t u;
  string scope = queue_scope(c.answer, seen.unit);
  if (seen.age == 0) tb_error($sformatf("cycle %0d: %s: queue of %s empty at the flip", cycle, c.name, scope));
  else if (seen.age < HeldProbes)
    tb_error($sformatf("cycle %0d: %s: request in %s held for %0d probes only at the flip", cycle, c.name, scope,
                       seen.age));
  if (c.answer)
    field = upset_named($sformatf("%s.gen_protected_storage.gen_slot[%0d].%s", scope, seen.slot < 0 ? 0 : seen.slot,
                                  c.field));
  else field = upset_named({scope, ".", c.field});
  if (field == null) return;
  u.target = field;
  u.copy = copy;
  u.bit_index = c.low + $urandom_range(c.width - 1);
  upsets.apply(u, cycle, upset_mode());
endtask

// Fields of done requests held by the descriptor store's round robin, then
// of bind answers held in the answer FIFO
task automatic upset_queued_fields();
  int flips[string], units[string], attempts[string];
  int rounds = 12;

  // One event at a time, with four identical fragments that close on one
  // edge, so that three done requests wait behind the first. The fragments
  // are never empty, because an empty one owns no page.
  for (int c = 0; c < NumChips; c++) begin
    chips[c].latency_min = 40;
    chips[c].latency_max = 40;
    chips[c].padding_percent = 0;
    chips[c].fixed_regions = 4;
    if (c > 0) chips[c].clone_source = chips[0];
  end
  for (int round = 0; round < rounds; round++) begin
    foreach (upset_queued_cases[k]) begin
      upset_queued_t c = upset_queued_cases[k];
      upset_queued_seen_t seen;
      if (c.answer) continue;
      while (!chips_idle()) wait_cycles(10);
      wait_cycles(uniform(20, 80));
      trig.directed.push_back(cycle + 2);
      upset_queued_wait(c, round % NumChips, 400, seen);
      upset_queued_flip(c, round % 3, seen);
      flips[c.name]++;
      attempts[c.name]++;
      units[c.name] |= 1 << seen.unit;
    end
  end
  while (!chips_idle()) wait_cycles(10);
  for (int c = 0; c < NumChips; c++) begin
    chips[c].latency_min = 20;
    chips[c].latency_max = 60;
    chips[c].padding_percent = 10;
    chips[c].fixed_regions = -1;
    chips[c].clone_source = null;
  end

  // Bind answers in random traffic, with the token channels held for up to
  // 24 cycles at a time until an answer has waited HeldProbes probes
  trig.start(400);
  for (int round = 0; round < rounds; round++) begin
    foreach (upset_queued_cases[k]) begin
      upset_queued_t c = upset_queued_cases[k];
      upset_queued_seen_t seen;
      if (!c.answer) continue;
      for (int attempt = 1; attempt <= 200; attempt++) begin
        attempts[c.name]++;
        hold_writers(1);
        upset_queued_wait(c, round % NumChips, 24, seen);
        if (seen.age >= HeldProbes || attempt == 200) break;
        hold_writers(0);
        wait_cycles(uniform(20, 120));
      end
      upset_queued_flip(c, round % 3, seen);
      wait_cycles(1);
      hold_writers(0);
      flips[c.name]++;
      units[c.name] |= 1 << seen.unit;
      wait_cycles(uniform(40, 160));
    end
  end
  while (trig.remaining > 0) wait_cycles(10);

  foreach (upset_queued_cases[k]) begin
    string name = upset_queued_cases[k].name;
    $display("upset: %s: %0d flips in held requests after %0d holds, units 0x%0h", name, flips[name],
             attempts[name], units[name]);
  end
  upset_check("queued done requests and bind answers");
endtask

// The uplink output stage and the formatter counters, flipped while a word
// is offered and held
task automatic upset_output_stage();
  int rounds = 0;
  if (upset_cases_named(upset_output_cases, "output stage") == 0) return;
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 70;
  trig.start(300);
  for (int round = 0; round < 16; round++) begin
    longint start;
    wait_cycles(uniform(100, 400));
    serializer.hold = 1;
    start = cycle;
    while (!(vif.up_valid[0] === 1'b1 && vif.up_ready[0] === 1'b0) && cycle - start < 4000) wait_cycles(1);
    if (vif.up_valid[0] !== 1'b1) begin
      serializer.hold = 0;
      continue;
    end
    foreach (upset_output_cases[k]) begin
      int flipped;
      if (upset_output_cases[k].pattern == "") continue;
      upset_by_path(upset_output_cases[k].pattern, (round + k) % 3, -1, flipped);
      wait_cycles(2);
    end
    if (!(vif.up_valid[0] === 1'b1 && vif.up_ready[0] === 1'b0)) tb_error("output stage: the held word went away");
    else rounds++;
    serializer.hold = 0;
  end
  while (trig.remaining > 0) wait_cycles(10);
  $display("upset: output stage flipped in %0d of 16 rounds with a word held", rounds);
  if (rounds < 8) tb_error($sformatf("output stage: only %0d rounds with a word held", rounds));
  serializer.mode = ReadyAlways;
  upset_check("uplink output stage");
endtask

// Each chain of the reset synchronizer, both stages, in traffic. The vote
// must keep the internal reset off: configuration and counters stay.
task automatic upset_reset_chains(int unsigned timeout_value);
  gld_upset_target sync[$];
  foreach (upset_targets[i]) if (upset_targets[i].kind == KindResetSync) sync.push_back(upset_targets[i]);
  if (sync.size() != 1) begin
    tb_error($sformatf("reset chains: %0d reset synchronizers bound, expected 1", sync.size()));
    return;
  end
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 70;
  trig.start(200);
  wait_cycles(1000);
  for (int chain = 0; chain < 3; chain++) begin
    for (int stage = 0; stage < 2; stage++) begin
      int unsigned accepted_before, accepted_after, value;
      reg_read(RegTriggersAccepted, accepted_before);
      upset_targets_flip(sync, chain, stage);
      wait_cycles(uniform(300, 600));
      reg_read(RegTriggersAccepted, accepted_after);
      reg_read(RegTimeout, value);
      $display("upset: reset chain %0d stage %0d: TRIGGERS_ACCEPTED %0d then %0d", chain, stage + 1, accepted_before,
               accepted_after);
      if (accepted_after < accepted_before)
        tb_error($sformatf("reset chain %0d stage %0d: TRIGGERS_ACCEPTED fell from %0d to %0d", chain, stage + 1,
                           accepted_before, accepted_after));
      if (value != timeout_value)
        tb_error($sformatf("reset chain %0d stage %0d: TIMEOUT 0x%08h, expected 0x%08h", chain, stage + 1, value,
                           timeout_value));
    end
  end
  while (trig.remaining > 0) wait_cycles(10);
  serializer.mode = ReadyAlways;
  upset_check("reset synchronizer chains");
endtask

task automatic test_upset_directed();
  int unsigned timeout_value = 2400;
  // The held token channels delay events past the latency bound, which the
  // tests without a held channel measure
  measure_latency = 0;
  bring_up();
  set_timeout(timeout_value);
  upset_queued_fields();
  upset_output_stage();
  upset_reset_chains(timeout_value);
  drain();
  check_counters();
endtask

// Global reset in traffic with upsets on every edge from a few edges before
// it until its release
task automatic upset_reset_midtraffic(int low_cycles);
  int every = upsets.every;
  upsets.every = 1;
  wait_cycles(6);
  trig.remaining = 0;
  foreach (chips[c]) chips[c].flush();
  @(negedge clk);
  reset_low = 1'b1;
  working_from = 1 << 30;
  #1;
  vif.rst_n = 1'b0;
  wait_cycles(low_cycles);
  @(negedge clk);
  #2;
  reset_low = 1'b0;
  working_from = cycle + 1 + 2;
  gm_reset(cycle);
  accepts_since_reset = 0;
  events_at_reset = board.events_seen;
  board.reset();
  apb.queue.delete();
  apb.phase = 0;
  while (cycle < working_from) @(posedge clk);
  upsets.every = every;
endtask

// Resets in traffic with upsets running across them. The counter is checked
// at the end of every reset interval.
task automatic test_upset_reset();
  bring_up();
  upsets.in_reset = 1;
  serializer.mode = ReadyRandom;
  trig.start(250);
  wait_cycles(8000);
  upset_check("before the first reset");
  for (int k = 1; k <= 2; k++) begin
    upset_reset_midtraffic(4 + 4 * k);
    wait_locked();
    run_triggers(200);
    wait_cycles(1000);
    upset_check($sformatf("after reset %0d", k));
    if (k < 2) begin
      trig.start(250);
      wait_cycles(4000);
    end
  end
  drain();
  check_counters();
endtask

// Every protected register and reset chain flipped once in random traffic.
// Triggers keep coming until the sweep has flipped its last target. With
// +upset_even_map the events alternate between the uplinks, each under its
// own backpressure, and the second uplink's state is flipped only while that
// uplink sends.
task automatic test_upset_sweep();
  bit even_map = $test$plusargs("upset_even_map");
  upsets.sweep = 1;
  bring_up();
  if (even_map) begin
    upset_mark_second_uplink();
    set_map(32'hAAAA);
    uplinks_random(60, 45);
  end else begin
    serializer.mode = ReadyRandom;
    serializer.ready_percent = 60;
  end
  trig.start(1000000);
  while (!upsets.sweep_done()) wait_cycles(10);
  trig.remaining = 0;
  drain();
  check_counters();
  if (even_map) expect_events_on(2'b11, "upset sweep with the even map");
endtask

// The state of the second uplink: its scheduler, job queue, formatter and
// output stage, its reader in the fragment buffer and its release pointer
string upset_second_uplink_patterns[$] = '{
  "tb.dut.u_uplink_sched.g_uplink[1].*",
  "tb.dut.u_frag_buffer.gen_reader[1].*",
  "tb.dut.u_event_core.u_table.u_release.g_pointer[1].*"
};

function automatic void upset_mark_second_uplink();
  int marked = upsets.mark_second_uplink(upset_second_uplink_patterns);
  upset_second_uplink = 1;
  $display("upset: %0d targets of the second uplink", marked);
  if (marked == 0) tb_error("no protected register of the second uplink matches its patterns");
endfunction

// Random upsets in random traffic with the even map
task automatic test_upset_up2_random();
  int triggers = 1500;
  void'($value$plusargs("triggers=%d", triggers));
  bring_up();
  upset_mark_second_uplink();
  set_map(32'hAAAA);
  uplinks_random(60, 45);
  run_triggers(triggers);
  drain();
  check_counters();
  expect_events_on(2'b11, "random upsets with the even map");
endtask

// Chip 1 released with the last word of one of its headers 6 to 0 edges before the
// resync_req pulse. Such a header was on the link before the request, so it must not
// rejoin the chip, which counts anew at the request. The next header rejoins it.
task automatic test_rejoin_after_request();
  int offsets[] = '{-6, -5, -4, -3, -2, -1, 0};
  int unsigned status;
  bring_up();
  set_timeout(600);
  trig.mean_gap = 100.0;
  trig.min_gap = 100;
  chips[1].latency_min = 30;
  chips[1].latency_max = 30;
  run_triggers(4);
  foreach (offsets[i]) begin
    gld_fragment next;
    longint header = -1, posted = -1, pulse;
    int pulses = resync_seen[1].size();
    trig.start(12);
    reg_write(RegCtrl, 32'h0002_0000);
    wait_cycles(250);
    reg_write(RegCtrl, 32'h0000_0000);

    // The release write completes two edges after it is posted, and resync_req follows
    // two edges later
    while (posted < 0 && trig.remaining > 0) begin
      longint target;
      @(posedge clk);
      target = cycle + 4 + offsets[i];
      if (chips[1].next_header_edge(cycle, next) == target) header = target;
      foreach (chips[1].built[j]) if (chips[1].built[j].header_cycle == target) header = target;
      if (header >= 0) begin
        void'(apb.post(1, RegCtrl, 32'h0020_0000, 'hF));
        posted = cycle;
      end
    end
    while (resync_seen[1].size() == pulses && cycle < posted + 50) @(posedge clk);
    if (posted < 0 || resync_seen[1].size() == pulses) begin
      tb_error($sformatf("rejoin_after_request: offset %0d, no release with a header in place", offsets[i]));
      continue;
    end
    pulse = resync_seen[1][$];
    $display("rejoin_after_request: header last word on edge %0d, resync_req on edge %0d", header, pulse);
    if (header - pulse != offsets[i])
      tb_error($sformatf("rejoin_after_request: header %0d edges from resync_req, expected %0d", header - pulse,
                         offsets[i]));

    // The header has reached the table 16 edges after its last word, and the next one is
    // 100 edges away
    wait_cycles(int'(header + 20 - cycle));
    reg_read(RegStatus, status);
    if (status[19:18] != 2'd3)
      tb_error($sformatf("rejoin_after_request: offset %0d, chip 1 health state %0d after the header, expected 3",
                         offsets[i], status[19:18]));
    while (trig.remaining > 0) wait_cycles(10);
  end
  drain();
  if (chips[1].rejoins != offsets.size())
    tb_error($sformatf("chip 1 rejoined %0d times, expected %0d", chips[1].rejoins, offsets.size()));
  expect_counter_value(1, CntQuarantines, offsets.size(), "QUARANTINES");
  check_counters();
endtask

localparam int StatusPeriodIdle = 500;

// Used pages, busy and the status packet with the block idle. The status
// period must be running. Busy is tried at a high mark of one page, so that a
// single page left in use shows on the port as well.
task automatic expect_idle_pages(string where);
  int unsigned occupancy, status;
  int first;
  longint start;
  reg_read(RegOccupancy, occupancy);
  reg_read(RegStatus, status);
  $display("spare_at_close: %s, OCCUPANCY 0x%08h STATUS 0x%08h busy %b", where, occupancy, status, vif.busy);
  if (occupancy[25:16] != 0 || occupancy[6:0] != 0)
    tb_error($sformatf("%s: OCCUPANCY %0d used pages and %0d open entries at idle, expected 0 and 0", where,
                       occupancy[25:16], occupancy[6:0]));
  if (status[1] || vif.busy !== 1'b0) tb_error($sformatf("%s: busy high at idle", where));

  first = board.status_first_cycle.size();
  start = cycle;
  while (board.status_first_cycle.size() < first + 2 && cycle - start < 3 * StatusPeriodIdle) wait_cycles(10);
  if (board.status_first_cycle.size() < first + 2) begin
    tb_error($sformatf("%s: no status packet due after idle", where));
  end else begin
    int unsigned word1 = board.status_fields[first + 1][0], word2 = board.status_fields[first + 1][1];
    if (word2[9:0] != 0 || word2[22:16] != 0 || word1[12])
      tb_error($sformatf("%s: status packet at idle shows %0d used pages, %0d open entries, busy %b", where,
                         word2[9:0], word2[22:16], word1[12]));
  end

  reg_write(RegBusyPages, 32'h0000_0001);
  commit();
  wait_cycles(8);
  reg_read(RegStatus, status);
  if (status[1] || vif.busy !== 1'b0)
    tb_error($sformatf("%s: busy high at idle with BUSY_PAGES.HIGH 1, so a page is still counted used", where));
  reg_write(RegBusyPages, 32'h0180_01C0);
  commit();
endtask

// Wait for a fragment of the chip that the table has bound and whose trailer
// is still a few blocks away
task automatic wait_open_fragment(int chip, output gld_fragment open);
  longint start = cycle;
  forever begin
    @(posedge clk);
    open = chips[chip].last_built;
    if (open != null && open.header_cycle >= 0 && cycle >= open.header_cycle + 24 && open.trailer_cycle < 0 &&
        chips[chip].blocks.size() >= 3)
      return;
    if (cycle - start > 40000) begin
      tb_error($sformatf("chip %0d sent no long fragment to cut", chip));
      open = null;
      return;
    end
  end
endtask

// Empty, fully masked and page-boundary fragments on all chips, then the
// block idle with no page in use. Then again after a chip is quarantined and
// after a chip reset, each inside an open fragment.
task automatic test_spare_at_close();
  // Bits at which a record needs a new page, with and without a word ahead of the records
  int boundaries[] = '{512, 480, 544, 1024, 992, 1056};
  int modes[4];
  gld_fragment open;
  bring_up();
  lenient_health();
  for (int c = 0; c < NumChips; c++)
    for (int i = 0; i < 4; i++) reg_write(RegCam + 'h100 * c + 4 * i, 32'h80FF_0000 | ('h0100 + i));
  reg_write(RegStatusPeriod, StatusPeriodIdle);
  commit();
  trig.mean_gap = 200.0;

  // Traffic in batches, each chip with its own kind of fragment
  for (int batch = 0; batch < 24; batch++) begin
    for (int c = 0; c < NumChips; c++) begin
      int hits = uniform(1, 8);
      modes[c] = uniform(0, 3);
      chips[c].latency_min = uniform(4, 150);
      chips[c].latency_max = chips[c].latency_min + uniform(0, 250);
      chips[c].padding_percent = uniform(0, 30);
      chips[c].address_base = 0;
      chips[c].address_mask = 'h7FFF;
      chips[c].fixed_hits = hits;
      case (modes[c])
        0: chips[c].fixed_regions = 0;
        1: begin
          chips[c].fixed_regions = uniform(1, 8);
          chips[c].address_base = 'h0100;
          chips[c].address_mask = 'h3;
        end
        2: chips[c].fixed_regions = boundaries[uniform(0, boundaries.size() - 1)] / (23 + 4 * hits) + 1;
        default: begin
          chips[c].fixed_regions = -1;
          chips[c].fixed_hits = 0;
        end
      endcase
    end
    $display("spare_at_close: batch %0d modes %p", batch, modes);
    run_triggers(12);
  end
  drain();
  expect_idle_pages("after traffic");

  // Chip 2 quarantined inside a long fragment, then released
  for (int c = 0; c < NumChips; c++) begin
    chips[c].fixed_regions = 0;
    chips[c].fixed_hits = 0;
    chips[c].address_base = 0;
    chips[c].address_mask = 'h7FFF;
  end
  chips[2].fixed_regions = 30;
  chips[2].fixed_hits = 8;
  trig.start(40);
  wait_open_fragment(2, open);
  reg_write(RegCtrl, 32'h0004_0000);
  if (open != null)
    $display("spare_at_close: chip 2 quarantined on edge %0d inside L1 ID 0x%08h (header %0d)", cycle, open.l1id,
             open.header_cycle);
  while (trig.remaining > 0) wait_cycles(10);
  drain();
  expect_idle_pages("chip 2 quarantined");
  reg_write(RegCtrl, 32'h0000_0000);
  reg_write(RegCtrl, 32'h0040_0000);
  chips[2].fixed_regions = -1;
  chips[2].fixed_hits = 0;
  run_triggers(30);
  drain();
  expect_idle_pages("chip 2 released");
  if (chips[2].rejoins != 1) tb_error($sformatf("chip 2 rejoined %0d times, expected once", chips[2].rejoins));

  // Chip 1 reset inside a long fragment
  gm_loose_counters(1);
  expect_health_normal = 4'b1101;
  chips[1].fixed_regions = 30;
  chips[1].fixed_hits = 8;
  trig.start(40);
  wait_open_fragment(1, open);
  reg_write(RegCtrl, 32'h0000_0200);
  if (open != null)
    $display("spare_at_close: chip 1 reset on edge %0d inside L1 ID 0x%08h (header %0d)", cycle, open.l1id,
             open.header_cycle);
  wait_cycles(10 * EventTime);
  while (trig.remaining > 0) wait_cycles(10);
  drain();
  expect_idle_pages("chip 1 in reset");
  reg_write(RegCtrl, 32'h0000_0000);
  for (int c = 0; c < NumChips; c++) chips[c].fixed_regions = c == 1 ? 10 : -1;
  run_triggers(40);
  drain();
  expect_idle_pages("chip 1 out of reset");
  reg_write(RegStatusPeriod, 32'd0);
  commit();
  drain();
  check_counters();
endtask

// Set from the rejoin_meets_quarantine loop and checked at its end
longint present_from[$];
longint present_until[$];

// Force chip 1 into quarantine and release it, then return the edge of the
// last word of its first header after the resync_req pulse, with the APB
// write posted so that it acts `offset` edges after that header
task automatic post_on_rejoin_header(int unsigned ctrl, int offset, output longint header, output longint acting);
  int pulses = resync_seen[1].size();
  longint pulse, posted = -1;
  gld_fragment next;
  header = -1;
  acting = -1;
  reg_write(RegCtrl, 32'h0002_0000);
  wait_cycles(250);
  reg_write(RegCtrl, 32'h0000_0000);
  reg_write(RegCtrl, 32'h0020_0000);
  while (resync_seen[1].size() == pulses && trig.remaining > 0) @(posedge clk);
  if (resync_seen[1].size() == pulses) return;
  pulse = resync_seen[1][$];

  // The write completes two edges after it is posted and acts on the edge after that
  while (posted < 0 && trig.remaining > 0) begin
    @(posedge clk);
    if (header < 0) begin
      longint h = chips[1].next_header_edge(cycle, next);
      if (h > pulse) header = h;
      foreach (chips[1].built[j])
        if (header < 0 && chips[1].built[j].header_cycle > pulse) header = chips[1].built[j].header_cycle;
    end
    if (header >= 0 && cycle == header + offset - 3) begin
      void'(apb.post(1, RegCtrl, ctrl, 'hF));
      posted = cycle;
      acting = cycle + 3;
    end else if (header >= 0 && cycle > header + offset - 3) begin
      return;
    end
  end
endtask

// Wait for chip 1 to rejoin and be normal, then keep a window in which every
// event must hold it present
task automatic settle_rejoined(string where);
  int unsigned status;
  longint start = cycle;
  int rejoins = chips[1].rejoins;
  trig.start(6);
  do begin
    wait_cycles(20);
    reg_read(RegStatus, status);
  end while (status[19:18] != 2'd0 && cycle - start < 3000);
  if (status[19:18] != 2'd0) begin
    tb_error($sformatf("%s: chip 1 health state %0d, never normal again", where, status[19:18]));
    return;
  end
  present_from.push_back(chips[1].rejoin_header_cycle + 16);
  while (trig.remaining > 0) wait_cycles(10);
  present_until.push_back(cycle);
endtask

// A resyncing chip whose first header after the request reaches the table on
// the edge that a FORCE_QUARANTINE write (then a second RELEASE) takes effect.
// The header reaches the table 4 to 16 edges after its last word, so the
// write is swept from 2 to 18 edges after it, one write per header.
task automatic test_rejoin_meets_quarantine();
  int unsigned status;
  int states[int];
  int extra_pulses[int];
  int checked = 0;
  bring_up();
  set_timeout(600);
  trig.mean_gap = 100.0;
  trig.min_gap = 100;
  chips[1].latency_min = 30;
  chips[1].latency_max = 30;
  run_triggers(4);

  // Quarantine against the rejoin: the chip must end quarantined
  for (int offset = 2; offset <= 18; offset++) begin
    longint header, acting;
    trig.start(40);
    post_on_rejoin_header(32'h0002_0000, offset, header, acting);
    if (acting < 0) begin
      tb_error($sformatf("rejoin_meets_quarantine: offset %0d, no header after the resync_req pulse", offset));
      continue;
    end
    wait_cycles(int'(header + 24 - cycle));
    reg_read(RegStatus, status);
    states[offset] = status[19:18];
    $display("rejoin_meets_quarantine: header %0d, FORCE_QUARANTINE acting on edge %0d (+%0d), chip 1 state %0d",
             header, acting, offset, status[19:18]);
    if (status[19:18] != 2'd2)
      tb_error($sformatf({"rejoin_meets_quarantine: FORCE_QUARANTINE acting %0d edges after the rejoin header left ",
                          "chip 1 in health state %0d, expected 2. The specification does not say whether a rejoin ",
                          "or a quarantine on one edge wins, and the model cannot predict the tie."}, offset,
                         status[19:18]));
    reg_write(RegCtrl, 32'h0000_0000);
    reg_write(RegCtrl, 32'h0020_0000);
    settle_rejoined($sformatf("quarantine at +%0d", offset));
    trig.remaining = 0;
    while (!chips[1].idle()) wait_cycles(10);
    wait_cycles(100);
  end

  // A second RELEASE against the rejoin: the chip must end normal and present
  for (int offset = 2; offset <= 18; offset++) begin
    longint header, acting;
    int pulses;
    trig.start(40);
    post_on_rejoin_header(32'h0020_0000, offset, header, acting);
    if (acting < 0) begin
      tb_error($sformatf("rejoin_meets_quarantine: offset %0d, no header after the resync_req pulse", offset));
      continue;
    end
    pulses = resync_seen[1].size();
    wait_cycles(int'(header + 24 - cycle));
    reg_read(RegStatus, status);
    extra_pulses[offset] = 0;
    foreach (resync_seen[1][i]) if (resync_seen[1][i] > acting - 3) extra_pulses[offset]++;
    $display("rejoin_meets_quarantine: header %0d, second RELEASE acting on edge %0d (+%0d), chip 1 state %0d, %0d resync_req",
             header, acting, offset, status[19:18], extra_pulses[offset]);
    settle_rejoined($sformatf("second release at +%0d", offset));
    trig.remaining = 0;
    while (!chips[1].idle()) wait_cycles(10);
    wait_cycles(100);
  end
  drain();

  // Every event accepted once the chip had rejoined holds it present
  if (present_from.size() != 34)
    tb_error($sformatf("rejoin_meets_quarantine: chip 1 normal again after %0d of 34 cases", present_from.size()));
  foreach (present_from[k]) begin
    foreach (accept_cycles[id]) begin
      int flags;
      if (accept_cycles[id] < present_from[k] || accept_cycles[id] > present_until[k]) continue;
      flags = chip_flags(id, 1);
      checked++;
      if (flags != 1)
        tb_error($sformatf("event 0x%08h accepted on edge %0d after chip 1 rejoined: chip 1 flags %05b, expected present",
                           id, accept_cycles[id], flags));
    end
  end
  $display("rejoin_meets_quarantine: %0d events checked for chip 1 present after a rejoin", checked);
  if (checked < 100) tb_error($sformatf("rejoin_meets_quarantine: only %0d events after a rejoin", checked));
  $display("rejoin_meets_quarantine: states after the quarantine %p, resync_req after the second release %p", states,
           extra_pulses);
  check_counters();
endtask

// From random SRAM contents (+sram_random_fill) with nothing injected, every
// error correction counter and status bit stays zero, also where a chip
// times out and its descriptor slot holds power-up bits. The lost pages and the
// guarantee bit are not sticky, so they are read all through the run.
task automatic test_ecc_random_start();
  int unsigned value;
  int triggers = 800;
  int reads = 0;
  void'($value$plusargs("triggers=%d", triggers));
  bring_up();
  serializer.mode = ReadyRandom;
  serializer.ready_percent = 60;
  // Chip 2 now and then silent, so that some entries time out with its
  // descriptor slot never written
  expect_health_normal = 4'b1011;
  fork
    repeat (8) begin
      wait_cycles(uniform(4000, 8000));
      chips[2].silent = 1;
      wait_cycles(100);
      chips[2].silent = 0;
    end
  join_none
  trig.start(triggers);
  while (trig.remaining > 0 || !chips_idle()) begin
    wait_cycles(uniform(200, 600));
    reg_read(RegStatus, value);
    if (value[StatusEccFatal] || value[StatusGuaranteeAtRisk])
      tb_error($sformatf("cycle %0d: STATUS 0x%08h with nothing injected", cycle, value));
    reg_read(RegPagesLost, value);
    if (value != 0) tb_error($sformatf("cycle %0d: PAGES_LOST %0d with nothing injected", cycle, value));
    reg_read(RegEccCorrected, value);
    if (value != 0) tb_error($sformatf("cycle %0d: ECC_CORRECTED %0d with nothing injected", cycle, value));
    reg_read(RegEccUncorrectable, value);
    if (value != 0) tb_error($sformatf("cycle %0d: ECC_UNCORRECTABLE %0d with nothing injected", cycle, value));
    reads++;
  end
  drain();
  check_counters();
  $display("ecc_random_start: registers read %0d times in traffic, %0d corrupted trailers", reads,
           board.corrupted_trailers);
  if (board.corrupted_trailers != 0) tb_error("an event trailer marked a corrupted fragment");
endtask

// Packets with no idle cycle inside, checked by every scoreboard. Random traffic and fragments
// of 4n-3 payload words, first with the reset map and then with both uplinks sending.
longint idle_edges_before[NumUplinks];
longint idle_packets_before[NumUplinks];
longint idle_events_before[NumUplinks];

function automatic void idle_phase_start();
  foreach (boards[u]) begin
    idle_edges_before[u] = boards[u].idle_edges;
    idle_packets_before[u] = boards[u].idle_packets;
    idle_events_before[u] = boards[u].events_seen;
  end
endfunction

function automatic void idle_phase_end(string phase);
  foreach (boards[u])
    $display("packet_no_idle: %s: uplink %0d sent %0d events, up_valid low on %0d edges inside %0d packets", phase, u,
             boards[u].events_seen - idle_events_before[u], boards[u].idle_edges - idle_edges_before[u],
             boards[u].idle_packets - idle_packets_before[u]);
endfunction

// 300 accepts about one event time apart, headers 10 to 120 cycles after them, 0 to 5 records
task automatic no_idle_random(string phase);
  idle_phase_start();
  for (int c = 0; c < NumChips; c++) begin
    chips[c].latency_min = 10;
    chips[c].latency_max = 116;
    chips[c].mean_regions = 2.5;
    chips[c].max_regions = 5;
    chips[c].fixed_regions = -1;
    chips[c].fixed_hits = 0;
    chips[c].padding_percent = 10;
  end
  trig.mean_gap = EventTime;
  trig.min_gap = 2;
  run_triggers(300);
  drain();
  idle_phase_end(phase);
endtask

// Bursts of accepts closer than a fragment's link time, so that every chip sends back to back
// and all four writers take their buffer slots while the reader fetches the first event of the
// burst, which starts on an idle uplink. Records of 1, 4 or 8 hits give payloads of exactly 1,
// 5 or 9 words (27, 156 and 275 bits), whose last buffer word carries one uplink word.
int no_idle_sizes[3];

task automatic no_idle_worst(string phase, int bursts, int burst_length, int gap, int pause);
  int regions[3] = '{1, 4, 5};
  int hits[3] = '{1, 4, 8};
  idle_phase_start();
  for (int c = 0; c < NumChips; c++) begin
    chips[c].latency_min = 8;
    chips[c].latency_max = 8;
    chips[c].padding_percent = 0;
    chips[c].max_regions = 0;
  end
  repeat (bursts) begin
    repeat (burst_length) begin
      for (int c = 0; c < NumChips; c++) begin
        int size = $urandom_range(2);
        chips[c].fixed_regions = regions[size];
        chips[c].fixed_hits = hits[size];
        if (c < 3) no_idle_sizes[size]++;
      end
      trig.directed.push_back(cycle + 1);
      wait_cycles(gap);
    end
    wait_cycles(pause);
  end
  for (int c = 0; c < NumChips; c++) begin
    chips[c].fixed_regions = -1;
    chips[c].fixed_hits = 0;
  end
  drain();
  idle_phase_end(phase);
endtask

task automatic test_packet_no_idle();
  bring_up();
  no_idle_random("reset map, random");
  no_idle_worst("reset map, 4n-3 words", 25, 6, 12, 300);
  set_map(32'hAAAA);
  no_idle_random("map 0xAAAA, random");
  no_idle_worst("map 0xAAAA, 4n-3 words", 25, 6, 12, 300);
  check_counters();
  expect_events_on(2'b11, "packet_no_idle");
  $display("packet_no_idle: chips 0 to 2 sent %0d, %0d and %0d fragments of 1, 5 and 9 payload words",
           no_idle_sizes[0], no_idle_sizes[1], no_idle_sizes[2]);
  foreach (no_idle_sizes[k]) if (no_idle_sizes[k] == 0) tb_error("a fragment size of the worst case was never sent");
endtask

// Matching against the newest accept, rejected ones included. Every chip is silent while
// accepts 0 to 63 fill the table two cycles apart and accept 64 is rejected.
task automatic fill_and_reject(int unsigned timeout_value);
  int unsigned rejected;
  longint start;
  bring_up();
  reg_write(RegHealth, 32'h000F_0001);
  set_timeout(timeout_value);
  for (int c = 0; c < NumChips; c++) begin
    chips[c].silent = 1;
    chips[c].latency_min = 2;
    chips[c].latency_max = 2;
  end
  trig.next_id = 0;
  start = cycle + 4;
  for (int k = 0; k <= 64; k++) trig.directed.push_back(start + 2 * k);
  while (trig.directed.size() > 0) wait_cycles(1);
  wait_cycles(4);
  reg_read(RegTriggersRejected, rejected);
  if (rejected != 1) tb_error($sformatf("TRIGGERS_REJECTED %0d after 65 accepts, expected 1", rejected));
  if (!accept_cycles.exists(64)) tb_error("accept 64 never went out");
endtask

// A fragment with the given tag, BCID and records, queued to leave the chip at once
function automatic gld_fragment chip_fragment(int chip, int unsigned tag, int unsigned bcid, int unsigned truth,
                                               int records, int hits);
  gld_fragment f = new();
  f.l1id = truth;
  f.tag = tag & 'hFF;
  f.bcid = bcid;
  f.padding_percent = 0;
  chips[chip].fixed_regions = records;
  chips[chip].fixed_hits = hits;
  chips[chip].fill_records(f);
  chips[chip].fixed_regions = -1;
  chips[chip].fixed_hits = 0;
  f.ready = cycle;
  chips[chip].pending.push_front(f);
  return f;
endfunction

task automatic wait_trailers(gld_fragment sent[NumChips], string where);
  longint start = cycle;
  foreach (sent[c])
    while (sent[c].trailer_cycle < 0) begin
      if (cycle - start > 500) begin
        tb_error($sformatf("%s: chip %0d fragment not sent", where, c));
        return;
      end
      wait_cycles(1);
    end
endtask

// With the table empty the head is the L1 ID after accept 64, so a header for 64 is late
task automatic test_late_after_reject();
  int unsigned occupancy;
  longint start;
  gld_fragment sent[NumChips];
  fill_and_reject(200);
  start = cycle;
  do begin
    reg_read(RegOccupancy, occupancy);
    if (cycle - start > 5000) begin
      tb_error($sformatf("OCCUPANCY 0x%08h, the entries did not time out", occupancy));
      break;
    end
  end while (occupancy[6:0] != 0);
  wait_cycles(20);
  for (int c = 0; c < NumChips; c++) sent[c] = chip_fragment(c, 64, accept_bcids[64], 64, 2, 1);
  wait_trailers(sent, "late_after_reject");
  wait_cycles(100);
  for (int c = 0; c < NumChips; c++) begin
    expect_counter_value(c, CntFragmentsLate, 1, "FRAGMENTS_LATE");
    expect_counter_value(c, CntFragmentsUnmatched, 0, "FRAGMENTS_UNMATCHED");
    expect_counter_value(c, CntFragmentsDesync, 0, "FRAGMENTS_DESYNC");
    expect_counter_value(c, CntRegionsDropped, 2, "REGIONS_DROPPED");
    expect_counter_value(c, CntTimeouts, 64, "TIMEOUTS");
    expect_counter_value(c, CntQuarantines, 0, "QUARANTINES");
  end
  drain();
  check_counters();
endtask

// Entry 0 leaves and accept 65 takes the ring slot after entry 63. Headers tagged 63 with the
// BCID of accept 64 and then of accept 65 are desyncs only, because the accept after 63 was
// rejected and so has no entry.
task automatic test_desync_after_reject();
  int unsigned occupancy;
  longint start, deadline;
  gld_fragment first[NumChips], second[NumChips];
  fill_and_reject(500);
  start = cycle;
  do begin
    reg_read(RegOccupancy, occupancy);
    if (cycle - start > 2000) begin
      tb_error($sformatf("OCCUPANCY 0x%08h, entry 0 did not time out", occupancy));
      break;
    end
  end while (occupancy[6:0] >= 64);
  trig.directed.push_back(cycle + 1);
  while (!accept_cycles.exists(65)) wait_cycles(1);
  wait_cycles(2);
  for (int c = 0; c < NumChips; c++) first[c] = chip_fragment(c, 63, accept_bcids[64], 63, 1, 2);
  wait_trailers(first, "desync_after_reject");
  wait_cycles(30);
  for (int c = 0; c < NumChips; c++) second[c] = chip_fragment(c, 63, accept_bcids[65], 63, 1, 2);
  wait_trailers(second, "desync_after_reject");
  // Both headers must meet entry 63 still waiting for the chip
  deadline = accept_cycles[63] + 500;
  foreach (second[c])
    if (second[c].header_cycle + 16 >= deadline)
      tb_error($sformatf("chip %0d second header at %0d, too close to the deadline %0d of entry 63", c,
                         second[c].header_cycle, deadline));
  $display("desync_after_reject: accept 65 at %0d, headers at %0d and %0d, entry 63 deadline %0d",
           accept_cycles[65], first[0].header_cycle, second[0].header_cycle, deadline);
  wait_cycles(100);
  for (int c = 0; c < NumChips; c++) begin
    expect_counter_value(c, CntFragmentsDesync, 2, "FRAGMENTS_DESYNC");
    expect_counter_value(c, CntQuarantines, 0, "QUARANTINES");
    expect_counter_value(c, CntFragmentsLate, 0, "FRAGMENTS_LATE");
    expect_counter_value(c, CntFragmentsUnmatched, 0, "FRAGMENTS_UNMATCHED");
    expect_counter_value(c, CntFragmentsQuarantined, 0, "FRAGMENTS_QUARANTINED");
  end
  drain();
  for (int c = 0; c < NumChips; c++)
    if (resync_seen[c].size() != 0)
      tb_error($sformatf("chip %0d resync_req pulsed on %p, expected never", c, resync_seen[c]));
  check_counters();
endtask

task automatic run_test(string name);
  set_strict(1);
  case (name)
    "single_event": begin
      test_single_event();
    end
    "chip_alone": test_chip_alone();
    "random_traffic": test_random_traffic();
    "stall_backpressure": test_stall_backpressure();
    "tag_wrap": test_tag_wrap();
    "empty_masked": test_empty_masked();
    "same_cycle_trailers": test_same_cycle_trailers();
    "stall_reject": test_stall_reject();
    "late_fragment": test_late_fragment();
    "silent_chip": test_silent_chip();
    "skip_trigger": test_skip_trigger();
    "lockloss_trailer_lost": lockloss_test(LocklossNextHeader);
    "lockloss_trailer_survives": lockloss_test(LocklossSameTrailer);
    "lockloss_relock_later": lockloss_test(LocklossOtherTrailer);
    "duplicate_header": test_duplicate_header();
    "crc_errors": test_crc_errors();
    "buffer_fill": test_buffer_fill();
    "reset_midtraffic": test_reset_midtraffic();
    "random_start": test_random_traffic();
    "chip_reset": test_chip_reset();
    "commit_midtraffic": test_commit_midtraffic();
    "burst_24": test_burst_24();
    "quarantine_all": test_quarantine_all();
    "babble_short": babble_test(2000);
    "babble_long": babble_test(100000);
    "registers": test_registers();
    "monitoring": test_monitoring();
    "backlog_rejoin": test_backlog_rejoin();
    "resync_stale_header": test_resync_stale_header();
    "clear_midtraffic": test_clear_midtraffic();
    "link_gaps": test_link_gaps();
    "chip_reset_release": test_chip_reset_release();
    "status_fields": test_status_fields();
    "readback_flood": test_readback_flood();
    "rejoin_after_request": test_rejoin_after_request();
    "spare_at_close": test_spare_at_close();
    "rejoin_meets_quarantine": test_rejoin_meets_quarantine();
    "ecc_random_start": test_ecc_random_start();
`ifdef GLD_TB_ECC
    "ecc_random": test_ecc_random();
    "ecc_up2_random": test_ecc_up2_random();
    "ecc_inject": test_ecc_inject();
    "ecc_inject_partial": test_ecc_inject_partial();
    "ecc_partial_words": test_ecc_partial_words();
    "ecc_double_buffer": test_ecc_double_buffer();
    "ecc_inject_sweep": test_ecc_inject_sweep();
    "ecc_double_link": test_ecc_double_link();
    "ecc_double_fifo": test_ecc_double_fifo();
    "ecc_double_descriptor": test_ecc_double_descriptor();
    "ecc_reclaim": test_ecc_reclaim();
    "ecc_clear_lost": test_ecc_clear_lost();
    "ecc_release_race": test_ecc_release_race();
    "ecc_head_stall": test_ecc_head_stall();
    "ecc_quarantine": test_ecc_quarantine();
`endif
    "upset_random": begin
      upset_test = 1;
      test_random_traffic();
    end
    "upset_backpressure": begin
      upset_test = 1;
      test_stall_backpressure();
    end
    "upset_babble": begin
      upset_test = 1;
      babble_test(2000);
    end
    "upset_reset": begin
      upset_test = 1;
      test_upset_reset();
    end
    "upset_sweep": begin
      upset_test = 1;
      test_upset_sweep();
    end
    "upset_directed": begin
      upset_test = 1;
      test_upset_directed();
    end
    "upset_up2_random": begin
      upset_test = 1;
      test_upset_up2_random();
    end
    "up2_registers": test_up2_registers();
    "up2_random_even": test_up2_random_even();
    "up2_all_uplink1": test_up2_all_uplink1();
    "up2_map_changes": test_up2_map_changes();
    "up2_tag_wrap": test_up2_tag_wrap();
    "up2_silent_chip": test_up2_silent_chip();
    "up2_released_late": test_up2_released_late();
    "up2_reset_midtraffic": test_up2_reset_midtraffic();
    "up2_stall_disable": test_up2_stall_disable();
    "up2_disable_midpacket": test_up2_disable_midpacket();
    "up2_stall_reject": test_up2_stall_reject();
    "up2_monitor_move": test_up2_monitor_move();
    "up2_latency": test_up2_latency();
    "up2_babble": test_up2_babble();
    "gls_two_uplinks": test_gls_two_uplinks();
    "up2_mix": test_up2_mix();
    "packet_no_idle": test_packet_no_idle();
    "up2_random_late_answers": test_up2_random_late_answers();
    "up2_answer_bursts": test_up2_answer_bursts();
    "up2_backlog_bursts": test_up2_backlog_bursts();
    "late_after_reject": test_late_after_reject();
    "desync_after_reject": test_desync_after_reject();
    "up2_port_saturated": test_up2_port_saturated();
    "epoch_edges": test_epoch_edges();
    "epoch_status": test_epoch_status();
    "epoch_full_table": test_epoch_full_table();
    "epoch_random": test_epoch_random();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
endtask
