// Simulation model of the SG13G2 256x16 two-port SRAM macro
module RM_IHPSG13_2P_256x16_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [7:0] A_ADDR,
    input  logic [15:0] A_DIN,
    input  logic        A_DLY,
    output logic [15:0] A_DOUT,
    input  logic [15:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [7:0] A_BIST_ADDR,
    input  logic [15:0] A_BIST_DIN,
    input  logic [15:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [7:0] B_ADDR,
    input  logic [15:0] B_DIN,
    input  logic        B_DLY,
    output logic [15:0] B_DOUT,
    input  logic [15:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [7:0] B_BIST_ADDR,
    input  logic [15:0] B_BIST_DIN,
    input  logic [15:0] B_BIST_BM
);

  logic unused_bist_inputs;

  // BIST ports are not modeled, the core checks that BIST stays disabled
  assign unused_bist_inputs = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR,
      A_BIST_DIN, A_BIST_BM, B_BIST_CLK, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR,
      B_BIST_DIN, B_BIST_BM};

  gld_sram_model #(
      .WORDS(256),
      .BITS (16),
      .PORTS(2)
  ) u_core (
      .port_clk        ({B_CLK, A_CLK}),
      .port_enable     ({B_MEN, A_MEN}),
      .port_write      ({B_WEN, A_WEN}),
      .port_read       ({B_REN, A_REN}),
      .port_address    ({B_ADDR, A_ADDR}),
      .port_write_data ({B_DIN, A_DIN}),
      .port_bit_mask   ({B_BM, A_BM}),
      .port_delay      ({B_DLY, A_DLY}),
      .port_bist_enable({B_BIST_EN, A_BIST_EN}),
      .port_read_data  ({B_DOUT, A_DOUT})
  );

endmodule
