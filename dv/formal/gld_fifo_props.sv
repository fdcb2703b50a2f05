// FIFO order checker: a shadow queue of what was pushed, compared at every pop
module gld_fifo_props #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [WIDTH-1:0]           in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [WIDTH-1:0]           out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned SlotW = $clog2(DEPTH);

  logic [WIDTH-1:0] shadow [DEPTH];
  logic [SlotW-1:0] shadow_write;
  logic [SlotW-1:0] shadow_read;
  logic [$clog2(DEPTH+1)-1:0] shadow_count;
  logic push;
  logic pop;
  logic order_ok;
  logic count_ok;
  logic flags_ok;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Shadow queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write <= '0;
      shadow_read <= '0;
      shadow_count <= '0;
    end else begin
      if (push) begin
        shadow[shadow_write] <= in_data;
        shadow_write <= (shadow_write == SlotW'(DEPTH - 1)) ? '0 : shadow_write + 1'b1;
      end
      if (pop) begin
        shadow_read <= (shadow_read == SlotW'(DEPTH - 1)) ? '0 : shadow_read + 1'b1;
      end
      shadow_count <= shadow_count + (push ? 1'b1 : 1'b0) - (pop ? 1'b1 : 1'b0);
    end
  end

  // Every word leaves once, in order, and the flags follow the occupancy
  assign order_ok = !pop || (shadow_count != '0 && out_data == shadow[shadow_read]);
  assign count_ok = (count == shadow_count);
  assign flags_ok = (out_valid == (shadow_count != '0)) && (in_ready == (shadow_count != DEPTH));

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      fifo_order_f : assert (order_ok);
      fifo_count_f : assert (count_ok);
      fifo_flags_f : assert (flags_ok);
    end
  end
`else
  fifo_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> shadow_count != '0 &&
      out_data == shadow[shadow_read]);

  fifo_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) count == shadow_count);

  fifo_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == (shadow_count != '0) && in_ready == (shadow_count != DEPTH));
`endif

endmodule
