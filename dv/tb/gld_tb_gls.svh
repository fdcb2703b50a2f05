// Short test for the gate-level run

// Six events with the even map, three on each uplink. Events 0 and 1 each have the block to
// themselves, 2 and 3 are accepted two cycles apart so that both uplinks send at once, and
// 4 and 5 close the run alone. The upset and SRAM error edges of the gate-level run are timed
// against the windows that this test prints, so the trigger cycles must not move.
localparam int GlsTriggerCycles[6] = '{0, 200, 400, 402, 600, 800};

// The SRAM errors of the gate-level run (+gls_sram_flips, entries such as single@9:1): the
// buffer word, counted in writes from the first L1 accept, and the reader that must read it
typedef struct {
  string name;
  int    ordinal;
  int    reader;
} gls_sram_flip_t;

function automatic void gls_sram_flips(output gls_sram_flip_t flips[$]);
  string text, entry;
  flips.delete();
  if (!$value$plusargs("gls_sram_flips=%s", text)) return;
  text = {text, ","};
  entry = "";
  for (int i = 0; i < text.len(); i++) begin
    gls_sram_flip_t f;
    int at = -1, colon = -1;
    if (text[i] != ",") begin
      entry = {entry, text[i]};
      continue;
    end
    for (int k = 0; k < entry.len(); k++) begin
      if (entry[k] == "@") at = k;
      if (entry[k] == ":") colon = k;
    end
    f.name = entry;
    f.ordinal = at < 0 ? 0 : entry.substr(at + 1, (colon < 0 ? entry.len() : colon) - 1).atoi();
    f.reader = colon < 0 ? -1 : entry.substr(colon + 1, entry.len() - 1).atoi();
    if (f.ordinal <= 0) tb_error($sformatf("gls_two_uplinks: SRAM error %s names no buffer word", entry));
    else flips.push_back(f);
    entry = "";
  end
endfunction

`ifndef GLD_TB_NETLIST
// The data macros of the fragment buffer, low and high 64 bits of a buffer word
`define GLD_GLS_DATA0 tb.dut.u_frag_buffer.u_storage.gen_2048x128.gen_slice[0].u_macro.u_core
`define GLD_GLS_DATA1 tb.dut.u_frag_buffer.u_storage.gen_2048x128.gen_slice[1].u_macro.u_core

// Buffer words written from the first L1 accept on, as stored, lane l in bits 32l+31:32l,
// and the edge of each one's read, counted from that accept as in the gate-level run
int unsigned gls_words[$][4];
int          gls_addresses[$];
int          gls_read_edges[$];

task automatic gls_log_buffer_words();
  int edge_count = 0;
  @(posedge clk iff vif.l1a_valid === 1'b1);
  @(negedge clk);
  `GLD_GLS_DATA0.set_write_log(1);
  forever begin
    int address;
    @(negedge clk);
    edge_count++;
    while (`GLD_GLS_DATA0.take_read(address)) begin
      for (int i = gls_addresses.size() - 1; i >= 0; i--) begin
        if (gls_addresses[i] != address) continue;
        gls_read_edges[i] = edge_count;
        break;
      end
    end
    while (gls_addresses.size() < `GLD_GLS_DATA0.write_log.size()) begin
      logic [127:0] word;
      int unsigned lanes[4];
      address = `GLD_GLS_DATA0.write_log[gls_addresses.size()];
      word = {`GLD_GLS_DATA1.peek(11'(address)), `GLD_GLS_DATA0.peek(11'(address))};
      for (int l = 0; l < 4; l++) lanes[l] = word[32*l+:32];
      gls_addresses.push_back(address);
      gls_words.push_back(lanes);
      gls_read_edges.push_back(-1);
      `GLD_GLS_DATA0.watch(11'(address));
    end
    while (`GLD_GLS_DATA0.take_write(address)) ;
  end
endtask

// Each SRAM error of the gate-level run must lie in a full buffer word of an event on its
// reader's uplink. A fragment's partial last word is never read, so an error there could not
// be counted.
function automatic void gls_check_sram_words();
  gls_sram_flip_t flips[$];
  gls_sram_flips(flips);
  foreach (gls_words[i]) begin
    int unsigned id;
    int uplink;
    int place = gm_ecc_buffer_place(gls_words[i], id, uplink);
    $display("gls_two_uplinks: buffer word %0d written (address %0d) is %s, read on edge %0d", i + 1,
             gls_addresses[i], place == 0 ? "in no event" : $sformatf("a %s word of L1 ID 0x%08h on uplink %0d",
             place == 1 ? "full" : "partial last", id, uplink), gls_read_edges[i]);
  end
  foreach (flips[k]) begin
    int unsigned id;
    int uplink, place;
    if (flips[k].ordinal > gls_words.size()) begin
      tb_error($sformatf("gls_two_uplinks: SRAM error %s names buffer word %0d, only %0d were written", flips[k].name,
                         flips[k].ordinal, gls_words.size()));
      continue;
    end
    place = gm_ecc_buffer_place(gls_words[flips[k].ordinal-1], id, uplink);
    if (place != 1)
      tb_error($sformatf("gls_two_uplinks: SRAM error %s lies in %s", flips[k].name,
                         place == 2 ? "a partial last word, which is never read" : "a word of no event"));
    else if (flips[k].reader >= 0 && uplink != flips[k].reader)
      tb_error($sformatf("gls_two_uplinks: SRAM error %s lies in L1 ID 0x%08h on uplink %0d, not that reader's",
                         flips[k].name, id, uplink));
  end
  $display("gls_two_uplinks: %0d SRAM errors of the gate-level run checked against %0d buffer words", flips.size(),
           gls_words.size());
endfunction
`endif

task automatic test_gls_two_uplinks();
  longint first;
  bring_up();
  set_map(32'hAAAA);
  wait_cycles(10);
  first = cycle + 10;
`ifndef GLD_TB_NETLIST
  fork
    gls_log_buffer_words();
  join_none
`endif
  foreach (GlsTriggerCycles[k]) trig.directed.push_back(first + GlsTriggerCycles[k]);
  drain();
  check_counters();
  expect_events_on(2'b11, "two uplinks");

  // Send windows, in edges after the first accept
  foreach (boards[u]) begin
    foreach (boards[u].event_ids[i]) begin
      int unsigned id = boards[u].event_ids[i];
      $display("gls_two_uplinks: L1 ID 0x%08h on uplink %0d, words from edge %0d to %0d", id, u,
               boards[u].event_first_cycle[id] - accept_cycles[accept_ids[0]],
               boards[u].event_done_cycle[id] - accept_cycles[accept_ids[0]]);
    end
    if (boards[u].events_seen != 3)
      tb_error($sformatf("%0d events on uplink %0d, expected 3", boards[u].events_seen, u));
  end
`ifndef GLD_TB_NETLIST
  gls_check_sram_words();
`endif
endtask
