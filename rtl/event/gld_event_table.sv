// Event table
//
// A ring of entries, allocated at the tail for every accepted trigger, each fixed to an uplink
// by its L1 ID and its epoch's map, and freed at the head once released. Every allocated entry
// compares its own deadline with the time counter into a sticky expired bit. The ring pointers,
// the release pointers and the merge of each cycle's requests into the chip states sit in
// modules of their own around the entry registers held here.
module gld_event_table
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter  int unsigned NumEntries  = Entries,
    localparam int unsigned IndexW      = $clog2(NumEntries),
    localparam int unsigned CountW      = $clog2(NumEntries + 1),
    parameter  type         trigger_t   = gld_trigger_t,
    parameter  type         done_t      = gld_done_t,
    parameter  type         release_t   = gld_release_t,
    parameter  type         cfg_t       = gld_cfg_t,
    parameter  type         apply_req_t = gld_apply_req_t,
    parameter  type         apply_rsp_t = gld_apply_rsp_t
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Configuration epochs
    input  cfg_t [1:0] cfg_epoch,
    input  logic       commit_request,
    output logic       epoch,
    output logic       old_epoch_open,

    // Triggers
    input  logic                  trigger_valid,
    input  trigger_t              trigger,
    output logic                  trigger_accepted,
    output logic                  trigger_rejected,
    output logic     [CountW-1:0] open_entries,

    // Matcher view of the entries
    output logic [NumEntries-1:0]             entry_open,
    output logic [NumEntries-1:0]             entry_released,
    output logic [NumEntries-1:0][ L1IdW-1:0] entry_l1id,
    output logic [NumEntries-1:0][ BcidW-1:0] entry_bcid,
    output logic [NumEntries-1:0]             entry_gap,
    output logic                              allocate_gap,
    output logic [    IndexW-1:0]             tail_entry,
    output logic                              allocate,
    output logic [NumUplinks-1:0]             release_fire,
    output logic [NumUplinks-1:0][IndexW-1:0] release_entry,
    output logic [     L1IdW-1:0]             newest_l1id,

    // Bind lookup, one cycle ahead of the apply
    input logic [IndexW-1:0] lookup_entry,
    input logic [ ChipW-1:0] lookup_chip,

    // Bind apply
    input  logic       apply_valid,
    input  apply_req_t apply_req,
    output apply_rsp_t apply_rsp,

    // Health
    input  logic [NumChips-1:0] chip_excluded,
    input  logic [NumChips-1:0] chip_excluded_next,
    output logic [NumChips-1:0] slip,
    output logic [NumChips-1:0] timeout,

    // Writers
    input  logic  [NumChips-1:0]             writer_active,
    input  logic  [NumChips-1:0][IndexW-1:0] writer_entry,
    output logic  [NumChips-1:0]             writer_truncate,
    input  logic                             done_valid,
    input  done_t                            done,

    // Release, one pointer per uplink
    output logic     [NumUplinks-1:0] release_valid,
    input  logic     [NumUplinks-1:0] release_ready,
    output release_t [NumUplinks-1:0] release_event,

    // Upset report
    output logic tmr_mismatch
);

  // Entry control state
  typedef struct packed {
    logic open;
    logic released;
    gld_uplink_t uplink;
    logic expired;
    logic epoch;
    gld_chip_state_e [NumChips-1:0] state;
  } entry_state_t;

  // Entry fields, written at allocation
  typedef struct packed {
    logic gap;
    logic [L1IdW-1:0] l1id;
    logic [BcidW-1:0] bcid;
  } entry_fields_t;

  // Deadline of the entry allocated on the last edge, on its way into that entry
  typedef struct packed {
    logic valid;
    logic [IndexW-1:0] entry;
    logic [TimeW-1:0] deadline;
  } deadline_store_t;

  // Time
  logic [TimeW-1:0] now_q;
  logic [TimeW-1:0] now_next;

  // Ring
  logic [IndexW-1:0] head_q;
  logic [NumEntries-1:0] head_mask_q;
  logic [NumEntries-1:0] head_mask_step;
  logic [NumEntries-1:0] head_at;
  logic [NumEntries-1:0] head_step_at;
  logic [IndexW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic full;
  logic empty;
  logic free;

  // Entries
  logic [NumEntries-1:0] allocate_at;
  logic [NumEntries-1:0] open_q;
  logic [NumEntries-1:0] open_next;
  logic [NumEntries-1:0] released_q;
  logic [NumEntries-1:0] released_next;
  gld_uplink_t [NumEntries-1:0] uplink_q;
  gld_uplink_t [NumEntries-1:0] uplink_next;
  logic [NumEntries-1:0] expired_q;
  logic [NumEntries-1:0] expired_next;
  logic [NumEntries-1:0] epoch_bit_q;
  logic [NumEntries-1:0] epoch_bit_next;
  gld_chip_state_e [NumEntries-1:0][NumChips-1:0] state_q;
  gld_chip_state_e [NumEntries-1:0][NumChips-1:0] state_d;
  logic [NumEntries-1:0][L1IdW-1:0] l1id_q;
  logic [NumEntries-1:0][BcidW-1:0] bcid_q;
  logic [NumEntries-1:0][TimeW-1:0] deadline_q;
  logic [NumEntries-1:0] gap_q;
  entry_fields_t fields_next;

  // Trigger history
  localparam int unsigned LowW = L1IdW / 2;
  localparam int unsigned HighW = L1IdW - LowW;

  logic [L1IdW-1:0] newest_trigger_q;
  logic newest_carry_q;
  logic newest_carry_next;
  logic [LowW-1:0] after_newest_low;
  logic [HighW-1:0] after_newest_high;
  logic [L1IdW-1:0] after_newest;
  logic gap_pending_q;
  logic gap_pending_next;
  logic [L1IdW-1:0] head_l1id_q;
  logic [L1IdW-1:0] head_l1id_next;

  // Epoch
  logic epoch_q;
  logic commit_pending_q;
  logic commit_pending_next;
  logic commit_wanted;
  logic commit_take;
  logic epoch_d;
  logic new_epoch;
  logic [TimeoutW-1:0] new_timeout;
  logic born_expired;
  logic [TimeW-1:0] new_deadline;
  gld_uplink_t new_uplink;
  logic unreleased;
  logic old_epoch_open_next;

  // Writer truncation
  logic [NumChips-1:0] truncate_next;

  // Deadline
  deadline_store_t store_next;
  deadline_store_t store_q;
  logic [NumEntries-1:0] store_at;
  logic store_hit;
  logic [NumEntries-1:0] deadline_hit;
  logic [NumEntries-1:0] expired_now;

  // Release pointers
  logic [NumUplinks-1:0][IndexW-1:0] pointer_q;
  logic [NumUplinks-1:0] offer_at_head;
  logic [NumEntries-1:0] release_mark;

  // Upset report
  logic now_mismatch;
  logic ring_mismatch;
  logic [NumEntries-1:0] entry_state_mismatch;
  logic [NumEntries-1:0] entry_fields_mismatch;
  logic [NumEntries-1:0] entry_deadline_mismatch;
  logic store_mismatch;
  logic newest_trigger_mismatch;
  logic newest_carry_mismatch;
  logic gap_pending_mismatch;
  logic head_l1id_mismatch;
  logic epoch_mismatch;
  logic commit_pending_mismatch;
  logic old_epoch_mismatch;
  logic truncate_mismatch;
  logic release_mismatch;
  logic merge_mismatch;

  // Time counter
  assign now_next = now_q + 1'b1;

  gld_tmr_reg #(
      .T(logic [TimeW-1:0])
  ) u_tmr_now (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (now_next),
      .value   (now_q),
      .mismatch(now_mismatch)
  );

  // Allocation and rejection
  assign allocate = trigger_valid && !full;
  assign trigger_accepted = allocate;
  assign trigger_rejected = trigger_valid && full;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      allocate_at[e] = allocate && (tail_q == IndexW'(e));
    end
  end

  // Epoch commit, taken at the next allocation or at once with no entry left unreleased. A
  // released entry may hold its slot for long behind the other uplink, and its event is already
  // with the scheduler.
  assign unreleased = |(open_q & ~released_q);
  assign commit_wanted = commit_request || commit_pending_q;
  assign commit_take = commit_wanted && (allocate || !unreleased);

  // An allocation always takes a wanted commit, so the epoch of a new entry does not depend on
  // the trigger. This keeps the trigger off the deadline adder. The next epoch is picked from
  // the new-entry epoch rather than written as an XOR with the take, because synthesis of the
  // full chip was seen to share that XOR and put the trigger back in front of the adder.
  assign new_epoch = epoch_q ^ commit_wanted;
  assign epoch_d = (allocate || !unreleased) ? new_epoch : epoch_q;

  // The stored deadline is one edge early, because the sticky bit is set on the edge after the
  // compare. An entry then expires exactly TIMEOUT edges after its accept.
  assign new_timeout = cfg_epoch[new_epoch].timeout;
  assign born_expired = (new_timeout <= TimeoutW'(1'b1));
  assign new_deadline = now_q + TimeW'(new_timeout) - TimeW'(1'b1);

  // Uplink of a new entry, by its epoch's map
  assign new_uplink = uplink_of(cfg_epoch[new_epoch].uplink_map, trigger.l1id[UplinkMapIndexW-1:0]);

  // Deadline store
  // A new entry's deadline goes into the entry on the edge after its allocation, from this
  // register. The epoch select and the adder in front of it then end at one register instead of
  // the inputs of every entry. In the cycle between, the entry's compare reads the register.
  assign store_next.valid = allocate;
  assign store_next.entry = tail_q;
  assign store_next.deadline = new_deadline;

  gld_tmr_reg #(
      .T(deadline_store_t)
  ) u_tmr_deadline_store (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (store_next),
      .value   (store_q),
      .mismatch(store_mismatch)
  );

  assign store_hit = (store_q.deadline == now_q);

  // Deadline compare in every entry
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      store_at[e] = store_q.valid && (store_q.entry == IndexW'(e));
      deadline_hit[e] = open_q[e] && (store_at[e] ? store_hit : (deadline_q[e] == now_q));
      expired_now[e] = expired_q[e] || deadline_hit[e];
    end
  end

  // Same-cycle merge of the requests into the chip states, and the bind answer
  gld_event_merge #(
      .NumEntries (NumEntries),
      .done_t     (done_t),
      .apply_req_t(apply_req_t),
      .apply_rsp_t(apply_rsp_t)
  ) u_merge (
      .clk           (clk),
      .rst_n         (rst_n),
      .open_q        (open_q),
      .released_q    (released_q),
      .state_q       (state_q),
      .deadline_q    (deadline_q),
      .store_at      (store_at),
      .store_deadline(store_q.deadline),
      .epoch_bit_q   (epoch_bit_q),
      .expired_now   (expired_now),
      .state_d       (state_d),
      .timeout       (timeout),
      .allocate      (allocate),
      .allocate_at   (allocate_at),
      .tail_q        (tail_q),
      .new_timeout   (new_timeout),
      .born_expired  (born_expired),
      .head_q        (head_q),
      .head_mask_q   (head_mask_q),
      .head_mask_step(head_mask_step),
      .free          (free),
      .now_q         (now_q),
      .epoch_q       (epoch_q),
      .head_l1id_q   (head_l1id_q),
      .lookup_entry  (lookup_entry),
      .lookup_chip   (lookup_chip),
      .apply_valid   (apply_valid),
      .apply_req     (apply_req),
      .apply_rsp     (apply_rsp),
      .chip_excluded (chip_excluded),
      .slip          (slip),
      .done_valid    (done_valid),
      .done          (done),
      .tmr_mismatch  (merge_mismatch)
  );

  // Head, tail and count
  gld_event_ring #(
      .NumEntries(NumEntries)
  ) u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .allocate      (allocate),
      .tail_q        (tail_q),
      .count_q       (count_q),
      .full          (full),
      .empty         (empty),
      .open_q        (open_q),
      .released_q    (released_q),
      .release_ready (release_ready),
      .offer_at_head (offer_at_head),
      .release_mark  (release_mark),
      .free          (free),
      .head_q        (head_q),
      .head_mask_q   (head_mask_q),
      .head_mask_step(head_mask_step),
      .head_at       (head_at),
      .head_step_at  (head_step_at),
      .tmr_mismatch  (ring_mismatch)
  );

  // Release pointers
  gld_event_release #(
      .NumEntries(NumEntries),
      .release_t (release_t)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .open_q       (open_q),
      .released_q   (released_q),
      .uplink_q     (uplink_q),
      .state_q      (state_q),
      .l1id_q       (l1id_q),
      .bcid_q       (bcid_q),
      .epoch_bit_q  (epoch_bit_q),
      .head_q       (head_q),
      .head_at      (head_at),
      .count_q      (count_q),
      .full         (full),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_event(release_event),
      .release_fire (release_fire),
      .pointer_q    (pointer_q),
      .offer_at_head(offer_at_head),
      .release_mark (release_mark),
      .tmr_mismatch (release_mismatch)
  );

  // Open, released, uplink, expired and epoch bits
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      open_next[e] = open_q[e];
      released_next[e] = released_q[e] || release_mark[e];
      uplink_next[e] = uplink_q[e];
      expired_next[e] = expired_now[e];
      epoch_bit_next[e] = epoch_bit_q[e];
      if (allocate_at[e]) begin
        open_next[e] = 1'b1;
        released_next[e] = 1'b0;
        uplink_next[e] = new_uplink;
        expired_next[e] = born_expired;
        epoch_bit_next[e] = new_epoch;
      end else if (free && head_at[e]) begin
        open_next[e] = 1'b0;
        released_next[e] = 1'b0;
      end
    end
  end

  assign fields_next.l1id = trigger.l1id;
  assign fields_next.bcid = trigger.bcid;
  assign fields_next.gap  = gap_pending_q;

  // Entry registers
  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry
    entry_state_t  state_next;
    entry_state_t  state_value;
    entry_fields_t fields_value;

    assign state_next.open = open_next[e];
    assign state_next.released = released_next[e];
    assign state_next.uplink = uplink_next[e];
    assign state_next.expired = expired_next[e];
    assign state_next.epoch = epoch_bit_next[e];
    assign state_next.state = state_d[e];

    gld_tmr_reg #(
        .T(entry_state_t)
    ) u_tmr_entry_state (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (state_next),
        .value   (state_value),
        .mismatch(entry_state_mismatch[e])
    );

    assign open_q[e] = state_value.open;
    assign released_q[e] = state_value.released;
    assign uplink_q[e] = state_value.uplink;
    assign expired_q[e] = state_value.expired;
    assign epoch_bit_q[e] = state_value.epoch;
    assign state_q[e] = state_value.state;

    gld_tmr_reg #(
        .T(entry_fields_t)
    ) u_tmr_entry_fields (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (allocate_at[e]),
        .next    (fields_next),
        .value   (fields_value),
        .mismatch(entry_fields_mismatch[e])
    );

    assign l1id_q[e] = fields_value.l1id;
    assign bcid_q[e] = fields_value.bcid;
    assign gap_q[e]  = fields_value.gap;

    gld_tmr_reg #(
        .T(logic [TimeW-1:0])
    ) u_tmr_entry_deadline (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (store_at[e]),
        .next    (store_q.deadline),
        .value   (deadline_q[e]),
        .mismatch(entry_deadline_mismatch[e])
    );
  end

  // Trigger history
  gld_tmr_reg #(
      .T          (logic [L1IdW-1:0]),
      .RESET_VALUE('1)
  ) u_tmr_newest_trigger (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (trigger_valid),
      .next    (trigger.l1id),
      .value   (newest_trigger_q),
      .mismatch(newest_trigger_mismatch)
  );

  // L1 ID after the newest trigger
  // We store the carry out of the low half beside the trigger, so the increment runs as two
  // half-width chains side by side. As one 32-bit chain into the head it missed the clock in
  // synthesis of the full chip. The carry is formed anew on every edge, so it cannot drift
  // from the trigger it belongs to.
  assign newest_carry_next = trigger_valid ? &trigger.l1id[LowW-1:0] : &newest_trigger_q[LowW-1:0];

  gld_tmr_reg #(
      .T          (logic),
      .RESET_VALUE(1'b1)
  ) u_tmr_newest_carry (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (newest_carry_next),
      .value   (newest_carry_q),
      .mismatch(newest_carry_mismatch)
  );

  assign after_newest_low = newest_trigger_q[LowW-1:0] + 1'b1;
  assign after_newest_high = newest_trigger_q[L1IdW-1:LowW] + HighW'(newest_carry_q);
  assign after_newest = {after_newest_high, after_newest_low};

  // A trigger rejected since the last allocation leaves a gap in front of the next entry
  assign gap_pending_next = trigger_rejected || (gap_pending_q && !allocate);

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_gap_pending (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (gap_pending_next),
      .value   (gap_pending_q),
      .mismatch(gap_pending_mismatch)
  );

  // Head L1 ID
  // With no entry allocated the head is the L1 ID after the newest trigger, which may have been
  // rejected.
  logic [L1IdW-1:0] step_l1id;

  always_comb begin
    step_l1id = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      step_l1id |= {L1IdW{head_step_at[e]}} & l1id_q[e];
    end
  end

  always_comb begin
    head_l1id_next = head_l1id_q;
    if (empty && !allocate) begin
      head_l1id_next = after_newest;
    end else if (empty || (free && (count_q == CountW'(1'b1)))) begin
      // The new entry is the only open one
      head_l1id_next = allocate ? trigger.l1id : after_newest;
    end else if (free) begin
      head_l1id_next = step_l1id;
    end
  end

  gld_tmr_reg #(
      .T(logic [L1IdW-1:0])
  ) u_tmr_head_l1id (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (head_l1id_next),
      .value   (head_l1id_q),
      .mismatch(head_l1id_mismatch)
  );

  // Epoch
  assign commit_pending_next = commit_wanted && !commit_take;

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_epoch (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (epoch_d),
      .value   (epoch_q),
      .mismatch(epoch_mismatch)
  );

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_commit_pending (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (commit_pending_next),
      .value   (commit_pending_q),
      .mismatch(commit_pending_mismatch)
  );

  // A released entry of the old epoch is counted by the scheduler instead. We store the flag
  // from the next entry bits, which keeps the register file's commit off the entry decode and
  // gives it the flag on the same edge as before.
  assign old_epoch_open_next = |(open_next & ~released_next &
      (epoch_bit_next ^ {NumEntries{epoch_d}}));

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_old_epoch_open (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (old_epoch_open_next),
      .value   (old_epoch_open),
      .mismatch(old_epoch_mismatch)
  );

  // Writer truncation
  // The order is stored from the writer's entry of this cycle and the next expired and excluded
  // bits. After the writer opens a fragment the order still holds the old entry's value for one
  // cycle, and the writer ignores it in that cycle. A forced quarantine reaches the order one
  // cycle after the control bit, on the edge that moves the chip's health.
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      truncate_next[c] = writer_active[c] &&
          (expired_next[writer_entry[c]] || chip_excluded_next[c]);
    end
  end

  gld_tmr_reg #(
      .T(logic [NumChips-1:0])
  ) u_tmr_writer_truncate (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (truncate_next),
      .value   (writer_truncate),
      .mismatch(truncate_mismatch)
  );

  // Outputs
  assign epoch = epoch_q;
  assign open_entries = count_q;
  assign entry_open = open_q;
  assign entry_released = released_q;
  assign entry_l1id = l1id_q;
  assign entry_bcid = bcid_q;
  assign entry_gap = gap_q;
  assign allocate_gap = gap_pending_q;
  assign tail_entry = tail_q;
  assign release_entry = pointer_q;
  assign newest_l1id = newest_trigger_q;

  // Upset report
  assign tmr_mismatch = |{
    now_mismatch,
    ring_mismatch,
    entry_state_mismatch,
    entry_fields_mismatch,
    entry_deadline_mismatch,
    store_mismatch,
    newest_trigger_mismatch,
    newest_carry_mismatch,
    gap_pending_mismatch,
    head_l1id_mismatch,
    epoch_mismatch,
    commit_pending_mismatch,
    old_epoch_mismatch,
    truncate_mismatch,
    release_mismatch,
    merge_mismatch
  };

`ifndef SYNTHESIS
  // Ring size. The pointers wrap by overflow, and the struct ports can name at most Entries.
  if ((NumEntries != 2 ** IndexW) || (NumEntries < 2) || (NumEntries > Entries)) begin : g_size
    $error("NumEntries must be a power of two from 2 to Entries");
  end

  epoch_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_d == (epoch_q ^ commit_take));

  // The split increment against a plain one
  after_newest_a :
  assert property (@(posedge clk) disable iff (!rst_n) after_newest == newest_trigger_q + 1'b1);

  // Deadline of every entry as its compare sees it, the store standing in for a new entry
  logic [NumEntries-1:0][TimeW-1:0] deadline_seen;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      deadline_seen[e] = store_at[e] ? store_q.deadline : deadline_q[e];
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : g_deadline_check
    deadline_seen_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        deadline_hit[e] == (open_q[e] && (deadline_seen[e] == now_q)));
  end

  // The store names the entry allocated on the last edge, which is open and cannot be taken
  // again before the store lands
  store_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_q.valid |-> open_q[store_q.entry] && (tail_q == store_q.entry + 1'b1));

  // Allocation and store one cycle back
  logic check_allocate_q;
  logic [TimeW-1:0] check_deadline_q;
  deadline_store_t check_store_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_allocate_q <= 1'b0;
      check_deadline_q <= '0;
      check_store_q <= '0;
    end else begin
      check_allocate_q <= allocate;
      check_deadline_q <= new_deadline;
      check_store_q <= store_q;
    end
  end

  // The store takes the deadline of each allocation and puts it in its entry an edge later
  store_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (store_q.valid == check_allocate_q)
      && (!store_q.valid || (store_q.deadline == check_deadline_q)));

  store_landed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_store_q.valid |-> deadline_q[check_store_q.entry] == check_store_q.deadline);

  // Commits are refused upstream while one is pending
  commit_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_request |-> !commit_pending_q);

  // Stored epoch flag against a decode of the entry registers
  old_epoch_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      old_epoch_open == |(open_q & ~released_q & (epoch_bit_q ^ {NumEntries{epoch_q}})));

  // Writer's entry one cycle back
  logic [NumChips-1:0] check_active_q;
  logic [NumChips-1:0][IndexW-1:0] check_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_active_q <= '0;
      check_entry_q  <= '0;
    end else begin
      check_active_q <= writer_active;
      check_entry_q  <= writer_entry;
    end
  end

  // An expired entry orders its writer to stop from the writer's second cycle on it
  for (genvar c = 0; c < NumChips; c++) begin : g_truncate_check
    truncate_expired_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_active[c] && check_active_q[c] && (writer_entry[c] == check_entry_q[c]) &&
        expired_q[writer_entry[c]] |-> writer_truncate[c]);
  end
`endif

endmodule
