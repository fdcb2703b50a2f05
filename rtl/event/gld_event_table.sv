// Event table
//
// A ring of entries, allocated at the tail for every accepted trigger and released in order
// from the head once no chip of the entry is waiting or bound. Each cycle the table merges the
// deadline, quarantine, skip, bind and done requests in that order and answers the bind with
// the merged outcome. Every open entry compares its deadline with the time counter and keeps
// a sticky expired bit, so a long stall cannot wrap the compare.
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
    output logic [NumEntries-1:0]            entry_open,
    output logic [NumEntries-1:0][L1IdW-1:0] entry_l1id,
    output logic [NumEntries-1:0][BcidW-1:0] entry_bcid,
    output logic [    IndexW-1:0]            head_entry,
    output logic [    IndexW-1:0]            tail_entry,
    output logic                             allocate,
    output logic                             release_fire,
    output logic [     L1IdW-1:0]            newest_l1id,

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

    // Release
    output logic     release_valid,
    input  logic     release_ready,
    output release_t release_event
);

  localparam logic [CountW-1:0] FullCount = CountW'(NumEntries);
  localparam int unsigned PendingLimit = 2 * NumEntries;
  localparam int unsigned PendingW = $clog2(PendingLimit + 1);

  // Time
  logic [TimeW-1:0] now_q;

  // Ring
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic full;

  // Entries
  logic [NumEntries-1:0] open_q;
  logic [NumEntries-1:0] expired_q;
  logic [NumEntries-1:0] epoch_bit_q;
  gld_chip_state_e [NumEntries-1:0][NumChips-1:0] state_q;
  gld_chip_state_e [NumEntries-1:0][NumChips-1:0] state_d;
  logic [NumEntries-1:0][L1IdW-1:0] l1id_q;
  logic [NumEntries-1:0][BcidW-1:0] bcid_q;
  logic [NumEntries-1:0][TimeW-1:0] deadline_q;

  // Trigger history
  logic [L1IdW-1:0] newest_trigger_q;
  logic [L1IdW-1:0] newest_accept_q;
  logic [L1IdW-1:0] head_l1id_q;

  // Epoch
  logic epoch_q;
  logic commit_pending_q;
  logic commit_wanted;
  logic commit_take;
  logic epoch_d;
  logic [TimeoutW-1:0] new_timeout;
  logic born_expired;
  logic [TimeW-1:0] new_deadline;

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
  logic [NumEntries-1:0] skip_mask_next;
  gld_chip_state_e look_state_next;
  logic look_expired_next;
  gld_chip_state_e look_state_q;
  logic look_expired_q;
  logic [NumEntries-1:0] skip_mask_q;

  // Release
  logic [NumEntries-1:0] complete;

  // Timeout counting
  logic [NumChips-1:0][NumEntries-1:0] timeout_hit;
  logic [NumChips-1:0][NumEntries-1:0] timeout_hit_q;
  logic [NumChips-1:0][PendingW-1:0] timeout_pending_q;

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Allocation and rejection
  assign full = (count_q == FullCount);
  assign allocate = trigger_valid && !full;
  assign trigger_accepted = allocate;
  assign trigger_rejected = trigger_valid && full;

  // Epoch commit, taken at the next allocation or at once with the table empty
  assign commit_wanted = commit_request || commit_pending_q;
  assign commit_take = commit_wanted && (allocate || (count_q == '0));
  assign epoch_d = epoch_q ^ commit_take;

  // The stored deadline is one edge early, because the sticky bit is set on the edge after the
  // compare. An entry then expires exactly TIMEOUT edges after its accept.
  assign new_timeout = cfg_epoch[epoch_d].timeout;
  assign born_expired = (new_timeout <= TimeoutW'(1'b1));
  assign new_deadline = now_q + TimeW'(new_timeout) - TimeW'(1'b1);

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
          allocate && (tail_q == IndexW'(e)),
          open_q[e],
          quarantine_mark[c],
          born_expired,
          expired_now[e],
          bind_fire && skip_mask[e] && (bind_chip == ChipW'(c)),
          bind_fire && (bind_entry == IndexW'(e)) && (bind_chip == ChipW'(c)),
          done_valid && (done_entry == IndexW'(e)) && (done.chip == ChipW'(c))
        );
        if (allocate && (tail_q == IndexW'(e))) begin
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
  assign look_closing = release_fire && (head_q == lookup_entry);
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
      look_deadline_next = (new_deadline == now_q + 1'b1);
      look_expired_next  = born_expired || look_deadline_next;
    end else begin
      look_deadline_next = open_q[lookup_entry] && !look_closing &&
          (deadline_q[lookup_entry] == now_q + 1'b1);
      look_expired_next = expired_now[lookup_entry] || look_deadline_next;
    end
  end

  assign head_next = release_fire ? head_q + 1'b1 : head_q;
  assign skip_mask_next = ring_before(head_next, lookup_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_state_q   <= ChipWaiting;
      look_expired_q <= 1'b0;
      skip_mask_q    <= '0;
    end else begin
      look_state_q   <= look_state_next;
      look_expired_q <= look_expired_next;
      skip_mask_q    <= skip_mask_next;
    end
  end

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

  assign release_valid = (count_q != '0) && complete[head_q];
  assign release_fire  = release_valid && release_ready;

  always_comb begin
    release_event.entry = head_q;
    release_event.l1id  = l1id_q[head_q];
    release_event.bcid  = bcid_q[head_q];
    release_event.epoch = epoch_bit_q[head_q];
    release_event.state = state_q[head_q];
  end

  // Ring pointers, open bits and entry control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      open_q <= '0;
      expired_q <= '0;
      epoch_bit_q <= '0;
      state_q <= '0;
    end else begin
      if (allocate) begin
        tail_q <= tail_q + 1'b1;
      end
      if (release_fire) begin
        head_q <= head_q + 1'b1;
      end
      if (allocate && !release_fire) begin
        count_q <= count_q + 1'b1;
      end else if (release_fire && !allocate) begin
        count_q <= count_q - 1'b1;
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (allocate && (tail_q == IndexW'(e))) begin
          open_q[e] <= 1'b1;
          expired_q[e] <= born_expired;
          epoch_bit_q[e] <= epoch_d;
        end else begin
          if (release_fire && (head_q == IndexW'(e))) begin
            open_q[e] <= 1'b0;
          end
          expired_q[e] <= expired_now[e];
        end
      end
      state_q <= state_d;
    end
  end

  // Entry fields are not reset, because every use is qualified by the open bit
  always_ff @(posedge clk) begin
    if (allocate) begin
      l1id_q[tail_q] <= trigger.l1id;
      bcid_q[tail_q] <= trigger.bcid;
      deadline_q[tail_q] <= new_deadline;
    end
  end

  // Trigger history and head L1 ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_trigger_q <= '1;
      newest_accept_q <= '1;
      head_l1id_q <= '0;
    end else begin
      if (trigger_valid) begin
        newest_trigger_q <= trigger.l1id;
      end
      if (allocate) begin
        newest_accept_q <= trigger.l1id;
      end
      if ((count_q == '0) && !allocate) begin
        head_l1id_q <= newest_accept_q + 1'b1;
      end else if ((count_q == '0) || (release_fire && (count_q == CountW'(1'b1)))) begin
        // The new entry is the only open one
        head_l1id_q <= allocate ? trigger.l1id : newest_accept_q + 1'b1;
      end else if (release_fire) begin
        head_l1id_q <= l1id_q[head_q+1'b1];
      end
    end
  end

  // Epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
      commit_pending_q <= 1'b0;
    end else begin
      epoch_q <= epoch_d;
      commit_pending_q <= commit_wanted && !commit_take;
    end
  end

  assign old_epoch_open = |(open_q & (epoch_bit_q ^{NumEntries{epoch_q}}));

  // Several entries can time out on one edge, so we count them and report one per cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_hit_q <= '0;
      timeout_pending_q <= '0;
    end else begin
      timeout_hit_q <= timeout_hit;
      for (int unsigned c = 0; c < NumChips; c++) begin
        timeout_pending_q[c] <= timeout_pending_q[c] +
            PendingW'($unsigned($countones(timeout_hit_q[c]))) - PendingW'(timeout[c]);
      end
    end
  end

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
  assign entry_l1id = l1id_q;
  assign entry_bcid = bcid_q;
  assign head_entry = head_q;
  assign tail_entry = tail_q;
  assign newest_l1id = newest_trigger_q;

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

  ring_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) open_q == (full ? '1 : ring_before(
      head_q, tail_q
  )));

  ring_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q - head_q == IndexW'(count_q));

  // Release the head, and hold it until taken
  release_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> open_q[head_q]);

  release_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready |=> release_valid && $stable(
      release_event
  ));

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
