// Fragment parser unit test through the front end: records, padding, CRC and framing faults
module tb_gld_frag_parser;

  import gld_pkg::*;
  import gld_rx_tb_pkg::*;

  localparam int unsigned BindLatency = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic chip_reset = 1'b0;
  logic [LinkW-1:0] link_data = '0;
  logic link_valid = 1'b0;
  logic block_valid;
  gld_block_t block;
  gld_link_status_t status;
  logic bind_req_valid;
  logic bind_req_ready = 1'b1;
  gld_bind_req_t bind_req;
  logic token_valid;
  gld_token_t token;
  logic readback_valid;
  gld_readback_t readback;
  gld_chip_counts_t counts;

  int edge_no = 0;
  int max_cycles = 3000000;
  int reset_edge = -1;
  int errors = 0;
  int valid_percent = 100;
  int ready_percent = 100;
  bit link_bits[$];

  // Observed totals
  longint seen_bit_error;
  longint seen_crc_error;
  longint seen_region_received;
  longint seen_regions_truncated;
  longint seen_regions_dropped;
  longint seen_fragment_truncated;
  longint seen_fragment_lost;
  longint seen_data_outside;
  int tokens_seen;
  int max_bind_latency;
  int header_edges[$];
  bit token_open;

  gld_chip_encoder encoder;
  gld_chip_stream stream;
  gld_frontend_model fe_model;
  gld_frontend_checker fe_checker;
  gld_parser_model parser;

  always #6.25ns clk = ~clk;

  gld_link_frontend u_frontend (
      .clk        (clk),
      .rst_n      (rst_n),
      .chip_reset (chip_reset),
      .link_data  (link_data),
      .link_valid (link_valid),
      .block_valid(block_valid),
      .block      (block),
      .status     (status)
  );

  gld_frag_parser u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .chip_reset    (chip_reset),
      .block_valid   (block_valid),
      .block         (block),
      .locked        (status.locked),
      .lock_lost     (status.lock_lost),
      .resync_count  ('0),
      .bind_req_valid(bind_req_valid),
      .bind_req_ready(bind_req_ready),
      .bind_req      (bind_req),
      .token_valid   (token_valid),
      .token         (token),
      .readback_valid(readback_valid),
      .readback      (readback),
      .counts        (counts)
  );

  // Watchdog and output checks, on values as registered on the previous edge
  always @(posedge clk) begin
    gld_chip_counts_t others;
    edge_no++;
    if (edge_no > max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
    if (rst_n && fe_checker != null) begin
      fe_checker.observe(edge_no - 1, block_valid, block, status);
      if (edge_no == reset_edge) fe_checker.chip_reset(reset_edge);

      // Header arrivals for the bind latency
      if (block_valid && block.control && block.payload[7:0] == TypeHeader && !chip_reset) begin
        header_edges.push_back(edge_no);
      end

      // Bind requests, taken on this edge
      if (bind_req_valid && bind_req_ready) begin
        automatic int latency;
        if (parser.binds.size() == 0) begin
          $error("bind request %p with none expected", bind_req);
          errors++;
        end else begin
          automatic gld_bind_req_t expected = parser.binds.pop_front();
          if (bind_req != expected) begin
            $error("bind request %p, expected %p", bind_req, expected);
            errors++;
          end
        end
        if (header_edges.size() == 0) begin
          $error("bind request without a header");
          errors++;
        end else begin
          latency = edge_no - header_edges.pop_front();
          if (ready_percent == 100 && latency > BindLatency) begin
            $error("bind request %0d cycles after its header", latency);
            errors++;
          end
          if (ready_percent == 100 && latency > max_bind_latency) max_bind_latency = latency;
        end
      end

      // Tokens in order against the model
      if (token_valid) begin
        tokens_seen++;
        if (parser.tokens.size() == 0) begin
          $error("token %p with none expected", token);
          errors++;
        end else begin
          automatic gld_token_t expected = parser.tokens.pop_front();
          if (token != expected) begin
            $error("token %p, expected %p", token, expected);
            errors++;
          end
        end
        if ((token.kind == TokenHeader) == token_open || (token.kind == TokenRecord && !token_open)) begin
          $error("token %s out of framing", token.kind.name());
          errors++;
        end
        if (token.kind == TokenHeader) token_open = 1;
        if (token.kind == TokenTrailer) token_open = 0;
      end

      if (readback_valid) begin
        if (parser.readbacks.size() == 0) begin
          $error("readback %p with none expected", readback);
          errors++;
        end else begin
          automatic gld_readback_t expected = parser.readbacks.pop_front();
          if (readback != expected) begin
            $error("readback %p, expected %p", readback, expected);
            errors++;
          end
        end
      end

      // Counter increments, fields of other units stay zero
      others = counts;
      others.bit_error = 0;
      others.crc_error = 0;
      others.region_received = 0;
      others.regions_truncated = '0;
      others.regions_dropped = '0;
      others.fragment_truncated = 0;
      others.fragment_lost = 0;
      others.data_outside = 0;
      if (others != '0) begin
        $error("counts outside the parser's fields: %p", counts);
        errors++;
      end
      seen_bit_error += counts.bit_error;
      seen_crc_error += counts.crc_error;
      seen_region_received += counts.region_received;
      seen_regions_truncated += counts.regions_truncated;
      seen_regions_dropped += counts.regions_dropped;
      seen_fragment_truncated += counts.fragment_truncated;
      seen_fragment_lost += counts.fragment_lost;
      seen_data_outside += counts.data_outside;
    end
  end

  // Matcher, ready with a set probability
  always @(negedge clk) begin
    bind_req_ready <= ($urandom_range(99) < ready_percent);
  end

  // Front end model events into the parser model, in link order
  task automatic feed_parser();
    while (fe_model.parser_events.size() != 0) begin
      fe_event_t fe_event = fe_model.parser_events.pop_front();
      if (fe_event.deliver) parser.block(fe_event.control, fe_event.payload);
      if (fe_event.lock_lost) parser.lock_lost();
    end
  endtask

  task automatic cycle(bit reset_now = 0);
    @(negedge clk);
    if (reset_now && !chip_reset) reset_edge = edge_no + 1;
    chip_reset = reset_now;
    if (link_bits.size() >= LinkW && $urandom_range(99) < valid_percent) begin
      for (int index = 0; index < LinkW; index++) link_data[index] = link_bits.pop_front();
      link_valid = 1'b1;
      if (reset_now) begin
        fe_model.bit_index += LinkW;
      end else begin
        for (int index = 0; index < LinkW; index++) begin
          fe_model.push_bit(link_data[index], edge_no + 1);
        end
        feed_parser();
      end
    end else begin
      link_valid = 1'b0;
      link_data  = LinkW'($urandom());
    end
  endtask

  // Sends the stream. At a reset marker the link pauses so the blocks in flight land
  // first, then the chip's words keep coming while the reset is held.
  task automatic pump();
    while (stream.blocks.size() != 0 || link_bits.size() >= LinkW) begin
      while (stream.blocks.size() != 0 && link_bits.size() < 4 * LinkW + 66) begin
        tx_block_t next = stream.blocks.pop_front();
        if (next.reset_marker) begin
          while (link_bits.size() >= LinkW) cycle();
          repeat (6) cycle();
          parser.chip_reset();
          repeat (6)
          encoder.encode('{reset_marker: 0, control: 1, bad_sync: 0, payload: 64'h1E},
                         link_bits);
          repeat ($urandom_range(1, 5)) cycle(1);
        end else begin
          encoder.encode(next, link_bits);
        end
      end
      cycle();
    end
  endtask

  task automatic random_fragment();
    stream.fragment($urandom_range(0, 14));
  endtask

  // One item of the fault mix
  task automatic random_item();
    int unsigned choice = $urandom_range(99);
    if (choice < 30) random_fragment();
    else if (choice < 36) stream.fragment($urandom_range(1, 10), .corrupt_crc(1));
    else if (choice < 42)
      stream.fragment($urandom_range(1, 10), .count_delta($urandom_range(1) ? 1 : -1));
    else if (choice < 48) stream.fragment($urandom_range(2, 12), .cut_last(1));
    else if (choice < 50) stream.fragment($urandom_range(1, 12), .flip_data(1));
    else if (choice < 52) stream.fragment($urandom_range(0, 12), .wrong_tag(1));
    else if (choice < 58) stream.fragment($urandom_range(0, 8), .no_trailer(1));
    else if (choice < 62) stream.push(0, {$urandom(), $urandom()});
    else if (choice < 65)
      stream.push(1, {32'($urandom()), 8'($urandom()), 16'($urandom()), TypeTrailer});
    else if (choice < 70) stream.unknown();
    else if (choice < 75) stream.readback();
    else if (choice < 80) stream.fragment($urandom_range(2, 12), .bad_sync_data(1));
    else if (choice < 84) begin
      stream.fragment($urandom_range(20, 40), .lose_after(1), .tail_blocks(40));
      stream.idles(4);
    end else if (choice < 88) begin
      stream.fragment($urandom_range(4, 10), .lose_after(0));
      stream.idles(40);
    end else if (choice < 92) begin
      stream.fragment($urandom_range(4, 10), .lose_after(0));
      stream.fragment(90);
    end else if (choice < 95) begin
      stream.fragment($urandom_range(3, 10), .no_trailer(1));
      stream.chip_reset();
      stream.idles(300);
    end else begin
      stream.idles($urandom_range(1, 6));
    end
  endtask

  task automatic check_idle(string phase);
    repeat (40) cycle();
    if (parser.tokens.size() != 0 || parser.binds.size() != 0 || parser.readbacks.size() != 0) begin
      $error("%s: %0d tokens, %0d binds, %0d readbacks still expected", phase,
             parser.tokens.size(), parser.binds.size(), parser.readbacks.size());
      errors++;
      parser.tokens.delete();
      parser.binds.delete();
      parser.readbacks.delete();
    end
    if (seen_bit_error != parser.count_bit_error || seen_crc_error != parser.count_crc_error
        || seen_region_received != parser.count_region_received
        || seen_regions_truncated != parser.count_regions_truncated
        || seen_regions_dropped != parser.count_regions_dropped
        || seen_fragment_truncated != parser.count_fragment_truncated
        || seen_fragment_lost != parser.count_fragment_lost
        || seen_data_outside != parser.count_data_outside) begin
      $error({"%s: counts bit_error %0d/%0d crc_error %0d/%0d region_received %0d/%0d ",
              "regions_truncated %0d/%0d regions_dropped %0d/%0d fragment_truncated %0d/%0d ",
              "fragment_lost %0d/%0d data_outside %0d/%0d (seen/expected)"}, phase, seen_bit_error,
               parser.count_bit_error, seen_crc_error, parser.count_crc_error,
               seen_region_received, parser.count_region_received, seen_regions_truncated,
               parser.count_regions_truncated, seen_regions_dropped, parser.count_regions_dropped,
               seen_fragment_truncated, parser.count_fragment_truncated, seen_fragment_lost,
               parser.count_fragment_lost, seen_data_outside, parser.count_data_outside);
      errors++;
    end
    $display("%s: %0d tokens, %0d regions, %0d CRC errors", phase, tokens_seen,
             seen_region_received, seen_crc_error);
  endtask

  initial begin
    string cases[$];
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    encoder = new();
    stream = new();
    fe_model = new();
    fe_checker = new(fe_model);
    parser = new();
    if (check_crc_references() != 0) errors++;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Lock from an odd offset
    repeat ($urandom_range(1, 65)) link_bits.push_back($urandom_range(1));
    stream.idles(300);
    pump();
    if (!fe_model.locked) $fatal(1, "no lock at the start");

    // Normal fragments with gaps and a slow matcher
    valid_percent = 85;
    ready_percent = 60;
    repeat (60) begin
      random_fragment();
      stream.extras();
    end
    pump();
    check_idle("normal");

    // Back to back at full link rate, shortest and longest records
    valid_percent = 100;
    ready_percent = 100;
    stream.idle_percent = 0;
    stream.min_hits = 1;
    stream.max_hits = 1;
    repeat (20) stream.fragment($urandom_range(20, 40));
    stream.min_hits = 8;
    stream.max_hits = 8;
    repeat (20) stream.fragment($urandom_range(10, 30));
    stream.min_hits = 1;
    repeat (40) stream.fragment($urandom_range(0, 20));
    repeat (20) stream.fragment(0);
    pump();
    check_idle("full rate");

    // Fault mix, with and without gaps
    stream.idle_percent = 20;
    for (int round = 0; round < 4; round++) begin
      valid_percent = (round % 2 == 0) ? 100 : 70;
      ready_percent = (round < 2) ? 100 : 70;
      repeat (120) random_item();
      stream.idles(8);
      pump();
      check_idle($sformatf("fault mix %0d", round));
    end

    // Lock loss right before a trailer whose header went missing
    stream.fragment(6, .lose_after(0));
    stream.fragment(90);
    stream.idles(8);
    // Lock loss and chip reset while discarding
    stream.fragment(6, .lose_after(0));
    stream.idles(10);
    stream.chip_reset();
    stream.idles(300);
    stream.fragment(3);
    stream.idles(8);
    pump();
    check_idle("directed");

    // Every case of the plan must have been met
    cases = '{
        "record_27_bits",
        "record_55_bits",
        "record_across_blocks",
        "padding_short_tail",
        "padding_zero_hit_map",
        "fragment_good",
        "crc_mismatch",
        "region_count_mismatch",
        "trailer_tag_mismatch",
        "incomplete_record",
        "header_inside_fragment",
        "data_outside",
        "trailer_outside",
        "unknown_control_type",
        "readback_inside_fragment",
        "lock_loss_inside_fragment",
        "discard_ended_by_own_trailer",
        "discard_ended_by_other_trailer",
        "discard_ended_by_header",
        "data_discarded",
        "chip_reset_inside_fragment"
    };
    foreach (cases[index]) begin
      if (!parser.hits.exists(cases[index])) begin
        $error("case never met: %s", cases[index]);
        errors++;
      end
    end
    foreach (parser.hits[name]) $display("case %s: %0d", name, parser.hits[name]);
    if (parser.count_regions_truncated == 0 || parser.count_regions_dropped == 0) begin
      $error("no lock-loss trailer amounts were counted");
      errors++;
    end

    $display("bind latency at most %0d cycles, front end latency %0d to %0d", max_bind_latency,
             fe_checker.min_latency, fe_checker.max_latency);
    if (errors == 0 && fe_checker.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors + fe_checker.errors);
    end
    $finish;
  end

endmodule
