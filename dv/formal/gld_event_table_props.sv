// Event table checker for release order per uplink, slot order, complete release, bound until
// done and the deadline
module gld_event_table_props
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter  int unsigned NumEntries = Entries,
    localparam int unsigned IndexW     = $clog2(NumEntries),
    localparam int unsigned CountW     = $clog2(NumEntries + 1)
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           allocate,
    input gld_cfg_t        [           1:0]               cfg_epoch,
    input gld_trigger_t                                   trigger,
    input logic            [NumUplinks-1:0]               release_fire,
    input gld_release_t    [NumUplinks-1:0]               release_event,
    input logic            [    IndexW-1:0]               tail_q,
    input logic            [NumEntries-1:0]               open_q,
    input logic            [NumEntries-1:0]               open_next,
    input gld_chip_state_e [NumEntries-1:0][NumChips-1:0] state_q,
    input logic                                           done_valid,
    input gld_done_t                                      done,
    input logic                                           apply_valid,
    input gld_apply_req_t                                 apply_req,
    input logic                                           commit_request,
    input logic                                           commit_pending_q,
    input logic            [  TimeoutW-1:0]               new_timeout,
    input logic            [     TimeW-1:0]               now_q,
    input logic            [NumEntries-1:0][   TimeW-1:0] deadline_q,
    input logic            [NumEntries-1:0]               store_at,
    input logic            [     TimeW-1:0]               store_deadline,
    input logic            [NumEntries-1:0]               expired_q
);

  localparam int unsigned SequenceW = CountW + 1;
  // A timeout of 0 or 1 expires the entry at its allocation
  localparam int unsigned MinLiveTimeout = 2;

  // Allocation order, uplink, release and age of every entry. We keep our own epoch from the
  // commit requests and read the uplink from that epoch's map, apart from the table's own epoch
  // and uplink bits.
  logic [SequenceW-1:0] allocated_count;
  logic [SequenceW-1:0] freed_count;
  logic [NumEntries-1:0][SequenceW-1:0] sequence_q;
  gld_uplink_t [NumEntries-1:0] uplink_q;
  logic [NumEntries-1:0] released_q;
  logic [NumEntries-1:0] release_now;
  logic [NumEntries-1:0][TimeW-1:0] age_q;
  logic [NumEntries-1:0][TimeoutW-1:0] limit_q;

  logic [NumUplinks-1:0][IndexW-1:0] release_index;

  // Epoch
  logic epoch_q;
  logic commit_held_q;
  logic commit_wanted;
  logic commit_taken;
  logic accept_epoch;
  gld_uplink_t accept_uplink;

  // Slots whose entry leaves on this edge, closed or written over
  logic [NumEntries-1:0] accept_at;
  logic [NumEntries-1:0] leaving;

  // A commit is taken at the next accept, which already belongs to the new epoch, or at once
  // with every allocated entry released.
  assign commit_wanted = commit_request || commit_held_q;
  assign commit_taken = commit_wanted && (allocate || ((open_q & ~released_q) == '0));
  assign accept_epoch = epoch_q ^ commit_wanted;
  assign accept_uplink = gld_uplink_t'(
      cfg_epoch[accept_epoch].uplink_map[trigger.l1id[UplinkMapIndexW-1:0]]);

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      accept_at[e] = allocate && (tail_q == IndexW'(e));
      leaving[e] = open_q[e] && (!open_next[e] || accept_at[e]);
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      release_index[u] = release_event[u].entry[IndexW-1:0];
    end
  end

  always_comb begin
    release_now = '0;
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (release_fire[u] && (release_index[u] == IndexW'(e))) begin
          release_now[e] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_count <= '0;
      freed_count <= '0;
      sequence_q <= '0;
      uplink_q <= '0;
      released_q <= '0;
      age_q <= '0;
      limit_q <= '0;
      epoch_q <= 1'b0;
      commit_held_q <= 1'b0;
    end else begin
      allocated_count <= allocated_count + SequenceW'(allocate);
      freed_count <= freed_count + SequenceW'(leaving != '0);
      epoch_q <= epoch_q ^ commit_taken;
      commit_held_q <= commit_wanted && !commit_taken;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (release_now[e]) begin
          released_q[e] <= 1'b1;
        end
        if (accept_at[e]) begin
          sequence_q[e] <= allocated_count;
          uplink_q[e] <= accept_uplink;
          released_q[e] <= 1'b0;
          age_q[e] <= '0;
          limit_q[e] <= new_timeout;
        end else if (age_q[e] != '1) begin
          age_q[e] <= age_q[e] + 1'b1;
        end
      end
    end
  end

  // L1 ID of each accept. A proof keeps it for one slot only, chosen freely, which stands for
  // every slot and keeps the full-size model small. The slot is a register with no reset that
  // holds its value, so its start value is free, because the frontend ignores the anyconst
  // attribute and would leave the slot free on every cycle.
`ifdef FORMAL
  logic [IndexW-1:0] watched_slot;
  logic [L1IdW-1:0] watched_l1id;

  always_ff @(posedge clk) watched_slot <= watched_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_l1id <= '0;
    end else if (allocate && (tail_q == watched_slot)) begin
      watched_l1id <= trigger.l1id;
    end
  end
`else
  logic [NumEntries-1:0][L1IdW-1:0] l1id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1id_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (accept_at[e]) begin
          l1id_q[e] <= trigger.l1id;
        end
      end
    end
  end
`endif

  // Entry numbers of the struct ports, low bits below full size
  logic [IndexW-1:0] done_entry;
  logic [IndexW-1:0] apply_entry;

  assign done_entry  = done.entry[IndexW-1:0];
  assign apply_entry = apply_req.entry[IndexW-1:0];

  // Previous cycle's bound chips that saw no done
  logic [NumEntries-1:0][NumChips-1:0] held_bound_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_bound_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        for (int unsigned c = 0; c < NumChips; c++) begin
          held_bound_q[e][c] <= open_q[e] && (state_q[e][c] == ChipBound) &&
              !(done_valid && (done_entry == IndexW'(e)) && (done.chip == ChipW'(c)));
        end
      end
    end
  end

  // Properties as single expressions
  logic release_uplink;
  logic release_in_order;
  logic release_l1id;
  logic release_complete;
  logic free_in_order;
  logic free_released;
  logic bound_kept;
  logic deadline_met;
  logic deadline_tracked;
  logic expired_closed;

  // Each uplink releases an allocated, unreleased entry of its own with no older one of its
  // own left unreleased, with no chip waiting or bound, and sends the L1 ID of its accept.
  // Accepts come in L1 ID order, so each uplink's releases follow L1 ID order. A slot is
  // freed, or taken by a new accept, only as the oldest allocated one and once released.
  always_comb begin
    release_uplink = 1'b1;
    release_in_order = 1'b1;
    release_l1id = 1'b1;
    release_complete = 1'b1;
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      if (release_fire[u]) begin
        if (uplink_q[release_index[u]] != UplinkW'(u)) begin
          release_uplink = 1'b0;
        end
        if (!open_q[release_index[u]] || released_q[release_index[u]]) begin
          release_in_order = 1'b0;
        end
        for (int unsigned e = 0; e < NumEntries; e++) begin
          if (open_q[e] && !released_q[e] && (uplink_q[e] == UplinkW'(u)) &&
              ($signed(sequence_q[e] - sequence_q[release_index[u]]) < 0)) begin
            release_in_order = 1'b0;
          end
        end
`ifdef FORMAL
        if ((release_index[u] == watched_slot) && (release_event[u].l1id != watched_l1id)) begin
          release_l1id = 1'b0;
        end
`else
        if (release_event[u].l1id != l1id_q[release_index[u]]) begin
          release_l1id = 1'b0;
        end
`endif
        for (int unsigned c = 0; c < NumChips; c++) begin
          if ((release_event[u].state[c] == ChipWaiting) ||
              (release_event[u].state[c] == ChipBound)) begin
            release_complete = 1'b0;
          end
        end
      end
    end
    free_in_order = (leaving & (leaving - 1'b1)) == '0;
    free_released = 1'b1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (leaving[e] && (sequence_q[e] != freed_count)) begin
        free_in_order = 1'b0;
      end
      if (leaving[e] && !released_q[e] && !release_now[e]) begin
        free_released = 1'b0;
      end
    end
    bound_kept   = 1'b1;
    deadline_met = 1'b1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      for (int unsigned c = 0; c < NumChips; c++) begin
        if (held_bound_q[e][c] && !(open_q[e] && (state_q[e][c] == ChipBound))) begin
          bound_kept = 1'b0;
        end
        // The deadline edge is the timeout's count of edges after the accept edge
        if (open_q[e] && (TimeW'(age_q[e]) >= TimeW'(limit_q[e])) &&
            (state_q[e][c] == ChipWaiting)) begin
          deadline_met = 1'b0;
        end
      end
    end
  end

  // An entry allocated on the last edge has its deadline in the table's store
  logic [NumEntries-1:0][TimeW-1:0] deadline_seen;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      deadline_seen[e] = store_at[e] ? store_deadline : deadline_q[e];
    end
  end

  // The deadline rule in a form that holds from one cycle to the next. An open entry short of
  // its deadline has a timeout of at least two and stands exactly its remaining time before
  // the compare, and an expired open entry has no waiting chip.
  always_comb begin
    deadline_tracked = 1'b1;
    expired_closed   = 1'b1;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (open_q[e] && !expired_q[e]) begin
        if ((limit_q[e] < TimeoutW'(MinLiveTimeout)) ||
            (age_q[e] > TimeW'(limit_q[e]) - TimeW'(MinLiveTimeout)) ||
            (deadline_seen[e] - now_q != TimeW'(limit_q[e]) - TimeW'(MinLiveTimeout) - age_q[e]))
        begin
          deadline_tracked = 1'b0;
        end
      end
      for (int unsigned c = 0; c < NumChips; c++) begin
        if (open_q[e] && expired_q[e] && (state_q[e][c] == ChipWaiting)) begin
          expired_closed = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // Contracts of the writers, the matcher and the registers
  always @(*) begin
    if (rst_n) begin
      assume (!done_valid || (open_q[done_entry] && (state_q[done_entry][done.chip] == ChipBound)));
      assume (!(apply_valid && apply_req.hit && !apply_req.stale) || open_q[apply_entry]);
      assume (!commit_request || !commit_pending_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef EVENT_ORDER
      release_uplink_f : assert (release_uplink);
      release_in_order_f : assert (release_in_order);
      release_l1id_f : assert (release_l1id);
      release_complete_f : assert (release_complete);
      free_in_order_f : assert (free_in_order);
      free_released_f : assert (free_released);
      bound_kept_f : assert (bound_kept);
`endif
`ifdef EVENT_DEADLINE
      deadline_met_f : assert (deadline_met);
      deadline_tracked_f : assert (deadline_tracked);
      expired_closed_f : assert (expired_closed);
`endif
    end
  end
`else
  release_uplink_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_uplink);

  release_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_in_order);

  release_l1id_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_l1id);

  release_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_complete);

  free_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) free_in_order);

  free_released_a :
  assert property (@(posedge clk) disable iff (!rst_n) free_released);

  // The bound-until-done rule is also the table's own bound_until_done_a
  bound_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) bound_kept);

  deadline_met_a :
  assert property (@(posedge clk) disable iff (!rst_n) deadline_met);

  deadline_tracked_a :
  assert property (@(posedge clk) disable iff (!rst_n) deadline_tracked);

  expired_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n) expired_closed);
`endif

endmodule
