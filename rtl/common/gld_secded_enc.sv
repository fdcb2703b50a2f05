// SECDED encoder: the check bits of a Hsiao code over DataW data bits
//
// Each check bit is the parity of the data bits whose column has a one in its row, so a zero
// word gets zero check bits. Every column has odd weight, and the check bits together therefore
// carry the parity of the word. There is no separate overall parity bit.
module gld_secded_enc #(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = gld_pkg::secded_check_w(DataW)
) (
    input  logic [ DataW-1:0] data,
    output logic [CheckW-1:0] check
);

  typedef logic [CheckW-1:0][DataW-1:0] row_mask_t;

  // Data bits of each check bit
  function automatic row_mask_t row_masks();
    row_mask_t masks;
    logic [CheckW-1:0] column;
    masks = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      column = CheckW'(gld_secded_pkg::secded_column(CheckW, bit_index));
      for (int unsigned row = 0; row < CheckW; row++) begin
        masks[row][bit_index] = column[row];
      end
    end
    return masks;
  endfunction

  localparam row_mask_t RowMask = row_masks();

  always_comb begin
    for (int unsigned row = 0; row < CheckW; row++) begin
      check[row] = ^(data & RowMask[row]);
    end
  end

`ifndef SYNTHESIS
  // Odd columns
  always_comb begin
    parity_a : assert final ($isunknown(data) || ^check == ^data);
  end
`endif

endmodule
