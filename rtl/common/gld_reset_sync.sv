// Reset synchronizer, asynchronous assert and two-flop release
//
// Three chains, each reset by rst_n_in, are voted once before the reset tree,
// so an upset in one chain cannot assert or release the internal reset.
// tmr_mismatch is high while the chain outputs differ.
module gld_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out,
    output logic tmr_mismatch
);

  localparam int unsigned Chains = 3;

  (* dont_touch = "true" *)
  logic [Chains-1:0] first_stage;
  (* dont_touch = "true" *)
  logic [Chains-1:0] second_stage;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      first_stage  <= '0;
      second_stage <= '0;
    end else begin
      first_stage  <= '1;
      second_stage <= first_stage;
    end
  end

  // Vote
  assign rst_n_out = (second_stage[0] & second_stage[1]) | (second_stage[1] & second_stage[2]) |
      (second_stage[0] & second_stage[2]);
  assign tmr_mismatch = (second_stage != '0) && (second_stage != '1);

`ifndef SYNTHESIS
  release_two_edges_a :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in, 2));

  // Held out of reset through an upset of one chain
  stays_released_a :
  assert property (@(posedge clk) rst_n_in && $past(rst_n_in) && $past(rst_n_in, 2) |-> rst_n_out);
`endif

endmodule
