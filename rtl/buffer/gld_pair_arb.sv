// Round robin between two requesters of a port that may refuse, such as the allocator's release
// port. A requester that was granted and refused keeps the grant until the port takes it, so its
// payload stays on the port, and the turn passes to the other side on every transfer.
module gld_pair_arb (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] request,
    input  logic       taken,
    output logic [1:0] grant,
    output logic       grant_index,
    output logic       tmr_mismatch
);

  logic turn;
  logic turn_next;

  assign grant_index = request[turn] ? turn : !turn;
  assign grant = request & (grant_index ? 2'b10 : 2'b01);

  always_comb begin
    turn_next = turn;
    if (request != '0) begin
      turn_next = taken ? !grant_index : grant_index;
    end
  end

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_turn (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (turn_next),
      .value   (turn),
      .mismatch(tmr_mismatch)
  );

`ifndef SYNTHESIS
  // A refused grant stays, whatever the other side asks
  grant_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant != '0) && !taken ##1 request[$past(
      grant_index
  )] |-> grant_index == $past(
      grant_index
  ));
`endif

endmodule
