// Skid buffer proof harness: free inputs, reset held in the first cycle
//
// The buffer's two entries are checked as a FIFO of depth 2, with half of each word in the
// protected control field and half in the payload.
module skid_top (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [3:0] in_data,
    input logic       out_ready
);

  logic       in_ready;
  logic       out_valid;
  logic [3:0] out_data;
  logic [1:0] count;
  logic       started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  gld_skid #(
      .control_t(logic [1:0]),
      .payload_t(logic [1:0])
  ) u_skid (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_control  (in_data[3:2]),
      .in_payload  (in_data[1:0]),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_control (out_data[3:2]),
      .out_payload (out_data[1:0]),
      .tmr_mismatch()
  );

  // The skid entry is full exactly when the input is not ready
  assign count = {1'b0, out_valid} + {1'b0, !in_ready};

  gld_fifo_props #(
      .WIDTH(4),
      .DEPTH(2)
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
