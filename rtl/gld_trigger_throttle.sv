// Trigger throttle with high and low marks, busy in a protected register
module gld_trigger_throttle
  import gld_pkg::*;
#(
    parameter type cfg_t = gld_pkg::gld_cfg_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Only the busy marks are read
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                   cfg_now,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ PageCountW-1:0] used_pages,
    input  logic [EntryCountW-1:0] open_entries,
    input  logic                   reclaim,
    output logic                   busy,

    // Upset report
    output logic tmr_mismatch
);

  logic reach_high;
  logic below_low;
  logic busy_next;
  logic busy_mismatch;

  // A reclaim request holds busy like a reached high mark until the buffer has rebuilt its free
  // store
  assign reach_high = (used_pages >= cfg_now.busy_pages_high)
      || (open_entries >= cfg_now.busy_entries_high) || reclaim;
  assign below_low = (used_pages <= cfg_now.busy_pages_low)
      && (open_entries <= cfg_now.busy_entries_low);

  // A high mark wins when both hold, which needs a low mark equal to its high mark
  always_comb begin
    busy_next = busy;
    if (reach_high) begin
      busy_next = 1'b1;
    end else if (below_low) begin
      busy_next = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T          (logic),
      .RESET_VALUE(1'b1)
  ) u_tmr_busy (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (busy_next),
      .value   (busy),
      .mismatch(busy_mismatch)
  );

  // Upset report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_mismatch <= 1'b0;
    end else begin
      tmr_mismatch <= busy_mismatch;
    end
  end

`ifndef SYNTHESIS
  // Busy by the next cycle at either high mark
  high_mark_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (used_pages >= cfg_now.busy_pages_high) || (open_entries >= cfg_now.busy_entries_high) |=>
    busy);

  reclaim_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) reclaim |=> busy);

  // Busy held until both counts are at their low marks
  busy_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy && ((used_pages > cfg_now.busy_pages_low) || (open_entries > cfg_now.busy_entries_low))
    |=> busy);
`endif

endmodule
