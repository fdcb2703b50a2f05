// Event table
//
// A ring of 64 entries, allocated at the tail on every accepted trigger and
// released in order from the head once no chip is waiting or bound. The table
// is the only place where entry state changes. Each cycle it merges the
// deadline, quarantine, skip, bind and done requests in that order, and it
// answers the bind with the merged outcome. Every open entry compares its
// deadline with the time counter each cycle and keeps a sticky expired bit, so
// the deadline takes effect on its exact edge in every entry and no stall can
// wrap the comparison.
module gld_event_table
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter type trigger_t   = gld_trigger_t,
    parameter type done_t      = gld_done_t,
    parameter type release_t   = gld_release_t,
    parameter type cfg_t       = gld_cfg_t,
    parameter type apply_req_t = gld_apply_req_t,
    parameter type apply_rsp_t = gld_apply_rsp_t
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
    input  logic                       trigger_valid,
    input  trigger_t                   trigger,
    output logic                       trigger_accepted,
    output logic                       trigger_rejected,
    output logic     [EntryCountW-1:0] open_entries,

    // Matcher view of the entries
    output logic [Entries-1:0]            entry_open,
    output logic [Entries-1:0][L1IdW-1:0] entry_l1id,
    output logic [Entries-1:0][BcidW-1:0] entry_bcid,
    output logic [ EntryW-1:0]            head_entry,
    output logic [ EntryW-1:0]            tail_entry,
    output logic                          allocate,
    output logic                          release_fire,
    output logic [  L1IdW-1:0]            newest_l1id,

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
    input  logic  [NumChips-1:0][EntryW-1:0] writer_entry,
    output logic  [NumChips-1:0]             writer_truncate,
    input  logic                             done_valid,
    input  done_t                            done,

    // Release
    output logic     release_valid,
    input  logic     release_ready,
    output release_t release_event
);

  localparam int unsigned PendingW = EntryCountW + 1;
  localparam logic [EntryCountW-1:0] FullCount = EntryCountW'(Entries);

  // Time
  logic [TimeW-1:0] now_q;

  // Ring
  logic [EntryW-1:0] head_q;
  logic [EntryW-1:0] tail_q;
  logic [EntryCountW-1:0] count_q;
  logic full;

  // Entries: control state is reset, fields are qualified by the open bit
  logic [Entries-1:0] open_q;
  logic [Entries-1:0] expired_q;
  logic [Entries-1:0] epoch_bit_q;
  gld_chip_state_e [Entries-1:0][NumChips-1:0] state_q;
  gld_chip_state_e [Entries-1:0][NumChips-1:0] state_d;
  logic [Entries-1:0][L1IdW-1:0] l1id_q;
  logic [Entries-1:0][BcidW-1:0] bcid_q;
  logic [Entries-1:0][TimeW-1:0] deadline_q;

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
  logic [Entries-1:0] deadline_hit;
  logic [Entries-1:0] expired_now;

  // Bind apply
  logic [ChipW-1:0] bind_chip;
  logic [EntryW-1:0] bind_entry;
  gld_chip_state_e bind_state;
  logic bind_live;
  logic bind_older;
  gld_bind_result_e bind_result;
  logic bind_fire;
  logic bind_open;
  logic bind_slip;
  logic [Entries-1:0] below_bind;
  logic [Entries-1:0] from_head;
  logic [Entries-1:0] skip_mask;
  logic [NumChips-1:0] quarantine_mark;

  // Release
  logic [Entries-1:0] complete;

  // Timeout counting
  logic [NumChips-1:0][Entries-1:0] timeout_hit;
  logic [NumChips-1:0][Entries-1:0] timeout_hit_q;
  logic [NumChips-1:0][PendingW-1:0] timeout_pending_q;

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

  // The deadline edge is TIMEOUT after the accept edge, one edge before this one
  assign new_timeout = cfg_epoch[epoch_d].timeout;
  assign born_expired = (new_timeout <= TimeoutW'(1'b1));
  assign new_deadline = now_q + TimeW'(new_timeout) - TimeW'(1'b1);

  // Deadline compare in every entry
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      deadline_hit[e] = open_q[e] && (deadline_q[e] == now_q);
      expired_now[e]  = expired_q[e] || deadline_hit[e];
    end
  end

  // Bind classification on the state before this edge and the requests of this edge
  assign bind_chip  = apply_req.chip;
  assign bind_entry = apply_req.entry;
  assign bind_state = state_q[bind_entry][bind_chip];
  assign bind_live  = apply_req.hit && !apply_req.stale;
  assign bind_older = $signed(apply_req.l1id - head_l1id_q) < 0;

  always_comb begin
    if (chip_excluded[bind_chip] || apply_req.excluded) begin
      bind_result = BindQuarantined;
    end else if (bind_live && (bind_state == ChipQuarantined)) begin
      bind_result = BindQuarantined;
    end else if (bind_live && ((bind_state == ChipTimedOut) ||
                               ((bind_state == ChipWaiting) && expired_now[bind_entry]))) begin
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

  // Bound and slip outcomes written out apart from the priority chain, so the age compare
  // of a bind that missed stays off the entry state
  assign bind_open = apply_valid && !chip_excluded[bind_chip] && !apply_req.excluded && bind_live
      && (bind_state == ChipWaiting) && !expired_now[bind_entry];
  assign bind_fire = bind_open && apply_req.bcid_match;
  assign bind_slip = bind_open && !apply_req.bcid_match && apply_req.slip_match;

  always_comb begin
    apply_rsp.result = bind_result;
    apply_rsp.entry  = bind_live ? bind_entry : '0;
    apply_rsp.epoch  = bind_live ? epoch_bit_q[bind_entry] : epoch_q;
  end

  // Entries older than the bound one, between the head and it on the ring
  assign below_bind = (Entries'(1'b1) << bind_entry) - Entries'(1'b1);
  assign from_head  = ~((Entries'(1'b1) << head_q) - Entries'(1'b1));
  assign skip_mask  = (head_q <= bind_entry) ? (below_bind & from_head) : (below_bind | from_head);

  // A slip quarantines its chip in the same step
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      slip[c] = bind_slip && (bind_chip == ChipW'(c));
      quarantine_mark[c] = chip_excluded[c] || slip[c];
    end
  end

  // Entry state merge: deadline, quarantine, skip, bind, and done on bound chips
  always_comb begin
    state_d = state_q;
    timeout_hit = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned c = 0; c < NumChips; c++) begin
        if (allocate && (tail_q == EntryW'(e))) begin
          if (quarantine_mark[c]) begin
            state_d[e][c] = ChipQuarantined;
          end else if (born_expired) begin
            state_d[e][c] = ChipTimedOut;
            timeout_hit[c][e] = 1'b1;
          end else begin
            state_d[e][c] = ChipWaiting;
          end
        end else if (open_q[e]) begin
          if (state_q[e][c] == ChipWaiting) begin
            if (expired_now[e]) begin
              state_d[e][c] = ChipTimedOut;
              timeout_hit[c][e] = 1'b1;
            end else if (quarantine_mark[c]) begin
              state_d[e][c] = ChipQuarantined;
            end else if (bind_fire && skip_mask[e] && (bind_chip == ChipW'(c))) begin
              state_d[e][c] = ChipSkipped;
            end else if (bind_fire && (bind_entry == EntryW'(e)) && (bind_chip == ChipW'(c))) begin
              state_d[e][c] = ChipBound;
            end
          end else if (state_q[e][c] == ChipBound) begin
            if (done_valid && (done.entry == EntryW'(e)) && (done.chip == ChipW'(c))) begin
              state_d[e][c] = ChipDone;
            end
          end
        end
      end
    end
  end

  // Release of the complete head
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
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
      for (int unsigned e = 0; e < Entries; e++) begin
        if (allocate && (tail_q == EntryW'(e))) begin
          open_q[e] <= 1'b1;
          expired_q[e] <= born_expired;
          epoch_bit_q[e] <= epoch_d;
        end else begin
          if (release_fire && (head_q == EntryW'(e))) begin
            open_q[e] <= 1'b0;
          end
          expired_q[e] <= expired_now[e];
        end
      end
      state_q <= state_d;
    end
  end

  // Entry fields, written at allocation
  always_ff @(posedge clk) begin
    if (allocate) begin
      l1id_q[tail_q] <= trigger.l1id;
      bcid_q[tail_q] <= trigger.bcid;
      deadline_q[tail_q] <= new_deadline;
    end
  end

  // Newest trigger, newest accept and the head L1 ID for the late test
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
      end else if ((count_q == '0) || (release_fire && (count_q == EntryCountW'(1'b1)))) begin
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

  assign old_epoch_open = |(open_q & (epoch_bit_q ^{Entries{epoch_q}}));

  // Timeouts can land in several entries on one edge, so they are summed and
  // handed out one per cycle.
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

  // Writer truncation, a level while the entry is past its deadline or the chip is out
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
  // Ring
  count_matches_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == EntryCountW'($unsigned(
      $countones(open_q)
  )));

  no_allocate_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> !full && !open_q[tail_q]);

  // Release only the complete head, and hold it until taken
  release_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_fire |-> open_q[head_q] && complete[head_q] && (release_event.entry == head_q));

  release_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready |=> release_valid && $stable(
      release_event
  ));

  // Done only for a bound chip of an open entry
  done_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> open_q[done.entry] && (state_q[done.entry][done.chip] == ChipBound));

  // A bound chip leaves bound only by its done
  for (genvar e = 0; e < Entries; e++) begin : g_bound_check
    for (genvar c = 0; c < NumChips; c++) begin : g_chip
      bound_until_done_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          open_q[e] && (state_q[e][c] == ChipBound) &&
          !(done_valid && (done.entry == EntryW'($unsigned(
          e
      ))) && (done.chip == ChipW'($unsigned(
          c
      )))) |=> open_q[e] && (state_q[e][c] == ChipBound));
    end
  end

  // A bind lands only on a waiting chip of an open entry
  bind_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_fire |-> open_q[bind_entry] && (bind_state == ChipWaiting) && !expired_now[bind_entry]);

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
        timeout_pending_q[c] <= PendingW'(2 * Entries));
  end
`endif

endmodule
