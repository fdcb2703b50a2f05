// Uplink scheduler
//
// Each uplink has its own scheduler, which reads the descriptors of the oldest complete event
// at its release pointer and queues one buffer read per fragment with payload. It works on a
// registered copy of the table's offer and answers with a registered ready, and the descriptor
// port takes its requests from a register, so no path runs through the table or the buffer in
// the same cycle. A job queue of four events lets the next events' reads go out while the
// formatter of that uplink sends the current one. The payload words of each fragment's partial
// last word come with its descriptor and travel with the job. The two schedulers share the descriptor port
// by round robin, and the monitoring queue offers its packets to the formatter of the uplink
// that MONITOR names. Control state is held in protected registers.
module gld_uplink_sched
  import gld_pkg::*;
  import gld_uplink_pkg::*;
#(
    parameter type release_t = gld_release_t,
    parameter type desc_t = gld_desc_t,
    parameter type desc_req_t = gld_desc_req_t,
    parameter type read_cmd_t = gld_read_cmd_t,
    parameter type readback_t = gld_readback_t,
    parameter type cfg_t = gld_cfg_t,
    parameter type counts_t = gld_chip_counts_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Only the status period is used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                          cfg_now,
    // verilator lint_on UNUSEDSIGNAL
    input  gld_uplink_ctrl_t                              uplink_ctrl,
    input  logic               [ NumUplinks-1:0]          release_valid,
    output logic               [ NumUplinks-1:0]          release_ready,
    input  release_t           [ NumUplinks-1:0]          release_event,
    output logic                                          desc_req_valid,
    output desc_req_t                                     desc_req,
    input  logic                                          desc_rsp_valid,
    input  desc_t                                         desc_rsp,
    input  logic                                          desc_rsp_corrupt,
    output logic               [ NumUplinks-1:0]          read_cmd_valid,
    input  logic               [ NumUplinks-1:0]          read_cmd_ready,
    output read_cmd_t          [ NumUplinks-1:0]          read_cmd,
    input  logic               [ NumUplinks-1:0]          read_valid,
    output logic               [ NumUplinks-1:0]          read_ready,
    input  logic               [ NumUplinks-1:0][UpW-1:0] read_data,
    input  logic               [ NumUplinks-1:0]          read_corrupt,
    input  logic               [ NumUplinks-1:0]          read_fetched,
    input  logic               [   NumChips-1:0]          readback_valid,
    input  readback_t          [   NumChips-1:0]          readback,
    input  gld_health_e        [   NumChips-1:0]          health,
    input  logic               [   NumChips-1:0]          link_locked,
    input  logic                                          busy,
    input  logic               [ PageCountW-1:0]          used_pages,
    input  logic               [EntryCountW-1:0]          open_entries,
    output logic               [ NumUplinks-1:0][UpW-1:0] up_data,
    output logic               [ NumUplinks-1:0]          up_valid,
    input  logic               [ NumUplinks-1:0]          up_ready,
    output logic               [     Epochs-1:0]          epoch_busy,
    output gld_uplink_counts_t [ NumUplinks-1:0]          uplink_counts,
    output logic                                          monitor_packet,
    output counts_t            [   NumChips-1:0]          counts,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned CommandDepth = 4;
  localparam int unsigned ReadDepth = 8;
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned CommandCountW = $clog2(CommandDepth + 1);
  localparam int unsigned ReadCountW = $clog2(ReadDepth + 1);
  // Queued jobs and one last word in the output register
  localparam int unsigned EpochEvents = JobDepth + 1;
  localparam int unsigned EpochCountW = $clog2(EpochEvents + 1);
  // Request register and the store's two stages
  localparam int unsigned DescLatency = 3;
  localparam logic [PacketLengthW-1:0] BaseLength = PacketLengthW'(EventBaseWords);

  // Descriptor port sharing
  logic      [NumUplinks-1:0] desc_want;
  logic      [NumUplinks-1:0] desc_grant;
  logic      [   UplinkW-1:0] desc_grant_index;
  logic                       desc_grant_valid;
  desc_req_t [NumUplinks-1:0] desc_req_of;
  logic      [NumUplinks-1:0] desc_answer;
  logic                       desc_arbiter_mismatch;
  logic                       desc_port_mismatch;

  typedef struct packed {
    logic               valid;
    logic [UplinkW-1:0] uplink;
    desc_req_t          request;
  } desc_port_t;

  desc_port_t desc_port;
  desc_port_t desc_port_next;

  gld_rr_arb #(
      .N(NumUplinks)
  ) u_desc_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (desc_want),
      .advance     (desc_grant_valid),
      .grant       (desc_grant),
      .grant_index (desc_grant_index),
      .grant_valid (desc_grant_valid),
      .tmr_mismatch(desc_arbiter_mismatch)
  );

  always_comb begin
    desc_port_next.valid   = desc_grant_valid;
    desc_port_next.uplink  = desc_grant_index;
    desc_port_next.request = desc_req_of[desc_grant_index];
  end

  gld_tmr_reg #(
      .T(desc_port_t)
  ) u_tmr_desc_port (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (desc_port_next),
      .value   (desc_port),
      .mismatch(desc_port_mismatch)
  );

  assign desc_req_valid = desc_port.valid;
  assign desc_req = desc_port.request;

  // Monitoring class
  logic                                               monitor_valid;
  logic                                               monitor_ready;
  gld_monitor_packet_t                                monitor;
  logic                [NumUplinks-1:0]               monitor_take;
  logic                [NumUplinks-1:0]               monitor_sent;
  logic                [NumUplinks-1:0][CounterW-1:0] events_sent;
  logic                                               monitor_mismatch;

  assign monitor_ready = (monitor_take != '0);

  gld_monitor_queue #(
      .readback_t(readback_t),
      .counts_t  (counts_t),
      .monitor_t (gld_monitor_packet_t)
  ) u_monitor_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .status_period (cfg_now.status_period),
      .readback_valid(readback_valid),
      .readback      (readback),
      .health        (health),
      .link_locked   (link_locked),
      .busy          (busy),
      .used_pages    (used_pages),
      .open_entries  (open_entries),
      .events_sent   (events_sent),
      .packet_valid  (monitor_valid),
      .packet_ready  (monitor_ready),
      .packet        (monitor),
      .counts        (counts),
      .tmr_mismatch  (monitor_mismatch)
  );

  // One scheduler, job queue, read queues and formatter per uplink
  logic [NumUplinks-1:0]             uplink_mismatch;
  logic [NumUplinks-1:0][Epochs-1:0] uplink_epoch_busy;

  for (genvar u = 0; u < NumUplinks; u++) begin : g_uplink
    release_t release_here;
    logic     release_here_valid;

    // Release register
    // The table holds its offer until it sees the ready, so the copy of the last edge is the
    // offer of this one unless the ready fired on that edge. The job is queued on the accept,
    // and the ready goes out from a register on the next edge. In that cycle the copy still
    // shows the accepted event, so it is not valid here. The event enters its epoch count with
    // the handshake, while the table still counts it as open until then.
    typedef struct packed {
      logic     valid;
      logic     accepted;
      release_t offer;
    } release_copy_t;

    release_copy_t release_copy;
    release_copy_t release_copy_next;
    logic          release_copy_mismatch;
    logic          accept;

    always_comb begin
      release_copy_next.valid    = release_valid[u] && !release_ready[u];
      release_copy_next.accepted = accept;
      release_copy_next.offer    = release_event[u];
    end

    gld_tmr_reg #(
        .T(release_copy_t)
    ) u_tmr_release_copy (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (release_copy_next),
        .value   (release_copy),
        .mismatch(release_copy_mismatch)
    );

    assign release_ready[u] = release_copy.accepted;
    assign release_here = release_copy.offer;
    assign release_here_valid = release_copy.valid && !release_copy.accepted;

    // Chips to read
    logic [NumChips-1:0] done_mask;
    logic [NumChips-1:0] requested;
    logic [NumChips-1:0] answered;
    logic [NumChips-1:0] answered_now;
    logic [NumChips-1:0] pending;
    logic [ChipW-1:0]    next_chip;

    always_comb begin
      for (int unsigned c = 0; c < NumChips; c++) begin
        done_mask[c] = release_here_valid && (release_here.state[c] == ChipDone);
      end
    end

    assign pending = done_mask & ~requested;

    always_comb begin
      next_chip = '0;
      for (int unsigned c = NumChips; c > 0; c--) begin
        if (pending[c-1]) begin
          next_chip = ChipW'(c - 1);
        end
      end
    end

    // Descriptor reads in flight, oldest in the last stage
    typedef struct packed {
      logic [DescLatency-1:0]            valid;
      logic [DescLatency-1:0][ChipW-1:0] chip;
    } lookup_t;

    lookup_t                                lookup;
    lookup_t                                lookup_next;
    logic                                   lookup_mismatch;
    logic    [  DescLatency-1:0]            lookup_valid;
    logic    [  DescLatency-1:0][ChipW-1:0] lookup_chip;
    logic                                   answer;
    logic    [        ChipW-1:0]            answer_chip;
    logic    [CommandCountW-1:0]            command_count;
    logic    [  CommandCountW:0]            command_claim;
    logic                                   command_room;
    logic                                   issue;

    assign answer = lookup_valid[DescLatency-1];
    assign answer_chip = lookup_chip[DescLatency-1];
    assign desc_answer[u] = answer;

    // Each read in flight holds a command slot because its answer may add a command.
    always_comb begin
      command_claim = (CommandCountW + 1)'(command_count);
      for (int unsigned stage = 0; stage < DescLatency; stage++) begin
        command_claim = command_claim + (CommandCountW + 1)'(lookup_valid[stage]);
      end
    end

    assign command_room = command_claim < (CommandCountW + 1)'(CommandDepth);
    assign desc_want[u] = (pending != '0) && command_room;
    assign issue = desc_want[u] && desc_grant[u];

    always_comb begin
      desc_req_of[u] = '0;
      desc_req_of[u].entry = release_here.entry;
      desc_req_of[u].chip = next_chip;
    end

    always_comb begin
      lookup_next.valid   = {lookup.valid[DescLatency-2:0], issue};
      lookup_next.chip[0] = next_chip;
      for (int unsigned stage = 1; stage < DescLatency; stage++) begin
        lookup_next.chip[stage] = lookup.chip[stage-1];
      end
    end

    gld_tmr_reg #(
        .T(lookup_t)
    ) u_tmr_lookup (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (lookup_next),
        .value   (lookup),
        .mismatch(lookup_mismatch)
    );

    assign lookup_valid = lookup.valid;
    assign lookup_chip  = lookup.chip;

    // Release handshake
    typedef struct packed {
      logic [NumChips-1:0] requested;
      logic [NumChips-1:0] answered;
    } request_state_t;

    request_state_t request_state;
    request_state_t request_state_next;
    logic           request_mismatch;
    logic           job_in_ready;

    assign requested = request_state.requested;
    assign answered  = request_state.answered;

    always_comb begin
      answered_now = answered;
      if (answer) begin
        answered_now[answer_chip] = 1'b1;
      end
    end

    assign accept = release_here_valid && (answered_now == done_mask) && job_in_ready;

    always_comb begin
      request_state_next = request_state;
      if (accept) begin
        request_state_next = '0;
      end else begin
        if (issue) begin
          request_state_next.requested[next_chip] = 1'b1;
        end
        request_state_next.answered = answered_now;
      end
    end

    gld_tmr_reg #(
        .T(request_state_t)
    ) u_tmr_request_state (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (request_state_next),
        .value   (request_state),
        .mismatch(request_mismatch)
    );

    // Event descriptors
    // The head page is not kept, since only the read command needs it.
    typedef struct packed {
      logic [FragWordsW-1:0]   words;
      logic [FragRegionsW-1:0] regions;
      logic                    truncated;
      logic                    crc_error;
      logic                    corrupt;
    } descriptor_t;

    descriptor_t [     NumChips-1:0] stored;
    descriptor_t [     NumChips-1:0] desc_now;
    descriptor_t                     answered_desc;
    logic        [     NumChips-1:0] stored_mismatch;
    logic        [PacketLengthW-1:0] length_sum;
    logic        [PacketLengthW-1:0] length_sum_next;
    logic        [PacketLengthW-1:0] length_answered;
    logic        [PacketLengthW-1:0] length_total;
    logic                            length_mismatch;

    // Nothing of a corrupt descriptor is used
    always_comb begin
      answered_desc = '0;
      answered_desc.corrupt = desc_rsp_corrupt;
      if (!desc_rsp_corrupt) begin
        answered_desc.words = desc_rsp.words;
        answered_desc.regions = desc_rsp.regions;
        answered_desc.truncated = desc_rsp.truncated;
        answered_desc.crc_error = desc_rsp.crc_error;
      end
    end

    for (genvar c = 0; c < NumChips; c++) begin : g_stored
      gld_tmr_reg #(
          .T(descriptor_t)
      ) u_tmr_descriptor (
          .clk     (clk),
          .rst_n   (rst_n),
          .load    (answer && !accept && answer_chip == ChipW'(c)),
          .next    (answered_desc),
          .value   (stored[c]),
          .mismatch(stored_mismatch[c])
      );
    end

    // Keep a single adder here, fed by registers and the answer's word count only. With one
    // adder for the running sum and another for the job, synthesis shared them behind an
    // operand select on accept, which put the release handshake in front of the carry chain.
    // The corrupt mark selects the sum after the adder rather than clearing its operand,
    // because the mark's fanout to both schedulers made it the later input.
    assign length_answered = desc_rsp_corrupt ? length_sum :
        length_sum + PacketLengthW'(desc_rsp.words);
    assign length_total = answer ? length_answered : length_sum;
    assign length_sum_next = accept ? BaseLength : length_total;

    gld_tmr_reg #(
        .T          (logic [PacketLengthW-1:0]),
        .RESET_VALUE(BaseLength)
    ) u_tmr_length_sum (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (length_sum_next),
        .value   (length_sum),
        .mismatch(length_mismatch)
    );

    // Full buffer words of the event, the reader's reads, summed like the length
    logic [EventReadsW-1:0] reads_sum;
    logic [EventReadsW-1:0] reads_sum_next;
    logic [EventReadsW-1:0] reads_answered;
    logic [EventReadsW-1:0] reads_total;
    logic                   reads_mismatch;

    assign reads_answered = desc_rsp_corrupt ? reads_sum :
        reads_sum + EventReadsW'(desc_rsp.words[FragWordsW-1:ReadLaneW]);
    assign reads_total = answer ? reads_answered : reads_sum;
    assign reads_sum_next = accept ? '0 : reads_total;

    gld_tmr_reg #(
        .T(logic [EventReadsW-1:0])
    ) u_tmr_reads_sum (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (reads_sum_next),
        .value   (reads_sum),
        .mismatch(reads_mismatch)
    );

    // Tails of the answered descriptors, payload like the words they stand for
    gld_uplink_tails_t stored_tail;
    gld_uplink_tails_t tail_in;
    gld_tail_t         answered_tail;

    assign answered_tail = desc_rsp_corrupt ? '0 : desc_rsp.tail;

    always_ff @(posedge clk) begin
      if (answer && !accept) begin
        stored_tail[answer_chip] <= answered_tail;
      end
    end

    always_comb begin
      for (int unsigned c = 0; c < NumChips; c++) begin
        tail_in[c] = (answer && answer_chip == ChipW'(c)) ? answered_tail : stored_tail[c];
      end
    end

    always_comb begin
      for (int unsigned c = 0; c < NumChips; c++) begin
        desc_now[c] = (answer && answer_chip == ChipW'(c)) ? answered_desc : stored[c];
      end
    end

    // Job of the accepted event
    gld_uplink_job_t job_in;

    always_comb begin
      job_in = '0;
      job_in.l1id = release_here.l1id;
      job_in.bcid = release_here.bcid;
      job_in.epoch = release_here.epoch;
      job_in.length = length_total;
      job_in.reads = reads_total;
      for (int unsigned c = 0; c < NumChips; c++) begin
        job_in.fragment[c].flags.present = done_mask[c];
        job_in.fragment[c].flags.missing = !done_mask[c];
        job_in.fragment[c].flags.truncated = done_mask[c] && desc_now[c].truncated;
        job_in.fragment[c].flags.crc_error = done_mask[c] && desc_now[c].crc_error;
        job_in.fragment[c].flags.quarantined = (release_here.state[c] == ChipQuarantined);
        job_in.fragment[c].corrupt = done_mask[c] && desc_now[c].corrupt;
        if (done_mask[c]) begin
          job_in.fragment[c].regions = desc_now[c].regions;
          job_in.fragment[c].words   = desc_now[c].words;
        end
      end
    end

    // Job queue
    // Jobs shift towards slot 0 as the head leaves, so the formatter reads one register and no
    // read multiplexer sits in front of the CRC. It sees a job only from there, because a bypass
    // in the accept cycle would chain the descriptor answer, the length sum and the class pick
    // into the CRC. The tails move beside the jobs in plain flops.
    logic                              job_pop;
    gld_uplink_tails_t [ JobDepth-1:0] tail_slot;
    gld_uplink_job_t   [ JobDepth-1:0] job_slot;
    gld_uplink_job_t   [ JobDepth-1:0] job_slot_next;
    logic              [ JobDepth-1:0] job_slot_load;
    logic              [ JobDepth-1:0] job_slot_mismatch;
    logic              [JobCountW-1:0] job_count;
    logic              [JobCountW-1:0] job_count_next;
    logic              [JobCountW-1:0] job_landing;
    logic                              job_count_mismatch;
    logic                              head_valid;
    gld_uplink_job_t                   job_head;

    assign head_valid = (job_count != '0);
    assign job_head = job_slot[0];
    assign job_in_ready = (job_count != JobCountW'(JobDepth));
    assign job_landing = job_pop ? job_count - 1'b1 : job_count;

    always_comb begin
      job_count_next = job_count;
      if (accept && !job_pop) begin
        job_count_next = job_count + 1'b1;
      end else if (job_pop && !accept) begin
        job_count_next = job_count - 1'b1;
      end
    end

    gld_tmr_reg #(
        .T(logic [JobCountW-1:0])
    ) u_tmr_job_count (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (job_count_next),
        .value   (job_count),
        .mismatch(job_count_mismatch)
    );

    for (genvar slot = 0; slot < JobDepth; slot++) begin : g_job_slot
      logic lands;

      assign lands = accept && (job_landing == JobCountW'(slot));

      if (slot + 1 < JobDepth) begin : g_shift
        assign job_slot_next[slot] = lands ? job_in : job_slot[slot+1];
        assign job_slot_load[slot] = lands || (job_pop && (JobCountW'(slot + 1) < job_count));

        always_ff @(posedge clk) begin
          if (job_slot_load[slot]) begin
            tail_slot[slot] <= lands ? tail_in : tail_slot[slot+1];
          end
        end
      end else begin : g_last
        assign job_slot_next[slot] = job_in;
        assign job_slot_load[slot] = lands;

        always_ff @(posedge clk) begin
          if (lands) begin
            tail_slot[slot] <= tail_in;
          end
        end
      end

      gld_tmr_reg #(
          .T(gld_uplink_job_t)
      ) u_tmr_job (
          .clk     (clk),
          .rst_n   (rst_n),
          .load    (job_slot_load[slot]),
          .next    (job_slot_next[slot]),
          .value   (job_slot[slot]),
          .mismatch(job_slot_mismatch[slot])
      );
    end

    // Read commands
    logic      command_push;
    logic      command_in_ready;
    read_cmd_t command_in;
    logic      command_queue_mismatch;

    assign command_push = answer && (answered_desc.words != '0);

    always_comb begin
      command_in = read_command(desc_rsp.head_page, desc_rsp.words, answer_chip);
    end

    gld_fifo #(
        .T           (read_cmd_t),
        .DEPTH       (CommandDepth),
        .PROTECT_DATA(1'b1)
    ) u_command_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (command_push),
        .in_ready    (command_in_ready),
        .in_data     (command_in),
        .out_valid   (read_cmd_valid[u]),
        .out_ready   (read_cmd_ready[u]),
        .out_data    (read_cmd[u]),
        .count       (command_count),
        .tmr_mismatch(command_queue_mismatch)
    );

    // Payload queue
    logic                  payload_valid;
    logic                  payload_pop;
    logic [       UpW-1:0] payload;
    logic [ReadCountW-1:0] payload_count;
    logic                  payload_queue_mismatch;
    logic                  payload_corrupt;
    logic                  corrupt_valid;
    logic                  corrupt_ready;
    logic [ReadCountW-1:0] corrupt_count;
    logic                  corrupt_queue_mismatch;

    gld_fifo #(
        .T    (logic [UpW-1:0]),
        .DEPTH(ReadDepth)
    ) u_payload_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (read_valid[u]),
        .in_ready    (read_ready[u]),
        .in_data     (read_data[u]),
        .out_valid   (payload_valid),
        .out_ready   (payload_pop),
        .out_data    (payload),
        .count       (payload_count),
        .tmr_mismatch(payload_queue_mismatch)
    );

    // The corrupt marks run beside the payload in a protected queue of their own, because a
    // mark names the fragment whose trailer bit it sets while the payload words need no
    // protection.
    gld_fifo #(
        .T           (logic),
        .DEPTH       (ReadDepth),
        .PROTECT_DATA(1'b1)
    ) u_corrupt_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (read_valid[u]),
        .in_ready    (corrupt_ready),
        .in_data     (read_corrupt[u]),
        .out_valid   (corrupt_valid),
        .out_ready   (payload_pop),
        .out_data    (payload_corrupt),
        .count       (corrupt_count),
        .tmr_mismatch(corrupt_queue_mismatch)
    );

    // Formatter
    logic event_sent;
    logic event_discarded;
    logic sent_epoch;
    logic uplink_word;
    logic formatter_mismatch;
    logic formatter_idle;
    logic formatter_reads_clear;

    gld_uplink_formatter #(
        .job_t    (gld_uplink_job_t),
        .monitor_t(gld_monitor_packet_t)
    ) u_formatter (
        .clk            (clk),
        .rst_n          (rst_n),
        .enable         (uplink_ctrl.enable[u]),
        .monitor_owner  (uplink_ctrl.monitor == UplinkW'(u)),
        .job_valid      (head_valid),
        .job            (job_head),
        .job_tail       (tail_slot[0]),
        .job_pop        (job_pop),
        .payload_valid  (payload_valid),
        .payload        (payload),
        .payload_corrupt(payload_corrupt),
        .payload_pop    (payload_pop),
        .read_fetched   (read_fetched[u]),
        .monitor_valid  (monitor_valid),
        .monitor        (monitor),
        .monitor_take   (monitor_take[u]),
        .up_data        (up_data[u]),
        .up_valid       (up_valid[u]),
        .up_ready       (up_ready[u]),
        .event_sent     (event_sent),
        .event_discarded(event_discarded),
        .sent_epoch     (sent_epoch),
        .uplink_word    (uplink_word),
        .monitor_sent   (monitor_sent[u]),
        .idle           (formatter_idle),
        .reads_clear    (formatter_reads_clear),
        .tmr_mismatch   (formatter_mismatch)
    );

    always_comb begin
      uplink_counts[u] = '0;
      uplink_counts[u].event_sent = event_sent;
      uplink_counts[u].event_discarded = event_discarded;
      uplink_counts[u].uplink_word = uplink_word;
    end

    // Events sent for the status packet, a statistic
    // The pulse is registered before it is counted, which keeps up_ready out of the carry
    // chain, and the record adds it back so that it still holds the events sent before the
    // edge on which it became due.
    logic                sent_pulse;
    logic [CounterW-1:0] events_counted;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_pulse <= 1'b0;
        events_counted <= '0;
      end else begin
        sent_pulse <= event_sent;
        if (sent_pulse) begin
          events_counted <= events_counted + 1'b1;
        end
      end
    end

    assign events_sent[u] = events_counted + CounterW'(sent_pulse);

    // Events per epoch in flight, until sent or discarded
    logic [Epochs-1:0][EpochCountW-1:0] epoch_count;
    logic [Epochs-1:0]                  epoch_mismatch;
    logic                               event_done;

    assign event_done = event_sent || event_discarded;

    for (genvar e = 0; e < Epochs; e++) begin : g_epoch
      logic                   epoch_in;
      logic                   epoch_out;
      logic [EpochCountW-1:0] count_next;

      assign epoch_in  = release_ready[u] && (release_here.epoch == e[0]);
      assign epoch_out = event_done && (sent_epoch == e[0]);

      always_comb begin
        count_next = epoch_count[e];
        if (epoch_in && !epoch_out) begin
          count_next = epoch_count[e] + 1'b1;
        end else if (epoch_out && !epoch_in) begin
          count_next = epoch_count[e] - 1'b1;
        end
      end

      gld_tmr_reg #(
          .T(logic [EpochCountW-1:0])
      ) u_tmr_epoch_count (
          .clk     (clk),
          .rst_n   (rst_n),
          .load    (1'b1),
          .next    (count_next),
          .value   (epoch_count[e]),
          .mismatch(epoch_mismatch[e])
      );

      assign uplink_epoch_busy[u][e] = (epoch_count[e] != '0);

`ifndef SYNTHESIS
      epoch_count_no_wrap_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        epoch_in && !epoch_out |-> epoch_count[e] != '1);

      epoch_out_counted_a :
      assert property (@(posedge clk) disable iff (!rst_n)
        epoch_out |-> epoch_count[e] != '0 || epoch_in);
`endif
    end

    assign uplink_mismatch[u] = release_copy_mismatch || lookup_mismatch || request_mismatch ||
        (stored_mismatch != '0) || length_mismatch || reads_mismatch || job_count_mismatch ||
        (job_slot_mismatch != '0) || command_queue_mismatch || payload_queue_mismatch ||
        corrupt_queue_mismatch || formatter_mismatch || (epoch_mismatch != '0);

`ifndef SYNTHESIS
    // Conditions and values of the previous edge for the hold and order checks. Verilator
    // mixed up the two uplinks' instances of a |=> property in this generate block, so these
    // checks look one edge back through registers of their own.
    release_t        release_before;
    read_cmd_t       read_cmd_before;
    gld_uplink_job_t job_in_before;
    gld_uplink_job_t job_head_before;
    gld_uplink_job_t job_next_before;
    logic            release_waited;
    logic            read_cmd_waited;
    logic            job_first;
    logic            job_stayed;
    logic            job_moved;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        release_waited  <= 1'b0;
        read_cmd_waited <= 1'b0;
        job_first       <= 1'b0;
        job_stayed      <= 1'b0;
        job_moved       <= 1'b0;
      end else begin
        release_waited  <= release_valid[u] && !release_ready[u];
        read_cmd_waited <= read_cmd_valid[u] && !read_cmd_ready[u];
        job_first       <= accept && !head_valid;
        job_stayed      <= head_valid && !job_pop;
        job_moved       <= job_pop && job_count > JobCountW'(1);
      end
      release_before  <= release_event[u];
      read_cmd_before <= read_cmd[u];
      job_in_before   <= job_in;
      job_head_before <= job_head;
      job_next_before <= job_slot[1];
    end

    // Answer for the head event
    answer_for_head_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer |-> release_here_valid && release_here.state[answer_chip] == ChipDone);

    release_after_descriptors_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> requested == done_mask && !issue && (lookup_valid[DescLatency-2:0] == '0));

    release_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_waited |-> release_valid[u] && release_event[u] == release_before);

    // The ready answers only the offer that was copied and accepted
    ready_offered_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_ready[u] |-> release_valid[u] && release_event[u] == release_copy.offer);

    // The corrupt marks move with the payload words
    corrupt_queue_in_step_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      corrupt_count == payload_count && corrupt_valid == payload_valid &&
        corrupt_ready == read_ready[u]);

    corrupt_descriptor_no_read_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer && desc_rsp_corrupt |-> !command_push);

    command_no_overflow_a :
    assert property (@(posedge clk) disable iff (!rst_n) command_push |-> command_in_ready);

    command_not_empty_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_cmd_valid[u] |-> read_cmd[u].words != '0);

    // Read command hold
    read_cmd_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_cmd_waited |-> read_cmd_valid[u] && read_cmd[u] == read_cmd_before);

    // Answers in chip order
    answer_in_chip_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      answer |-> (answered >> answer_chip) == '0);

    // A job's reads are its fragments' full buffer words
    logic [EventReadsW-1:0] reads_of_fragments;

    always_comb begin
      reads_of_fragments = '0;
      for (int unsigned c = 0; c < NumChips; c++) begin
        reads_of_fragments = reads_of_fragments
            + EventReadsW'(job_in.fragment[c].words[FragWordsW-1:ReadLaneW]);
      end
    end

    job_reads_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> job_in.reads == reads_of_fragments);

    // The reader reads only for commands of queued jobs and of the event being gathered. With
    // neither, and the formatter between packets, every read made has been charged to a started
    // event, so the formatter's count is zero. This stands in for the reader's own idle, which the
    // scheduler does not see, and holds whatever the reader is doing.
    reads_counted_when_idle_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      formatter_idle && job_count == '0 && reads_sum == '0 |-> formatter_reads_clear);

    job_count_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) job_count <= JobCountW'(JobDepth));

    job_pop_held_a :
    assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> head_valid);

    // Queued jobs counted in their epochs, the job of this handshake from the next edge
    epoch_covers_jobs_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (EpochCountW + 1)'(job_count) <= (EpochCountW + 1)'(epoch_count[0]) +
        (EpochCountW + 1)'(epoch_count[1]) + (EpochCountW + 1)'(release_ready[u]));

    // Payload only under a job, queued or offered. With the descriptor port shared, the first
    // fragment's words can arrive before the last descriptor answer.
    payload_has_job_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (payload_count != '0) |-> head_valid || release_here_valid);

    // An accepted job reaches an idle formatter on the next edge
    job_registered_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_first |-> head_valid && job_head == job_in_before);

    // Job hold until popped
    job_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_stayed |-> head_valid && job_head == job_head_before);

    // Jobs leave in the order they came
    job_next_in_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_moved |-> head_valid && job_head == job_next_before);
`endif
  end

  always_comb begin
    epoch_busy = '0;
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      epoch_busy = epoch_busy | uplink_epoch_busy[u];
    end
  end

  // Monitoring packets sent
  // After a change of MONITOR both uplinks can end a monitoring packet on one edge. We pass
  // one pulse on and the other a cycle later, which never piles up because a packet takes
  // at least five cycles.
  logic monitor_carry;
  logic monitor_carry_next;
  logic carry_mismatch;

  assign monitor_packet = (monitor_sent != '0) || monitor_carry;
  assign monitor_carry_next = (monitor_sent == '1) || (monitor_carry && (monitor_sent != '0));

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_monitor_carry (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (monitor_carry_next),
      .value   (monitor_carry),
      .mismatch(carry_mismatch)
  );

  // Upset report
  logic mismatch_any;

  assign mismatch_any = (uplink_mismatch != '0) || desc_arbiter_mismatch || desc_port_mismatch
      || monitor_mismatch || carry_mismatch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_mismatch <= 1'b0;
    end else begin
      tmr_mismatch <= mismatch_any;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  desc_answer_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_rsp_valid == (desc_answer != '0));

  desc_answer_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(desc_answer));

  desc_request_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid |-> release_valid[desc_port.uplink]);

  // Only the owner takes a monitoring packet
  monitor_take_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    monitor_take != '0 |-> monitor_take == (NumUplinks'(1) << uplink_ctrl.monitor));

  monitor_carry_drains_a :
  assert property (@(posedge clk) disable iff (!rst_n) monitor_carry |-> monitor_sent == '0);
`endif

endmodule
