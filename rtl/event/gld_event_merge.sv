// Event table merge
//
// Each cycle we merge the allocation, deadline, quarantine, skip, bind and done requests into
// the next chip states of every entry, in that order of priority. The bind is classified
// against the chip state and deadline read a cycle ahead at the lookup entry, and answered
// with the merged outcome. Chips that time out are counted and reported one a cycle.
module gld_event_merge
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter  int unsigned NumEntries  = Entries,
    localparam int unsigned IndexW      = $clog2(NumEntries),
    parameter  type         done_t      = gld_done_t,
    parameter  type         apply_req_t = gld_apply_req_t,
    parameter  type         apply_rsp_t = gld_apply_rsp_t
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Entries
    input  logic            [NumEntries-1:0]               open_q,
    input  logic            [NumEntries-1:0]               released_q,
    input  gld_chip_state_e [NumEntries-1:0][NumChips-1:0] state_q,
    input  logic            [NumEntries-1:0][   TimeW-1:0] deadline_q,
    input  logic            [NumEntries-1:0]               store_at,
    input  logic            [     TimeW-1:0]               store_deadline,
    input  logic            [NumEntries-1:0]               epoch_bit_q,
    input  logic            [NumEntries-1:0]               expired_now,
    output gld_chip_state_e [NumEntries-1:0][NumChips-1:0] state_d,

    // Allocation
    input logic                  allocate,
    input logic [NumEntries-1:0] allocate_at,
    input logic [    IndexW-1:0] tail_q,
    input logic [  TimeoutW-1:0] new_timeout,
    input logic                  born_expired,

    // Ring and time
    input logic [    IndexW-1:0] head_q,
    input logic [NumEntries-1:0] head_mask_q,
    input logic [NumEntries-1:0] head_mask_step,
    input logic                  free,
    input logic [     TimeW-1:0] now_q,
    input logic                  epoch_q,
    input logic [     L1IdW-1:0] head_l1id_q,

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
    input logic  done_valid,
    input done_t done,

    // Upset report
    output logic tmr_mismatch
);

  localparam logic [TimeoutW-1:0] NextEdgeTimeout = TimeoutW'(2);
  localparam int unsigned PendingLimit = 2 * NumEntries;
  localparam int unsigned PendingW = $clog2(PendingLimit + 1);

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
  logic [TimeW-1:0] look_deadline;
  logic look_deadline_next;
  logic [NumEntries-1:0] lookup_mask;
  logic [NumEntries-1:0] skip_mask_stay;
  logic [NumEntries-1:0] skip_mask_step;
  logic [NumEntries-1:0] skip_mask_next;
  gld_chip_state_e look_state_next;
  logic look_expired_next;
  gld_chip_state_e look_state_q;
  logic look_expired_q;
  logic [NumEntries-1:0] skip_mask_q;

  // Timeout counting
  logic [NumChips-1:0][NumEntries-1:0] timeout_hit;
  logic [NumChips-1:0][NumEntries-1:0] timeout_hit_q;
  logic [NumChips-1:0][PendingW-1:0] timeout_pending_q;
  logic [NumChips-1:0][PendingW-1:0] timeout_pending_next;

  // Upset report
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

  // An entry allocated on the last edge has its deadline in the store
  assign look_deadline = store_at[lookup_entry] ? store_deadline : deadline_q[lookup_entry];

  always_comb begin
    if (look_allocated) begin
      // A new deadline equals the next time only for a timeout of two. Comparing the timeout
      // keeps the deadline adder off this path.
      look_deadline_next = (new_timeout == NextEdgeTimeout);
      look_expired_next  = born_expired || look_deadline_next;
    end else begin
      look_deadline_next = open_q[lookup_entry] && !look_closing && (look_deadline == now_q + 1'b1);
      look_expired_next = expired_now[lookup_entry] || look_deadline_next;
    end
  end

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

  assign tmr_mismatch = |{
    look_state_mismatch,
    look_expired_mismatch,
    skip_mask_mismatch,
    timeout_hit_mismatch,
    timeout_pending_mismatch
  };

`ifndef SYNTHESIS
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

  for (genvar c = 0; c < NumChips; c++) begin : g_pending_check
    timeout_pending_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        timeout_pending_q[c] <= PendingW'(PendingLimit));
  end
`endif

endmodule
