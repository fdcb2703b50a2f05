// Event table proof harness: free inputs, reset held in the first cycle
module event_table_top
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter  int unsigned NumEntries = Entries,
    localparam int unsigned IndexW     = $clog2(NumEntries)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input gld_cfg_t       [           1:0]             cfg_epoch,
    input logic                                        commit_request,
    input logic                                        trigger_valid,
    input gld_trigger_t                                trigger,
    input logic           [    IndexW-1:0]             lookup_entry,
    input logic           [     ChipW-1:0]             lookup_chip,
    input logic                                        apply_valid,
    input gld_apply_req_t                              apply_req,
    input logic           [  NumChips-1:0]             chip_excluded,
    input logic           [  NumChips-1:0]             chip_excluded_next,
    input logic           [  NumChips-1:0]             writer_active,
    input logic           [  NumChips-1:0][IndexW-1:0] writer_entry,
    input logic                                        done_valid,
    input gld_done_t                                   done,
    input logic           [NumUplinks-1:0]             release_ready
);

  logic started = 1'b0;
  logic [NumUplinks-1:0] release_fire;
  gld_release_t [NumUplinks-1:0] release_event;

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
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_epoch         (cfg_epoch),
      .commit_request    (commit_request),
      .epoch             (),
      .old_epoch_open    (),
      .trigger_valid     (trigger_valid),
      .trigger           (trigger),
      .trigger_accepted  (),
      .trigger_rejected  (),
      .open_entries      (),
      .entry_open        (),
      .entry_released    (),
      .entry_l1id        (),
      .entry_bcid        (),
      .entry_gap         (),
      .allocate_gap      (),
      .tail_entry        (),
      .allocate          (),
      .release_fire      (release_fire),
      .release_entry     (),
      .newest_l1id       (),
      .lookup_entry      (lookup_entry),
      .lookup_chip       (lookup_chip),
      .apply_valid       (apply_valid),
      .apply_req         (apply_req),
      .apply_rsp         (),
      .chip_excluded     (chip_excluded),
      .chip_excluded_next(chip_excluded_next),
      .slip              (),
      .timeout           (),
      .writer_active     (writer_active),
      .writer_entry      (writer_entry),
      .writer_truncate   (),
      .done_valid        (done_valid),
      .done              (done),
      .release_valid     (),
      .release_ready     (release_ready),
      .release_event     (release_event),
      .tmr_mismatch      ()
  );

`ifdef EVENT_WRAP
  // Ring wrap witnesses. Slots are allocated in ring order and each release takes one
  // allocation, so once the table has released three times its entry count, every entry has
  // been allocated three times and released at least twice.
  localparam int unsigned WrapReleases = 3 * NumEntries;
  localparam int unsigned ThirdUse = 2 * NumEntries;

  logic [$clog2(WrapReleases + 2)-1:0] released_q;
  logic [NumUplinks-1:0] all_done;
  logic [NumUplinks-1:0] any_done;
  logic [NumUplinks-1:0] any_timed_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      released_q <= '0;
    end else if (released_q < WrapReleases) begin
      released_q <= released_q + $countones(release_fire);
    end
  end

  always @(*) begin
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      all_done[u] = 1'b1;
      any_done[u] = 1'b0;
      any_timed_out[u] = 1'b0;
      for (int unsigned c = 0; c < NumChips; c++) begin
        all_done[u] = all_done[u] && (release_event[u].state[c] == ChipDone);
        any_done[u] = any_done[u] || (release_event[u].state[c] == ChipDone);
        any_timed_out[u] = any_timed_out[u] || (release_event[u].state[c] == ChipTimedOut);
      end
    end
  end

  // A chip cannot be done in an entry born expired, so a timed-out chip beside a done one
  // expired while it was waiting. Both uplinks must release on one edge once.
  always @(posedge clk) begin
    if (rst_n) begin
      wrapped_c : cover (released_q >= WrapReleases);
      full_event_wrapped_c : cover (|(release_fire & all_done) && (released_q >= ThirdUse));
      expired_wrapped_c :
      cover (|(release_fire & any_done & any_timed_out) && (released_q >= ThirdUse));
      both_uplinks_c : cover ((release_fire == '1) && (released_q >= ThirdUse));
    end
  end
`endif

endmodule
