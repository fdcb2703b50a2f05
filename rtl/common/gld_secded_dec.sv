// SECDED decoder for the code of gld_secded_enc
//
// The syndrome is the received check bits XORed with the check bits of the received data. A
// syndrome equal to the column of a data bit flips that bit back, and one equal to the column of
// a check bit means only that check bit was hit. Both count as a single error. Any other
// non-zero syndrome is a double error and corrects nothing, which includes the even syndrome
// of every two flips.
module gld_secded_dec #(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = gld_pkg::secded_check_w(DataW)
) (
    input  logic [ DataW-1:0] data,
    input  logic [CheckW-1:0] check,
    output logic [ DataW-1:0] data_out,
    output logic              single_error,
    output logic              double_error
);

  typedef logic [DataW-1:0][CheckW-1:0] column_set_t;
  typedef logic [CheckW-1:0][DataW-1:0] row_mask_t;

  // Columns of the data bits
  function automatic column_set_t data_columns();
    column_set_t columns;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      columns[bit_index] = CheckW'(gld_secded_pkg::secded_column(CheckW, bit_index));
    end
    return columns;
  endfunction

  // Data bits of each check bit
  function automatic row_mask_t row_masks(input column_set_t columns);
    row_mask_t masks;
    for (int unsigned row = 0; row < CheckW; row++) begin
      for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
        masks[row][bit_index] = columns[bit_index][row];
      end
    end
    return masks;
  endfunction

  localparam column_set_t Column = data_columns();
  localparam row_mask_t RowMask = row_masks(Column);

  logic [CheckW-1:0] syndrome;
  logic [ DataW-1:0] data_hit;
  logic [CheckW-1:0] check_hit;

  // Syndrome
  always_comb begin
    for (int unsigned row = 0; row < CheckW; row++) begin
      syndrome[row] = ^{data & RowMask[row], check[row]};
    end
  end

  // Column match
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      data_hit[bit_index] = (syndrome == Column[bit_index]);
    end
    for (int unsigned row = 0; row < CheckW; row++) begin
      check_hit[row] = (syndrome == (CheckW'(1) << row));
    end
  end

  assign data_out = data ^ data_hit;
  assign single_error = |{data_hit, check_hit};
  assign double_error = |syndrome && !single_error;

`ifndef SYNTHESIS
  // Odd, distinct data columns of weight three or more
  initial begin
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      column_weight_a :
      assert ($countones(Column[bit_index]) >= 3 && $countones(Column[bit_index]) % 2 == 1)
      else $fatal(1, "gld_secded_dec: column %0d is %b", bit_index, Column[bit_index]);
      for (int unsigned other = 0; other < bit_index; other++) begin
        column_unique_a :
        assert (Column[bit_index] != Column[other])
        else $fatal(1, "gld_secded_dec: columns %0d and %0d are equal", other, bit_index);
      end
    end
  end

  logic inputs_known;

  assign inputs_known = !$isunknown({data, check});

  always_comb begin
    exclusive_a : assert final (!inputs_known || !(single_error && double_error));
    clean_a : assert final (!inputs_known || (syndrome == '0) == !(single_error || double_error));
    one_flip_a : assert final (!inputs_known || $countones(data_out ^ data) <= 1);
    flip_single_a : assert final (!inputs_known || data_out == data || single_error);
  end
`endif

endmodule
