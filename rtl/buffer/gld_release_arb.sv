// Page release arbiter of the two readers
//
// The allocator takes one release a cycle. A reader whose release FIFO is past its empty-page
// limit goes first, and otherwise the readers alternate as in gld_pair_arb. Only reads fill a FIFO
// past that limit, and the buffer port grants one read a cycle, so the two FIFOs together never
// hold more than one entry above their limits and each keeps room for every read.
module gld_release_arb (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] request,
    input  logic [1:0] urgent,
    input  logic       taken,
    output logic [1:0] grant,
    output logic       grant_index,
    output logic       tmr_mismatch
);

  logic [1:0] urgent_request;
  logic [1:0] pair_request;

  assign urgent_request = request & urgent;
  assign pair_request   = (urgent_request != '0) ? urgent_request : request;

  gld_pair_arb u_pair_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (pair_request),
      .taken       (taken),
      .grant       (grant),
      .grant_index (grant_index),
      .tmr_mismatch(tmr_mismatch)
  );

endmodule
