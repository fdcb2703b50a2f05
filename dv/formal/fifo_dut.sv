// FIFO under proof, four bits wide, read without its own assertions
module fifo_dut #(
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [3:0]                 in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [3:0]                 out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  gld_fifo #(
      .T    (logic [3:0]),
      .DEPTH(DEPTH)
  ) u_fifo (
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
