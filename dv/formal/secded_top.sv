// SECDED proof harness: free data and flip mask between the encoder and the decoder
module secded_top #(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = gld_pkg::secded_check_w(DataW),
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input logic [DataW-1:0] data,
    input logic [CodeW-1:0] flip
);

  logic [CheckW-1:0] check;
  logic [ DataW-1:0] received_data;
  logic [CheckW-1:0] received_check;
  logic [ DataW-1:0] data_out;
  logic              single_error;
  logic              double_error;

  gld_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data (data),
      .check(check)
  );

  assign {received_check, received_data} = {check, data} ^ flip;

  gld_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .data        (received_data),
      .check       (received_check),
      .data_out    (data_out),
      .single_error(single_error),
      .double_error(double_error)
  );

  gld_secded_props #(
      .DataW(DataW)
  ) u_props (
      .clk         (1'b0),
      .data        (data),
      .check       (check),
      .flip        (flip),
      .data_out    (data_out),
      .single_error(single_error),
      .double_error(double_error)
  );

endmodule
