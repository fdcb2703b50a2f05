// Register with triple modular redundancy
//
// Three copies load the same next value on every edge, and the output is
// their bitwise 2-of-3 vote. When holding, the copies reload the vote, so a
// copy flipped by an upset is rewritten on the next edge and never gets the
// chance to outvote the others. mismatch is high while the copies disagree.
module gld_tmr_reg #(
    parameter type T = logic,
    parameter T RESET_VALUE = T'(0)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic load,
    input  T     next,
    output T     value,
    output logic mismatch
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned Copies = 3;

  typedef logic [Width-1:0] word_t;

  // Synthesis may merge equal registers or let them share next-state gates.
  // dont_touch keeps the three copies apart, each with gates of its own.
  (* dont_touch = "true" *)
  T      copies     [Copies];

  word_t copy_word  [Copies];
  word_t vote;
  T      next_value;

  for (genvar k = 0; k < Copies; k++) begin : gen_copy_word
    assign copy_word[k] = word_t'(copies[k]);
  end

  // Bitwise vote
  assign vote = (copy_word[0] & copy_word[1]) | (copy_word[1] & copy_word[2]) |
      (copy_word[0] & copy_word[2]);
  assign value = T'(vote);
  assign mismatch = |((copy_word[0] ^ copy_word[1]) | (copy_word[1] ^ copy_word[2]));

  // One next state for all copies
  assign next_value = load ? next : value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < Copies; k++) begin
        copies[k] <= RESET_VALUE;
      end
    end else begin
      for (int unsigned k = 0; k < Copies; k++) begin
        copies[k] <= next_value;
      end
    end
  end

`ifndef SYNTHESIS
  // Vote by counting, each bit set in two copies or three
  function automatic word_t majority(input word_t first, input word_t second, input word_t third);
    word_t result;
    for (int unsigned i = 0; i < Width; i++) begin
      result[i] = 32'(first[i]) + 32'(second[i]) + 32'(third[i]) >= 32'd2;
    end
    return result;
  endfunction

  vote_a :
  assert property (@(posedge clk) disable iff (!rst_n) word_t'(value) == majority(
      copy_word[0], copy_word[1], copy_word[2]
  ));

  agree_a :
  assert property (@(posedge clk) !mismatch |->
      copies[0] == value && copies[1] == value && copies[2] == value);

  reset_a :
  assert property (@(posedge clk) !rst_n |=> value == RESET_VALUE);

  // Reset pulses between two edges
  logic reset_since_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_since_edge <= 1'b1;
    end else begin
      reset_since_edge <= 1'b0;
    end
  end

  // The sampled reset in the antecedent skips the edge on which a synchronized reset releases,
  // because disable iff sees the released value there while the copies were still held.
  load_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && load |=> reset_since_edge || value == $past(
      next
  ));

  // Holds through an upset of one copy
  hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !load |=> reset_since_edge || value == $past(
      value
  ));
`endif

endmodule
