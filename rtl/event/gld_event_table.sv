// Event table
//
// A ring of entries, allocated at the tail for every accepted trigger, each fixed to an uplink
// by its L1 ID and its epoch's map. A release pointer per uplink walks the ring one entry a
// cycle, passes over the other uplink's entries and offers its own in order once no chip is
// waiting or bound, and a slot is freed when it reaches the head released. Each cycle the table
// merges the deadline, quarantine, skip, bind and done requests in that order and answers the
// bind with the merged outcome, and every allocated entry compares its own deadline with the
// time counter into a sticky expired bit.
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

  localparam logic [CountW-1:0] FullCount = CountW'(NumEntries);
  localparam int unsigned PendingLimit = 2 * NumEntries;
  localparam int unsigned PendingW = $clog2(PendingLimit + 1);
  localparam logic [TimeoutW-1:0] NextEdgeTimeout = TimeoutW'(2);

  // Entry control state
  typedef struct packed {
    logic open;
    logic released;
    gld_uplink_t uplink;
    logic expired;
    logic epoch;
    gld_chip_state_e [NumChips-1:0] state;
  } entry_state_t;

  // Full and empty flags of the ring
  typedef struct packed {
    logic full;
    logic empty;
  } occupancy_t;

  localparam occupancy_t OccupancyReset = '{full: 1'b0, empty: 1'b1};

  // Entry fields, written at allocation
  typedef struct packed {
    logic [L1IdW-1:0] l1id;
    logic [BcidW-1:0] bcid;
    logic [TimeW-1:0] deadline;
  } entry_fields_t;

  // Time
  logic [TimeW-1:0] now_q;
  logic [TimeW-1:0] now_next;

  // Ring
  logic [IndexW-1:0] head_q;
  logic [NumEntries-1:0] head_mask_q;
  logic [NumEntries-1:0] head_mask_step;
  logic [NumEntries-1:0] head_mask_next;
  logic [NumEntries-1:0] head_at;
  logic [NumEntries-1:0] head_step_at;
  logic [IndexW-1:0] tail_q;
  logic [IndexW-1:0] tail_next;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  occupancy_t occupancy_q;
  occupancy_t occupancy_next;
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
  entry_fields_t fields_next;

  // Trigger history
  logic [L1IdW-1:0] newest_trigger_q;
  logic [L1IdW-1:0] newest_accept_q;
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

  // Deadline
  logic [NumEntries-1:0] deadline_hit;
  logic [NumEntries-1:0] expired_now;

  // Bind apply
  logic [ChipW-1:0] bind_chip;
  logic [IndexW-1:0] bind_entry;
  gld_chip_state_e bind_state;
  logic bind_expired;
  logic bind_live;
  logic bind_older;
  gld_bind_result_e bind_result;
  logic bind_fire;
  logic bind_open;
  logic bind_slip;
  logic [NumEntries-1:0] skip_mask;
  logic [NumChips-1:0] quarantine_mark;

  // Bind lookup and done
  logic [IndexW-1:0] done_entry;
  logic look_allocated;
  logic look_closing;
  logic look_skip;
  logic look_bound;
  logic look_done;
  logic look_deadline_next;
  logic [IndexW-1:0] head_next;
  logic [NumEntries-1:0] lookup_mask;
  logic [NumEntries-1:0] skip_mask_stay;
  logic [NumEntries-1:0] skip_mask_step;
  logic [NumEntries-1:0] skip_mask_next;
  gld_chip_state_e look_state_next;
  logic look_expired_next;
  gld_chip_state_e look_state_q;
  logic look_expired_q;
  logic [NumEntries-1:0] skip_mask_q;

  // Release pointers
  logic [NumEntries-1:0] complete;
  logic [NumUplinks-1:0][NumEntries-1:0] offered;
  logic [NumUplinks-1:0][NumEntries-1:0] passed;
  logic [NumUplinks-1:0][IndexW-1:0] pointer_q;
  logic [NumUplinks-1:0][IndexW-1:0] pointer_next;
  logic [NumUplinks-1:0][NumEntries-1:0] pointer_at;
  logic [NumUplinks-1:0][NumEntries-1:0] pointer_at_step;
  logic [NumUplinks-1:0][NumEntries-1:0] pointer_at_next;
  logic [NumUplinks-1:0] pointer_pass;
  logic [NumUplinks-1:0] pointer_last;
  logic [NumUplinks-1:0] pointer_step;
  logic [NumUplinks-1:0] offer_at_head;
  logic [NumEntries-1:0] release_mark;
  logic head_released;

  // Timeout counting
  logic [NumChips-1:0][NumEntries-1:0] timeout_hit;
  logic [NumChips-1:0][NumEntries-1:0] timeout_hit_q;
  logic [NumChips-1:0][PendingW-1:0] timeout_pending_q;
  logic [NumChips-1:0][PendingW-1:0] timeout_pending_next;

  // Upset report
  logic now_mismatch;
  logic head_mismatch;
  logic head_mask_mismatch;
  logic [NumUplinks-1:0] pointer_mismatch;
  logic [NumUplinks-1:0] pointer_at_mismatch;
  logic tail_mismatch;
  logic count_mismatch;
  logic occupancy_mismatch;
  logic [NumEntries-1:0] entry_state_mismatch;
  logic [NumEntries-1:0] entry_fields_mismatch;
  logic newest_trigger_mismatch;
  logic newest_accept_mismatch;
  logic head_l1id_mismatch;
  logic epoch_mismatch;
  logic commit_pending_mismatch;
  logic look_state_mismatch;
  logic look_expired_mismatch;
  logic skip_mask_mismatch;
  logic timeout_hit_mismatch;
  logic timeout_pending_mismatch;

  // Entries from the head up to but not including the given one, on the ring
  function automatic logic [NumEntries-1:0] ring_before(input logic [IndexW-1:0] head,
                                                        input logic [IndexW-1:0] entry);
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (head <= entry) begin
        ring_before[e] = (IndexW'(e) >= head) && (IndexW'(e) < entry);
      end else begin
        ring_before[e] = (IndexW'(e) >= head) || (IndexW'(e) < entry);
      end
    end
  endfunction

  // Entries at or above the given one
  function automatic logic [NumEntries-1:0] at_or_above(input logic [IndexW-1:0] entry);
    for (int unsigned e = 0; e < NumEntries; e++) begin
      at_or_above[e] = IndexW'(e) >= entry;
    end
  endfunction

  // Next state of one chip in one entry, in the merge order
  function automatic gld_chip_state_e merged_state(
      input gld_chip_state_e state, input logic allocated, input logic open, input logic quarantine,
      input logic expired_at_birth, input logic expired, input logic skip, input logic bound,
      input logic done_here);
    merged_state = state;
    if (allocated) begin
      if (quarantine) begin
        merged_state = ChipQuarantined;
      end else if (expired_at_birth) begin
        merged_state = ChipTimedOut;
      end else begin
        merged_state = ChipWaiting;
      end
    end else if (open) begin
      if (state == ChipWaiting) begin
        if (expired) begin
          merged_state = ChipTimedOut;
        end else if (quarantine) begin
          merged_state = ChipQuarantined;
        end else if (skip) begin
          merged_state = ChipSkipped;
        end else if (bound) begin
          merged_state = ChipBound;
        end
      end else if (state == ChipBound) begin
        if (done_here) begin
          merged_state = ChipDone;
        end
      end
    end
  endfunction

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
  assign full = occupancy_q.full;
  assign empty = occupancy_q.empty;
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

  // Deadline compare in every entry
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      deadline_hit[e] = open_q[e] && (deadline_q[e] == now_q);
      expired_now[e]  = expired_q[e] || deadline_hit[e];
    end
  end

  // The struct ports carry entry numbers of the package width, of which a smaller table
  // takes the low bits and returns them zero-extended.
  assign bind_entry = apply_req.entry[IndexW-1:0];
  assign done_entry = done.entry[IndexW-1:0];

  // Bind classification
  assign bind_chip = apply_req.chip;
  assign bind_state = look_state_q;
  assign bind_expired = look_expired_q;
  assign bind_live = apply_req.hit && !apply_req.stale;
  assign bind_older = $signed(apply_req.l1id - head_l1id_q) < 0;

  always_comb begin
    if (chip_excluded[bind_chip] || apply_req.excluded) begin
      bind_result = BindQuarantined;
    end else if (bind_live && (bind_state == ChipQuarantined)) begin
      bind_result = BindQuarantined;
    end else if (bind_live && ((bind_state == ChipTimedOut) ||
                               ((bind_state == ChipWaiting) && bind_expired))) begin
      bind_result = BindLate;
    end else if (!bind_live && (apply_req.hit || bind_older)) begin
      // A matched entry released since the compare is now older than the head
      bind_result = BindLate;
    end else if (!bind_live) begin
      bind_result = BindRejected;
    end else if (bind_state != ChipWaiting) begin
      bind_result = BindDuplicate;
    end else if (!apply_req.bcid_match) begin
      bind_result = apply_req.slip_match ? BindSlip : BindDesync;
    end else begin
      bind_result = BindBound;
    end
  end

  // Bound and slip are decoded apart from the priority chain to keep the age compare of a
  // missed bind off the entry state path.
  assign bind_open = apply_valid && !chip_excluded[bind_chip] && !apply_req.excluded && bind_live
      && (bind_state == ChipWaiting) && !bind_expired;
  assign bind_fire = bind_open && apply_req.bcid_match;
  assign bind_slip = bind_open && !apply_req.bcid_match && apply_req.slip_match;

  always_comb begin
    apply_rsp.result = bind_result;
    apply_rsp.entry  = bind_live ? bind_entry : '0;
    apply_rsp.epoch  = bind_live ? epoch_bit_q[bind_entry] : epoch_q;
  end

  // Entries skipped by the bind
  assign skip_mask = skip_mask_q;

  // Slip and quarantine
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      slip[c] = bind_slip && (bind_chip == ChipW'(c));
      quarantine_mark[c] = chip_excluded[c] || slip[c];
    end
  end

  // Entry state merge
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      for (int unsigned c = 0; c < NumChips; c++) begin
        state_d[e][c] = merged_state(
          state_q[e][c],
          allocate_at[e],
          open_q[e],
          quarantine_mark[c],
          born_expired,
          expired_now[e],
          bind_fire && skip_mask[e] && (bind_chip == ChipW'(c)),
          bind_fire && (bind_entry == IndexW'(e)) && (bind_chip == ChipW'(c)),
          done_valid && (done_entry == IndexW'(e)) && (done.chip == ChipW'(c))
        );
        if (allocate_at[e]) begin
          timeout_hit[c][e] = !quarantine_mark[c] && born_expired;
        end else begin
          timeout_hit[c][e] = open_q[e] && (state_q[e][c] == ChipWaiting) && expired_now[e];
        end
      end
    end
  end

  // We read the next request's chip state and deadline a cycle ahead and merge in the
  // requests of this edge, which keeps the table index off the apply path.
  assign look_allocated = allocate && (tail_q == lookup_entry);
  assign look_closing = free && (head_q == lookup_entry);
  assign look_skip = bind_fire && skip_mask[lookup_entry] && (bind_chip == lookup_chip);
  assign look_bound = bind_fire && (bind_entry == lookup_entry) && (bind_chip == lookup_chip);
  assign look_done = done_valid && (done_entry == lookup_entry) && (done.chip == lookup_chip);

  assign look_state_next = merged_state(
      state_q[lookup_entry][lookup_chip],
      look_allocated,
      open_q[lookup_entry],
      quarantine_mark[lookup_chip],
      born_expired,
      expired_now[lookup_entry],
      look_skip,
      look_bound,
      look_done
  );

  always_comb begin
    if (look_allocated) begin
      // A new deadline equals the next time only for a timeout of two. Comparing the timeout
      // keeps the deadline adder off this path.
      look_deadline_next = (new_timeout == NextEdgeTimeout);
      look_expired_next  = born_expired || look_deadline_next;
    end else begin
      look_deadline_next = open_q[lookup_entry] && !look_closing &&
          (deadline_q[lookup_entry] == now_q + 1'b1);
      look_expired_next = expired_now[lookup_entry] || look_deadline_next;
    end
  end

  assign head_next = free ? head_q + 1'b1 : head_q;

  // The skip mask is built from the registered head mask for both outcomes of the release, and
  // the release only picks one. On the ring from head h, entry e is before l exactly when
  // (e >= h) ^ (e >= l) ^ (h > l), and h > l when bit l of the head mask is clear.
  assign lookup_mask = at_or_above(lookup_entry);
  assign skip_mask_stay = head_mask_q ^ lookup_mask ^ {NumEntries{!head_mask_q[lookup_entry]}};
  assign skip_mask_step = head_mask_step ^ lookup_mask
      ^ {NumEntries{!head_mask_step[lookup_entry]}};
  assign skip_mask_next = free ? skip_mask_step : skip_mask_stay;

  gld_tmr_reg #(
      .T          (gld_chip_state_e),
      .RESET_VALUE(ChipWaiting)
  ) u_tmr_look_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (look_state_next),
      .value   (look_state_q),
      .mismatch(look_state_mismatch)
  );

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_look_expired (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (look_expired_next),
      .value   (look_expired_q),
      .mismatch(look_expired_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumEntries-1:0])
  ) u_tmr_skip_mask (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (skip_mask_next),
      .value   (skip_mask_q),
      .mismatch(skip_mask_mismatch)
  );

  // Release
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      complete[e] = 1'b1;
      for (int unsigned c = 0; c < NumChips; c++) begin
        if ((state_q[e][c] == ChipWaiting) || (state_q[e][c] == ChipBound)) begin
          complete[e] = 1'b0;
        end
      end
    end
  end

  // Ring pointers and count
  assign tail_next = allocate ? tail_q + 1'b1 : tail_q;

  always_comb begin
    count_next = count_q;
    if (allocate && !free) begin
      count_next = count_q + 1'b1;
    end else if (free && !allocate) begin
      count_next = count_q - 1'b1;
    end
  end

  gld_tmr_reg #(
      .T(logic [IndexW-1:0])
  ) u_tmr_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (head_next),
      .value   (head_q),
      .mismatch(head_mismatch)
  );

  // Head mask, the entries at or above the head. It stands beside the head pointer so that the
  // skip mask and the next head's L1 ID need no decode of the pointer. One step of the head
  // shifts the mask up, and the step from the last entry fills it.
  assign head_at = head_mask_q & ~{head_mask_q[NumEntries-2:0], 1'b0};
  assign head_mask_step = head_mask_q[NumEntries-2] ? {head_mask_q[NumEntries-2:0], 1'b0} : '1;
  assign head_step_at = head_mask_step & ~{head_mask_step[NumEntries-2:0], 1'b0};
  assign head_mask_next = free ? head_mask_step : head_mask_q;

  gld_tmr_reg #(
      .T          (logic [NumEntries-1:0]),
      .RESET_VALUE('1)
  ) u_tmr_head_mask (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (head_mask_next),
      .value   (head_mask_q),
      .mismatch(head_mask_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [IndexW-1:0])
  ) u_tmr_tail (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (tail_next),
      .value   (tail_q),
      .mismatch(tail_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [CountW-1:0])
  ) u_tmr_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (count_next),
      .value   (count_q),
      .mismatch(count_mismatch)
  );

  // We keep full and empty as flags beside the count. The vote and compare of the count would
  // otherwise lead the allocation, and with it the epoch and deadline of a new entry.
  always_comb begin
    occupancy_next = occupancy_q;
    if (allocate && !free) begin
      occupancy_next.full  = (count_q == FullCount - 1'b1);
      occupancy_next.empty = 1'b0;
    end else if (free && !allocate) begin
      occupancy_next.full  = 1'b0;
      occupancy_next.empty = (count_q == CountW'(1'b1));
    end
  end

  gld_tmr_reg #(
      .T          (occupancy_t),
      .RESET_VALUE(OccupancyReset)
  ) u_tmr_occupancy (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (occupancy_next),
      .value   (occupancy_q),
      .mismatch(occupancy_mismatch)
  );

  // Each pointer offers the unreleased entry of its own uplink that it stands on, and passes
  // over an allocated entry of the other uplink or one already released. The open bit stands
  // for a count above zero and keeps the count off the release handshake, which returns from
  // the scheduler as release_ready within the same cycle.
  always_comb begin
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        offered[u][e] = open_q[e] && !released_q[e] && (uplink_q[e] == UplinkW'(u)) && complete[e];
        passed[u][e]  = open_q[e] && (released_q[e] || (uplink_q[e] != UplinkW'(u)));
      end
    end
  end

  for (genvar u = 0; u < NumUplinks; u++) begin : g_pointer
    logic [L1IdW-1:0] release_l1id;
    logic [BcidW-1:0] release_bcid;
    logic release_epoch;
    logic [NumChips-1:0][$bits(gld_chip_state_e)-1:0] release_state;

    assign release_valid[u] = |(offered[u] & pointer_at[u]);
    assign release_fire[u] = release_valid[u] && release_ready[u];
    assign pointer_pass[u] = |(passed[u] & pointer_at[u]);
    assign offer_at_head[u] = |(offered[u] & pointer_at[u] & head_at);

    // A pointer on the newest entry of a full ring holds, because one step more would land on
    // the head and read as the oldest entry again. The step is taken once the head frees.
    assign pointer_at_step[u] = {pointer_at[u][NumEntries-2:0], pointer_at[u][NumEntries-1]};
    assign pointer_last[u] = |(pointer_at_step[u] & head_at);
    assign pointer_step[u] = (pointer_pass[u] || release_fire[u]) && !pointer_last[u];
    assign pointer_next[u] = pointer_step[u] ? pointer_q[u] + 1'b1 : pointer_q[u];
    assign pointer_at_next[u] = pointer_step[u] ? pointer_at_step[u] : pointer_at[u];

    gld_tmr_reg #(
        .T(logic [IndexW-1:0])
    ) u_tmr_pointer (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (pointer_next[u]),
        .value   (pointer_q[u]),
        .mismatch(pointer_mismatch[u])
    );

    // The one-hot copy of the pointer selects the fields without a decode
    gld_tmr_reg #(
        .T          (logic [NumEntries-1:0]),
        .RESET_VALUE(NumEntries'(1))
    ) u_tmr_pointer_at (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (pointer_at_next[u]),
        .value   (pointer_at[u]),
        .mismatch(pointer_at_mismatch[u])
    );

    // Entry fields at the pointer
    always_comb begin
      release_l1id  = '0;
      release_bcid  = '0;
      release_epoch = 1'b0;
      release_state = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        release_l1id |= {L1IdW{pointer_at[u][e]}} & l1id_q[e];
        release_bcid |= {BcidW{pointer_at[u][e]}} & bcid_q[e];
        release_epoch |= pointer_at[u][e] & epoch_bit_q[e];
        release_state |= {$bits(
            release_state
        ) {pointer_at[u][e]}} & $bits(
            release_state
        )'(state_q[e]);
      end
    end

    always_comb begin
      release_event[u].entry = pointer_q[u];
      release_event[u].l1id  = release_l1id;
      release_event[u].bcid  = release_bcid;
      release_event[u].epoch = release_epoch;
      for (int unsigned c = 0; c < NumChips; c++) begin
        release_event[u].state[c] = gld_chip_state_e'(release_state[c]);
      end
    end
  end

  // Entries released on this edge
  always_comb begin
    release_mark = '0;
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      release_mark |= {NumEntries{release_fire[u]}} & pointer_at[u];
    end
  end

  // The head slot is freed once released, on the edge of its release at the earliest. The
  // ready of each uplink comes late in the cycle, so it meets the rest in the last gate.
  assign head_released = |(released_q & head_at);
  assign free = head_released || |(release_ready & offer_at_head);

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
  assign fields_next.deadline = new_deadline;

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
    assign deadline_q[e] = fields_value.deadline;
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

  gld_tmr_reg #(
      .T          (logic [L1IdW-1:0]),
      .RESET_VALUE('1)
  ) u_tmr_newest_accept (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (allocate),
      .next    (trigger.l1id),
      .value   (newest_accept_q),
      .mismatch(newest_accept_mismatch)
  );

  // Head L1 ID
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
      head_l1id_next = newest_accept_q + 1'b1;
    end else if (empty || (free && (count_q == CountW'(1'b1)))) begin
      // The new entry is the only open one
      head_l1id_next = allocate ? trigger.l1id : newest_accept_q + 1'b1;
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

  // A released entry of the old epoch is counted by the scheduler instead
  assign old_epoch_open = |(open_q & ~released_q & (epoch_bit_q ^{NumEntries{epoch_q}}));

  // Several entries can time out on one edge, so we count them and report one per cycle.
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      timeout_pending_next[c] = timeout_pending_q[c] +
          PendingW'($unsigned($countones(timeout_hit_q[c]))) - PendingW'(timeout[c]);
    end
  end

  gld_tmr_reg #(
      .T(logic [NumChips-1:0][NumEntries-1:0])
  ) u_tmr_timeout_hit (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (timeout_hit),
      .value   (timeout_hit_q),
      .mismatch(timeout_hit_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumChips-1:0][PendingW-1:0])
  ) u_tmr_timeout_pending (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (timeout_pending_next),
      .value   (timeout_pending_q),
      .mismatch(timeout_pending_mismatch)
  );

  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      timeout[c] = (timeout_pending_q[c] != '0);
    end
  end

  // Writer truncation
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      writer_truncate[c] = writer_active[c] && (expired_q[writer_entry[c]] || chip_excluded[c]);
    end
  end

  // Outputs
  assign epoch = epoch_q;
  assign open_entries = count_q;
  assign entry_open = open_q;
  assign entry_released = released_q;
  assign entry_l1id = l1id_q;
  assign entry_bcid = bcid_q;
  assign tail_entry = tail_q;
  assign release_entry = pointer_q;
  assign newest_l1id = newest_trigger_q;

  // Upset report
  assign tmr_mismatch = |{
    now_mismatch,
    head_mismatch,
    head_mask_mismatch,
    pointer_mismatch,
    pointer_at_mismatch,
    tail_mismatch,
    count_mismatch,
    occupancy_mismatch,
    entry_state_mismatch,
    entry_fields_mismatch,
    newest_trigger_mismatch,
    newest_accept_mismatch,
    head_l1id_mismatch,
    epoch_mismatch,
    commit_pending_mismatch,
    look_state_mismatch,
    look_expired_mismatch,
    skip_mask_mismatch,
    timeout_hit_mismatch,
    timeout_pending_mismatch
  };

`ifndef SYNTHESIS
  // Ring size. The pointers wrap by overflow, and the struct ports can name at most Entries.
  if ((NumEntries != 2 ** IndexW) || (NumEntries < 2) || (NumEntries > Entries)) begin : g_size
    $error("NumEntries must be a power of two from 2 to Entries");
  end

  // Ring
  count_matches_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == CountW'($unsigned(
      $countones(open_q)
  )));

  occupancy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full == (count_q == FullCount)) && (empty == (count_q == '0)));

  ring_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) open_q == (full ? '1 : ring_before(
      head_q, tail_q
  )));

  head_mask_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_mask_q == at_or_above(head_q));

  ring_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q - head_q == IndexW'(count_q));

  // Released entries hold a slot, and a slot leaves at the head once released
  released_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) (released_q & ~open_q) == '0);

  free_released_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      free |-> open_q[head_q] && (released_q[head_q] || release_mark[head_q]));

  // Each pointer stays between the head and the tail with no unreleased entry of its uplink
  // behind it, offers the entry it stands on, and holds the offer until taken
  for (genvar u = 0; u < NumUplinks; u++) begin : g_pointer_check
    logic [NumEntries-1:0] waiting_own;
    logic [IndexW-1:0] position;

    assign position = pointer_q[u] - head_q;

    always_comb begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        waiting_own[e] = open_q[e] && !released_q[e] && (uplink_q[e] == UplinkW'(u));
      end
    end

    pointer_at_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        pointer_at[u] == (NumEntries'(1) << pointer_q[u]));

    pointer_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) full || (CountW'(position) <= count_q));

    pointer_order_a :
    assert property (@(posedge clk) disable iff (!rst_n) (ring_before(
        head_q, pointer_q[u]
    ) & waiting_own) == '0);

    release_offer_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[u] == (waiting_own[pointer_q[u]] && complete[pointer_q[u]]));

    release_fields_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (release_event[u].l1id == l1id_q[pointer_q[u]])
        && (release_event[u].bcid == bcid_q[pointer_q[u]])
        && (release_event[u].epoch == epoch_bit_q[pointer_q[u]])
        && (release_event[u].state == state_q[pointer_q[u]]));

    release_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[u] && !release_ready[u] |=> release_valid[u] && $stable(
        release_event[u]
    ));
  end

  // The matcher marks a hit on a released entry stale, so the header is late
  released_stale_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid && apply_req.hit && released_q[bind_entry] |-> apply_req.stale);

  // Done only for a bound chip of an open entry
  done_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> open_q[done_entry] && (state_q[done_entry][done.chip] == ChipBound));

  // A bound chip leaves bound only by its done
  for (genvar e = 0; e < NumEntries; e++) begin : g_bound_check
    for (genvar c = 0; c < NumChips; c++) begin : g_chip
      bound_until_done_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          open_q[e] && (state_q[e][c] == ChipBound) &&
          !(done_valid && (done_entry == IndexW'($unsigned(
          e
      ))) && (done.chip == ChipW'($unsigned(
          c
      )))) |=> open_q[e] && (state_q[e][c] == ChipBound));
    end
  end

  // A bind lands only on a waiting chip of an open entry
  bind_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_fire |-> open_q[bind_entry] && (state_q[bind_entry][bind_chip] == ChipWaiting)
      && !expired_now[bind_entry]);

  // The looked-up state and deadline agree with the table
  lookup_forward_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid |-> (bind_state == state_q[bind_entry][bind_chip])
      && (bind_expired == expired_now[bind_entry]) && (skip_mask == ring_before(
      head_q, bind_entry
  )));

  // The written-out outcomes agree with the chain
  bind_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid |-> (bind_fire == (bind_result == BindBound))
      && (bind_slip == (bind_result == BindSlip)));

  epoch_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_d == (epoch_q ^ commit_take));

  // Commits are refused upstream while one is pending
  commit_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_request |-> !commit_pending_q);

  for (genvar c = 0; c < NumChips; c++) begin : g_pending_check
    timeout_pending_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        timeout_pending_q[c] <= PendingW'(PendingLimit));
  end
`endif

endmodule
