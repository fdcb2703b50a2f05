// Single-port RAM wrapper
//
// Arrays of up to 4,096 bits stay in flops. Larger arrays map to the SG13G2
// SRAM macros, and a size with no mapping stops elaboration. Write-through is
// never used, so a write leaves read_data unchanged in every mapping.
module gld_ram_1p #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 2048
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned FlopLimitBits = 4096;
  localparam int unsigned MacroWidth = 64;

  if (WIDTH * DEPTH <= FlopLimitBits) begin : gen_flops
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        storage[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= storage[address];
      end
    end

  end else if (WIDTH == 128 && DEPTH == 2048) begin : gen_2048x128
    // Two macros side by side, BIST tied off, A_DLY tied high as recommended
    for (genvar slice = 0; slice < WIDTH / MacroWidth; slice++) begin : gen_slice
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (enable),
          .A_WEN      (write),
          .A_REN      (!write),
          .A_ADDR     (address),
          .A_DIN      (write_data[slice*MacroWidth+:MacroWidth]),
          .A_DLY      (1'b1),
          .A_DOUT     (read_data[slice*MacroWidth+:MacroWidth]),
          .A_BM       ({MacroWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end

  end else begin : gen_no_mapping
    $fatal(1, "gld_ram_1p: no SRAM mapping for %0d x %0d", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  address_known_a :
  assert property (@(posedge clk) enable |-> !$isunknown(address));
`endif

endmodule
