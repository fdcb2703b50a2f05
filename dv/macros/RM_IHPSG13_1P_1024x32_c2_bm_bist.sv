// Simulation model of the SG13G2 1024x32 single-port SRAM macro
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

  logic unused_bist_inputs;

  // BIST port is not modeled, the core checks that BIST stays disabled
  assign unused_bist_inputs = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR,
      A_BIST_DIN, A_BIST_BM};

  gld_sram_model #(
      .WORDS(1024),
      .BITS (32),
      .PORTS(1)
  ) u_core (
      .port_clk        (A_CLK),
      .port_enable     (A_MEN),
      .port_write      (A_WEN),
      .port_read       (A_REN),
      .port_address    (A_ADDR),
      .port_write_data (A_DIN),
      .port_bit_mask   (A_BM),
      .port_delay      (A_DLY),
      .port_bist_enable(A_BIST_EN),
      .port_read_data  (A_DOUT)
  );

endmodule
