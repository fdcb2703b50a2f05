// Link front end unit test: lock at every bit offset, bit errors, lock loss, gaps, chip reset
module tb_gld_link_frontend;

  import gld_pkg::*;
  import gld_rx_tb_pkg::*;

  localparam int unsigned BlocksPerOffset = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic chip_reset = 1'b0;
  logic [LinkW-1:0] link_data = '0;
  logic link_valid = 1'b0;
  logic block_valid;
  gld_block_t block;
  gld_link_status_t status;

  int edge_no = 0;
  int max_cycles = 2000000;
  int reset_edge = -1;
  logic reset_sampled = 1'b0;
  int errors = 0;
  int valid_percent = 100;
  bit link_bits[$];
  longint stream_bits = 0;
  tx_block_t sent_blocks[longint];

  gld_chip_encoder encoder;
  gld_frontend_model model;
  gld_frontend_checker fe_checker;

  always #6.25ns clk = ~clk;

  gld_link_frontend u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .chip_reset (chip_reset),
      .link_data  (link_data),
      .link_valid (link_valid),
      .block_valid(block_valid),
      .block      (block),
      .status     (status)
  );

  // Watchdog and output check, outputs as registered on the previous edge
  always @(posedge clk) begin
    edge_no++;
    reset_sampled <= chip_reset;
    if (edge_no > max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
    if (rst_n && fe_checker != null) begin
      fe_checker.observe(edge_no - 1, block_valid, block, status);
      if (edge_no == reset_edge) begin
        fe_checker.chip_reset(reset_edge);
      end
      if (reset_sampled && (block_valid || status != '0)) begin
        $error("output while in chip reset");
        errors++;
      end
    end
  end

  // Blocks the model delivers must be the blocks the chip sent at that bit position
  task automatic check_model_blocks();
    while (model.parser_events.size() != 0) begin
      fe_event_t delivered = model.parser_events.pop_front();
      if (!delivered.deliver) continue;
      if (!sent_blocks.exists(delivered.start_bit)) begin
        $error("model locked off the block boundary at bit %0d", delivered.start_bit);
        errors++;
      end else if (sent_blocks[delivered.start_bit].control != delivered.control
                   || sent_blocks[delivered.start_bit].payload != delivered.payload) begin
        $error("model delivered block at bit %0d differs from the sent one", delivered.start_bit);
        errors++;
      end
    end
  endtask

  task automatic send_block(bit control, bit [63:0] payload, bit bad_sync = 0);
    tx_block_t block_out = '{
        reset_marker: 0,
        control: control,
        bad_sync: bad_sync,
        payload: payload
    };
    sent_blocks[stream_bits+link_bits.size()] = block_out;
    encoder.encode(block_out, link_bits);
  endtask

  task automatic random_block(bit bad_sync = 0);
    if ($urandom_range(3) == 0) send_block(0, {$urandom(), $urandom()}, bad_sync);
    else send_block(1, {$urandom(), 24'($urandom()), 8'h1E}, bad_sync);
  endtask

  // One cycle of the link, a word or a gap
  task automatic cycle(bit reset_now = 0);
    @(negedge clk);
    if (reset_now && !chip_reset) reset_edge = edge_no + 1;
    chip_reset = reset_now;
    if (link_bits.size() >= LinkW && $urandom_range(99) < valid_percent) begin
      for (int index = 0; index < LinkW; index++) link_data[index] = link_bits.pop_front();
      link_valid = 1'b1;
      if (reset_now) begin
        model.bit_index += LinkW;
      end else begin
        for (int index = 0; index < LinkW; index++) model.push_bit(link_data[index], edge_no + 1);
      end
      stream_bits += LinkW;
      check_model_blocks();
    end else begin
      link_valid = 1'b0;
      link_data  = LinkW'($urandom());
    end
  endtask

  task automatic drain();
    while (link_bits.size() >= LinkW) cycle();
  endtask

  // Chip reset in the middle of traffic, held for a few cycles
  task automatic pulse_chip_reset(int cycles);
    repeat (cycles) cycle(1);
    cycle(0);
  endtask

  // Next enqueued block's place in the lock window, with all whole words sent
  function automatic int window_position();
    return (model.window + (model.count != 0 ? 1 : 0)) % 64;
  endfunction

  initial begin
    int locks_before;
    int losses_before;
    int errors_before;
    int unsigned left_words;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    encoder = new();
    model = new();
    fe_checker = new(model);
    if (check_crc_references() != 0) errors++;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Lock from every bit offset, with gaps
    for (int offset = 0; offset < 66; offset++) begin
      valid_percent = 60 + 10 * (offset % 5);
      link_bits.delete();
      pulse_chip_reset(1 + offset % 3);
      repeat (offset) link_bits.push_back($urandom_range(1));
      locks_before = model.locks;
      for (int count = 0; count < BlocksPerOffset; count++) begin
        random_block();
        while (link_bits.size() >= 2 * LinkW * 5) cycle();
      end
      drain();
      if (!model.locked || model.locks != locks_before + 1) begin
        $error("offset %0d: no lock (model locked %0b, %0d locks)", offset, model.locked,
               model.locks - locks_before);
        errors++;
      end
    end
    $display("lock at all 66 offsets, %0d slips", model.slips);

    // Bit errors while locked, split across a window boundary without loss
    valid_percent = 100;
    repeat (8) random_block();
    drain();
    if (!model.locked) $fatal(1, "not locked before the window test");
    losses_before = model.losses;
    errors_before = model.bit_errors;
    for (int count = window_position(); count % 64 != 49; count++) random_block();
    repeat (15) random_block(1);
    repeat (15) random_block(1);
    repeat (34) random_block();
    drain();
    if (model.losses != losses_before || model.bit_errors != errors_before + 30) begin
      $error("window test: %0d losses, %0d bit errors", model.losses - losses_before,
             model.bit_errors - errors_before);
      errors++;
    end

    // Sixteen bad headers in one window lose the lock, which comes back
    losses_before = model.losses;
    for (int count = window_position(); count % 64 != 10; count++) random_block();
    repeat (16) random_block(1);
    repeat (40) random_block();
    drain();
    if (model.losses != losses_before + 1 || !model.locked) begin
      $error("loss test: %0d losses, locked %0b", model.losses - losses_before, model.locked);
      errors++;
    end

    // Random header errors, gaps and chip resets in mid-traffic
    for (int count = 0; count < 12000; count++) begin
      valid_percent = (count / 500) % 2 == 0 ? 100 : 20 + 10 * ((count / 1000) % 6);
      random_block(($urandom_range(99) < ((count / 700) % 3 == 2 ? 30 : 3)));
      while (link_bits.size() >= 2 * LinkW * 5) cycle();
      if (count % 300 == 100) begin
        repeat ($urandom_range(4)) cycle();
        pulse_chip_reset(1 + count % 4);
      end
      if (count % 300 == 280) repeat (16) random_block(1);
    end
    // Chip resets at random points of locked traffic, the stream restarting on a block
    locks_before = model.locks;
    for (int count = 0; count < 80; count++) begin
      valid_percent = 70 + 10 * (count % 4);
      left_words = $urandom_range(1, 8);
      repeat (40 + $urandom_range(20)) random_block();
      while (link_bits.size() >= LinkW * left_words) cycle();
      link_bits.delete();
      pulse_chip_reset(1 + count % 3);
    end
    $display("chip reset loop: %0d locks in 80 runs", model.locks - locks_before);

    repeat (300) random_block();
    drain();
    repeat (10) cycle();

    if (model.losses < 3 || model.bit_errors < 100 || fe_checker.delivered < 10000) begin
      $error("too little covered: %0d losses, %0d bit errors, %0d blocks", model.losses,
             model.bit_errors, fe_checker.delivered);
      errors++;
    end
    if (model.events.size() != 0) begin
      $error("%0d front end outputs never seen", model.events.size());
      errors++;
    end
    $display("front end: %0d blocks, %0d locks, %0d losses, %0d bit errors, latency %0d to %0d",
             fe_checker.delivered, model.locks, model.losses, model.bit_errors,
             fe_checker.min_latency, fe_checker.max_latency);
    if (errors == 0 && fe_checker.errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors + fe_checker.errors);
    end
    $finish;
  end

endmodule
