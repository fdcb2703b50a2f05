// Event matcher
//
// Binds one fragment header a cycle to its table entry, taking the chips by round robin.
// We extend the tag to a full L1 ID, compare it with the open entries and read the BCIDs
// in three register stages, and the table applies the result in the fourth.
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
    input  logic [NumChips-1:0][TagW-1:0] tag_offset,
    input  logic [NumChips-1:0]           chip_excluded,
    output logic                          header_valid,
    output logic [   ChipW-1:0]           header_chip,
    output logic [    TagW-1:0]           header_tag,
    output logic [   BcidW-1:0]           header_bcid,

    // Table view
    input logic [  BcidW-1:0]            trigger_bcid,
    input logic [Entries-1:0]            entry_open,
    input logic [Entries-1:0][L1IdW-1:0] entry_l1id,
    input logic [Entries-1:0][BcidW-1:0] entry_bcid,
    input logic [ EntryW-1:0]            head_entry,
    input logic [ EntryW-1:0]            tail_entry,
    input logic                          allocate,
    input logic                          release_fire,
    input logic [  L1IdW-1:0]            newest_l1id,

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
    output logic [NumChips-1:0] count_quarantined
);

  localparam int unsigned HighW = L1IdW - TagW;
  localparam int unsigned ApplyLatency = 4;

  // Arbitration and extension
  logic [ChipW-1:0] grant_chip;
  logic grant_valid;
  bind_req_t granted;
  logic [TagW-1:0] relative_tag;
  logic [HighW-1:0] newest_high;
  logic [TagW-1:0] newest_low;
  logic [L1IdW-1:0] extended_l1id;

  // Stage 1, extended request
  logic stage1_valid;
  logic [ChipW-1:0] stage1_chip;
  logic [L1IdW-1:0] stage1_l1id;
  logic [BcidW-1:0] stage1_bcid;
  logic [TagW-1:0] stage1_tag;
  logic stage1_excluded;

  // Stage 2, compared
  logic [Entries-1:0] match;
  logic match_hit;
  logic [EntryW-1:0] match_entry;
  logic stage2_valid;
  logic [ChipW-1:0] stage2_chip;
  logic [L1IdW-1:0] stage2_l1id;
  logic [BcidW-1:0] stage2_bcid;
  logic stage2_excluded;
  logic stage2_hit;
  logic [EntryW-1:0] stage2_entry;
  logic stage2_stale;

  // Stage 3, BCIDs read
  logic [EntryW-1:0] next_entry;
  logic next_allocated;
  logic next_open;
  logic [BcidW-1:0] next_bcid;
  logic stage3_valid;
  apply_req_t stage3_req;

  // Chip round robin
  gld_rr_arb #(
      .N(NumChips)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (bind_req_valid),
      .advance    (1'b1),
      .grant      (bind_req_ready),
      .grant_index(grant_chip),
      .grant_valid(grant_valid)
  );

  // Tag extension
  // We take the newest L1 ID with the tag as its low byte that is not newer than the
  // newest trigger.
  assign granted = bind_req[grant_chip];
  assign relative_tag = granted.tag - tag_offset[grant_chip];
  assign newest_high = newest_l1id[L1IdW-1:TagW];
  assign newest_low = newest_l1id[TagW-1:0];
  assign extended_l1id = (relative_tag <= newest_low) ? {newest_high, relative_tag} :
                                                         {newest_high - 1'b1, relative_tag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      stage1_chip <= grant_chip;
      stage1_l1id <= extended_l1id;
      stage1_bcid <= granted.bcid;
      stage1_tag <= granted.tag;
      stage1_excluded <= chip_excluded[grant_chip];
    end
  end

  // Open entry compare
  always_comb begin
    match_entry = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      match[e] = entry_open[e] && (entry_l1id[e] == stage1_l1id);
    end
    for (int unsigned e = Entries; e > 0; e--) begin
      if (match[e-1]) begin
        match_entry = EntryW'(e - 1);
      end
    end
  end

  assign match_hit = |match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  // Stale flag for released entries
  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      stage2_chip <= stage1_chip;
      stage2_l1id <= stage1_l1id;
      stage2_bcid <= stage1_bcid;
      stage2_excluded <= stage1_excluded;
      stage2_hit <= match_hit;
      stage2_entry <= match_entry;
      stage2_stale <= release_fire && (head_entry == match_entry);
    end
  end

  // Entry and next BCID
  // The next entry can be allocated on this edge.
  assign next_entry = stage2_entry + 1'b1;
  assign next_allocated = allocate && (tail_entry == next_entry);
  assign next_open = (entry_open[next_entry] && (next_entry != tail_entry)) || next_allocated;
  assign next_bcid = next_allocated ? trigger_bcid : entry_bcid[next_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      stage3_req.chip <= stage2_chip;
      stage3_req.l1id <= stage2_l1id;
      stage3_req.hit <= stage2_hit;
      stage3_req.entry <= stage2_entry;
      stage3_req.stale <= stage2_stale || (release_fire && (head_entry == stage2_entry));
      stage3_req.bcid_match <= (entry_bcid[stage2_entry] == stage2_bcid);
      stage3_req.slip_match <= next_open && (next_bcid == stage2_bcid);
      stage3_req.excluded <= stage2_excluded;
    end
  end

  assign lookup_entry = stage2_entry;
  assign lookup_chip = stage2_chip;
  assign apply_valid = stage3_valid;
  assign apply_req = stage3_req;

  // Answer and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_rsp_valid <= '0;
      count_late <= '0;
      count_duplicate <= '0;
      count_unmatched <= '0;
      count_desync <= '0;
      count_quarantined <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChips; c++) begin
        bind_rsp_valid[c] <= apply_valid && (apply_req.chip == ChipW'(c));
        count_late[c] <= apply_valid && (apply_req.chip == ChipW'(c)) &&
            (apply_rsp.result == BindLate);
        count_duplicate[c] <= apply_valid && (apply_req.chip == ChipW'(c)) &&
            (apply_rsp.result == BindDuplicate);
        count_unmatched[c] <= apply_valid && (apply_req.chip == ChipW'(c)) &&
            (apply_rsp.result == BindRejected);
        count_desync[c] <= apply_valid && (apply_req.chip == ChipW'(c)) &&
            ((apply_rsp.result == BindDesync) || (apply_rsp.result == BindSlip));
        count_quarantined[c] <= apply_valid && (apply_req.chip == ChipW'(c)) &&
            (apply_rsp.result == BindQuarantined);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apply_valid) begin
      bind_rsp[apply_req.chip].result <= apply_rsp.result;
      bind_rsp[apply_req.chip].entry  <= apply_rsp.entry;
      bind_rsp[apply_req.chip].epoch  <= apply_rsp.epoch;
    end
  end

  // Header for rejoin
  assign header_valid = stage1_valid;
  assign header_chip  = stage1_chip;
  assign header_tag   = stage1_tag;
  assign header_bcid  = stage1_bcid;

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
        bind_req_valid[c] |-> ##[0:NumChips-1] bind_req_ready[c]);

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
`endif

endmodule
