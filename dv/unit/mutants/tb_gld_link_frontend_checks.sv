// Directed link front end check: every output is zero in reset and while the link is idle after
// it, from time zero and after a reset in locked traffic
module tb_gld_link_frontend_checks;

  import gld_pkg::*;
  import gld_rx_tb_pkg::*;

  localparam int unsigned ResetCycles = 3;
  localparam int unsigned IdleCycles = 20;
  localparam int unsigned TrafficBlocks = 200;
  localparam int unsigned Rounds = 4;

  // Clock, reset, watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles = 100000;

  always #6.25ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  // Device under test
  logic chip_reset = 1'b0;
  logic [LinkW-1:0] link_data = '0;
  logic link_valid = 1'b0;
  logic block_valid;
  gld_block_t block;
  gld_link_status_t status;
  logic tmr_mismatch;

  gld_link_frontend u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip_reset  (chip_reset),
      .link_data   (link_data),
      .link_valid  (link_valid),
      .block_valid (block_valid),
      .block       (block),
      .status      (status),
      .tmr_mismatch(tmr_mismatch)
  );

  // Delivered blocks
  int unsigned errors = 0;
  int unsigned delivered = 0;
  int unsigned quiet_checks = 0;

  always @(posedge clk) begin
    if (rst_n && block_valid === 1'b1) begin
      delivered++;
    end
  end

  // Outputs zero and known
  task automatic check_quiet(string where);
    quiet_checks++;
    if (block_valid !== 1'b0 || block !== '0 || status !== '0 || tmr_mismatch !== 1'b0) begin
      $error("%s: block_valid %b, block %h, status %b, tmr_mismatch %b", where, block_valid, block,
             status, tmr_mismatch);
      errors++;
    end
  endtask

  // Reset asserted between edges, the link idle after its release
  task automatic reset_and_idle(string phase);
    rst_n = 1'b0;
    for (int unsigned count = 0; count < ResetCycles; count++) begin
      #1ns check_quiet($sformatf("%s, in reset", phase));
      @(negedge clk);
    end
    rst_n = 1'b1;
    link_valid = 1'b0;
    for (int unsigned count = 0; count < IdleCycles; count++) begin
      @(negedge clk);
      check_quiet($sformatf("%s, idle after reset", phase));
    end
  endtask

  // Random data blocks, cut off by a reset once the front end has locked and delivered
  task automatic traffic_then_reset(int unsigned round);
    gld_chip_encoder encoder = new();
    bit link_bits[$];
    int unsigned delivered_before = delivered;
    int unsigned cut_after = $urandom_range(4, 40);

    for (int unsigned count = 0; count < TrafficBlocks; count++) begin
      tx_block_t next = '{
          reset_marker: 1'b0,
          control: 1'b0,
          bad_sync: 1'b0,
          payload: {$urandom(), $urandom()}
      };
      encoder.encode(next, link_bits);
    end

    while (link_bits.size() >= LinkW && delivered < delivered_before + cut_after) begin
      @(negedge clk);
      for (int unsigned index = 0; index < LinkW; index++) begin
        link_data[index] = link_bits.pop_front();
      end
      link_valid = 1'b1;
    end

    // Without a payload on the bus the check below would prove nothing
    if (delivered < delivered_before + cut_after || status.locked !== 1'b1 || block.payload == '0)
    begin
      $error("round %0d: %0d blocks delivered, locked %b, payload %h before the reset", round,
             delivered - delivered_before, status.locked, block.payload);
      errors++;
    end

    // link_valid stays high into the reset
    @(negedge clk);
    reset_and_idle($sformatf("round %0d, reset in traffic", round));
  endtask

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 100000;

    @(negedge clk);
    reset_and_idle("from time zero");
    for (int unsigned round = 0; round < Rounds; round++) begin
      traffic_then_reset(round);
    end

    $display("front end reset checks: %0d checks, %0d blocks delivered in %0d rounds",
             quiet_checks, delivered, Rounds);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
