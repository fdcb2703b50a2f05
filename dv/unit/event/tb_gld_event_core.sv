// Event core unit test against a transaction model of the event table
//
// The model keeps its own ring of entries and applies the rules of the
// specification on every edge: allocation, deadline, quarantine, skip, bind,
// done, release on each uplink and the freeing of slots. Each header is applied
// by the table a fixed three edges after the edge on which it was taken, and the
// model classifies it then. Every output is compared each cycle, except the
// timeout counter, whose increments may lag and are compared as totals. The
// scenario comes from +test=NAME.
module tb_gld_event_core;
  import gld_pkg::*;

  localparam int unsigned ApplyDelay = 3;
  localparam int unsigned History = 16;
  localparam int unsigned NoExpect = 99;

  // Clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n;
  longint edge_count = 0;
  longint unsigned max_cycles;
  int errors = 0;
  string test_name;
  logic [UplinkMapW-1:0] uplink_map;

  always #6.25ns clk = ~clk;

  // Design ports
  gld_cfg_t [1:0] cfg_epoch;
  gld_cfg_t cfg_now;
  logic commit_request;
  logic epoch;
  logic old_epoch_open;
  logic trigger_valid;
  gld_trigger_t trigger;
  logic [NumChips-1:0] bind_req_valid;
  logic [NumChips-1:0] bind_req_ready;
  gld_bind_req_t [NumChips-1:0] bind_req;
  logic [NumChips-1:0] bind_rsp_valid;
  gld_bind_rsp_t [NumChips-1:0] bind_rsp;
  logic [NumChips-1:0] writer_active;
  logic [NumChips-1:0][EntryW-1:0] writer_entry;
  logic [NumChips-1:0] seen_active;
  logic [NumChips-1:0][EntryW-1:0] seen_entry;
  logic [NumChips-1:0] seen_force;
  logic [NumChips-1:0] writer_truncate;
  logic done_valid;
  gld_done_t done;
  logic [NumUplinks-1:0] release_valid;
  logic [NumUplinks-1:0] release_ready;
  gld_release_t [NumUplinks-1:0] release_event;
  gld_link_status_t [NumChips-1:0] link_status;
  logic [NumChips-1:0] crc_error;
  logic [NumChips-1:0] force_quarantine;
  logic [NumChips-1:0] release_request;
  logic [NumChips-1:0] chip_reset;
  gld_health_e [NumChips-1:0] health;
  logic [NumChips-1:0] resync_req;
  logic [NumChips-1:0][ResyncCountW-1:0] resync_count;
  logic [EntryCountW-1:0] open_entries;
  logic trigger_accepted;
  logic trigger_rejected;
  gld_chip_counts_t [NumChips-1:0] counts;

  gld_event_core #(
      .trigger_t (gld_trigger_t),
      .bind_req_t(gld_bind_req_t),
      .bind_rsp_t(gld_bind_rsp_t),
      .done_t    (gld_done_t),
      .release_t (gld_release_t),
      .cfg_t     (gld_cfg_t),
      .counts_t  (gld_chip_counts_t)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_epoch       (cfg_epoch),
      .cfg_now         (cfg_now),
      .commit_request  (commit_request),
      .epoch           (epoch),
      .old_epoch_open  (old_epoch_open),
      .trigger_valid   (trigger_valid),
      .trigger         (trigger),
      .bind_req_valid  (bind_req_valid),
      .bind_req_ready  (bind_req_ready),
      .bind_req        (bind_req),
      .bind_rsp_valid  (bind_rsp_valid),
      .bind_rsp        (bind_rsp),
      .writer_active   (writer_active),
      .writer_entry    (writer_entry),
      .writer_truncate (writer_truncate),
      .done_valid      (done_valid),
      .done            (done),
      .release_valid   (release_valid),
      .release_ready   (release_ready),
      .release_event   (release_event),
      .link_status     (link_status),
      .crc_error       (crc_error),
      .force_quarantine(force_quarantine),
      .release_request (release_request),
      .chip_reset      (chip_reset),
      .health          (health),
      .resync_req      (resync_req),
      .resync_count    (resync_count),
      .open_entries    (open_entries),
      .trigger_accepted(trigger_accepted),
      .trigger_rejected(trigger_rejected),
      .counts          (counts)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  bit m_open[Entries];
  bit m_released[Entries];
  int m_uplink[Entries];
  logic [L1IdW-1:0] m_l1id[Entries];
  logic [BcidW-1:0] m_bcid[Entries];
  // A trigger was rejected between the previous allocation and this entry's
  bit m_gap[Entries];
  bit m_gap_pending;
  bit m_epoch_bit[Entries];
  longint m_deadline[Entries];
  gld_chip_state_e m_state[Entries][NumChips];
  int m_head;
  int m_tail;
  int m_count;
  // Release pointers, as the number of entries from the head that each has passed
  int m_position[NumUplinks];
  logic [L1IdW-1:0] m_newest_trigger;
  bit m_epoch;
  bit m_commit_pending;

  gld_health_e m_health[NumChips];
  bit m_hold[NumChips];
  logic [TagW-1:0] m_offset[NumChips];
  logic [ResyncCountW-1:0] m_resync_count[NumChips];
  int m_window_age[NumChips];
  int m_window_errors[NumChips];
  bit m_health_full;
  logic [TagW-1:0] m_history_low[$];
  logic [BcidW-1:0] m_history_bcid[$];

  typedef struct {
    int chip;
    logic [L1IdW-1:0] l1id;
    logic [BcidW-1:0] bcid;
    logic [TagW-1:0] tag;
    bit excluded;
    longint apply_edge;
  } pending_t;
  pending_t m_pipe[$];

  typedef struct {
    int chip;
    logic [TagW-1:0] tag;
    logic [BcidW-1:0] bcid;
    logic [ResyncCountW-1:0] resync_count;
    longint check_edge;
  } rejoin_t;
  rejoin_t m_rejoin[$];

  // Health error events waiting to reach the monitor
  typedef struct {
    longint at_edge;
    int chip;
    int amount;
  } error_t;
  error_t m_error_due[$];
  longint m_lock_start[NumChips];

  // Expected outputs after this edge
  bit x_rsp_valid[NumChips];
  gld_bind_result_e x_rsp_result[NumChips];
  int x_rsp_entry[NumChips];
  bit x_rsp_epoch[NumChips];
  bit x_resync[NumChips];
  bit x_quarantine[NumChips];

  // Totals
  int m_timeouts[NumChips];
  int d_timeouts[NumChips];
  int m_timeout_hits[NumChips];
  int m_timeout_hits_last[NumChips];
  int m_timeout_pending[NumChips];
  int m_results[NumChips][8];
  logic [L1IdW-1:0] accepted_l1id[$];
  logic [L1IdW-1:0] released_l1id[$];
  gld_chip_state_e [NumChips-1:0] released_state[$];
  int released_uplink[$];
  longint released_edge[$];
  int freed_total;
  int accepted_total;
  int rejected_total;

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [TagW-1:0] tag;
    logic [BcidW-1:0] bcid;
    longint grant_at;
    int expect_result;
  } header_t;
  header_t chip_queue[NumChips][$];
  int chip_expect[NumChips][$];
  header_t chip_sent[NumChips][$];
  bit chip_taken[NumChips];

  // Chips that answer every trigger by themselves
  bit auto_chip[NumChips];
  int auto_latency_min;
  int auto_latency_max;
  int auto_miss_permille[NumChips];
  int auto_dup_permille[NumChips];
  int auto_bcid_permille[NumChips];
  logic [TagW-1:0] auto_offset[NumChips];
  longint auto_last_grant[NumChips];

  // Writers
  int writer_queue[NumChips][$];
  int writer_time_min;
  int writer_time_max;
  int writer_left[NumChips];
  bit writer_hold[NumChips];
  bit writer_done_wait[NumChips];
  int done_rotate;
  int release_permille;
  longint release_at;
  longint stall_until;
  // The second uplink's scheduler
  int second_permille;
  longint second_stall_until;
  longint second_release_at;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic void fail(string message);
    errors++;
    $error("edge %0d: %s", edge_count, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit m_excluded(int chip);
    return (m_health[chip] == HealthQuarantined) || (m_health[chip] == HealthResyncing);
  endfunction

  function automatic bit m_complete(int e);
    for (int c = 0; c < NumChips; c++) begin
      if ((m_state[e][c] == ChipWaiting) || (m_state[e][c] == ChipBound)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The entry that pointer u offers, or -1
  function automatic int m_offer(int u);
    int e;
    if (m_position[u] >= m_count) return -1;
    e = (m_head + m_position[u]) % Entries;
    if ((m_uplink[e] != u) || m_released[e] || !m_complete(e)) return -1;
    return e;
  endfunction

  function automatic int m_unreleased();
    int number;
    number = 0;
    for (int e = 0; e < Entries; e++) begin
      if (m_open[e] && !m_released[e]) number++;
    end
    return number;
  endfunction

  function automatic logic [L1IdW-1:0] m_extend(logic [TagW-1:0] tag);
    logic [L1IdW-1:0] candidate;
    candidate = {m_newest_trigger[L1IdW-1:TagW], tag};
    if (tag > m_newest_trigger[TagW-1:0]) begin
      candidate = candidate - 32'd256;
    end
    return candidate;
  endfunction

  function automatic int m_find(logic [L1IdW-1:0] l1id);
    for (int i = 0; i < m_count; i++) begin
      int e;
      e = (m_head + i) % Entries;
      if (m_l1id[e] == l1id) return e;
    end
    return -1;
  endfunction

  // Classification in the order of the specification, on the state before the edge
  function automatic gld_bind_result_e m_classify(pending_t p, longint k, output int index);
    logic [L1IdW-1:0] head_l1id;
    gld_chip_state_e state;
    int position;
    index = m_find(p.l1id);
    if (m_excluded(p.chip) || force_quarantine[p.chip] || p.excluded) return BindQuarantined;
    if (index < 0) begin
      head_l1id = (m_count > 0) ? m_l1id[m_head] : m_newest_trigger + 1;
      return ($signed(p.l1id - head_l1id) < 0) ? BindLate : BindRejected;
    end
    // A released entry counts as gone, whether or not its slot is still held
    if (m_released[index]) return BindLate;
    state = m_state[index][p.chip];
    if (state == ChipQuarantined) return BindQuarantined;
    if ((state == ChipTimedOut) || ((state == ChipWaiting) && (m_deadline[index] <= k))) begin
      return BindLate;
    end
    if (state != ChipWaiting) return BindDuplicate;
    if (m_bcid[index] != p.bcid) begin
      // Only the entry of the next accept tells of a missed one, and a rejected accept has none
      position = (index - m_head + Entries) % Entries;
      if ((position + 1 < m_count) && !m_gap[(index+1)%Entries] &&
          (m_bcid[(index+1)%Entries] == p.bcid))
        return BindSlip;
      return BindDesync;
    end
    return BindBound;
  endfunction

  function automatic void m_reset();
    seen_active = '0;
    seen_entry  = '0;
    seen_force  = '0;
    for (int e = 0; e < Entries; e++) begin
      m_open[e] = 1'b0;
      m_released[e] = 1'b0;
      m_uplink[e] = 0;
      for (int c = 0; c < NumChips; c++) m_state[e][c] = ChipWaiting;
    end
    for (int u = 0; u < NumUplinks; u++) m_position[u] = 0;
    m_head = 0;
    m_tail = 0;
    m_count = 0;
    m_newest_trigger = '1;
    m_gap_pending = 1'b0;
    m_epoch = 1'b0;
    m_commit_pending = 1'b0;
    m_pipe.delete();
    m_rejoin.delete();
    m_history_low.delete();
    m_history_bcid.delete();
    m_error_due.delete();
    for (int c = 0; c < NumChips; c++) begin
      m_health[c] = HealthNormal;
      m_hold[c] = 1'b0;
      m_offset[c] = '0;
      m_resync_count[c] = '0;
      m_window_age[c] = 0;
      m_window_errors[c] = 0;
      m_lock_start[c] = -1;
      m_timeout_hits[c] = 0;
      m_timeout_hits_last[c] = 0;
      m_timeout_pending[c] = 0;
      x_rsp_valid[c] = 1'b0;
      x_resync[c] = 1'b0;
      x_quarantine[c] = 1'b0;
    end
  endfunction

  function automatic void m_add_error(longint at_edge, int chip, int amount);
    error_t item;
    item.at_edge = at_edge;
    item.chip = chip;
    item.amount = amount;
    m_error_due.push_back(item);
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks on the values before the edge
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    bit expect_old;

    if (open_entries !== EntryCountW'(m_count)) begin
      fail($sformatf("open_entries %0d, model %0d", open_entries, m_count));
    end
    for (int u = 0; u < NumUplinks; u++) begin
      int e;
      e = m_offer(u);
      if (release_valid[u] !== (e >= 0)) begin
        fail($sformatf("release_valid[%0d] %b, model %b", u, release_valid[u], e >= 0));
      end
      if (e >= 0) begin
        if ((release_event[u].entry != EntryW'(e)) || (release_event[u].l1id != m_l1id[e]) ||
            (release_event[u].bcid != m_bcid[e]) || (release_event[u].epoch != m_epoch_bit[e]))
        begin
          fail($sformatf(
               "uplink %0d release of entry %0d L1 ID %h, model entry %0d L1 ID %h",
               u,
               release_event[u].entry,
               release_event[u].l1id,
               e,
               m_l1id[e]
               ));
        end
        for (int c = 0; c < NumChips; c++) begin
          if (release_event[u].state[c] != m_state[e][c]) begin
            fail($sformatf(
                 "uplink %0d release state chip %0d %s, model %s",
                 u,
                 c,
                 release_event[u].state[c].name(),
                 m_state[e][c].name()
                 ));
          end
        end
      end
    end
    if (trigger_valid) begin
      if ((trigger_accepted !== (m_count < Entries)) || (trigger_rejected !== (m_count == Entries)))
      begin
        fail("trigger outcome differs from the model");
      end
    end else if (trigger_accepted || trigger_rejected) begin
      fail("trigger outcome without a trigger");
    end
    if (epoch !== m_epoch) fail($sformatf("epoch %b, model %b", epoch, m_epoch));
    expect_old = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (m_open[e] && !m_released[e] && (m_epoch_bit[e] != m_epoch)) expect_old = 1'b1;
    end
    if (old_epoch_open !== expect_old) fail("old_epoch_open differs from the model");

    for (int c = 0; c < NumChips; c++) begin
      bit expect_truncate;
      bit expect_excluded;
      // The order is a register loaded from the writer's previous cycle, and a forced
      // quarantine reaches it together with the health state
      expect_excluded = m_excluded(c) || seen_force[c];
      expect_truncate = seen_active[c] &&
          ((m_deadline[seen_entry[c]] <= edge_count - 1) || expect_excluded);
      if (writer_truncate[c] !== expect_truncate) begin
        fail($sformatf("writer_truncate[%0d] %b, model %b", c, writer_truncate[c], expect_truncate
             ));
      end
      seen_active[c] = writer_active[c];
      seen_entry[c]  = writer_entry[c];
      seen_force[c]  = force_quarantine[c];
      if (m_health_full) begin
        if (health[c] !== m_health[c]) begin
          fail($sformatf("health[%0d] %s, model %s", c, health[c].name(), m_health[c].name()));
        end
      end else if (((health[c] == HealthQuarantined) || (health[c] == HealthResyncing)) !==
                   m_excluded(
              c
          )) begin
        fail($sformatf("health[%0d] %s, model %s", c, health[c].name(), m_health[c].name()));
      end
      if (resync_req[c] !== x_resync[c]) begin
        fail($sformatf("resync_req[%0d] %b, model %b", c, resync_req[c], x_resync[c]));
      end
      if (resync_count[c] !== m_resync_count[c]) begin
        fail($sformatf("resync_count[%0d] %0d, model %0d", c, resync_count[c], m_resync_count[c]));
      end
      if (counts[c].quarantine !== x_quarantine[c]) begin
        fail($sformatf(
             "quarantine count[%0d] %b, model %b", c, counts[c].quarantine, x_quarantine[c]));
      end

      // Answers and their counters
      if (bind_rsp_valid[c] !== x_rsp_valid[c]) begin
        fail($sformatf("bind_rsp_valid[%0d] %b, model %b", c, bind_rsp_valid[c], x_rsp_valid[c]));
      end else if (x_rsp_valid[c]) begin
        if (bind_rsp[c].result != x_rsp_result[c]) begin
          fail($sformatf(
               "chip %0d answer %s, model %s", c, bind_rsp[c].result.name(), x_rsp_result[c].name()
               ));
        end else if ((x_rsp_result[c] == BindBound) &&
                     ((bind_rsp[c].entry != EntryW'(x_rsp_entry[c])) ||
                      (bind_rsp[c].epoch != x_rsp_epoch[c]))) begin
          fail($sformatf(
               "chip %0d bound to entry %0d epoch %b, model %0d epoch %b",
               c,
               bind_rsp[c].entry,
               bind_rsp[c].epoch,
               x_rsp_entry[c],
               x_rsp_epoch[c]
               ));
        end
      end
      if ((counts[c].fragment_late !== (x_rsp_valid[c] && (x_rsp_result[c] == BindLate))) ||
          (counts[c].fragment_duplicate !== (x_rsp_valid[c] && (x_rsp_result[c] == BindDuplicate))) ||
          (counts[c].fragment_unmatched !== (x_rsp_valid[c] && (x_rsp_result[c] == BindRejected))) ||
          (counts[c].fragment_desync !== (x_rsp_valid[c] &&
              ((x_rsp_result[c] == BindDesync) || (x_rsp_result[c] == BindSlip)))) ||
          (counts[c].fragment_quarantined !== (x_rsp_valid[c] &&
              (x_rsp_result[c] == BindQuarantined)))) begin
        fail($sformatf("fragment counters of chip %0d differ from the answer", c));
      end
      // Timeouts are counted one per cycle, from the second edge after the deadline
      if (counts[c].timeout) d_timeouts[c]++;
      if (counts[c].timeout !== (m_timeout_pending[c] != 0)) begin
        fail($sformatf(
             "chip %0d timeout count %b, model %0d pending",
             c,
             counts[c].timeout,
             m_timeout_pending[c]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model step for one edge
  // ---------------------------------------------------------------------------

  task automatic step_model();
    longint k;
    bit excluded_before[NumChips];
    bit mark[NumChips];
    bit bind_fire;
    int bind_chip;
    int bind_index;
    int slip_chip;
    gld_bind_result_e result;
    int offer[NumUplinks];
    bit pass[NumUplinks];
    bit release_now[NumUplinks];
    bit free_now;
    int unreleased_before;
    bit allocate_now;
    bit commit_take;
    bit next_epoch;
    int timeout_value;
    int count_before;
    int head_before;
    gld_health_e health_before[NumChips];
    bit rejoin_now[NumChips];
    logic [TagW-1:0] rejoin_offset[NumChips];

    k = edge_count;
    count_before = m_count;
    head_before = m_head;
    unreleased_before = m_unreleased();

    // Each pointer passes an entry of the other uplink or one already released
    for (int u = 0; u < NumUplinks; u++) begin
      int e;
      offer[u] = m_offer(u);
      e = (m_head + m_position[u]) % Entries;
      pass[u] = (m_position[u] < m_count) && ((m_uplink[e] != u) || m_released[e]);
    end
    for (int c = 0; c < NumChips; c++) begin
      bit pulse;
      pulse = (m_timeout_pending[c] != 0);
      if (pulse) m_add_error(k + 1, c, 1);
      m_timeout_pending[c] = m_timeout_pending[c] + m_timeout_hits_last[c] - int'(pulse);
      m_timeout_hits[c] = 0;
      excluded_before[c] = m_excluded(c) || force_quarantine[c];
      health_before[c] = m_health[c];
      x_rsp_valid[c] = 1'b0;
    end

    // Headers granted on this edge. A header that loses the round robin waits in the
    // matcher's skid register after the handshake, so the model starts at the grant.
    for (int c = 0; c < NumChips; c++) begin
      if (u_dut.u_matcher.grant[c]) begin
        pending_t p;
        rejoin_t  r;
        gld_bind_req_t granted;
        granted = u_dut.u_matcher.request[c];
        p.chip = c;
        p.tag = granted.tag;
        p.bcid = granted.bcid;
        p.l1id = m_extend(granted.tag - m_offset[c]);
        p.excluded = excluded_before[c];
        p.apply_edge = k + ApplyDelay;
        m_pipe.push_back(p);
        r.chip = c;
        r.tag = p.tag;
        r.bcid = p.bcid;
        r.resync_count = granted.resync_count;
        r.check_edge = k + 1;
        m_rejoin.push_back(r);
      end
    end

    // Header applied on this edge
    bind_fire  = 1'b0;
    bind_chip  = -1;
    bind_index = -1;
    slip_chip  = -1;
    if ((m_pipe.size() > 0) && (m_pipe[0].apply_edge == k)) begin
      pending_t p;
      p = m_pipe.pop_front();
      result = m_classify(p, k, bind_index);
      bind_chip = p.chip;
      bind_fire = (result == BindBound);
      if (result == BindSlip) slip_chip = p.chip;
      x_rsp_valid[p.chip]  = 1'b1;
      x_rsp_result[p.chip] = result;
      x_rsp_entry[p.chip]  = bind_index;
      x_rsp_epoch[p.chip]  = (bind_index >= 0) ? m_epoch_bit[bind_index] : m_epoch;
      m_results[p.chip][int'(result)]++;
      if ((result == BindDesync) || (result == BindSlip) || (result == BindDuplicate)) begin
        m_add_error(k + 2, p.chip, 1);
      end
    end
    for (int c = 0; c < NumChips; c++) begin
      mark[c] = excluded_before[c] || (slip_chip == c);
    end

    // Entry state: deadline, quarantine, skip, bind, done
    for (int i = 0; i < count_before; i++) begin
      int e;
      e = (head_before + i) % Entries;
      for (int c = 0; c < NumChips; c++) begin
        if (m_state[e][c] == ChipWaiting) begin
          if (m_deadline[e] <= k) begin
            m_state[e][c] = ChipTimedOut;
            m_timeouts[c]++;
            m_timeout_hits[c]++;
          end else if (mark[c]) begin
            m_state[e][c] = ChipQuarantined;
          end else if (bind_fire && (c == bind_chip) &&
                       (i < (bind_index - head_before + Entries) % Entries)) begin
            m_state[e][c] = ChipSkipped;
          end else if (bind_fire && (c == bind_chip) && (e == bind_index)) begin
            m_state[e][c] = ChipBound;
          end
        end else if (m_state[e][c] == ChipBound) begin
          if (done_valid && (done.entry == EntryW'(e)) && (done.chip == ChipW'(c))) begin
            m_state[e][c] = ChipDone;
          end
        end
      end
    end
    if (done_valid && !((m_open[done.entry]) && (m_state[done.entry][done.chip] == ChipDone))) begin
      fail("done for a chip that was not bound");
    end

    // Release on each uplink, then the head slot once released
    for (int u = 0; u < NumUplinks; u++) begin
      release_now[u] = (offer[u] >= 0) && release_ready[u];
      if (release_now[u]) begin
        gld_chip_state_e [NumChips-1:0] states;
        released_l1id.push_back(m_l1id[offer[u]]);
        for (int c = 0; c < NumChips; c++) states[c] = m_state[offer[u]][c];
        released_state.push_back(states);
        released_uplink.push_back(u);
        released_edge.push_back(k);
        m_released[offer[u]] = 1'b1;
      end
    end
    free_now = (m_count > 0) && m_released[m_head];
    for (int u = 0; u < NumUplinks; u++) begin
      if (pass[u] || release_now[u]) m_position[u]++;
      if (free_now) m_position[u]--;
      if (m_position[u] < 0) fail($sformatf("model pointer %0d behind the head", u));
    end
    if (free_now) begin
      m_open[m_head] = 1'b0;
      m_released[m_head] = 1'b0;
      m_head = (m_head + 1) % Entries;
      m_count--;
      freed_total++;
    end

    // Rejoin against the trigger history as it stood before this edge
    for (int c = 0; c < NumChips; c++) begin
      rejoin_now[c] = 1'b0;
      for (int r = 0; r < m_rejoin.size(); r++) begin
        // A header presented before the last resync request never rejoins
        if ((m_rejoin[r].check_edge == k) && (m_rejoin[r].chip == c) &&
            (m_health[c] == HealthResyncing) && link_status[c].locked &&
            (m_rejoin[r].resync_count == m_resync_count[c])) begin
          int found;
          int match_count;
          match_count = 0;
          found = -1;
          for (int h = 0; h < m_history_bcid.size(); h++) begin
            if (m_history_bcid[h] == m_rejoin[r].bcid) begin
              match_count++;
              found = h;
            end
          end
          if (match_count == 1) begin
            rejoin_now[c] = 1'b1;
            rejoin_offset[c] = m_rejoin[r].tag - m_history_low[found];
          end
        end
      end
    end

    // Allocation and epoch
    allocate_now = trigger_valid && (count_before < Entries);
    commit_take = (commit_request || m_commit_pending) && (allocate_now || (unreleased_before == 0));
    next_epoch = m_epoch ^ commit_take;
    m_commit_pending = (commit_request || m_commit_pending) && !commit_take;
    m_epoch = next_epoch;
    if (trigger_valid) begin
      m_newest_trigger = trigger.l1id;
      m_history_low.push_front(trigger.l1id[TagW-1:0]);
      m_history_bcid.push_front(trigger.bcid);
      if (m_history_low.size() > History) begin
        void'(m_history_low.pop_back());
        void'(m_history_bcid.pop_back());
      end
      if (allocate_now) begin
        accepted_total++;
      end else begin
        rejected_total++;
        m_gap_pending = 1'b1;
      end
    end
    if (allocate_now) begin
      timeout_value = int'(cfg_epoch[next_epoch].timeout);
      m_open[m_tail] = 1'b1;
      m_released[m_tail] = 1'b0;
      m_uplink[m_tail] = int'(cfg_epoch[next_epoch].uplink_map[trigger.l1id[3:0]]);
      m_l1id[m_tail] = trigger.l1id;
      m_bcid[m_tail] = trigger.bcid;
      m_gap[m_tail] = m_gap_pending;
      m_gap_pending = 1'b0;
      m_epoch_bit[m_tail] = next_epoch;
      m_deadline[m_tail] = k - 1 + timeout_value;
      for (int c = 0; c < NumChips; c++) begin
        if (mark[c]) begin
          m_state[m_tail][c] = ChipQuarantined;
        end else if (m_deadline[m_tail] <= k) begin
          m_state[m_tail][c] = ChipTimedOut;
          m_timeouts[c]++;
          m_timeout_hits[c]++;
        end else begin
          m_state[m_tail][c] = ChipWaiting;
        end
      end
      accepted_l1id.push_back(trigger.l1id);
      m_tail = (m_tail + 1) % Entries;
      m_count++;
    end

    // Health
    for (int c = 0; c < NumChips; c++) begin
      int new_errors;
      bit lock_limit;
      new_errors = 0;
      foreach (m_error_due[i]) begin
        if ((m_error_due[i].at_edge == k) && (m_error_due[i].chip == c)) begin
          new_errors += m_error_due[i].amount;
        end
      end
      lock_limit = 1'b0;
      if (chip_reset[c]) begin
        m_lock_start[c] = -1;
      end else if (link_status[c].lock_lost) begin
        m_lock_start[c] = k;
      end else if (link_status[c].locked) begin
        m_lock_start[c] = -1;
      end else if ((m_lock_start[c] >= 0) && (k - m_lock_start[c] > longint'(cfg_now.lock_loss_limit)))
      begin
        lock_limit = 1'b1;
        m_lock_start[c] = -1;
      end

      unique case (m_health[c])
        HealthNormal, HealthSuspect: begin
          if (force_quarantine[c]) begin
            m_health[c] = HealthQuarantined;
            m_hold[c]   = 1'b1;
          end else if ((slip_chip == c) || (m_health_full && lock_limit)) begin
            m_health[c] = HealthQuarantined;
            m_hold[c]   = 1'b0;
          end else if (m_health_full) begin
            int limit;
            limit = (cfg_now.health_errors == 0) ? 1 : int'(cfg_now.health_errors);
            if (m_health[c] == HealthNormal) begin
              if (new_errors > 0) begin
                m_health[c] = (new_errors >= limit) ? HealthQuarantined : HealthSuspect;
                m_hold[c] = 1'b0;
                m_window_age[c] = 0;
                m_window_errors[c] = new_errors;
              end
            end else if ((new_errors > 0) && (m_window_errors[c] + new_errors >= limit)) begin
              m_health[c] = HealthQuarantined;
              m_hold[c]   = 1'b0;
            end else if (m_window_age[c] + 1 >= int'(cfg_now.health_window)) begin
              m_health[c] = (m_window_errors[c] + new_errors == 0) ? HealthNormal : HealthSuspect;
              m_window_age[c] = 0;
              m_window_errors[c] = 0;
            end else begin
              m_window_age[c]++;
              m_window_errors[c] += new_errors;
            end
          end
        end
        HealthQuarantined: begin
          if (force_quarantine[c]) begin
            m_hold[c] = 1'b1;
          end else if (!m_hold[c] || release_request[c]) begin
            m_health[c] = HealthResyncing;
            m_hold[c]   = 1'b0;
          end
        end
        HealthResyncing: begin
          if (force_quarantine[c]) begin
            m_health[c] = HealthQuarantined;
            m_hold[c]   = 1'b1;
          end else if (rejoin_now[c]) begin
            m_health[c] = HealthNormal;
            m_offset[c] = rejoin_offset[c];
            m_window_age[c] = 0;
            m_window_errors[c] = 0;
          end
        end
        default: ;
      endcase
      x_resync[c] = (m_health[c] == HealthResyncing) && (health_before[c] != HealthResyncing);
      if (x_resync[c]) m_resync_count[c]++;
      x_quarantine[c] = (m_health[c] == HealthQuarantined) &&
          (health_before[c] != HealthQuarantined);
    end
    for (int c = 0; c < NumChips; c++) m_timeout_hits_last[c] = m_timeout_hits[c];
    while ((m_rejoin.size() > 0) && (m_rejoin[0].check_edge <= k)) void'(m_rejoin.pop_front());
    for (int i = m_error_due.size() - 1; i >= 0; i--) begin
      if (m_error_due[i].at_edge <= k) m_error_due.delete(i);
    end
  endtask

  // Link errors count as health errors on the edge after they are seen
  task automatic link_errors();
    for (int c = 0; c < NumChips; c++) begin
      int amount;
      amount = int'(link_status[c].lock_lost) + int'(link_status[c].bit_error) + int'(crc_error[c]);
      if (amount > 0) m_add_error(edge_count + 1, c, amount);
    end
  endtask

  // Model and checks on every edge
  always @(posedge clk) begin
    if (!rst_n) begin
      m_reset();
    end else begin
      edge_count++;
      check_outputs();
      // Handshake seen by the chip drivers
      for (int c = 0; c < NumChips; c++) begin
        if (bind_req_valid[c] && bind_req_ready[c]) chip_taken[c] = 1'b1;
      end
      link_errors();
      step_model();
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (edge_count >= longint'(max_cycles)) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Chip headers, each held until taken
  always @(negedge clk) begin
    for (int c = 0; c < NumChips; c++) begin
      if (chip_taken[c]) begin
        bind_req_valid[c] <= 1'b0;
        chip_taken[c] = 1'b0;
        void'(chip_queue[c].pop_front());
      end
    end
    #1ps;
    for (int c = 0; c < NumChips; c++) begin
      if (!bind_req_valid[c] && (chip_queue[c].size() > 0) &&
          (chip_queue[c][0].grant_at <= edge_count + 1)) begin
        bind_req_valid[c] <= 1'b1;
        bind_req[c].tag <= chip_queue[c][0].tag;
        bind_req[c].bcid <= chip_queue[c][0].bcid;
        bind_req[c].resync_count <= m_resync_count[c];
        chip_expect[c].push_back(chip_queue[c][0].expect_result);
        chip_sent[c].push_back(chip_queue[c][0]);
      end
    end
  end

  // Explicit expectations of directed tests, and the writers' work list
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumChips; c++) begin
        if (bind_rsp_valid[c]) begin
          int expected;
          header_t sent;
          gld_bind_result_e wanted;
          expected = (chip_expect[c].size() > 0) ? chip_expect[c].pop_front() : NoExpect;
          sent = chip_sent[c].pop_front();
          wanted = gld_bind_result_e'(expected);
          if ((expected != NoExpect) && (bind_rsp[c].result != wanted)) begin
            fail($sformatf(
                 "chip %0d tag %h BCID %h answer %s, test expects %s",
                 c,
                 sent.tag,
                 sent.bcid,
                 bind_rsp[c].result.name(),
                 wanted.name()
                 ));
          end
          if (bind_rsp[c].result == BindBound) writer_queue[c].push_back(int'(bind_rsp[c].entry));
        end
      end
    end
  end

  // Writers: each works on its bound fragments in order and stops early when told
  always @(negedge clk) begin
    int pick;
    if (!rst_n) begin
      writer_active <= '0;
      done_valid <= 1'b0;
      for (int c = 0; c < NumChips; c++) begin
        writer_done_wait[c] = 1'b0;
        writer_left[c] = 0;
      end
    end else begin
      done_valid <= 1'b0;
      // The done issued on the edge just passed ends that writer's fragment
      if (done_valid) begin
        writer_active[done.chip] <= 1'b0;
        writer_done_wait[done.chip] = 1'b0;
        void'(writer_queue[done.chip].pop_front());
      end
      for (int c = 0; c < NumChips; c++) begin
        if (!(done_valid && (done.chip == ChipW'(c))) && !writer_done_wait[c]) begin
          if (!writer_active[c] && (writer_queue[c].size() > 0)) begin
            writer_active[c] <= 1'b1;
            writer_entry[c]  <= EntryW'(writer_queue[c][0]);
            writer_left[c] = $urandom_range(writer_time_max, writer_time_min);
          end else if (writer_active[c]) begin
            if (writer_truncate[c] && (writer_left[c] > 3)) writer_left[c] = $urandom_range(3, 0);
            if (writer_left[c] > 0) begin
              if (!writer_hold[c] || writer_truncate[c]) writer_left[c]--;
            end else begin
              writer_done_wait[c] = 1'b1;
            end
          end
        end
      end
      // One done a cycle, rotating over the writers
      pick = -1;
      for (int i = 0; i < NumChips; i++) begin
        int c;
        c = (done_rotate + i) % NumChips;
        if ((pick < 0) && writer_done_wait[c] && writer_active[c]) pick = c;
      end
      if (pick >= 0) begin
        done_valid <= 1'b1;
        done.entry <= writer_entry[pick];
        done.chip  <= ChipW'(pick);
        done_rotate = pick + 1;
      end
    end
  end

  // Uplink side, one scheduler per uplink
  always @(negedge clk) begin
    release_ready[0] <= ((edge_count + 1 == release_at) ||
                         (($urandom_range(999, 0) < release_permille) && (edge_count >= stall_until)));
  end

  // The second uplink draws in a process of its own and only between the two fixed rates, so
  // the first one's draws stay as they were without it
  always @(negedge clk) begin
    bit ready;
    if (second_permille >= 1000) ready = 1'b1;
    else if (second_permille <= 0) ready = 1'b0;
    else ready = $urandom_range(999, 0) < second_permille;
    release_ready[1] <= (ready && (edge_count >= second_stall_until)) ||
        (edge_count + 1 == second_release_at);
  end

  // ---------------------------------------------------------------------------
  // Test tasks
  // ---------------------------------------------------------------------------

  task automatic send(int chip, logic [TagW-1:0] tag, logic [BcidW-1:0] bcid, longint grant_at,
                      int expect_result = NoExpect);
    header_t h;
    h.tag = tag;
    h.bcid = bcid;
    h.grant_at = grant_at;
    h.expect_result = expect_result;
    chip_queue[chip].push_back(h);
  endtask

  // One trigger, taken on the next edge; returns the allocation edge
  task automatic fire(logic [L1IdW-1:0] l1id, logic [BcidW-1:0] bcid, output longint alloc_edge);
    @(negedge clk);
    trigger_valid <= 1'b1;
    trigger.l1id  <= l1id;
    trigger.bcid  <= bcid;
    alloc_edge = edge_count + 1;
    for (int c = 0; c < NumChips; c++) begin
      if (auto_chip[c] && ($urandom_range(999, 0) >= auto_miss_permille[c])) begin
        longint at;
        logic [BcidW-1:0] sent_bcid;
        at = alloc_edge + $urandom_range(auto_latency_max, auto_latency_min);
        if (at < auto_last_grant[c]) at = auto_last_grant[c];
        auto_last_grant[c] = at;
        sent_bcid = bcid;
        if ($urandom_range(999, 0) < auto_bcid_permille[c]) sent_bcid = bcid ^ 12'h5A5;
        send(c, l1id[TagW-1:0] + auto_offset[c], sent_bcid, at);
        if ($urandom_range(999, 0) < auto_dup_permille[c]) begin
          send(c, l1id[TagW-1:0] + auto_offset[c], sent_bcid, at + 5);
        end
      end else if (auto_chip[c]) begin
        // A missed trigger leaves the chip's own count one behind
        auto_offset[c] = auto_offset[c] - 1'b1;
      end
    end
    @(negedge clk);
    trigger_valid <= 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Wait for the model's table to empty with every header answered
  task automatic drain(int limit = 200000);
    int waited;
    waited = 0;
    release_permille = 1000;
    stall_until = 0;
    second_permille = 1000;
    second_stall_until = 0;
    while ((m_count > 0) || (m_pipe.size() > 0) || busy_chips()) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail("table did not drain");
        break;
      end
    end
    idle(200);
  endtask

  function automatic bit busy_chips();
    for (int c = 0; c < NumChips; c++) begin
      if ((chip_queue[c].size() > 0) || bind_req_valid[c] || writer_active[c] ||
          (writer_queue[c].size() > 0))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic compare_totals();
    for (int c = 0; c < NumChips; c++) begin
      if (d_timeouts[c] != m_timeouts[c]) begin
        fail($sformatf("chip %0d timeouts %0d, model %0d", c, d_timeouts[c], m_timeouts[c]));
      end
    end
  endtask

  function automatic void expect_true(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  `include "tb_gld_event_scenarios.svh"

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";

    // Defaults: health errors never reach the quarantine limit unless a test says so. A
    // scenario can run with another uplink map in both epochs.
    for (int e = 0; e < 2; e++) cfg_epoch[e] = CfgReset;
    if ($value$plusargs("uplink_map=%h", uplink_map)) begin
      for (int e = 0; e < 2; e++) cfg_epoch[e].uplink_map = uplink_map;
    end
    cfg_now = CfgReset;
    cfg_now.health_errors = 4'd15;
    cfg_now.health_window = 16'd1;
    m_health_full = 1'b0;
    commit_request = 1'b0;
    trigger_valid = 1'b0;
    trigger = '0;
    bind_req_valid = '0;
    bind_req = '0;
    writer_active = '0;
    writer_entry = '0;
    done_valid = 1'b0;
    done = '0;
    release_ready = '0;
    release_permille = 1000;
    release_at = -1;
    stall_until = 0;
    second_permille = 1000;
    second_stall_until = 0;
    second_release_at = -1;
    freed_total = 0;
    for (int c = 0; c < NumChips; c++) begin
      link_status[c] = '{locked: 1'b1, lock_lost: 1'b0, bit_error: 1'b0};
      auto_chip[c] = 1'b0;
      auto_miss_permille[c] = 0;
      auto_dup_permille[c] = 0;
      auto_bcid_permille[c] = 0;
      auto_offset[c] = '0;
      auto_last_grant[c] = 0;
      writer_hold[c] = 1'b0;
      chip_taken[c] = 1'b0;
      m_timeouts[c] = 0;
      d_timeouts[c] = 0;
      for (int r = 0; r < 8; r++) m_results[c][r] = 0;
    end
    crc_error = '0;
    force_quarantine = '0;
    release_request = '0;
    chip_reset = '0;
    auto_latency_min = 6;
    auto_latency_max = 20;
    writer_time_min = 1;
    writer_time_max = 12;
    done_rotate = 0;
    accepted_total = 0;
    rejected_total = 0;

    // Reset edge after time zero, released between edges
    #1ns rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_scenario(test_name);
    compare_totals();

    if (errors == 0) begin
      $display("accepted %0d rejected %0d released %0d", accepted_total, rejected_total,
               released_l1id.size());
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
