// Protected register flop with an upset input: the flop takes D with the bits of upset flipped
(* techmap_celltype = "$aldff" *)
module tmr_upset_aldff (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);

  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  // Named after the mapped cell, so the proof script can drive it
  wire [WIDTH-1:0] \_TECHMAP_REPLACE_.upset ;

  \$aldff #(
      .WIDTH         (WIDTH),
      .CLK_POLARITY  (CLK_POLARITY),
      .ALOAD_POLARITY(ALOAD_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK  (CLK),
      .ALOAD(ALOAD),
      .AD   (AD),
      .D    (D ^ \_TECHMAP_REPLACE_.upset ),
      .Q    (Q)
  );

endmodule
