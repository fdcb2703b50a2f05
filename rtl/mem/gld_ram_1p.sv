// Single-port RAM wrapper
//
// Arrays of up to 4,096 bits stay in flops. Larger arrays map to the SG13G2
// SRAM macros, and a size with no mapping stops elaboration. Write-through is
// never used, so a write leaves read_data unchanged in every mapping. A
// 2048 x 16 array packs two words into each row of a 1024 x 32 macro and
// writes its half through the bit mask.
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

  end else if (WIDTH == 16 && DEPTH == 2048) begin : gen_2048x16
    localparam int unsigned RowWidth = 2 * WIDTH;

    logic [RowWidth-1:0] row_write_data;
    logic [RowWidth-1:0] row_mask;
    logic [RowWidth-1:0] row_read_data;
    logic read_half;

    // Address bit 0 picks the half of the row
    assign row_write_data = {write_data, write_data};
    assign row_mask = address[0] ? {{WIDTH{1'b1}}, {WIDTH{1'b0}}} : {{WIDTH{1'b0}}, {WIDTH{1'b1}}};

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_half <= address[0];
      end
    end

    assign read_data = read_half ? row_read_data[RowWidth-1:WIDTH] : row_read_data[WIDTH-1:0];

    RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (enable),
        .A_WEN      (write),
        .A_REN      (!write),
        .A_ADDR     (address[$clog2(DEPTH)-1:1]),
        .A_DIN      (row_write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (row_read_data),
        .A_BM       (row_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );

  end else begin : gen_no_mapping
    $fatal(1, "gld_ram_1p: no SRAM mapping for %0d x %0d", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  address_known_a :
  assert property (@(posedge clk) enable |-> !$isunknown(address));
`endif

endmodule
