// Uplink monitoring class
//
// Each chip's readbacks wait in a short queue and are dropped and counted when it is full.
// The queues and the periodic status record share the formatter by round robin, and a status
// record still waiting only has its contents refreshed at the next period end. The record
// holds the events sent on each uplink. The packet offered to the formatters waits in an offer
// register, so neither the formatters' pick nor the queues' pop crosses the other in one cycle.
// Control state is held in protected registers.
module gld_monitor_queue
  import gld_pkg::*;
  import gld_uplink_pkg::*;
#(
    parameter type readback_t = gld_readback_t,
    parameter type counts_t   = gld_chip_counts_t,
    parameter type monitor_t  = gld_monitor_packet_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic        [StatusPeriodW-1:0]               status_period,
    input  logic        [     NumChips-1:0]               readback_valid,
    input  readback_t   [     NumChips-1:0]               readback,
    input  gld_health_e [     NumChips-1:0]               health,
    input  logic        [     NumChips-1:0]               link_locked,
    input  logic                                          busy,
    input  logic        [   PageCountW-1:0]               used_pages,
    input  logic        [  EntryCountW-1:0]               open_entries,
    input  logic        [   NumUplinks-1:0][CounterW-1:0] events_sent,
    output logic                                          packet_valid,
    input  logic                                          packet_ready,
    output monitor_t                                      packet,
    output counts_t     [     NumChips-1:0]               counts,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned Sources = NumChips + 1;
  localparam int unsigned SourceW = $clog2(Sources);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam logic [SourceW-1:0] StatusSource = SourceW'(NumChips);

  // Readback queues
  logic      [NumChips-1:0]                  queue_in_ready;
  logic      [NumChips-1:0]                  queue_out_valid;
  logic      [NumChips-1:0]                  queue_pop;
  readback_t [NumChips-1:0]                  queue_head;
  logic      [NumChips-1:0][QueueCountW-1:0] queue_count;
  logic      [NumChips-1:0]                  overflow;
  logic      [NumChips-1:0]                  room;
  logic      [NumChips-1:0]                  offered;
  logic      [NumChips-1:0]                  queue_mismatch;

  for (genvar chip = 0; chip < NumChips; chip++) begin : g_queue
    gld_fifo #(
        .T    (readback_t),
        .DEPTH(QueueDepth)
    ) u_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (readback_valid[chip] && room[chip]),
        .in_ready    (queue_in_ready[chip]),
        .in_data     (readback[chip]),
        .out_valid   (queue_out_valid[chip]),
        .out_ready   (queue_pop[chip]),
        .out_data    (queue_head[chip]),
        .count       (queue_count[chip]),
        .tmr_mismatch(queue_mismatch[chip])
    );

    // A readback keeps its place in the queue until its packet is taken from the offer register
    assign room[chip] = (queue_count[chip] + QueueCountW'(offered[chip]))
        < QueueCountW'(QueueDepth);
    assign overflow[chip] = readback_valid[chip] && !room[chip];

    always_comb begin
      counts[chip] = '0;
      counts[chip].readback_overflow = overflow[chip];
    end
  end

  // Status period
  logic [StatusPeriodW-1:0]          status_count;
  logic [StatusPeriodW-1:0]          status_count_next;
  logic                              status_due;
  logic                              status_pending;
  logic                              status_pending_next;
  logic                              status_offered_next;
  logic [          UpW-1:0]          status_state;
  logic [          UpW-1:0]          status_occupancy;
  logic [   NumUplinks-1:0][UpW-1:0] status_events;
  logic [          UpW-1:0]          state_now;
  logic [          UpW-1:0]          occupancy_now;
  logic                              count_mismatch;
  logic                              pending_mismatch;

  assign status_due = (status_period != '0) && (status_count >= status_period - 1'b1);

  always_comb begin
    if (status_period == '0 || status_due) begin
      status_count_next = '0;
    end else begin
      status_count_next = status_count + 1'b1;
    end
  end

  gld_tmr_reg #(
      .T(logic [StatusPeriodW-1:0])
  ) u_tmr_status_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (status_count_next),
      .value   (status_count),
      .mismatch(count_mismatch)
  );

  always_comb begin
    state_now = '0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      state_now[HealthW*chip+:HealthW] = health[chip];
    end
    state_now[StatusLockedLsb+:NumChips] = link_locked;
    state_now[StatusBusyBit] = busy;
    occupancy_now = '0;
    occupancy_now[0+:PageCountW] = used_pages;
    occupancy_now[OccupancyEntriesLsb+:EntryCountW] = open_entries;
  end

  // Status record refresh
  // A record in the offer register is still waiting, so a period end refreshes it in place and
  // raises no second record.
  always_comb begin
    status_pending_next = status_pending;
    if (status_offered_next) begin
      status_pending_next = 1'b0;
    end else if (status_due) begin
      status_pending_next = 1'b1;
    end
  end

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_status_pending (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (status_pending_next),
      .value   (status_pending),
      .mismatch(pending_mismatch)
  );

  // Record contents
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_state <= '0;
      status_occupancy <= '0;
      status_events <= '0;
    end else if (status_due) begin
      status_state <= state_now;
      status_occupancy <= occupancy_now;
      status_events <= events_sent;
    end
  end

  // Source round robin
  logic [Sources-1:0] request;
  logic [Sources-1:0] grant;
  logic [SourceW-1:0] grant_index;
  logic               grant_valid;
  logic               load_offer;
  logic               take;
  logic               arbiter_mismatch;

  assign request = {status_pending, queue_out_valid};

  gld_rr_arb #(
      .N(Sources)
  ) u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (request),
      .advance     (load_offer),
      .grant       (grant),
      .grant_index (grant_index),
      .grant_valid (grant_valid),
      .tmr_mismatch(arbiter_mismatch)
  );

  // Offer register
  // It loads only while empty, which costs one idle cycle after each take. A packet is at least
  // three words long, so the next offer is always ready before a formatter can take it.
  typedef struct packed {
    logic               valid;
    logic [SourceW-1:0] source;
  } offer_control_t;

  offer_control_t offer;
  offer_control_t offer_next;
  readback_t      offer_readback;
  logic           offer_mismatch;

  assign load_offer = !offer.valid && grant_valid;
  assign take = offer.valid && packet_ready;
  assign queue_pop = load_offer ? grant[NumChips-1:0] : '0;

  always_comb begin
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      offered[chip] = offer.valid && (offer.source == SourceW'(chip));
    end
  end
  assign status_offered_next = (offer.valid && !take && (offer.source == StatusSource))
      || (load_offer && grant[NumChips]);

  always_comb begin
    offer_next = offer;
    if (load_offer) begin
      offer_next.valid  = 1'b1;
      offer_next.source = grant_index;
    end else if (take) begin
      offer_next.valid = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(offer_control_t)
  ) u_tmr_offer (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (offer_next),
      .value   (offer),
      .mismatch(offer_mismatch)
  );

  // Readback payload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_readback <= '0;
    end else if (load_offer) begin
      offer_readback <= queue_head[grant_index[ChipW-1:0]];
    end
  end

  // Offered packet
  assign packet_valid = offer.valid;

  always_comb begin
    packet = '0;
    if (offer.source == StatusSource) begin
      packet.kind = PacketStatus;
      packet.body[0] = status_state;
      packet.body[1] = status_occupancy;
      for (int unsigned u = 0; u < NumUplinks; u++) begin
        packet.body[2+u] = status_events[u];
      end
    end else begin
      packet.kind = PacketReadback;
      packet.body[0][ReadbackAddrW+:ChipW] = offer.source[ChipW-1:0];
      packet.body[0][0+:ReadbackAddrW] = offer_readback.address;
      packet.body[1] = offer_readback.data;
    end
  end

  // Upset report
  assign tmr_mismatch = (queue_mismatch != '0) || count_mismatch || pending_mismatch ||
      arbiter_mismatch || offer_mismatch;

`ifndef SYNTHESIS
  // Source wait bound
  // We count the packets taken from other sources while a source waits, which round robin
  // keeps below the number of sources.
  logic [Sources-1:0][SourceW:0] passed_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int unsigned source = 0; source < Sources; source++) begin
        if (!request[source] || (load_offer && grant[source])) begin
          passed_over[source] <= '0;
        end else if (load_offer) begin
          passed_over[source] <= passed_over[source] + 1'b1;
        end
      end
    end
  end

  for (genvar source = 0; source < Sources; source++) begin : g_source_checks
    source_wait_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      passed_over[source] < (SourceW + 1)'(Sources));
  end

  // Readback scoreboard
  // A model queue per chip holds the readbacks that were kept, so a dropped readback that
  // reached the packet or a drop with room left is caught.
  readback_t kept[NumChips][$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        kept[chip].delete();
      end
    end else begin
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        occupancy_model_a : assert (kept[chip].size() == int'(queue_count[chip]));

        room_kept_a : assert (!(readback_valid[chip] && room[chip]) || queue_in_ready[chip]);

        overflow_full_a :
        assert (overflow[chip] == (readback_valid[chip]
                                   && (kept[chip].size() + int'(offered[chip]) >= QueueDepth)));

        if (queue_pop[chip]) begin
          readback_order_a :
          assert ((kept[chip].size() != 0) && (queue_head[chip] == kept[chip][0]));
          if (kept[chip].size() != 0) begin
            void'(kept[chip].pop_front());
          end
        end

        if (readback_valid[chip] && !overflow[chip]) begin
          kept[chip].push_back(readback[chip]);
        end
      end
    end
  end

  // Offer held until taken
  offer_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    packet_valid && !packet_ready |=> packet_valid && $stable(
      offer.source
  ));
`endif

endmodule
