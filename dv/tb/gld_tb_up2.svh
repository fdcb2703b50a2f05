// Tests of the two uplinks, chosen by +test=NAME

// Map and credit rate, committed together
function automatic int unsigned rate_for_map(int unsigned map);
  int bits = $countones(map[15:0]);
  return 1920 / (bits > 8 ? bits : 16 - bits);
endfunction

task automatic set_map(int unsigned map, bit quiet = 1);
  reg_write(RegUplinkMap, map);
  reg_write(RegCredit, 32'h0400_0000 | rate_for_map(map));
  if (quiet) begin
    commit();
  end else begin
    wait_commit_clear();
    reg_write(RegCtrl, 32'h1);
  end
endtask

task automatic set_uplink_ctrl(int unsigned value);
  reg_write(RegUplinkCtrl, value);
endtask

function automatic void uplinks_random(int percent0, int percent1);
  serializers[0].mode = ReadyRandom;
  serializers[0].ready_percent = percent0;
  serializers[1].mode = ReadyRandom;
  serializers[1].ready_percent = percent1;
endfunction

function automatic void hold_uplinks(bit hold);
  foreach (serializers[u]) serializers[u].hold = hold;
endfunction

task automatic read_discarded(output int unsigned discarded[NumUplinks]);
  reg_read(RegEventsDiscarded0, discarded[0]);
  reg_read(RegEventsDiscarded1, discarded[1]);
endtask

// Every uplink named in the mask must have carried events
function automatic void expect_events_on(bit [1:0] mask, string where);
  foreach (boards[u]) begin
    if (mask[u] && boards[u].events_seen == 0) tb_error($sformatf("%s: no event on uplink %0d", where, u));
    if (!mask[u] && boards[u].events_seen != 0)
      tb_error($sformatf("%s: %0d events on uplink %0d, expected none", where, boards[u].events_seen, u));
  end
  $display("%s: %0d events on uplink 0, %0d on uplink 1", where, boards[0].events_seen, boards[1].events_seen);
endfunction

// Random traffic with the even map, each uplink with its own backpressure
task automatic test_up2_random_even();
  bring_up();
  set_map(32'hAAAA);
  uplinks_random(60, 45);
  run_triggers(1500);
  drain();
  check_counters();
  expect_events_on(2'b11, "even map");
endtask

// Every event on uplink 1, status packets on uplink 0
task automatic test_up2_all_uplink1();
  bring_up();
  reg_write(RegStatusPeriod, 32'd700);
  set_map(32'hFFFF);
  uplinks_random(50, 65);
  run_triggers(1000);
  reg_write(RegStatusPeriod, 32'd0);
  commit();
  drain();
  check_counters();
  expect_events_on(2'b10, "map 0xFFFF");
  if (boards[0].status_packets == 0) tb_error("no status packet on uplink 0");
  if (boards[1].monitor_packets != 0) tb_error($sformatf("%0d monitoring packets on uplink 1", boards[1].monitor_packets));
endtask

// Maps changed by commits while accepts keep coming, an accept on the commit edge included
task automatic test_up2_map_changes();
  int unsigned maps[] = '{32'hAAAA, 32'h0001, 32'hFFFF, 32'h8888, 32'h5555, 32'h0000, 32'h7777, 32'hAAAA};
  bring_up();
  uplinks_random(65, 55);
  trig.start(1800);
  foreach (maps[k]) begin
    wait_cycles(uniform(1500, 4000));
    // Now and then an accept is placed on the edge that completes the commit write
    if (k % 2 == 1) begin
      wait_commit_clear();
      reg_write(RegUplinkMap, maps[k]);
      reg_write(RegCredit, 32'h0400_0000 | rate_for_map(maps[k]));
      wait_commit_clear();
      // The write completes two edges after it is posted
      trig.directed.push_back(cycle + 2 + (k / 2) % 2);
      reg_write(RegCtrl, 32'h1);
    end else begin
      set_map(maps[k], 0);
    end
  end
  drain();
  check_counters();
  expect_events_on(2'b11, "map changes");
endtask

// Tag wrap with 64 entries allocated across both uplinks, and the 32-bit L1 ID wrapping
task automatic test_up2_tag_wrap();
  int unsigned occupancy;
  int peak = 0;
  trig.next_id = 32'hFFFF_FF40;
  bring_up();
  set_map(32'hAAAA);
  trig.honour_busy = 0;
  hold_uplinks(1);
  trig.start(700);
  while (trig.remaining > 0) begin
    reg_read(RegOccupancy, occupancy);
    if (occupancy[6:0] > peak) peak = occupancy[6:0];
    if (occupancy[6:0] >= 64) begin
      hold_uplinks(0);
      uplinks_random(25, 15);
    end else if (occupancy[6:0] < 60) begin
      hold_uplinks(1);
    end
    wait_cycles(20);
  end
  hold_uplinks(0);
  drain();
  check_counters();
  expect_events_on(2'b11, "tag wrap");
  $display("FIGURE up2_tag_wrap_peak_entries=%0d", peak);
  if (peak < 64) tb_error($sformatf("only %0d entries were open at once, expected 64", peak));
endtask

// A chip silent for single triggers on each uplink, then silent at the end until the
// deadlines pass, measured on each uplink
task automatic test_up2_silent_chip();
  int close_max[NumUplinks] = '{default: -1};
  int unsigned silent_even[$], silent_pairs[$];
  int unsigned pairs_from;
  int expected[NumUplinks] = '{default: 0};
  bring_up();
  set_map(32'hAAAA);
  // Phase 1: isolated silent fragments, alternately on uplink 0 and uplink 1
  for (int k = 0; k < 8; k++) begin
    run_triggers(20 + ((k - int'(trig.next_id) - 20) & 1));
    silent_once(3, k >= 4, silent_even);
  end
  run_triggers(20);

  // With the even map the next event is always on the other uplink. Pairs of
  // L1 IDs share an uplink under 0xCCCC, which puts the next event on the same
  // uplink as the silent one when the silent one is first of its pair.
  set_map(32'hCCCC);
  pairs_from = trig.next_id;
  for (int k = 0; k < 8; k++) begin
    run_triggers(20 + ((k - int'(trig.next_id) - 20) & 3));
    silent_once(3, k >= 4, silent_pairs);
  end
  run_triggers(20);
  wait_cycles(500);

  // Every event with all four chips talking is measured on its uplink
  foreach (accept_ids[i]) begin
    int unsigned id = accept_ids[i];
    int unsigned map = int'(id - pairs_from) < 0 ? 32'hAAAA : 32'hCCCC;
    if (!(id inside {silent_even, silent_pairs})) expected[map[id[3:0]]]++;
  end
  foreach (boards[u])
    growth_check($sformatf("up2_silent_other_latency_growth_cycles_uplink%0d", u), u, 32, expected[u]);
  growth_followers(silent_even, 32'hAAAA, 32, "up2_silent_chip, even map");
  growth_followers(silent_pairs, 32'hCCCC, 32, "up2_silent_chip, map 0xCCCC");
  set_map(32'hAAAA);

  // Phase 2: the last three triggers close at their deadlines, on both uplinks since the map
  // alternates. A fourth timeout would reach HEALTH.ERRORS and quarantine the chip.
  expect_health_normal = 4'b0111;
  chips[3].silent = 1;
  run_triggers(3);
  drain();
  foreach (boards[u]) begin
    gld_scoreboard b = boards[u];
    foreach (b.event_ids[i]) begin
      int unsigned id = b.event_ids[i];
      if (i > 0 && id >= trig.next_id - 3 && accept_cycles.exists(id)) begin
        longint deadline = accept_cycles[id] + timeout_cycles;
        int late = int'(b.event_first_cycle[id] - 1 - deadline);
        if (b.event_done_cycle[b.event_ids[i-1]] < deadline && late > close_max[u]) close_max[u] = late;
      end
    end
    if (close_max[u] < 0) tb_error($sformatf("uplink %0d: no silent-chip event closed with the uplink idle", u));
    $display("FIGURE up2_silent_close_after_deadline_cycles_uplink%0d=%0d", u, close_max[u]);
    if (close_max[u] > 16)
      tb_error($sformatf("uplink %0d: silent-chip event closed %0d cycles after its deadline", u, close_max[u]));
  end
  check_counters();
endtask

// The example of the specification: with the even map, entry 1001 is released on uplink 1
// while entry 1000 still waits for chip 3 on uplink 0. A second header for 1001 is then late,
// and chip 3's header for 1000 is still bound.
task automatic test_up2_released_late();
  int unsigned late_before, duplicate_before, value;
  longint start;
  gld_fragment again, original;
  trig.next_id = 1000;
  bring_up();
  set_map(32'hAAAA);
  lenient_health();
  trig.next_id = 1000;
  // 1000 waits long for chip 3, and 1001 has a shorter timeout from the next epoch
  chips[3].extra_latency_next = 1200;
  reg_write(RegTimeout, 32'd3000);
  commit();
  timeout_cycles = 3000;
  trig.directed.push_back(cycle + 4);
  wait_cycles(20);
  reg_write(RegTimeout, 32'd300);
  reg_write(RegCtrl, 32'h1);
  chips[3].silent = 1;
  trig.directed.push_back(cycle + 4);
  wait_cycles(10);
  chips[3].silent = 0;
  start = cycle;
  while (boards[1].events_seen == 0 && cycle - start < 2000) wait_cycles(1);
  if (boards[1].events_seen == 0) tb_error("entry 1001 never left on uplink 1");
  if (boards[0].events_seen != 0) tb_error("entry 1000 left before chip 3's fragment");
  // A second header of chip 1 for 1001, after its release
  foreach (chips[1].built[i]) if (chips[1].built[i].l1id == 1001) original = chips[1].built[i];
  if (original == null) begin
    tb_error("chip 1 built no fragment for L1 ID 1001");
  end else begin
    reg_read(RegChipCounters + 'h80 + 4 * CntFragmentsLate, late_before);
    reg_read(RegChipCounters + 'h80 + 4 * CntFragmentsDuplicate, duplicate_before);
    again = new();
    again.l1id = original.l1id;
    again.tag = original.tag;
    again.bcid = original.bcid;
    again.records = original.records;
    again.padding_percent = original.padding_percent;
    again.ready = cycle;
    chips[1].pending.push_back(again);
    wait_cycles(300);
    reg_read(RegChipCounters + 'h80 + 4 * CntFragmentsLate, value);
    if (value != late_before + 1)
      tb_error($sformatf("chip 1 FRAGMENTS_LATE %0d after a header for a released entry, expected %0d", value,
                         late_before + 1));
    reg_read(RegChipCounters + 'h80 + 4 * CntFragmentsDuplicate, value);
    if (value != duplicate_before)
      tb_error($sformatf("chip 1 FRAGMENTS_DUPLICATE %0d, expected %0d", value, duplicate_before));
  end
  start = cycle;
  while (boards[0].events_seen == 0 && cycle - start < 4000) wait_cycles(10);
  drain();
  timeout_cycles = 300;
  if (!boards[0].event_word2.exists(1000) || !boards[0].event_word2[1000][12+15])
    tb_error("chip 3 is not present in event 1000");
  if (!boards[1].event_word2.exists(1001) || boards[1].event_word2[1001][12+15+1] !== 1'b1)
    tb_error("chip 3 is not missing from event 1001");
  if (boards[0].event_word2.exists(1000) && boards[1].event_word2.exists(1001) &&
      boards[1].event_done_cycle[1001] >= boards[0].event_first_cycle[1000])
    tb_error("event 1001 did not leave before event 1000");
  check_counters();
endtask

// Reset in mid-traffic with both uplinks busy, then every port on the first edge after it,
// an access to the uplink control among them
task automatic test_up2_reset_midtraffic();
  bring_up();
  set_map(32'hAAAA);
  uplinks_random(50, 50);
  trig.start(200);
  wait_cycles(4000);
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
  // Both serializers ready on the first working edge, with an APB access, an L1 accept and a
  // link word on it
  hold_uplinks(0);
  foreach (serializers[u]) serializers[u].mode = ReadyAlways;
  trig.directed.push_back(working_from);
  foreach (chips[c]) chips[c].extra_latency_next = 1500;
  apb.early_from = working_from - 1;
  begin
    int request = apb.post(0, RegUplinkCtrl, 0, 0);
    int second = apb.post(0, RegUplinkMap, 0, 0);
    apb.wait_done(second);
    if (apb.done_cycle[request] != working_from)
      tb_error($sformatf("first APB access completed on edge %0d, expected %0d", apb.done_cycle[request],
                         working_from));
  end
  wait_locked();
  // Back to the reset map: the accept on the first edge goes to uplink 0
  run_triggers(60);
  set_map(32'hAAAA);
  uplinks_random(70, 40);
  run_triggers(200);
  drain();
  check_counters();
  expect_events_on(2'b11, "after reset");
endtask

// Review case U1: uplink 1 stalls with the even map until busy and rejected triggers, then
// software disables it. Every entry drains, the pending commit is taken, uplink 0 carries
// on and every discarded event is counted.
task automatic test_up2_stall_disable();
  int unsigned status, rejected, occupancy, epoch_before, value;
  int unsigned discarded[NumUplinks];
  longint start, events0_before;
  bit busy_seen = 0;
  bring_up();
  set_map(32'hAAAA);
  trig.honour_busy = 0;
  serializers[0].mode = ReadyRandom;
  serializers[0].ready_percent = 70;
  serializers[1].hold = 1;
  trig.start(600);
  start = cycle;
  do begin
    wait_cycles(20);
    if (vif.busy === 1'b1) busy_seen = 1;
    reg_read(RegTriggersRejected, rejected);
  end while (!(busy_seen && rejected > 0) && cycle - start < 100000);
  if (!busy_seen || rejected == 0) tb_error("busy and rejected triggers never came with uplink 1 stalled");
  reg_read(RegOccupancy, occupancy);
  $display("stall_disable: OCCUPANCY 0x%08h, %0d rejected, %0d events on uplink 0 at the disable", occupancy,
           rejected, boards[0].events_seen);
  // A commit that stays pending behind the stalled uplink
  reg_read(RegStatus, status);
  epoch_before = status[2];
  reg_write(RegTimeout, 32'd1800);
  reg_write(RegCtrl, 32'h1);
  wait_cycles(50);
  reg_read(RegStatus, status);
  if (!status[0]) tb_error("the commit did not stay pending behind the stalled uplink");
  // Uplink 1 off, the monitoring class stays on uplink 0
  events0_before = boards[0].events_seen;
  set_uplink_ctrl(32'h0000_0100);
  start = cycle;
  do begin
    wait_cycles(20);
    reg_read(RegStatus, status);
  end while (status[0] && cycle - start < 20000);
  if (status[0]) tb_error("COMMIT_PENDING still set after uplink 1 was disabled");
  if (status[2] == epoch_before) tb_error("the pending commit was not taken");
  timeout_cycles = 1800;
  while (trig.remaining > 0) wait_cycles(10);
  drain();
  if (boards[0].events_seen <= events0_before) tb_error("uplink 0 sent nothing after the disable");
  if (boards[1].events_seen != 0) tb_error("uplink 1 sent an event while stalled and disabled");
  read_discarded(discarded);
  $display("FIGURE up2_stall_disable_discarded=%0d rejected=%0d", discarded[1], rejected);
  if (discarded[1] == 0) tb_error("no event was discarded on uplink 1");
  reg_read(RegOccupancy, occupancy);
  if (occupancy != 0) tb_error($sformatf("OCCUPANCY 0x%08h at idle, expected every entry and page free", occupancy));
  check_counters();
  // Enabled again: uplink 1 starts with a whole packet
  set_uplink_ctrl(32'h0000_0300);
  serializers[1].hold = 0;
  uplinks_random(70, 60);
  trig.honour_busy = 1;
  run_triggers(150);
  drain();
  if (boards[1].events_seen == 0) tb_error("uplink 1 sent nothing after it was enabled again");
  check_counters();
  reg_read(RegPagesLost, value);
  if (value != 0) tb_error($sformatf("PAGES_LOST %0d", value));
endtask

// Uplink 1 disabled several times while an event packet is under way on it, and enabled
// again. The cut packet is dropped and counted, and uplink 1 starts again with a whole packet.
task automatic test_up2_disable_midpacket();
  int unsigned discarded[NumUplinks];
  longint start;
  int cuts = 0;
  bring_up();
  set_map(32'hAAAA);
  uplinks_random(60, 50);
  trig.start(900);
  for (int k = 0; k < 6; k++) begin
    wait_cycles(uniform(3000, 8000));
    start = cycle;
    while (!(boards[1].packet.size() >= 2 && boards[1].packet[0][31:28] == 4'd1) && cycle - start < 20000) begin
      @(posedge clk);
      #6;
    end
    set_uplink_ctrl(32'h0000_0100);
    wait_cycles(uniform(3, 600));
    set_uplink_ctrl(32'h0000_0300);
  end
  while (trig.remaining > 0) wait_cycles(10);
  drain();
  foreach (boards[u]) cuts += boards[u].cut_packets;
  read_discarded(discarded);
  $display("FIGURE up2_disable_midpacket_cut_packets=%0d discarded=%0d", cuts, discarded[1]);
  if (boards[1].cut_packets == 0) tb_error("no packet was under way on uplink 1 at a disable");
  if (discarded[0] != 0) tb_error($sformatf("EVENTS_DISCARDED[0] %0d with uplink 0 always enabled", discarded[0]));
  check_counters();
  expect_events_on(2'b11, "disable in a packet");
endtask

// Review case U2: 300 rejected triggers with both uplinks mapped and stalled. Each uplink's
// backlog then drains with payload on at least 95% of its cycles, and every chip binds again
// on the next accepted trigger.
task automatic test_up2_stall_reject();
  int unsigned rejected;
  longint held[NumUplinks];
  longint seen_before;
  bring_up();
  set_map(32'hAAAA);
  trig.honour_busy = 0;
  hold_uplinks(1);
  run_triggers(64 + 300);
  while (!chips_idle()) wait_cycles(10);
  wait_cycles(100);
  reg_read(RegTriggersRejected, rejected);
  $display("FIGURE up2_stall_rejected_triggers=%0d", rejected);
  if (rejected < 256) tb_error($sformatf("only %0d triggers rejected", rejected));
  // One uplink at a time, so that each has its own backlog
  foreach (held[u]) held[u] = 0;
  foreach (accept_ids[i]) if (i < 64) held[gm_uplink_of(accept_ids[i])]++;
  for (int u = 0; u < NumUplinks; u++) begin
    longint transfers_before = boards[u].transfer_cycles;
    longint window_start, window_end;
    serializers[u].hold = 0;
    serializers[u].mode = ReadyAlways;
    window_start = cycle;
    while (boards[u].events_seen < held[u] && cycle - window_start < 20000) wait_cycles(1);
    window_end = cycle;
    begin
      real ratio = 100.0 * real'(boards[u].transfer_cycles - transfers_before) / real'(window_end - window_start);
      $display("FIGURE up2_backlog_busy_percent_uplink%0d=%0.2f over %0d cycles, %0d events", u, ratio,
               window_end - window_start, held[u]);
      if (ratio < 95.0) tb_error($sformatf("uplink %0d busy %0.2f%% with backlog, below 95%%", u, ratio));
    end
  end
  // Every later event binds all four chips, the first one on each uplink included
  seen_before = events_seen_all();
  trig.honour_busy = 1;
  run_triggers(300);
  drain();
  foreach (boards[u]) begin
    int checked = 0;
    foreach (boards[u].event_ids[i]) begin
      int unsigned id = boards[u].event_ids[i];
      if (int'(id - accept_ids[63]) <= 0 || int'(id - accept_ids[64 + 300 - 1]) <= 0) continue;
      checked++;
      if (!boards[u].event_all_present[id]) tb_error($sformatf("event 0x%08h on uplink %0d misses a chip", id, u));
    end
    if (checked == 0) tb_error($sformatf("no event after the rejected run on uplink %0d", u));
  end
  $display("up2_stall_reject: %0d events after the backlog", events_seen_all() - seen_before);
  check_counters();
endtask

// Review case U4: MONITOR moves to uplink 1 inside a readback packet that uplink 0 holds.
// Readbacks queued afterwards leave on uplink 1 at once, the held one finishes on uplink 0,
// and every readback arrives once and whole.
task automatic test_up2_monitor_move();
  longint start;
  int expected_packets;
  bring_up();
  set_map(32'hAAAA);
  serializers[1].mode = ReadyRandom;
  serializers[1].ready_percent = 70;
  trig.start(150);
  // Let some traffic pass, then catch a readback packet of chip 1 on uplink 0
  wait_cycles(3000);
  serializers[0].mode = ReadyAlways;
  chips[1].queue_readback('h0111, 32'hA000_0001);
  chips[1].queue_readback('h0112, 32'hA000_0002);
  chips[2].queue_readback('h0211, 32'hB000_0001);
  start = cycle;
  while (!(boards[0].packet.size() >= 1 && boards[0].packet[0][31:28] == 4'd2) && cycle - start < 20000) begin
    @(posedge clk);
    #6;
  end
  serializers[0].hold = 1;
  wait_cycles(2);
  if (!(boards[0].packet.size() >= 1 && boards[0].packet.size() < 5 && boards[0].packet[0][31:28] == 4'd2)) begin
    tb_error($sformatf("uplink 0 is not inside a readback packet (%0d words of it taken)", boards[0].packet.size()));
  end
  $display("monitor_move: uplink 0 holds a readback packet after %0d words", boards[0].packet.size());
  set_uplink_ctrl(32'h0000_0301);
  for (int c = 0; c < NumChips; c++) begin
    chips[c].queue_readback('h0300 + c, 32'hC000_0000 | c);
    chips[c].queue_readback('h0310 + c, 32'hD000_0000 | c);
  end
  // Monitoring is not held back by the stalled old uplink
  start = cycle;
  while (boards[1].readback_packets[3] < 2 && cycle - start < 6000) wait_cycles(10);
  if (boards[1].readback_packets[3] < 2) tb_error("readbacks queued after the move did not leave on uplink 1");
  if (boards[0].monitor_packets != 0) tb_error("the held readback packet finished while uplink 0 was held");
  wait_cycles(uniform(100, 400));
  serializers[0].hold = 0;
  serializers[0].mode = ReadyRandom;
  serializers[0].ready_percent = 50;
  while (trig.remaining > 0) wait_cycles(10);
  drain();
  expected_packets = 3 + 2 * NumChips;
  for (int c = 0; c < NumChips; c++) begin
    if (chips[c].readback_sent.size() != 0 || boards[0].readback_dropped[c] != 0 || boards[1].readback_dropped[c] != 0)
      tb_error($sformatf("chip %0d: %0d readbacks never arrived, %0d dropped", c, chips[c].readback_sent.size(),
                         boards[0].readback_dropped[c] + boards[1].readback_dropped[c]));
  end
  if (monitor_packets_all() != expected_packets)
    tb_error($sformatf("%0d readback packets, expected %0d", monitor_packets_all(), expected_packets));
  if (boards[0].monitor_packets != 1)
    tb_error($sformatf("%0d monitoring packets on uplink 0, expected only the held one", boards[0].monitor_packets));
  $display("FIGURE up2_monitor_move_packets_uplink0=%0d uplink1=%0d", boards[0].monitor_packets,
           boards[1].monitor_packets);
  check_counters();
endtask

// First word latency on each uplink with that uplink idle
task automatic test_up2_latency();
  bring_up();
  set_map(32'hAAAA);
  run_triggers(800);
  drain();
  check_counters();
  latency_figures();
  foreach (boards[u])
    if (latency_count_uplink[u] < 100)
      tb_error($sformatf("uplink %0d: only %0d events measured with the uplink idle", u, latency_count_uplink[u]));
  // finish() reports the figures and checks them, so they are not counted twice
  latency_max = -1;
  latency_count = 0;
  latency_max_uplink = '{default: -1};
  latency_count_uplink = '{default: 0};
  latency_over_uplink = '{default: 0};
endtask

// Babbling chip 0 with the even map and twice the reset credit rate
task automatic test_up2_babble();
  int unsigned lost = 0;
  int unsigned value;
  int count = 2000;
  void'($value$plusargs("triggers=%d", count));
  bring_up();
  set_map(32'hAAAA);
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
  $display("FIGURE up2_babble_good_chip_regions_lost=%0d triggers=%0d", lost, count);
  if (lost != 0) tb_error($sformatf("well-behaved chips lost %0d regions", lost));
  check_counters();
  expect_events_on(2'b11, "babble");
endtask

// Registers of the two uplinks
task automatic test_up2_registers();
  int unsigned value;
  bring_up();
  apb.check_reads = 1;
  reg_read(RegId, value);
  reg_read(RegUplinkMap, value);
  reg_read(RegUplinkCtrl, value);
  reg_write(RegUplinkMap, 32'hFFFF_1234);
  reg_read(RegUplinkMap, value);
  reg_write(RegUplinkMap, 32'h0000_5600, 'b0010);
  reg_read(RegUplinkMap, value);
  reg_write(RegUplinkCtrl, 32'hFFFF_FFFF);
  reg_read(RegUplinkCtrl, value);
  reg_write(RegUplinkCtrl, 32'h0000_0000, 'b0001);
  reg_read(RegUplinkCtrl, value);
  reg_write(RegUplinkCtrl, 32'h0000_0300);
  reg_write(RegEventsSent1, 32'h1);
  reg_write(RegEventsDiscarded1, 32'h1);
  reg_read('h038, value);
  reg_read('h0B4, value);
  reg_write(RegUplinkMap, 32'h0000_0000);
  commit();
  check_counters();
endtask

// Uplink timing under traffic that keeps the fragment readers busy. Each test checks the counts
// behind the latency figure and the wait between packets, which finish() checks and prints, and
// the share of backlog edges on which each uplink took a word.
function automatic void timing_counts(string name, int latency_events, int waiting_events);
  int waiting = 0;
  latency_figures();
  wait_figures(0);
  foreach (boards[u]) begin
    waiting += wait_count_uplink[u];
    $display("%s: uplink %0d, latency over %0d events, largest %0d cycles; wait between packets over %0d waiting events, largest %0d cycles",
             name, u, latency_count_uplink[u], latency_max_uplink[u], wait_count_uplink[u], wait_max_uplink[u]);
    if (latency_count_uplink[u] < latency_events)
      tb_error($sformatf("%s: uplink %0d: latency taken over %0d events, expected at least %0d", name, u,
                         latency_count_uplink[u], latency_events));
  end
  if (waiting < waiting_events)
    tb_error($sformatf("%s: %0d events were waiting at the end of the packet before them, expected at least %0d", name,
                       waiting, waiting_events));
  // finish() reports the latency figures and checks them, so they are not counted twice
  latency_max = -1;
  latency_count = 0;
  latency_max_uplink = '{default: -1};
  latency_count_uplink = '{default: 0};
  latency_over_uplink = '{default: 0};
endfunction

// Needs wait_figures first
function automatic void backlog_check(string name, int uplink, longint from, longint to, longint backlog_edges);
  longint backlog;
  real percent = backlog_percent(uplink, from, to, backlog);
  $display("FIGURE %s_backlog_busy_percent_uplink%0d=%0.2f over %0d backlog edges from %0d to %0d", name, uplink,
           percent, backlog, from, to);
  if (backlog < backlog_edges)
    tb_error($sformatf("%s: uplink %0d had a backlog on %0d edges, expected at least %0d", name, uplink, backlog,
                       backlog_edges));
  if (backlog > 0 && percent < 95.0)
    tb_error($sformatf("%s: uplink %0d took a word on %0.2f%% of its backlog edges, below 95%%", name, uplink,
                       percent));
endfunction

// One accept with a fragment of 1, 5 or 9 payload words from every chip: one record of one hit,
// four of four hits or five of eight hits (27, 156 and 275 bits)
int answer_sizes[3];

task automatic answer_accept();
  int regions[3] = '{1, 4, 5};
  int hits[3] = '{1, 4, 8};
  for (int c = 0; c < NumChips; c++) begin
    int size = $urandom_range(2);
    chips[c].fixed_regions = regions[size];
    chips[c].fixed_hits = hits[size];
    answer_sizes[size]++;
  end
  trig.directed.push_back(cycle + 1);
endtask

// Every chip answers 8 cycles after the accept with no padding record
function automatic void answer_chips();
  foreach (chips[c]) begin
    chips[c].latency_min = 8;
    chips[c].latency_max = 8;
    chips[c].padding_percent = 0;
    chips[c].max_regions = 0;
  end
endfunction

task automatic answer_bursts(int bursts);
  repeat (bursts) begin
    repeat (6) begin
      answer_accept();
      wait_cycles(12);
    end
    wait_cycles(300);
  end
endtask

function automatic void answer_sizes_check(string name);
  $display("%s: %0d, %0d and %0d fragments of 1, 5 and 9 payload words", name, answer_sizes[0], answer_sizes[1],
           answer_sizes[2]);
  foreach (answer_sizes[k]) if (answer_sizes[k] == 0) tb_error($sformatf("%s: a fragment size was never sent", name));
endfunction

// Random accepts about 20 cycles apart on both uplinks. Every chip answers 95% of them with 0
// to 6 records, 5 to 150 cycles after the accept, so that the readers wait at the page-return
// port behind each other while events start.
task automatic test_up2_random_late_answers();
  int count = 4000;
  longint from;
  void'($value$plusargs("triggers=%d", count));
  bring_up();
  reg_write(RegHealth, 32'h000F_0001);
  reg_write(RegTimeout, 400);
  reg_write(RegUplinkMap, 32'hAAAA);
  commit();
  timeout_cycles = 400;
  foreach (chips[c]) begin
    chips[c].latency_min = 5;
    chips[c].latency_max = 150;
    chips[c].regions_low = 0;
    chips[c].regions_high = 6;
    chips[c].max_regions = 0;
    chips[c].silent_percent = 5;
  end
  trig.mean_gap = 20;
  trig.min_gap = 2;
  from = cycle;
  run_triggers(count);
  foreach (chips[c]) chips[c].silent_percent = 0;
  drain();
  check_counters();
  expect_events_on(2'b11, "random_late_answers");
  timing_counts("random_late_answers", count / 20, count / 40);
  foreach (boards[u]) backlog_check("random_late_answers", u, from, cycle, 1000);
endtask

// Bursts of six accepts 12 cycles apart with fragments of 1, 5 or 9 payload words, first with
// the reset map and then with 0xAAAA. The share credit never cuts a record.
task automatic test_up2_answer_bursts();
  int bursts = 100;
  longint from;
  void'($value$plusargs("bursts=%d", bursts));
  bring_up();
  reg_write(RegHealth, 32'h000F_0001);
  reg_write(RegCredit, 32'hFFFF_0FFF);
  commit();
  answer_chips();
  from = cycle;
  answer_bursts(18);
  reg_write(RegUplinkMap, 32'hAAAA);
  commit();
  answer_bursts(bursts - 18);
  drain();
  check_counters();
  expect_events_on(2'b11, "answer_bursts");
  answer_sizes_check("answer_bursts");
  timing_counts("answer_bursts", bursts - 18, 40);
  foreach (boards[u]) backlog_check("answer_bursts", u, from, cycle, 1000);
endtask

// Three rounds of 120 accepts 12 cycles apart with fragments of 1, 5 or 9 payload words and the
// map at 0xAAAA. Neither uplink is ready for the first 30 accepts of a round, so a backlog forms
// and drains while the chips keep sending.
task automatic test_up2_backlog_bursts();
  longint release_edge[3], end_edge[3];
  bring_up();
  reg_write(RegHealth, 32'h000F_0001);
  reg_write(RegCredit, 32'hFFFF_0FFF);
  reg_write(RegUplinkMap, 32'hAAAA);
  commit();
  answer_chips();
  for (int round = 0; round < 3; round++) begin
    longint start;
    hold_uplinks(1);
    for (int k = 0; k < 120; k++) begin
      if (k == 30) begin
        hold_uplinks(0);
        release_edge[round] = cycle + 1;
      end
      answer_accept();
      wait_cycles(12);
    end
    start = cycle;
    while (events_seen_all() < trig.accepts_sent && cycle - start < 20000) wait_cycles(10);
    end_edge[round] = cycle;
    wait_cycles(300);
  end
  drain();
  check_counters();
  expect_events_on(2'b11, "backlog_bursts");
  answer_sizes_check("backlog_bursts");
  timing_counts("backlog_bursts", 5, 60);
  for (int round = 0; round < 3; round++)
    foreach (boards[u])
      backlog_check($sformatf("backlog_bursts_round%0d", round), u, release_edge[round], end_edge[round], 1000);
endtask
