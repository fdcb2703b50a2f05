// Round-robin arbiter unit test against a reference search
module tb_gld_rr_arb;

  localparam int unsigned Cycles = 5000;
  localparam int unsigned SizeCount = 3;
  localparam int unsigned Sizes[SizeCount] = '{2, 4, 5};

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic reset_released = 1'b0;
  int unsigned cycle = 0;
  int unsigned max_cycles = 100000;
  logic [SizeCount-1:0] size_done;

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
      max_cycles = 100000;
    end
    // Falling reset edge after time zero, so every flop sees it
    #1ns rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reset_released <= 1'b1;
    wait (size_done == '1);
    $display("TEST PASSED");
    $finish;
  end

  for (genvar s = 0; s < SizeCount; s++) begin : gen_size
    localparam int unsigned Size = Sizes[s];
    localparam int unsigned IndexWidth = $clog2(Size);

    logic                  local_rst_n;
    logic                  mid_reset;
    logic [Size-1:0]       request;
    logic                  advance;
    logic [Size-1:0]       grant;
    logic [IndexWidth-1:0] grant_index;
    logic                  grant_valid;

    assign local_rst_n = rst_n && !mid_reset;

    gld_rr_arb #(
        .N(Size)
    ) u_dut (
        .clk        (clk),
        .rst_n      (local_rst_n),
        .request    (request),
        .advance    (advance),
        .grant      (grant),
        .grant_index(grant_index),
        .grant_valid(grant_valid)
    );

    initial begin
      automatic int unsigned last = Size - 1;
      int unsigned expected_index;
      int unsigned served[Size];
      logic found;

      size_done[s] = 1'b0;
      mid_reset = 1'b0;
      request = '0;
      advance = 1'b0;
      foreach (served[i]) served[i] = 0;
      wait (reset_released);

      for (int unsigned n = 0; n < Cycles; n++) begin
        @(negedge clk);
        // All requesting in the last quarter to check rotation
        if (n >= 3 * Cycles / 4) begin
          request = '1;
          advance = 1'b1;
        end else begin
          request = Size'($urandom());
          advance = ($urandom_range(3) != 0);
        end
        #1ns;

        found = 1'b0;
        expected_index = 0;
        for (int unsigned step = 1; step <= Size; step++) begin
          if (!found && request[(last + step) % Size]) begin
            found = 1'b1;
            expected_index = (last + step) % Size;
          end
        end

        if (grant_valid != found) begin
          $error("N=%0d: grant_valid %0b, expected %0b", Size, grant_valid, found);
        end
        if (found && (grant != (Size'(1) << expected_index) || grant_index != expected_index)) begin
          $error("N=%0d: grant %b index %0d, expected index %0d (request %b, last %0d)", Size,
                 grant, grant_index, expected_index, request, last);
        end

        @(posedge clk);
        if (advance && found) begin
          last = expected_index;
          if (n >= 3 * Cycles / 4) served[expected_index]++;
        end

        // Reset in mid-traffic returns the pointer to the top index
        if (n == Cycles / 2) begin
          @(negedge clk);
          mid_reset = 1'b1;
          request = '0;
          advance = 1'b0;
          @(negedge clk);
          mid_reset = 1'b0;
          last = Size - 1;
        end
      end

      // Every requester got its turn while all requested
      foreach (served[i]) begin
        if (served[i] + 1 < (Cycles / 4) / Size) begin
          $error("N=%0d: requester %0d served %0d times", Size, i, served[i]);
        end
      end
      request = '0;
      advance = 1'b0;
      size_done[s] = 1'b1;
    end
  end

endmodule
