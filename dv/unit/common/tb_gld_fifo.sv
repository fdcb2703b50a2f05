// FIFO unit test, random traffic with backpressure and reset under traffic
module tb_gld_fifo;

  localparam int unsigned TransfersPerDepth = 4000;
  localparam int unsigned DepthCount = 4;
  localparam int unsigned Depths[DepthCount] = '{2, 3, 4, 12};

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic reset_released = 1'b0;
  int unsigned cycle = 0;
  int unsigned max_cycles = 200000;
  logic [DepthCount-1:0] depth_done;

  always #6.25ns clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 200000;
    end
    // Falling reset edge after time zero, so every flop sees it
    #1ns rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reset_released <= 1'b1;
    wait (depth_done == '1);
    $display("TEST PASSED");
    $finish;
  end

  for (genvar d = 0; d < DepthCount; d++) begin : gen_depth
    localparam int unsigned Depth = Depths[d];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic                  local_rst_n;
    logic                  mid_reset;
    logic                  in_valid;
    logic                  in_ready;
    logic [15:0]           in_data;
    logic                  out_valid;
    logic                  out_ready;
    logic [15:0]           out_data;
    logic [CountWidth-1:0] count;

    assign local_rst_n = rst_n && !mid_reset;

    gld_fifo #(
        .T    (logic [15:0]),
        .DEPTH(Depth)
    ) u_dut (
        .clk      (clk),
        .rst_n    (local_rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

    initial begin
      automatic logic [15:0] expected[$];
      automatic int unsigned popped = 0;
      int unsigned push_percent;
      int unsigned pop_percent;
      automatic logic [15:0] next_data = '0;
      automatic logic reset_done = 1'b0;

      depth_done[d] = 1'b0;
      mid_reset = 1'b0;
      in_valid = 1'b0;
      in_data = '0;
      out_ready = 1'b0;
      wait (reset_released);

      while (popped < TransfersPerDepth) begin
        // Traffic phases from bursty to starved
        push_percent = 20 + 20 * ((popped / 500) % 4);
        pop_percent = 80 - 20 * ((popped / 700) % 4);

        @(negedge clk);
        in_valid = ($urandom_range(99) < push_percent);
        in_data = next_data;
        out_ready = ($urandom_range(99) < pop_percent);

        // Occupancy and flags against the model
        if (count != CountWidth'(expected.size())) begin
          $error("depth %0d: count %0d, expected %0d", Depth, count, expected.size());
        end
        if (in_ready != (expected.size() < Depth)) begin
          $error("depth %0d: in_ready %0b with %0d queued", Depth, in_ready, expected.size());
        end
        if (out_valid != (expected.size() != 0)) begin
          $error("depth %0d: out_valid %0b with %0d queued", Depth, out_valid, expected.size());
        end
        if (out_valid && out_data != expected[0]) begin
          $error("depth %0d: out_data %h, expected %h", Depth, out_data, expected[0]);
        end

        @(posedge clk);
        if (out_valid && out_ready) begin
          void'(expected.pop_front());
          popped++;
        end
        if (in_valid && in_ready) begin
          expected.push_back(in_data);
          next_data = next_data + 16'd1;
        end

        // Reset once in mid-traffic, then an access in the first cycle after it
        if (!reset_done && popped == TransfersPerDepth / 2 && expected.size() != 0) begin
          reset_done = 1'b1;
          @(negedge clk);
          mid_reset = 1'b1;
          in_valid = 1'b0;
          out_ready = 1'b0;
          expected.delete();
          @(negedge clk);
          mid_reset = 1'b0;
          if (count != '0 || out_valid || !in_ready) begin
            $error("depth %0d: not empty after reset", Depth);
          end
        end
      end

      @(negedge clk);
      in_valid = 1'b0;
      out_ready = 1'b0;
      if (!reset_done) begin
        $error("depth %0d: mid-traffic reset never ran", Depth);
      end
      depth_done[d] = 1'b1;
    end
  end

endmodule
