// Scenarios of the event core unit test, included in its testbench module

function automatic logic [BcidW-1:0] bcid_of(logic [L1IdW-1:0] l1id);
  return BcidW'(l1id * 37 + 5);
endfunction

task automatic wait_edge(longint target);
  while (edge_count < target) @(negedge clk);
endtask

task automatic fire_series(logic [L1IdW-1:0] first, int number, int gap_min = 0, int gap_max = 0);
  longint alloc_edge;
  for (int i = 0; i < number; i++) begin
    fire(first + i, bcid_of(first + i), alloc_edge);
    idle($urandom_range(gap_max, gap_min));
  end
endtask

function automatic int result_count(int chip, gld_bind_result_e result);
  return m_results[chip][int'(result)];
endfunction

function automatic int index_of_release(logic [L1IdW-1:0] l1id);
  foreach (released_l1id[i]) begin
    if (released_l1id[i] == l1id) return i;
  end
  return -1;
endfunction

function automatic void expect_released_state(logic [L1IdW-1:0] l1id, int chip,
                                              gld_chip_state_e state);
  int index;
  index = index_of_release(l1id);
  if (index < 0) begin
    fail($sformatf("L1 ID %h was not released", l1id));
  end else if (released_state[index][chip] != state) begin
    fail($sformatf(
         "L1 ID %h chip %0d released %s, test expects %s",
         l1id,
         chip,
         released_state[index][chip].name(),
         state.name()
         ));
  end
endfunction

function automatic void expect_order(int first = 0);
  for (int u = 0; u < NumUplinks; u++) begin
    int last;
    last = -1;
    for (int i = first; i < released_l1id.size(); i++) begin
      if (released_uplink[i] != u) continue;
      if ((last >= 0) && ((released_l1id[i] - released_l1id[last] == 0) ||
                          ($signed(released_l1id[i] - released_l1id[last]) < 0))) begin
        fail($sformatf("uplink %0d release order %h after %h", u, released_l1id[i],
                       released_l1id[last]));
      end
      last = i;
    end
  end
endfunction

// Allocation, rejection when full, release order
task automatic scenario_alloc();
  release_permille = 0;
  fire_series(32'h100, 70);
  idle(4);
  expect_true(accepted_total == 64, $sformatf("accepted %0d of 70", accepted_total));
  expect_true(rejected_total == 6, $sformatf("rejected %0d of 70", rejected_total));
  expect_true(open_entries == 7'd64, "table not full");
  for (int i = 0; i < 70; i++) begin
    for (int c = 0; c < NumChips; c++) begin
      send(c, TagW'(32'h100 + i), bcid_of(32'h100 + i), edge_count,
           (i < 64) ? int'(BindBound) : int'(BindRejected));
    end
  end
  wait ((chip_queue[0].size() == 0) && (chip_queue[3].size() == 0));
  idle(100);
  expect_true(open_entries == 7'd64, "entries left while the uplink was stalled");
  release_permille = 300;
  drain();
  expect_true(released_l1id.size() == 64, "not every accepted trigger was released");
  for (int i = 0; i < released_l1id.size(); i++) begin
    expect_true(released_l1id[i] == 32'h100 + i, $sformatf("release %0d is %h", i, released_l1id[i]
                ));
    for (int c = 0; c < NumChips; c++) expect_released_state(32'h100 + i, c, ChipDone);
  end
  // A second pass moves the ring pointers around the wrap
  fire_series(32'h200, 100, 0, 6);
  for (int i = 0; i < 100; i++) begin
    for (int c = 0; c < NumChips; c++) send(c, TagW'(32'h200 + i), bcid_of(32'h200 + i), 0);
  end
  drain();
endtask

// Headers reaching the table at D-1, D and D+1, and after release
task automatic scenario_deadline();
  longint alloc_edge;
  longint deadline;
  cfg_epoch[0].timeout = 16'd100;
  writer_hold[0] = 1'b1;
  fire(32'h2000, bcid_of(32'h2000), alloc_edge);
  deadline = alloc_edge - 1 + 100;
  send(0, 8'h00, bcid_of(32'h2000), deadline - 1 - ApplyDelay, BindBound);
  send(1, 8'h00, bcid_of(32'h2000), deadline - ApplyDelay, BindLate);
  send(2, 8'h00, bcid_of(32'h2000), deadline + 1 - ApplyDelay, BindLate);
  wait_edge(deadline + 2);
  expect_true(writer_truncate[0], "bound writer not told to truncate after the deadline");
  expect_true(open_entries == 7'd1, "entry left while its chip was bound");
  wait (!writer_active[0]);
  writer_hold[0] = 1'b0;
  drain();
  expect_released_state(32'h2000, 0, ChipDone);
  expect_released_state(32'h2000, 1, ChipTimedOut);
  expect_released_state(32'h2000, 2, ChipTimedOut);
  expect_released_state(32'h2000, 3, ChipTimedOut);
  expect_true(m_timeouts[0] == 0 && m_timeouts[3] == 1, "timeout count");

  // After release the same headers are late
  send(3, 8'h00, bcid_of(32'h2000), edge_count + 1, BindLate);
  send(2, 8'h00, bcid_of(32'h2000), edge_count + 2, BindLate);
  drain();

  // A deadline in the cycle after the accept edge
  cfg_epoch[0].timeout = 16'd1;
  fire(32'h2001, bcid_of(32'h2001), alloc_edge);
  send(0, 8'h01, bcid_of(32'h2001), alloc_edge + 2, BindLate);
  drain();
  expect_released_state(32'h2001, 0, ChipTimedOut);
  expect_true(m_timeouts[0] == 1 && m_timeouts[3] == 2, "timeout count after a timeout of 1");

  // Sweep the arrival around the deadline on a busy table
  cfg_epoch[0].timeout = 16'd40;
  release_permille = 500;
  for (int i = 0; i < 40; i++) begin
    logic [L1IdW-1:0] l1id;
    l1id = 32'h2100 + i;
    fire(l1id, bcid_of(l1id), alloc_edge);
    deadline = alloc_edge - 1 + 40;
    for (int c = 0; c < NumChips; c++) begin
      longint apply_edge;
      apply_edge = deadline - 2 + ((i + c) % 4);
      send(c, l1id[TagW-1:0], bcid_of(l1id), apply_edge - ApplyDelay,
           (apply_edge < deadline) ? int'(BindBound) : int'(BindLate));
    end
    idle(12);
  end
  drain();
endtask

// Requests meeting on one entry and chip in one cycle
task automatic scenario_merge();
  longint alloc_edge;
  longint first_alloc;
  longint deadline;
  longint apply_edge;
  cfg_epoch[0].timeout = 16'd1000;

  // Bind meets quarantine: dropped while quarantined
  fire(32'h3000, bcid_of(32'h3000), alloc_edge);
  apply_edge = alloc_edge + 20;
  send(1, 8'h00, bcid_of(32'h3000), apply_edge - ApplyDelay, BindQuarantined);
  send(0, 8'h00, bcid_of(32'h3000), apply_edge - 5, BindBound);
  wait_edge(apply_edge - 1);
  force_quarantine[1] <= 1'b1;
  idle(30);
  for (int c = 2; c < NumChips; c++) send(c, 8'h00, bcid_of(32'h3000), 0, BindBound);
  drain();
  expect_released_state(32'h3000, 1, ChipQuarantined);
  expect_released_state(32'h3000, 0, ChipDone);

  // Released by software after the force is gone, then rejoined by its next header
  force_quarantine[1] <= 1'b0;
  idle(20);
  expect_true(health[1] == HealthQuarantined, "chip left quarantine without a release");
  release_request[1] <= 1'b1;
  @(negedge clk);
  release_request[1] <= 1'b0;
  idle(3);
  expect_true(health[1] == HealthResyncing, "release did not start the resync");
  fire(32'h3001, bcid_of(32'h3001), alloc_edge);
  for (int c = 0; c < NumChips; c++) begin
    send(c, 8'h01, bcid_of(32'h3001), 0, (c == 1) ? int'(BindQuarantined) : int'(BindBound));
  end
  drain();
  expect_true(health[1] == HealthNormal, "chip did not rejoin");
  fire(32'h3002, bcid_of(32'h3002), alloc_edge);
  for (int c = 0; c < NumChips; c++) send(c, 8'h02, bcid_of(32'h3002), 0, BindBound);
  drain();

  // Skip meets deadline: the deadline wins, a skip without it stays a skip
  cfg_epoch[0].timeout = 16'd100;
  fire(32'h3010, bcid_of(32'h3010), first_alloc);
  deadline = first_alloc - 1 + 100;
  fire(32'h3011, bcid_of(32'h3011), alloc_edge);
  fire(32'h3012, bcid_of(32'h3012), alloc_edge);
  send(2, 8'h11, bcid_of(32'h3011), deadline - ApplyDelay, BindBound);
  send(3, 8'h12, bcid_of(32'h3012), first_alloc + 30, BindBound);
  for (int c = 0; c < 2; c++) begin
    for (int i = 0; i < 3; i++) send(c, TagW'(8'h10 + i), bcid_of(32'h3010 + i), 0, BindBound);
  end
  send(2, 8'h12, bcid_of(32'h3012), deadline - 2, BindBound);
  drain();
  expect_released_state(32'h3010, 2, ChipTimedOut);
  expect_released_state(32'h3010, 3, ChipSkipped);
  expect_released_state(32'h3011, 3, ChipSkipped);
  expect_released_state(32'h3011, 2, ChipDone);

  // Quarantine meets deadline: timed out and counted
  fire(32'h3020, bcid_of(32'h3020), alloc_edge);
  deadline = alloc_edge - 1 + 100;
  for (int c = 0; c < 3; c++) send(c, 8'h20, bcid_of(32'h3020), 0, BindBound);
  wait_edge(deadline - 1);
  force_quarantine[3] <= 1'b1;
  idle(5);
  force_quarantine[3] <= 1'b0;
  drain();
  expect_released_state(32'h3020, 3, ChipTimedOut);
endtask

// Truncation of a bound fragment on deadline and quarantine
task automatic scenario_truncate();
  longint alloc_edge;
  longint deadline;
  cfg_epoch[0].timeout = 16'd200;
  writer_hold[0] = 1'b1;
  fire(32'h4000, bcid_of(32'h4000), alloc_edge);
  deadline = alloc_edge - 1 + 200;
  for (int c = 0; c < NumChips; c++) send(c, 8'h00, bcid_of(32'h4000), 0, BindBound);
  wait_edge(deadline - 2);
  expect_true(writer_active[0] && !writer_truncate[0], "writer should still be filling");
  expect_true(!release_valid, "entry offered with a bound chip");
  wait_edge(deadline + 1);
  expect_true(writer_truncate[0], "no truncation at the deadline");
  drain();
  expect_released_state(32'h4000, 0, ChipDone);
  writer_hold[0] = 1'b0;

  // Quarantine while bound
  writer_hold[1] = 1'b1;
  fire(32'h4001, bcid_of(32'h4001), alloc_edge);
  for (int c = 0; c < NumChips; c++) send(c, 8'h01, bcid_of(32'h4001), 0, BindBound);
  fire(32'h4002, bcid_of(32'h4002), alloc_edge);
  wait (writer_active[1]);
  idle(20);
  expect_true(!release_valid, "entry offered with a bound chip");
  force_quarantine[1] <= 1'b1;
  idle(2);
  expect_true(writer_truncate[1], "no truncation on quarantine");
  for (int c = 0; c < NumChips; c++) begin
    send(c, 8'h02, bcid_of(32'h4002), 0, (c == 1) ? int'(BindQuarantined) : int'(BindBound));
  end
  drain();
  expect_released_state(32'h4001, 1, ChipDone);
  expect_released_state(32'h4002, 1, ChipQuarantined);
  writer_hold[1] = 1'b0;
  force_quarantine[1] <= 1'b0;
  idle(5);
endtask

// Tag wrap with 64 triggers outstanding, also across the L1 ID wrap
task automatic scenario_wrap();
  logic [L1IdW-1:0] starts[3] = '{32'h0000_00E0, 32'hFFFF_FFE0, 32'h0001_FFC8};
  cfg_epoch[0].timeout = 16'd3000;
  for (int c = 0; c < NumChips; c++) auto_chip[c] = 1'b1;
  auto_latency_min = 200;
  auto_latency_max = 400;
  foreach (starts[s]) begin
    int first;
    first = released_l1id.size();
    release_permille = 0;
    fire_series(starts[s], 64);
    idle(20);
    expect_true(open_entries == 7'd64, "64 entries should be outstanding");
    release_permille = 800;
    drain();
    expect_order(first);
    // With the table empty, a header from before the L1 ID wrap is older than the head
    send(0, 8'hF0, bcid_of(32'hFFFF_FFF0), 0, (s == 1) ? int'(BindLate) : int'(NoExpect));
    drain();
  end
  for (int c = 0; c < NumChips; c++) begin
    expect_true(result_count(c, BindBound) == 3 * 64, $sformatf(
                "chip %0d bound %0d of %0d", c, result_count(c, BindBound), 3 * 64));
  end
endtask

// Several hundred rejected triggers, then recovery with no good chip misclassified
task automatic scenario_rejected();
  cfg_now = CfgReset;
  m_health_full = 1'b1;
  cfg_epoch[0].timeout = 16'd2000;
  for (int c = 0; c < NumChips; c++) auto_chip[c] = 1'b1;
  auto_latency_min = 6;
  auto_latency_max = 20;
  release_permille = 0;
  fire_series(32'd1000, 64 + 300, 8, 12);
  idle(50);
  expect_true(rejected_total == 300, $sformatf("rejected %0d of 300", rejected_total));
  release_permille = 1000;
  fire_series(32'd1364, 300, 8, 12);
  drain();
  for (int c = 0; c < NumChips; c++) begin
    expect_true(result_count(c, BindRejected) == 300, $sformatf(
                "chip %0d unmatched %0d", c, result_count(c, BindRejected)));
    expect_true(result_count(c, BindBound) == 364, $sformatf(
                "chip %0d bound %0d", c, result_count(c, BindBound)));
    expect_true(result_count(c, BindLate) + result_count(c, BindDuplicate) + result_count(
                c, BindDesync) + result_count(c, BindSlip) + result_count(c, BindQuarantined) == 0,
                "good chip misclassified");
    expect_true(health[c] == HealthNormal, "good chip left the normal state");
  end
  expect_order();
endtask

// Late, duplicate, unmatched, desync, slip and skip
task automatic scenario_classify();
  longint alloc_edge;
  cfg_epoch[0].timeout = 16'd1000;

  // Duplicate and desync, then the right header binds
  fire(32'h5000, bcid_of(32'h5000), alloc_edge);
  fire(32'h5001, bcid_of(32'h5001), alloc_edge);
  send(0, 8'h00, bcid_of(32'h5000), 0, BindBound);
  send(0, 8'h00, bcid_of(32'h5000), 0, BindDuplicate);
  send(1, 8'h00, 12'hABC, 0, BindDesync);
  send(1, 8'h00, bcid_of(32'h5000), 0, BindBound);
  send(2, 8'h01, bcid_of(32'h5001), 0, BindBound);
  send(2, 8'h00, bcid_of(32'h5000), 0, BindDuplicate);
  send(3, 8'h00, bcid_of(32'h5000), 0, BindBound);
  for (int c = 0; c < 2; c++) send(c, 8'h01, bcid_of(32'h5001), 0, BindBound);
  send(3, 8'h01, bcid_of(32'h5001), 0, BindBound);
  drain();
  expect_released_state(32'h5000, 2, ChipSkipped);

  // Late after release, unmatched for a rejected trigger
  send(0, 8'h00, bcid_of(32'h5000), 0, BindLate);
  release_permille = 0;
  fire_series(32'h5100, 65);
  for (int c = 0; c < NumChips; c++) begin
    send(c, 8'h40, bcid_of(32'h5140), 0, BindRejected);
    for (int i = 0; i < 64; i++) send(c, TagW'(i), bcid_of(32'h5100 + i), 0, BindBound);
  end
  idle(400);
  drain();

  // The matched entry leaves after the compare and its slot is taken by a new trigger
  for (int delay = 1; delay <= 2; delay++) begin
    longint grant_edge;
    logic [L1IdW-1:0] base;
    base = 32'h5400 + 32'h100 * delay;
    release_permille = 0;
    fire_series(base, 64);
    for (int c = 0; c < NumChips; c++) begin
      for (int i = 0; i < 64; i++) send(c, TagW'(base + i), bcid_of(base + i), 0, BindBound);
    end
    idle(500);
    expect_true(open_entries == 7'd64 && release_valid, "full table with a complete head");
    grant_edge = edge_count + 10;
    send(1, TagW'(base), bcid_of(base), grant_edge, BindLate);
    release_at = grant_edge + delay;
    wait_edge(grant_edge + delay - 1);
    fire(base + 64, bcid_of(base), alloc_edge);
    expect_true(alloc_edge == grant_edge + delay + 1, "trigger not taken right after release");
    for (int c = 0; c < NumChips; c++) send(c, TagW'(base + 64), bcid_of(base), 0, BindBound);
    release_at = -1;
    drain();
  end

  // Slip check against a trigger allocated while the header is in the matcher
  begin
    longint grant_edge;
    fire(32'h5700, bcid_of(32'h5700), alloc_edge);
    for (int c = 1; c < NumChips; c++) send(c, 8'h00, bcid_of(32'h5700), 0, BindBound);
    idle(50);
    grant_edge = edge_count + 10;
    send(0, 8'h00, bcid_of(32'h5701), grant_edge, BindSlip);
    wait_edge(grant_edge);
    fire(32'h5701, bcid_of(32'h5701), alloc_edge);
    expect_true(alloc_edge == grant_edge + 2, "trigger not taken in the compare cycle");
    for (int c = 1; c < NumChips; c++) send(c, 8'h01, bcid_of(32'h5701), 0, BindBound);
    drain();
    fire(32'h5702, bcid_of(32'h5702), alloc_edge);
    for (int c = 0; c < NumChips; c++) begin
      send(c, 8'h02, bcid_of(32'h5702), 0, (c == 0) ? int'(BindQuarantined) : int'(BindBound));
    end
    drain();
    expect_true(health[0] == HealthNormal, "chip did not rejoin after the slip");
  end

  // A chip that misses a trigger slips, is quarantined, resyncs and rejoins
  fire(32'h5200, bcid_of(32'h5200), alloc_edge);
  fire(32'h5201, bcid_of(32'h5201), alloc_edge);
  fire(32'h5202, bcid_of(32'h5202), alloc_edge);
  for (int c = 0; c < NumChips; c++) begin
    if (c == 2) begin
      // The chip's count lags one behind after the missed trigger
      send(c, 8'h00, bcid_of(32'h5201), 0, BindSlip);
      send(c, 8'h01, bcid_of(32'h5202), 0, BindQuarantined);
    end else begin
      for (int i = 0; i < 3; i++) send(c, TagW'(i), bcid_of(32'h5200 + i), 0, BindBound);
    end
  end
  drain();
  expect_released_state(32'h5200, 2, ChipQuarantined);
  expect_released_state(32'h5201, 2, ChipQuarantined);
  // The header queued behind the slipped one was presented before the resync request, so
  // the chip rejoins only with its next one, which its own entry still drops
  expect_true(health[2] == HealthResyncing,
              "slipped chip rejoined with a header from before the request");
  fire(32'h5203, bcid_of(32'h5203), alloc_edge);
  for (int c = 0; c < NumChips; c++) begin
    send(c, (c == 2) ? 8'h02 : 8'h03, bcid_of(32'h5203), 0,
         (c == 2) ? int'(BindQuarantined) : int'(BindBound));
  end
  drain();
  expect_true(health[2] == HealthNormal, "slipped chip did not rejoin");
  fire(32'h5204, bcid_of(32'h5204), alloc_edge);
  for (int c = 0; c < NumChips; c++)
    send(c, (c == 2) ? 8'h03 : 8'h04, bcid_of(32'h5204), 0, BindBound);
  drain();

  // Skip marking: a silent fragment is skipped by the next bind
  fire_series(32'h5300, 4);
  for (int c = 0; c < NumChips; c++) begin
    for (int i = 0; i < 4; i++) begin
      if (!((c == 3) && (i < 2))) begin
        send(c, (c == 2) ? TagW'(i - 1) : TagW'(i), bcid_of(32'h5300 + i), 0, BindBound);
      end
    end
  end
  drain();
  expect_released_state(32'h5300, 3, ChipSkipped);
  expect_released_state(32'h5301, 3, ChipSkipped);
endtask

// Epoch commit at allocation and at once with the table empty
task automatic scenario_epoch();
  longint alloc_edge;
  cfg_epoch[0].timeout = 16'd500;
  cfg_epoch[1].timeout = 16'd60;
  @(negedge clk);
  commit_request <= 1'b1;
  @(negedge clk);
  commit_request <= 1'b0;
  @(negedge clk);
  expect_true(epoch == 1'b1, "commit with the table empty was not taken at once");
  fire(32'h6000, bcid_of(32'h6000), alloc_edge);
  for (int c = 0; c < 3; c++) send(c, 8'h00, bcid_of(32'h6000), 0, BindBound);
  drain();
  expect_released_state(32'h6000, 3, ChipTimedOut);

  // Commit with entries open: taken by the next trigger
  release_permille = 0;
  fire(32'h6001, bcid_of(32'h6001), alloc_edge);
  @(negedge clk);
  commit_request <= 1'b1;
  @(negedge clk);
  commit_request <= 1'b0;
  idle(10);
  expect_true(epoch == 1'b1, "commit taken with no allocation");
  fire(32'h6002, bcid_of(32'h6002), alloc_edge);
  expect_true(epoch == 1'b0, "commit not taken by the next allocation");
  expect_true(old_epoch_open, "old epoch entry not seen");
  for (int c = 0; c < NumChips; c++) begin
    send(c, 8'h01, bcid_of(32'h6001), 0, BindBound);
    send(c, 8'h02, bcid_of(32'h6002), 0, BindBound);
  end
  idle(100);
  release_permille = 1000;
  drain();
  expect_true(!old_epoch_open, "old epoch still open after the drain");

  // Commit pending while the table empties
  release_permille = 0;
  fire(32'h6003, bcid_of(32'h6003), alloc_edge);
  for (int c = 0; c < NumChips; c++) send(c, 8'h03, bcid_of(32'h6003), 0, BindBound);
  idle(50);
  commit_request <= 1'b1;
  @(negedge clk);
  commit_request <= 1'b0;
  idle(10);
  expect_true(epoch == 1'b0, "commit taken with an entry open");
  release_permille = 1000;
  drain();
  expect_true(epoch == 1'b1, "commit not taken once the table emptied");
endtask

// Deadlines hold across a release stall longer than the time counter
task automatic scenario_stall();
  longint alloc_edge;
  longint deadline;
  cfg_epoch[0].timeout = 16'd2000;
  release_permille = 0;
  fire_series(32'h7000, 8, 0, 3);
  for (int c = 0; c < 3; c++) begin
    for (int i = 0; i < 8; i++) send(c, TagW'(i), bcid_of(32'h7000 + i), 0, BindBound);
  end
  idle(70000);
  for (int i = 0; i < 8; i++) send(3, TagW'(i), bcid_of(32'h7000 + i), 0, BindLate);
  idle(200);
  expect_true(open_entries == 7'd8, "entries left during the stall");

  // An entry with the longest timeout, bound on the last cycle before its deadline
  cfg_epoch[0].timeout = 16'd65535;
  fire(32'h7008, bcid_of(32'h7008), alloc_edge);
  deadline = alloc_edge - 1 + 65535;
  send(0, 8'h08, bcid_of(32'h7008), deadline - 1 - ApplyDelay, BindBound);
  send(1, 8'h08, bcid_of(32'h7008), deadline - ApplyDelay, BindLate);
  wait_edge(deadline + 70000);
  send(2, 8'h08, bcid_of(32'h7008), 0, BindLate);
  idle(100);
  expect_true(open_entries == 7'd9, "entries left during the stall");
  release_permille = 1000;
  drain();
  expect_order();
endtask

// Random traffic with faulty chips, uplink stalls, quarantines and commits
task automatic scenario_random();
  int triggers;
  bit two_uplinks;
  longint alloc_edge;
  logic [L1IdW-1:0] l1id;
  if (!$value$plusargs("triggers=%d", triggers)) triggers = 3000;
  // With both uplinks the map changes at commits and each uplink stalls on its own
  two_uplinks = $test$plusargs("two_uplinks");
  l1id = $urandom();
  cfg_epoch[0].timeout = 16'($urandom_range(2000, 300));
  cfg_epoch[1].timeout = 16'($urandom_range(2000, 300));
  for (int c = 0; c < NumChips; c++) auto_chip[c] = 1'b1;
  auto_latency_min = 6;
  auto_latency_max = 40;
  auto_miss_permille[1] = 2;
  auto_dup_permille[2] = 10;
  auto_bcid_permille[2] = 5;
  writer_time_max = 30;
  release_permille = 700;
  if (two_uplinks) begin
    set_map(16'hAAAA);
    second_permille = 700;
  end
  for (int n = 0; n < triggers; n++) begin
    int dice;
    fire(l1id, bcid_of(l1id) ^ BcidW'($urandom_range(3, 0)), alloc_edge);
    l1id++;
    idle($urandom_range(60, 0));
    dice = $urandom_range(999, 0);
    if (dice < 4) begin
      stall_until = edge_count + $urandom_range(6000, 500);
    end else if (dice < 6) begin
      // A chip falls behind by more than the deadline
      auto_last_grant[0] = edge_count + 2100;
    end else if (dice < 9) begin
      auto_chip[3] = !auto_chip[3];
    end else if (dice < 10) begin
      force_quarantine[3] <= 1'b1;
      idle($urandom_range(200, 1));
      force_quarantine[3] <= 1'b0;
      idle($urandom_range(50, 1));
      release_request[3] <= 1'b1;
      @(negedge clk);
      release_request[3] <= 1'b0;
    end else if ((dice < 14) && !old_epoch_open && !m_commit_pending) begin
      cfg_epoch[!epoch].timeout = 16'($urandom_range(2000, 100));
      if (two_uplinks) cfg_epoch[!epoch].uplink_map = UplinkMapW'($urandom());
      commit_request <= 1'b1;
      @(negedge clk);
      commit_request <= 1'b0;
    end else if (two_uplinks && (dice < 18)) begin
      second_stall_until = edge_count + $urandom_range(6000, 500);
    end
  end
  auto_chip[3] = 1'b1;
  drain();
  expect_order();
  expect_true(released_l1id.size() == accepted_total, "releases differ from the accepts");
  $display("released on uplink 0: %0d, uplink 1: %0d", released_on(0), released_on(1));
  for (int c = 0; c < NumChips; c++) begin
    $display(
        "chip %0d: bound %0d late %0d duplicate %0d unmatched %0d desync %0d slip %0d quarantined %0d timeouts %0d",
        c, result_count(c, BindBound), result_count(c, BindLate), result_count(c, BindDuplicate),
        result_count(c, BindRejected), result_count(c, BindDesync), result_count(c, BindSlip),
        result_count(c, BindQuarantined), m_timeouts[c]);
  end
endtask

// Health monitor: error window, lock loss limit, force and release, rejoin
task automatic scenario_health();
  longint alloc_edge;
  cfg_now.health_errors = 4'd3;
  cfg_now.health_window = 16'd100;
  cfg_now.lock_loss_limit = 16'd50;
  m_health_full = 1'b1;
  cfg_epoch[0].timeout = 16'd2000;

  // One error makes a chip suspect, two quiet windows make it normal
  @(negedge clk);
  link_status[0].bit_error <= 1'b1;
  @(negedge clk);
  link_status[0].bit_error <= 1'b0;
  idle(3);
  expect_true(health[0] == HealthSuspect, "one error did not make the chip suspect");
  idle(250);
  expect_true(health[0] == HealthNormal, "quiet chip stayed suspect");

  // Three errors in one window quarantine the chip, which resyncs and rejoins
  link_status[1].bit_error <= 1'b1;
  @(negedge clk);
  link_status[1].bit_error <= 1'b0;
  crc_error[1] <= 1'b1;
  idle(10);
  crc_error[1] <= 1'b0;
  idle(5);
  expect_true(health[1] == HealthResyncing, "errors did not quarantine the chip");
  fire_series(32'h8000, 3, 2, 2);
  send(1, 8'h77, bcid_of(32'h8001), 0, BindQuarantined);
  for (int c = 0; c < NumChips; c++) begin
    if (c != 1) for (int i = 0; i < 3; i++) send(c, TagW'(i), bcid_of(32'h8000 + i), 0, BindBound);
  end
  drain();
  expect_true(health[1] == HealthNormal, "chip did not rejoin");
  fire(32'h8003, bcid_of(32'h8003), alloc_edge);
  for (int c = 0; c < NumChips; c++) begin
    send(c, (c == 1) ? 8'h79 : 8'h03, bcid_of(32'h8003), 0, BindBound);
  end
  drain();

  // A rejoin header matching two recent triggers by BCID is not taken
  fire(32'h8004, 12'h123, alloc_edge);
  fire(32'h8005, 12'h123, alloc_edge);
  force_quarantine[0] <= 1'b1;
  idle(3);
  force_quarantine[0] <= 1'b0;
  release_request[0]  <= 1'b1;
  @(negedge clk);
  release_request[0] <= 1'b0;
  for (int c = 1; c < NumChips; c++) begin
    send(c, (c == 1) ? 8'h7A : 8'h04, 12'h123, 0, BindBound);
    send(c, (c == 1) ? 8'h7B : 8'h05, 12'h123, 0, BindBound);
  end
  send(0, 8'h05, 12'h123, edge_count + 5, BindQuarantined);
  drain();
  expect_true(health[0] == HealthResyncing, "ambiguous rejoin was taken");
  fire(32'h8006, bcid_of(32'h8006), alloc_edge);
  for (int c = 0; c < NumChips; c++) begin
    send(c, (c == 1) ? 8'h7C : 8'h06, bcid_of(32'h8006), 0,
         (c == 0) ? int'(BindQuarantined) : int'(BindBound));
  end
  drain();
  expect_true(health[0] == HealthNormal, "chip did not rejoin");

  // Desync and duplicate headers are health errors
  fire(32'h8007, bcid_of(32'h8007), alloc_edge);
  send(2, 8'h07, 12'hFFF, 0, BindDesync);
  send(2, 8'h07, bcid_of(32'h8007), 0, BindBound);
  send(2, 8'h07, bcid_of(32'h8007), 0, BindDuplicate);
  send(2, 8'h07, bcid_of(32'h8007), 0, BindDuplicate);
  for (int c = 0; c < NumChips; c++) begin
    if (c != 2) send(c, (c == 1) ? 8'h7D : 8'h07, bcid_of(32'h8007), 0, BindBound);
  end
  drain();
  expect_true(health[2] != HealthNormal, "desync and duplicates left the chip normal");

  // A lock loss lasting the limit quarantines the chip
  @(negedge clk);
  link_status[3] <= '{locked: 1'b0, lock_lost: 1'b1, bit_error: 1'b0};
  @(negedge clk);
  link_status[3].lock_lost <= 1'b0;
  idle(30);
  expect_true(health[3] == HealthSuspect, "lock loss not counted as an error");
  idle(30);
  expect_true(health[3] == HealthResyncing, "long lock loss did not quarantine the chip");
  link_status[3].locked <= 1'b1;

  // A chip held in reset is not quarantined for its lock loss
  @(negedge clk);
  link_status[0] <= '{locked: 1'b0, lock_lost: 1'b1, bit_error: 1'b0};
  @(negedge clk);
  link_status[0].lock_lost <= 1'b0;
  chip_reset[0] <= 1'b1;
  idle(120);
  expect_true(!((health[0] == HealthQuarantined) || (health[0] == HealthResyncing)),
              "chip in reset quarantined for its lock loss");
  chip_reset[0] <= 1'b0;
  link_status[0].locked <= 1'b1;
  idle(300);
  drain();
endtask

// Release counts and checks per uplink
function automatic int released_on(int uplink, int first = 0);
  int number;
  number = 0;
  for (int i = first; i < released_l1id.size(); i++) begin
    if (released_uplink[i] == uplink) number++;
  end
  return number;
endfunction

function automatic void set_map(logic [UplinkMapW-1:0] map);
  for (int e = 0; e < 2; e++) cfg_epoch[e].uplink_map = map;
endfunction

// Every accepted trigger from the given one on is released once, on the uplink that the map
// names for its L1 ID, and no other entry is released from the given release on
function automatic void expect_uplinks(logic [UplinkMapW-1:0] map, int first_accept,
                                       int first_release);
  int accepted;
  accepted = accepted_l1id.size() - first_accept;
  if (released_l1id.size() - first_release != accepted) begin
    fail($sformatf("%0d releases for %0d accepted triggers", released_l1id.size() - first_release,
                   accepted));
  end
  for (int a = first_accept; a < accepted_l1id.size(); a++) begin
    int found;
    int uplink;
    found = 0;
    uplink = -1;
    for (int r = first_release; r < released_l1id.size(); r++) begin
      if (released_l1id[r] == accepted_l1id[a]) begin
        found++;
        uplink = released_uplink[r];
      end
    end
    if (found != 1) begin
      fail($sformatf("L1 ID %h released %0d times", accepted_l1id[a], found));
    end else if (uplink != int'(map[accepted_l1id[a][3:0]])) begin
      fail($sformatf("L1 ID %h released on uplink %0d, map %h", accepted_l1id[a], uplink, map));
    end
  end
endfunction

// Release order on two uplinks, and one uplink going on while the other is stalled
task automatic scenario_uplinks();
  logic [UplinkMapW-1:0] maps[4] = '{16'hAAAA, 16'h0001, 16'hFFFF, 16'h8888};
  int first_accept;
  int first_release;
  cfg_epoch[0].timeout = 16'd2000;
  cfg_epoch[1].timeout = 16'd2000;
  for (int c = 0; c < NumChips; c++) auto_chip[c] = 1'b1;
  auto_latency_min = 6;
  auto_latency_max = 40;
  writer_time_max = 20;

  foreach (maps[m]) begin
    set_map(maps[m]);
    first_accept = accepted_l1id.size();
    first_release = released_l1id.size();
    release_permille = 400;
    second_permille = 400;
    fire_series(32'h9000 + 32'h1000 * m, 300, 0, 30);
    drain();
    expect_order(first_release);
    expect_uplinks(maps[m], first_accept, first_release);
  end

  // Uplink 0 stalled: uplink 1 releases all of its events, and every slot stays allocated
  // behind the oldest event of uplink 0
  set_map(16'hAAAA);
  first_accept = accepted_l1id.size();
  first_release = released_l1id.size();
  release_permille = 0;
  second_permille = 1000;
  fire_series(32'h9800, 40, 8, 12);
  idle(300);
  expect_true(released_on(1, first_release) == 20, $sformatf(
              "uplink 1 released %0d of 20 while uplink 0 was stalled",
              released_on(1, first_release)));
  expect_true(released_on(0, first_release) == 0, "uplink 0 released while stalled");
  expect_true(open_entries == 7'd40, "slots freed ahead of the oldest unreleased entry");
  expect_true(release_valid[0] && !release_valid[1], "uplink 0 not offered its oldest event");

  // Uplink 1 stalled the other way round
  release_permille = 1000;
  second_permille = 0;
  idle(100);
  expect_true(released_on(0, first_release) == 20, "uplink 0 did not catch up");
  expect_true(open_entries == 7'd0, "slots held with every entry released");
  fire_series(32'h9829, 21, 8, 12);
  idle(300);
  expect_true(released_on(0, first_release) == 30, "uplink 0 held back by uplink 1");
  expect_true(open_entries == 7'd21, "slots freed ahead of the oldest unreleased entry");
  drain();
  expect_order(first_release);
  expect_uplinks(16'hAAAA, first_accept, first_release);
endtask

// A fragment for an entry released on one uplink while the other lags is late, as if the slot
// were free, and one for the lagging entry still binds
task automatic scenario_released();
  longint alloc_edge;
  longint grant_edge;
  logic [L1IdW-1:0] base;
  set_map(16'hAAAA);
  cfg_epoch[0].timeout = 16'd2000;
  cfg_epoch[1].timeout = 16'd60;

  // Entry 1000 waits for chip 3 on the stalled uplink 0, entry 1001 of the next epoch times
  // chip 3 out and leaves on uplink 1
  release_permille = 0;
  second_permille = 1000;
  fire(32'd1000, bcid_of(32'd1000), alloc_edge);
  commit_request <= 1'b1;
  @(negedge clk);
  commit_request <= 1'b0;
  fire(32'd1001, bcid_of(32'd1001), alloc_edge);
  for (int c = 0; c < 3; c++) begin
    send(c, TagW'(32'd1000), bcid_of(32'd1000), 0, BindBound);
    send(c, TagW'(32'd1001), bcid_of(32'd1001), 0, BindBound);
  end
  idle(100);
  expect_released_state(32'd1001, 3, ChipTimedOut);
  expect_true(released_on(1) == 1 && released_on(0) == 0, "entry 1001 not released on uplink 1");
  expect_true(open_entries == 7'd2, "slot of entry 1001 freed ahead of entry 1000");
  send(0, TagW'(32'd1001), bcid_of(32'd1001), 0, BindLate);
  send(3, TagW'(32'd1001), bcid_of(32'd1001), 0, BindLate);
  send(1, TagW'(32'd1000), bcid_of(32'd1000), 0, BindDuplicate);
  send(3, TagW'(32'd1000), bcid_of(32'd1000), 0, BindBound);
  idle(60);
  release_permille = 1000;
  drain();
  expect_released_state(32'd1000, 3, ChipDone);
  expect_true(result_count(0, BindLate) == 1 && result_count(3, BindLate) == 1, "late count");

  // Entry base + 1 released on uplink 1 around a header's match. A release before the edge
  // that applies the header makes it late, one on that edge leaves it a duplicate.
  cfg_epoch[0].timeout = 16'd2000;
  cfg_epoch[1].timeout = 16'd2000;
  for (int delay = 0; delay <= ApplyDelay; delay++) begin
    base = 32'hA100 + 32'h10 * delay;
    release_permille = 0;
    second_permille = 0;
    fire_series(base, 2);
    for (int c = 0; c < NumChips; c++) begin
      for (int i = 0; i < 2; i++) send(c, TagW'(base + i), bcid_of(base + i), 0, BindBound);
    end
    idle(100);
    expect_true(release_valid == 2'b11, "both entries should be offered");
    grant_edge = edge_count + 10;
    send(2, TagW'(base + 1), bcid_of(base + 1), grant_edge,
         (delay < ApplyDelay) ? int'(BindLate) : int'(BindDuplicate));
    second_release_at = grant_edge + delay;
    wait_edge(grant_edge + 20);
    second_release_at = -1;
    expect_true(released_on(1) == delay + 2, "entry not released at the given edge");
    drain();
  end
endtask

// Tag wrap with 64 entries outstanding over both uplinks, also across the L1 ID wrap
task automatic scenario_wrap_uplinks();
  logic [L1IdW-1:0] starts[3] = '{32'h0000_00E0, 32'hFFFF_FFE0, 32'h0001_FFC9};
  set_map(16'hAAAA);
  cfg_epoch[0].timeout = 16'd3000;
  cfg_epoch[1].timeout = 16'd3000;
  for (int c = 0; c < NumChips; c++) auto_chip[c] = 1'b1;
  auto_latency_min = 200;
  auto_latency_max = 400;
  foreach (starts[s]) begin
    int first_accept;
    int first_release;
    int first_uplink;
    first_accept = accepted_l1id.size();
    first_release = released_l1id.size();
    first_uplink = int'(cfg_epoch[0].uplink_map[starts[s][3:0]]);
    release_permille = 0;
    second_permille = 0;
    fire_series(starts[s], 64);
    idle(20);
    expect_true(open_entries == 7'd64, "64 entries should be outstanding");

    // The uplink without the oldest entry goes first and frees no slot
    if (first_uplink == 0) second_permille = 800;
    else release_permille = 800;
    // The writers take each chip's 64 fragments one after another
    idle(2000);
    expect_true(released_on(1 - first_uplink, first_release) == 32, $sformatf(
                "uplink %0d released %0d of 32", 1 - first_uplink,
                released_on(1 - first_uplink, first_release)));
    expect_true(open_entries == 7'd64, "slot freed ahead of the oldest entry");
    drain();
    expect_order(first_release);
    expect_uplinks(16'hAAAA, first_accept, first_release);
  end
  for (int c = 0; c < NumChips; c++) begin
    expect_true(result_count(c, BindBound) == 3 * 64, $sformatf(
                "chip %0d bound %0d of %0d", c, result_count(c, BindBound), 3 * 64));
  end
endtask

// A stalled uplink fills the ring until triggers are rejected. Its scheduler then takes its
// events at full rate, as for a disabled uplink, and the ring frees within one pass.
task automatic scenario_drain();
  int first_release;
  int first_accept;
  int rejected_before;
  longint start;
  longint alloc_edge;
  set_map(16'hAAAA);
  cfg_epoch[0].timeout = 16'd2000;
  cfg_epoch[1].timeout = 16'd2000;
  for (int c = 0; c < NumChips; c++) auto_chip[c] = 1'b1;
  auto_latency_min = 6;
  auto_latency_max = 40;
  release_permille = 1000;
  second_permille = 0;
  fire_series(32'hB000, 100, 8, 12);
  idle(100);
  expect_true(open_entries == 7'd64, "ring not full behind the stalled uplink");
  expect_true(rejected_total > 0, "no trigger rejected");
  expect_true(released_on(1) == 0, "stalled uplink released");
  expect_true(released_on(0) == (accepted_total + 1) / 2, "uplink 0 did not release its events");

  // A commit to the reset map waits for an accept
  cfg_epoch[!epoch].uplink_map = 16'h0000;
  @(negedge clk);
  commit_request <= 1'b1;
  @(negedge clk);
  commit_request <= 1'b0;
  idle(10);
  expect_true(m_commit_pending && (epoch == 1'b0), "commit taken with the ring full");

  // Drain: one entry a cycle for the pointer, and the head frees behind it
  start = edge_count;
  second_permille = 1000;
  while ((open_entries != 0) && (edge_count < start + 200)) @(negedge clk);
  expect_true(open_entries == 0, "ring did not free");
  $display("ring of %0d entries freed in %0d cycles", Entries, edge_count - start);
  expect_true(edge_count - start <= Entries + 4, $sformatf(
              "drain took %0d cycles for %0d entries", edge_count - start, Entries));
  expect_true(released_on(1) == accepted_total / 2, "uplink 1 did not drain every event");

  // The next accept takes the commit, and uplink 0 carries every new event
  first_accept = accepted_l1id.size();
  first_release = released_l1id.size();
  rejected_before = rejected_total;
  second_permille = 0;
  fire(32'hB064, bcid_of(32'hB064), alloc_edge);
  expect_true(epoch == 1'b1, "pending commit not taken by the accept");
  fire_series(32'hB065, 99, 8, 12);
  idle(100);
  expect_true(rejected_total == rejected_before, "trigger rejected after the drain");
  drain();
  expect_order();
  expect_uplinks(16'h0000, first_accept, first_release);
endtask

// Silent chip: each event leaves at its deadline on either uplink, whatever the other does
task automatic scenario_deadline_uplinks();
  logic [UplinkMapW-1:0] maps[3] = '{16'hAAAA, 16'h0001, 16'h0001};
  int timeouts[3] = '{100, 400, 400};
  int gaps[3] = '{37, 5, 5};
  foreach (maps[m]) begin
    longint alloc_edge[$];
    logic [L1IdW-1:0] base;
    int number;
    set_map(maps[m]);
    base = 32'hC000 + 32'h100 * m;
    number = (m == 0) ? 20 : 48;
    for (int e = 0; e < 2; e++) cfg_epoch[e].timeout = 16'(timeouts[m]);
    release_permille = 1000;
    second_permille = 1000;
    // In the last pass uplink 0 is stalled, and uplink 1 still closes its events on time
    if (m == 2) release_permille = 0;
    for (int i = 0; i < number; i++) begin
      longint at;
      fire(base + i, bcid_of(base + i), at);
      alloc_edge.push_back(at);
      for (int c = 0; c < 3; c++) send(c, TagW'(base + i), bcid_of(base + i), at + 8, BindBound);
      idle(gaps[m]);
    end
    wait_edge(alloc_edge[number-1] + timeouts[m] + 20);
    for (int i = 0; i < number; i++) begin
      int index;
      int uplink;
      uplink = int'(maps[m][(base + i) & 32'hF]);
      index  = index_of_release(base + i);
      if ((m == 2) && (uplink == 0)) begin
        expect_true(index < 0, "event released on the stalled uplink");
      end else if (index < 0) begin
        fail($sformatf("L1 ID %h not released by its deadline", base + i));
      end else begin
        // The deadline edge makes chip 3 timed out, and the pointer offers the entry on the
        // next edge
        expect_true(released_edge[index] == alloc_edge[i] + timeouts[m], $sformatf(
                    "L1 ID %h on uplink %0d released on edge %0d, deadline edge %0d", base + i,
                    uplink, released_edge[index], alloc_edge[i] - 1 + timeouts[m]));
        expect_true(released_uplink[index] == uplink, "released on the wrong uplink");
        expect_released_state(base + i, 3, ChipTimedOut);
      end
    end
    drain();
  end
endtask

// Fill the table from L1 ID first, reject one more accept, and wait for a slot to free
task automatic fill_and_reject(logic [L1IdW-1:0] first);
  int rejected_before;
  rejected_before = rejected_total;
  fire_series(first, Entries + 1);
  expect_true(rejected_total == rejected_before + 1, $sformatf(
              "accept %h was not rejected", first + Entries));
endtask

task automatic wait_slot();
  while (m_count == Entries) @(negedge clk);
endtask

// A header for a rejected trigger with no entry allocated is older than the head, which is the
// L1 ID after the newest accept, rejected or not
task automatic check_rejected_head(logic [L1IdW-1:0] first);
  logic [L1IdW-1:0] rejected;
  rejected = first + Entries;
  cfg_epoch[0].timeout = 16'd200;
  fill_and_reject(first);
  drain();
  expect_true(open_entries == 7'd0, "table not empty after every entry timed out");
  for (int c = 0; c < NumChips; c++) begin
    send(c, rejected[TagW-1:0], bcid_of(rejected), 0, BindLate);
  end
  drain();
  for (int c = 0; c < NumChips; c++) begin
    expect_true((result_count(c, BindLate) == 1) && (result_count(c, BindRejected) == 0),
                $sformatf("chip %0d late %0d unmatched %0d, expected 1 and 0", c,
                          result_count(c, BindLate), result_count(c, BindRejected)));
  end
endtask

task automatic scenario_rejected_head();
  check_rejected_head(32'd0);
endtask

// Rejected L1 ID 0000FFFF, so the head moves to 00010000 with a carry into the upper half
task automatic scenario_rejected_head_carry();
  check_rejected_head(32'h0000_FFFF - Entries);
endtask

// A desync with the BCID of the accept after a rejected one is no missed accept. The slot after
// the header's entry then holds that later accept, taken before the header or while the header
// is in the matcher. A chip that misses an allocated accept still slips.
task automatic scenario_rejected_slip();
  longint alloc_edge;
  longint grant_edge;
  cfg_epoch[0].timeout = 16'd500;

  // Accept 65 takes the slot of entry 0 before the headers for 63
  fill_and_reject(32'd0);
  wait_slot();
  fire(32'd65, bcid_of(32'd65), alloc_edge);
  for (int c = 0; c < 3; c++) send(c, 8'd63, bcid_of(32'd64), 0, BindDesync);
  for (int c = 0; c < 3; c++) send(c, 8'd63, bcid_of(32'd65), edge_count + 30, BindDesync);

  // Chip 3 missed accept 65, whose next accept 66 was allocated
  wait_slot();
  fire(32'd66, bcid_of(32'd66), alloc_edge);
  send(3, 8'd65, bcid_of(32'd66), 0, BindSlip);
  expect_true(accepted_total == 66, $sformatf("accepted %0d of 66", accepted_total));
  drain();
  for (int c = 0; c < 3; c++) begin
    expect_true(!m_excluded(c) && (health[c] != HealthQuarantined) &&
                (health[c] != HealthResyncing), $sformatf(
                "chip %0d quarantined by a desync after a rejected accept", c));
    expect_true((result_count(c, BindDesync) == 2) && (result_count(c, BindSlip) == 0),
                $sformatf("chip %0d desync %0d slip %0d, expected 2 and 0", c,
                          result_count(c, BindDesync), result_count(c, BindSlip)));
  end
  expect_true(health[3] == HealthResyncing, "chip that missed an allocated accept not quarantined");

  // Accept 0x141 is allocated in the compare cycle of the header for 0x13F
  fill_and_reject(32'h100);
  wait_slot();
  grant_edge = edge_count + 10;
  send(0, 8'h3F, bcid_of(32'h141), grant_edge, BindDesync);
  wait_edge(grant_edge);
  fire(32'h141, bcid_of(32'h141), alloc_edge);
  expect_true(alloc_edge == grant_edge + 2, "trigger not taken in the compare cycle");
  drain();
  expect_true((health[0] != HealthQuarantined) && (health[0] != HealthResyncing),
              "chip 0 quarantined by a desync after a rejected accept");
  expect_true(result_count(0, BindDesync) == 3, $sformatf(
              "chip 0 desync %0d of 3", result_count(0, BindDesync)));
endtask

task automatic run_scenario(string name);
  case (name)
    "alloc": scenario_alloc();
    "deadline": scenario_deadline();
    "merge": scenario_merge();
    "truncate": scenario_truncate();
    "wrap": scenario_wrap();
    "rejected": scenario_rejected();
    "classify": scenario_classify();
    "epoch": scenario_epoch();
    "stall": scenario_stall();
    "random": scenario_random();
    "health": scenario_health();
    "uplinks": scenario_uplinks();
    "released": scenario_released();
    "wrap_uplinks": scenario_wrap_uplinks();
    "drain": scenario_drain();
    "deadline_uplinks": scenario_deadline_uplinks();
    "rejected_head": scenario_rejected_head();
    "rejected_head_carry": scenario_rejected_head_carry();
    "rejected_slip": scenario_rejected_slip();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
