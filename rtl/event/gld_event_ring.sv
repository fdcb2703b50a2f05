// Event table ring
//
// The head, tail and entry count of the event table's ring, with full and empty kept as flags
// and the head also held as a mask of the entries at or above it. The tail steps on every
// allocation and the head on every free, which takes the head slot once it is released.
module gld_event_ring
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter  int unsigned NumEntries = Entries,
    localparam int unsigned IndexW     = $clog2(NumEntries),
    localparam int unsigned CountW     = $clog2(NumEntries + 1)
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation
    input  logic              allocate,
    output logic [IndexW-1:0] tail_q,
    output logic [CountW-1:0] count_q,
    output logic              full,
    output logic              empty,

    // Entries
    input logic [NumEntries-1:0] open_q,
    input logic [NumEntries-1:0] released_q,

    // Release
    input logic [NumUplinks-1:0] release_ready,
    input logic [NumUplinks-1:0] offer_at_head,
    input logic [NumEntries-1:0] release_mark,

    // Head
    output logic                  free,
    output logic [    IndexW-1:0] head_q,
    output logic [NumEntries-1:0] head_mask_q,
    output logic [NumEntries-1:0] head_mask_step,
    output logic [NumEntries-1:0] head_at,
    output logic [NumEntries-1:0] head_step_at,

    // Upset report
    output logic tmr_mismatch
);

  localparam logic [CountW-1:0] FullCount = CountW'(NumEntries);

  // Full and empty flags of the ring
  typedef struct packed {
    logic full;
    logic empty;
  } occupancy_t;

  localparam occupancy_t OccupancyReset = '{full: 1'b0, empty: 1'b1};

  logic [IndexW-1:0] head_next;
  logic [NumEntries-1:0] head_mask_next;
  logic [IndexW-1:0] tail_next;
  logic [CountW-1:0] count_next;
  occupancy_t occupancy_q;
  occupancy_t occupancy_next;
  logic head_released;

  // Upset report
  logic head_mismatch;
  logic head_mask_mismatch;
  logic tail_mismatch;
  logic count_mismatch;
  logic occupancy_mismatch;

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

  assign head_next = free ? head_q + 1'b1 : head_q;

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

  // The head slot is freed once released, on the edge of its release at the earliest. The
  // ready of each uplink comes late in the cycle, so it meets the rest in the last gate.
  assign head_released = |(released_q & head_at);
  assign free = head_released || |(release_ready & offer_at_head);

  assign full = occupancy_q.full;
  assign empty = occupancy_q.empty;

  assign tmr_mismatch = |{
    head_mismatch, head_mask_mismatch, tail_mismatch, count_mismatch, occupancy_mismatch
  };

`ifndef SYNTHESIS
  // Count, order and flags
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
`endif

endmodule
