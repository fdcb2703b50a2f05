// Event core
//
// Holds the event table, the matcher that binds fragment headers to its
// entries, and the chip health monitor. Triggers allocate entries, headers are
// applied by the table a fixed number of cycles after they are taken, and
// complete entries leave in order on each uplink towards its scheduler.
// Control state is held in protected registers.
module gld_event_core
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter type trigger_t  = gld_trigger_t,
    parameter type bind_req_t = gld_bind_req_t,
    parameter type bind_rsp_t = gld_bind_rsp_t,
    parameter type done_t     = gld_done_t,
    parameter type release_t  = gld_release_t,
    parameter type cfg_t      = gld_cfg_t,
    parameter type counts_t   = gld_chip_counts_t
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Configuration
    input  cfg_t [Epochs-1:0] cfg_epoch,
    input  cfg_t              cfg_now,
    input  logic              commit_request,
    output logic              epoch,
    output logic              old_epoch_open,

    // Triggers
    input logic trigger_valid,
    input trigger_t trigger,

    // Fragment headers
    input  logic      [NumChips-1:0] bind_req_valid,
    output logic      [NumChips-1:0] bind_req_ready,
    input  bind_req_t [NumChips-1:0] bind_req,
    output logic      [NumChips-1:0] bind_rsp_valid,
    output bind_rsp_t [NumChips-1:0] bind_rsp,

    // Writers
    input  logic  [NumChips-1:0]             writer_active,
    input  logic  [NumChips-1:0][EntryW-1:0] writer_entry,
    output logic  [NumChips-1:0]             writer_truncate,
    input  logic                             done_valid,
    input  done_t                            done,

    // Release to the scheduler of each uplink
    output logic     [NumUplinks-1:0] release_valid,
    input  logic     [NumUplinks-1:0] release_ready,
    output release_t [NumUplinks-1:0] release_event,

    // Chip health
    input  gld_link_status_t [NumChips-1:0]                   link_status,
    input  logic             [NumChips-1:0]                   crc_error,
    input  logic             [NumChips-1:0]                   force_quarantine,
    input  logic             [NumChips-1:0]                   release_request,
    input  logic             [NumChips-1:0]                   chip_reset,
    output gld_health_e      [NumChips-1:0]                   health,
    output logic             [NumChips-1:0]                   resync_req,
    output logic             [NumChips-1:0][ResyncCountW-1:0] resync_count,

    // Occupancy and counters
    output logic    [EntryCountW-1:0] open_entries,
    output logic                      trigger_accepted,
    output logic                      trigger_rejected,
    output counts_t [   NumChips-1:0] counts,

    // Upset report
    output logic tmr_mismatch
);

  // Table view
  logic [Entries-1:0] entry_open;
  logic [Entries-1:0] entry_released;
  logic [Entries-1:0][L1IdW-1:0] entry_l1id;
  logic [Entries-1:0][BcidW-1:0] entry_bcid;
  logic [Entries-1:0] entry_gap;
  logic allocate_gap;
  logic [EntryW-1:0] tail_entry;
  logic allocate;
  logic [NumUplinks-1:0] release_fire;
  logic [NumUplinks-1:0][EntryW-1:0] release_entry;
  logic [L1IdW-1:0] newest_l1id;

  // Apply
  logic [EntryW-1:0] lookup_entry;
  logic [ChipW-1:0] lookup_chip;
  logic apply_valid;
  gld_apply_req_t apply_req;
  gld_apply_rsp_t apply_rsp;

  // Health
  logic [NumChips-1:0] chip_excluded;
  logic [NumChips-1:0] chip_excluded_next;
  logic [NumChips-1:0][TagW-1:0] tag_offset;
  logic [NumChips-1:0] slip;
  logic [NumChips-1:0] timeout;
  logic [NumChips-1:0] quarantine_count;
  logic header_valid;
  logic [ChipW-1:0] header_chip;
  logic [TagW-1:0] header_tag;
  logic [BcidW-1:0] header_bcid;
  logic [ResyncCountW-1:0] header_resync_count;

  // Counter increments
  logic [NumChips-1:0] count_late;
  logic [NumChips-1:0] count_duplicate;
  logic [NumChips-1:0] count_unmatched;
  logic [NumChips-1:0] count_desync;
  logic [NumChips-1:0] count_quarantined;

  // Upset flags
  logic table_mismatch;
  logic matcher_mismatch;
  logic health_mismatch;

  gld_event_table #(
      .trigger_t  (trigger_t),
      .done_t     (done_t),
      .release_t  (release_t),
      .cfg_t      (cfg_t),
      .apply_req_t(gld_apply_req_t),
      .apply_rsp_t(gld_apply_rsp_t)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_epoch         (cfg_epoch),
      .commit_request    (commit_request),
      .epoch             (epoch),
      .old_epoch_open    (old_epoch_open),
      .trigger_valid     (trigger_valid),
      .trigger           (trigger),
      .trigger_accepted  (trigger_accepted),
      .trigger_rejected  (trigger_rejected),
      .open_entries      (open_entries),
      .entry_open        (entry_open),
      .entry_released    (entry_released),
      .entry_l1id        (entry_l1id),
      .entry_bcid        (entry_bcid),
      .entry_gap         (entry_gap),
      .allocate_gap      (allocate_gap),
      .tail_entry        (tail_entry),
      .allocate          (allocate),
      .release_fire      (release_fire),
      .release_entry     (release_entry),
      .newest_l1id       (newest_l1id),
      .lookup_entry      (lookup_entry),
      .lookup_chip       (lookup_chip),
      .apply_valid       (apply_valid),
      .apply_req         (apply_req),
      .apply_rsp         (apply_rsp),
      .chip_excluded     (chip_excluded),
      .chip_excluded_next(chip_excluded_next),
      .slip              (slip),
      .timeout           (timeout),
      .writer_active     (writer_active),
      .writer_entry      (writer_entry),
      .writer_truncate   (writer_truncate),
      .done_valid        (done_valid),
      .done              (done),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_event     (release_event),
      .tmr_mismatch      (table_mismatch)
  );

  gld_event_matcher #(
      .bind_req_t (bind_req_t),
      .bind_rsp_t (bind_rsp_t),
      .apply_req_t(gld_apply_req_t),
      .apply_rsp_t(gld_apply_rsp_t)
  ) u_matcher (
      .clk                (clk),
      .rst_n              (rst_n),
      .bind_req_valid     (bind_req_valid),
      .bind_req_ready     (bind_req_ready),
      .bind_req           (bind_req),
      .bind_rsp_valid     (bind_rsp_valid),
      .bind_rsp           (bind_rsp),
      .tag_offset         (tag_offset),
      .chip_excluded      (chip_excluded),
      .header_valid       (header_valid),
      .header_chip        (header_chip),
      .header_tag         (header_tag),
      .header_bcid        (header_bcid),
      .header_resync_count(header_resync_count),
      .trigger_bcid       (trigger.bcid),
      .entry_open         (entry_open),
      .entry_released     (entry_released),
      .entry_l1id         (entry_l1id),
      .entry_bcid         (entry_bcid),
      .entry_gap          (entry_gap),
      .allocate_gap       (allocate_gap),
      .tail_entry         (tail_entry),
      .allocate           (allocate),
      .release_fire       (release_fire),
      .release_entry      (release_entry),
      .newest_l1id        (newest_l1id),
      .lookup_entry       (lookup_entry),
      .lookup_chip        (lookup_chip),
      .apply_valid        (apply_valid),
      .apply_req          (apply_req),
      .apply_rsp          (apply_rsp),
      .count_late         (count_late),
      .count_duplicate    (count_duplicate),
      .count_unmatched    (count_unmatched),
      .count_desync       (count_desync),
      .count_quarantined  (count_quarantined),
      .tmr_mismatch       (matcher_mismatch)
  );

  gld_chip_health #(
      .trigger_t(trigger_t),
      .cfg_t    (cfg_t)
  ) u_health (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_now            (cfg_now),
      .link_status        (link_status),
      .crc_error          (crc_error),
      .desync             (count_desync),
      .duplicate          (count_duplicate),
      .timeout            (timeout),
      .slip               (slip),
      .force_quarantine   (force_quarantine),
      .release_request    (release_request),
      .chip_reset         (chip_reset),
      .trigger_valid      (trigger_valid),
      .trigger            (trigger),
      .header_valid       (header_valid),
      .header_chip        (header_chip),
      .header_tag         (header_tag),
      .header_bcid        (header_bcid),
      .header_resync_count(header_resync_count),
      .health             (health),
      .chip_excluded      (chip_excluded),
      .chip_excluded_next (chip_excluded_next),
      .tag_offset         (tag_offset),
      .resync_req         (resync_req),
      .resync_count       (resync_count),
      .quarantine_count   (quarantine_count),
      .tmr_mismatch       (health_mismatch)
  );

  // Counter increments
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      counts[c] = '0;
      counts[c].fragment_late = count_late[c];
      counts[c].fragment_duplicate = count_duplicate[c];
      counts[c].fragment_unmatched = count_unmatched[c];
      counts[c].fragment_desync = count_desync[c];
      counts[c].fragment_quarantined = count_quarantined[c];
      counts[c].timeout = timeout[c];
      counts[c].quarantine = quarantine_count[c];
    end
  end

  // Upset report, a statistic and not protected
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_mismatch <= 1'b0;
    end else begin
      tmr_mismatch <= table_mismatch || matcher_mismatch || health_mismatch;
    end
  end

`ifndef SYNTHESIS
  // Allocated entries grow with the accepts, and at most one slot is freed a cycle
  occupancy_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (open_entries == $past(
      open_entries + EntryCountW'(trigger_accepted)
  )) || (open_entries == $past(
      open_entries + EntryCountW'(trigger_accepted) - 1'b1
  )));

  // Every freed slot was released first, so the accepted entries not yet released fit in the
  // allocated ones
  logic [EntryCountW-1:0] unreleased_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreleased_q <= '0;
    end else begin
      unreleased_q <= unreleased_q + EntryCountW'(trigger_accepted) -
          EntryCountW'($countones(release_valid & release_ready));
    end
  end

  freed_released_a :
  assert property (@(posedge clk) disable iff (!rst_n) unreleased_q <= open_entries);

  // Release hold on each uplink
  for (genvar u = 0; u < NumUplinks; u++) begin : g_release_check
    release_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[u] && !release_ready[u] |=> release_valid[u] && $stable(
        release_event[u]
    ));
  end
`endif

endmodule
