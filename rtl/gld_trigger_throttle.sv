// Trigger throttle with high and low marks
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
    output logic                   busy
);

  logic reach_high;
  logic below_low;

  assign reach_high = (used_pages >= cfg_now.busy_pages_high)
      || (open_entries >= cfg_now.busy_entries_high);
  assign below_low = (used_pages <= cfg_now.busy_pages_low)
      && (open_entries <= cfg_now.busy_entries_low);

  // A high mark wins when both hold, which needs a low mark equal to its high mark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b1;
    end else if (reach_high) begin
      busy <= 1'b1;
    end else if (below_low) begin
      busy <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Busy by the next cycle at either high mark
  high_mark_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (used_pages >= cfg_now.busy_pages_high) || (open_entries >= cfg_now.busy_entries_high) |=>
    busy);

  // Busy held until both counts are at their low marks
  busy_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy && ((used_pages > cfg_now.busy_pages_low) || (open_entries > cfg_now.busy_entries_low))
    |=> busy);
`endif

endmodule
