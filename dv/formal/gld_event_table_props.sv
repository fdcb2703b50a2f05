// Event table checker: release order, release only when complete, bound until done and the deadline
module gld_event_table_props
  import gld_pkg::*;
  import gld_event_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        allocate,
    input logic                                        release_fire,
    input logic            [         EntryW-1:0]       head_q,
    input logic            [         EntryW-1:0]       tail_q,
    input gld_release_t                                release_event,
    input logic            [        Entries-1:0]       open_q,
    input gld_chip_state_e [        Entries-1:0][NumChips-1:0] state_q,
    input logic                                        done_valid,
    input gld_done_t                                   done,
    input logic                                        apply_valid,
    input gld_apply_req_t                              apply_req,
    input logic                                        commit_request,
    input logic                                        commit_pending_q,
    input logic            [       TimeoutW-1:0]       new_timeout
);

  localparam int unsigned SequenceW = EntryCountW + 1;

  // Allocation order and age of every entry
  logic [SequenceW-1:0] allocated_count;
  logic [SequenceW-1:0] released_count;
  logic [Entries-1:0][SequenceW-1:0] sequence_q;
  logic [Entries-1:0][TimeW-1:0] age_q;
  logic [Entries-1:0][TimeoutW-1:0] limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_count <= '0;
      released_count <= '0;
      sequence_q <= '0;
      age_q <= '0;
      limit_q <= '0;
    end else begin
      allocated_count <= allocated_count + SequenceW'(allocate);
      released_count <= released_count + SequenceW'(release_fire);
      for (int unsigned e = 0; e < Entries; e++) begin
        if (allocate && (tail_q == EntryW'(e))) begin
          sequence_q[e] <= allocated_count;
          age_q[e] <= '0;
          limit_q[e] <= new_timeout;
        end else if (age_q[e] != '1) begin
          age_q[e] <= age_q[e] + 1'b1;
        end
      end
    end
  end

  // Previous cycle's bound chips that saw no done
  logic [Entries-1:0][NumChips-1:0] held_bound_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_bound_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        for (int unsigned c = 0; c < NumChips; c++) begin
          held_bound_q[e][c] <= open_q[e] && (state_q[e][c] == ChipBound) &&
              !(done_valid && (done.entry == EntryW'(e)) && (done.chip == ChipW'(c)));
        end
      end
    end
  end

  // Properties as single expressions
  logic release_in_order;
  logic release_complete;
  logic bound_kept;
  logic deadline_met;

  always_comb begin
    release_in_order = !release_fire || (sequence_q[head_q] == released_count);
    release_complete = 1'b1;
    for (int unsigned c = 0; c < NumChips; c++) begin
      if (release_fire && ((release_event.state[c] == ChipWaiting) ||
                           (release_event.state[c] == ChipBound))) begin
        release_complete = 1'b0;
      end
    end
    bound_kept = 1'b1;
    deadline_met = 1'b1;
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned c = 0; c < NumChips; c++) begin
        if (held_bound_q[e][c] && !(open_q[e] && (state_q[e][c] == ChipBound))) begin
          bound_kept = 1'b0;
        end
        // The deadline edge is the timeout's count of edges after the accept edge
        if (open_q[e] && (TimeW'(age_q[e]) >= TimeW'(limit_q[e])) && (state_q[e][c] == ChipWaiting)) begin
          deadline_met = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // Contracts of the writers, the matcher and the registers
  always @(*) begin
    if (rst_n) begin
      assume (!done_valid || (open_q[done.entry] && (state_q[done.entry][done.chip] == ChipBound)));
      assume (!(apply_valid && apply_req.hit && !apply_req.stale) || open_q[apply_req.entry]);
      assume (!commit_request || !commit_pending_q);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef EVENT_ORDER
      release_in_order_f : assert (release_in_order);
      release_complete_f : assert (release_complete);
      bound_kept_f : assert (bound_kept);
`endif
`ifdef EVENT_DEADLINE
      deadline_met_f : assert (deadline_met);
`endif
    end
  end
`else
  release_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_fire |-> sequence_q[head_q] == released_count);

  release_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_fire |-> release_complete);

  // The bound-until-done rule is also the table's own bound_until_done_a
  bound_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) bound_kept);

  deadline_met_a :
  assert property (@(posedge clk) disable iff (!rst_n) deadline_met);
`endif

endmodule
