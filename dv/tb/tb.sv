// Top-level testbench of gld_top
`timescale 1ns / 1ps

module tb;
  import gld_tb_pkg::*;
  import gld_upset_pkg::*;

  logic clk = 1'b0;
  always #6.25 clk = ~clk;

  gld_tb_if vif (.clk(clk));

`ifdef GLD_TB_ONE_UPLINK
  // The top with one uplink drives the low slices, and uplink 1 stays idle
  logic [31:0] up_data_single;
  logic        up_valid_single;

  assign vif.up_data = {32'h0, up_data_single};
  assign vif.up_valid = {1'b0, up_valid_single};
`endif

  gld_top dut (
    .clk       (clk),
    .rst_n     (vif.rst_n),
    .link_data (vif.link_data),
    .link_valid(vif.link_valid),
    .resync_req(vif.resync_req),
    .l1a_valid (vif.l1a_valid),
    .l1a_id    (vif.l1a_id),
    .l1a_bcid  (vif.l1a_bcid),
    .busy      (vif.busy),
`ifdef GLD_TB_ONE_UPLINK
    .up_data   (up_data_single),
    .up_valid  (up_valid_single),
    .up_ready  (vif.up_ready[0]),
`else
    .up_data   (vif.up_data),
    .up_valid  (vif.up_valid),
    .up_ready  (vif.up_ready),
`endif
    .psel      (vif.psel),
    .penable   (vif.penable),
    .pwrite    (vif.pwrite),
    .paddr     (vif.paddr),
    .pwdata    (vif.pwdata),
    .pstrb     (vif.pstrb),
    .prdata    (vif.prdata),
    .pready    (vif.pready),
    .pslverr   (vif.pslverr)
  );

  // Environment
  gld_chip       chips[NumChips];
  gld_trigger    trig;
  gld_serializer serializers[NumUplinks];
  gld_apb        apb;
  gld_scoreboard boards[NumUplinks];
  // Uplink 0, which carries everything with the reset map
  gld_serializer serializer;
  gld_scoreboard board;
  int unsigned   uplink_ctrl = 32'h0000_0300;
  gld_upset_injector upsets;

  longint cycle;
  longint max_cycles = 400000;
  longint working_from = 1 << 30;
  bit     reset_low = 1'b1;
  longint accepts_since_reset;
  longint events_at_reset;
  string  test_name;
  int     seed;
  int     timeout_cycles = 2000;
  bit     chips_follow_resync = 1;
  longint resync_seen[NumChips][$];
  int unsigned accept_ids[$];
  longint accept_cycles[int unsigned];
  int unsigned accept_bcids[int unsigned];
  longint last_trailer[int unsigned];
  int     trailer_count[int unsigned];
  // Disable windows per uplink (the writes that cleared and set ENABLE) and the edges of packets cut
  longint latency_off_from[NumUplinks][$];
  longint latency_off_to[NumUplinks][$];
  bit     latency_off[NumUplinks];
  longint latency_cut_at[NumUplinks][$];
  longint latency_cuts_seen[NumUplinks];
  // Runs of edges with up_valid high, per uplink
  longint latency_shown_from[NumUplinks][$];
  longint latency_shown_to[NumUplinks][$];
  int     latency_max = -1;
  int     latency_count;
  bit     measure_latency = 1;
  int     unsigned expect_health_normal = 4'hF;
  bit     upset_test;
  bit     upset_second_uplink;
  bit     upset_started;
  bit     upset_reset_seen;
  int     upset_plans_in_flight;

  // Error correction expected at the end of a test
  longint ecc_corrected_low, ecc_corrected_high;
  longint ecc_uncorrectable_low, ecc_uncorrectable_high;
  bit     ecc_fatal_expected;
  int unsigned ecc_info_expected;

  // Cover points, kept in a module of their own
  gld_tb_cover cover_unit ();

  function automatic void sample_cover();
    foreach (boards[u]) begin
      while (boards[u].cover_flags.size() > 0) begin
        bit [6:0] entry = boards[u].cover_flags.pop_front();
        cover_unit.sample_event(entry[6:5], entry[4:0]);
      end
      while (boards[u].cover_types.size() > 0) begin
        cover_unit.sample_packet(u, boards[u].cover_types.pop_front());
      end
`ifdef GLD_TB_NETLIST
      // The synthesized netlist keeps no net of this name, so the gate-level run samples no discard
      cover_unit.sample_drops(u, 1'b0, boards[u].cut_packets);
`else
      cover_unit.sample_drops(u, dut.uplink_counts[u].event_discarded === 1'b1, boards[u].cut_packets);
`endif
    end
    cover_unit.sample_ports(vif.up_valid[0] === 1'b1 && !vif.up_ready[0], vif.busy === 1'b1 && ports_working());
  endfunction

  function automatic longint events_seen_all();
    longint total = 0;
    foreach (boards[u]) total += boards[u].events_seen;
    return total;
  endfunction

  // UPLINK_CTRL written on this edge: enables act on the scoreboards, and a move of the
  // monitoring class lets readbacks overtake each other across the uplinks
  function automatic void uplink_ctrl_sample(longint cycle);
    int unsigned value;
    if (UplinksBuilt == 1 || apb.phase != 2 || vif.pready !== 1'b1 || vif.pslverr === 1'b1) return;
    if (!apb.current.write || apb.current.address != RegUplinkCtrl) return;
    value = uplink_ctrl;
    for (int b = 0; b < 4; b++) if (apb.current.strobe[b]) value[8*b+:8] = apb.current.data[8*b+:8];
    value &= 32'h0000_0301;
    if (value[0] != uplink_ctrl[0]) gld_scoreboard::monitor_moved = 1;
    if (value[0] != uplink_ctrl[0])
      cover_unit.sample_monitor_move(uplink_ctrl[0], boards[uplink_ctrl[0]].packet.size(),
                                     boards[uplink_ctrl[0]].packet.size() > 0 ? boards[uplink_ctrl[0]].packet[0] : 0,
                                     vif.up_valid[uplink_ctrl[0]] === 1'b1, vif.up_data[uplink_ctrl[0]]);
    foreach (boards[u]) boards[u].set_enabled(value[8+u], cycle);
    uplink_ctrl = value;
  endfunction

  // Cycle loop: drive for the coming edge, then sample just before it
  function automatic bit ports_working();
    return !reset_low && cycle >= working_from;
  endfunction

  function automatic void drive_all();
    bit fire;
    vif.rst_n = !reset_low;
    fire = trig.drive(cycle, ports_working());
    if (fire) begin
      int unsigned id = vif.l1a_id;
      int unsigned bcid = vif.l1a_bcid;
      trig.fired(cycle);
      if (ports_working()) begin
        gm_accept(cycle, id, bcid, int'(accepts_since_reset - (events_seen_all() - events_at_reset)));
        accepts_since_reset++;
        accept_ids.push_back(id);
        accept_cycles[id] = cycle;
        accept_bcids[id] = bcid;
      end
      foreach (chips[c]) void'(chips[c].accept(id, bcid, cycle));
    end
    foreach (chips[c]) chips[c].drive(cycle, !ports_working());
    foreach (serializers[u]) serializers[u].drive();
    apb.drive(ports_working(), cycle);
  endfunction

  function automatic void sample_all();
    bit working = ports_working();
`ifdef GLD_TB_ECC
    ecc_poll();
`endif
    foreach (boards[u]) boards[u].sample(cycle, working);
    sample_cover();
    uplink_ctrl_sample(cycle);
    if (apb.phase == 2 && vif.pready === 1'b1 && is_counter_clear(apb.current)) upsets.counter_cleared(cycle);
    apb.sample(cycle);
    trig.sample_busy(vif.busy === 1'b1);
    if (!working && cycle > 2) begin
      if (vif.busy !== 1'b1) tb_error($sformatf("cycle %0d: busy low during reset", cycle));
      if (vif.pready !== 1'b0) tb_error($sformatf("cycle %0d: pready high during reset", cycle));
    end
    if (working) begin
      if ($isunknown(vif.busy) || $isunknown(vif.up_valid) || $isunknown(vif.resync_req) || $isunknown(vif.pready))
        tb_error($sformatf("cycle %0d: a control output is unknown", cycle));
      for (int c = 0; c < NumChips; c++) begin
        if (vif.resync_req[c] === 1'b1) begin
          resync_seen[c].push_back(cycle);
          chips[c].resync_pulse_cycle = cycle;
          void'(gm_resync_pulse(c, cycle));
          if (chips_follow_resync) begin
            // The chip counts anew, and its next header is the one to rejoin with
            chips[c].resync($urandom);
            chips[c].rejoin_armed = 1;
            chips[c].rejoin_armed_at = cycle;
          end
        end
      end
    end
    // Trailer times per L1 ID, for the latency figure
    foreach (chips[c]) begin
      while (chips[c].sent.size() > 0 && chips[c].sent[0].trailer_cycle >= 0) begin
        gld_fragment f = chips[c].sent.pop_front();
        if (!last_trailer.exists(f.l1id) || last_trailer[f.l1id] < f.trailer_cycle)
          last_trailer[f.l1id] = f.trailer_cycle;
        trailer_count[f.l1id] = trailer_count.exists(f.l1id) ? trailer_count[f.l1id] + 1 : 1;
      end
    end

    // Disable windows, cut packets and edges with up_valid high, for the latency figure
    foreach (boards[u]) begin
      if (!boards[u].enabled && !latency_off[u]) begin
        latency_off[u] = 1;
        latency_off_from[u].push_back(cycle);
      end else if (boards[u].enabled && latency_off[u]) begin
        latency_off[u] = 0;
        latency_off_to[u].push_back(cycle);
      end
      if (boards[u].cut_packets != latency_cuts_seen[u]) begin
        latency_cuts_seen[u] = boards[u].cut_packets;
        latency_cut_at[u].push_back(cycle);
      end
      if (vif.up_valid[u] === 1'b1) begin
        if (latency_shown_to[u].size() > 0 && latency_shown_to[u][$] == cycle - 1) latency_shown_to[u][$] = cycle;
        else begin
          latency_shown_from[u].push_back(cycle);
          latency_shown_to[u].push_back(cycle);
        end
      end
    end
    if (cycle >= max_cycles) begin
      $display("WATCHDOG: cycle limit %0d reached in test %s", max_cycles, test_name);
      report();
      $fatal(1, "watchdog");
    end
  endfunction

  // Upsets
  function automatic bit is_counter_clear(gld_apb::request_t request);
    return request.write && request.address == RegCtrl && request.strobe[0] && request.data[1];
  endfunction

  function automatic bit counter_clear_near();
    if (apb.phase != 0 && is_counter_clear(apb.current)) return 1;
    foreach (apb.queue[i]) if (is_counter_clear(apb.queue[i])) return 1;
    return 0;
  endfunction

  // Upsets stop once the release of rst_n is due, and start again two edges
  // after the first working one, so that none lands while the internal reset
  // is being released
  function automatic int upset_mode();
    if (reset_low) return ModeReset;
    if (vif.rst_n !== 1'b1 || cycle < working_from + 2 || counter_clear_near()) return ModeHold;
    return ModeWorking;
  endfunction

  // Runs 0.1 ns after every edge, before any flip of the cycle
  task automatic upset_loop();
    forever begin
      longint flip_edge;
      @(posedge clk);
      #0.1;
      flip_edge = cycle;
      if (upset_mode() == ModeReset && !upset_reset_seen) upsets.reset_asserted(flip_edge);
      upset_reset_seen = upset_mode() == ModeReset;
      upsets.check_repairs(flip_edge);
      upsets.second_uplink_busy = vif.up_valid[NumUplinks-1] === 1'b1;
      // The sweep flips only while an accepted event is still to be sent
      if (upsets.sweep && accepts_since_reset <= events_seen_all() - events_at_reset) continue;
      if (upsets.plan(flip_edge, upset_mode()) > 0) begin
        if (accepts_since_reset > events_seen_all() - events_at_reset) upset_plans_in_flight++;
        #(real'(uniform(30, 1130)) / 100.0);
        upsets.apply_planned(flip_edge, upset_mode());
      end
    end
  endtask

  task automatic upset_start();
    if (upset_started) return;
    upset_started = 1;
    if (!upsets.start()) begin
      upset_started = 0;
      finish();
    end
    if (upsets.count_kind(KindResetSync) == 0) tb_error("no reset synchronizer is bound for upsets");
    $display("upset: %0d protected registers and %0d reset synchronizers, %0d bits, %s", upsets.count_kind(KindRegister),
             upsets.count_kind(KindResetSync), upsets.total_bits,
             upsets.every == 0 ? "no random upsets" :
             upsets.sweep ? $sformatf("a sweep over every target, about one every %0d cycles", upsets.every) :
             $sformatf("one random upset every %0d cycles", upsets.every));
    if ($test$plusargs("upset_list"))
      foreach (upset_targets[i])
        $display("upset: target %0d: %s, %0d bits", i, upset_targets[i].path, upset_targets[i].width);
    fork
      upset_loop();
    join_none
  endtask

  // TMR_CORRECTIONS and STATUS.TMR_UPSET, read once every upset so far is counted
  task automatic upset_check(string where);
    int unsigned counter, status;
    bit was_held = upsets.hold;
    upsets.hold = 1;
    wait_cycles(1);
    while (cycle <= upsets.settled_edge() + 4) wait_cycles(1);
    reg_read(RegTmrCorrections, counter);
    reg_read(RegStatus, status);
    upsets.check(counter, status[3], cycle, where);
    upsets.hold = was_held;
  endtask

  task automatic upset_finish();
    upsets.hold = 1;
    upset_check("end of test");
    upsets.report();
    upsets.report_units();
    if (upsets.sweep) begin
      upsets.sweep_report();
      $display("upset: %0d of %0d sweep flips with an accepted event not yet sent", upset_plans_in_flight,
               upsets.injected);
      if (upset_plans_in_flight != upsets.injected) tb_error("a sweep flip landed with no event in flight");
    end
    if (upset_second_uplink) upsets.second_uplink_report(upsets.sweep);
    if (upsets.injected == 0) tb_error("upset test injected nothing");
  endtask

  // Flips copy `copy` of every register whose path matches `pattern`, 1 ns
  // after the first edge at which all of them have agreeing copies and no
  // reset release or counter clear is near. A negative bit index takes a
  // random bit, a larger one wraps at the width.
  task automatic upset_by_path(string pattern, int copy, int bit_index, output int flipped);
    gld_upset_target found[$];
    upset_find(pattern, found);
    flipped = found.size();
    if (flipped == 0) begin
      tb_error($sformatf("upset pattern \"%s\" matches no protected register", pattern));
      return;
    end
    upset_targets_flip(found, copy, bit_index);
  endtask

  task automatic upset_targets_flip(gld_upset_target found[$], int copy, int bit_index);
    forever begin
      bit busy = 0;
      @(posedge clk);
      foreach (found[i]) if (upsets.busy_until[found[i].index] > cycle) busy = 1;
      if (!busy && upset_mode() != ModeHold) break;
    end
    #1;
    foreach (found[i]) begin
      upset_t u;
      u.target = found[i];
      u.copy = copy;
      u.bit_index = bit_index < 0 ? $urandom_range(found[i].width - 1) : bit_index % found[i].width;
      upsets.apply(u, cycle, upset_mode());
    end
  endtask

  // rst_n falls just after time zero, so that every simulator sees the asynchronous reset
  initial begin
    vif.rst_n = 1'b1;
    vif.link_valid = '0;
    vif.link_data = '0;
    vif.l1a_valid = 1'b0;
    vif.l1a_id = '0;
    vif.l1a_bcid = '0;
    vif.up_ready = '0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    #1;
    vif.rst_n = 1'b0;
  end

  task automatic cycle_loop();
    forever begin
      @(negedge clk);
      cycle++;
      drive_all();
      #5;
      sample_all();
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Reset: rst_n low for a few cycles, released before the edge `cycle + 1`
  task automatic apply_reset(int low_cycles = 5);
    @(negedge clk);
    reset_low = 1'b1;
    working_from = 1 << 30;
    #1;
    vif.rst_n = 1'b0;
    wait_cycles(low_cycles);
    @(negedge clk);
    #2;
    // Released by the next drive phase
    reset_low = 1'b0;
    working_from = cycle + 1 + 2;
    gm_reset(cycle);
    accepts_since_reset = 0;
    events_at_reset = events_seen_all();
    foreach (boards[u]) boards[u].reset();
    uplink_ctrl = 32'h0000_0300;
    apb.queue.delete();
    apb.phase = 0;
    while (cycle < working_from) @(posedge clk);
  endtask

  // Registers
  task automatic reg_write(int unsigned address, int unsigned data, int unsigned strobe = 'hF);
    apb.write(address, data, strobe);
  endtask

  task automatic reg_read(int unsigned address, output int unsigned data);
    apb.read(address, data);
  endtask

  task automatic wait_locked(int limit = 5000);
    int unsigned status;
    longint start = cycle;
    do begin
      reg_read(RegStatus, status);
      if (status[11:8] == 4'hF) return;
      wait_cycles(50);
    end while (cycle - start < limit);
    tb_error($sformatf("links not locked after %0d cycles (STATUS 0x%08h)", limit, status));
  endtask

  function automatic bit chips_idle();
    foreach (chips[c]) if (!chips[c].idle()) return 0;
    return 1;
  endfunction

  // Wait for the stimulus to end and the block to drain
  task automatic drain(int limit = 0);
    int unsigned occupancy;
    longint start;
    if (limit == 0) limit = 3 * timeout_cycles + 20000;
    start = cycle;
    while ((trig.remaining > 0 || trig.directed.size() > 0) && cycle - start < 20 * limit) wait_cycles(10);
    start = cycle;
    while (!chips_idle() && cycle - start < limit) wait_cycles(10);
    foreach (serializers[u]) begin
      serializers[u].mode = ReadyAlways;
      serializers[u].hold = 0;
    end
    wait_cycles(32);
    start = cycle;
    forever begin
      bit uplinks_idle = 1;
      foreach (boards[u]) if (boards[u].packet.size() != 0 || vif.up_valid[u] === 1'b1) uplinks_idle = 0;
      reg_read(RegOccupancy, occupancy);
      if (occupancy == 0 && uplinks_idle) break;
      if (cycle - start > limit) begin
        tb_error($sformatf("block did not drain: OCCUPANCY 0x%08h after %0d cycles", occupancy, limit));
        break;
      end
      wait_cycles(40);
    end
    wait_cycles(20);
  endtask

  // Counters against the model
  task automatic check_counters();
    int unsigned value;
    int unsigned values[NumChipCounters];
    int unsigned accepted, rejected, monitor;
    int unsigned sent[NumUplinks], words[NumUplinks], discarded[NumUplinks], other_words[NumUplinks];
    for (int c = 0; c < NumChips; c++) begin
      for (int n = 0; n < NumChipCounters; n++) begin
        reg_read(RegChipCounters + 'h80 * c + 4 * n, value);
        values[n] = value;
      end
      if (gm_check_chip_counters(c, values) != 0) tb_error($sformatf("chip %0d counters disagree", c));
      $display("chip %0d counters: %p", c, values);
    end
    reg_read(RegTriggersAccepted, accepted);
    reg_read(RegTriggersRejected, rejected);
    reg_read(RegEventsSent, sent[0]);
    reg_read(RegUplinkWords, words[0]);
    reg_read(RegMonitorPackets, monitor);
    sent[1] = 0;
    words[1] = 0;
    discarded = '{default: 0};
    if (UplinksBuilt > 1) begin
      reg_read(RegEventsSent1, sent[1]);
      reg_read(RegUplinkWords1, words[1]);
      reg_read(RegEventsDiscarded0, discarded[0]);
      reg_read(RegEventsDiscarded1, discarded[1]);
    end
    foreach (boards[u]) other_words[u] = int'(boards[u].monitor_words + boards[u].cut_words);
    if (monitor != monitor_packets_all())
      tb_error($sformatf("MONITOR_PACKETS %0d, seen %0d", monitor, monitor_packets_all()));
    if (gm_check_global_counters(accepted, rejected, sent, words, discarded, other_words) != 0)
      tb_error("global counters disagree");
    $display("triggers accepted %0d rejected %0d, events %0d, uplink words %0d", accepted, rejected, sent[0],
             words[0]);
    if (UplinksBuilt > 1)
      $display("uplink 1: events %0d, words %0d; discarded on uplinks 0 and 1: %0d %0d", sent[1], words[1],
               discarded[0], discarded[1]);
    reg_read(RegStatus, value);
    for (int c = 0; c < NumChips; c++)
      if (expect_health_normal[c] && value[16+2*c+:2] != 0)
        tb_error($sformatf("chip %0d health state %0d at the end, expected normal", c, value[16+2*c+:2]));
    check_ecc("end of test");
  endtask

  // Error correction registers against what the testbench injected. The
  // block is idle, so any lost page has been rebuilt into the free store.
  task automatic check_ecc(string where);
    int unsigned corrected, uncorrectable, status, info, lost, occupancy;
    reg_read(RegEccCorrected, corrected);
    reg_read(RegEccUncorrectable, uncorrectable);
    reg_read(RegStatus, status);
    reg_read(RegEccErrorInfo, info);
    reg_read(RegPagesLost, lost);
    reg_read(RegOccupancy, occupancy);
    $display("%s: ECC_CORRECTED %0d ECC_UNCORRECTABLE %0d STATUS 0x%08h ECC_ERROR_INFO 0x%08h PAGES_LOST %0d", where,
             corrected, uncorrectable, status, info, lost);
    if (corrected < ecc_corrected_low || corrected > ecc_corrected_high)
      tb_error($sformatf("%s: ECC_CORRECTED %0d, expected %0d to %0d", where, corrected, ecc_corrected_low,
                         ecc_corrected_high));
    if (uncorrectable < ecc_uncorrectable_low || uncorrectable > ecc_uncorrectable_high)
      tb_error($sformatf("%s: ECC_UNCORRECTABLE %0d, expected %0d to %0d", where, uncorrectable,
                         ecc_uncorrectable_low, ecc_uncorrectable_high));
    if (status[StatusEccFatal] != ecc_fatal_expected)
      tb_error($sformatf("%s: STATUS.ECC_FATAL %0d, expected %0d", where, status[StatusEccFatal], ecc_fatal_expected));
    if (info != (ecc_fatal_expected ? ecc_info_expected : 0))
      tb_error($sformatf("%s: ECC_ERROR_INFO 0x%08h, expected 0x%08h", where, info,
                         ecc_fatal_expected ? ecc_info_expected : 0));
    if (lost != 0 || occupancy[25:16] != 0)
      tb_error($sformatf("%s: %0d pages lost and %0d used at idle, expected none", where, lost, occupancy[25:16]));
    if (status[StatusGuaranteeAtRisk]) tb_error($sformatf("%s: STATUS.GUARANTEE_AT_RISK set at idle", where));
    if (gm_ecc_doubles_unseen() != 0) tb_error($sformatf("%s: double errors that no event showed", where));
  endtask

  function automatic longint monitor_packets_all();
    longint total = 0;
    foreach (boards[u]) total += boards[u].monitor_packets;
    return total;
  endfunction

  // Latency from the last trailer to the first uplink word, with the uplink
  // idle. A word appears on the first edge that can take it. The release
  // pointer may also take up to 16 cycles after the previous event's first
  // word plus one cycle per entry between the two, and the later bound holds.
  int latency_max_uplink[NumUplinks] = '{default: -1};
  int latency_count_uplink[NumUplinks];
  int latency_over_uplink[NumUplinks];
  int latency_left_out_uplink[NumUplinks];
  int latency_accept_index[int unsigned];

  // Accepts of this uplink between its previous event sent and this one, which were
  // discarded or rejected
  function automatic bit latency_unsent_before(int uplink, int index);
    gld_scoreboard b = boards[uplink];
    int unsigned id = b.event_ids[index];
    int from = -1;
    if (!latency_accept_index.exists(id)) return 1;
    if (index > 0) begin
      if (!latency_accept_index.exists(b.event_ids[index-1])) return 1;
      from = latency_accept_index[b.event_ids[index-1]];
    end
    if (from >= latency_accept_index[id]) return 1;
    for (int k = from + 1; k < latency_accept_index[id]; k++)
      if (gm_uplink_of(int'(accept_ids[k])) == uplink) return 1;
    return 0;
  endfunction

  // Whether the uplink showed a word on any edge from the trailer up to the one before the first word
  function automatic bit latency_shown_between(int uplink, longint trailer, longint first);
    int low = 0, high = latency_shown_to[uplink].size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (latency_shown_to[uplink][middle] < trailer) low = middle + 1;
      else high = middle;
    end
    return low < latency_shown_to[uplink].size() && latency_shown_from[uplink][low] < first;
  endfunction

  // The uplink is busy while it shows or holds another packet, while it is off, and while it
  // drops events, which is not seen at the ports. An event counts as busy when another packet
  // was shown between its trailer and its first word, when a packet was cut after the previous
  // packet left, when the uplink was off at the trailer or before the first word was due, or
  // when the uplink was off between the previous packet and the first word and an accept of
  // this uplink in between went unsent.
  function automatic bit latency_uplink_off(int uplink, int index, longint trailer, longint first, longint bound,
                                            longint previous_done);
    longint due = first < bound ? first : bound;
    if (latency_shown_between(uplink, trailer, first)) return 1;
    foreach (latency_cut_at[uplink][k])
      if (latency_cut_at[uplink][k] > previous_done && latency_cut_at[uplink][k] <= first) return 1;
    foreach (latency_off_from[uplink][k]) begin
      longint from = latency_off_from[uplink][k];
      bit still_off = k >= latency_off_to[uplink].size();
      longint to = still_off ? first : latency_off_to[uplink][k];
      if (from <= due && to >= trailer) return 1;
      if (from <= first && to >= previous_done && latency_unsent_before(uplink, index)) return 1;
    end
    return 0;
  endfunction

  // The bound counts from the edge that takes the last trailer word to the edge on which
  // up_valid first shows the event, so a first word 32 edges later is just in time.
  function automatic void latency_figures();
    latency_left_out_uplink = '{default: 0};
    latency_accept_index.delete();
    foreach (accept_ids[k]) latency_accept_index[accept_ids[k]] = k;
    foreach (boards[u]) begin
      gld_scoreboard b = boards[u];
      foreach (b.event_ids[i]) begin
        int unsigned id = b.event_ids[i];
        longint first = b.event_first_cycle[id];
        longint previous_done = b.event_previous_done.exists(id) ? b.event_previous_done[id] : 0;
        longint bound;
        // L1 IDs between this event and the one before, modulo 2^32 across the wrap
        int unsigned between = i > 0 ? id - b.event_ids[i-1] - 1 : 0;
        if (!last_trailer.exists(id) || !b.event_all_present[id] || trailer_count[id] != NumChips) continue;
        // Idle uplink: the previous event left before this trailer
        if (previous_done >= last_trailer[id]) continue;
        bound = last_trailer[id] + 32;
        if (i > 0 && b.event_first_cycle[b.event_ids[i-1]] + between + 16 > bound)
          bound = b.event_first_cycle[b.event_ids[i-1]] + between + 16;
        if (latency_uplink_off(u, i, last_trailer[id], first, bound, previous_done)) begin
          latency_left_out_uplink[u]++;
          continue;
        end
        if (first - last_trailer[id] > latency_max) latency_max = int'(first - last_trailer[id]);
        if (first - last_trailer[id] > latency_max_uplink[u]) latency_max_uplink[u] = int'(first - last_trailer[id]);
        if (first > bound) begin
          latency_over_uplink[u]++;
          $display("uplink %0d: event 0x%08h first offered on %0d, %0d cycles after its last trailer on %0d, bound %0d",
                   u, id, first, first - last_trailer[id], last_trailer[id], bound);
        end
        latency_count++;
        latency_count_uplink[u]++;
      end
    end
  endfunction

  // Wait between packets. Once an event is waiting, its uplink must show a word on every edge
  // from the one after the previous packet's last transfer up to the event's word 0. The ports do
  // not show when an event starts waiting, so the check takes the latest edge by which the
  // specification has it waiting, and word 0 must show on that edge or earlier:
  //   (a) the edge after the one that transferred the last word of the packet before it,
  //   (b) 32 edges after the edge whose link word carries the last bit of its last trailer,
  //   (c) 16 edges after its deadline D = a + TIMEOUT, when a chip's fragment is not in it,
  //   (d) 16 edges after f + n, with f the edge that showed word 0 of the uplink's previous
  //       event and n the L1 IDs between the two. Rejected accepts count in n, which only
  //       widens the bound.
  // A word shows on the first edge on which up_valid is high with it, as in the latency figure.
  // Word 0 on the edge after the previous packet's last transfer is therefore a wait of zero.
  //
  // The exceptions are those of the latency figure. An event is left out when a packet was cut
  // after the previous packet left, because the cut packet never ends at the ports. It is left
  // out when the uplink was off at any edge from its last trailer (its accept when it carries no
  // fragment) to the edge its word 0 was due, because a disabled uplink drains waiting events
  // inside the block. It is also left out when the uplink was off between the previous packet and
  // word 0 while an accept of that uplink in between went unsent, because the uplink may have
  // been dropping that event, and the ports do not tell a discarded event from a rejected
  // trigger. After a reset, (a) and (d) count only packets since the reset, because the reset
  // dropped whatever was under way.
  int wait_max_uplink[NumUplinks];
  int wait_count_uplink[NumUplinks];
  int wait_checked_uplink[NumUplinks];
  int wait_over_uplink[NumUplinks];
  int wait_left_out_uplink[NumUplinks];
  // Events whose bound came from the previous packet, the trailer, the deadline and the pointer
  int wait_bound_from[NumUplinks][4];
  // Per uplink and event, the edge by which (b) to (d) have it waiting, for the backlog figure
  longint wait_ready_edge[NumUplinks][int unsigned];
  localparam int WaitPrintLimit = 10;

  function automatic void wait_figures(bit show = 1);
    latency_accept_index.delete();
    foreach (accept_ids[k]) latency_accept_index[accept_ids[k]] = k;
    foreach (boards[u]) begin
      gld_scoreboard b = boards[u];
      wait_max_uplink[u] = -1;
      wait_count_uplink[u] = 0;
      wait_checked_uplink[u] = 0;
      wait_over_uplink[u] = 0;
      wait_left_out_uplink[u] = 0;
      wait_bound_from[u] = '{default: 0};
      wait_ready_edge[u].delete();
      foreach (b.event_ids[i]) begin
        int unsigned id = b.event_ids[i];
        longint first = b.event_first_cycle[id];
        longint previous_done = b.event_previous_done.exists(id) ? b.event_previous_done[id] : 0;
        longint bound_terms[4] = '{-1, -1, -1, -1};
        longint ready = -1, bound = -1, start;
        int source = 0;
        // L1 IDs between this event and the one before, modulo 2^32 across the wrap
        int unsigned between = b.event_previous_id.exists(id) ? id - b.event_previous_id[id] - 1 : 0;
        if (!b.event_deadline.exists(id) || b.event_deadline[id] < 0) continue;
        if (b.event_after_packet[id]) bound_terms[0] = previous_done + 1;
        if (b.event_trailer[id] >= 0) bound_terms[1] = b.event_trailer[id] + 32;
        if (b.event_silent[id]) bound_terms[2] = b.event_deadline[id] + 16;
        if (b.event_after_event[id] && b.event_first_cycle.exists(b.event_previous_id[id]))
          bound_terms[3] = b.event_first_cycle[b.event_previous_id[id]] + between + 16;
        for (int k = 1; k < 4; k++) if (bound_terms[k] > ready) ready = bound_terms[k];
        wait_ready_edge[u][id] = ready;
        for (int k = 0; k < 4; k++) begin
          if (bound_terms[k] > bound) begin
            bound = bound_terms[k];
            source = k;
          end
        end

        // Exceptions
        start = b.event_trailer[id] >= 0 ? b.event_trailer[id] :
                accept_cycles.exists(id) ? accept_cycles[id] : previous_done;
        if (wait_uplink_off(u, i, start, first, bound, previous_done)) begin
          wait_left_out_uplink[u]++;
          continue;
        end

        wait_checked_uplink[u]++;
        wait_bound_from[u][source]++;
        // Waiting by the edge after the previous packet: the wait between the two must be zero
        if (bound_terms[0] >= 0 && ready <= bound_terms[0]) begin
          wait_count_uplink[u]++;
          if (first - bound_terms[0] > wait_max_uplink[u]) wait_max_uplink[u] = int'(first - bound_terms[0]);
        end
        if (first > bound) begin
          wait_over_uplink[u]++;
          if (show && wait_over_uplink[u] <= WaitPrintLimit)
            $display("uplink %0d: event 0x%08h word 0 on edge %0d, due by edge %0d: previous packet's last transfer %s, last trailer %s, deadline %s, previous event's word 0 %s",
                     u, id, first, bound,
                     bound_terms[0] >= 0 ? $sformatf("%0d", previous_done) : "none since reset",
                     b.event_trailer[id] >= 0 ? $sformatf("%0d", b.event_trailer[id]) : "none",
                     b.event_silent[id] ? $sformatf("%0d with a chip silent", b.event_deadline[id]) : "not used",
                     bound_terms[3] >= 0 ? $sformatf("%0d with %0d L1 IDs between", b.event_first_cycle[b.event_previous_id[id]],
                                                     between) : "none since reset");
        end
      end
    end
  endfunction

  // The disable and cut exceptions of the latency figure, from the edge `start` on
  function automatic bit wait_uplink_off(int uplink, int index, longint start, longint first, longint bound,
                                         longint previous_done);
    longint due = first < bound ? first : bound;
    foreach (latency_cut_at[uplink][k])
      if (latency_cut_at[uplink][k] > previous_done && latency_cut_at[uplink][k] <= first) return 1;
    foreach (latency_off_from[uplink][k]) begin
      longint from = latency_off_from[uplink][k];
      bit still_off = k >= latency_off_to[uplink].size();
      longint to = still_off ? first : latency_off_to[uplink][k];
      if (from <= due && to >= start) return 1;
      if (from <= first && to >= previous_done && latency_unsent_before(uplink, index)) return 1;
    end
    return 0;
  endfunction

  function automatic void wait_report();
    foreach (boards[u]) begin
      if (wait_checked_uplink[u] == 0 && wait_left_out_uplink[u] == 0) continue;
      if (wait_count_uplink[u] > 0)
        $display("FIGURE packet_wait_max_cycles_uplink%0d=%0d waiting_events=%0d events=%0d over_bound=%0d left_out=%0d", u,
                 wait_max_uplink[u], wait_count_uplink[u], wait_checked_uplink[u], wait_over_uplink[u],
                 wait_left_out_uplink[u]);
      else
        $display("FIGURE packet_wait_max_cycles_uplink%0d=none waiting_events=0 events=%0d over_bound=%0d left_out=%0d", u,
                 wait_checked_uplink[u], wait_over_uplink[u], wait_left_out_uplink[u]);
      $display("uplink %0d: word 0 due after the previous packet for %0d events, after the last trailer for %0d, after the deadline for %0d, after the pointer for %0d",
               u, wait_bound_from[u][0], wait_bound_from[u][1], wait_bound_from[u][2], wait_bound_from[u][3]);
      if (wait_over_uplink[u] > 0)
        tb_error($sformatf("uplink %0d: %0d events showed word 0 after the edge by which they were waiting", u,
                           wait_over_uplink[u]));
    end
  endfunction

  // Share in percent of the edges from `from` to `to` with a backlog on uplink `uplink` on which
  // the uplink showed a word, for a window in which up_ready is high throughout, so that a word
  // shown is a word taken. An edge has a backlog while a packet is under way (from the edge
  // that shows word 0 to the one that takes its last word) or while an event is waiting by the
  // bounds (b) to (d) of the wait check and has not shown word 0. Needs wait_figures first.
  function automatic real backlog_percent(int uplink, longint from, longint to, output longint backlog);
    gld_scoreboard b = boards[uplink];
    bit marked[] = new[to - from + 1];
    longint shown = 0;
    backlog = 0;
    foreach (b.log_done[k]) begin
      for (longint t = b.log_first[k]; t <= b.log_done[k]; t++)
        if (t >= from && t <= to) marked[t-from] = 1'b1;
    end
    foreach (wait_ready_edge[uplink][id]) begin
      longint first = b.event_first_cycle[id];
      for (longint t = wait_ready_edge[uplink][id]; t < first; t++)
        if (t >= from && t <= to) marked[t-from] = 1'b1;
    end
    foreach (latency_shown_from[uplink][k]) begin
      for (longint t = latency_shown_from[uplink][k]; t <= latency_shown_to[uplink][k]; t++)
        if (t >= from && t <= to && marked[t-from]) shown++;
    end
    foreach (marked[t]) backlog += marked[t];
    return backlog == 0 ? 0.0 : 100.0 * real'(shown) / real'(backlog);
  endfunction

  function automatic void report();
    error_count += gm_errors() + upsets.errors;
  endfunction

  task automatic finish();
    if (upset_started) upset_finish();
    if (measure_latency) begin
      latency_figures();
      if (latency_count > 0) begin
        $display("FIGURE latency_max_cycles=%0d events=%0d", latency_max, latency_count);
        if (UplinksBuilt == 1 && latency_max > 32)
          tb_error($sformatf("trailer-to-uplink latency %0d above 32 cycles", latency_max));
      end
      if (UplinksBuilt > 1)
        foreach (boards[u]) begin
          if (latency_count_uplink[u] > 0)
            $display("FIGURE latency_max_cycles_uplink%0d=%0d events=%0d over_bound=%0d left_out=%0d", u,
                     latency_max_uplink[u], latency_count_uplink[u], latency_over_uplink[u],
                     latency_left_out_uplink[u]);
          if (latency_over_uplink[u] > 0)
            tb_error($sformatf("uplink %0d: %0d events later than 32 cycles after their last trailer and the release bound",
                               u, latency_over_uplink[u]));
        end
    end
    if (measure_latency) begin
      wait_figures();
      wait_report();
    end
    foreach (boards[u])
      if (boards[u].idle_edges > 0)
        $display("uplink %0d: up_valid low on %0d edges inside %0d packets", u, boards[u].idle_edges,
                 boards[u].idle_packets);
    report();
    $display("test %s (seed plusarg %0d): %0d cycles, %0d accepts, %0d events, %0d monitoring packets",
             test_name, seed, cycle, trig.accepts_sent, events_seen_all(), monitor_packets_all());
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "test failed");
    end
  endtask

  // Common opening: reset, lock, optional settings
  task automatic bring_up();
    apply_reset();
    wait_locked();
    if (upset_test) upset_start();
  endtask

  `include "gld_tb_tests.svh"
  `include "gld_tb_up2.svh"
  `include "gld_tb_gls.svh"
  `include "gld_tb_up2_mix.svh"
  `include "gld_tb_port_limit.svh"
  `include "gld_tb_epoch.svh"
`ifdef GLD_TB_ECC
  `include "gld_tb_ecc.svh"
  `include "gld_tb_ecc_inject.svh"
`endif

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "single_event";
    // The simulator's own seed drives $urandom unless +seed is given
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else seed = -1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    for (int c = 0; c < NumChips; c++) chips[c] = new(vif, c);
    trig = new(vif);
    serializers[0] = new(vif, 0);
    apb = new(vif);
    boards[0] = new(vif, 0);
    // Uplink 1's models are built without drawing from this thread's generator, so that the
    // stimulus of every test with one uplink stays as it was
    begin
      string uplink1_state;
      uplink1_state = process::self().get_randstate();
      serializers[1] = new(vif, 1);
      boards[1] = new(vif, 1);
      process::self().set_randstate(uplink1_state);
    end
    serializer = serializers[0];
    board = boards[0];
    gm_uplinks(UplinksBuilt);
    // The injector is built in every test, so it must not draw from this thread's generator,
    // which would shift the stimulus of the tests that run no upsets
    begin
      string generator_state = process::self().get_randstate();
      upsets = new();
      process::self().set_randstate(generator_state);
    end
    foreach (boards[u]) begin
      boards[u].trace_packets = $test$plusargs("trace_packets");
      foreach (chips[c]) boards[u].chips[c] = chips[c];
    end
    gm_reset(0);
    fork
      cycle_loop();
    join_none
    run_test(test_name);
    finish();
  end
endmodule
