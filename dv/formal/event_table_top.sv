// Event table proof harness: free inputs, reset held in the first cycle
module event_table_top
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter  int unsigned NumEntries = Entries,
    localparam int unsigned IndexW     = $clog2(NumEntries)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input gld_cfg_t       [         1:0]             cfg_epoch,
    input logic                                      commit_request,
    input logic                                      trigger_valid,
    input gld_trigger_t                              trigger,
    input logic           [  IndexW-1:0]             lookup_entry,
    input logic           [   ChipW-1:0]             lookup_chip,
    input logic                                      apply_valid,
    input gld_apply_req_t                            apply_req,
    input logic           [NumChips-1:0]             chip_excluded,
    input logic           [NumChips-1:0]             writer_active,
    input logic           [NumChips-1:0][IndexW-1:0] writer_entry,
    input logic                                      done_valid,
    input gld_done_t                                 done,
    input logic                                      release_ready
);

  logic started = 1'b0;
  logic release_fire;
  gld_release_t release_event;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

`ifdef EVENT_SHORT_TIMEOUT
  // A short timeout, the same in both epochs, so that a bounded run reaches the deadline
  (* anyconst *) logic [2:0] limit;
  always @(*) begin
    assume (cfg_epoch[0].timeout == TimeoutW'(limit));
    assume (cfg_epoch[1].timeout == TimeoutW'(limit));
  end
`endif

  gld_event_table #(
      .NumEntries(NumEntries)
  ) u_table (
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
      .release_fire    (release_fire),
      .newest_l1id     (),
      .lookup_entry    (lookup_entry),
      .lookup_chip     (lookup_chip),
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
      .release_event   (release_event),
      .tmr_mismatch    ()
  );

`ifdef EVENT_WRAP
  // Ring wrap witnesses. Releases leave in ring order, so once the table has released three
  // times its entry count, every entry has been allocated and released three times.
  localparam int unsigned WrapReleases = 3 * NumEntries;
  localparam int unsigned ThirdUse = 2 * NumEntries;

  logic [$clog2(WrapReleases + 1)-1:0] released_q;
  logic all_done;
  logic any_done;
  logic any_timed_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      released_q <= '0;
    end else if (release_fire && (released_q != WrapReleases)) begin
      released_q <= released_q + 1'b1;
    end
  end

  always @(*) begin
    all_done = 1'b1;
    any_done = 1'b0;
    any_timed_out = 1'b0;
    for (int unsigned c = 0; c < NumChips; c++) begin
      all_done = all_done && (release_event.state[c] == ChipDone);
      any_done = any_done || (release_event.state[c] == ChipDone);
      any_timed_out = any_timed_out || (release_event.state[c] == ChipTimedOut);
    end
  end

  // A chip cannot be done in an entry born expired, so a timed-out chip beside a done one
  // expired while it was waiting.
  always @(posedge clk) begin
    if (rst_n) begin
      wrapped_c : cover (released_q == WrapReleases);
      full_event_wrapped_c : cover (release_fire && all_done && (released_q >= ThirdUse));
      expired_wrapped_c :
      cover (release_fire && any_done && any_timed_out && (released_q >= ThirdUse));
    end
  end
`endif

endmodule
