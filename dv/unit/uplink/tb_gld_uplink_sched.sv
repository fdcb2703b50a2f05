// Uplink scheduler unit test: table, buffer and serializer models and an own packet builder
//
// The testbench plays the event table with a release port per uplink, the buffer (descriptors
// two cycles after the request on the one shared port, with the payload words of a partial last
// word in their tail, and the full buffer words as a stream per uplink), the two serializers and
// the registers' UPLINK_CTRL. It builds every expected packet itself, with the CRC from zlib
// through DPI, and checks each word on both uplinks, the pulses, epoch_busy, readback drops,
// status records, discards and resets in mid-traffic, that no uplink idles inside a packet or
// between packets while an event or a readback could start, and in some scenarios the release
// latency, the monitoring share, the hand-over of the monitoring class and descriptors and words
// that the buffer marks corrupt. The scenario is picked with +scenario=random|backlog|latency|
// monitor|reset|dual|dual_reset|dual_backlog|dual_latency|lead|late|held|handover|enable.
module tb_gld_uplink_sched;

  import gld_pkg::*;

  import "DPI-C" function int gld_zlib_open();
  import "DPI-C" function int unsigned gld_zlib_crc32_word(
    input int unsigned crc,
    input int unsigned word
  );
  import "DPI-C" function int unsigned gld_zlib_crc32_check();

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned Uplinks = NumUplinks;
  // Entries the testbench keeps allocated at most, from the oldest event not yet released to
  // the newest, so that a descriptor is never overwritten before its event has read it
  localparam int unsigned TableLimit = 48;
  // Uplink words in a buffer word and in a page
  localparam int unsigned LanesPerWord = BufWordW / UpW;
  localparam int unsigned PageLanes = WordsPerPage * LanesPerWord;

  // Knobs, set by the scenario
  string       scenario;
  int unsigned event_total;
  int unsigned ready_percent            [Uplinks];
  int unsigned stall_per_mille          [Uplinks];
  int unsigned early_percent;
  int unsigned command_ready_percent;
  int unsigned release_gap_max;
  bit          wait_idle;
  int unsigned readback_per_mille;
  int unsigned readback_burst_per_mille;
  int unsigned period;
  int unsigned max_words;
  int unsigned big_words_percent;
  int unsigned huge_per_mille;
  bit          measure_backlog;
  int unsigned max_cycles;
  int unsigned reset_per_10k;
  bit          buffer_single;
  int unsigned lead_percent;
  int unsigned short_percent;
  bit          idle_reported;
  int unsigned desc_corrupt_per_mille;
  int unsigned word_corrupt_per_mille;
  logic [15:0] uplink_map;
  int unsigned map_change_per_mille;
  bit          balance_uplinks;
  int unsigned monitor_change_per_10k;
  int unsigned enable_change_per_10k;
  bit          handover_run;
  int unsigned handover_rounds;

  // Clock and reset
  logic        clk = 1'b0;
  logic        power_rst_n = 1'b1;
  logic        mid_rst_n = 1'b1;
  logic        rst_n;
  int          cycle = 0;

  always #6.25ns clk = ~clk;

  assign rst_n = power_rst_n && mid_rst_n;

  // Device under test
  gld_cfg_t                                            cfg_now;
  gld_uplink_ctrl_t                                    uplink_ctrl;
  logic               [  Uplinks-1:0]                  release_valid;
  logic               [  Uplinks-1:0]                  release_ready;
  gld_release_t       [  Uplinks-1:0]                  release_event;
  logic                                                desc_req_valid;
  gld_desc_req_t                                       desc_req;
  logic                                                desc_rsp_valid;
  gld_desc_t                                           desc_rsp;
  logic                                                desc_rsp_corrupt;
  logic               [  Uplinks-1:0]                  read_cmd_valid;
  logic               [  Uplinks-1:0]                  read_cmd_ready;
  gld_read_cmd_t      [  Uplinks-1:0]                  read_cmd;
  logic               [  Uplinks-1:0]                  read_valid;
  logic               [  Uplinks-1:0]                  read_ready;
  logic               [  Uplinks-1:0][        UpW-1:0] read_data;
  logic               [  Uplinks-1:0]                  read_corrupt;
  logic               [  Uplinks-1:0]                  read_fetched;
  logic               [ NumChips-1:0]                  readback_valid;
  gld_readback_t      [ NumChips-1:0]                  readback;
  gld_health_e        [ NumChips-1:0]                  health;
  logic               [ NumChips-1:0]                  link_locked;
  logic                                                busy;
  logic               [PageCountW-1:0]                 used_pages;
  logic               [EntryCountW-1:0]                open_entries;
  logic               [  Uplinks-1:0][        UpW-1:0] up_data;
  logic               [  Uplinks-1:0]                  up_valid;
  logic               [  Uplinks-1:0]                  up_ready;
  logic               [          1:0]                  epoch_busy;
  gld_uplink_counts_t [  Uplinks-1:0]                  uplink_counts;
  logic                                                monitor_packet;
  gld_chip_counts_t   [ NumChips-1:0]                  counts;

  gld_uplink_sched #(
      .release_t (gld_release_t),
      .desc_t    (gld_desc_t),
      .desc_req_t(gld_desc_req_t),
      .read_cmd_t(gld_read_cmd_t),
      .readback_t(gld_readback_t),
      .cfg_t     (gld_cfg_t),
      .counts_t  (gld_chip_counts_t)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_now         (cfg_now),
      .uplink_ctrl     (uplink_ctrl),
      .release_valid   (release_valid),
      .release_ready   (release_ready),
      .release_event   (release_event),
      .desc_req_valid  (desc_req_valid),
      .desc_req        (desc_req),
      .desc_rsp_valid  (desc_rsp_valid),
      .desc_rsp        (desc_rsp),
      .desc_rsp_corrupt(desc_rsp_corrupt),
      .read_cmd_valid  (read_cmd_valid),
      .read_cmd_ready  (read_cmd_ready),
      .read_cmd        (read_cmd),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_data       (read_data),
      .read_corrupt    (read_corrupt),
      .read_fetched    (read_fetched),
      .readback_valid  (readback_valid),
      .readback        (readback),
      .health          (health),
      .link_locked     (link_locked),
      .busy            (busy),
      .used_pages      (used_pages),
      .open_entries    (open_entries),
      .up_data         (up_data),
      .up_valid        (up_valid),
      .up_ready        (up_ready),
      .epoch_busy      (epoch_busy),
      .uplink_counts   (uplink_counts),
      .monitor_packet  (monitor_packet),
      .counts          (counts),
      .tmr_mismatch    ()
  );

  // One event as the table holds it, with its descriptors, payload and expected packet
  class tb_event;
    int unsigned index;
    int unsigned entry;
    int unsigned l1id;
    int unsigned bcid;
    int unsigned uplink;
    bit epoch;
    gld_chip_state_e state[NumChips];
    int unsigned head_page[NumChips];
    int unsigned words[NumChips];
    int unsigned regions[NumChips];
    bit truncated[NumChips];
    bit crc_error[NumChips];
    bit desc_corrupt[NumChips];
    bit words_corrupt[NumChips];
    int unsigned payload[$];
    int unsigned packet[$];
    int unsigned done_count;
    int unsigned reads;
    int rise_cycle;
    int accept_cycle;
    int first_grant;
  endclass

  // A read command the buffer expects, with the words of its full buffer words
  class tb_command;
    int unsigned head_page;
    int unsigned words;
    int unsigned chip;
    int unsigned data[$];
    bit corrupt[$];
    tb_event owner;
  endclass

  // A readback kept in its chip's queue
  class tb_readback;
    int unsigned chip;
    int unsigned order;
    int unsigned address;
    int unsigned data;
    int kept_cycle;
    int start_cycle;
  endclass

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : ($urandom % limit);
  endfunction

  function automatic bit chance_percent(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit chance_per_mille(int unsigned per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  // Flags of one chip, from the lowest bit: present, missing, truncated, CRC error, quarantined.
  // A fragment whose descriptor was lost is present with its other flags clear.
  function automatic logic [4:0] chip_flags(tb_event ev, int chip);
    logic present;
    logic intact;
    present = (ev.state[chip] == ChipDone);
    intact  = present && !ev.desc_corrupt[chip];
    return {
      ev.state[chip] == ChipQuarantined,
      intact && ev.crc_error[chip],
      intact && ev.truncated[chip],
      !present,
      present
    };
  endfunction

  // Words and records that the fragment header gives
  function automatic int unsigned fragment_words_of(tb_event ev, int chip);
    return (ev.state[chip] == ChipDone && !ev.desc_corrupt[chip]) ? ev.words[chip] : 0;
  endfunction

  // Lanes of a partial last buffer word, from 0 to 3
  function automatic int unsigned tail_lanes_of(int unsigned words);
    return words % LanesPerWord;
  endfunction

  function automatic int unsigned crc_of(int unsigned words[$]);
    int unsigned crc;
    crc = 0;
    foreach (words[i]) crc = gld_zlib_crc32_word(crc, words[i]);
    return crc;
  endfunction

  // Packet builder
  function automatic void build_packet(tb_event ev);
    int unsigned length;
    int unsigned word;
    int unsigned offset;
    int unsigned corrupted;
    length = 3 + 2;
    corrupted = 0;
    for (int chip = 0; chip < NumChips; chip++) begin
      length += 1 + fragment_words_of(ev, chip);
      if (ev.state[chip] == ChipDone && (ev.desc_corrupt[chip] || ev.words_corrupt[chip])) begin
        corrupted |= 1 << chip;
      end
    end
    ev.packet.delete();
    ev.packet.push_back({4'h1, 12'h000, length[15:0]});
    ev.packet.push_back(ev.l1id);
    word = ev.bcid & 32'hFFF;
    for (int chip = 0; chip < NumChips; chip++) begin
      word |= 32'(chip_flags(ev, chip)) << (12 + 5 * chip);
    end
    ev.packet.push_back(word);
    offset = 0;
    for (int chip = 0; chip < NumChips; chip++) begin
      int unsigned fragment_words;
      int unsigned fragment_regions;
      fragment_words   = fragment_words_of(ev, chip);
      fragment_regions = (ev.state[chip] == ChipDone && !ev.desc_corrupt[chip]) ?
          ev.regions[chip] : 0;
      ev.packet.push_back((chip << 30) | (32'(chip_flags(ev, chip
                          )) << 25) | (fragment_regions << 13) | fragment_words);
      for (int i = 0; i < int'(fragment_words); i++) begin
        ev.packet.push_back(ev.payload[offset]);
        offset++;
      end
    end
    ev.packet.push_back(length | (corrupted << 16));
    ev.packet.push_back(crc_of(ev.packet));
  endfunction

  // Table contents and queues of the models
  gld_desc_t                    descriptor_memory    [Entries] [NumChips];
  bit                           desc_corrupt_memory  [Entries] [NumChips];
  int unsigned                  corrupt_descriptors;
  int unsigned                  corrupt_words;
  int unsigned                  corrupt_trailers;
  tb_event                      table_queue          [Uplinks] [$];
  tb_event                      expected_events      [Uplinks] [$];
  tb_command                    expected_commands    [Uplinks] [$];
  int unsigned                  buffer_words         [Uplinks] [$];
  bit                           buffer_corrupt       [Uplinks] [$];
  int                           buffer_ready_cycle   [Uplinks] [$];
  tb_event                      current              [Uplinks];
  int unsigned                  next_entry;
  int unsigned                  next_l1id;
  bit                           next_epoch;
  int unsigned                  events_made;
  int unsigned                  events_mapped        [Uplinks];
  int unsigned                  release_gap          [Uplinks];

  // Descriptor tracking of the offered releases, by nonblocking update for the assertion
  logic          [Uplinks-1:0][NumChips-1:0] requested_mask;
  logic          [Uplinks-1:0][NumChips-1:0] answered_mask;
  logic          [Uplinks-1:0][NumChips-1:0] offered_done;
  logic          [Uplinks-1:0]               descriptors_complete;
  logic                                      pipe_valid;
  gld_desc_req_t                             pipe_request;
  int unsigned                               pipe_uplink;
  logic          [ChipW-1:0]                 answer_chip;
  int unsigned                               answer_uplink;
  int unsigned                               desc_requests        [Uplinks];

  always_comb begin
    for (int u = 0; u < Uplinks; u++) begin
      logic [NumChips-1:0] answered_now;
      answered_now = answered_mask[u];
      if (desc_rsp_valid && answer_uplink == u) begin
        answered_now = answered_now | (NumChips'(1) << answer_chip);
      end
      descriptors_complete[u] = (requested_mask[u] == offered_done[u]) &&
          (answered_now == offered_done[u]);
    end
  end

  // Readbacks
  tb_readback  readback_pending     [NumChips] [$];
  tb_readback  readback_done        [NumChips] [$];
  int unsigned readback_sequence    [NumChips];
  int          readback_last        [ Uplinks] [NumChips];
  int unsigned readback_sent        [NumChips];
  int unsigned readback_dropped     [NumChips];
  int unsigned readback_received    [NumChips];
  int unsigned readback_on_uplink   [ Uplinks];
  int unsigned burst_left           [NumChips];
  int unsigned readback_flushed     [NumChips];

  // Resets in mid-traffic
  int unsigned mid_reset_left;
  int unsigned resets_done;
  int unsigned events_lost;

  // Status model
  int unsigned tick_count;
  int unsigned tick_cycle           [$];
  int unsigned tick_state           [$];
  int unsigned tick_occupancy       [$];
  int unsigned tick_events          [$] [Uplinks];
  bit          tick_quiet           [$];
  bit          tick_used            [$];
  int unsigned status_received;
  int unsigned status_exact;

  // Uplink control as the registers drive it
  int          monitor_changed_cycle;
  int          enable_changed_cycle [Uplinks];
  int unsigned monitor_changes;
  int unsigned owner_disables;
  int unsigned enable_changes       [Uplinks];
  bit          discard_window       [Uplinks];
  bit          disable_at_last      [Uplinks];
  int          disable_drawn_cycle  [Uplinks];
  bit          hold_once            [Uplinks];
  int unsigned last_word_disables   [Uplinks];

  // Uplink receivers
  int unsigned packet_words         [Uplinks] [$];
  int unsigned packet_length        [Uplinks];
  int          word_visible_cycle   [Uplinks];
  int          packet_visible_cycle [Uplinks];
  bit          word_held            [Uplinks];
  int unsigned gap_cycles           [Uplinks];
  int unsigned events_received      [Uplinks];
  int unsigned events_discarded     [Uplinks];
  int unsigned events_cut           [Uplinks];
  int unsigned events_sent_count    [Uplinks];
  int unsigned words_sent_count     [Uplinks];
  int unsigned monitor_received;
  int unsigned monitor_ended;
  int unsigned tail_fragments       [LanesPerWord];
  int unsigned tail_only_events;
  int unsigned wait_cycles          [Uplinks];
  int unsigned monitor_past_held    [Uplinks];
  int unsigned monitor_pulses;
  int unsigned epoch_open           [2];
  int unsigned stall_left           [Uplinks];
  int          latency_worst        [Uplinks] [NumChips+1];
  int unsigned latency_count        [Uplinks] [NumChips+1];

  // Backlog measurement, per uplink
  bit          window_open          [Uplinks];
  bit          window_done          [Uplinks];
  int unsigned window_cycles        [Uplinks];
  int unsigned window_words         [Uplinks];
  int unsigned window_bubbles       [Uplinks];
  int unsigned window_monitor_words [Uplinks];
  int unsigned window_event_words   [Uplinks];
  int unsigned max_event_length;

  // Hand-over run
  typedef enum int {
    HandoverIdle,
    HandoverWaitStart,
    HandoverHeld,
    HandoverRelease
  } handover_phase_e;

  handover_phase_e handover_phase;
  int unsigned     handover_round;
  int              handover_cycle;
  int unsigned     handover_old;
  int unsigned     handover_new_before;
  int unsigned     handover_moved;
  int              handover_held_worst;

  function automatic int unsigned allocated_entries();
    int unsigned oldest;
    oldest = events_made;
    for (int u = 0; u < Uplinks; u++) begin
      if (table_queue[u].size() != 0 && table_queue[u][0].index < oldest) begin
        oldest = table_queue[u][0].index;
      end
    end
    return events_made - oldest;
  endfunction

  // An uplink that the map or the balancing can give events to
  function automatic bit uplink_in_use(int u);
    if (balance_uplinks) return 1;
    return (u == 0) ? (uplink_map != 16'hFFFF) : (uplink_map != 16'h0000);
  endfunction

  function automatic tb_event make_event();
    tb_event ev;
    int unsigned roll;
    bit lead_shape;
    bit short_shape;
    ev = new();
    ev.index = events_made;
    ev.entry = next_entry;
    next_entry = (next_entry + 1) % Entries;
    ev.l1id = next_l1id;
    next_l1id += chance_percent(10) ? 2 + random_below(5) : 1;
    if (chance_percent(2)) next_epoch = !next_epoch;
    if (chance_per_mille(map_change_per_mille)) uplink_map = 16'($urandom);
    ev.epoch = next_epoch;
    ev.uplink = int'(uplink_map[ev.l1id[3:0]]);
    // The unit never sees the map, so the backlog runs give each event to the uplink with
    // less waiting, which keeps both uplinks backlogged
    if (balance_uplinks) begin
      ev.uplink = (table_queue[0].size() <= table_queue[1].size()) ? 0 : 1;
    end
    ev.bcid = random_below(4096);
    ev.done_count = 0;
    ev.reads = 0;
    ev.accept_cycle = -1;
    ev.first_grant = -1;
    lead_shape = chance_percent(lead_percent);
    short_shape = chance_percent(short_percent);
    for (int chip = 0; chip < NumChips; chip++) begin
      roll = random_below(100);
      ev.state[chip] = (roll < 70) ? ChipDone : (roll < 78) ? ChipSkipped :
          (roll < 88) ? ChipTimedOut : ChipQuarantined;
      ev.head_page[chip] = random_below(Pages);
      if (chance_percent(20)) begin
        ev.words[chip] = 0;
      end else if (chance_percent(big_words_percent)) begin
        ev.words[chip] = 1 + random_below(8 * max_words);
      end else begin
        ev.words[chip] = 1 + random_below(max_words);
      end
      if (chance_per_mille(huge_per_mille)) ev.words[chip] = (1 << FragWordsW) - 1;
      // Now and then an event with no full buffer word, all of its payload in the tails
      if (short_shape) ev.words[chip] = random_below(LanesPerWord);
      // Every chip done with a single tail word, now and then over pages
      if (lead_shape) begin
        ev.state[chip] = ChipDone;
        ev.words[chip] = 4 * (1 + random_below(chance_percent(10) ? 8 : 4)) - 3;
      end
      ev.regions[chip]   = random_below(1 << FragRegionsW);
      ev.truncated[chip] = chance_percent(15);
      ev.crc_error[chip] = chance_percent(10);
      ev.desc_corrupt[chip] = 1'b0;
      ev.words_corrupt[chip] = 1'b0;
      if (ev.state[chip] == ChipDone) begin
        tb_command command;
        gld_tail_t tail;
        int unsigned full_words;
        ev.done_count++;
        full_words = ev.words[chip] - tail_lanes_of(ev.words[chip]);
        // The reader hands over the full buffer words only, and the descriptor brings the rest
        command = new();
        command.head_page = ev.head_page[chip];
        command.words = ev.words[chip];
        command.chip = chip;
        command.owner = ev;
        tail = '0;
        for (int i = 0; i < int'(ev.words[chip]); i++) begin
          int unsigned word;
          word = $urandom;
          if (i < int'(full_words)) begin
            command.data.push_back(word);
            command.corrupt.push_back(chance_per_mille(word_corrupt_per_mille));
            ev.words_corrupt[chip] |= command.corrupt[i];
          end else begin
            tail[i-int'(full_words)] = word;
          end
          ev.payload.push_back(word);
        end
        descriptor_memory[ev.entry][chip] = '{
            tail: tail,
            head_page: PageW'(ev.head_page[chip]),
            words: FragWordsW'(ev.words[chip]),
            regions: FragRegionsW'(ev.regions[chip]),
            truncated: ev.truncated[chip],
            crc_error: ev.crc_error[chip]
        };
        // A lost descriptor reads as anything, and none of it may be used
        ev.desc_corrupt[chip] = chance_per_mille(desc_corrupt_per_mille);
        desc_corrupt_memory[ev.entry][chip] = ev.desc_corrupt[chip];
        if (ev.desc_corrupt[chip]) begin
          descriptor_memory[ev.entry][chip] = '{
              tail: {$urandom, $urandom, $urandom},
              head_page: PageW'($urandom),
              words: FragWordsW'($urandom),
              regions: FragRegionsW'($urandom),
              truncated: 1'($urandom),
              crc_error: 1'($urandom)
          };
          // Its payload words never reach the packet
          repeat (ev.words[chip]) void'(ev.payload.pop_back());
          ev.words_corrupt[chip] = 1'b0;
        end else if (ev.words[chip] != 0) begin
          expected_commands[ev.uplink].push_back(command);
          ev.reads += full_words / LanesPerWord;
        end
      end else begin
        desc_corrupt_memory[ev.entry][chip] = 1'($urandom);
        // Stale contents that must never be read
        descriptor_memory[ev.entry][chip] = '{
            tail: {$urandom, $urandom, $urandom},
            head_page: PageW'($urandom),
            words: FragWordsW'($urandom),
            regions: FragRegionsW'($urandom),
            truncated: 1'b1,
            crc_error: 1'b1
        };
      end
    end
    build_packet(ev);
    if (ev.packet.size() > max_event_length) max_event_length = ev.packet.size();
    events_mapped[ev.uplink]++;
    return ev;
  endfunction

  function automatic gld_release_t release_of(tb_event ev);
    gld_release_t value;
    value.entry = EntryW'(ev.entry);
    value.l1id  = ev.l1id;
    value.bcid  = BcidW'(ev.bcid);
    value.epoch = ev.epoch;
    for (int chip = 0; chip < NumChips; chip++) value.state[chip] = ev.state[chip];
    return value;
  endfunction

  function automatic int unsigned state_word();
    int unsigned word;
    word = 0;
    for (int chip = 0; chip < NumChips; chip++) word |= 32'(health[chip]) << (2 * chip);
    word |= 32'(link_locked) << 8;
    word |= 32'(busy) << 12;
    return word;
  endfunction

  function automatic int unsigned occupancy_word();
    return 32'(used_pages) | (32'(open_entries) << 16);
  endfunction

  function automatic int unsigned readbacks_waiting(int chip);
    return readback_pending[chip].size();
  endfunction

  // Uplink idle and nothing waiting for it, as far as the models can see
  function automatic bit uplink_quiet(int u);
    bit quiet;
    quiet = !up_valid[u] && !release_valid[u] && expected_events[u].size() == 0 &&
        packet_words[u].size() == 0;
    if (u == int'(uplink_ctrl.monitor)) begin
      for (int chip = 0; chip < NumChips; chip++) begin
        if (readbacks_waiting(chip) != 0) quiet = 0;
      end
    end
    return quiet;
  endfunction

  // A monitoring packet under way or offered on uplink u
  function automatic bit monitor_on(int u);
    if (packet_words[u].size() != 0) return (packet_words[u][0] >> 28) != 1;
    return up_valid[u] && (up_data[u][31:28] != 4'h1);
  endfunction

  // Cycle from which the formatter can start an event: its job is at the head of the queue and,
  // with full buffer words, the reader has been granted the first of them
  function automatic int event_ready_cycle(tb_event ev);
    int ready;
    ready = ev.accept_cycle;
    if (ev.reads != 0) begin
      if (ev.first_grant < 0) return 1 << 30;
      if (ev.first_grant + 1 > ready) ready = ev.first_grant + 1;
    end
    return ready;
  endfunction

  function automatic bit event_ready_by(tb_event ev, int at);
    return event_ready_cycle(ev) <= at;
  endfunction

  // Enabled, and not draining a packet cut by a disable
  function automatic bit uplink_settled(int u);
    return uplink_ctrl.enable[u] && cycle > enable_changed_cycle[u] + 2 && !discard_window[u];
  endfunction

  // Kept readbacks offered by a cycle, and readback packets under way on the other uplink
  function automatic int unsigned readbacks_kept_by(int at);
    int unsigned kept;
    kept = 0;
    for (int chip = 0; chip < NumChips; chip++) begin
      foreach (readback_pending[chip][i]) if (readback_pending[chip][i].kept_cycle <= at) kept++;
    end
    return kept;
  endfunction

  function automatic int unsigned readbacks_on_other(int u);
    if (packet_words[1-u].size() != 0) return (packet_words[1-u][0] >> 28) == 2;
    return up_valid[1-u] && up_data[1-u][31:28] == 4'h2;
  endfunction

  // Checks of one received packet
  function automatic void check_packet(int u, int unsigned words[$], int visible_cycle);
    int unsigned kind;
    int unsigned length;
    kind   = words[0] >> 28;
    length = words[0] & 32'hFFFF;
    if (((words[0] >> 16) & 12'hFFF) != 0)
      fail($sformatf("uplink %0d: reserved header bits set: %08h", u, words[0]));
    if ((words[length-2] & 32'hFFFF) != length)
      fail($sformatf("uplink %0d: trailer length %0d, header %0d", u, words[length-2] & 32'hFFFF,
                     length));
    if ((words[length-2] >> 20) != 0 || (kind != 1 && (words[length-2] >> 16) != 0))
      fail($sformatf("uplink %0d: trailer word %08h in a packet of type %0d", u, words[length-2],
                     kind));
    corrupt_trailers += ((words[length-2] >> 16) != 0);
    if (words[length-1] != crc_of(words[0:length-2])) begin
      fail($sformatf("uplink %0d: packet CRC %08h, expected %08h", u, words[length-1],
                     crc_of(words[0:length-2])));
    end
    case (kind)
      1: begin
        tb_event ev;
        if (expected_events[u].size() == 0) begin
          fail($sformatf("uplink %0d: event packet with no event accepted", u));
          return;
        end
        ev = expected_events[u].pop_front();
        if (words.size() != ev.packet.size()) begin
          fail($sformatf("uplink %0d: event %0d: %0d words, expected %0d", u, ev.l1id,
                         words.size(), ev.packet.size()));
        end else begin
          foreach (words[i]) begin
            if (words[i] !== ev.packet[i]) begin
              fail($sformatf("uplink %0d: event %0d word %0d: %08h, expected %08h", u, ev.l1id, i,
                             words[i], ev.packet[i]));
            end
          end
        end
        if (wait_idle) begin
          int latency;
          int bound;
          latency = visible_cycle - ev.rise_cycle;
          // Four cycles, or the descriptor reads and the job queue where they take longer. Each
          // read can lose one cycle to the other uplink's scheduler on the shared port. The
          // registered copy of the offer adds one cycle, and the descriptor request register
          // one more where there are reads.
          bound   = (ev.done_count != 0) ? ev.done_count + 5 : 5;
          if (uplink_map != 16'h0000 || balance_uplinks) bound += ev.done_count;
          // With a full buffer word, the first command is taken the cycle after its answer, its
          // page is queued on the next, and its read granted on the fourth cycle of asking. The
          // read shows on read_fetched the cycle after its grant, and word 0 is out on the next
          // edge. Tail words wait for no read.
          if (ev.reads != 0) bound += 7;
          if (latency > bound) begin
            fail($sformatf(
                 "uplink %0d: event %0d with %0d done chips: first word %0d cycles after release_valid, bound %0d",
                 u,
                 ev.l1id,
                 ev.done_count,
                 latency,
                 bound
                 ));
          end
          latency_count[u][ev.done_count]++;
          if (latency > latency_worst[u][ev.done_count]) begin
            latency_worst[u][ev.done_count] = latency;
          end
        end
        for (int chip = 0; chip < NumChips; chip++) begin
          if (fragment_words_of(ev, chip) != 0) tail_fragments[tail_lanes_of(ev.words[chip])]++;
        end
        if (ev.reads == 0 && ev.payload.size() != 0) tail_only_events++;
        events_received[u]++;
        epoch_open[ev.epoch]--;
      end
      2: begin
        int chip;
        int found;
        tb_readback rb;
        if (length != ReadbackPacketWords) begin
          fail($sformatf("uplink %0d: readback packet of %0d words", u, length));
        end
        chip = (words[1] >> 16) & 3;
        if ((words[1] >> 18) != 0) begin
          fail($sformatf("uplink %0d: readback word 1 high bits set: %08h", u, words[1]));
        end
        found = -1;
        for (int i = 0; i < readback_pending[chip].size(); i++) begin
          if (found < 0 && readback_pending[chip][i].address == (words[1] & 32'hFFFF) &&
              readback_pending[chip][i].data == words[2]) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf("uplink %0d: chip %0d readback %04h %08h not waiting, or sent twice", u,
                         chip, words[1] & 32'hFFFF, words[2]));
          return;
        end
        rb = readback_pending[chip][found];
        readback_pending[chip].delete(found);
        if (int'(rb.order) <= readback_last[u][chip]) begin
          fail($sformatf("uplink %0d: chip %0d readback %0d after readback %0d", u, chip,
                         rb.order, readback_last[u][chip]));
        end
        readback_last[u][chip] = rb.order;
        rb.start_cycle = visible_cycle;
        readback_done[chip].push_back(rb);
        readback_received[chip]++;
        readback_on_uplink[u]++;
        monitor_received++;
      end
      3: begin
        int match;
        if (length != StatusPacketWords) begin
          fail($sformatf("uplink %0d: status packet of %0d words", u, length));
        end
        // The record holds the period end before the packet was taken, and each period's
        // record goes out at most once
        match = -1;
        foreach (tick_cycle[i]) begin
          if (int'(tick_cycle[i]) <= visible_cycle - 2) match = i;
        end
        if (match < 0) begin
          fail($sformatf("uplink %0d: status packet at cycle %0d with no period ended before it",
                         u, visible_cycle));
          return;
        end
        if (tick_used[match]) begin
          fail($sformatf("uplink %0d: status packet at cycle %0d repeats the period ended at %0d",
                         u, visible_cycle, tick_cycle[match]));
        end
        tick_used[match] = 1;
        if (words[1] != tick_state[match] || words[2] != tick_occupancy[match]
            || words[3] != tick_events[match][0] || words[4] != tick_events[match][1]) begin
          fail($sformatf(
               "uplink %0d: status %08h %08h %08h %08h, expected %08h %08h %08h %08h (period end at %0d)",
               u,
               words[1],
               words[2],
               words[3],
               words[4],
               tick_state[match],
               tick_occupancy[match],
               tick_events[match][0],
               tick_events[match][1],
               tick_cycle[match]
               ));
        end
        if (tick_quiet[match] && visible_cycle != int'(tick_cycle[match]) + 3) begin
          fail($sformatf("uplink %0d: status due at %0d on a quiet uplink appeared at %0d", u,
                         tick_cycle[match], visible_cycle));
        end
        if (tick_quiet[match]) status_exact++;
        status_received++;
        monitor_received++;
      end
      default: fail($sformatf("uplink %0d: packet type %0d", u, kind));
    endcase
  endfunction

  // Offer the oldest table entry of an uplink
  task automatic present_event(int u);
    current[u] = table_queue[u][0];
    current[u].rise_cycle = cycle + 1;
    release_valid[u] <= 1'b1;
    release_event[u] <= release_of(current[u]);
    for (int chip = 0; chip < NumChips; chip++) begin
      offered_done[u][chip] <= (current[u].state[chip] == ChipDone);
    end
  endtask

  // Everything in flight is lost in a reset
  task automatic flush_models();
    for (int u = 0; u < Uplinks; u++) begin
      events_lost += expected_events[u].size() + table_queue[u].size();
      expected_events[u].delete();
      table_queue[u].delete();
      expected_commands[u].delete();
      buffer_words[u].delete();
      buffer_corrupt[u].delete();
      buffer_ready_cycle[u].delete();
      reader_waiting[u].delete();
      page_valid[u].delete();
      page_reads[u].delete();
      page_chain_head[u].delete();
      page_owner[u].delete();
      stage_words[u].delete();
      stage_corrupt[u].delete();
      fetched_lanes[u].delete();
      fetch_pulse[u] = 0;
      walk_busy[u] = 0;
      head_open[u] = 0;
      page_pop_grant[u] = -100;
      grant_cycle[u] = -1;
      packet_words[u].delete();
      word_held[u] = 0;
      events_sent_count[u] = 0;
      stall_left[u] = 0;
      release_gap[u] = 0;
      for (int chip = 0; chip < NumChips; chip++) readback_last[u][chip] = -1;
    end
    epoch_open[0] = 0;
    epoch_open[1] = 0;
    tick_cycle.delete();
    tick_state.delete();
    tick_occupancy.delete();
    tick_events.delete();
    tick_quiet.delete();
    tick_used.delete();
    for (int chip = 0; chip < NumChips; chip++) begin
      readback_flushed[chip] += readback_pending[chip].size();
      readback_pending[chip].delete();
      burst_left[chip] = 0;
    end
  endtask

  // Reader model, timed like the buffer's reader, with the port at its slowest
  // The walker takes a command while it is idle and its page queue of four has room, and a
  // command of more than one page only once the previous chain's head page has been read. It
  // queues the head page as it takes the command and each further page three cycles after the
  // last one, later when the link port is busy or the page queue full. The fetcher reads only
  // the full buffer words of a page, and frees a page with none in one cycle of its own without
  // asking the port. It asks the port for the next full word of the queued pages while fewer
  // than four of its words wait to be handed over, and frees a page only then too. The port
  // grants on the fourth cycle of asking, or for a share of the reads on a random one of those
  // four, and never grants both readers in one cycle. A word's lanes are offered one a cycle
  // from the third cycle after the grant, and read_fetched shows the grant in the cycle after
  // it. Cycles here are those in which a signal is high.
  localparam int unsigned PageQueueDepth = 4;
  localparam int unsigned FetchDepth = 4;

  tb_command   reader_waiting       [Uplinks] [$];
  int          page_valid           [Uplinks] [$];
  int unsigned page_reads           [Uplinks] [$];
  bit          page_chain_head      [Uplinks] [$];
  tb_event     page_owner           [Uplinks] [$];
  int          page_pop_grant       [Uplinks];
  bit          walk_busy            [Uplinks];
  bit          walk_first           [Uplinks];
  int          walk_decode          [Uplinks];
  int unsigned walk_lanes_left      [Uplinks];
  tb_event     walk_owner           [Uplinks];
  bit          head_open            [Uplinks];
  int          head_close           [Uplinks];
  int unsigned stage_words          [Uplinks] [$];
  bit          stage_corrupt        [Uplinks] [$];
  int unsigned fetched_lanes        [Uplinks] [$];
  bit          fetch_pulse          [Uplinks];
  int          grant_cycle          [Uplinks];
  int unsigned late_grants          [Uplinks];
  int unsigned grants               [Uplinks];
  int unsigned pages_without_read   [Uplinks];

  // Pages in the queue during a cycle. A page leaves on the edge after its last word's grant.
  function automatic int queued_pages(int u, int at);
    int pages;
    pages = (page_pop_grant[u] == at) ? 1 : 0;
    foreach (page_valid[u][i]) if (page_valid[u][i] <= at) pages++;
    return pages;
  endfunction

  function automatic void queue_page(int u, int at, int unsigned lanes, bit chain_head,
                                     tb_event owner);
    page_valid[u].push_back(at);
    page_reads[u].push_back(lanes / LanesPerWord);
    page_chain_head[u].push_back(chain_head);
    page_owner[u].push_back(owner);
  endfunction

  function automatic void pop_page(int u, int at);
    page_pop_grant[u] = at;
    if (page_chain_head[u][0]) head_close[u] = at + 1;
    void'(page_valid[u].pop_front());
    void'(page_reads[u].pop_front());
    void'(page_chain_head[u].pop_front());
    void'(page_owner[u].pop_front());
  endfunction

  // A link read waits for the other reader now and then
  function automatic int link_wait();
    return chance_percent(command_ready_percent) ? 0 : 1 + random_below(2);
  endfunction

  // Walker in the cycle before this edge
  task automatic walker_step(int u);
    int at;
    int pages_now;
    tb_command command;
    bit chain;
    int unsigned lanes;
    at = cycle - 1;
    pages_now = queued_pages(u, at);
    if (walk_busy[u]) begin
      if (at < walk_decode[u]) return;
      if (walk_first[u]) begin
        // The head page is queued already, and its link entry only names the next page
        walk_first[u] = 0;
        walk_decode[u] = at + 3 + link_wait();
      end else if (pages_now < PageQueueDepth) begin
        lanes = (walk_lanes_left[u] > PageLanes) ? PageLanes : walk_lanes_left[u];
        queue_page(u, at + 1, lanes, 0, walk_owner[u]);
        walk_lanes_left[u] -= lanes;
        if (walk_lanes_left[u] == 0) walk_busy[u] = 0;
        else walk_decode[u] = at + 3 + link_wait();
      end
      return;
    end
    if (reader_waiting[u].size() == 0 || pages_now >= PageQueueDepth) return;
    command = reader_waiting[u][0];
    chain = command.words > PageLanes;
    if (chain && head_open[u] && head_close[u] > at) return;
    if (buffer_single && (page_valid[u].size() != 0 || buffer_words[u].size() != 0)) return;
    void'(reader_waiting[u].pop_front());
    lanes = chain ? PageLanes : command.words;
    queue_page(u, at + 1, lanes, chain, command.owner);
    if (chain) begin
      walk_busy[u] = 1;
      walk_first[u] = 1;
      walk_decode[u] = at + 3 + link_wait();
      walk_lanes_left[u] = command.words - PageLanes;
      walk_owner[u] = command.owner;
      head_open[u] = 1;
      head_close[u] = 1 << 30;
    end
    foreach (command.data[i]) begin
      stage_words[u].push_back(command.data[i]);
      stage_corrupt[u].push_back(command.corrupt[i]);
    end
  endtask

  // Grant cycle of a read first asked for in this cycle: the last of its four, or at random,
  // but not the other reader's
  function automatic int grant_of(int u);
    int free[$];
    for (int at = cycle; at < cycle + 4; at++) begin
      if (at != grant_cycle[1-u]) free.push_back(at);
    end
    if (chance_percent(early_percent)) return free[random_below(free.size())];
    return free[$];
  endfunction

  // Fetcher in the cycle after this edge
  task automatic reader_fetch(int u);
    bit ready;
    ready = page_valid[u].size() != 0 && page_valid[u][0] <= cycle &&
        fetched_lanes[u].size() < FetchDepth;
    if (ready && grant_cycle[u] < 0 && page_reads[u][0] == 0) begin
      pop_page(u, cycle);
      pages_without_read[u]++;
      return;
    end
    if (!ready) begin
      if (grant_cycle[u] >= 0) fail($sformatf("reader model %0d dropped its request", u));
      return;
    end
    if (grant_cycle[u] < 0) begin
      grant_cycle[u] = grant_of(u);
      if (grant_cycle[u] == cycle + 3) late_grants[u]++;
    end
    if (grant_cycle[u] != cycle) return;
    grant_cycle[u] = -1;
    grants[u]++;
    if (page_owner[u][0].first_grant < 0) page_owner[u][0].first_grant = cycle;
    fetched_lanes[u].push_back(LanesPerWord);
    fetch_pulse[u] = 1;
    for (int lane = 0; lane < int'(LanesPerWord); lane++) begin
      buffer_words[u].push_back(stage_words[u].pop_front());
      buffer_corrupt[u].push_back(stage_corrupt[u].pop_front());
      buffer_ready_cycle[u].push_back(cycle + 3);
    end
    page_reads[u][0]--;
    if (page_reads[u][0] == 0) pop_page(u, cycle);
  endtask

  // Uplink control changes, as software writes them
  task automatic move_monitor(int to);
    uplink_ctrl.monitor <= gld_uplink_t'(to);
    monitor_changed_cycle = cycle;
    monitor_changes++;
    // A status period end just before the move may go out on either uplink
    foreach (tick_quiet[i]) tick_quiet[i] = 0;
  endtask

  task automatic set_enable(int u, bit value);
    uplink_ctrl.enable[u] <= value;
    enable_changed_cycle[u] = cycle;
    enable_changes[u]++;
    if (!value) discard_window[u] = 1;
    // A status period end just before the change may wait for the uplink
    foreach (tick_quiet[i]) tick_quiet[i] = 0;
  endtask

  // All models, one clocked process so that their order within an edge is fixed
  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= '0;
      release_event <= '0;
      desc_rsp_valid <= 1'b0;
      desc_rsp <= '0;
      desc_rsp_corrupt <= 1'b0;
      read_cmd_ready <= '0;
      read_valid <= '0;
      read_fetched <= '0;
      read_data <= '0;
      read_corrupt <= '0;
      readback_valid <= '0;
      readback <= '0;
      up_ready <= '0;
      requested_mask <= '0;
      answered_mask <= '0;
      offered_done <= '0;
      pipe_valid = 1'b0;
      tick_count = 0;
      flush_models();
      // The registers share the reset, so UPLINK_CTRL returns to its reset value
      if (uplink_ctrl.monitor != UplinkCtrlReset.monitor) monitor_changed_cycle = cycle;
      uplink_ctrl <= UplinkCtrlReset;
      // Out of reset with an event and a readback offered in the first cycle
      if (mid_reset_left != 0) begin
        mid_reset_left--;
        if (mid_reset_left == 0) begin
          mid_rst_n <= 1'b1;
          if (events_made < event_total) begin
            tb_event ev;
            ev = make_event();
            table_queue[ev.uplink].push_back(ev);
            events_made++;
            present_event(ev.uplink);
          end
          readback_valid[0] <= 1'b1;
          readback[0] <= '{address: ReadbackAddrW'($urandom), data: $urandom};
        end
      end
    end else begin
      // Epoch busy against the events accepted and not yet fully received or discarded
      for (int e = 0; e < 2; e++) begin
        if (epoch_busy[e] !== (epoch_open[e] != 0)) begin
          fail($sformatf(
               "epoch_busy[%0d] = %b with %0d events open", e, epoch_busy[e], epoch_open[e]));
        end
      end

      // Status period, sampled before this edge's transfers
      if (period != 0) begin
        if (tick_count == period - 1) begin
          int unsigned events_now[Uplinks];
          tick_count = 0;
          tick_cycle.push_back(cycle);
          tick_state.push_back(state_word());
          tick_occupancy.push_back(occupancy_word());
          for (int u = 0; u < Uplinks; u++) events_now[u] = events_sent_count[u];
          tick_events.push_back(events_now);
          tick_quiet.push_back(uplink_quiet(int'(uplink_ctrl.monitor)) && readback_valid == '0 &&
                               cycle > monitor_changed_cycle + 2 &&
                               uplink_ctrl.enable[uplink_ctrl.monitor] &&
                               cycle > enable_changed_cycle[uplink_ctrl.monitor] + 2);
          tick_used.push_back(0);
        end else begin
          tick_count++;
        end
      end

      // Descriptor requests and answers, two cycles apart. The request does not say which
      // uplink asked, so we find the offered entry it names.
      if (desc_rsp_valid) begin
        answered_mask[answer_uplink] <= answered_mask[answer_uplink] |
            (NumChips'(1) << answer_chip);
      end
      desc_rsp_valid <= pipe_valid;
      desc_rsp_corrupt <= 1'b0;
      if (pipe_valid) begin
        desc_rsp <= descriptor_memory[pipe_request.entry][pipe_request.chip];
        desc_rsp_corrupt <= desc_corrupt_memory[pipe_request.entry][pipe_request.chip];
        corrupt_descriptors += desc_corrupt_memory[pipe_request.entry][pipe_request.chip];
        answer_chip <= pipe_request.chip;
        answer_uplink <= pipe_uplink;
      end
      pipe_valid = 1'b0;
      if (desc_req_valid) begin
        int asker;
        asker = -1;
        for (int u = 0; u < Uplinks; u++) begin
          if (release_valid[u] && desc_req.entry == current[u].entry) asker = u;
        end
        if (asker < 0) begin
          fail($sformatf("descriptor request for entry %0d, which no uplink offers",
                         desc_req.entry));
        end else begin
          if (current[asker].state[desc_req.chip] != ChipDone) begin
            fail($sformatf("uplink %0d: descriptor request for chip %0d, which is not done",
                           asker, desc_req.chip));
          end else if (requested_mask[asker][desc_req.chip]) begin
            fail($sformatf("uplink %0d: second descriptor request for chip %0d", asker,
                           desc_req.chip));
          end
          requested_mask[asker] <= requested_mask[asker] | (NumChips'(1) << desc_req.chip);
          desc_requests[asker]++;
          pipe_valid   = 1'b1;
          pipe_request = desc_req;
          pipe_uplink  = asker;
        end
      end

      // Table
      for (int u = 0; u < Uplinks; u++) begin
        if (release_valid[u] && release_ready[u]) begin
          if (!descriptors_complete[u]) begin
            fail($sformatf("uplink %0d: release accepted before its descriptors were read", u));
          end
          // The job reaches the formatter on this edge
          current[u].accept_cycle = cycle;
          expected_events[u].push_back(current[u]);
          epoch_open[current[u].epoch]++;
          release_valid[u]  <= 1'b0;
          requested_mask[u] <= '0;
          answered_mask[u]  <= '0;
          offered_done[u]   <= '0;
          table_queue[u].delete(0);
          release_gap[u] = random_below(release_gap_max + 1);
        end else if (!release_valid[u]) begin
          if (release_gap[u] != 0) begin
            release_gap[u]--;
          end else if (table_queue[u].size() != 0 && (!wait_idle || uplink_quiet(u))) begin
            present_event(u);
            if (wait_idle) release_gap[u] = 4 + random_below(6);
            if (tick_quiet.size() != 0 && tick_cycle[$] == cycle) tick_quiet[$] = 0;
          end
        end
      end
      // New events while an uplink in use has fewer than two waiting. An uplink that does not
      // take its events lets them pile up to the limit, as in the table.
      for (int u = 0; u < Uplinks; u++) begin
        if (uplink_in_use(u) && table_queue[u].size() < 2 && events_made < event_total &&
            allocated_entries() < TableLimit) begin
          tb_event ev;
          ev = make_event();
          table_queue[ev.uplink].push_back(ev);
          events_made++;
        end
      end

      for (int u = 0; u < Uplinks; u++) begin
        // Buffer read commands
        if (read_cmd_valid[u] && read_cmd_ready[u]) begin
          tb_command command;
          if (expected_commands[u].size() == 0) begin
            fail($sformatf("uplink %0d: read command with none expected", u));
          end else begin
            command = expected_commands[u].pop_front();
            if (read_cmd[u].head_page != command.head_page || read_cmd[u].words != command.words
                || read_cmd[u].chip != command.chip) begin
              fail($sformatf(
                   "uplink %0d: read command page %0d words %0d chip %0d, expected page %0d words %0d chip %0d",
                   u,
                   read_cmd[u].head_page,
                   read_cmd[u].words,
                   read_cmd[u].chip,
                   command.head_page,
                   command.words,
                   command.chip
                   ));
            end
            reader_waiting[u].push_back(command);
          end
        end
        walker_step(u);
        read_cmd_ready[u] <= (reader_waiting[u].size() == 0);

        // Buffer read data, held until taken
        if (read_valid[u] && read_ready[u]) begin
          void'(buffer_words[u].pop_front());
          corrupt_words += buffer_corrupt[u].pop_front();
          void'(buffer_ready_cycle[u].pop_front());
          read_valid[u] <= 1'b0;
          fetched_lanes[u][0]--;
          if (fetched_lanes[u][0] == 0) void'(fetched_lanes[u].pop_front());
        end
        read_fetched[u] <= fetch_pulse[u];
        fetch_pulse[u] = 0;
        reader_fetch(u);
        if (!read_valid[u] || read_ready[u]) begin
          if (buffer_words[u].size() != 0 && buffer_ready_cycle[u][0] <= cycle) begin
            read_valid[u] <= 1'b1;
            read_data[u]  <= buffer_words[u][0];
            read_corrupt[u] <= buffer_corrupt[u][0];
          end else begin
            read_valid[u] <= 1'b0;
            read_corrupt[u] <= 1'($urandom);
          end
        end
      end

      // Readbacks offered on the previous edge
      for (int chip = 0; chip < NumChips; chip++) begin
        if (readback_valid[chip]) begin
          readback_sent[chip]++;
          if (counts[chip].readback_overflow) begin
            if (readbacks_waiting(chip) < QueueDepth) begin
              fail($sformatf(
                   "chip %0d readback dropped with %0d waiting", chip, readbacks_waiting(chip)));
            end
            readback_dropped[chip]++;
          end else begin
            tb_readback rb;
            // Waiting counts the packets under way too, one per uplink at most, and a kept
            // readback found room in the queue. A second packet under way needs a MONITOR move.
            if (readbacks_waiting(chip) > QueueDepth + ((monitor_changes == 0) ? 0 : 1)) begin
              fail($sformatf("chip %0d readback kept with %0d waiting", chip,
                             readbacks_waiting(chip)));
            end
            rb = new();
            rb.chip = chip;
            rb.order = readback_sequence[chip]++;
            rb.address = readback[chip].address;
            rb.data = readback[chip].data;
            rb.kept_cycle = cycle - 1;
            readback_pending[chip].push_back(rb);
          end
        end else if (counts[chip].readback_overflow) begin
          fail($sformatf("chip %0d overflow counted with no readback", chip));
        end
        begin
          gld_chip_counts_t overflow_only;
          overflow_only = '0;
          overflow_only.readback_overflow = counts[chip].readback_overflow;
          if (counts[chip] != overflow_only) begin
            fail($sformatf("chip %0d counts other than readback overflows", chip));
          end
        end
        if (burst_left[chip] != 0) begin
          burst_left[chip]--;
        end else if (chance_per_mille(readback_burst_per_mille)) begin
          burst_left[chip] = 1 + random_below(8);
        end
        if ((events_made < event_total || handover_run && handover_round < handover_rounds) &&
            (chance_per_mille(readback_per_mille) || burst_left[chip] != 0)) begin
          readback_valid[chip] <= 1'b1;
          readback[chip] <= '{address: ReadbackAddrW'($urandom), data: $urandom};
        end else begin
          readback_valid[chip] <= 1'b0;
        end
      end

      // Status inputs drift slowly
      if (chance_per_mille(20)) begin
        for (int chip = 0; chip < NumChips; chip++) health[chip] <= gld_health_e'(random_below(4));
        link_locked <= NumChips'($urandom);
        busy <= $urandom;
        used_pages <= PageCountW'(random_below(Pages + 1));
        open_entries <= EntryCountW'(random_below(Entries + 1));
      end

      // Serializers
      for (int u = 0; u < Uplinks; u++) begin
        bit disabled_settled;
        if (up_valid[u] && !word_held[u]) word_visible_cycle[u] = cycle;
        // A disabled uplink may still transfer on the edge after the write and the next one
        disabled_settled = !uplink_ctrl.enable[u] && cycle >= enable_changed_cycle[u] + 2;
        if (disabled_settled && up_valid[u]) begin
          fail($sformatf("uplink %0d: word offered while disabled", u));
        end
        // No idle cycle from word 0 to the CRC word, unless the uplink is off
        if (packet_words[u].size() != 0 && !up_valid[u] && uplink_ctrl.enable[u] &&
            cycle > enable_changed_cycle[u] + 2 && !discard_window[u]) begin
          gap_cycles[u]++;
          if (!idle_reported) begin
            fail($sformatf("uplink %0d: idle cycle after word %0d of a packet of %0d words", u,
                           packet_words[u].size(), packet_length[u]));
          end
        end
        // No wait between packets while a packet could start. The formatter decides a start in
        // the cycle its last word is taken or later, and the word is offered in the next cycle.
        if (packet_words[u].size() == 0 && !up_valid[u] && uplink_settled(u)) begin
          if (expected_events[u].size() != 0 && event_ready_by(expected_events[u][0], cycle - 2))
          begin
            wait_cycles[u]++;
            fail($sformatf(
                 "uplink %0d: idle between packets with event %0d waiting since cycle %0d",
                 u, expected_events[u][0].l1id, event_ready_cycle(expected_events[u][0])));
          end
          if (u == int'(uplink_ctrl.monitor) && cycle > monitor_changed_cycle + 3 &&
              readbacks_kept_by(cycle - 4) > readbacks_on_other(u)) begin
            fail($sformatf("uplink %0d: idle between packets with a readback waiting", u));
          end
        end
        // Readbacks that start ahead of an event still held for its first read
        if (up_valid[u] && !word_held[u] && packet_words[u].size() == 0 &&
            up_data[u][31:28] != 4'h1 && expected_events[u].size() != 0 &&
            !event_ready_by(expected_events[u][0], cycle - 2)) begin
          monitor_past_held[u]++;
        end
        if (uplink_counts[u].uplink_word !== (up_valid[u] && up_ready[u])) begin
          fail($sformatf("uplink %0d: word pulse wrong", u));
        end
        if (up_valid[u] && up_ready[u]) begin
          bit last;
          int unsigned kind;
          words_sent_count[u]++;
          if (packet_words[u].size() == 0) begin
            packet_length[u] = up_data[u][15:0];
            packet_visible_cycle[u] = word_visible_cycle[u];
            if (packet_length[u] < 5) begin
              fail($sformatf("uplink %0d: packet length %0d", u, packet_length[u]));
            end
            // After a change of MONITOR the old uplink starts no monitoring packet
            if ((up_data[u][31:28] != 4'h1) && u != int'(uplink_ctrl.monitor) &&
                word_visible_cycle[u] > monitor_changed_cycle + 1) begin
              fail($sformatf("uplink %0d: monitoring packet first offered at %0d, after MONITOR moved at %0d",
                             u, word_visible_cycle[u], monitor_changed_cycle));
            end
            if (discard_window[u] && uplink_ctrl.enable[u]) discard_window[u] = 0;
          end
          packet_words[u].push_back(up_data[u]);
          kind = packet_words[u][0] >> 28;
          last = (packet_words[u].size() == packet_length[u]);
          if (uplink_counts[u].event_sent !== (last && kind == 1)) begin
            fail($sformatf("uplink %0d: event_sent pulse wrong", u));
          end
          if (last && kind == 1) events_sent_count[u]++;
          if (last && kind != 1) monitor_ended++;
          if (window_open[u]) begin
            if (kind == 1) window_event_words[u]++;
            else window_monitor_words[u]++;
          end
          if (last) begin
            check_packet(u, packet_words[u], packet_visible_cycle[u]);
            packet_words[u].delete();
          end
        end else if (uplink_counts[u].event_sent) begin
          fail($sformatf("uplink %0d: event_sent pulse without a transfer", u));
        end

        // Discards: the oldest event of the uplink, of which a first part may have arrived
        if (uplink_counts[u].event_discarded) begin
          tb_event ev;
          if (!discard_window[u]) begin
            fail($sformatf("uplink %0d: event discarded while enabled", u));
          end
          if (expected_events[u].size() == 0) begin
            fail($sformatf("uplink %0d: discard with no event accepted", u));
          end else begin
            ev = expected_events[u].pop_front();
            if (packet_words[u].size() != 0) begin
              events_cut[u]++;
              if (packet_words[u].size() >= ev.packet.size()) begin
                fail($sformatf("uplink %0d: event %0d discarded after all its words", u, ev.l1id));
              end
              for (int i = 0; i < packet_words[u].size(); i++) begin
                if (i < ev.packet.size() && packet_words[u][i] !== ev.packet[i]) begin
                  fail($sformatf("uplink %0d: cut event %0d word %0d: %08h, expected %08h", u,
                                 ev.l1id, i, packet_words[u][i], ev.packet[i]));
                end
              end
              packet_words[u].delete();
            end
            epoch_open[ev.epoch]--;
            events_discarded[u]++;
          end
        end
        word_held[u] = up_valid[u] && !up_ready[u];
      end

      // Monitoring pulses, one a cycle, where two packets that end together are one cycle apart
      if (monitor_packet) monitor_pulses++;
      if (monitor_pulses > monitor_ended || monitor_ended > monitor_pulses + 1) begin
        fail($sformatf("%0d monitoring pulses for %0d packets ended", monitor_pulses,
                       monitor_ended));
      end

      // Backlog windows, while the table always has events and the monitoring queues are full
      if (measure_backlog) begin
        for (int u = 0; u < Uplinks; u++) begin
          if (!window_open[u] && !window_done[u] && events_received[u] >= 5) window_open[u] = 1;
          if (window_open[u] && events_made >= event_total) begin
            window_open[u] = 0;
            window_done[u] = 1;
          end
          if (window_open[u]) begin
            window_cycles[u]++;
            if (up_valid[u]) window_words[u]++;
            else window_bubbles[u]++;
          end
        end
      end

      // Uplink control
      if (handover_run) begin
        handover_step();
      end else begin
        for (int u = 0; u < Uplinks; u++) begin
          int other;
          other = 1 - u;
          if (enable_change_per_10k != 0 && random_below(10000) < enable_change_per_10k) begin
            if (!uplink_ctrl.enable[u]) begin
              set_enable(u, 1'b1);
            end else if (u != int'(uplink_ctrl.monitor) && !monitor_on(u) &&
                         cycle > monitor_changed_cycle + 2) begin
              // Half the disables wait for the last word of an event held by the serializer
              if (chance_percent(50)) begin
                disable_at_last[u] = 1;
                disable_drawn_cycle[u] = cycle;
              end else begin
                set_enable(u, 1'b0);
              end
            end else if (u == int'(uplink_ctrl.monitor) && chance_percent(50) &&
                         packet_words[u].size() != 0 && (packet_words[u][0] >> 28) == 1 &&
                         packet_length[u] >= packet_words[u].size() + 4) begin
              // The monitoring uplink disabled in an event, which cannot end before the disable
              // acts, so no monitoring packet is under way. None may start until it is enabled
              // again, and the readbacks wait.
              owner_disables++;
              set_enable(u, 1'b0);
            end else if (u == int'(uplink_ctrl.monitor) && uplink_ctrl.enable[other]) begin
              // Software moves MONITOR before it disables the monitoring uplink
              move_monitor(other);
            end
          end
        end
        for (int u = 0; u < Uplinks; u++) begin
          if (disable_at_last[u] && (u == int'(uplink_ctrl.monitor) || !uplink_ctrl.enable[u])) begin
            disable_at_last[u] = 0;
          end else if (disable_at_last[u] && up_valid[u] && !up_ready[u] &&
                       packet_words[u].size() != 0 && (packet_words[u][0] >> 28) == 1 &&
                       packet_words[u].size() + 1 == packet_length[u]) begin
            disable_at_last[u] = 0;
            hold_once[u] = 1;
            last_word_disables[u]++;
            set_enable(u, 1'b0);
          end else if (disable_at_last[u] && cycle > disable_drawn_cycle[u] + 3000) begin
            disable_at_last[u] = 0;
            set_enable(u, 1'b0);
          end
        end
        if (monitor_change_per_10k != 0 && random_below(10000) < monitor_change_per_10k) begin
          int to;
          to = 1 - int'(uplink_ctrl.monitor);
          if (uplink_ctrl.enable[to]) move_monitor(to);
        end
      end

      // Serializer readiness, with long stalls, each uplink on its own
      for (int u = 0; u < Uplinks; u++) begin
        if (handover_run && u == int'(handover_old) && handover_phase == HandoverHeld) begin
          up_ready[u] <= 1'b0;
        end else if (hold_once[u]) begin
          hold_once[u] = 0;
          up_ready[u] <= 1'b0;
        end else if (stall_left[u] != 0) begin
          stall_left[u]--;
          up_ready[u] <= 1'b0;
        end else if (chance_per_mille(stall_per_mille[u])) begin
          stall_left[u] = 50 + random_below(400);
          up_ready[u] <= 1'b0;
        end else begin
          up_ready[u] <= chance_percent(ready_percent[u]);
        end
      end

      // Reset in mid-traffic, one to four cycles long
      if (reset_per_10k != 0 && events_made < event_total && random_below(
              10000
          ) < reset_per_10k) begin
        // The other units share the reset, so their offers drop with it
        mid_rst_n <= 1'b0;
        release_valid <= '0;
        desc_rsp_valid <= 1'b0;
        read_valid <= '0;
        read_fetched <= '0;
        readback_valid <= '0;
        mid_reset_left = 1 + random_below(4);
        resets_done++;
      end
    end
    cycle++;
  end

  // Hand-over of the monitoring class inside a readback packet whose uplink is held. We wait
  // until a readback packet has started on the owner, hold that uplink after its second word,
  // move MONITOR, and then wait for four readbacks on the new owner while the old one is held.
  // The old packet must end whole once the uplink takes words again.
  task automatic handover_step();
    case (handover_phase)
      HandoverIdle: begin
        if (handover_round < handover_rounds && cycle > monitor_changed_cycle + 20) begin
          handover_old = uplink_ctrl.monitor;
          handover_phase = HandoverWaitStart;
        end
      end
      HandoverWaitStart: begin
        int u;
        u = int'(handover_old);
        // Hold the uplink in the cycle its next readback word is offered
        if (packet_words[u].size() == 2 && (packet_words[u][0] >> 28) == 2) begin
          handover_phase = HandoverHeld;
          handover_cycle = cycle;
          handover_new_before = readback_on_uplink[1-u];
          stall_left[u] = 0;
          up_ready[u] <= 1'b0;
          move_monitor(1 - u);
        end
      end
      HandoverHeld: begin
        int u;
        u = int'(handover_old);
        if (up_ready[u]) fail($sformatf("uplink %0d took words while held", u));
        // The new owner shares its uplink with events by the deficit round robin, and a long
        // event goes whole before a monitoring packet, so we wait for four readbacks there
        // rather than for a fixed time
        if (cycle >= handover_cycle + 200 &&
            readback_on_uplink[1-u] - handover_new_before >= 4 ||
            cycle >= handover_cycle + 8000) begin
          handover_moved += readback_on_uplink[1-u] - handover_new_before;
          handover_held_worst = (cycle - handover_cycle > handover_held_worst) ?
              cycle - handover_cycle : handover_held_worst;
          if (readback_on_uplink[1-u] - handover_new_before < 4) begin
            fail($sformatf("only %0d readbacks on uplink %0d in %0d cycles while uplink %0d was held",
                           readback_on_uplink[1-u] - handover_new_before, 1 - u,
                           cycle - handover_cycle, u));
          end
          if (packet_words[u].size() != 2) begin
            fail($sformatf("uplink %0d: held readback packet has %0d words", u,
                           packet_words[u].size()));
          end
          handover_phase = HandoverRelease;
        end
      end
      HandoverRelease: begin
        if (packet_words[int'(handover_old)].size() == 0) begin
          handover_round++;
          handover_phase = HandoverIdle;
        end
      end
      default: handover_phase = HandoverIdle;
    endcase
  endtask

  // Interface properties
  for (genvar u = 0; u < Uplinks; u++) begin : g_uplink_checks
    up_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      up_valid[u] && !up_ready[u] && uplink_ctrl.enable[u] |=> up_valid[u] && $stable(
        up_data[u]
    ));

    release_after_descriptors_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_valid[u] && release_ready[u] |-> descriptors_complete[u]);

    command_not_empty_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_cmd_valid[u] |-> read_cmd[u].words != '0);

    command_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_cmd_valid[u] && !read_cmd_ready[u] |=> read_cmd_valid[u] && $stable(
        read_cmd[u]
    ));

    idle_in_reset_a :
    assert property (@(posedge clk) !rst_n |=> !up_valid[u]);
  end

  // Scenario set-up
  task automatic set_scenario();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    event_total = 400;
    for (int u = 0; u < Uplinks; u++) begin
      ready_percent[u] = 100;
      stall_per_mille[u] = 0;
    end
    early_percent = 50;
    command_ready_percent = 100;
    release_gap_max = 0;
    wait_idle = 0;
    readback_per_mille = 0;
    readback_burst_per_mille = 0;
    period = 0;
    max_words = 40;
    big_words_percent = 5;
    huge_per_mille = 0;
    measure_backlog = 0;
    max_cycles = 400000;
    reset_per_10k = 0;
    buffer_single = 0;
    lead_percent = 0;
    short_percent = 3;
    idle_reported = 0;
    desc_corrupt_per_mille = 0;
    word_corrupt_per_mille = 0;
    uplink_map = 16'h0000;
    map_change_per_mille = 0;
    balance_uplinks = 0;
    monitor_change_per_10k = 0;
    enable_change_per_10k = 0;
    handover_run = 0;
    handover_rounds = 0;
    case (scenario)
      // With the reset map, as with one uplink, uplink 1 ready at random and idle
      "random": begin
        desc_corrupt_per_mille = 40;
        word_corrupt_per_mille = 5;
        ready_percent = '{70, 50};
        stall_per_mille[0] = 2;
        early_percent = 20;
        command_ready_percent = 60;
        release_gap_max = 6;
        readback_per_mille = 1;
        readback_burst_per_mille = 1;
        period = 500;
        huge_per_mille = 2;
      end
      "reset": begin
        ready_percent = '{80, 80};
        stall_per_mille[0] = 1;
        early_percent = 30;
        command_ready_percent = 70;
        release_gap_max = 4;
        readback_per_mille = 2;
        readback_burst_per_mille = 1;
        period = 150;
        reset_per_10k = 8;
        desc_corrupt_per_mille = 40;
        word_corrupt_per_mille = 5;
      end
      "backlog": begin
        event_total = 600;
        readback_per_mille = 500;
        period = 200;
        max_words = 60;
        measure_backlog = 1;
      end
      "latency": begin
        event_total = 300;
        wait_idle = 1;
        max_words = 8;
        big_words_percent = 0;
        early_percent = 0;
      end
      "monitor": begin
        event_total = 200;
        ready_percent = '{90, 90};
        stall_per_mille[0] = 1;
        release_gap_max = 40;
        readback_burst_per_mille = 1;
        period = 97;
      end
      // Both uplinks, the map changed now and then, independent backpressure and stalls,
      // corrupt descriptors and words, readbacks, status packets and MONITOR moves
      "dual": begin
        event_total = 800;
        uplink_map = 16'hAAAA;
        map_change_per_mille = 20;
        desc_corrupt_per_mille = 40;
        word_corrupt_per_mille = 5;
        ready_percent = '{70, 60};
        stall_per_mille = '{2, 2};
        early_percent = 20;
        command_ready_percent = 60;
        release_gap_max = 6;
        readback_per_mille = 2;
        readback_burst_per_mille = 1;
        period = 300;
        huge_per_mille = 2;
        monitor_change_per_10k = 20;
      end
      "dual_reset": begin
        uplink_map = 16'hAAAA;
        map_change_per_mille = 20;
        ready_percent = '{80, 70};
        stall_per_mille = '{1, 1};
        early_percent = 30;
        command_ready_percent = 70;
        release_gap_max = 4;
        readback_per_mille = 2;
        readback_burst_per_mille = 1;
        period = 150;
        reset_per_10k = 8;
        desc_corrupt_per_mille = 40;
        word_corrupt_per_mille = 5;
        monitor_change_per_10k = 20;
      end
      "dual_backlog": begin
        event_total = 1200;
        balance_uplinks = 1;
        readback_per_mille = 500;
        period = 200;
        max_words = 60;
        measure_backlog = 1;
        max_cycles = 600000;
      end
      "dual_latency": begin
        event_total = 400;
        uplink_map = 16'hAAAA;
        map_change_per_mille = 20;
        wait_idle = 1;
        max_words = 8;
        big_words_percent = 0;
        early_percent = 0;
      end
      // Both uplinks backlogged with fragments whose last buffer word holds one lane, and the
      // readers held to their own slots, as with every writer busy
      "lead": begin
        event_total = 600;
        uplink_map = 16'hAAAA;
        lead_percent = 100;
        early_percent = 0;
        max_words = 13;
      end
      // One uplink that often runs dry between events, each read granted on the fourth cycle
      // that the reader asks, and readbacks and status packets that meet events held for their
      // first read
      "held": begin
        event_total = 500;
        early_percent = 0;
        command_ready_percent = 60;
        release_gap_max = 60;
        readback_per_mille = 4;
        readback_burst_per_mille = 1;
        period = 157;
        lead_percent = 30;
        short_percent = 10;
        max_words = 12;
        big_words_percent = 0;
      end
      // Both uplinks, each read granted on the fourth cycle that its reader asks, uplink 0 ready
      // at random and uplink 1 always, with fragments over pages and fragments whose last
      // buffer word holds one lane
      "late": begin
        event_total = 1000;
        uplink_map = 16'hAAAA;
        ready_percent = '{60, 100};
        stall_per_mille[0] = 1;
        early_percent = 0;
        command_ready_percent = 60;
        lead_percent = 50;
        big_words_percent = 10;
        readback_per_mille = 2;
        period = 300;
      end
      "handover": begin
        event_total = 300;
        uplink_map = 16'h6C39;
        ready_percent = '{90, 90};
        release_gap_max = 60;
        readback_per_mille = 20;
        readback_burst_per_mille = 2;
        period = 211;
        handover_run = 1;
        handover_rounds = 6;
        max_cycles = 200000;
      end
      "enable": begin
        event_total = 1500;
        uplink_map = 16'hAAAA;
        map_change_per_mille = 10;
        desc_corrupt_per_mille = 20;
        word_corrupt_per_mille = 5;
        ready_percent = '{80, 70};
        stall_per_mille = '{1, 1};
        early_percent = 30;
        command_ready_percent = 70;
        release_gap_max = 8;
        readback_per_mille = 2;
        readback_burst_per_mille = 1;
        period = 250;
        enable_change_per_10k = 15;
        monitor_change_per_10k = 5;
        max_cycles = 600000;
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    void'($value$plusargs("events=%d", event_total));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("early_percent=%d", early_percent));
    void'($value$plusargs("big_words_percent=%d", big_words_percent));
    void'($value$plusargs("command_ready_percent=%d", command_ready_percent));
    void'($value$plusargs("lead_percent=%d", lead_percent));
    void'($value$plusargs("short_percent=%d", short_percent));
    void'($value$plusargs("release_gap_max=%d", release_gap_max));
    if ($test$plusargs("buffer_single")) buffer_single = 1;
    // A reader that takes one command at a time leaves gaps that no queue here can hide, so
    // then only the requirement's 95% is checked and the idle cycles are reported
    if ($test$plusargs("idle_reported")) idle_reported = 1;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= int'(max_cycles)) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles (%0d and %0d of %0d events received)",
             max_cycles, events_received[0], events_received[1], event_total);
    end
  end

  function automatic bit all_done();
    bit done;
    done = events_made >= event_total && rst_n;
    for (int u = 0; u < Uplinks; u++) begin
      if (table_queue[u].size() != 0 || expected_events[u].size() != 0) done = 0;
    end
    if (handover_run && handover_round < handover_rounds) done = 0;
    return done;
  endfunction

  initial begin
    set_scenario();
    // A reader that takes one command at a time stops asking between fragments, which the
    // formatter's start rule does not allow for, so its payload check is off with it
    if (buffer_single) begin
      $assertoff(0, u_dut.g_uplink[0].u_formatter.payload_in_time_a);
      $assertoff(0, u_dut.g_uplink[1].u_formatter.payload_in_time_a);
    end
    if (gld_zlib_open() == 0) $fatal(1, "zlib could not be loaded, so no CRC can be checked");
    if (gld_zlib_crc32_check() != 32'hCBF43926) begin
      $fatal(1, "zlib crc32 of 123456789 is %08h", gld_zlib_crc32_check());
    end
    cfg_now = CfgReset;
    cfg_now.status_period = 16'(period);
    uplink_ctrl = UplinkCtrlReset;
    health = {NumChips{HealthNormal}};
    link_locked = '1;
    busy = 1'b0;
    used_pages = '0;
    open_entries = '0;
    next_entry = random_below(Entries);
    next_l1id = $urandom;
    next_epoch = 1'b0;
    events_made = 0;
    monitor_changed_cycle = -100;
    handover_phase = HandoverIdle;
    for (int u = 0; u < Uplinks; u++) begin
      release_gap[u] = 0;
      word_held[u] = 0;
      enable_changed_cycle[u] = -100;
      discard_window[u] = 0;
      disable_at_last[u] = 0;
      hold_once[u] = 0;
      for (int i = 0; i <= NumChips; i++) latency_worst[u][i] = -1;
      for (int chip = 0; chip < NumChips; chip++) readback_last[u][chip] = -1;
    end
    // Falling reset edge after time zero, so every flop sees it
    #1ns power_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    power_rst_n <= 1'b1;

    while (!all_done()) @(posedge clk);
    // Let the readbacks drain, with every uplink enabled and taking words
    uplink_ctrl.enable <= '1;
    repeat (2000) @(posedge clk);
    // Status packets keep coming, so we stop between packets, which a serializer stall of up
    // to 450 cycles can put off
    for (int i = 0; i < 3000; i++) begin
      if (packet_words[0].size() == 0 && packet_words[1].size() == 0) break;
      @(posedge clk);
    end
    for (int chip = 0; chip < NumChips; chip++) begin
      if (readbacks_waiting(chip) != 0) begin
        fail($sformatf("chip %0d: %0d readbacks never sent", chip, readbacks_waiting(chip)));
      end
      if (readback_sent[chip] != readback_received[chip] + readback_dropped[chip]
          + readback_flushed[chip]) begin
        fail($sformatf(
             "chip %0d: %0d readbacks offered, %0d sent, %0d dropped, %0d lost in resets",
             chip,
             readback_sent[chip],
             readback_received[chip],
             readback_dropped[chip],
             readback_flushed[chip]
             ));
      end
      // Readbacks of a chip start in the order they were kept, whichever uplink took them
      readback_done[chip].sort(rb) with (rb.order);
      for (int i = 1; i < readback_done[chip].size(); i++) begin
        if (readback_done[chip][i].start_cycle <= readback_done[chip][i-1].start_cycle &&
            resets_done == 0) begin
          fail($sformatf("chip %0d: readback %0d started at %0d, readback %0d at %0d", chip,
                         readback_done[chip][i].order, readback_done[chip][i].start_cycle,
                         readback_done[chip][i-1].order,
                         readback_done[chip][i-1].start_cycle));
        end
      end
    end
    for (int u = 0; u < Uplinks; u++) begin
      if (expected_commands[u].size() != 0)
        fail($sformatf("uplink %0d: %0d read commands never issued", u,
                       expected_commands[u].size()));
      if (buffer_words[u].size() != 0)
        fail($sformatf("uplink %0d: %0d read words never taken", u, buffer_words[u].size()));
      if (packet_words[u].size() != 0) begin
        fail($sformatf("uplink %0d: a packet of %0d words never ended, the first %08h, valid %b ready %b",
                       u, packet_words[u].size(), packet_words[u][0], up_valid[u], up_ready[u]));
      end
    end
    if (monitor_pulses != monitor_ended) begin
      fail($sformatf("%0d monitoring pulses for %0d packets", monitor_pulses, monitor_ended));
    end

    $display("scenario %s: %0d monitoring packets (%0d status, %0d timed exactly)", scenario,
             monitor_received, status_received, status_exact);
    for (int u = 0; u < Uplinks; u++) begin
      $display(
          "uplink %0d: %0d events mapped, %0d received, %0d discarded (%0d cut, %0d at a held last word), %0d words, %0d readbacks, %0d descriptor reads, %0d enable changes",
          u, events_mapped[u], events_received[u], events_discarded[u], events_cut[u],
          last_word_disables[u], words_sent_count[u], readback_on_uplink[u], desc_requests[u],
          enable_changes[u]);
    end
    for (int u = 0; u < Uplinks; u++) begin
      $display("uplink %0d: %0d idle cycles inside packets, %0d reads, %0d on the fourth cycle asked",
               u, gap_cycles[u], grants[u], late_grants[u]);
      // Without spare slots nearly every read waits its four cycles, less those that meet the
      // other reader's grant
      if (early_percent == 0 && 2 * late_grants[u] < grants[u]) begin
        fail($sformatf("uplink %0d: only %0d of %0d reads granted on the fourth cycle asked", u,
                       late_grants[u], grants[u]));
      end
    end
    $display("%0d MONITOR moves, %0d disables of the monitoring uplink", monitor_changes,
             owner_disables);
    $display("fragments with 0, 1, 2 and 3 tail words: %0d %0d %0d %0d, events with tail words only %0d",
             tail_fragments[0], tail_fragments[1], tail_fragments[2], tail_fragments[3],
             tail_only_events);
    for (int u = 0; u < Uplinks; u++) begin
      $display("uplink %0d: %0d pages freed without a read, %0d idle cycles with an event waiting, %0d monitoring packets ahead of a held event",
               u, pages_without_read[u], wait_cycles[u], monitor_past_held[u]);
    end
    for (int lanes = 0; lanes < int'(LanesPerWord); lanes++) begin
      if (lead_percent < 100 && tail_fragments[lanes] == 0) begin
        fail($sformatf("no fragment with %0d tail words was sent", lanes));
      end
    end
    if (short_percent != 0 && events_received[0] + events_received[1] >= 200 &&
        tail_only_events == 0) begin
      fail($sformatf("no event with tail words only was sent"));
    end
    if (scenario == "held" && monitor_past_held[0] == 0) begin
      fail($sformatf("no monitoring packet started while an event was held"));
    end
    for (int chip = 0; chip < NumChips; chip++) begin
      $display("chip %0d: %0d readbacks offered, %0d sent, %0d dropped", chip, readback_sent[chip],
               readback_received[chip], readback_dropped[chip]);
    end
    if (events_received[0] + events_received[1] + events_discarded[0] + events_discarded[1] +
        events_lost != event_total) begin
      fail($sformatf("%0d + %0d events received, %0d + %0d discarded and %0d lost in resets, of %0d",
                     events_received[0], events_received[1], events_discarded[0],
                     events_discarded[1], events_lost, event_total));
    end
    // One event per accepted trigger on its uplink, sent or counted as discarded there
    if (reset_per_10k == 0) begin
      for (int u = 0; u < Uplinks; u++) begin
        if (events_received[u] + events_discarded[u] != events_mapped[u]) begin
          fail($sformatf("uplink %0d: %0d sent and %0d discarded of %0d mapped", u,
                         events_received[u], events_discarded[u], events_mapped[u]));
        end
      end
    end
    if (reset_per_10k != 0) begin
      $display("%0d resets in mid-traffic, %0d events lost in them", resets_done, events_lost);
      if (resets_done == 0) fail($sformatf("no reset happened"));
    end
    if (period != 0 && status_received == 0) fail($sformatf("no status packet received"));
    $display("corrupt descriptors %0d, corrupt words %0d, trailers with corrupt bits %0d",
             corrupt_descriptors, corrupt_words, corrupt_trailers);
    if (desc_corrupt_per_mille != 0 && (corrupt_descriptors < 10 || corrupt_words < 10 ||
                                        corrupt_trailers < 20)) begin
      fail($sformatf("too few corrupt descriptors or words for the scenario"));
    end
    if (uplink_map != 16'h0000 || balance_uplinks) begin
      for (int u = 0; u < Uplinks; u++) begin
        if (events_received[u] < 20) fail($sformatf("uplink %0d sent only %0d events", u,
                                                    events_received[u]));
      end
    end else if (events_mapped[1] != 0 || words_sent_count[1] != 0) begin
      fail($sformatf("uplink 1 carried %0d words with the reset map", words_sent_count[1]));
    end
    if (monitor_change_per_10k != 0 && monitor_changes < 5) begin
      fail($sformatf("only %0d MONITOR moves", monitor_changes));
    end
    if (enable_change_per_10k != 0 && owner_disables == 0) begin
      fail($sformatf("the monitoring uplink was never disabled"));
    end
    if (enable_change_per_10k != 0) begin
      for (int u = 0; u < Uplinks; u++) begin
        if (enable_changes[u] < 4 || events_discarded[u] < 5 || events_cut[u] == 0 ||
            last_word_disables[u] == 0) begin
          fail($sformatf("uplink %0d: %0d enable changes, %0d discards, %0d cut, %0d at a last word, too few",
                         u, enable_changes[u], events_discarded[u], events_cut[u],
                         last_word_disables[u]));
        end
      end
    end
    if (handover_run) begin
      $display(
          "hand-over: %0d rounds, %0d readbacks on the new owner while the old one was held, held up to %0d cycles",
          handover_round, handover_moved, handover_held_worst);
    end
    if (wait_idle) begin
      for (int u = 0; u < Uplinks; u++) begin
        for (int done = 0; done <= NumChips; done++) begin
          $display("uplink %0d release latency, %0d done chips: worst %0d cycles over %0d events",
                   u, done, latency_worst[u][done], latency_count[u][done]);
        end
      end
    end
    if (measure_backlog) begin
      for (int u = 0; u < Uplinks; u++) begin
        real busy_share;
        real monitor_share;
        if (!window_done[u] && events_mapped[u] == 0) continue;
        busy_share = real'(window_words[u]) / real'(window_cycles[u]);
        monitor_share = real'(window_monitor_words[u]) / real'(window_words[u]);
        $display("uplink %0d backlog window: %0d cycles, %0d words (%.2f%%), %0d idle cycles", u,
                 window_cycles[u], window_words[u], 100.0 * busy_share, window_bubbles[u]);
        $display("uplink %0d monitoring share %.4f (%0d of %0d words), largest event %0d words", u,
                 monitor_share, window_monitor_words[u], window_words[u], max_event_length);
        if (window_cycles[u] < 10000)
          fail($sformatf("uplink %0d: backlog window of %0d cycles is too short", u,
                         window_cycles[u]));
        if (window_bubbles[u] != 0 && !idle_reported)
          fail($sformatf("uplink %0d: %0d idle cycles under backlog", u, window_bubbles[u]));
        if (busy_share < 0.95)
          fail($sformatf("uplink %0d busy on %.2f%% of cycles under backlog", u,
                         100.0 * busy_share));
        // Deficit round robin holds the share to within one round and one packet at the edges,
        // and only on the monitoring uplink
        if (u == 0 && 16 * window_monitor_words[u] + 2 * (max_event_length + 256) <
            window_words[u]) begin
          fail($sformatf("monitoring share %.4f under one sixteenth", monitor_share));
        end
        if (u != 0 && window_monitor_words[u] != 0) begin
          fail($sformatf("uplink %0d carried %0d monitoring words without owning the class", u,
                         window_monitor_words[u]));
        end
      end
    end
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
