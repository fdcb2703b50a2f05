// Hit filter of one chip
//
// Parser tokens queue in a FIFO, and a header at its head waits there for its bind answer.
// Tokens of a bound fragment pass the hot-pixel mask stage, then the ToT threshold and the
// region cap, which marks the trailer truncated when it cut records. Tokens of an unbound
// fragment are dropped and counted. A chip reset discards everything queued, and every bound
// header that had not reached the writer yet leaves as an empty truncated fragment, so that
// its entry still closes.
module gld_hit_filter
  import gld_pkg::*;
#(
    parameter type token_t = gld_pkg::gld_token_t,
    parameter type bind_rsp_t = gld_pkg::gld_bind_rsp_t,
    parameter type cfg_t = gld_pkg::gld_cfg_t,
    parameter type counts_t = gld_pkg::gld_chip_counts_t
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            chip_reset,
    input  cfg_t      [1:0] cfg_epoch,
    input  logic            in_valid,
    input  token_t          in_token,
    input  logic            bind_rsp_valid,
    input  bind_rsp_t       bind_rsp,
    output logic            out_valid,
    input  logic            out_ready,
    output token_t          out_token,
    output counts_t         counts
);

  localparam int unsigned TokenDepth = 16;
  localparam int unsigned AnswerDepth = 8;
  localparam int unsigned TokenCountW = $clog2(TokenDepth + 1);
  localparam int unsigned AnswerCountW = $clog2(AnswerDepth + 1);
  localparam int unsigned StaleW = 5;
  localparam int unsigned FlushW = 3;

  // Queues
  logic                         token_in_ready;
  logic                         token_head_valid;
  token_t                       token_head;
  logic                         token_pop;
  logic      [ TokenCountW-1:0] token_count;

  logic                         answer_in_ready;
  logic                         answer_valid;
  bind_rsp_t                    answer;
  logic                         answer_pop;
  logic      [AnswerCountW-1:0] answer_count;

  gld_fifo #(
      .T    (token_t),
      .DEPTH(TokenDepth)
  ) u_token_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (token_in_ready),
      .in_data  (in_token),
      .out_valid(token_head_valid),
      .out_ready(token_pop),
      .out_data (token_head),
      .count    (token_count)
  );

  gld_fifo #(
      .T    (bind_rsp_t),
      .DEPTH(AnswerDepth)
  ) u_answer_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bind_rsp_valid),
      .in_ready (answer_in_ready),
      .in_data  (bind_rsp),
      .out_valid(answer_valid),
      .out_ready(answer_pop),
      .out_data (answer),
      .count    (answer_count)
  );

  // Discard after a chip reset
  //
  // Every token queued up to the last reset cycle is popped and dropped at one a cycle. A
  // dropped header still gets its bind answer later, so it is counted in stale_left and the
  // next answers in order are taken as stale.
  logic [TokenCountW-1:0] discard_left;
  logic [     StaleW-1:0] stale_left;
  logic                   discarding;
  logic                   discard_pop;
  logic [TokenCountW-1:0] token_count_next;
  logic                   stale_take;
  logic                   stale_bound;
  logic                   stale_inject;

  assign discarding = chip_reset || (discard_left != '0);
  assign discard_pop = discarding && token_head_valid;
  assign token_count_next = token_count + TokenCountW'(in_valid && token_in_ready)
      - TokenCountW'(token_pop);

  // Stages and their handshakes
  logic   s1_valid;
  token_t s1_token;
  logic   s1_close;
  logic   s1_ready;
  logic   s1_advance;
  logic   s2_valid;
  token_t s2_token;
  logic   s2_close;
  logic   s2_ready;
  logic   s2_advance;
  logic   out_valid_q;
  logic   out_free;
  logic   trailer_owed;

  assign out_valid = out_valid_q && !chip_reset;
  assign out_free = !out_valid_q || (out_valid && out_ready);
  assign s2_advance = s2_valid && out_free && !trailer_owed && !chip_reset;
  assign s2_ready = !s2_valid || s2_advance;
  assign s1_advance = s1_valid && s2_ready && !chip_reset;
  assign s1_ready = (!s1_valid || s1_advance) && !chip_reset;

  assign stale_bound = answer.result == BindBound;
  assign stale_take = !chip_reset && (stale_left != '0) && answer_valid && (!stale_bound || s1_ready);
  assign stale_inject = stale_take && stale_bound;

  // Bind stage
  logic                frag_bound;
  logic   [EntryW-1:0] frag_entry;
  logic                frag_epoch;
  logic                head_header;
  logic                head_record;
  logic                head_bound;
  logic                head_answered;
  logic                normal_pop;
  logic                normal_pass;
  logic                drop_record;
  token_t              bound_token;
  token_t              closure_header;

  assign head_header = token_head.kind == TokenHeader;
  assign head_record = token_head.kind == TokenRecord;
  assign head_answered = !head_header || answer_valid;
  assign head_bound = head_header ? (answer.result == BindBound) : frag_bound;
  assign normal_pop = !discarding && (stale_left == '0) && token_head_valid && head_answered
      && (!head_bound || s1_ready);
  assign normal_pass = normal_pop && head_bound;
  assign drop_record = normal_pop && !head_bound && head_record;
  assign token_pop = discard_pop || normal_pop;
  assign answer_pop = (normal_pop && head_header) || stale_take;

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

  // A stale bound answer closes its entry through the writer, with no tag or BCID
  always_comb begin
    closure_header = '0;
    closure_header.kind = TokenHeader;
    closure_header.entry = answer.entry;
    closure_header.epoch = answer.epoch;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_left <= '0;
      stale_left   <= '0;
    end else begin
      if (chip_reset) begin
        discard_left <= token_count_next;
      end else if (discard_pop) begin
        discard_left <= discard_left - 1'b1;
      end
      stale_left <= stale_left + StaleW'(discard_pop && head_header) - StaleW'(stale_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frag_bound <= 1'b0;
      frag_entry <= '0;
      frag_epoch <= 1'b0;
    end else if (chip_reset) begin
      frag_bound <= 1'b0;
    end else if (normal_pop && head_header) begin
      frag_bound <= head_bound;
      frag_entry <= answer.entry;
      frag_epoch <= answer.epoch;
    end else if (normal_pop && token_head.kind == TokenTrailer) begin
      frag_bound <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_close <= 1'b0;
    end else if (chip_reset) begin
      s1_valid <= s1_valid && (s1_token.kind == TokenHeader);
      s1_close <= 1'b1;
    end else if (s1_ready) begin
      s1_valid <= normal_pass || stale_inject;
      s1_close <= stale_inject;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_ready && normal_pass) begin
      s1_token <= bound_token;
    end else if (s1_ready && stale_inject) begin
      s1_token <= closure_header;
    end
  end

  // Hot-pixel mask stage
  //
  // The CAM compare belongs between this stage and the next. No CAM is built, so records
  // pass unmasked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_close <= 1'b0;
    end else if (chip_reset) begin
      s2_valid <= s2_valid && (s2_token.kind == TokenHeader);
      s2_close <= 1'b1;
    end else if (s2_ready) begin
      s2_valid <= s1_valid;
      s2_close <= s1_close;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_ready && s1_valid) begin
      s2_token <= s1_token;
    end
  end

  // Threshold and cap stage
  logic   [        TotW-1:0] frag_threshold;
  logic   [FragRegionsW-1:0] frag_cap;
  logic   [FragRegionsW-1:0] frag_kept;
  logic                      frag_cut;
  logic   [     HitMapW-1:0] kept_pixels;
  token_t                    filtered_token;
  logic                      record_empty;
  logic                      record_cut;
  logic                      s2_header;
  logic                      s2_record;
  logic                      s2_trailer;
  logic                      load_record;
  logic                      load_boundary;
  logic                      load_closure;
  logic                      mark_trailer;
  logic                      count_masked;
  logic                      count_cut;
  token_t                    closure_trailer;

  assign s2_header  = s2_token.kind == TokenHeader;
  assign s2_record  = s2_token.kind == TokenRecord;
  assign s2_trailer = s2_token.kind == TokenTrailer;

  always_comb begin
    for (int unsigned pixel = 0; pixel < HitMapW; pixel++) begin
      kept_pixels[pixel] = s2_token.region.hit_map[pixel]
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
  assign load_closure = trailer_owed && out_free && !chip_reset;
  assign count_masked = s2_advance && s2_record && record_empty;
  assign count_cut = s2_advance && s2_record && record_cut;
  assign mark_trailer = s2_advance && s2_trailer && frag_cut && !s2_token.truncated;

  always_comb begin
    closure_trailer = out_token;
    closure_trailer.kind = TokenTrailer;
    closure_trailer.region = '0;
    closure_trailer.crc_error = 1'b0;
    closure_trailer.truncated = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frag_threshold <= '0;
      frag_cap <= '0;
      frag_kept <= '0;
      frag_cut <= 1'b0;
    end else if (chip_reset) begin
      frag_kept <= '0;
      frag_cut  <= 1'b0;
    end else if (s2_advance && s2_header) begin
      frag_threshold <= cfg_epoch[s2_token.epoch].tot_threshold;
      frag_cap <= cfg_epoch[s2_token.epoch].region_cap;
      frag_kept <= '0;
      frag_cut <= 1'b0;
    end else begin
      if (load_record) begin
        frag_kept <= frag_kept + 1'b1;
      end
      if (count_cut) begin
        frag_cut <= 1'b1;
      end
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      trailer_owed <= 1'b0;
    end else if (chip_reset) begin
      out_valid_q  <= out_valid_q && (out_token.kind == TokenHeader);
      trailer_owed <= out_valid_q && (out_token.kind == TokenHeader);
    end else if (load_closure) begin
      out_valid_q  <= 1'b1;
      trailer_owed <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= load_record || load_boundary;
      trailer_owed <= s2_advance && s2_header && s2_close;
    end
  end

  always_ff @(posedge clk) begin
    if (load_closure) begin
      out_token <= closure_trailer;
    end else if (load_record || load_boundary) begin
      out_token <= filtered_token;
    end
  end

  // Counts
  logic    [FlushW-1:0] flushed_records;
  counts_t              increments;

  always_comb begin
    flushed_records = FlushW'(discard_pop && head_record);
    if (chip_reset) begin
      flushed_records += FlushW'(s1_valid && (s1_token.kind == TokenRecord));
      flushed_records += FlushW'(s2_valid && s2_record);
      flushed_records += FlushW'(out_valid_q && (out_token.kind == TokenRecord));
    end
  end

  always_comb begin
    increments = '0;
    increments.regions_masked[0] = count_masked;
    increments.regions_truncated = TrailerCountW'(count_cut) + TrailerCountW'(flushed_records);
    increments.regions_dropped[0] = drop_record;
    increments.fragment_truncated = mark_trailer || load_closure;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts <= '0;
    end else begin
      counts <= increments;
    end
  end

`ifndef SYNTHESIS
  // Parser-side rules: a record or trailer only inside a fragment, and a bind answer only for
  // a header already queued
  logic input_open;
  logic [StaleW:0] unanswered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_open <= 1'b0;
      unanswered <= '0;
    end else begin
      if (chip_reset) begin
        input_open <= 1'b0;
      end else if (in_valid) begin
        input_open <= in_token.kind != TokenTrailer;
      end
      unanswered <= unanswered + (StaleW + 1)'(in_valid && in_token.kind == TokenHeader)
          - (StaleW + 1)'(bind_rsp_valid);
    end
  end

  token_fifo_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> token_in_ready);

  answer_fifo_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) bind_rsp_valid |-> answer_in_ready);

  token_kind_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_token.kind inside {TokenHeader, TokenRecord, TokenTrailer});

  token_inside_fragment_a :
  assert property (@(posedge clk) disable iff (!rst_n || chip_reset)
      in_valid && in_token.kind != TokenHeader |-> input_open);

  answer_after_header_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_rsp_valid |-> unanswered != '0 || (in_valid && in_token.kind == TokenHeader));

  out_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> chip_reset || (out_valid && $stable(
      out_token
  )));

  out_kind_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_token.kind inside {TokenHeader, TokenRecord, TokenTrailer});

  trailer_owed_holds_header_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trailer_owed |-> out_valid_q && out_token.kind == TokenHeader);

  stale_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_pop && head_header |-> stale_left != '1);

  answers_have_headers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_count <= AnswerCountW'(token_count) + AnswerCountW'(stale_left));

  kept_within_cap_a :
  assert property (@(posedge clk) disable iff (!rst_n) load_record |-> frag_kept < frag_cap);

  one_stage_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(normal_pass && stale_inject));
`endif

endmodule
