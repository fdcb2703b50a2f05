// Sync-header block lock
//
// While hunting we slip one bit on each invalid sync header until enough valid ones arrive in
// a row. Once locked, too many invalid headers inside one unlock window drop the lock. Control
// state is held in protected registers.
module gld_block_lock
  import gld_pkg::*;
(
    input  logic             clk,
    // Reset in assertion disables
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
    output logic             bit_error,
    output logic             tmr_mismatch
);

  localparam int unsigned GoodW = $clog2(LockGoodHeaders);
  localparam int unsigned WindowW = $clog2(UnlockWindow);
  localparam int unsigned BadW = $clog2(UnlockBadHeaders);
  localparam logic [GoodW-1:0] LastGood = GoodW'(LockGoodHeaders - 1);
  localparam logic [WindowW-1:0] LastBlock = WindowW'(UnlockWindow - 1);
  localparam logic [BadW-1:0] LastBad = BadW'(UnlockBadHeaders - 1);

  typedef struct packed {
    logic locked;
    logic [GoodW-1:0] good_count;
    logic [WindowW-1:0] window_count;
    logic [BadW-1:0] bad_count;
    logic lock_lost;
    logic bit_error;
  } state_t;

  state_t state;
  state_t state_next;

  logic [GoodW-1:0] good_count;
  logic [WindowW-1:0] window_count;
  logic [BadW-1:0] bad_count;
  logic header_ok;
  logic lose;

  assign header_ok = (sync == SyncData) || (sync == SyncControl);
  assign slip = raw_valid && !locked && !header_ok;
  assign deliver = raw_valid && locked && header_ok;
  assign lose = raw_valid && locked && !header_ok && (bad_count == LastBad);

  always_comb begin
    state_next = state;
    if (chip_reset) begin
      state_next = '0;
    end else begin
      state_next.lock_lost = lose;
      state_next.bit_error = raw_valid && locked && !header_ok;

      // Hunting
      if (raw_valid && !locked) begin
        if (!header_ok) begin
          state_next.good_count = '0;
        end else if (good_count == LastGood) begin
          state_next.locked = 1'b1;
          state_next.good_count = '0;
          state_next.window_count = '0;
          state_next.bad_count = '0;
        end else begin
          state_next.good_count = good_count + 1'b1;
        end
      end

      // Locked, unlock window
      if (raw_valid && locked) begin
        if (lose) begin
          state_next.locked = 1'b0;
        end else if (window_count == LastBlock) begin
          state_next.window_count = '0;
          state_next.bad_count = '0;
        end else begin
          state_next.window_count = window_count + 1'b1;
          state_next.bad_count = bad_count + BadW'(!header_ok);
        end
      end
    end
  end

  gld_tmr_reg #(
      .T(state_t)
  ) u_tmr_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (state_next),
      .value   (state),
      .mismatch(tmr_mismatch)
  );

  assign locked = state.locked;
  assign good_count = state.good_count;
  assign window_count = state.window_count;
  assign bad_count = state.bad_count;
  assign lock_lost = state.lock_lost;
  assign bit_error = state.bit_error;

`ifndef SYNTHESIS
  // Reference counts
  int unsigned valid_run;
  int unsigned bad_since_lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_run <= 0;
      bad_since_lock <= 0;
    end else if (chip_reset) begin
      valid_run <= 0;
      bad_since_lock <= 0;
    end else begin
      if (locked || (raw_valid && !header_ok)) begin
        valid_run <= 0;
      end else if (raw_valid) begin
        valid_run <= valid_run + 1;
      end
      if (!locked) begin
        bad_since_lock <= 0;
      end else if (raw_valid && !header_ok) begin
        bad_since_lock <= bad_since_lock + 1;
      end
    end
  end

  lock_after_valid_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      locked
  ) |-> valid_run == LockGoodHeaders);

  hunt_below_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) !locked |-> valid_run < LockGoodHeaders);

  lost_after_bad_headers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_lost |-> bad_since_lock >= UnlockBadHeaders);

  // A lock drops with a lock_lost report, or silently at a chip reset
  unlock_reported_a :
  assert property (@(posedge clk) disable iff (!rst_n) lock_lost == ($fell(
      locked
  ) && !$past(
      chip_reset
  )));
`endif

endmodule
