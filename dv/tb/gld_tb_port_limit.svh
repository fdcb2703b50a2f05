// Buffer port limit on the uplinks, chosen by +test=up2_port_saturated

// Backlog events per uplink and long events fill 62 of the 64 entries
localparam int PortBacklogEvents = 30;
localparam int PortLongEvents = 2;
// Records of two hits (31 bits) fill 62 of a data block's 64 bits, the densest packing a chip
// has, so each writer stores nearly what its link can carry. 396 of them make 384 payload words.
localparam int PortLongRecords = 396;
localparam int PortLongWords = 384;
localparam int PortTargetPercent = 95;

// A reader's own slot gives one buffer word every four cycles, and it reads only full buffer
// words, since a partial last word travels in the descriptor (specification, Buffer port). A
// fragment of 4k-3 payload words takes k-1 reads, so an event of four such fragments needs
// 16(k-1) reader cycles against 16k-3 uplink words, and no event may wait.
localparam int PortWaitsPerEvent = 0;

// k of each chip's fragment per backlog event, by L1 ID and in accept order
typedef bit [NumChips-1:0][1:0] port_sizes_t;
port_sizes_t port_size[int unsigned];
port_sizes_t port_sizes[$];

// Backlog of the phase under way: its L1 IDs per uplink, the release edge, and the packets and
// events each scoreboard had seen by then
int unsigned port_ids[NumUplinks][$];
longint port_release_edge;
int port_log_from[NumUplinks];
int port_event_from[NumUplinks];

// Nothing is cut for credit, quota, region cap or deadline
task automatic port_settings();
  reg_write(RegUplinkMap, 32'hAAAA);
  reg_write(RegCredit, 32'hFFFF_0FFF);
  reg_write(RegQuota, 32'h0003_0080);
  reg_write(RegFilter, 32'h0FFF_0000);
  reg_write(RegTimeout, 32'd20000);
  commit();
  timeout_cycles = 20000;
endtask

function automatic void port_chip(int chip, int regions, int hits);
  chips[chip].latency_min = 8;
  chips[chip].latency_max = 8;
  chips[chip].padding_percent = 0;
  chips[chip].max_regions = 0;
  chips[chip].fixed_regions = regions;
  chips[chip].fixed_hits = hits;
endfunction

function automatic int port_reads(int unsigned id);
  int reads = 0;
  for (int c = 0; c < NumChips; c++) reads += port_size[id][c] - 1;
  return reads;
endfunction

// Three header words, four fragment headers and two trailer words
function automatic int port_words(int unsigned id);
  int words = 9;
  for (int c = 0; c < NumChips; c++) words += 4 * port_size[id][c] - 3;
  return words;
endfunction

// Backlog on both uplinks with up_ready low. Each fragment has 1 payload word (one record of
// one hit, 27 bits) or 5 (four records of four hits, 156 bits), drawn per chip. The second
// backlog repeats the sizes of the first.
task automatic port_backlog();
  bit draw = port_sizes.size() == 0;
  hold_uplinks(1);
  foreach (boards[u]) port_ids[u].delete();
  for (int i = 0; i < 2 * PortBacklogEvents; i++) begin
    int unsigned id = trig.next_id;
    port_sizes_t sizes;
    if (draw) begin
      for (int c = 0; c < NumChips; c++) sizes[c] = $urandom_range(1, 2);
      port_sizes.push_back(sizes);
    end else begin
      sizes = port_sizes[i];
    end
    for (int c = 0; c < NumChips; c++) port_chip(c, sizes[c] == 1 ? 1 : 4, sizes[c] == 1 ? 1 : 4);
    trig.directed.push_back(cycle + 1);
    wait_cycles(12);
    if (accept_ids.size() == 0 || accept_ids[$] != id) tb_error($sformatf("backlog accept 0x%08h did not go out", id));
    port_size[id] = sizes;
    port_ids[gm_uplink_of(int'(id))].push_back(id);
  end
  while (!chips_idle()) wait_cycles(10);
  wait_cycles(200);
  foreach (boards[u]) begin
    port_log_from[u] = boards[u].log_done.size();
    port_event_from[u] = boards[u].event_ids.size();
    if (port_ids[u].size() == 0) tb_error($sformatf("no backlog event on uplink %0d", u));
  end
endtask

function automatic gld_fragment port_fragment(int chip, int unsigned id);
  for (int i = chips[chip].built.size() - 1; i >= 0; i--)
    if (chips[chip].built[i].l1id == id) return chips[chip].built[i];
  return null;
endfunction

// Every chip has sent the header of its fragment of this event
function automatic bit port_headers_out(int unsigned id);
  foreach (chips[c]) begin
    gld_fragment f = port_fragment(c, id);
    if (f == null || f.header_cycle < 0) return 0;
  end
  return 1;
endfunction

task automatic port_release();
  hold_uplinks(0);
  foreach (serializers[u]) serializers[u].mode = ReadyAlways;
  port_release_edge = cycle + 1;
endtask

task automatic port_wait_sent(string name);
  longint start = cycle;
  foreach (boards[u])
    while (port_ids[u].size() > 0 && !boards[u].event_done_cycle.exists(port_ids[u][$])) begin
      if (cycle - start > 20000) begin
        tb_error($sformatf("%s: uplink %0d did not send its backlog", name, u));
        return;
      end
      wait_cycles(10);
    end
endtask

int unsigned port_long_first, port_long_last;

// The packets after the release must be the uplink's backlog events, in order and whole, and
// each event must have been complete well before the release
function automatic bit port_sent(string name, int uplink);
  gld_scoreboard b = boards[uplink];
  int events = port_ids[uplink].size();
  if (b.event_ids.size() < port_event_from[uplink] + events || b.log_done.size() < port_log_from[uplink] + events) begin
    tb_error($sformatf("%s: uplink %0d sent %0d of %0d backlog events", name, uplink,
                       b.event_ids.size() - port_event_from[uplink], events));
    return 0;
  end
  foreach (port_ids[uplink][i]) begin
    int unsigned id = port_ids[uplink][i];
    int log_index = port_log_from[uplink] + i;
    if (b.event_ids[port_event_from[uplink] + i] != id || b.log_type[log_index] != 1) begin
      tb_error($sformatf("%s: uplink %0d packet %0d after the release is not backlog event 0x%08h", name, uplink, i, id));
      return 0;
    end
    if (b.log_length[log_index] != port_words(id))
      tb_error($sformatf("%s: event 0x%08h is %0d words, built for %0d", name, id, b.log_length[log_index],
                         port_words(id)));
    if (!last_trailer.exists(id) || last_trailer[id] + 32 >= port_release_edge)
      tb_error($sformatf("%s: event 0x%08h was not complete well before the release on edge %0d", name, id,
                         port_release_edge));
  end
  return 1;
endfunction

// Buffer words of the long fragments whose link time falls in the span, against the writers'
// own slots, one in eight cycles each
function automatic real port_writer_load(string name, int uplink, longint span_from, longint span_to);
  real stored = 0.0;
  foreach (chips[c]) begin
    gld_fragment first_long = port_fragment(c, port_long_first);
    gld_fragment last_long = port_fragment(c, port_long_last);
    if (first_long == null || last_long == null || first_long.header_cycle < 0 || last_long.trailer_cycle < 0) begin
      tb_error($sformatf("%s: chip %0d did not send its long fragments", name, c));
      continue;
    end
    if (first_long.header_cycle > span_from || last_long.trailer_cycle < span_to)
      tb_error($sformatf("%s: chip %0d sent long fragments on edges %0d to %0d only, uplink %0d was measured on %0d to %0d",
                         name, c, first_long.header_cycle, last_long.trailer_cycle, uplink, span_from, span_to));
    for (int unsigned id = port_long_first; id <= port_long_last; id++) begin
      gld_fragment f = port_fragment(c, id);
      longint from, to;
      if (f == null || f.header_cycle < 0 || f.trailer_cycle <= f.header_cycle) continue;
      from = f.header_cycle > span_from ? f.header_cycle : span_from;
      to = f.trailer_cycle < span_to ? f.trailer_cycle : span_to;
      if (to > from) stored += real'(PortLongWords / 4) * real'(to - from) / real'(f.trailer_cycle - f.header_cycle);
    end
  end
  return stored / (real'(NumChips) * real'(span_to - span_from + 1) / 8.0);
endfunction

// Waits between packets and busy edges over backlog events `from` to the last of one uplink.
// The span starts at the release, or on the edge after the last word of event `from` - 1.
// With `writers` the four chips were sending long fragments meanwhile.
function automatic void port_span(string name, string part, int uplink, int from, bit writers);
  gld_scoreboard b = boards[uplink];
  int events = port_ids[uplink].size() - from;
  longint reads = 0, words = 0, waits = 0, span_from, span_to, window, previous;
  int largest = 0, shown = 0;
  int unsigned largest_id = 0;
  real busy, limited;
  string figure = $sformatf("%s%s", name, part);

  // Expectation from the port slots
  for (int i = from; i < port_ids[uplink].size(); i++) begin
    reads += port_reads(port_ids[uplink][i]);
    words += port_words(port_ids[uplink][i]);
  end
  limited = reads == 0 ? 100.0 : 100.0 * real'(words) / real'(4 * reads);
  if (limited > 100.0) limited = 100.0;
  $display("%s: uplink %0d, %0d events: %0d buffer reads and %0d words. On its own slots the reader needs %0d cycles, so no wait. Expected: no wait, at least %0d%% busy",
           figure, uplink, events, reads, words, 4 * reads, PortTargetPercent);

  // Measurement
  previous = from == 0 ? port_release_edge - 1 : b.event_done_cycle[port_ids[uplink][from-1]];
  span_from = previous + 1;
  for (int i = from; i < port_ids[uplink].size(); i++) begin
    int unsigned id = port_ids[uplink][i];
    longint first = b.event_first_cycle[id];
    longint wait_edges = first > previous ? first - previous - 1 : 0;
    waits += wait_edges;
    if (wait_edges > largest) begin
      largest = int'(wait_edges);
      largest_id = id;
    end
    if (from == 0 && wait_edges > PortWaitsPerEvent && shown++ < 12)
      tb_error($sformatf("%s: uplink %0d: event 0x%08h (%0d reads, %0d words) first offered on edge %0d, %0d edges after the previous packet's last word on %0d",
                         name, uplink, id, port_reads(id), port_words(id), first, wait_edges, previous));
    previous = b.event_done_cycle[id];
  end
  span_to = previous;
  window = span_to - span_from + 1;
  busy = 100.0 * real'(words) / real'(window);
  $display("%s: uplink %0d sent them on edges %0d to %0d: %0d words on %0d edges, %0d edges waiting between packets (largest %0d, before event 0x%08h), %0d idle inside packets",
           figure, uplink, span_from, span_to, words, window, waits, largest, largest_id, window - words - waits);
  $display("FIGURE %s_waits_uplink%0d=%0d events=%0d bound=%0d", figure, uplink, waits, events,
           writers ? PortWaitsPerEvent * events : 0);
  $display("FIGURE %s_busy_percent_uplink%0d=%0.2f over %0d cycles, port-limited %0.2f", figure, uplink, busy, window,
           limited);
  if (writers) begin
    real load = port_writer_load(name, uplink, span_from, span_to);
    real estimate = 4.0 * real'(reads) / (2.0 - load) - real'(words);
    $display("%s: the writers stored about %0.1f%% of their own slots' worth. With the rest shared evenly by the readers, about %0.0f waits",
             figure, 100.0 * load, estimate > 0.0 ? estimate : 0.0);
  end

  if (busy < PortTargetPercent)
    tb_error($sformatf("%s: uplink %0d busy %0.2f%% of %0d edges with backlog (%0d to %0d), below %0d%%", figure, uplink,
                       busy, window, span_from, span_to, PortTargetPercent));
endfunction

// The whole backlog, and its second half, by which the reader's lead from the stall and the
// writers' queues have had time to run down
function automatic void port_figures(string name, bit writers);
  foreach (boards[u]) begin
    if (!port_sent(name, u)) continue;
    port_span(name, "", u, 0, writers);
    port_span(name, "_second_half", u, port_ids[u].size() / 2, writers);
  end
endfunction

// Phase 1 drains the backlogs while every chip sends long fragments at full link rate, so that
// each writer asks for its slots. Phase 2 drains the same backlogs with the chips quiet.
task automatic test_up2_port_saturated();
  longint start;
  bring_up();
  port_settings();

  // Phase 1
  port_backlog();
  port_long_first = trig.next_id;
  for (int c = 0; c < NumChips; c++) port_chip(c, PortLongRecords, 2);
  for (int i = 0; i < PortLongEvents; i++) begin
    trig.directed.push_back(cycle + 1);
    wait_cycles(4);
  end
  port_long_last = trig.next_id - 1;
  for (int c = 0; c < NumChips; c++) port_chip(c, -1, 0);
  // Released once every writer has started on its first long fragment
  start = cycle;
  while (!port_headers_out(port_long_first) && cycle - start < 2000) wait_cycles(1);
  if (!port_headers_out(port_long_first)) tb_error("the chips did not start their long fragments");
  wait_cycles(24);
  port_release();
  port_wait_sent("up2_port_saturated");
  while (!chips_idle()) wait_cycles(10);
  port_figures("up2_port_saturated", 1);
  drain();

  // Phase 2
  port_backlog();
  port_release();
  port_wait_sent("up2_port_quiet");
  port_figures("up2_port_quiet", 0);
  drain();
  check_counters();
  expect_events_on(2'b11, "up2_port_saturated");
endtask
