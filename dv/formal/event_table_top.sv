// Event table proof harness: free inputs, reset held in the first cycle
module event_table_top
  import gld_pkg::*;
  import gld_event_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input gld_cfg_t       [       1:0] cfg_epoch,
    input logic                        commit_request,
    input logic                        trigger_valid,
    input gld_trigger_t                trigger,
    input logic                        apply_valid,
    input gld_apply_req_t              apply_req,
    input logic           [NumChips-1:0] chip_excluded,
    input logic           [NumChips-1:0] writer_active,
    input logic [NumChips-1:0][EntryW-1:0] writer_entry,
    input logic                        done_valid,
    input gld_done_t                   done,
    input logic                        release_ready
);

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

`ifdef EVENT_DEADLINE
  // A short timeout, the same in both epochs, so the deadline falls inside the depth
  (* anyconst *) logic [2:0] limit;
  always @(*) assume (cfg_epoch[0].timeout == TimeoutW'(limit) && cfg_epoch[1].timeout == TimeoutW'(limit));
`endif

  gld_event_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_epoch       (cfg_epoch),
      .commit_request  (commit_request),
      .epoch           (),
      .old_epoch_open  (),
      .trigger_valid   (trigger_valid),
      .trigger         (trigger),
      .trigger_accepted(),
      .trigger_rejected(),
      .open_entries    (),
      .entry_open      (),
      .entry_l1id      (),
      .entry_bcid      (),
      .head_entry      (),
      .tail_entry      (),
      .allocate        (),
      .release_fire    (),
      .newest_l1id     (),
      .apply_valid     (apply_valid),
      .apply_req       (apply_req),
      .apply_rsp       (),
      .chip_excluded   (chip_excluded),
      .slip            (),
      .timeout         (),
      .writer_active   (writer_active),
      .writer_entry    (writer_entry),
      .writer_truncate (),
      .done_valid      (done_valid),
      .done            (done),
      .release_valid   (),
      .release_ready   (release_ready),
      .release_event   ()
  );

endmodule
