// The SECDED decoder at each width in use, for the equivalence proofs of its mutants
module secded_dec_widths (
    input  logic [ 63:0] data_64,
    input  logic [  7:0] check_64,
    input  logic [131:0] data_132,
    input  logic [  8:0] check_132,
    input  logic [ 10:0] data_11,
    input  logic [  4:0] check_11,
    input  logic [  8:0] data_9,
    input  logic [  4:0] check_9,
    output logic [ 63:0] out_64,
    output logic [131:0] out_132,
    output logic [ 10:0] out_11,
    output logic [  8:0] out_9,
    output logic [  3:0] single_error,
    output logic [  3:0] double_error
);

  gld_secded_dec #(
      .DataW(64)
  ) u_dec_64 (
      .data        (data_64),
      .check       (check_64),
      .data_out    (out_64),
      .single_error(single_error[0]),
      .double_error(double_error[0])
  );

  gld_secded_dec #(
      .DataW(132)
  ) u_dec_132 (
      .data        (data_132),
      .check       (check_132),
      .data_out    (out_132),
      .single_error(single_error[1]),
      .double_error(double_error[1])
  );

  gld_secded_dec #(
      .DataW(11)
  ) u_dec_11 (
      .data        (data_11),
      .check       (check_11),
      .data_out    (out_11),
      .single_error(single_error[2]),
      .double_error(double_error[2])
  );

  gld_secded_dec #(
      .DataW(9)
  ) u_dec_9 (
      .data        (data_9),
      .check       (check_9),
      .data_out    (out_9),
      .single_error(single_error[3]),
      .double_error(double_error[3])
  );

endmodule
