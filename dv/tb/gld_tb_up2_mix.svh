// Mixed random test of both uplinks, chosen by +test=up2_mix

typedef enum int {
  MixMapZero,
  MixMapAll,
  MixMapEven,
  MixMapRandom,
  MixDisable,
  MixDisableInPacket,
  MixDisableStalled,
  MixMonitorMove,
  MixMonitorInPacket,
  MixStall,
  MixReject,
  MixSilent,
  MixBabble,
  MixReadbackBurst
} mix_action_t;

// What happened, by name, and what must have happened at least once
longint mix_count[string];
string  mix_required[$] = '{
  "commit of map 0x0000", "commit of map 0xFFFF", "commit of map 0xAAAA", "commit of a random map",
  "accept on a commit edge", "disable of uplink 0", "disable of uplink 1", "event packet cut by a disable",
  "disable of an uplink holding a word", "move of MONITOR", "move of MONITOR inside a monitoring packet",
  "long stall of uplink 0", "long stall of uplink 1", "rejected trigger", "silent chip", "babbling chip",
  "readback queued", "readback burst", "status packet"
};

// Shared with the background thread, so kept out of the tasks
bit     mix_running;
bit     mix_reject_hold;
bit     mix_readbacks_on;
longint mix_stall_until[NumUplinks];
longint mix_enable_at[NumUplinks];
longint mix_silent_until[NumChips];
longint mix_babble_until;
int     mix_babbler;
longint mix_pattern_at[NumUplinks];
longint mix_readback_at;
int unsigned mix_readback_serial;

// Readbacks lost in a monitoring packet that a disable cut, per chip, and where the chip was not seen
int mix_cut_readbacks[NumChips];
int mix_cut_unknown;

// Each uplink's scoreboard as it stood after the previous edge
int          mix_snap_size[NumUplinks];
int unsigned mix_snap_first[NumUplinks];
int unsigned mix_snap_second[NumUplinks];
bit          mix_snap_offered[NumUplinks];
int unsigned mix_snap_data[NumUplinks];

function automatic void mix_note(string name, longint amount = 1);
  if (!mix_count.exists(name)) mix_count[name] = 0;
  mix_count[name] += amount;
endfunction

// A disable acts on the edge disabled_from, and whatever the uplink had under way then is dropped.
// A first word that was offered and not taken belongs to a packet that has left its queue. The
// scoreboard may already be enabled again on that edge, but it has made the cut.
function automatic void mix_watch_cuts();
  foreach (boards[u]) begin
    gld_scoreboard b = boards[u];
    if (b.cut_done && b.disabled_from == cycle) begin
      int kind = -1;
      if (mix_snap_size[u] > 0) kind = mix_snap_first[u][31:28];
      else if (mix_snap_offered[u]) kind = mix_snap_data[u][31:28];
      if (kind == 1 && mix_snap_size[u] > 0) mix_note("event packet cut by a disable");
      if (kind == 2 || kind == 3) mix_note("monitoring packet cut by a disable");
      if (kind == 2) begin
        if (mix_snap_size[u] >= 2) mix_cut_readbacks[mix_snap_second[u][17:16]]++;
        else mix_cut_unknown++;
      end
    end
    mix_snap_size[u] = b.packet.size();
    if (b.packet.size() > 0) mix_snap_first[u] = b.packet[0];
    if (b.packet.size() > 1) mix_snap_second[u] = b.packet[1];
    mix_snap_offered[u] = b.last_valid && !b.last_ready && b.packet.size() == 0;
    mix_snap_data[u] = b.last_data;
  end
endfunction

// Ready pattern of one uplink, drawn again every few thousand cycles
function automatic void mix_new_pattern(int uplink);
  int pick = $urandom_range(9);
  gld_serializer s = serializers[uplink];
  if (pick < 6) begin
    s.mode = ReadyRandom;
    s.ready_percent = uniform(35, 100);
  end else if (pick < 8) begin
    s.mode = ReadyAlways;
  end else begin
    s.mode = ReadyStalls;
  end
  mix_pattern_at[uplink] = cycle + uniform(2000, 8000);
endfunction

task automatic mix_background();
  while (mix_running) begin
    @(posedge clk);
    #1;
    mix_watch_cuts();
    foreach (serializers[u]) begin
      if (cycle >= mix_pattern_at[u]) mix_new_pattern(u);
      serializers[u].hold = cycle < mix_stall_until[u] || mix_reject_hold;
    end
    foreach (chips[c]) if (chips[c].silent && cycle >= mix_silent_until[c]) chips[c].silent = 0;
    if (chips[mix_babbler].babble && cycle >= mix_babble_until) begin
      chips[mix_babbler].babble = 0;
      chips[mix_babbler].max_regions = 0;
    end
    // Readbacks carry a serial number, so that each one is told apart on the uplinks
    if (mix_readbacks_on && cycle >= mix_readback_at) begin
      mix_readback_serial++;
      chips[$urandom_range(NumChips - 1)].queue_readback(uniform(0, 'hFFFF), mix_readback_serial);
      mix_note("readback queued");
      mix_readback_at = cycle + uniform(150, 1200);
    end
  end
endtask

// Uplinks whose off time is over are enabled again
task automatic mix_enable_due();
  foreach (mix_enable_at[u]) begin
    if (!uplink_ctrl[8+u] && cycle >= mix_enable_at[u]) mix_enable(u);
  end
endtask

task automatic mix_enable(int uplink);
  reg_write(RegUplinkCtrl, uplink_ctrl | (1 << (8 + uplink)));
endtask

task automatic mix_wait(int count);
  longint end_cycle = cycle + count;
  while (cycle < end_cycle) begin
    wait_cycles(10);
    mix_enable_due();
  end
endtask

function automatic void mix_stall(int uplink, int length);
  if (mix_stall_until[uplink] < cycle + length) mix_stall_until[uplink] = cycle + length;
endfunction

// A map is committed only while no commit is pending. An accept now and then lands on the edge
// that completes the commit write, and belongs to the new epoch.
task automatic mix_map(int unsigned map, string name);
  int unsigned status;
  int request;
  bit on_edge = $urandom_range(1);
  reg_read(RegStatus, status);
  if (status[0]) return;
  reg_write(RegUplinkMap, map);
  reg_write(RegCredit, 32'h0400_0000 | rate_for_map(map));
  if (on_edge) trig.directed.push_back(cycle + 2);
  request = apb.post(1, RegCtrl, 32'h1, 'hF);
  apb.wait_done(request);
  if (apb.error_seen[request]) begin
    tb_error($sformatf("cycle %0d: commit of map 0x%04h refused with no commit pending", cycle, map));
    return;
  end
  mix_note(name);
  for (int i = accept_ids.size() - 1; i >= 0 && i >= accept_ids.size() - 4; i--)
    if (accept_cycles[accept_ids[i]] == apb.done_cycle[request]) mix_note("accept on a commit edge");
endtask

task automatic mix_disable(int uplink, mix_action_t kind);
  longint start = cycle;
  if (!uplink_ctrl[8+uplink]) return;
  if (kind == MixDisableInPacket) begin
    while (!(boards[uplink].packet.size() >= 2 && boards[uplink].packet[0][31:28] == 4'd1) && cycle - start < 3000) begin
      @(posedge clk);
      #6;
    end
  end
  if (kind == MixDisableStalled) begin
    mix_stall(uplink, uniform(200, 3000));
    while (!(vif.up_valid[uplink] === 1'b1 && serializers[uplink].hold) && cycle - start < 3000) wait_cycles(1);
  end
  reg_write(RegUplinkCtrl, uplink_ctrl & ~(1 << (8 + uplink)));
  mix_note($sformatf("disable of uplink %0d", uplink));
  // A word held by a stalled serializer on the edge of the write
  if (boards[uplink].last_valid && !boards[uplink].last_ready && serializers[uplink].hold)
    mix_note("disable of an uplink holding a word");
  mix_enable_at[uplink] = cycle + uniform(3, 1500);
endtask

// Readbacks are queued before each move. Inside a packet, the old owner is often held so that
// its packet stays under way across the move.
task automatic mix_monitor_move(bit in_packet);
  int owner = uplink_ctrl[0];
  longint start = cycle;
  bit under_way;
  for (int k = uniform(1, 3); k > 0; k--) begin
    mix_readback_serial++;
    chips[$urandom_range(NumChips - 1)].queue_readback(uniform(0, 'hFFFF), mix_readback_serial);
    mix_note("readback queued");
  end
  if (in_packet) begin
    while (!(boards[owner].packet.size() >= 1 && boards[owner].packet.size() < 5 &&
             boards[owner].packet[0][31:28] inside {4'd2, 4'd3}) && cycle - start < 4000) begin
      @(posedge clk);
      #6;
    end
    if ($urandom_range(1)) mix_stall(owner, uniform(50, 2000));
  end else begin
    wait_cycles(uniform(0, 100));
  end
  reg_write(RegUplinkCtrl, uplink_ctrl ^ 1);
  // Part of a monitoring packet taken by the edge of the write, and not all of it
  under_way = boards[owner].packet.size() >= 1 && boards[owner].packet.size() < StatusLength &&
              (boards[owner].packet[0][31:28] == 4'd3 || boards[owner].packet.size() < 5 && boards[owner].packet[0][31:28] == 4'd2);
  mix_note("move of MONITOR");
  if (under_way) mix_note("move of MONITOR inside a monitoring packet");
endtask

// Both uplinks held and busy ignored until a few triggers are rejected
task automatic mix_reject();
  int unsigned rejected_before, rejected_now;
  int target = uniform(3, 30);
  longint start = cycle;
  reg_read(RegTriggersRejected, rejected_before);
  rejected_now = rejected_before;
  mix_reject_hold = 1;
  trig.honour_busy = 0;
  while (rejected_now < rejected_before + target && cycle - start < 15000 && trig.remaining > 0) begin
    mix_wait(100);
    reg_read(RegTriggersRejected, rejected_now);
  end
  mix_reject_hold = 0;
  trig.honour_busy = 1;
  mix_note("rejected trigger", rejected_now - rejected_before);
endtask

task automatic mix_act(mix_action_t action);
  int uplink = $urandom_range(NumUplinks - 1);
  case (action)
    MixMapZero: mix_map(32'h0000, "commit of map 0x0000");
    MixMapAll: mix_map(32'hFFFF, "commit of map 0xFFFF");
    MixMapEven: mix_map(32'hAAAA, "commit of map 0xAAAA");
    MixMapRandom: begin
      int unsigned map;
      do map = $urandom & 'hFFFF; while (map inside {32'h0000, 32'hFFFF, 32'hAAAA});
      mix_map(map, "commit of a random map");
    end
    MixDisable, MixDisableInPacket, MixDisableStalled: mix_disable(uplink, action);
    MixMonitorMove: mix_monitor_move(0);
    MixMonitorInPacket: mix_monitor_move(1);
    MixStall: begin
      mix_stall(uplink, uniform(3000, 12000));
      mix_note($sformatf("long stall of uplink %0d", uplink));
    end
    MixReject: mix_reject();
    MixSilent: begin
      int chip = $urandom_range(NumChips - 1);
      chips[chip].silent = 1;
      mix_silent_until[chip] = cycle + uniform(300, 4000);
      mix_note("silent chip");
    end
    MixBabble: begin
      chips[mix_babbler].babble = 1;
      chips[mix_babbler].max_regions = 17;
      mix_babble_until = cycle + uniform(1500, 6000);
      mix_note("babbling chip");
    end
    MixReadbackBurst: begin
      int chip = $urandom_range(NumChips - 1);
      for (int k = uniform(5, 10); k > 0; k--) begin
        mix_readback_serial++;
        chips[chip].queue_readback(uniform(0, 'hFFFF), mix_readback_serial);
        mix_note("readback queued");
      end
      mix_note("readback burst");
    end
    default: ;
  endcase
endtask

// Every kind once in each round, the commoner ones more often, in random order
function automatic void mix_deal(ref mix_action_t deck[$]);
  mix_action_t kinds[] = '{MixMapZero, MixMapAll, MixMapEven, MixMapRandom, MixMapRandom, MixDisable, MixDisable,
                           MixDisableInPacket, MixDisableInPacket, MixDisableStalled, MixDisableStalled,
                           MixMonitorMove, MixMonitorInPacket, MixMonitorInPacket, MixStall, MixStall, MixReject,
                           MixSilent, MixBabble, MixReadbackBurst};
  foreach (kinds[i]) deck.push_back(kinds[i]);
  deck.shuffle();
endfunction

// Random traffic on both uplinks with map commits, disables, moves of the monitoring class,
// stalls, rejected triggers and misbehaving chips at random moments
task automatic test_up2_mix();
  int triggers = 2500;
  int unsigned overflows_low, overflows_high;
  int overflows_all, missing_all;
  mix_action_t deck[$];
  void'($value$plusargs("triggers=%d", triggers));
  bring_up();
  lenient_health();
  mix_babbler = $urandom_range(NumChips - 1);
  gm_strict_truncation(mix_babbler, 0);
  reg_write(RegStatusPeriod, uniform(700, 1500));
  mix_map(32'hAAAA, "commit of map 0xAAAA");
  foreach (serializers[u]) mix_new_pattern(u);
  mix_running = 1;
  mix_readbacks_on = 1;
  fork
    mix_background();
  join_none
  trig.start(triggers);
  while (trig.remaining > 0) begin
    mix_wait(uniform(100, 1500));
    if (deck.size() == 0) mix_deal(deck);
    mix_act(deck.pop_front());
  end

  // Stimulus over: both uplinks enabled, nothing held
  mix_reject_hold = 0;
  mix_readbacks_on = 0;
  foreach (mix_stall_until[u]) mix_stall_until[u] = 0;
  foreach (mix_enable_at[u]) if (!uplink_ctrl[8+u]) mix_enable(u);
  wait_cycles(10);
  mix_running = 0;
  wait_cycles(2);
  foreach (serializers[u]) begin
    serializers[u].mode = ReadyAlways;
    serializers[u].hold = 0;
  end
  foreach (chips[c]) while (chips[c].readback_queue.size() > 0) wait_cycles(10);
  reg_write(RegStatusPeriod, 32'd0);
  commit();
  drain();

  // A readback missing at the end overflowed its queue, unless a disable cut its packet. Each cut
  // readback packet loses one readback, so the sum over the chips is exact.
  missing_all = 0;
  overflows_all = 0;
  for (int c = 0; c < NumChips; c++) begin
    int unsigned value;
    int missing = chips[c].readback_sent.size() + boards[0].readback_dropped[c] + boards[1].readback_dropped[c];
    overflows_high = missing - mix_cut_readbacks[c];
    overflows_low = missing - mix_cut_readbacks[c] > mix_cut_unknown ? missing - mix_cut_readbacks[c] - mix_cut_unknown : 0;
    gm_expect_counter(c, CntReadbackOverflows, overflows_low, overflows_high);
    reg_read(RegChipCounters + 'h80 * c + 4 * CntReadbackOverflows, value);
    overflows_all += value;
    missing_all += missing - mix_cut_readbacks[c];
  end
  missing_all -= mix_cut_unknown;
  $display("mix: %0d readbacks overflowed, %0d missing and not cut", overflows_all, missing_all);
  if (overflows_all != missing_all)
    tb_error($sformatf("READBACK_OVERFLOWS sum to %0d, but %0d readbacks are missing and were not cut", overflows_all,
                       missing_all));
  foreach (boards[u]) mix_note("status packet", boards[u].status_packets);
  check_counters();
  expect_events_on(2'b11, "mixed test");

  foreach (mix_count[name]) $display("mix: %0d %s", mix_count[name], name);
  $display("mix: readbacks lost in cut packets %p, %0d of no known chip", mix_cut_readbacks, mix_cut_unknown);
  foreach (mix_required[i])
    if (!mix_count.exists(mix_required[i]) || mix_count[mix_required[i]] == 0)
      tb_error($sformatf("mixed test: no %s happened", mix_required[i]));
endtask
