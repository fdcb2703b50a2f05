// Uplink packet formatter and class arbiter
//
// A deficit round robin in words picks the event or the monitoring class between packets,
// and the first word of the winner is loaded in the same cycle. The CRC takes each word as
// it enters the output register. The corrupt marks of an event's payload words and descriptors
// are gathered per chip for the first trailer word. A fragment's full buffer words come from
// the payload queue and the one to three words of a partial last word from the job's tail.
// While the uplink is disabled, words are made at full rate and dropped, and a packet that was
// under way when it was disabled is dropped to its end. We count the reader's buffer reads
// against the reads of the events started, and an event with reads starts once the first of
// them has been made, so no packet has a gap inside. Control state is held in protected
// registers.
module gld_uplink_formatter
  import gld_pkg::*;
  import gld_uplink_pkg::*;
#(
    parameter type job_t = gld_uplink_job_t,
    parameter type tails_t = gld_uplink_tails_t,
    parameter type monitor_t = gld_monitor_packet_t
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               enable,
    input  logic               monitor_owner,
    input  logic               job_valid,
    input  job_t               job,
    input  tails_t             job_tail,
    output logic               job_pop,
    input  logic               payload_valid,
    input  logic     [UpW-1:0] payload,
    input  logic               payload_corrupt,
    output logic               payload_pop,
    input  logic               read_fetched,
    input  logic               monitor_valid,
    input  monitor_t           monitor,
    output logic               monitor_take,
    output logic     [UpW-1:0] up_data,
    output logic               up_valid,
    input  logic               up_ready,
    output logic               event_sent,
    output logic               event_discarded,
    output logic               sent_epoch,
    output logic               uplink_word,
    output logic               monitor_sent,

    // For the scheduler's checks
    output logic idle,
    output logic reads_clear,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned DeficitEventW = PacketLengthW + 1;
  localparam int unsigned DeficitMonitorW = $clog2(MonitorQuantumWords + StatusPacketWords);
  localparam logic [DeficitEventW-1:0] EventCredit = DeficitEventW'(EventQuantumWords);
  localparam logic [DeficitMonitorW-1:0] MonitorCredit = DeficitMonitorW'(MonitorQuantumWords);
  localparam logic [PacketLengthW-1:0] ReadbackLength = PacketLengthW'(ReadbackPacketWords);
  localparam logic [PacketLengthW-1:0] StatusLength = PacketLengthW'(StatusPacketWords);
  localparam int unsigned ReadCountW = EventReadsW + 1;

  // Start rule constants, in cycles: word 0 to a fragment's first payload word, a read's grant
  // to its first lane in the payload queue, and the port's longest wait for an asking reader
  localparam int unsigned PayloadStart = EventHeaderWords + 1;
  localparam int unsigned ReadLatency = 4;
  localparam int unsigned ReadWait = 3;

  if (ReadLatency > PayloadStart + 1 || ReadWait + ReadLatency > PayloadStart + ReadLanes ||
      ReadWait + 1 > ReadLanes) begin : g_start_check
    $fatal(1, "gld_uplink_formatter: one read made no longer covers an event's payload");
  end

  typedef enum logic [3:0] {
    StepWord1    = 4'd0,
    StepWord2    = 4'd1,
    StepWord3    = 4'd2,
    StepFragment = 4'd3,
    StepPayload  = 4'd4,
    StepLength   = 4'd5,
    StepCrc      = 4'd6,
    StepWord4    = 4'd7,
    StepTail     = 4'd8
  } step_e;

  // Words left of the current fragment, full buffer words first
  typedef struct packed {
    logic [FragWordsW-1:0] full;
    logic [ReadLaneW-1:0]  tail;
  } remaining_t;

  typedef enum logic {
    ClassEvent   = 1'b0,
    ClassMonitor = 1'b1
  } class_e;

  // Packet state
  typedef struct packed {
    logic             active;
    logic             dropping;
    class_e           packet_class;
    step_e            step;
    logic [ChipW-1:0] chip;
    gld_packet_type_e monitor_kind;
  } packet_t;

  localparam packet_t PacketReset = '{
      active: 1'b0,
      dropping: 1'b0,
      packet_class: ClassEvent,
      step: StepWord1,
      chip: '0,
      monitor_kind: PacketReadback
  };

  packet_t                                          packet;
  packet_t                                          packet_next;
  logic                                             active;
  logic                                             dropping;
  logic                                             drop_word;
  logic                                             monitor_offered;
  class_e                                           packet_class;
  step_e                                            step;
  logic             [           ChipW-1:0]          chip;
  remaining_t                                       remaining;
  remaining_t                                       remaining_next;
  logic             [       TailLanes-1:0][UpW-1:0] tail_lanes;
  logic             [   PacketLengthW-1:0]          packet_length;
  logic             [   PacketLengthW-1:0]          packet_length_next;
  gld_packet_type_e                                 monitor_kind;
  logic             [MonitorBodyWords-1:0][UpW-1:0] monitor_body;
  logic             [        NumChips-1:0]          corrupt_seen;
  logic             [        NumChips-1:0]          corrupt_seen_next;
  logic             [        NumChips-1:0]          corrupt_chips;
  logic                                             corrupt_mismatch;
  logic                                             packet_mismatch;
  logic                                             remaining_mismatch;
  logic                                             length_mismatch;

  // Output stage
  logic                                             load;
  logic                                             produce;
  logic             [             UpW-1:0]          next_word;
  logic                                             word_last;
  logic                                             out_last;
  class_e                                           out_class;
  logic                                             out_epoch;
  logic             [            CrcW-1:0]          crc;

  // A disabled uplink drops its words, and the word it holds goes with them.
  assign drop_word = !enable || (active && dropping);
  assign load = !up_valid || up_ready || !enable;

  // Class arbiter
  typedef struct packed {
    class_e                     turn;
    logic [DeficitEventW-1:0]   deficit_event;
    logic [DeficitMonitorW-1:0] deficit_monitor;
    logic                       charge_event;
  } arbiter_t;

  arbiter_t                       arbiter;
  arbiter_t                       arbiter_next;
  logic                           arbiter_mismatch;
  class_e                         turn;
  logic     [  DeficitEventW-1:0] deficit_event;
  logic     [DeficitMonitorW-1:0] deficit_monitor;
  logic     [  DeficitEventW-1:0] event_size;
  logic     [DeficitMonitorW-1:0] monitor_size;
  logic     [  DeficitEventW-1:0] deficit_event_topped;
  logic     [DeficitMonitorW-1:0] deficit_monitor_topped;
  logic                           event_fits;
  logic                           event_fits_topped;
  logic                           monitor_fits;
  logic                           pick_valid;
  class_e                         pick;
  class_e                         turn_next;
  logic     [  DeficitEventW-1:0] deficit_event_next;
  logic     [DeficitMonitorW-1:0] deficit_monitor_next;
  logic                           charge_next;
  logic                           charge_event;
  logic                           packet_start;
  logic                           event_waiting;

  assign turn = arbiter.turn;
  assign deficit_event = arbiter.deficit_event;
  assign deficit_monitor = arbiter.deficit_monitor;
  assign charge_event = arbiter.charge_event;

  // Only the owning uplink sees the monitoring class, and a disabled one starts none.
  assign monitor_offered = monitor_valid && monitor_owner && enable;

  assign event_size = DeficitEventW'(job.length);
  assign monitor_size = (monitor.kind == PacketStatus) ? DeficitMonitorW'(StatusPacketWords)
                                                       : DeficitMonitorW'(ReadbackPacketWords);
  assign deficit_event_topped = deficit_event + EventCredit;
  assign deficit_monitor_topped = deficit_monitor + MonitorCredit;
  assign event_fits = event_size <= deficit_event;
  assign event_fits_topped = event_size <= deficit_event_topped;
  assign monitor_fits = monitor_size <= deficit_monitor;

  // Class pick
  // A monitoring packet fits once its quantum is added, which skips at most one turn. A class
  // alone on the uplink goes ahead with both deficits at zero. While the head event is held for
  // its first read, a monitoring packet goes in its place outside the round, charged to neither
  // class and leaving the turn as it is. Resetting the deficits there instead would hand the
  // event class a fresh quantum after every hold and cut the monitoring share below its
  // sixteenth when holds are frequent.
  always_comb begin
    pick_valid = event_waiting || monitor_offered;
    pick = ClassEvent;
    turn_next = turn;
    deficit_event_next = deficit_event;
    deficit_monitor_next = deficit_monitor;
    charge_next = 1'b0;
    if (event_waiting && monitor_offered) begin
      if (turn == ClassEvent) begin
        if (event_fits) begin
          pick = ClassEvent;
          charge_next = 1'b1;
        end else begin
          pick = ClassMonitor;
          turn_next = ClassMonitor;
          deficit_monitor_next = deficit_monitor_topped - monitor_size;
        end
      end else if (monitor_fits) begin
        pick = ClassMonitor;
        deficit_monitor_next = deficit_monitor - monitor_size;
      end else if (event_fits_topped) begin
        pick = ClassEvent;
        turn_next = ClassEvent;
        deficit_event_next = deficit_event_topped;
        charge_next = 1'b1;
      end else begin
        pick = ClassMonitor;
        deficit_event_next = deficit_event_topped;
        deficit_monitor_next = deficit_monitor_topped - monitor_size;
      end
    end else if (event_waiting) begin
      pick = ClassEvent;
      turn_next = ClassEvent;
      deficit_event_next = '0;
      deficit_monitor_next = '0;
    end else if (job_valid) begin
      pick = ClassMonitor;
    end else begin
      pick = ClassMonitor;
      turn_next = ClassMonitor;
      deficit_event_next = '0;
      deficit_monitor_next = '0;
    end
  end

  // Current fragment, whose corrupt mark reaches the trailer through corrupt_chips
  // verilator lint_off UNUSEDSIGNAL
  gld_uplink_fragment_t           fragment;
  // verilator lint_on UNUSEDSIGNAL
  logic                 [UpW-1:0] flags_word;
  logic                           last_chip;

  assign fragment  = job.fragment[chip];
  assign last_chip = (chip == ChipW'(NumChips - 1));

  always_comb begin
    flags_word = '0;
    flags_word[0+:BcidW] = job.bcid;
    for (int unsigned c = 0; c < NumChips; c++) begin
      flags_word[BcidW+FlagsW*c+:FlagsW] = job.fragment[c].flags;
    end
  end

  // Corrupted fragments of the event
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      corrupt_chips[c] = corrupt_seen[c] || job.fragment[c].corrupt;
    end
  end

  // Reads ahead
  // The count is the reader's reads less the reads of every event started. Between packets
  // every read of the started events has been made, so the count is what the reader has read
  // of the events to come. A start charges the job's reads on the next edge, which keeps the
  // adder off the start decision.
  typedef struct packed {
    logic                  charge;
    logic [ReadCountW-1:0] count;
  } reads_t;

  reads_t                  reads;
  reads_t                  reads_next;
  logic                    reads_mismatch;
  logic   [ReadCountW-1:0] read_count;
  logic                    reads_ready;

  assign read_count = reads.count;

  always_comb begin
    reads_next.charge = packet_start && (pick == ClassEvent);
    reads_next.count  = read_count + ReadCountW'(read_fetched);
    if (reads.charge) begin
      reads_next.count = reads_next.count - ReadCountW'(job.reads);
    end
  end

  gld_tmr_reg #(
      .T(reads_t)
  ) u_tmr_reads (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (reads_next),
      .value   (reads),
      .mismatch(reads_mismatch)
  );

  // Start rule
  // One read of the event made is enough, counting the pulse of this cycle. With word 0 in cycle
  // t, that read was granted by t - 1 and its lanes are queued by t + 3, ahead of the first
  // payload word in t + 4. A reader asking from t on is granted by t + 3 and then once in every
  // four cycles, so read k + 1 of the event is queued by t + 7 + 4k, while its first lane is due
  // in t + 8 + 4k at the earliest. Fragment headers and tail words only put the due cycles later.
  assign reads_ready   = (job.reads == '0) || (read_count != '0) || read_fetched;
  assign event_waiting = job_valid && reads_ready;

  // Next word
  always_comb begin
    next_word = '0;
    produce   = 1'b0;
    word_last = 1'b0;
    if (!active) begin
      produce = load && pick_valid;
      if (pick == ClassEvent) begin
        next_word[PacketTypeLsb+:PacketTypeW] = PacketEvent;
        next_word[0+:PacketLengthW] = job.length;
      end else begin
        next_word[PacketTypeLsb+:PacketTypeW] = monitor.kind;
        next_word[0+:PacketLengthW] = (monitor.kind == PacketStatus) ? StatusLength
                                                                     : ReadbackLength;
      end
    end else begin
      produce = load;
      case (step)
        StepWord1: begin
          next_word = (packet_class == ClassEvent) ? job.l1id : monitor_body[0];
        end
        StepWord2: begin
          next_word = (packet_class == ClassEvent) ? flags_word : monitor_body[1];
        end
        StepWord3: begin
          next_word = monitor_body[2];
        end
        StepWord4: begin
          next_word = monitor_body[3];
        end
        StepFragment: begin
          next_word = {chip, fragment.flags, fragment.regions, fragment.words};
        end
        StepPayload: begin
          next_word = payload;
          produce   = load && payload_valid;
        end
        StepTail: begin
          next_word = tail_lanes[0];
        end
        StepLength: begin
          next_word = UpW'(packet_length);
          if (packet_class == ClassEvent) begin
            next_word[TrailerCorruptLsb+:NumChips] = corrupt_chips;
          end
        end
        StepCrc: begin
          next_word = crc;
          word_last = 1'b1;
        end
        default: begin
          produce = 1'b0;
        end
      endcase
    end
  end

  assign payload_pop = produce && active && (step == StepPayload);
  assign job_pop = produce && active && (step == StepCrc) && (packet_class == ClassEvent);
  assign monitor_take = produce && !active && (pick == ClassMonitor);

  // Packet walk
  assign active = packet.active;
  assign packet_class = packet.packet_class;
  assign dropping = packet.dropping;
  assign step = packet.step;
  assign chip = packet.chip;
  assign monitor_kind = packet.monitor_kind;

  always_comb begin
    packet_next = packet;
    remaining_next = remaining;
    packet_length_next = packet_length;
    if (produce) begin
      if (!active) begin
        packet_next.active = 1'b1;
        packet_next.dropping = !enable;
        packet_next.packet_class = pick;
        packet_next.step = StepWord1;
        packet_next.chip = '0;
        if (pick == ClassEvent) begin
          packet_length_next = job.length;
        end else begin
          packet_next.monitor_kind = monitor.kind;
          packet_length_next = (monitor.kind == PacketStatus) ? StatusLength : ReadbackLength;
        end
      end else begin
        packet_next.dropping = dropping || !enable;
        case (step)
          StepWord1: begin
            packet_next.step = StepWord2;
          end
          StepWord2: begin
            if (packet_class == ClassEvent) begin
              packet_next.step = StepFragment;
            end else if (monitor_kind == PacketStatus) begin
              packet_next.step = StepWord3;
            end else begin
              packet_next.step = StepLength;
            end
          end
          StepWord3: begin
            packet_next.step = StepWord4;
          end
          StepWord4: begin
            packet_next.step = StepLength;
          end
          StepFragment: begin
            remaining_next.full = {fragment.words[FragWordsW-1:ReadLaneW], ReadLaneW'(0)};
            remaining_next.tail = fragment.words[ReadLaneW-1:0];
            if (fragment.words[FragWordsW-1:ReadLaneW] != '0) begin
              packet_next.step = StepPayload;
            end else if (fragment.words != '0) begin
              packet_next.step = StepTail;
            end else if (last_chip) begin
              packet_next.step = StepLength;
            end else begin
              packet_next.chip = chip + 1'b1;
            end
          end
          StepPayload: begin
            remaining_next.full = remaining.full - 1'b1;
            if (remaining.full == FragWordsW'(1'b1)) begin
              if (remaining.tail != '0) begin
                packet_next.step = StepTail;
              end else if (last_chip) begin
                packet_next.step = StepLength;
              end else begin
                packet_next.step = StepFragment;
                packet_next.chip = chip + 1'b1;
              end
            end
          end
          StepTail: begin
            remaining_next.tail = remaining.tail - 1'b1;
            if (remaining.tail == ReadLaneW'(1'b1)) begin
              if (last_chip) begin
                packet_next.step = StepLength;
              end else begin
                packet_next.step = StepFragment;
                packet_next.chip = chip + 1'b1;
              end
            end
          end
          StepLength: begin
            packet_next.step = StepCrc;
          end
          StepCrc: begin
            packet_next.active = 1'b0;
          end
          default: begin
            packet_next.active = 1'b0;
          end
        endcase
      end
    end
  end

  gld_tmr_reg #(
      .T          (packet_t),
      .RESET_VALUE(PacketReset)
  ) u_tmr_packet (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (packet_next),
      .value   (packet),
      .mismatch(packet_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [PacketLengthW-1:0])
  ) u_tmr_length (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (packet_length_next),
      .value   (packet_length),
      .mismatch(length_mismatch)
  );

  always_comb begin
    corrupt_seen_next = corrupt_seen;
    if (produce && !active) begin
      corrupt_seen_next = '0;
    end else if (payload_pop && payload_corrupt) begin
      corrupt_seen_next[chip] = 1'b1;
    end
  end

  gld_tmr_reg #(
      .T(logic [NumChips-1:0])
  ) u_tmr_corrupt_seen (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (corrupt_seen_next),
      .value   (corrupt_seen),
      .mismatch(corrupt_mismatch)
  );

  gld_tmr_reg #(
      .T(remaining_t)
  ) u_tmr_word_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (remaining_next),
      .value   (remaining),
      .mismatch(remaining_mismatch)
  );

  // Tail of the current fragment, a lane a word
  always_ff @(posedge clk) begin
    if (produce && active && step == StepFragment) begin
      tail_lanes <= job_tail[chip];
    end else if (produce && active && step == StepTail) begin
      tail_lanes <= tail_lanes >> UpW;
    end
  end

  // Event deficit
  // We charge the registered packet length to keep the descriptor answered in the start cycle
  // on the compare path only.
  assign packet_start = produce && !active;

  always_comb begin
    arbiter_next = arbiter;
    arbiter_next.charge_event = packet_start && charge_next;
    if (packet_start) begin
      arbiter_next.turn = turn_next;
      arbiter_next.deficit_monitor = deficit_monitor_next;
      arbiter_next.deficit_event = deficit_event_next;
    end else if (charge_event) begin
      arbiter_next.deficit_event = deficit_event - DeficitEventW'(packet_length);
    end
  end

  gld_tmr_reg #(
      .T(arbiter_t)
  ) u_tmr_arbiter (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (arbiter_next),
      .value   (arbiter),
      .mismatch(arbiter_mismatch)
  );

  // Monitoring body, taken at the packet start
  always_ff @(posedge clk) begin
    if (monitor_take) begin
      monitor_body <= monitor.body;
    end
  end

  // Packet CRC
  logic crc_clear;
  logic crc_enable;

  assign crc_clear  = produce && !active;
  assign crc_enable = produce && !word_last;

  gld_crc32 #(
      .DataW(UpW)
  ) u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (crc_clear),
      .enable(crc_enable),
      .data  (next_word),
      .crc   (crc)
  );

  // Output register
  typedef struct packed {
    logic   last;
    class_e word_class;
    logic   epoch;
  } tag_t;

  tag_t   word_tag;
  tag_t   out_tag;
  logic   word_epoch;
  class_e word_class;
  logic   up_valid_mismatch;
  logic   up_data_mismatch;
  logic   tag_mismatch;

  assign word_class = active ? packet_class : pick;
  assign word_epoch = job.epoch;
  assign word_tag   = '{last: word_last, word_class: word_class, epoch: word_epoch};

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_up_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (load),
      .next    (produce && !drop_word),
      .value   (up_valid),
      .mismatch(up_valid_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [UpW-1:0])
  ) u_tmr_up_data (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (load && produce && !drop_word),
      .next    (next_word),
      .value   (up_data),
      .mismatch(up_data_mismatch)
  );

  gld_tmr_reg #(
      .T(tag_t)
  ) u_tmr_out_tag (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (load && produce && !drop_word),
      .next    (word_tag),
      .value   (out_tag),
      .mismatch(tag_mismatch)
  );

  assign out_last  = out_tag.last;
  assign out_class = out_tag.word_class;
  assign out_epoch = out_tag.epoch;

  // Pulses
  // An event ends discarded when its last word is made while dropping, or when the uplink is
  // disabled while that word waits in the output register. The two never meet in one cycle.
  logic sent;
  logic discard_made;
  logic discard_held;

  assign sent = up_valid && up_ready;
  assign uplink_word = sent;
  assign event_sent = sent && out_last && (out_class == ClassEvent);
  assign monitor_sent = sent && out_last && (out_class == ClassMonitor);
  assign discard_made = produce && active && (step == StepCrc) && (packet_class == ClassEvent) &&
      drop_word;
  assign discard_held = up_valid && !up_ready && !enable && out_last && (out_class == ClassEvent);
  assign event_discarded = discard_made || discard_held;
  assign sent_epoch = discard_made ? job.epoch : out_epoch;

  assign idle = !active;
  assign reads_clear = (read_count == '0);

  // Upset report
  assign tmr_mismatch = packet_mismatch || length_mismatch || remaining_mismatch ||
      arbiter_mismatch || up_valid_mismatch || up_data_mismatch || tag_mismatch ||
      corrupt_mismatch || reads_mismatch;

`ifndef SYNTHESIS
  // Assertions
  hold_while_stalled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_valid && !up_ready && enable |=> up_valid && $stable(
      up_data
  ));

  // Disabled, the valid register falls on the next edge and stays low
  disabled_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> !up_valid);

  dropping_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) active && dropping |-> !up_valid);

  discard_single_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(discard_made && discard_held) && !(event_sent && event_discarded));

  monitor_only_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n) monitor_take |-> monitor_owner && enable);

  // A disabled uplink walks its packet at full rate, waiting only for payload
  disabled_full_rate_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !enable && active && !(step == StepPayload && !payload_valid) |-> produce);

  // A dropped monitoring packet is not counted
  monitor_dropped_silent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    active && dropping && packet_class == ClassMonitor |-> !monitor_sent);

  payload_in_event_a :
  assert property (@(posedge clk) disable iff (!rst_n) payload_pop |-> packet_class == ClassEvent);

  // Payload words per event, from the queue and from the tails
  logic [PacketLengthW-1:0] payload_words;
  logic                     tail_word;

  assign tail_word = produce && active && (step == StepTail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_words <= '0;
    end else if (packet_start) begin
      payload_words <= '0;
    end else if (payload_pop || tail_word) begin
      payload_words <= payload_words + 1'b1;
    end
  end

  payload_total_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    active && (packet_class == ClassEvent) && (step == StepLength) |->
      payload_words == packet_length - PacketLengthW'(EventBaseWords));

  job_pop_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> job_valid);

  event_job_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    active && packet_class == ClassEvent |-> job_valid && job.length == packet_length);

  monitor_deficit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    deficit_monitor < DeficitMonitorW'(MonitorQuantumWords + StatusPacketWords));

  event_deficit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) deficit_event[DeficitEventW-1] == 1'b0);

  charge_in_event_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_event |-> active && packet_class == ClassEvent &&
      DeficitEventW'(packet_length) <= deficit_event);

  payload_words_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    active && step == StepPayload |-> remaining.full != '0);

  tail_words_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    active && step == StepTail |-> remaining.tail != '0 && remaining.full == '0);

  tail_in_event_a :
  assert property (@(posedge clk) disable iff (!rst_n) tail_word |-> packet_class == ClassEvent);

  // Every read of the started events is made by the end of their packets
  reads_idle_non_negative_a :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> !read_count[ReadCountW-1]);

  reads_charge_in_event_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    reads.charge |-> active && packet_class == ClassEvent);

  // No idle cycle inside a packet: the payload is there whenever the output can take a word
  payload_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    active && step == StepPayload && load |-> payload_valid);
`endif

endmodule
