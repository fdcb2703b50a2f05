// SECDED encoder: extended Hamming code over DataW bits
module gld_secded_enc
  import gld_pkg::*;
#(
    parameter int unsigned DataW = 64,
    localparam int unsigned CheckW = secded_check_w(DataW)
) (
    input  logic [ DataW-1:0] data,
    output logic [CheckW-1:0] check
);

  localparam int unsigned HammingW = CheckW - 1;

  // Code position of data bit, skipping the powers of two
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

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < HammingW; bit_index++) begin
      check[bit_index] = 1'b0;
      for (int unsigned i = 0; i < DataW; i++) begin
        if (((data_position(i) >> bit_index) & 1) != 0) begin
          check[bit_index] = check[bit_index] ^ data[i];
        end
      end
    end
    check[HammingW] = (^data) ^ (^check[HammingW-1:0]);
  end

endmodule
