// SECDED checker: an encoded word with a flip mask on its codeword, against the decoder's result
module gld_secded_props #(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = gld_pkg::secded_check_w(DataW),
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input logic              clk,
    input logic [ DataW-1:0] data,
    input logic [CheckW-1:0] check,
    input logic [ CodeW-1:0] flip,
    input logic [ DataW-1:0] data_out,
    input logic              single_error,
    input logic              double_error
);

  // The mask covers {check, data}, data bits first
  int unsigned flips;
  logic zero_ok;
  logic clean_ok;
  logic single_ok;
  logic double_ok;

  assign flips = $countones(flip);

  assign zero_ok = data != '0 || check == '0;
  assign clean_ok = flips != 0 || (!single_error && !double_error && data_out == data);
  assign single_ok = flips != 1 || (single_error && !double_error && data_out == data);
  assign double_ok = flips != 2 || (double_error && !single_error);

`ifdef FORMAL
  always @(*) begin
    secded_zero_f : assert (zero_ok);
    secded_clean_f : assert (clean_ok);
    secded_single_f : assert (single_ok);
    secded_double_f : assert (double_ok);
  end
`else
  secded_zero_a :
  assert property (@(posedge clk) data == '0 |-> check == '0);

  secded_clean_a :
  assert property (@(posedge clk) flips == 0 |-> !single_error && !double_error &&
      data_out == data);

  secded_single_a :
  assert property (@(posedge clk) flips == 1 |-> single_error && !double_error && data_out == data);

  secded_double_a :
  assert property (@(posedge clk) flips == 2 |-> double_error && !single_error);
`endif

endmodule
