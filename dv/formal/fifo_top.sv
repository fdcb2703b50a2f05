// FIFO proof harness: free inputs, reset held in the first cycle
module fifo_top #(
    parameter int unsigned DEPTH = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [3:0] in_data,
    input logic       out_ready
);

  logic       in_ready;
  logic       out_valid;
  logic [3:0] out_data;
  logic [$clog2(DEPTH+1)-1:0] count;
  logic       started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  fifo_dut u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  gld_fifo_props #(
      .WIDTH(4),
      .DEPTH(DEPTH)
  ) u_props (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
