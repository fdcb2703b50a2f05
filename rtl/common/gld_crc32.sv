// Running zlib CRC-32 over DataW bits per cycle, byte 0 in data[7:0]
module gld_crc32 #(
  parameter int unsigned DataW = 32
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             clear,
  input  logic             enable,
  input  logic [DataW-1:0] data,
  output logic [31:0]      crc
);

  localparam logic [31:0] Polynomial = 32'hEDB88320;

  logic [31:0] state;
  logic [31:0] next_state;

  // Reflected update, one bit at a time in arrival order
  always_comb begin
    next_state = clear ? 32'hFFFFFFFF : state;
    for (int bit_index = 0; bit_index < DataW; bit_index++) begin
      if (next_state[0] ^ data[bit_index]) begin
        next_state = (next_state >> 1) ^ Polynomial;
      end else begin
        next_state = next_state >> 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= 32'hFFFFFFFF;
    end else if (enable) begin
      state <= next_state;
    end else if (clear) begin
      state <= 32'hFFFFFFFF;
    end
  end

  assign crc = ~state;

  initial begin
    assert (DataW % 8 == 0)
    else $fatal(1, "gld_crc32 takes whole bytes");
  end

endmodule
