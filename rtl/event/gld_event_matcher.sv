// Event matcher
//
// Binds one fragment header a cycle to its table entry, taking the chips by round robin.
// A request that loses the round robin waits in a skid register per chip, so the ready to the
// parsers leaves a register. We extend the tag to a full L1 ID, compare it with the open
// entries and read the BCIDs in three register stages, and the table applies the result in the
// fourth. Control state is held in protected registers.
module gld_event_matcher
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter type bind_req_t  = gld_bind_req_t,
    parameter type bind_rsp_t  = gld_bind_rsp_t,
    parameter type apply_req_t = gld_apply_req_t,
    parameter type apply_rsp_t = gld_apply_rsp_t
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Chips
    input  logic      [NumChips-1:0] bind_req_valid,
    output logic      [NumChips-1:0] bind_req_ready,
    input  bind_req_t [NumChips-1:0] bind_req,
    output logic      [NumChips-1:0] bind_rsp_valid,
    output bind_rsp_t [NumChips-1:0] bind_rsp,

    // Health
    input  logic [    NumChips-1:0][TagW-1:0] tag_offset,
    input  logic [    NumChips-1:0]           chip_excluded,
    output logic                              header_valid,
    output logic [       ChipW-1:0]           header_chip,
    output logic [        TagW-1:0]           header_tag,
    output logic [       BcidW-1:0]           header_bcid,
    output logic [ResyncCountW-1:0]           header_resync_count,

    // Table view
    input logic [     BcidW-1:0]             trigger_bcid,
    input logic [   Entries-1:0]             entry_open,
    input logic [   Entries-1:0]             entry_released,
    input logic [   Entries-1:0][ L1IdW-1:0] entry_l1id,
    input logic [   Entries-1:0][ BcidW-1:0] entry_bcid,
    input logic [   Entries-1:0]             entry_gap,
    input logic                              allocate_gap,
    input logic [    EntryW-1:0]             tail_entry,
    input logic                              allocate,
    input logic [NumUplinks-1:0]             release_fire,
    input logic [NumUplinks-1:0][EntryW-1:0] release_entry,
    input logic [     L1IdW-1:0]             newest_l1id,

    // Apply
    output logic       [EntryW-1:0] lookup_entry,
    output logic       [ ChipW-1:0] lookup_chip,
    output logic                    apply_valid,
    output apply_req_t              apply_req,
    input  apply_rsp_t              apply_rsp,

    // Counter increments
    output logic [NumChips-1:0] count_late,
    output logic [NumChips-1:0] count_duplicate,
    output logic [NumChips-1:0] count_unmatched,
    output logic [NumChips-1:0] count_desync,
    output logic [NumChips-1:0] count_quarantined,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned HighW = L1IdW - TagW;
  localparam int unsigned ApplyLatency = 4;

  // Skid registers
  typedef struct packed {
    logic valid;
    bind_req_t request;
  } skid_t;

  skid_t [NumChips-1:0] skid;
  skid_t [NumChips-1:0] skid_next;
  logic [NumChips-1:0] skid_mismatch;
  logic [NumChips-1:0] request_valid;
  bind_req_t [NumChips-1:0] request;

  // Arbitration and extension
  logic [NumChips-1:0] grant;
  logic [ChipW-1:0] grant_chip;
  logic grant_valid;
  bind_req_t granted;
  logic [TagW-1:0] relative_tag;
  logic [HighW-1:0] newest_high;
  logic [TagW-1:0] newest_low;

  // Stage 1, extended request
  typedef struct packed {
    logic valid;
    logic [ChipW-1:0] chip;
    logic [TagW-1:0] relative_tag;
    logic previous;
    logic [HighW-1:0] newest_high;
    logic [HighW-1:0] previous_high;
    logic [BcidW-1:0] bcid;
    logic [TagW-1:0] tag;
    logic [ResyncCountW-1:0] resync_count;
    logic excluded;
  } stage1_t;

  stage1_t stage1;
  stage1_t stage1_next;
  logic [L1IdW-1:0] stage1_l1id;

  // Stage 2, compared
  typedef struct packed {
    logic valid;
    logic [ChipW-1:0] chip;
    logic [L1IdW-1:0] l1id;
    logic [BcidW-1:0] bcid;
    logic excluded;
    logic hit;
    logic [EntryW-1:0] entry;
    logic stale;
  } stage2_t;

  logic [Entries-1:0] match;
  logic [2*Entries-1:1] node_hit;
  logic [EntryW-1:0] node_entry[1:2*Entries-1];
  logic match_hit;
  logic [NumUplinks-1:0][Entries-1:0] at_pointer;
  logic [NumUplinks-1:0] match_at_pointer;
  logic match_released;
  logic [EntryW-1:0] match_entry;
  stage2_t stage2;
  stage2_t stage2_next;

  // Stage 3, BCIDs read
  typedef struct packed {
    logic valid;
    apply_req_t req;
  } stage3_t;

  logic stage2_leaving;
  logic [EntryW-1:0] next_entry;
  logic next_allocated;
  logic next_open;
  logic next_gap;
  logic [BcidW-1:0] next_bcid;
  stage3_t stage3;
  stage3_t stage3_next;

  // Answers and counter increments
  typedef struct packed {
    logic [NumChips-1:0] rsp_valid;
    logic [NumChips-1:0] late;
    logic [NumChips-1:0] duplicate;
    logic [NumChips-1:0] unmatched;
    logic [NumChips-1:0] desync;
    logic [NumChips-1:0] quarantined;
  } answer_t;

  logic [NumChips-1:0] answered;
  answer_t answer;
  answer_t answer_next;

  // Mismatch flags
  logic arb_mismatch;
  logic stage1_mismatch;
  logic stage2_mismatch;
  logic stage3_mismatch;
  logic answer_mismatch;
  logic [NumChips-1:0] bind_rsp_mismatch;

  // Request skid
  // A parser's request comes from its queue's register and goes straight to the round robin.
  // If another chip wins, the skid register keeps it. The ready is only the register's empty
  // flag, so the grant never reaches the parser in the same cycle.
  for (genvar c = 0; c < NumChips; c++) begin : g_skid
    assign request_valid[c] = skid[c].valid || bind_req_valid[c];
    assign request[c] = skid[c].valid ? skid[c].request : bind_req[c];
    assign bind_req_ready[c] = !skid[c].valid;

    always_comb begin
      skid_next[c] = skid[c];
      if (bind_req_valid[c] && !skid[c].valid && !grant[c]) begin
        skid_next[c].valid   = 1'b1;
        skid_next[c].request = bind_req[c];
      end else if (grant[c]) begin
        skid_next[c].valid = 1'b0;
      end
    end

    gld_tmr_reg #(
        .T(skid_t)
    ) u_tmr_skid (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (skid_next[c]),
        .value   (skid[c]),
        .mismatch(skid_mismatch[c])
    );
  end

  // Chip round robin
  gld_rr_arb #(
      .N(NumChips)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (request_valid),
      .advance     (1'b1),
      .grant       (grant),
      .grant_index (grant_chip),
      .grant_valid (grant_valid),
      .tmr_mismatch(arb_mismatch)
  );

  // Tag extension
  // We take the newest L1 ID with the tag as its low byte that is not newer than the
  // newest trigger. Both candidates for the high part are registered and chosen after the
  // register, because synthesis otherwise merges the choice into a borrow that ripples
  // through every high bit behind the arbiter and misses the clock.
  assign granted = request[grant_chip];
  assign relative_tag = granted.tag - tag_offset[grant_chip];
  assign newest_high = newest_l1id[L1IdW-1:TagW];
  assign newest_low = newest_l1id[TagW-1:0];

  always_comb begin
    stage1_next = stage1;
    stage1_next.valid = grant_valid;
    if (grant_valid) begin
      stage1_next.chip = grant_chip;
      stage1_next.relative_tag = relative_tag;
      stage1_next.previous = (relative_tag > newest_low);
      stage1_next.newest_high = newest_high;
      stage1_next.previous_high = newest_high - 1'b1;
      stage1_next.bcid = granted.bcid;
      stage1_next.tag = granted.tag;
      stage1_next.resync_count = granted.resync_count;
      stage1_next.excluded = chip_excluded[grant_chip];
    end
  end

  gld_tmr_reg #(
      .T(stage1_t)
  ) u_tmr_stage1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (stage1_next),
      .value   (stage1),
      .mismatch(stage1_mismatch)
  );

  assign stage1_l1id = {
    stage1.previous ? stage1.previous_high : stage1.newest_high, stage1.relative_tag
  };

  // Open entry compare
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      match[e] = entry_open[e] && (entry_l1id[e] == stage1_l1id);
    end
  end

  // Lowest match by a binary tree
  // Node n has the children 2n and 2n+1, and the leaves are the entries in order. We write
  // the encoder as a tree because synthesis built the loop form as a chain through all
  // entries that missed the clock.
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      node_hit[Entries+e]   = match[e];
      node_entry[Entries+e] = EntryW'(e);
    end
    for (int unsigned n = Entries - 1; n > 0; n--) begin
      node_hit[n]   = node_hit[2*n] || node_hit[2*n+1];
      node_entry[n] = node_hit[2*n] ? node_entry[2*n] : node_entry[2*n+1];
    end
  end

  assign match_hit   = node_hit[1];
  assign match_entry = match_hit ? node_entry[1] : '0;

  // Stale flag for released entries
  // A header is late once its entry is released, as if the slot were free. We look at the
  // released bits and at each pointer's release of this edge apart from the encoder, and the
  // late release_fire meets them in the last gates. Two allocated entries of one L1 ID, which
  // the timing system does not send, make the header late when either is released.
  always_comb begin
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        at_pointer[u][e] = release_entry[u] == EntryW'(e);
      end
      match_at_pointer[u] = (match & at_pointer[u]) != '0;
    end
  end

  assign match_released = (match & entry_released) != '0;

  always_comb begin
    stage2_next = stage2;
    stage2_next.valid = stage1.valid;
    if (stage1.valid) begin
      stage2_next.chip = stage1.chip;
      stage2_next.l1id = stage1_l1id;
      stage2_next.bcid = stage1.bcid;
      stage2_next.excluded = stage1.excluded;
      stage2_next.hit = match_hit;
      stage2_next.entry = match_entry;
      stage2_next.stale = match_released || ((release_fire & match_at_pointer) != '0);
    end
  end

  gld_tmr_reg #(
      .T(stage2_t)
  ) u_tmr_stage2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (stage2_next),
      .value   (stage2),
      .mismatch(stage2_mismatch)
  );

  // Release of the matched entry on the edge into stage 3
  always_comb begin
    stage2_leaving = 1'b0;
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      stage2_leaving |= release_fire[u] && (release_entry[u] == stage2.entry);
    end
  end

  // Entry and next BCID
  // The next entry can be allocated on this edge. It belongs to the next accept only without a
  // gap in front of it, because a rejected accept leaves no entry and the slot then holds a
  // later one.
  assign next_entry = stage2.entry + 1'b1;
  assign next_allocated = allocate && (tail_entry == next_entry);
  assign next_open = (entry_open[next_entry] && (next_entry != tail_entry)) || next_allocated;
  assign next_gap = next_allocated ? allocate_gap : entry_gap[next_entry];
  assign next_bcid = next_allocated ? trigger_bcid : entry_bcid[next_entry];

  always_comb begin
    stage3_next = stage3;
    stage3_next.valid = stage2.valid;
    if (stage2.valid) begin
      stage3_next.req.chip = stage2.chip;
      stage3_next.req.l1id = stage2.l1id;
      stage3_next.req.hit = stage2.hit;
      stage3_next.req.entry = stage2.entry;
      stage3_next.req.stale = stage2.stale || stage2_leaving;
      stage3_next.req.bcid_match = (entry_bcid[stage2.entry] == stage2.bcid);
      stage3_next.req.slip_match = next_open && !next_gap && (next_bcid == stage2.bcid);
      stage3_next.req.excluded = stage2.excluded;
    end
  end

  gld_tmr_reg #(
      .T(stage3_t)
  ) u_tmr_stage3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (stage3_next),
      .value   (stage3),
      .mismatch(stage3_mismatch)
  );

  assign lookup_entry = stage2.entry;
  assign lookup_chip = stage2.chip;
  assign apply_valid = stage3.valid;
  assign apply_req = stage3.req;

  // Answer and counters
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      answered[c] = apply_valid && (apply_req.chip == ChipW'(c));
      answer_next.rsp_valid[c] = answered[c];
      answer_next.late[c] = answered[c] && (apply_rsp.result == BindLate);
      answer_next.duplicate[c] = answered[c] && (apply_rsp.result == BindDuplicate);
      answer_next.unmatched[c] = answered[c] && (apply_rsp.result == BindRejected);
      answer_next.desync[c] = answered[c] &&
          ((apply_rsp.result == BindDesync) || (apply_rsp.result == BindSlip));
      answer_next.quarantined[c] = answered[c] && (apply_rsp.result == BindQuarantined);
    end
  end

  gld_tmr_reg #(
      .T(answer_t)
  ) u_tmr_answer (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (answer_next),
      .value   (answer),
      .mismatch(answer_mismatch)
  );

  assign bind_rsp_valid = answer.rsp_valid;
  assign count_late = answer.late;
  assign count_duplicate = answer.duplicate;
  assign count_unmatched = answer.unmatched;
  assign count_desync = answer.desync;
  assign count_quarantined = answer.quarantined;

  // Answer fields per chip
  for (genvar c = 0; c < NumChips; c++) begin : g_bind_rsp
    bind_rsp_t rsp_next;

    always_comb begin
      rsp_next = bind_rsp[c];
      rsp_next.result = apply_rsp.result;
      rsp_next.entry = apply_rsp.entry;
      rsp_next.epoch = apply_rsp.epoch;
    end

    gld_tmr_reg #(
        .T(bind_rsp_t)
    ) u_tmr_bind_rsp (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (answered[c]),
        .next    (rsp_next),
        .value   (bind_rsp[c]),
        .mismatch(bind_rsp_mismatch[c])
    );
  end

  assign tmr_mismatch = arb_mismatch || (skid_mismatch != '0) || stage1_mismatch ||
      stage2_mismatch || stage3_mismatch || answer_mismatch || (bind_rsp_mismatch != '0);

  // Header for rejoin
  assign header_valid = stage1.valid;
  assign header_chip = stage1.chip;
  assign header_tag = stage1.tag;
  assign header_bcid = stage1.bcid;
  assign header_resync_count = stage1.resync_count;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumChips; c++) begin : g_chip_check
    // Request hold
    request_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        bind_req_valid[c] && !bind_req_ready[c] |=> bind_req_valid[c] && $stable(
        bind_req[c]
    ));

    // Round robin wait bound
    request_served_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_valid[c] |-> ##[0:NumChips-1] grant[c]);

    // Excluded chip answered quarantined
    excluded_quarantined_a :
    assert property (@(posedge clk) disable iff (!rst_n) bind_rsp_valid[c] && $past(
        chip_excluded[c], ApplyLatency
    ) |-> bind_rsp[c].result == BindQuarantined);
  end

  // Bound entry against the request
  // The entry that the table binds must hold the L1 ID of the request, and its low byte must
  // be the tag the chip sent, less its offset, three cycles earlier.
  bound_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid && (apply_rsp.result == BindBound) |-> entry_open[apply_req.entry] &&
      (entry_l1id[apply_req.entry] == apply_req.l1id) &&
      (apply_req.l1id[TagW-1:0] == $past(
      relative_tag, ApplyLatency - 1
  )) && (apply_req.chip == $past(
      grant_chip, ApplyLatency - 1
  )));

  // A slip names the entry of the next accept, which is still allocated at the apply
  logic [EntryW-1:0] check_next_entry;

  assign check_next_entry = apply_req.entry + 1'b1;

  slip_next_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid && (apply_rsp.result == BindSlip) |-> entry_open[check_next_entry] &&
      !entry_gap[check_next_entry] && (check_next_entry != tail_entry));
`endif

endmodule
