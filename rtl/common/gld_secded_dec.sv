// SECDED decoder: extended Hamming code over DataW bits
//
// The syndrome names the flipped position and the overall parity tells one flip from two. A
// flip of a check bit counts as a corrected single error and leaves the data as it is.
module gld_secded_dec
  import gld_pkg::*;
#(
    parameter int unsigned DataW = 64,
    localparam int unsigned CheckW = secded_check_w(DataW)
) (
    input  logic [ DataW-1:0] data,
    input  logic [CheckW-1:0] check,
    output logic [ DataW-1:0] data_out,
    output logic              single_error,
    output logic              double_error
);

  localparam int unsigned HammingW = CheckW - 1;

  function automatic int unsigned data_position(input int unsigned index);
    int unsigned position;
    int unsigned seen;
    position = 2;
    seen = 0;
    while (seen <= index) begin
      position++;
      if ((position & (position - 1)) != 0) seen++;
    end
    return position;
  endfunction

  logic [HammingW-1:0] syndrome;
  logic parity;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < HammingW; bit_index++) begin
      syndrome[bit_index] = check[bit_index];
      for (int unsigned i = 0; i < DataW; i++) begin
        if (((data_position(i) >> bit_index) & 1) != 0) begin
          syndrome[bit_index] = syndrome[bit_index] ^ data[i];
        end
      end
    end
  end

  assign parity = (^data) ^ (^check);
  assign single_error = parity;
  assign double_error = !parity && (syndrome != '0);

  always_comb begin
    for (int unsigned i = 0; i < DataW; i++) begin
      data_out[i] = data[i] ^ (parity && (syndrome == HammingW'(data_position(i))));
    end
  end

endmodule
