// Record unpacker
//
// Cuts one region record a cycle from the data blocks of a fragment, carrying a record that
// runs over into the next block. The cycle that ends a block already takes the next work order.
// Control state is held in protected registers.
module gld_record_unpacker
  import gld_pkg::*;
  import gld_rx_pkg::*;
#(
    parameter type token_t = gld_pkg::gld_token_t
) (
    input  logic                            clk,
    // Reset in assertion disables
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                            cmd_valid,
    output logic                            cmd_ready,
    input  gld_rx_cmd_t                     cmd,
    output logic                            token_valid,
    output token_t                          token,
    output logic                            crc_error,
    output logic                            region_received,
    output logic        [TrailerCountW-1:0] regions_truncated,
    output logic        [TrailerCountW-1:0] regions_dropped,
    output logic                            fragment_truncated,
    output logic                            fragment_lost,
    output logic                            tmr_mismatch
);

  localparam int unsigned TotsW = HitMapW * TotW;
  localparam logic [UnpackCountW-1:0] SlotBits = UnpackCountW'(SlotW);
  localparam logic [UnpackCountW-1:0] BlockBits = UnpackCountW'(PayloadW);
  localparam int unsigned HitCountW = $clog2(HitMapW + 1);
  localparam int unsigned TotShift = $clog2(TotW);
  localparam logic [HitCountW-1:0] HitCountMax = '1;
  localparam int unsigned PixelsPerStage = 2;
  localparam int unsigned Pairs = HitMapW / PixelsPerStage;

  // Hit count tree
  function automatic logic [HitCountW-1:0] count_hits(input logic [HitMapW-1:0] map);
    logic [HitCountW-1:0] pair_sums[Pairs];
    logic [HitCountW-1:0] total;
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      pair_sums[pair] = HitCountW'(map[PixelsPerStage*pair])
          + HitCountW'(map[PixelsPerStage*pair+1]);
    end
    for (int unsigned span = 1; span < Pairs; span = span * 2) begin
      for (int unsigned pair = 0; pair + span < Pairs; pair = pair + 2 * span) begin
        pair_sums[pair] = pair_sums[pair] + pair_sums[pair+span];
      end
    end
    total = pair_sums[0];
    return total;
  endfunction

  // Buffer fill, fragment state and region counts
  typedef struct packed {
    logic [UnpackCountW-1:0] fill;
    logic running;
    logic closed_first;
    logic [TrailerCountW-1:0] received;
    logic [TrailerCountW-1:0] lost_received;
  } state_t;

  // Token fields but the region, which is payload. Entry and epoch stay zero until the filter.
  typedef struct packed {
    logic valid;
    gld_token_kind_e kind;
    logic [TagW-1:0] tag;
    logic [BcidW-1:0] bcid;
    logic crc_error;
    logic truncated;
  } token_control_t;

  typedef struct packed {
    logic crc_error;
    logic region_received;
    logic truncated_counted;
    logic [TrailerCountW-1:0] regions_truncated;
    logic [TrailerCountW-1:0] regions_dropped;
    logic fragment_truncated;
    logic fragment_lost;
  } increments_t;

  state_t state;
  state_t state_next;
  token_control_t token_control;
  token_control_t token_control_next;
  increments_t increments;
  increments_t increments_next;
  gld_region_t token_region;
  logic state_mismatch;
  logic token_mismatch;
  logic increments_mismatch;

  // Work buffer
  logic [UnpackW-1:0] work;
  logic [UnpackCountW-1:0] fill;
  logic running;
  logic closed_first;
  logic [TrailerCountW-1:0] received;
  logic [TrailerCountW-1:0] lost_received;

  logic [HitMapW-1:0] hit_map;
  logic [HitCountW-1:0] hits;
  logic [UnpackCountW-1:0] record_bits;
  logic [UnpackCountW-1:0] fill_after_slot;
  logic [UnpackCountW-1:0] tots_room;
  logic [HitCountW-1:0] hits_room;
  logic runs_over;
  logic [UnpackW-1:0] work_after_slot;
  logic [UnpackW-1:0] work_after_record;
  logic [UnpackCountW-1:0] fill_after_record;
  logic block_done;
  logic emit;
  logic free;
  logic [UnpackW-1:0] carry;
  logic [UnpackCountW-1:0] carry_fill;
  logic [TotsW-1:0] tot_expanded;

  logic [UnpackW-1:0] work_next;
  logic [UnpackCountW-1:0] fill_next;
  logic running_next;
  logic closed_first_next;
  logic [TrailerCountW-1:0] received_next;
  logic [TrailerCountW-1:0] lost_received_next;
  logic token_valid_next;
  // Entry and epoch are filled in by the filter
  // verilator lint_off UNUSEDSIGNAL
  token_t token_next;
  // verilator lint_on UNUSEDSIGNAL
  logic crc_error_next;
  logic truncated_counted_next;
  logic [TrailerCountW-1:0] regions_truncated_next;
  logic [TrailerCountW-1:0] regions_dropped_next;
  logic fragment_truncated_next;
  logic fragment_lost_next;

  logic [TrailerCountW-1:0] trailer_count;

  // Record at the bottom of the buffer. Its length is the slot plus one ToT per hit, and we
  // compare and shift by the hit count against a fill that has the slot taken off ahead, to
  // keep the length adder off the path through the work buffer.
  assign hit_map = work[RegionAddrW+:HitMapW];
  assign hits = count_hits(hit_map);
  assign record_bits = UnpackCountW'(record_length(hit_map));
  assign fill_after_slot = fill - SlotBits;
  assign tots_room = fill_after_slot >> TotShift;
  assign hits_room = (tots_room > UnpackCountW'(HitCountMax)) ? HitCountMax
      : tots_room[HitCountW-1:0];
  assign runs_over = (hits > hits_room);
  assign work_after_slot = work >> SlotW;

  // ToT shift, two pixels a stage
  always_comb begin
    work_after_record = work_after_slot;
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      case (hit_map[PixelsPerStage*pair+:PixelsPerStage])
        {PixelsPerStage{1'b0}} : work_after_record = work_after_record;
        {PixelsPerStage{1'b1}} : work_after_record = work_after_record >> (PixelsPerStage * TotW);
        default: work_after_record = work_after_record >> TotW;
      endcase
    end
  end
  assign fill_after_record = fill_after_slot - UnpackCountW'({hits, TotShift'(0)});

  // A block ends on padding or on a record that runs past it
  assign block_done = running && ((fill < SlotBits) || (hit_map == '0) || runs_over);
  assign emit = running && !block_done;
  assign free = !running || block_done;

  always_comb begin
    carry = work;
    carry_fill = fill;
    if (running && ((fill < SlotBits) || (hit_map == '0))) begin
      carry = '0;
      carry_fill = '0;
    end
  end

  // ToT expansion
  always_comb begin
    for (int unsigned pixel = 0; pixel < HitMapW; pixel++) begin
      automatic logic [HitMapW-1:0] below = ~({HitMapW{1'b1}} << pixel);
      automatic int unsigned rank = unsigned'($countones(hit_map & below));
      tot_expanded[pixel*TotW+:TotW] = hit_map[pixel] ? work[SlotW+rank*TotW+:TotW] : '0;
    end
  end

  assign trailer_count = cmd.payload[TrailerCountLsb+:TrailerCountW];

  // Step
  always_comb begin
    work_next = work;
    fill_next = fill;
    running_next = running;
    closed_first_next = closed_first;
    received_next = received;
    lost_received_next = lost_received;
    token_valid_next = 1'b0;
    token_next = '0;
    cmd_ready = 1'b0;
    crc_error_next = 1'b0;
    truncated_counted_next = 1'b0;
    regions_truncated_next = '0;
    regions_dropped_next = '0;
    fragment_truncated_next = 1'b0;
    fragment_lost_next = 1'b0;

    if (emit) begin
      token_valid_next = 1'b1;
      token_next.kind = TokenRecord;
      token_next.region.address = work[0+:RegionAddrW];
      token_next.region.hit_map = hit_map;
      token_next.region.tot = tot_expanded;
      work_next = work_after_record;
      fill_next = fill_after_record;
    end

    if (free) begin
      running_next = 1'b0;
      work_next = carry;
      fill_next = carry_fill;
      if (cmd_valid) begin
        case (cmd.kind)
          CmdData: begin
            cmd_ready = 1'b1;
            running_next = 1'b1;
            work_next = carry | (UnpackW'(cmd.payload) << carry_fill);
            fill_next = carry_fill + BlockBits;
          end

          CmdHeader: begin
            work_next = '0;
            fill_next = '0;
            token_valid_next = 1'b1;
            if (cmd.close_open && !closed_first) begin
              closed_first_next = 1'b1;
              token_next.kind = TokenTrailer;
              token_next.truncated = 1'b1;
              fragment_truncated_next = 1'b1;
            end else begin
              cmd_ready = 1'b1;
              closed_first_next = 1'b0;
              received_next = '0;
              fragment_lost_next = cmd.lost_open;
              token_next.kind = TokenHeader;
              token_next.tag = cmd.payload[HeaderTagLsb+:TagW];
              token_next.bcid = cmd.payload[HeaderBcidLsb+:BcidW];
            end
          end

          CmdTrailer: begin
            cmd_ready = 1'b1;
            work_next = '0;
            fill_next = '0;
            token_valid_next = 1'b1;
            token_next.kind = TokenTrailer;
            token_next.crc_error = !cmd.check_ok || (trailer_count != received)
                || (carry_fill != '0);
            crc_error_next = token_next.crc_error;
          end

          CmdClose: begin
            cmd_ready = 1'b1;
            work_next = '0;
            fill_next = '0;
            token_valid_next = 1'b1;
            token_next.kind = TokenTrailer;
            token_next.truncated = 1'b1;
            fragment_truncated_next = 1'b1;
            if (cmd.lock_loss) begin
              lost_received_next = received;
            end
          end

          CmdLossTrailer: begin
            cmd_ready = 1'b1;
            if (!cmd.tag_match) begin
              fragment_lost_next   = 1'b1;
              regions_dropped_next = trailer_count;
            end else begin
              // The difference is cleared at the output unless the trailer counted more
              // regions than were received, so the compare sets one flag and does not select
              // the 16 bits behind the subtraction.
              truncated_counted_next = (trailer_count > lost_received);
              regions_truncated_next = trailer_count - lost_received;
            end
          end

          default: begin
            cmd_ready = 1'b1;
          end
        endcase
      end
    end
  end

  // Fill and fragment state
  always_comb begin
    state_next = '0;
    state_next.fill = fill_next;
    state_next.running = running_next;
    state_next.closed_first = closed_first_next;
    state_next.received = received_next;
    state_next.lost_received = lost_received_next;
  end

  gld_tmr_reg #(
      .T(state_t)
  ) u_tmr_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (state_next),
      .value   (state),
      .mismatch(state_mismatch)
  );

  assign fill = state.fill;
  assign running = state.running;
  assign closed_first = state.closed_first;

  // The state holds the regions received up to the edge before, and the record cut on that edge
  // is added back from its registered pulse. The emit decision thereby stays off the carry chain
  // of the count.
  assign received = state.received + TrailerCountW'(increments.region_received);
  assign lost_received = state.lost_received;

  // Token
  always_comb begin
    token_control_next = '0;
    token_control_next.valid = token_valid_next;
    token_control_next.kind = token_next.kind;
    token_control_next.tag = token_next.tag;
    token_control_next.bcid = token_next.bcid;
    token_control_next.crc_error = token_next.crc_error;
    token_control_next.truncated = token_next.truncated;
  end

  gld_tmr_reg #(
      .T(token_control_t)
  ) u_tmr_token (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (token_control_next),
      .value   (token_control),
      .mismatch(token_mismatch)
  );

  always_comb begin
    token = '0;
    token.kind = token_control.kind;
    token.region = token_region;
    token.tag = token_control.tag;
    token.bcid = token_control.bcid;
    token.crc_error = token_control.crc_error;
    token.truncated = token_control.truncated;
  end

  assign token_valid = token_control.valid;

  // Counter increments
  always_comb begin
    increments_next = '0;
    increments_next.crc_error = crc_error_next;
    increments_next.region_received = emit;
    increments_next.truncated_counted = truncated_counted_next;
    increments_next.regions_truncated = regions_truncated_next;
    increments_next.regions_dropped = regions_dropped_next;
    increments_next.fragment_truncated = fragment_truncated_next;
    increments_next.fragment_lost = fragment_lost_next;
  end

  gld_tmr_reg #(
      .T(increments_t)
  ) u_tmr_increments (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (increments_next),
      .value   (increments),
      .mismatch(increments_mismatch)
  );

  assign crc_error = increments.crc_error;
  assign region_received = increments.region_received;
  assign regions_truncated = increments.truncated_counted ? increments.regions_truncated : '0;
  assign regions_dropped = increments.regions_dropped;
  assign fragment_truncated = increments.fragment_truncated;
  assign fragment_lost = increments.fragment_lost;

  assign tmr_mismatch = state_mismatch || token_mismatch || increments_mismatch;

  // Work buffer and region, payload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work <= '0;
      token_region <= '0;
    end else begin
      work <= work_next;
      token_region <= token_next.region;
    end
  end

`ifndef SYNTHESIS
  work_clean_a :
  assert property (@(posedge clk) disable iff (!rst_n) (work >> fill) == '0);

  carry_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !running |-> fill <= UnpackCountW'(CarryMaxW));

  // A carried record holds its address and hit map
  carry_whole_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !running && fill != '0 |-> fill >= SlotBits && hit_map != '0);

  cmd_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> cmd.kind inside {CmdHeader, CmdData, CmdTrailer, CmdClose, CmdLossTrailer});

  // The hit count path agrees with the record length
  record_split_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit |-> fill_after_record == fill - record_bits);

  // One region counted for every record cut
  received_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) emit |=> received == $past(received) + 1'b1);

  close_then_header_a :
  assert property (@(posedge clk) disable iff (!rst_n) closed_first |-> cmd_valid);
`endif

  initial begin
    assert (((1 << TotShift) == TotW) && (PixelsPerStage == 2) && (HitMapW % PixelsPerStage == 0))
    else $fatal(1, "gld_record_unpacker shifts by whole ToT fields, two pixels a stage");
  end

endmodule
