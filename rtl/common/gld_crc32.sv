// Running zlib CRC-32 over DataW bits per cycle, byte 0 in data[7:0]
module gld_crc32 #(
    parameter  int unsigned DataW = 32,
    localparam int unsigned CrcW  = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             enable,
    input  logic [DataW-1:0] data,
    output logic [ CrcW-1:0] crc
);

  // The update is linear over GF(2), and each next-state bit is the parity of
  // a fixed set of state and data bits. We find those sets at elaboration by
  // running the bit-serial update on each unit vector, which leaves one
  // balanced XOR tree per bit instead of DataW chained steps.
  localparam int unsigned StateW = CrcW;
  localparam int unsigned ByteW = 8;
  localparam logic [StateW-1:0] Polynomial = 32'hEDB88320;

  typedef logic [StateW-1:0][StateW-1:0] state_mask_t;
  typedef logic [StateW-1:0][DataW-1:0] data_mask_t;

  // Bit-serial reference update
  function automatic logic [StateW-1:0] serial_update(input logic [StateW-1:0] start,
                                                      input logic [DataW-1:0] word);
    logic [StateW-1:0] value;
    value = start;
    for (int bit_index = 0; bit_index < DataW; bit_index++) begin
      if (value[0] ^ word[bit_index]) begin
        value = (value >> 1) ^ Polynomial;
      end else begin
        value = value >> 1;
      end
    end
    return value;
  endfunction

  // Next-state bit i depends on state bit j
  function automatic state_mask_t state_masks();
    state_mask_t masks;
    logic [StateW-1:0] unit;
    logic [StateW-1:0] column;
    masks = '0;
    for (int source = 0; source < StateW; source++) begin
      unit = '0;
      unit[source] = 1'b1;
      column = serial_update(unit, '0);
      for (int bit_index = 0; bit_index < StateW; bit_index++) begin
        masks[bit_index][source] = column[bit_index];
      end
    end
    return masks;
  endfunction

  // Next-state bit i depends on data bit j
  function automatic data_mask_t data_masks();
    data_mask_t masks;
    logic [DataW-1:0] unit;
    logic [StateW-1:0] column;
    masks = '0;
    for (int source = 0; source < DataW; source++) begin
      unit = '0;
      unit[source] = 1'b1;
      column = serial_update('0, unit);
      for (int bit_index = 0; bit_index < StateW; bit_index++) begin
        masks[bit_index][source] = column[bit_index];
      end
    end
    return masks;
  endfunction

  localparam state_mask_t StateMask = state_masks();
  localparam data_mask_t DataMask = data_masks();

  logic [StateW-1:0] state;
  logic [StateW-1:0] seed;
  logic [StateW-1:0] next_state;

  // One parity tree per bit
  assign seed = clear ? '1 : state;

  always_comb begin
    for (int bit_index = 0; bit_index < StateW; bit_index++) begin
      next_state[bit_index] = (^(seed & StateMask[bit_index])) ^ (^(data & DataMask[bit_index]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '1;
    end else if (enable) begin
      state <= next_state;
    end else if (clear) begin
      state <= '1;
    end
  end

  assign crc = ~state;

  initial begin
    assert (DataW % ByteW == 0)
    else $fatal(1, "gld_crc32 takes whole bytes");
  end

endmodule
