// Release FIFO proof harness: the two readers' release FIFOs and their arbiter, reset held in the
// first cycle
//
// The pushes are free inputs under the readers' rules: a page freed without a read goes in only
// below the empty-page limit, a reader frees one page a cycle, and one read is granted a cycle
// over both readers. A FIFO's head is offered unless it is alone and waits for its chain's head
// decode. The allocator takes every offered release, so the arbiter's grant pops the FIFO.
module release_fifos_top #(
    parameter int unsigned Depth = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] read_push,
    input logic [1:0] empty_push,
    input logic [1:0] head_decided,
    input logic [1:0] entry
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [CountW-1:0] Limit = CountW'(Depth - 2);

  logic started = 1'b0;
  logic [1:0] push;
  logic [1:0] in_ready;
  logic [1:0] held;
  logic [1:0] offered;
  logic [1:0] spare;
  logic [1:0] urgent;
  logic [1:0] grant;
  logic [1:0][CountW-1:0] count;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // The reader's rules
  for (genvar reader = 0; reader < 2; reader++) begin : g_reader
    assign spare[reader] = (count[reader] < Limit);
    assign urgent[reader] = (count[reader] > Limit);
    assign push[reader] = read_push[reader] || empty_push[reader];
    assign offered[reader] = held[reader] && (head_decided[reader] || (count[reader] != 1));

    always @(*) begin
      if (rst_n) begin
        assume (!(read_push[reader] && empty_push[reader]));
        assume (!empty_push[reader] || spare[reader]);
      end
    end

    gld_fifo #(
        .T           (logic),
        .DEPTH       (Depth),
        .PROTECT_DATA(1'b1)
    ) u_fifo (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (push[reader]),
        .in_ready    (in_ready[reader]),
        .in_data     (entry[reader]),
        .out_valid   (held[reader]),
        .out_ready   (grant[reader]),
        .out_data    (),
        .count       (count[reader]),
        .tmr_mismatch()
    );

    always @(posedge clk) begin
      if (rst_n) begin
        // A read always finds room, and only one entry above the limit is ever held
        read_room_f : assert (!read_push[reader] || in_ready[reader]);
        below_limit_f : assert (count[reader] <= Limit + 1);
        urgent_offered_f : assert (!urgent[reader] || offered[reader]);
        full_c : cover (count[reader] == Limit + 1);
      end
    end
  end

  always @(*) begin
    if (rst_n) assume (read_push != 2'b11);
  end

  gld_release_arb u_release_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (offered),
      .urgent      (urgent),
      .taken       (1'b1),
      .grant       (grant),
      .grant_index (),
      .tmr_mismatch()
  );

  always @(posedge clk) begin
    if (rst_n) begin
      urgent_single_f : assert (urgent != 2'b11);
      grant_offered_f : assert ((grant & ~offered) == '0);
      grant_taken_f : assert ((offered == '0) || (grant != '0));
    end
  end

endmodule
