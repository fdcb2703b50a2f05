// Directed fragment buffer checks: the state out of reset, the credit refill and a deadline
// close that must wait for the write queue
module tb_gld_frag_buffer_checks;

  import gld_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleCycles = 32;

  // Clock, reset, watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles = 1000;

  always #6.25ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  // Inputs held idle
  gld_cfg_t                             cfg_now;
  logic          [NumChips-1:0]         chip_reset = '0;
  logic          [NumChips-1:0]         token_valid = '0;
  gld_token_t    [NumChips-1:0]         token = '0;
  logic          [NumChips-1:0]         writer_truncate = '0;
  logic                                 desc_req_valid = 1'b0;
  gld_desc_req_t                        desc_req = '0;
  logic          [NumUplinks-1:0]       read_cmd_valid = '0;
  gld_read_cmd_t [NumUplinks-1:0]       read_cmd = '0;
  logic          [NumUplinks-1:0]       read_ready = '1;

  // Outputs
  logic             [NumChips-1:0]             token_ready;
  logic             [NumChips-1:0]             writer_active;
  logic             [NumChips-1:0][EntryW-1:0] writer_entry;
  logic                                        done_valid;
  gld_done_t                                   done;
  logic                                        desc_rsp_valid;
  gld_desc_t                                   desc_rsp;
  logic             [NumUplinks-1:0]           read_cmd_ready;
  logic             [NumUplinks-1:0]           read_valid;
  logic             [NumUplinks-1:0][UpW-1:0]  read_data;
  logic             [PageCountW-1:0]           used_pages;
  gld_chip_counts_t [NumChips-1:0]             counts;
  gld_chip_counts_t [NumChips-1:0]             second_reader_counts;
  gld_chip_counts_t [NumChips-1:0]             descriptor_counts;

  gld_frag_buffer u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_now        (cfg_now),
      .chip_reset     (chip_reset),
      .token_valid    (token_valid),
      .token_ready    (token_ready),
      .token          (token),
      .writer_active  (writer_active),
      .writer_entry   (writer_entry),
      .writer_truncate(writer_truncate),
      .done_valid     (done_valid),
      .done           (done),
      .desc_req_valid (desc_req_valid),
      .desc_req       (desc_req),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp       (desc_rsp),
      .read_cmd_valid (read_cmd_valid),
      .read_cmd_ready (read_cmd_ready),
      .read_cmd       (read_cmd),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_data      (read_data),
      .used_pages     (used_pages),
      .counts         (counts),
      .second_reader_counts(second_reader_counts),
      .descriptor_counts(descriptor_counts),
      .ecc_inject     ('0),
      .reclaim        (1'b0)
  );

  int errors = 0;

  task automatic expect_known(string name, logic unknown);
    if (unknown) begin
      $error("cycle %0d: %s is unknown after reset", cycle, name);
      errors++;
    end
  endtask

  // Outputs, checked on every cycle out of reset
  task automatic check_outputs();
    expect_known("token_ready", $isunknown(token_ready));
    expect_known("writer_active", $isunknown(writer_active));
    expect_known("writer_entry", $isunknown(writer_entry));
    expect_known("done_valid", $isunknown(done_valid));
    expect_known("desc_rsp_valid", $isunknown(desc_rsp_valid));
    expect_known("read_cmd_ready", $isunknown(read_cmd_ready));
    expect_known("read_valid", $isunknown(read_valid));
    expect_known("used_pages", $isunknown(used_pages));
    expect_known("counts", $isunknown(counts));
    expect_known("second_reader_counts", $isunknown(second_reader_counts));
    expect_known("descriptor_counts", $isunknown(descriptor_counts));
  endtask

  // Every register that the writers reset
  `define WRITER_KNOWN(c, name) \
    expect_known($sformatf("writer %0d %s", c, `"name`"), $isunknown(u_dut.gen_writer[c].u_writer.name));

  `define WRITER_REGISTERS(c) \
    `WRITER_KNOWN(c, state) \
    `WRITER_KNOWN(c, truncate_armed) \
    `WRITER_KNOWN(c, frag_entry) \
    `WRITER_KNOWN(c, chain_valid) \
    `WRITER_KNOWN(c, head_page) \
    `WRITER_KNOWN(c, current_page) \
    `WRITER_KNOWN(c, page_room) \
    `WRITER_KNOWN(c, frag_bits) \
    `WRITER_KNOWN(c, frag_regions) \
    `WRITER_KNOWN(c, frag_cut) \
    `WRITER_KNOWN(c, count_pending) \
    `WRITER_KNOWN(c, header_pending) \
    `WRITER_KNOWN(c, pending_entry) \
    `WRITER_KNOWN(c, flush_due) \
    `WRITER_KNOWN(c, final_link_due) \
    `WRITER_KNOWN(c, close_desc) \
    `WRITER_KNOWN(c, spare_valid) \
    `WRITER_KNOWN(c, u_chain.spare_page) \
    `WRITER_KNOWN(c, u_credit.credit_balance) \
    `WRITER_KNOWN(c, u_packer.assembly) \
    `WRITER_KNOWN(c, pack_valid) \
    `WRITER_KNOWN(c, u_packer.pack_record) \
    `WRITER_KNOWN(c, u_packer.pack_address) \
    `WRITER_KNOWN(c, u_packer.pack_offset) \
    `WRITER_KNOWN(c, u_packer.pack_flush) \
    `WRITER_KNOWN(c, u_packer.pack_word_done) \
    `WRITER_KNOWN(c, link_pending) \
    `WRITER_KNOWN(c, u_chain.link_pending_write) \
    `WRITER_KNOWN(c, region_truncated) \
    `WRITER_KNOWN(c, fragment_truncated)

  task automatic check_writers();
    `WRITER_REGISTERS(0)
    `WRITER_REGISTERS(1)
    `WRITER_REGISTERS(2)
    `WRITER_REGISTERS(3)
  endtask

  // Credit: records that cost less than one cycle's refill are never cut
  localparam int unsigned RecordCost = 16 * (RegionAddrW + HitMapW + TotW * HitMapW);
  localparam int unsigned Records = 30;

  longint cuts = 0;

  always @(posedge clk) begin
    if (rst_n) cuts += longint'(counts[0].regions_truncated);
  end

  task automatic send(gld_token_t next);
    @(negedge clk);
    token_valid[0] = 1'b1;
    token[0] = next;
    @(posedge clk);
    while (!token_ready[0]) @(posedge clk);
    @(negedge clk);
    token_valid[0] = 1'b0;
  endtask

  // One fragment of full records back to back, returns the records cut
  task automatic send_fragment(int unsigned entry, output longint cut);
    gld_token_t next = '0;
    longint cuts_at_start = cuts;
    next.kind = TokenHeader;
    next.entry = EntryW'(entry);
    send(next);
    for (int unsigned record = 0; record < Records; record++) begin
      @(negedge clk);
      token_valid[0] = 1'b1;
      token[0] = '0;
      token[0].kind = TokenRecord;
      token[0].entry = EntryW'(entry);
      token[0].region.address = RegionAddrW'(record);
      token[0].region.hit_map = '1;
      token[0].region.tot = TotW * HitMapW'(record);
      @(posedge clk);
      while (!token_ready[0]) @(posedge clk);
    end
    next.kind = TokenTrailer;
    send(next);
    repeat (8) @(posedge clk);
    cut = cuts - cuts_at_start;
  endtask

  task automatic check_credit();
    longint cut;

    // Refill above the cost: the balance stays at its limit
    cfg_now.credit_depth = CreditDepthW'(4);
    cfg_now.credit_rate = CreditRateW'(RecordCost + 120);
    send_fragment(1, cut);
    $display("credit: rate %0d, cost %0d, %0d of %0d records cut", cfg_now.credit_rate, RecordCost,
             cut, Records);
    if (cut != 0) begin
      $error("%0d records cut with the refill above their cost", cut);
      errors++;
    end

    // Refill below the cost: the limit must bite, or the check above proves nothing
    @(negedge clk);
    cfg_now.credit_rate = CreditRateW'(RecordCost / 2);
    send_fragment(2, cut);
    $display("credit: rate %0d, cost %0d, %0d of %0d records cut", cfg_now.credit_rate, RecordCost,
             cut, Records);
    if (cut == 0 || cut == Records) begin
      $error("%0d of %0d records cut with the refill at half their cost", cut, Records);
      errors++;
    end
  endtask

  // Deadline close with the write queue full: the partial word is flushed later, and the
  // done request must still come once it is written
  logic [NumChips-1:0] streaming = '0;

  task automatic stream(int unsigned chip);
    int unsigned record = 0;
    gld_token_t next = '0;
    next.kind = TokenHeader;
    next.entry = EntryW'(8 + chip);
    @(negedge clk);
    token_valid[chip] = 1'b1;
    token[chip] = next;
    @(posedge clk);
    while (!token_ready[chip]) @(posedge clk);
    while (streaming[chip]) begin
      @(negedge clk);
      token_valid[chip] = 1'b1;
      token[chip] = '0;
      token[chip].kind = TokenRecord;
      token[chip].entry = EntryW'(8 + chip);
      token[chip].region.address = RegionAddrW'(record++);
      token[chip].region.hit_map = HitMapW'(record | 1);
      @(posedge clk);
      while (!token_ready[chip]) @(posedge clk);
    end
    @(negedge clk);
    token_valid[chip] = 1'b0;
  endtask

  task automatic check_deadline_flush();
    int unsigned waited = 0;
    bit closed_full = 1'b0;
    bit done_seen = 1'b0;

    cfg_now.credit_depth = '1;
    cfg_now.credit_rate = '1;
    streaming = '1;
    fork
      stream(0);
      stream(1);
      stream(2);
      stream(3);
      begin
        // Truncate chip 0 on a cycle when its queue is full and a word is part filled
        repeat (20) @(posedge clk);
        while (!closed_full && waited < 2000) begin
          @(negedge clk);
          waited++;
          if (u_dut.gen_writer[0].u_writer.state == 2'd1
              && u_dut.gen_writer[0].u_writer.truncate_armed
              && u_dut.gen_writer[0].u_writer.queue_count == 2'd2
              && u_dut.gen_writer[0].u_writer.word_offset != '0) begin
            writer_truncate[0] = 1'b1;
            closed_full = 1'b1;
            @(negedge clk);
            writer_truncate[0] = 1'b0;
            streaming[0] = 1'b0;
          end
        end
        for (int unsigned cycles = 0; cycles < 200 && !done_seen; cycles++) begin
          @(posedge clk);
          done_seen = done_valid && done.chip == ChipW'(0);
        end
        streaming = '0;
      end
    join
    $display("deadline flush: queue full at the close %0d after %0d cycles, done %0d", closed_full,
             waited, done_seen);
    if (!closed_full) begin
      $error("no cycle with chip 0's write queue full and a word part filled");
      errors++;
    end else if (!done_seen) begin
      $error("no done for chip 0 within 200 cycles of its deadline close");
      errors++;
    end
  endtask

  initial begin
    string check;

    cfg_now = '0;
    cfg_now.guarantee_pages = 9'd64;
    cfg_now.pool_alpha_log2 = 3'd1;
    cfg_now.credit_rate = '1;
    cfg_now.credit_depth = '1;
    cfg_now.timeout = '1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("check=%s", check)) check = "reset_state";

    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case (check)
      // Nothing arrives, so nothing may leave the reset values
      "reset_state": begin
        for (int unsigned idle = 0; idle < IdleCycles; idle++) begin
          @(negedge clk);
          check_outputs();
          if (idle == 0) check_writers();
        end
        check_writers();
        $display("reset state: %0d cycles idle, %0d writers checked", IdleCycles, NumChips);
      end
      "credit": check_credit();
      "deadline_flush": check_deadline_flush();
      default: $fatal(1, "unknown check %s", check);
    endcase

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
