// Protected register proof harness: free inputs and upsets, reset held in the first cycle
module tmr_reg_top (
    input logic            clk,
    input logic            rst_n,
    input logic            load,
    input logic [3:0]      next,
    input logic [2:0][3:0] upset
);

  localparam int unsigned Copies = 3;

  typedef logic [3:0] word_t;

  localparam word_t ResetValue = 4'h9;

  word_t value;
  word_t reference;
  word_t stored[Copies];
  logic [Copies-1:0][3:0] upset_q;
  logic mismatch;
  logic mismatch_q;
  logic disagree;
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  gld_tmr_reg #(
      .T          (word_t),
      .RESET_VALUE(ResetValue)
  ) u_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (load),
      .next    (next),
      .value   (value),
      .mismatch(mismatch)
  );

  // Upsets
  // The proof script maps each copy's flops to ones that take D with the bits of upset[k]
  // flipped, so copy k holds the flipped value until the register rewrites it. At most one
  // copy is hit at an edge.
  for (genvar k = 0; k < Copies; k++) begin : gen_stored
    assign stored[k] = u_reg.copies[k];
  end

  always @(*) begin
    assume (32'(upset[0] != '0) + 32'(upset[1] != '0) + 32'(upset[2] != '0) <= 32'd1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upset_q <= '0;
    end else begin
      upset_q <= upset;
    end
  end

  // Unprotected register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference <= ResetValue;
    end else if (load) begin
      reference <= next;
    end
  end

  assign disagree = (stored[0] != stored[1]) || (stored[1] != stored[2]);

  always @(*) begin
    value_a : assert (value == reference);
    mismatch_a : assert (mismatch == disagree);
    copy0_a : assert (stored[0] == (reference ^ upset_q[0]));
    copy1_a : assert (stored[1] == (reference ^ upset_q[1]));
    copy2_a : assert (stored[2] == (reference ^ upset_q[2]));
  end

  // Each copy upset in every bit, and a mismatch cleared by the next edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= mismatch;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      upset0_c : cover (upset_q[0] == '1 && mismatch);
      upset1_c : cover (upset_q[1] == '1 && mismatch);
      upset2_c : cover (upset_q[2] == '1 && mismatch);
      cleared_c : cover (mismatch_q && !mismatch);
    end
  end

endmodule
