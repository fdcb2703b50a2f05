// Uplink scheduler unit test: table, buffer and serializer models and an own packet builder
//
// The testbench plays the event table, the buffer (descriptors two cycles after the request,
// read data as a stream) and the serializer. It builds every expected packet itself, with the
// CRC from zlib through DPI, and checks each uplink word, the pulses, epoch_busy, readback
// drops, status records and resets in mid-traffic, and in some scenarios the release latency,
// idle cycles under backlog, the monitoring share, and descriptors and words that the buffer
// marks corrupt. The scenario is picked with
// +scenario=random|backlog|latency|monitor|reset.
module tb_gld_uplink_sched;

  import gld_pkg::*;

  import "DPI-C" function int gld_zlib_open();
  import "DPI-C" function int unsigned gld_zlib_crc32_word(
    input int unsigned crc,
    input int unsigned word
  );
  import "DPI-C" function int unsigned gld_zlib_crc32_check();

  localparam int unsigned QueueDepth = 4;

  // Knobs, set by the scenario
  string       scenario;
  int unsigned event_total;
  int unsigned ready_percent;
  int unsigned stall_per_mille;
  int unsigned read_gap_percent;
  int unsigned command_ready_percent;
  int unsigned release_gap_max;
  bit          wait_idle;
  int unsigned readback_per_mille;
  int unsigned readback_burst_per_mille;
  int unsigned period;
  int unsigned max_words;
  int unsigned big_words_percent;
  int unsigned huge_per_mille;
  int unsigned buffer_latency;
  bit          measure_backlog;
  int unsigned max_cycles;
  int unsigned reset_per_10k;
  bit          buffer_single;
  bit          idle_reported;
  int unsigned desc_corrupt_per_mille;
  int unsigned word_corrupt_per_mille;

  // Clock and reset
  logic        clk = 1'b0;
  logic        power_rst_n = 1'b1;
  logic        mid_rst_n = 1'b1;
  logic        rst_n;
  int          cycle = 0;

  always #6.25ns clk = ~clk;

  assign rst_n = power_rst_n && mid_rst_n;

  // Device under test
  gld_cfg_t                           cfg_now;
  logic                               release_valid;
  logic                               release_ready;
  gld_release_t                       release_event;
  logic                               desc_req_valid;
  gld_desc_req_t                      desc_req;
  logic                               desc_rsp_valid;
  gld_desc_t                          desc_rsp;
  logic                               desc_rsp_corrupt;
  logic                               read_cmd_valid;
  logic                               read_cmd_ready;
  gld_read_cmd_t                      read_cmd;
  logic                               read_valid;
  logic                               read_ready;
  logic             [        UpW-1:0] read_data;
  logic                               read_corrupt;
  logic             [   NumChips-1:0] readback_valid;
  gld_readback_t    [   NumChips-1:0] readback;
  gld_health_e      [   NumChips-1:0] health;
  logic             [   NumChips-1:0] link_locked;
  logic                               busy;
  logic             [ PageCountW-1:0] used_pages;
  logic             [EntryCountW-1:0] open_entries;
  logic             [        UpW-1:0] up_data;
  logic                               up_valid;
  logic                               up_ready;
  logic             [            1:0] epoch_busy;
  logic                               event_sent;
  logic                               uplink_word;
  logic                               monitor_packet;
  gld_chip_counts_t [   NumChips-1:0] counts;

  gld_uplink_sched #(
      .release_t (gld_release_t),
      .desc_t    (gld_desc_t),
      .desc_req_t(gld_desc_req_t),
      .read_cmd_t(gld_read_cmd_t),
      .readback_t(gld_readback_t),
      .cfg_t     (gld_cfg_t),
      .counts_t  (gld_chip_counts_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_now       (cfg_now),
      .release_valid (release_valid),
      .release_ready (release_ready),
      .release_event (release_event),
      .desc_req_valid(desc_req_valid),
      .desc_req      (desc_req),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp      (desc_rsp),
      .desc_rsp_corrupt(desc_rsp_corrupt),
      .read_cmd_valid(read_cmd_valid),
      .read_cmd_ready(read_cmd_ready),
      .read_cmd      (read_cmd),
      .read_valid    (read_valid),
      .read_ready    (read_ready),
      .read_data     (read_data),
      .read_corrupt  (read_corrupt),
      .readback_valid(readback_valid),
      .readback      (readback),
      .health        (health),
      .link_locked   (link_locked),
      .busy          (busy),
      .used_pages    (used_pages),
      .open_entries  (open_entries),
      .up_data       (up_data),
      .up_valid      (up_valid),
      .up_ready      (up_ready),
      .epoch_busy    (epoch_busy),
      .event_sent    (event_sent),
      .uplink_word   (uplink_word),
      .monitor_packet(monitor_packet),
      .counts        (counts)
  );

  // One event as the table holds it, with its descriptors, payload and expected packet
  class tb_event;
    int unsigned entry;
    int unsigned l1id;
    int unsigned bcid;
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
    int rise_cycle;
  endclass

  // A read command the buffer expects, with its words
  class tb_command;
    int unsigned head_page;
    int unsigned words;
    int unsigned data[$];
    bit corrupt[$];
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
  bit                           buffer_corrupt       [      $];
  int unsigned                  corrupt_descriptors;
  int unsigned                  corrupt_words;
  int unsigned                  corrupt_trailers;
  tb_event                      table_queue          [      $];
  tb_event                      expected_events      [      $];
  tb_command                    expected_commands    [      $];
  int unsigned                  buffer_words         [      $];
  int                           buffer_ready_cycle   [      $];
  tb_event                      current;
  int unsigned                  next_entry;
  int unsigned                  next_l1id;
  bit                           next_epoch;
  int unsigned                  events_made;
  int unsigned                  release_gap;

  // Descriptor tracking of the offered release, by nonblocking update for the assertion
  logic          [NumChips-1:0] requested_mask;
  logic          [NumChips-1:0] answered_mask;
  logic          [NumChips-1:0] offered_done;
  logic                         descriptors_complete;
  logic                         pipe_valid;
  gld_desc_req_t                pipe_request;
  logic          [   ChipW-1:0] pipe_answer_chip;

  always_comb begin
    logic [NumChips-1:0] answered_now;
    answered_now = answered_mask;
    if (desc_rsp_valid) answered_now = answered_now | (NumChips'(1) << pipe_answer_chip);
    descriptors_complete = (requested_mask == offered_done) && (answered_now == offered_done);
  end

  // Readbacks
  int unsigned readback_expected    [  NumChips] [$];
  int unsigned readback_sent        [  NumChips];
  int unsigned readback_dropped     [  NumChips];
  int unsigned readback_received    [  NumChips];
  int unsigned readback_waiting     [  NumChips];
  int unsigned burst_left           [  NumChips];
  int unsigned readback_flushed     [  NumChips];

  // Resets in mid-traffic
  int unsigned mid_reset_left;
  int unsigned resets_done;
  int unsigned events_discarded;

  // Status model
  int unsigned tick_count;
  int unsigned tick_cycle           [         $];
  int unsigned tick_state           [         $];
  int unsigned tick_occupancy       [         $];
  int unsigned tick_events          [         $];
  bit          tick_quiet           [         $];
  int          last_status_tick;
  int unsigned status_received;
  int unsigned status_exact;

  // Uplink receiver
  int unsigned packet_words         [         $];
  int unsigned packet_length;
  int          word_visible_cycle;
  int          packet_visible_cycle;
  bit          word_held;
  int unsigned events_received;
  int unsigned events_sent_count;
  int unsigned monitor_received;
  int unsigned epoch_open           [         2];
  int unsigned stall_left;
  int          latency_worst        [NumChips+1];
  int unsigned latency_count        [NumChips+1];

  // Backlog measurement
  bit          window_open;
  bit          window_done;
  int unsigned window_cycles;
  int unsigned window_words;
  int unsigned window_bubbles;
  int unsigned window_monitor_words;
  int unsigned window_event_words;
  int unsigned max_event_length;

  function automatic tb_event make_event();
    tb_event ev;
    int unsigned roll;
    ev = new();
    ev.entry = next_entry;
    next_entry = (next_entry + 1) % Entries;
    ev.l1id = next_l1id;
    next_l1id += chance_percent(10) ? 2 + random_below(5) : 1;
    if (chance_percent(2)) next_epoch = !next_epoch;
    ev.epoch = next_epoch;
    ev.bcid = random_below(4096);
    ev.done_count = 0;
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
      ev.regions[chip]   = random_below(1 << FragRegionsW);
      ev.truncated[chip] = chance_percent(15);
      ev.crc_error[chip] = chance_percent(10);
      ev.desc_corrupt[chip] = 1'b0;
      ev.words_corrupt[chip] = 1'b0;
      if (ev.state[chip] == ChipDone) begin
        tb_command command;
        ev.done_count++;
        descriptor_memory[ev.entry][chip] = '{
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
              head_page: PageW'($urandom),
              words: FragWordsW'($urandom),
              regions: FragRegionsW'($urandom),
              truncated: 1'($urandom),
              crc_error: 1'($urandom)
          };
        end
        if (ev.words[chip] != 0 && !ev.desc_corrupt[chip]) begin
          command = new();
          command.head_page = ev.head_page[chip];
          command.words = ev.words[chip];
          for (int i = 0; i < int'(ev.words[chip]); i++) begin
            command.data.push_back($urandom);
            command.corrupt.push_back(chance_per_mille(word_corrupt_per_mille));
            ev.words_corrupt[chip] |= command.corrupt[i];
            ev.payload.push_back(command.data[i]);
          end
          expected_commands.push_back(command);
        end
      end else begin
        desc_corrupt_memory[ev.entry][chip] = 1'($urandom);
        // Stale contents that must never be read
        descriptor_memory[ev.entry][chip] = '{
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

  // Uplink idle and nothing waiting, as far as the models can see
  function automatic bit uplink_quiet();
    bit quiet;
    quiet = !up_valid && !release_valid && expected_events.size() == 0 && packet_words.size() == 0;
    for (int chip = 0; chip < NumChips; chip++) begin
      if (readback_waiting[chip] != 0) quiet = 0;
    end
    return quiet;
  endfunction

  // Checks of one received packet
  function automatic void check_packet(int unsigned words[$], int visible_cycle);
    int unsigned kind;
    int unsigned length;
    kind   = words[0] >> 28;
    length = words[0] & 32'hFFFF;
    if (((words[0] >> 16) & 12'hFFF) != 0)
      fail($sformatf("reserved header bits set: %08h", words[0]));
    if ((words[length-2] & 32'hFFFF) != length)
      fail($sformatf("trailer length %0d, header %0d", words[length-2] & 32'hFFFF, length));
    if ((words[length-2] >> 20) != 0 || (kind != 1 && (words[length-2] >> 16) != 0))
      fail($sformatf("trailer word %08h in a packet of type %0d", words[length-2], kind));
    corrupt_trailers += ((words[length-2] >> 16) != 0);
    if (words[length-1] != crc_of(words[0:length-2])) begin
      fail($sformatf("packet CRC %08h, expected %08h", words[length-1], crc_of(words[0:length-2])));
    end
    case (kind)
      1: begin
        tb_event ev;
        if (expected_events.size() == 0) begin
          fail($sformatf("event packet with no event accepted"));
          return;
        end
        ev = expected_events.pop_front();
        if (words.size() != ev.packet.size()) begin
          fail($sformatf(
               "event %0d: %0d words, expected %0d", ev.l1id, words.size(), ev.packet.size()));
        end else begin
          foreach (words[i]) begin
            if (words[i] !== ev.packet[i]) begin
              fail($sformatf(
                   "event %0d word %0d: %08h, expected %08h", ev.l1id, i, words[i], ev.packet[i]));
            end
          end
        end
        if (wait_idle) begin
          int latency;
          int bound;
          latency = visible_cycle - ev.rise_cycle;
          // Four cycles, or the descriptor reads and the job queue where they take longer
          bound   = (ev.done_count + 3 > 4) ? ev.done_count + 3 : 4;
          if (latency > bound) begin
            fail($sformatf(
                 "event %0d with %0d done chips: first word %0d cycles after release_valid, bound %0d",
                 ev.l1id,
                 ev.done_count,
                 latency,
                 bound
                 ));
          end
          latency_count[ev.done_count]++;
          if (latency > latency_worst[ev.done_count]) latency_worst[ev.done_count] = latency;
        end
        events_received++;
        epoch_open[ev.epoch]--;
      end
      2: begin
        int chip;
        int unsigned expected;
        if (length != ReadbackPacketWords) fail($sformatf("readback packet of %0d words", length));
        chip = (words[1] >> 16) & 3;
        if ((words[1] >> 18) != 0) fail($sformatf("readback word 1 high bits set: %08h", words[1]));
        if (readback_expected[chip].size() < 2) begin
          fail($sformatf("readback packet of chip %0d with none waiting", chip));
          return;
        end
        expected = readback_expected[chip].pop_front();
        if ((words[1] & 32'hFFFF) != expected) begin
          fail($sformatf(
               "chip %0d readback address %04h, expected %04h", chip, words[1] & 32'hFFFF, expected
               ));
        end
        expected = readback_expected[chip].pop_front();
        if (words[2] != expected) begin
          fail($sformatf("chip %0d readback data %08h, expected %08h", chip, words[2], expected));
        end
        readback_received[chip]++;
        readback_waiting[chip]--;
        monitor_received++;
      end
      3: begin
        int match;
        if (length != StatusPacketWords) fail($sformatf("status packet of %0d words", length));
        match = -1;
        foreach (tick_cycle[i]) begin
          if (int'(tick_cycle[i]) <= visible_cycle - 2) match = i;
        end
        if (match < 0) begin
          fail($sformatf("status packet at cycle %0d with no period ended before it", visible_cycle
               ));
          return;
        end
        if (int'(tick_cycle[match]) <= last_status_tick) begin
          fail($sformatf(
               "status packet at cycle %0d repeats the period ended at %0d",
               visible_cycle,
               tick_cycle[match]
               ));
        end
        if (words[1] != tick_state[match] || words[2] != tick_occupancy[match]
            || words[3] != tick_events[match]) begin
          fail($sformatf(
               "status %08h %08h %08h, expected %08h %08h %08h (period end at %0d)",
               words[1],
               words[2],
               words[3],
               tick_state[match],
               tick_occupancy[match],
               tick_events[match],
               tick_cycle[match]
               ));
        end
        if (tick_quiet[match] && visible_cycle != int'(tick_cycle[match]) + 2) begin
          fail($sformatf(
               "status due at %0d on a quiet uplink appeared at %0d",
               tick_cycle[match],
               visible_cycle
               ));
        end
        if (tick_quiet[match]) status_exact++;
        last_status_tick = tick_cycle[match];
        for (int i = 0; i <= match; i++) begin
          void'(tick_cycle.pop_front());
          void'(tick_state.pop_front());
          void'(tick_occupancy.pop_front());
          void'(tick_events.pop_front());
          void'(tick_quiet.pop_front());
        end
        status_received++;
        monitor_received++;
      end
      default: fail($sformatf("packet type %0d", kind));
    endcase
  endfunction

  // Offer the oldest table entry
  task automatic present_event();
    current = table_queue[0];
    current.rise_cycle = cycle + 1;
    release_valid <= 1'b1;
    release_event <= release_of(current);
    for (int chip = 0; chip < NumChips; chip++) begin
      offered_done[chip] <= (current.state[chip] == ChipDone);
    end
  endtask

  // Everything in flight is lost in a reset
  task automatic flush_models();
    events_discarded += expected_events.size() + table_queue.size();
    expected_events.delete();
    table_queue.delete();
    expected_commands.delete();
    buffer_words.delete();
    buffer_corrupt.delete();
    buffer_ready_cycle.delete();
    packet_words.delete();
    word_held = 0;
    epoch_open[0] = 0;
    epoch_open[1] = 0;
    events_sent_count = 0;
    tick_cycle.delete();
    tick_state.delete();
    tick_occupancy.delete();
    tick_events.delete();
    tick_quiet.delete();
    for (int chip = 0; chip < NumChips; chip++) begin
      readback_flushed[chip] += readback_waiting[chip];
      readback_waiting[chip] = 0;
      readback_expected[chip].delete();
      burst_left[chip] = 0;
    end
    stall_left  = 0;
    release_gap = 0;
  endtask

  // All models, one clocked process so that their order within an edge is fixed
  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      release_event <= '0;
      desc_rsp_valid <= 1'b0;
      desc_rsp <= '0;
      desc_rsp_corrupt <= 1'b0;
      read_cmd_ready <= 1'b0;
      read_valid <= 1'b0;
      read_data <= '0;
      read_corrupt <= 1'b0;
      readback_valid <= '0;
      readback <= '0;
      up_ready <= 1'b0;
      requested_mask <= '0;
      answered_mask <= '0;
      offered_done <= '0;
      pipe_valid = 1'b0;
      tick_count = 0;
      flush_models();
      // Out of reset with an event and a readback offered in the first cycle
      if (mid_reset_left != 0) begin
        mid_reset_left--;
        if (mid_reset_left == 0) begin
          mid_rst_n <= 1'b1;
          if (events_made < event_total) begin
            table_queue.push_back(make_event());
            events_made++;
            present_event();
          end
          readback_valid[0] <= 1'b1;
          readback[0] <= '{address: ReadbackAddrW'($urandom), data: $urandom};
        end
      end
    end else begin
      // Epoch busy against the events accepted and not yet fully received
      for (int e = 0; e < 2; e++) begin
        if (epoch_busy[e] !== (epoch_open[e] != 0)) begin
          fail($sformatf(
               "epoch_busy[%0d] = %b with %0d events open", e, epoch_busy[e], epoch_open[e]));
        end
      end

      // Status period, sampled before this edge's transfers
      if (period != 0) begin
        if (tick_count == period - 1) begin
          tick_count = 0;
          tick_cycle.push_back(cycle);
          tick_state.push_back(state_word());
          tick_occupancy.push_back(occupancy_word());
          tick_events.push_back(events_sent_count);
          tick_quiet.push_back(uplink_quiet() && readback_valid == '0);
        end else begin
          tick_count++;
        end
      end

      // Descriptor requests and answers, two cycles apart
      if (desc_rsp_valid) begin
        answered_mask <= answered_mask | (NumChips'(1) << pipe_answer_chip);
      end
      desc_rsp_valid <= pipe_valid;
      desc_rsp_corrupt <= 1'b0;
      if (pipe_valid) begin
        desc_rsp <= descriptor_memory[pipe_request.entry][pipe_request.chip];
        desc_rsp_corrupt <= desc_corrupt_memory[pipe_request.entry][pipe_request.chip];
        corrupt_descriptors += desc_corrupt_memory[pipe_request.entry][pipe_request.chip];
        pipe_answer_chip <= pipe_request.chip;
      end
      pipe_valid = 1'b0;
      if (desc_req_valid) begin
        if (!release_valid) begin
          fail($sformatf("descriptor request with no release offered"));
        end else if (desc_req.entry != current.entry) begin
          fail($sformatf(
               "descriptor request for entry %0d, offered %0d", desc_req.entry, current.entry));
        end else if (current.state[desc_req.chip] != ChipDone) begin
          fail($sformatf("descriptor request for chip %0d, which is not done", desc_req.chip));
        end else if (requested_mask[desc_req.chip]) begin
          fail($sformatf("second descriptor request for chip %0d", desc_req.chip));
        end
        requested_mask <= requested_mask | (NumChips'(1) << desc_req.chip);
        pipe_valid   = 1'b1;
        pipe_request = desc_req;
      end

      // Table
      if (release_valid && release_ready) begin
        if (!descriptors_complete)
          fail($sformatf("release accepted before its descriptors were read"));
        expected_events.push_back(current);
        epoch_open[current.epoch]++;
        release_valid  <= 1'b0;
        requested_mask <= '0;
        answered_mask  <= '0;
        offered_done   <= '0;
        table_queue.delete(0);
        release_gap = random_below(release_gap_max + 1);
      end else if (!release_valid) begin
        if (release_gap != 0) begin
          release_gap--;
        end else if (table_queue.size() != 0 && (!wait_idle || uplink_quiet())) begin
          present_event();
          if (wait_idle) release_gap = 4 + random_below(6);
          if (tick_quiet.size() != 0 && tick_cycle[$] == cycle) tick_quiet[$] = 0;
        end
      end
      if (table_queue.size() < 2 && events_made < event_total) begin
        table_queue.push_back(make_event());
        events_made++;
      end

      // Buffer read commands
      if (read_cmd_valid && read_cmd_ready) begin
        tb_command command;
        if (expected_commands.size() == 0) begin
          fail($sformatf("read command with none expected"));
        end else begin
          command = expected_commands.pop_front();
          if (read_cmd.head_page != command.head_page || read_cmd.words != command.words) begin
            fail($sformatf(
                 "read command page %0d words %0d, expected page %0d words %0d",
                 read_cmd.head_page,
                 read_cmd.words,
                 command.head_page,
                 command.words
                 ));
          end
          foreach (command.data[i]) begin
            buffer_words.push_back(command.data[i]);
            buffer_corrupt.push_back(command.corrupt[i]);
            buffer_ready_cycle.push_back(cycle + int'(buffer_latency) + i / 4);
          end
        end
      end
      read_cmd_ready <= chance_percent(
          command_ready_percent
      ) && buffer_words.size() < (buffer_single ? 1 : 64);

      // Buffer read data, held until taken
      if (read_valid && read_ready) begin
        void'(buffer_words.pop_front());
        corrupt_words += buffer_corrupt.pop_front();
        void'(buffer_ready_cycle.pop_front());
        read_valid <= 1'b0;
      end
      if (!read_valid || read_ready) begin
        if (buffer_words.size() != 0 && buffer_ready_cycle[0] <= cycle && !chance_percent(
                read_gap_percent
            )) begin
          read_valid <= 1'b1;
          read_data  <= buffer_words[0];
          read_corrupt <= buffer_corrupt[0];
        end else begin
          read_valid <= 1'b0;
          read_corrupt <= 1'($urandom);
        end
      end

      // Readbacks offered on the previous edge
      for (int chip = 0; chip < NumChips; chip++) begin
        if (readback_valid[chip]) begin
          readback_sent[chip]++;
          if (counts[chip].readback_overflow) begin
            if (readback_waiting[chip] < QueueDepth) begin
              fail($sformatf(
                   "chip %0d readback dropped with %0d waiting", chip, readback_waiting[chip]));
            end
            readback_dropped[chip]++;
          end else begin
            if (readback_waiting[chip] > QueueDepth) begin
              fail($sformatf("chip %0d readback kept with %0d waiting", chip, readback_waiting[chip]
                   ));
            end
            readback_expected[chip].push_back(readback[chip].address);
            readback_expected[chip].push_back(readback[chip].data);
            readback_waiting[chip]++;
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
        if (events_made < event_total && (chance_per_mille(
                readback_per_mille
            ) || burst_left[chip] != 0)) begin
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

      // Serializer
      if (up_valid && !word_held) word_visible_cycle = cycle;
      if (uplink_word !== (up_valid && up_ready)) fail($sformatf("uplink_word pulse wrong"));
      if (up_valid && up_ready) begin
        bit last;
        int unsigned kind;
        if (packet_words.size() == 0) begin
          packet_length = up_data[15:0];
          packet_visible_cycle = word_visible_cycle;
          if (packet_length < 5) fail($sformatf("packet length %0d", packet_length));
        end
        packet_words.push_back(up_data);
        kind = packet_words[0] >> 28;
        last = (packet_words.size() == packet_length);
        if (event_sent !== (last && kind == 1)) fail($sformatf("event_sent pulse wrong"));
        if (monitor_packet !== (last && kind != 1)) fail($sformatf("monitor_packet pulse wrong"));
        if (last && kind == 1) events_sent_count++;
        if (window_open) begin
          if (kind == 1) window_event_words++;
          else window_monitor_words++;
        end
        if (last) begin
          check_packet(packet_words, packet_visible_cycle);
          packet_words.delete();
        end
      end else if (event_sent || monitor_packet) begin
        fail($sformatf("packet pulse without a transfer"));
      end
      word_held = up_valid && !up_ready;

      // Backlog window, while the table always has events and the monitoring queues are full
      if (measure_backlog) begin
        if (!window_open && !window_done && events_received >= 5) window_open = 1;
        if (window_open && events_made >= event_total) begin
          window_open = 0;
          window_done = 1;
        end
        if (window_open) begin
          window_cycles++;
          if (up_valid) window_words++;
          else window_bubbles++;
        end
      end

      // Serializer readiness, with long stalls
      if (stall_left != 0) begin
        stall_left--;
        up_ready <= 1'b0;
      end else if (chance_per_mille(stall_per_mille)) begin
        stall_left = 50 + random_below(400);
        up_ready <= 1'b0;
      end else begin
        up_ready <= chance_percent(ready_percent);
      end

      // Reset in mid-traffic, one to four cycles long
      if (reset_per_10k != 0 && events_made < event_total && random_below(
              10000
          ) < reset_per_10k) begin
        // The other units share the reset, so their offers drop with it
        mid_rst_n <= 1'b0;
        release_valid <= 1'b0;
        desc_rsp_valid <= 1'b0;
        read_valid <= 1'b0;
        readback_valid <= '0;
        mid_reset_left = 1 + random_below(4);
        resets_done++;
      end
    end
    cycle++;
  end

  // Interface properties
  up_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid && !up_ready |=> up_valid && $stable(
      up_data
  ));

  release_after_descriptors_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid && release_ready |-> descriptors_complete);

  command_not_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_cmd_valid |-> read_cmd.words != '0);

  command_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_cmd_valid && !read_cmd_ready |=> read_cmd_valid && $stable(
      read_cmd
  ));

  desc_request_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_req_valid |-> release_valid);

  // Scenario set-up
  task automatic set_scenario();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    event_total = 400;
    ready_percent = 100;
    stall_per_mille = 0;
    read_gap_percent = 0;
    command_ready_percent = 100;
    release_gap_max = 0;
    wait_idle = 0;
    readback_per_mille = 0;
    readback_burst_per_mille = 0;
    period = 0;
    max_words = 40;
    big_words_percent = 5;
    huge_per_mille = 0;
    buffer_latency = 3;
    measure_backlog = 0;
    max_cycles = 400000;
    reset_per_10k = 0;
    buffer_single = 0;
    idle_reported = 0;
    desc_corrupt_per_mille = 0;
    word_corrupt_per_mille = 0;
    case (scenario)
      "random": begin
        desc_corrupt_per_mille = 40;
        word_corrupt_per_mille = 5;
        ready_percent = 70;
        stall_per_mille = 2;
        read_gap_percent = 30;
        command_ready_percent = 60;
        release_gap_max = 6;
        readback_per_mille = 1;
        readback_burst_per_mille = 1;
        period = 500;
        huge_per_mille = 2;
      end
      "reset": begin
        ready_percent = 80;
        stall_per_mille = 1;
        read_gap_percent = 20;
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
        buffer_latency = 1;
      end
      "monitor": begin
        event_total = 200;
        ready_percent = 90;
        stall_per_mille = 1;
        release_gap_max = 40;
        readback_burst_per_mille = 1;
        period = 97;
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    void'($value$plusargs("events=%d", event_total));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("buffer_latency=%d", buffer_latency));
    if ($test$plusargs("buffer_single")) buffer_single = 1;
    // A reader that takes one command at a time leaves gaps that no queue here can hide, so
    // then only the requirement's 95% is checked and the idle cycles are reported
    if ($test$plusargs("idle_reported")) idle_reported = 1;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle >= int'(max_cycles)) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles (%0d of %0d events received)", max_cycles,
             events_received, event_total);
    end
  end

  initial begin
    set_scenario();
    if (gld_zlib_open() == 0) $fatal(1, "zlib could not be loaded, so no CRC can be checked");
    if (gld_zlib_crc32_check() != 32'hCBF43926) begin
      $fatal(1, "zlib crc32 of 123456789 is %08h", gld_zlib_crc32_check());
    end
    cfg_now = CfgReset;
    cfg_now.status_period = 16'(period);
    health = {NumChips{HealthNormal}};
    link_locked = '1;
    busy = 1'b0;
    used_pages = '0;
    open_entries = '0;
    next_entry = random_below(Entries);
    next_l1id = $urandom;
    next_epoch = 1'b0;
    events_made = 0;
    release_gap = 0;
    last_status_tick = -1;
    word_held = 0;
    foreach (latency_worst[i]) latency_worst[i] = -1;
    // Falling reset edge after time zero, so every flop sees it
    #1ns power_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    power_rst_n <= 1'b1;

    while (events_made < event_total || table_queue.size() != 0 || expected_events.size() != 0
           || !rst_n) begin
      @(posedge clk);
    end
    // Let the readbacks drain
    repeat (2000) @(posedge clk);
    for (int chip = 0; chip < NumChips; chip++) begin
      if (readback_waiting[chip] != 0) begin
        fail($sformatf("chip %0d: %0d readbacks never sent", chip, readback_waiting[chip]));
      end
      if (readback_sent[chip] != readback_received[chip] + readback_dropped[chip]
          + readback_flushed[chip]) begin
        fail($sformatf(
             "chip %0d: %0d readbacks offered, %0d sent, %0d dropped",
             chip,
             readback_sent[chip],
             readback_received[chip],
             readback_dropped[chip]
             ));
      end
    end
    if (expected_commands.size() != 0)
      fail($sformatf("%0d read commands never issued", expected_commands.size()));
    if (buffer_words.size() != 0)
      fail($sformatf("%0d read words never taken", buffer_words.size()));

    $display("scenario %s: %0d events, %0d monitoring packets (%0d status, %0d timed exactly)",
             scenario, events_received, monitor_received, status_received, status_exact);
    for (int chip = 0; chip < NumChips; chip++) begin
      $display("chip %0d: %0d readbacks offered, %0d sent, %0d dropped", chip, readback_sent[chip],
               readback_received[chip], readback_dropped[chip]);
    end
    if (events_received + events_discarded != event_total) begin
      fail($sformatf(
           "%0d events received and %0d lost in resets, of %0d",
           events_received,
           events_discarded,
           event_total
           ));
    end
    if (reset_per_10k != 0) begin
      $display("%0d resets in mid-traffic, %0d events lost in them", resets_done, events_discarded);
      if (resets_done == 0) fail($sformatf("no reset happened"));
    end
    if (period != 0 && status_received == 0) fail($sformatf("no status packet received"));
    $display("corrupt descriptors %0d, corrupt words %0d, trailers with corrupt bits %0d",
             corrupt_descriptors, corrupt_words, corrupt_trailers);
    if (desc_corrupt_per_mille != 0 && (corrupt_descriptors < 10 || corrupt_words < 10 ||
                                        corrupt_trailers < 20)) begin
      fail($sformatf("too few corrupt descriptors or words for the scenario"));
    end
    if (wait_idle) begin
      for (int done = 0; done <= NumChips; done++) begin
        $display("release latency, %0d done chips: worst %0d cycles over %0d events", done,
                 latency_worst[done], latency_count[done]);
      end
    end
    if (measure_backlog) begin
      real busy_share;
      real monitor_share;
      busy_share = real'(window_words) / real'(window_cycles);
      monitor_share = real'(window_monitor_words) / real'(window_words);
      $display("backlog window: %0d cycles, %0d words (%.2f%%), %0d idle cycles", window_cycles,
               window_words, 100.0 * busy_share, window_bubbles);
      $display("monitoring share %.4f (%0d of %0d words), largest event %0d words", monitor_share,
               window_monitor_words, window_words, max_event_length);
      if (window_cycles < 10000)
        fail($sformatf("backlog window of %0d cycles is too short", window_cycles));
      if (window_bubbles != 0 && !idle_reported)
        fail($sformatf("%0d idle uplink cycles under backlog", window_bubbles));
      if (busy_share < 0.95)
        fail($sformatf("uplink busy on %.2f%% of cycles under backlog", 100.0 * busy_share));
      // Deficit round robin holds the share to within one round and one packet at the edges
      if (16 * window_monitor_words + 2 * (max_event_length + 256) < window_words) begin
        fail($sformatf("monitoring share %.4f under one sixteenth", monitor_share));
      end
    end
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
