// Event matcher
//
// Takes one fragment header a cycle from the four chips by round robin and
// finds its entry in three register stages: extend the tag to a full L1 ID
// against the newest trigger, compare it with every open entry, and read the
// BCIDs of the entry and of the next newer one, while the table reads the
// entry's chip state. The table classifies and applies the request in the
// fourth cycle, and the answer goes back to the chip from a register.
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
    output logic [EntryW-1:0] lookup_entry,
    output logic [ ChipW-1:0] lookup_chip,
    output logic       apply_valid,
    output apply_req_t apply_req,
    input  apply_rsp_t apply_rsp,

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
  logic p1_valid;
  logic [ChipW-1:0] p1_chip;
  logic [L1IdW-1:0] p1_l1id;
  logic [BcidW-1:0] p1_bcid;
  logic [TagW-1:0] p1_tag;
  logic p1_excluded;

  // Stage 2, compared
  logic [Entries-1:0] match;
  logic match_hit;
  logic [EntryW-1:0] match_entry;
  logic p2_valid;
  logic [ChipW-1:0] p2_chip;
  logic [L1IdW-1:0] p2_l1id;
  logic [BcidW-1:0] p2_bcid;
  logic p2_excluded;
  logic p2_hit;
  logic [EntryW-1:0] p2_entry;
  logic p2_stale;

  // Stage 3, BCIDs read
  logic [EntryW-1:0] next_entry;
  logic next_allocated;
  logic next_open;
  logic [BcidW-1:0] next_bcid;
  logic p3_valid;
  apply_req_t p3_req;

  // Round robin over the chips, one header a cycle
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

  // Newest L1 ID with the tag as low byte that is not newer than the newest trigger
  assign granted = bind_req[grant_chip];
  assign relative_tag = granted.tag - tag_offset[grant_chip];
  assign newest_high = newest_l1id[L1IdW-1:TagW];
  assign newest_low = newest_l1id[TagW-1:0];
  assign extended_l1id = (relative_tag <= newest_low) ? {newest_high, relative_tag} :
                                                         {newest_high - 1'b1, relative_tag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      p1_chip <= grant_chip;
      p1_l1id <= extended_l1id;
      p1_bcid <= granted.bcid;
      p1_tag <= granted.tag;
      p1_excluded <= chip_excluded[grant_chip];
    end
  end

  // Compare with every open entry
  always_comb begin
    match_entry = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      match[e] = entry_open[e] && (entry_l1id[e] == p1_l1id);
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
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  // An entry released after the compare is flagged stale
  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_chip <= p1_chip;
      p2_l1id <= p1_l1id;
      p2_bcid <= p1_bcid;
      p2_excluded <= p1_excluded;
      p2_hit <= match_hit;
      p2_entry <= match_entry;
      p2_stale <= release_fire && (head_entry == match_entry);
    end
  end

  // BCID of the entry and of the next newer open entry, which may be allocated on this edge
  assign next_entry = p2_entry + 1'b1;
  assign next_allocated = allocate && (tail_entry == next_entry);
  assign next_open = (entry_open[next_entry] && (next_entry != tail_entry)) || next_allocated;
  assign next_bcid = next_allocated ? trigger_bcid : entry_bcid[next_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      p3_req.chip <= p2_chip;
      p3_req.l1id <= p2_l1id;
      p3_req.hit <= p2_hit;
      p3_req.entry <= p2_entry;
      p3_req.stale <= p2_stale || (release_fire && (head_entry == p2_entry));
      p3_req.bcid_match <= (entry_bcid[p2_entry] == p2_bcid);
      p3_req.slip_match <= next_open && (next_bcid == p2_bcid);
      p3_req.excluded <= p2_excluded;
    end
  end

  assign lookup_entry = p2_entry;
  assign lookup_chip = p2_chip;
  assign apply_valid = p3_valid;
  assign apply_req   = p3_req;

  // Answer and counters, one cycle after the table applied the request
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

  // Header seen by the health monitor for a rejoin
  assign header_valid = p1_valid;
  assign header_chip  = p1_chip;
  assign header_tag   = p1_tag;
  assign header_bcid  = p1_bcid;

`ifndef SYNTHESIS
  // Requests hold until taken
  for (genvar c = 0; c < NumChips; c++) begin : g_chip_check
    request_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        bind_req_valid[c] && !bind_req_ready[c] |=> bind_req_valid[c] && $stable(
        bind_req[c]
    ));

    // Exactly one answer per request, a fixed time after it was taken
    answer_follows_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        bind_req_valid[c] && bind_req_ready[c] |-> ##ApplyLatency bind_rsp_valid[c]);

    answer_requested_a :
    assert property (@(posedge clk) disable iff (!rst_n) bind_rsp_valid[c] |-> $past(
        bind_req_valid[c] && bind_req_ready[c], ApplyLatency
    ));
  end

  grant_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bind_req_ready));

  answer_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bind_rsp_valid));
`endif

endmodule
