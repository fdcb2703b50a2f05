// Sync-header block lock
//
// While hunting we count valid sync headers and ask the gearbox for a one-bit slip on every
// invalid one. After 32 valid headers in a row we are locked, and from then on windows of 64
// blocks are counted from the lock. The 16th invalid header inside one window drops the lock.
module gld_block_lock
  import gld_pkg::*;
(
    input  logic             clk,
    // The assertions sample rst_n in their disable, which lint takes for a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic             chip_reset,
    input  logic             raw_valid,
    input  logic [SyncW-1:0] sync,
    output logic             slip,
    output logic             deliver,
    output logic             locked,
    output logic             lock_lost,
    output logic             bit_error
);

  localparam int unsigned GoodW = $clog2(LockGoodHeaders);
  localparam int unsigned WindowW = $clog2(UnlockWindow);
  localparam int unsigned BadW = $clog2(UnlockBadHeaders);
  localparam logic [GoodW-1:0] LastGood = GoodW'(LockGoodHeaders - 1);
  localparam logic [WindowW-1:0] LastBlock = WindowW'(UnlockWindow - 1);
  localparam logic [BadW-1:0] LastBad = BadW'(UnlockBadHeaders - 1);

  logic [GoodW-1:0] good_count;
  logic [WindowW-1:0] window_count;
  logic [BadW-1:0] bad_count;
  logic header_ok;
  logic lose;

  assign header_ok = (sync == SyncData) || (sync == SyncControl);
  assign slip = raw_valid && !locked && !header_ok;
  assign deliver = raw_valid && locked && header_ok;
  assign lose = raw_valid && locked && !header_ok && (bad_count == LastBad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked <= 1'b0;
      good_count <= '0;
      window_count <= '0;
      bad_count <= '0;
      lock_lost <= 1'b0;
      bit_error <= 1'b0;
    end else if (chip_reset) begin
      locked <= 1'b0;
      good_count <= '0;
      window_count <= '0;
      bad_count <= '0;
      lock_lost <= 1'b0;
      bit_error <= 1'b0;
    end else begin
      lock_lost <= lose;
      bit_error <= raw_valid && locked && !header_ok;

      // Hunting
      if (raw_valid && !locked) begin
        if (!header_ok) begin
          good_count <= '0;
        end else if (good_count == LastGood) begin
          locked <= 1'b1;
          good_count <= '0;
          window_count <= '0;
          bad_count <= '0;
        end else begin
          good_count <= good_count + 1'b1;
        end
      end

      // Locked, windows of 64 blocks
      if (raw_valid && locked) begin
        if (lose) begin
          locked <= 1'b0;
        end else if (window_count == LastBlock) begin
          window_count <= '0;
          bad_count <= '0;
        end else begin
          window_count <= window_count + 1'b1;
          bad_count <= bad_count + BadW'(!header_ok);
        end
      end
    end
  end

`ifndef SYNTHESIS
  lost_only_when_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) lock_lost |-> !locked && $past(locked));

  error_only_when_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) bit_error |-> $past(locked));

  slip_only_hunting_a :
  assert property (@(posedge clk) disable iff (!rst_n) slip |-> !locked && !deliver);

  lost_at_last_bad_a :
  assert property (@(posedge clk) disable iff (!rst_n) lock_lost |-> $past(bad_count) == LastBad);
`endif

endmodule
