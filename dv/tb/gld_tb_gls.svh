// Short test for the gate-level run

// Six events with the even map, three on each uplink. Events 0 and 1 each have the block to
// themselves, 2 and 3 are accepted two cycles apart so that both uplinks send at once, and
// 4 and 5 close the run alone. The upset and SRAM error edges of the gate-level run are timed
// against the windows that this test prints, so the trigger cycles must not move.
localparam int GlsTriggerCycles[6] = '{0, 200, 400, 402, 600, 800};

task automatic test_gls_two_uplinks();
  longint first;
  bring_up();
  set_map(32'hAAAA);
  wait_cycles(10);
  first = cycle + 10;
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
endtask
