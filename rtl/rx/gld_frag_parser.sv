// Fragment parser
//
// The block decoder keeps the framing state of the chip (no fragment, open fragment, or
// discarding after a lock loss), runs the fragment CRC and turns each framing and data block
// into a work order for the record unpacker, which emits the token stream in link order.
// Bind requests and readbacks leave straight from the decoder. Control state is held in protected
// registers.
module gld_frag_parser
  import gld_pkg::*;
  import gld_rx_pkg::*;
#(
    parameter type token_t = gld_pkg::gld_token_t,
    parameter type bind_req_t = gld_pkg::gld_bind_req_t,
    parameter type readback_t = gld_pkg::gld_readback_t,
    parameter type counts_t = gld_pkg::gld_chip_counts_t
) (
    input  logic                          clk,
    // Reset in assertion disables
    // verilator lint_off SYNCASYNCNET
    input  logic                          rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                          chip_reset,
    input  logic                          block_valid,
    input  gld_block_t                    block,
    input  logic                          locked,
    input  logic                          lock_lost,
    input  logic       [ResyncCountW-1:0] resync_count,
    output logic                          bind_req_valid,
    input  logic                          bind_req_ready,
    output bind_req_t                     bind_req,
    output logic                          token_valid,
    output token_t                        token,
    output logic                          readback_valid,
    output readback_t                     readback,
    output counts_t                       counts,

    // Upset report
    output logic tmr_mismatch
);

  // Covers a 16-cycle matcher stall
  localparam int unsigned BindDepth = 4;
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned ResyncStages = 4;

  typedef enum logic [1:0] {
    FrameIdle    = 2'd0,
    FrameOpen    = 2'd1,
    FrameDiscard = 2'd2
  } frame_state_e;

  typedef struct packed {
    frame_state_e state;
    logic [TagW-1:0] tag;
  } frame_t;

  // Counter increments that the parser drives
  typedef struct packed {
    logic bit_error;
    logic data_outside;
    logic crc_error;
    logic region_received;
    logic [TrailerCountW-1:0] regions_truncated;
    logic [TrailerCountW-1:0] regions_dropped;
    logic fragment_truncated;
    logic fragment_lost;
  } increments_t;

  localparam frame_t FrameReset = '{state: FrameIdle, tag: '0};

  frame_t frame;
  frame_t frame_next;
  frame_state_e frame_state;
  frame_state_e frame_state_next;
  logic [TagW-1:0] frame_tag;

  logic accept;
  gld_block_type_e block_type;
  logic is_data;
  logic is_header;
  logic is_trailer;
  logic is_readback;
  logic is_unknown;
  logic [TagW-1:0] header_tag;
  logic [TagW-1:0] trailer_tag;
  logic [TrailerCrcW-1:0] trailer_crc;

  logic cmd_push;
  logic cmd_push_ready;
  gld_rx_cmd_t cmd_in;
  logic cmd_valid;
  logic cmd_ready;
  gld_rx_cmd_t cmd_out;
  logic [$clog2(CmdDepth+1)-1:0] cmd_count;

  logic bind_push;
  logic bind_push_ready;
  bind_req_t bind_in;
  logic [ResyncStages-1:0][ResyncCountW-1:0] resync_line;
  logic [ResyncStages-1:0][ResyncCountW-1:0] resync_line_next;
  // Bind queue fill unused
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(BindDepth+1)-1:0] bind_count;
  // verilator lint_on UNUSEDSIGNAL

  logic crc_clear;
  logic crc_enable;
  logic [TrailerCrcW-1:0] crc;

  logic data_outside;
  logic unpack_crc_error;
  logic unpack_region_received;
  logic [TrailerCountW-1:0] unpack_regions_truncated;
  logic [TrailerCountW-1:0] unpack_regions_dropped;
  logic unpack_fragment_truncated;
  logic unpack_fragment_lost;

  increments_t increments;
  increments_t increments_next;

  logic frame_mismatch;
  logic cmd_mismatch;
  logic unpacker_mismatch;
  logic bind_mismatch;
  logic resync_line_mismatch;
  logic readback_mismatch;
  logic increments_mismatch;

  // Block decode
  assign accept = block_valid && locked && !chip_reset && !lock_lost;
  assign block_type = gld_block_type_e'(block.payload[TypeLsb+:BlockTypeW]);
  assign is_data = accept && !block.control;
  assign is_header = accept && block.control && (block_type == BlockHeader);
  assign is_trailer = accept && block.control && (block_type == BlockTrailer);
  assign is_readback = accept && block.control && (block_type == BlockReadback);
  assign is_unknown = accept && block.control && (block_type != BlockHeader)
      && (block_type != BlockTrailer) && (block_type != BlockReadback)
      && (block_type != BlockIdle);
  assign header_tag = block.payload[HeaderTagLsb+:TagW];
  assign trailer_tag = block.payload[TrailerTagLsb+:TagW];
  assign trailer_crc = block.payload[TrailerCrcLsb+:TrailerCrcW];

  // Fragment CRC over the header and data payloads. Data outside a fragment may go in too,
  // because the next header restarts the CRC before any trailer is checked.
  assign crc_clear = is_header;
  assign crc_enable = is_header || is_data;

  gld_crc32 #(
      .DataW(PayloadW)
  ) u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (crc_clear),
      .enable(crc_enable),
      .data  (block.payload),
      .crc   (crc)
  );

  // Framing
  always_comb begin
    frame_state_next = frame_state;
    cmd_push = 1'b0;
    cmd_in = '0;
    cmd_in.payload = block.payload;
    data_outside = 1'b0;

    if (chip_reset) begin
      frame_state_next = FrameIdle;
      if (frame_state == FrameOpen) begin
        cmd_push = 1'b1;
        cmd_in.kind = CmdClose;
      end
    end else if (lock_lost) begin
      if (frame_state == FrameOpen) begin
        frame_state_next = FrameDiscard;
        cmd_push = 1'b1;
        cmd_in.kind = CmdClose;
        cmd_in.lock_loss = 1'b1;
      end
    end else if (is_header) begin
      frame_state_next = FrameOpen;
      cmd_push = 1'b1;
      cmd_in.kind = CmdHeader;
      cmd_in.close_open = (frame_state == FrameOpen);
      cmd_in.lost_open = (frame_state == FrameDiscard);
    end else if (is_data) begin
      if (frame_state == FrameOpen) begin
        cmd_push = 1'b1;
        cmd_in.kind = CmdData;
      end else if (frame_state == FrameIdle) begin
        data_outside = 1'b1;
      end
    end else if (is_trailer) begin
      frame_state_next = FrameIdle;
      if (frame_state == FrameOpen) begin
        cmd_push = 1'b1;
        cmd_in.kind = CmdTrailer;
        cmd_in.check_ok = (trailer_crc == crc) && (trailer_tag == frame_tag);
      end else if (frame_state == FrameDiscard) begin
        cmd_push = 1'b1;
        cmd_in.kind = CmdLossTrailer;
        cmd_in.tag_match = (trailer_tag == frame_tag);
      end else begin
        data_outside = 1'b1;
      end
    end
  end

  always_comb begin
    frame_next = frame;
    frame_next.state = frame_state_next;
    if (is_header) begin
      frame_next.tag = header_tag;
    end
  end

  gld_tmr_reg #(
      .T          (frame_t),
      .RESET_VALUE(FrameReset)
  ) u_tmr_frame (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (frame_next),
      .value   (frame),
      .mismatch(frame_mismatch)
  );

  assign frame_state = frame.state;
  assign frame_tag   = frame.tag;

  // Work orders for the unpacker
  gld_fifo #(
      .T           (gld_rx_cmd_t),
      .DEPTH       (CmdDepth),
      .PROTECT_DATA(1'b1)
  ) u_cmd_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (cmd_push),
      .in_ready    (cmd_push_ready),
      .in_data     (cmd_in),
      .out_valid   (cmd_valid),
      .out_ready   (cmd_ready),
      .out_data    (cmd_out),
      .count       (cmd_count),
      .tmr_mismatch(cmd_mismatch)
  );

  gld_record_unpacker #(
      .token_t(token_t)
  ) u_unpacker (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd               (cmd_out),
      .token_valid       (token_valid),
      .token             (token),
      .crc_error         (unpack_crc_error),
      .region_received   (unpack_region_received),
      .regions_truncated (unpack_regions_truncated),
      .regions_dropped   (unpack_regions_dropped),
      .fragment_truncated(unpack_fragment_truncated),
      .fragment_lost     (unpack_fragment_lost),
      .tmr_mismatch      (unpacker_mismatch)
  );

  // Resync count at the link
  // A block reaches the decoder three edges after its last link word, and resync_req shows at
  // the port one edge after the health unit steps its count. Four stages stamp a header whose
  // last word came on or before the edge of the resync_req pulse with the count from before the
  // request, so the health unit never takes such a header for a rejoin.
  assign resync_line_next = {resync_line[ResyncStages-2:0], resync_count};

  gld_tmr_reg #(
      .T(logic [ResyncStages-1:0][ResyncCountW-1:0])
  ) u_tmr_resync_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (resync_line_next),
      .value   (resync_line),
      .mismatch(resync_line_mismatch)
  );

  // Bind requests
  assign bind_push = is_header;

  always_comb begin
    bind_in = '0;
    bind_in.tag = header_tag;
    bind_in.bcid = block.payload[HeaderBcidLsb+:BcidW];
    bind_in.resync_count = resync_line[ResyncStages-1];
  end

  gld_fifo #(
      .T           (bind_req_t),
      .DEPTH       (BindDepth),
      .PROTECT_DATA(1'b1)
  ) u_bind_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (bind_push),
      .in_ready    (bind_push_ready),
      .in_data     (bind_in),
      .out_valid   (bind_req_valid),
      .out_ready   (bind_req_ready),
      .out_data    (bind_req),
      .count       (bind_count),
      .tmr_mismatch(bind_mismatch)
  );

  // Readbacks, the address and data unprotected
  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_readback_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (is_readback),
      .value   (readback_valid),
      .mismatch(readback_mismatch)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback <= '0;
    end else if (is_readback) begin
      readback.address <= block.payload[ReadbackAddrLsb+:ReadbackAddrW];
      readback.data <= block.payload[ReadbackDataLsb+:ReadbackDataW];
    end
  end

  // Counter increments
  always_comb begin
    increments_next = '0;
    increments_next.bit_error = is_unknown;
    increments_next.data_outside = data_outside;
    increments_next.crc_error = unpack_crc_error;
    increments_next.region_received = unpack_region_received;
    increments_next.regions_truncated = unpack_regions_truncated;
    increments_next.regions_dropped = unpack_regions_dropped;
    increments_next.fragment_truncated = unpack_fragment_truncated;
    increments_next.fragment_lost = unpack_fragment_lost;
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

  always_comb begin
    counts = '0;
    counts.bit_error = increments.bit_error;
    counts.data_outside = increments.data_outside;
    counts.crc_error = increments.crc_error;
    counts.region_received = increments.region_received;
    counts.regions_truncated = increments.regions_truncated;
    counts.regions_dropped = increments.regions_dropped;
    counts.fragment_truncated = increments.fragment_truncated;
    counts.fragment_lost = increments.fragment_lost;
  end

  // Upset report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_mismatch <= 1'b0;
    end else begin
      tmr_mismatch <= frame_mismatch || cmd_mismatch || unpacker_mismatch || bind_mismatch
          || resync_line_mismatch || readback_mismatch || increments_mismatch;
    end
  end

`ifndef SYNTHESIS
  cmd_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> cmd_push_ready);

  bind_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) bind_push |-> bind_push_ready);

  bind_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    bind_req_valid && !bind_req_ready |=> bind_req_valid && $stable(
      bind_req
  ));

  block_when_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid |-> locked);

  loss_not_with_block_a :
  assert property (@(posedge clk) disable iff (!rst_n) lock_lost |-> !block_valid);

  // Token framing and header order
  logic token_header;
  logic token_open;
  int unsigned headers_owed;

  assign token_header = token_valid && (token.kind == TokenHeader);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_open   <= 1'b0;
      headers_owed <= 0;
    end else begin
      if (token_valid) begin
        token_open <= token.kind != TokenTrailer;
      end
      headers_owed <= headers_owed + 32'(bind_push) - 32'(token_header);
    end
  end

  token_framing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    token_valid |-> (token.kind == TokenHeader) == !token_open);

  // A header token for each bind request, the rest still queued as work orders
  header_after_bind_a :
  assert property (@(posedge clk) disable iff (!rst_n) token_header |-> headers_owed != 0);

  headers_queued_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    headers_owed <= 32'(cmd_count) + 32'(token_header));
`endif

endmodule
