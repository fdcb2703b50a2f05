// Round-robin arbiter
//
// The grant is combinational from request. Priority starts just after the
// requester served last. The pointer moves only when advance is high, which
// lets a user hold a grant over several cycles.
module gld_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] request,
    input  logic                 advance,
    output logic [        N-1:0] grant,
    output logic [$clog2(N)-1:0] grant_index,
    output logic                 grant_valid,
    output logic                 tmr_mismatch
);

  localparam int unsigned IndexW = $clog2(N);

  if (N < 2) begin : g_size_check
    $fatal(1, "gld_rr_arb: N must be at least 2");
  end

  logic [IndexW-1:0] last_index;
  logic [     N-1:0] upper_mask;
  logic [     N-1:0] upper_request;
  logic [     N-1:0] chosen_request;

  // Requests above the last served index win first
  assign upper_mask = {N{1'b1}} << (32'(last_index) + 32'd1);
  assign upper_request = request & upper_mask;
  assign chosen_request = (upper_request != '0) ? upper_request : request;

  // Lowest set bit
  assign grant = chosen_request & (~chosen_request + 1'b1);
  assign grant_valid = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = grant_index | IndexW'(i);
      end
    end
  end

  gld_tmr_reg #(
      .T          (logic [IndexW-1:0]),
      .RESET_VALUE(IndexW'(N - 1))
  ) u_tmr_last_index (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (advance && grant_valid),
      .next    (grant_index),
      .value   (last_index),
      .mismatch(tmr_mismatch)
  );

`ifndef SYNTHESIS
  // Grant held while the pointer stays
  grant_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(advance && grant_valid) ##1 $stable(
      request
  ) |-> $stable(
      grant
  ));

  // Fairness, others served ahead of a waiting requester
  for (genvar requester = 0; requester < N; requester++) begin : g_fairness
    int unsigned served_ahead;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        served_ahead <= 0;
      end else if (!request[requester] || (advance && grant[requester])) begin
        served_ahead <= 0;
      end else if (advance && grant_valid) begin
        served_ahead <= served_ahead + 1;
      end
    end

    wait_within_round_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      request[requester] && advance && grant_valid && !grant[requester] |->
      served_ahead < N - 1);
  end
`endif

endmodule
