// The 2048 x 16 RAM wrapper with a stand-in of its macro, for the equivalence proofs of its
// mutants. The stand-in keeps the macro's BIST multiplexer, which takes every functional input
// from its BIST twin while A_BIST_EN is high. Behind it, a register that folds in every
// multiplexed input stands for the array, so any change at the array's inputs reaches A_DOUT.
module ram_1p_2048x16_proof (
    input  logic        clk,
    input  logic        enable,
    input  logic        write,
    input  logic [10:0] address,
    input  logic [15:0] write_data,
    output logic [15:0] read_data
);

  gld_ram_1p #(
      .WIDTH(16),
      .DEPTH(2048)
  ) u_ram (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (read_data)
  );

endmodule

module RM_IHPSG13_1P_1024x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM
);

  logic        array_clk;
  logic        array_enable;
  logic        array_write;
  logic        array_read;
  logic [ 9:0] array_address;
  logic [31:0] array_write_data;
  logic [31:0] array_bit_mask;
  logic        unused_delay;

  // BIST multiplexer
  assign array_clk = A_BIST_EN ? A_BIST_CLK : A_CLK;
  assign array_enable = A_BIST_EN ? A_BIST_MEN : A_MEN;
  assign array_write = A_BIST_EN ? A_BIST_WEN : A_WEN;
  assign array_read = A_BIST_EN ? A_BIST_REN : A_REN;
  assign array_address = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  assign array_write_data = A_BIST_EN ? A_BIST_DIN : A_DIN;
  assign array_bit_mask = A_BIST_EN ? A_BIST_BM : A_BM;
  assign unused_delay = A_DLY;

  always_ff @(posedge array_clk) begin
    A_DOUT <= {A_DOUT[30:0], A_DOUT[31]} ^ array_write_data ^ array_bit_mask ^ 32'(array_address)
        ^ {30'd0, array_write, array_read} ^ {32{array_enable}};
  end

endmodule
