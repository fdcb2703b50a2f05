// Hit filter of one chip
//
// Parser tokens queue in a FIFO, and a header at its head waits there for its bind answer.
// Tokens of a bound fragment pass the hot-pixel CAM compare, then the mask, the ToT threshold
// and the region cap, which marks the trailer truncated when it cut records. Tokens of an
// unbound fragment are dropped and counted. The filter sustains one token a cycle. Control state is
// held in protected registers.
module gld_hit_filter
  import gld_pkg::*;
#(
    parameter type token_t = gld_pkg::gld_token_t,
    parameter type bind_rsp_t = gld_pkg::gld_bind_rsp_t,
    parameter type cfg_t = gld_pkg::gld_cfg_t,
    parameter type counts_t = gld_pkg::gld_chip_counts_t,
    parameter type cam_entry_t = gld_pkg::gld_cam_entry_t,
    parameter type cam_load_t = gld_pkg::gld_cam_load_t,
    parameter int unsigned Chip = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Unused, the parser and writer close the fragment on a chip reset
    // verilator lint_off UNUSEDSIGNAL
    input  logic                       chip_reset,
    // verilator lint_on UNUSEDSIGNAL
    input  cfg_t       [          1:0] cfg_epoch,
    input  logic                       cam_load_valid,
    input  cam_load_t                  cam_load,
    input  logic                       commit_pending,
    input  logic       [CamIndexW-1:0] cam_read_index,
    output cam_entry_t                 cam_read_entry,
    input  logic                       in_valid,
    input  token_t                     in_token,
    input  logic                       bind_rsp_valid,
    input  bind_rsp_t                  bind_rsp,
    output logic                       out_valid,
    input  logic                       out_ready,
    output token_t                     out_token,
    output counts_t                    counts,

    // Upset report
    output logic tmr_mismatch
);

  // We size the token FIFO for a header that waits 27 cycles for its answer at one record per
  // 1.7 cycles. Up to eight answered headers can wait in the FIFO and four in the parser.
  localparam int unsigned TokenDepth = 16;
  localparam int unsigned HeadersInFifo = 8;
  localparam int unsigned HeadersInParser = 4;
  localparam int unsigned AnswerDepth = HeadersInFifo + HeadersInParser;
  localparam int unsigned TokenCountW = $clog2(TokenDepth + 1);
  localparam int unsigned AnswerCountW = $clog2(AnswerDepth + 1);

  // Token fields but the region, which is payload
  typedef struct packed {
    gld_token_kind_e kind;
    logic [TagW-1:0] tag;
    logic [BcidW-1:0] bcid;
    logic [EntryW-1:0] entry;
    logic epoch;
    logic crc_error;
    logic truncated;
  } token_control_t;

  // The region is left out
  // verilator lint_off UNUSEDSIGNAL
  function automatic token_control_t control_fields(input token_t token);
    token_control_t control;
    control.kind = token.kind;
    control.tag = token.tag;
    control.bcid = token.bcid;
    control.entry = token.entry;
    control.epoch = token.epoch;
    control.crc_error = token.crc_error;
    control.truncated = token.truncated;
    return control;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic token_t join_token(input token_control_t control, input gld_region_t region);
    token_t token;
    token = '0;
    token.kind = control.kind;
    token.region = region;
    token.tag = control.tag;
    token.bcid = control.bcid;
    token.entry = control.entry;
    token.epoch = control.epoch;
    token.crc_error = control.crc_error;
    token.truncated = control.truncated;
    return token;
  endfunction

  // Upset flags
  logic                              token_fifo_mismatch;
  logic                              answer_fifo_mismatch;
  logic                              bind_mismatch;
  logic                              s1_valid_mismatch;
  logic                              s1_token_mismatch;
  logic                              cam_mismatch;
  logic                              s2_valid_mismatch;
  logic                              s2_token_mismatch;
  logic                              cap_mismatch;
  logic                              out_valid_mismatch;
  logic                              out_token_mismatch;
  logic                              increments_mismatch;

  // Queues. The regions queue in a plain FIFO of their own beside the protected token fields,
  // to avoid three copies of 16 records. Both take the same pushes and pops.
  logic                              token_in_ready;
  logic                              token_head_valid;
  token_t                            token_head;
  token_control_t                    head_control;
  gld_region_t                       head_region;
  logic                              region_fifo_mismatch;
  logic                              region_in_ready;
  logic                              region_head_valid;
  logic           [ TokenCountW-1:0] region_count;
  logic                              token_pop;
  logic           [ TokenCountW-1:0] token_count;
  logic           [AnswerCountW-1:0] answer_count;

  logic                              answer_in_ready;
  logic                              answer_valid;
  bind_rsp_t                         answer;
  logic                              answer_pop;

  gld_fifo #(
      .T           (token_control_t),
      .DEPTH       (TokenDepth),
      .PROTECT_DATA(1'b1)
  ) u_token_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (token_in_ready),
      .in_data     (control_fields(in_token)),
      .out_valid   (token_head_valid),
      .out_ready   (token_pop),
      .out_data    (head_control),
      .count       (token_count),
      .tmr_mismatch(token_fifo_mismatch)
  );

  gld_fifo #(
      .T    (gld_region_t),
      .DEPTH(TokenDepth)
  ) u_region_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (region_in_ready),
      .in_data     (in_token.region),
      .out_valid   (region_head_valid),
      .out_ready   (token_pop),
      .out_data    (head_region),
      .count       (region_count),
      .tmr_mismatch(region_fifo_mismatch)
  );

  assign token_head = join_token(head_control, head_region);

  gld_fifo #(
      .T           (bind_rsp_t),
      .DEPTH       (AnswerDepth),
      .PROTECT_DATA(1'b1)
  ) u_answer_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (bind_rsp_valid),
      .in_ready    (answer_in_ready),
      .in_data     (bind_rsp),
      .out_valid   (answer_valid),
      .out_ready   (answer_pop),
      .out_data    (answer),
      .count       (answer_count),
      .tmr_mismatch(answer_fifo_mismatch)
  );

  // Stage handshakes
  logic           s1_valid;
  token_control_t s1_control;
  gld_region_t    s1_region;
  logic           s1_ready;
  logic           s2_valid;
  token_t         s2_token;
  token_control_t s2_control;
  gld_region_t    s2_region;
  logic           s2_ready;
  logic           s2_advance;
  logic           out_free;

  assign out_free   = !out_valid || out_ready;
  assign s2_advance = s2_valid && out_free;
  assign s2_ready   = !s2_valid || out_free;
  assign s1_ready   = !s1_valid || s2_ready;

  // Bind stage
  typedef struct packed {
    logic bound;
    logic [EntryW-1:0] entry;
    logic epoch;
  } binding_t;

  binding_t              binding;
  binding_t              binding_next;
  logic                  frag_bound;
  logic     [EntryW-1:0] frag_entry;
  logic                  frag_epoch;
  logic                  head_header;
  logic                  head_trailer;
  logic                  head_bound;
  logic                  head_answered;
  logic                  pass_token;
  logic                  drop_record;
  token_t                bound_token;

  assign head_header = token_head.kind == TokenHeader;
  assign head_trailer = token_head.kind == TokenTrailer;
  assign head_answered = !head_header || answer_valid;
  assign head_bound = head_header ? (answer.result == BindBound) : frag_bound;
  assign token_pop = token_head_valid && head_answered && (!head_bound || s1_ready);
  assign answer_pop = token_pop && head_header;
  assign pass_token = token_pop && head_bound;
  assign drop_record = token_pop && !head_bound && (token_head.kind == TokenRecord);

  always_comb begin
    bound_token = token_head;
    if (head_header) begin
      bound_token.entry = answer.entry;
      bound_token.epoch = answer.epoch;
    end else begin
      bound_token.entry = frag_entry;
      bound_token.epoch = frag_epoch;
    end
  end

  always_comb begin
    binding_next = binding;
    if (answer_pop) begin
      binding_next.bound = head_bound;
      binding_next.entry = answer.entry;
      binding_next.epoch = answer.epoch;
    end else if (token_pop && head_trailer) begin
      binding_next.bound = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(binding_t)
  ) u_tmr_binding (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (binding_next),
      .value   (binding),
      .mismatch(bind_mismatch)
  );

  assign frag_bound = binding.bound;
  assign frag_entry = binding.entry;
  assign frag_epoch = binding.epoch;

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_s1_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (s1_ready),
      .next    (pass_token),
      .value   (s1_valid),
      .mismatch(s1_valid_mismatch)
  );

  gld_tmr_reg #(
      .T(token_control_t)
  ) u_tmr_s1_token (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (s1_ready && pass_token),
      .next    (control_fields(bound_token)),
      .value   (s1_control),
      .mismatch(s1_token_mismatch)
  );

  always_ff @(posedge clk) begin
    if (s1_ready && pass_token) begin
      s1_region <= bound_token.region;
    end
  end

  // Hot-pixel CAM compare
  logic [HitMapW-1:0] cam_mask;
  logic [HitMapW-1:0] s2_cam_mask;
  logic               s1_record;
  logic               s1_boundary;

  assign s1_record   = s1_valid && (s1_control.kind == TokenRecord);
  assign s1_boundary = s1_valid && (s1_control.kind == TokenHeader) && s2_ready;

  gld_hot_pixel_cam #(
      .cam_entry_t(cam_entry_t),
      .cam_load_t (cam_load_t),
      .Chip       (Chip)
  ) u_cam (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_valid  (s1_record),
      .lookup_epoch  (s1_control.epoch),
      .lookup_address(s1_region.address),
      .lookup_mask   (cam_mask),
      .load_valid    (cam_load_valid),
      .load          (cam_load),
      .boundary_valid(s1_boundary),
      .boundary_epoch(s1_control.epoch),
      .commit_pending(commit_pending),
      .read_index    (cam_read_index),
      .read_entry    (cam_read_entry),
      .tmr_mismatch  (cam_mismatch)
  );

  // Registered compare result. The mask is taken from the unprotected CAM entries and is
  // treated as payload like them.
  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_s2_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (s2_ready),
      .next    (s1_valid),
      .value   (s2_valid),
      .mismatch(s2_valid_mismatch)
  );

  gld_tmr_reg #(
      .T(token_control_t)
  ) u_tmr_s2_token (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (s2_ready && s1_valid),
      .next    (s1_control),
      .value   (s2_control),
      .mismatch(s2_token_mismatch)
  );

  always_ff @(posedge clk) begin
    if (s2_ready && s1_valid) begin
      s2_region   <= s1_region;
      s2_cam_mask <= cam_mask;
    end
  end

  assign s2_token = join_token(s2_control, s2_region);

  // Mask, threshold and cap stage
  typedef struct packed {
    logic [TotW-1:0] threshold;
    logic [FragRegionsW-1:0] cap;
    logic [FragRegionsW-1:0] kept;
    logic cut;
  } cap_t;

  cap_t                              cap_state;
  cap_t                              cap_next;
  logic           [        TotW-1:0] frag_threshold;
  logic           [FragRegionsW-1:0] frag_cap;
  logic           [FragRegionsW-1:0] frag_kept;
  logic                              frag_cut;
  logic           [     HitMapW-1:0] kept_pixels;
  token_t                            filtered_token;
  logic                              s2_header;
  logic                              s2_record;
  logic                              s2_trailer;
  logic                              record_empty;
  logic                              record_cut;
  logic                              load_record;
  logic                              load_boundary;
  logic                              count_masked;
  logic                              count_cut;
  logic                              mark_trailer;
  token_control_t                    out_control;
  gld_region_t                       out_region;

  assign s2_header  = s2_token.kind == TokenHeader;
  assign s2_record  = s2_token.kind == TokenRecord;
  assign s2_trailer = s2_token.kind == TokenTrailer;

  always_comb begin
    for (int unsigned pixel = 0; pixel < HitMapW; pixel++) begin
      kept_pixels[pixel] = s2_token.region.hit_map[pixel] && !s2_cam_mask[pixel]
          && (s2_token.region.tot[pixel*TotW+:TotW] >= frag_threshold);
    end
  end

  always_comb begin
    filtered_token = s2_token;
    if (s2_record) begin
      filtered_token.region.hit_map = kept_pixels;
      for (int unsigned pixel = 0; pixel < HitMapW; pixel++) begin
        if (!kept_pixels[pixel]) begin
          filtered_token.region.tot[pixel*TotW+:TotW] = '0;
        end
      end
    end
    if (s2_trailer) begin
      filtered_token.truncated = s2_token.truncated || frag_cut;
    end
  end

  assign record_empty = kept_pixels == '0;
  assign record_cut = !record_empty && (frag_kept >= frag_cap);
  assign load_record = s2_advance && s2_record && !record_empty && !record_cut;
  assign load_boundary = s2_advance && !s2_record;
  assign count_masked = s2_advance && s2_record && record_empty;
  assign count_cut = s2_advance && s2_record && record_cut;
  assign mark_trailer = s2_advance && s2_trailer && frag_cut && !s2_token.truncated;

  // Epoch settings at the header
  always_comb begin
    cap_next = cap_state;
    if (s2_advance && s2_header) begin
      cap_next.threshold = cfg_epoch[s2_token.epoch].tot_threshold;
      cap_next.cap = cfg_epoch[s2_token.epoch].region_cap;
      cap_next.kept = '0;
      cap_next.cut = 1'b0;
    end else begin
      if (load_record) begin
        cap_next.kept = frag_kept + 1'b1;
      end
      if (count_cut) begin
        cap_next.cut = 1'b1;
      end
    end
  end

  gld_tmr_reg #(
      .T(cap_t)
  ) u_tmr_cap (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (cap_next),
      .value   (cap_state),
      .mismatch(cap_mismatch)
  );

  assign frag_threshold = cap_state.threshold;
  assign frag_cap = cap_state.cap;
  assign frag_kept = cap_state.kept;
  assign frag_cut = cap_state.cut;

  // Output register
  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_out_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (out_free),
      .next    (load_record || load_boundary),
      .value   (out_valid),
      .mismatch(out_valid_mismatch)
  );

  gld_tmr_reg #(
      .T(token_control_t)
  ) u_tmr_out_token (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (load_record || load_boundary),
      .next    (control_fields(filtered_token)),
      .value   (out_control),
      .mismatch(out_token_mismatch)
  );

  always_ff @(posedge clk) begin
    if (load_record || load_boundary) begin
      out_region <= filtered_token.region;
    end
  end

  assign out_token = join_token(out_control, out_region);

  // Counter increments
  typedef struct packed {
    logic regions_masked;
    logic regions_truncated;
    logic regions_dropped;
    logic fragment_truncated;
  } increments_t;

  increments_t increments;
  increments_t increments_next;

  always_comb begin
    increments_next = '0;
    increments_next.regions_masked = count_masked;
    increments_next.regions_truncated = count_cut;
    increments_next.regions_dropped = drop_record;
    increments_next.fragment_truncated = mark_trailer;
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
    counts.regions_masked[0] = increments.regions_masked;
    counts.regions_truncated[0] = increments.regions_truncated;
    counts.regions_dropped[0] = increments.regions_dropped;
    counts.fragment_truncated = increments.fragment_truncated;
  end

  // Upset report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_mismatch <= 1'b0;
    end else begin
      tmr_mismatch <= token_fifo_mismatch || region_fifo_mismatch || answer_fifo_mismatch
          || bind_mismatch
          || s1_valid_mismatch || s1_token_mismatch || cam_mismatch || s2_valid_mismatch
          || s2_token_mismatch || cap_mismatch || out_valid_mismatch || out_token_mismatch
          || increments_mismatch;
    end
  end

`ifndef SYNTHESIS
  // The parser sends header, records and trailer, and closes a fragment before the next
  logic input_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_open <= 1'b0;
    end else if (in_valid) begin
      input_open <= in_token.kind != TokenTrailer;
    end
  end

  region_fifo_in_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      region_count == token_count && region_in_ready == token_in_ready
      && region_head_valid == token_head_valid);

  token_fifo_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> token_in_ready);

  answer_fifo_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) bind_rsp_valid |-> answer_in_ready);

  // Queue sizing
  token_fifo_headroom_a :
  assert property (@(posedge clk) disable iff (!rst_n) token_count < TokenCountW'(TokenDepth));

  answer_fifo_headroom_a :
  assert property (@(posedge clk) disable iff (!rst_n) answer_count < AnswerCountW'(AnswerDepth));

  token_kind_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_token.kind inside {TokenHeader, TokenRecord, TokenTrailer});

  header_outside_fragment_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_token.kind == TokenHeader |-> !input_open);

  token_inside_fragment_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_token.kind != TokenHeader |-> input_open);

  out_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_token
  ));

  out_kind_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_token.kind inside {TokenHeader, TokenRecord, TokenTrailer});

  // Output against the epoch settings
  logic        [FragRegionsW-1:0] out_cap;
  logic        [        TotW-1:0] out_threshold;
  int unsigned                    out_records;
  logic                           out_taken;
  logic                           out_record_valid;

  assign out_taken = out_valid && out_ready;
  assign out_record_valid = out_valid && (out_token.kind == TokenRecord);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cap <= '0;
      out_threshold <= '0;
      out_records <= 0;
    end else if (out_taken && (out_token.kind == TokenHeader)) begin
      out_cap <= cfg_epoch[out_token.epoch].region_cap;
      out_threshold <= cfg_epoch[out_token.epoch].tot_threshold;
      out_records <= 0;
    end else if (out_taken && (out_token.kind == TokenRecord)) begin
      out_records <= out_records + 1;
    end
  end

  function automatic logic record_passes(input logic [HitMapW-1:0] hit_map,
                                         input logic [HitMapW*TotW-1:0] tots,
                                         input logic [TotW-1:0] threshold);
    logic passes;
    passes = hit_map != '0;
    for (int unsigned pixel = 0; pixel < HitMapW; pixel++) begin
      if (hit_map[pixel]) begin
        passes = passes && (tots[pixel*TotW+:TotW] >= threshold);
      end else begin
        passes = passes && (tots[pixel*TotW+:TotW] == '0);
      end
    end
    return passes;
  endfunction

  out_within_cap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_taken && out_record_valid |-> out_records < 32'(out_cap));

  // Kept pixels reach the threshold, cleared pixels carry no ToT
  out_record_pixels_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_record_valid |-> record_passes(
      out_token.region.hit_map, out_token.region.tot, out_threshold
  ));
`endif

endmodule
