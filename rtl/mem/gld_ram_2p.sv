// Two-port RAM wrapper, one write port and one read port
//
// Arrays of up to 4,096 bits stay in flops. Larger arrays map to the SG13G2
// two-port macros, port A writing and port B reading, with the width padded
// up to the macro's. A depth of 256 takes 256 x 32 slices side by side and a
// 256 x 16 slice for a remainder of up to 16 bits. The macros do not resolve
// a read and a write of one address in the same cycle, so users must never
// issue that and bypass instead.
module gld_ram_2p #(
    parameter int unsigned WIDTH = 9,
    parameter int unsigned DEPTH = 512
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned FlopLimitBits = 4096;
  localparam int unsigned WideSliceWidth = 32;
  localparam int unsigned NarrowSliceWidth = 16;

  if (WIDTH * DEPTH <= FlopLimitBits) begin : gen_flops
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        storage[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= storage[read_address];
      end
    end

  end else if (DEPTH == 512 && WIDTH <= NarrowSliceWidth) begin : gen_512x16
    logic [NarrowSliceWidth-1:0] padded_write_data;
    logic [NarrowSliceWidth-1:0] padded_read_data;
    logic [NarrowSliceWidth-WIDTH:0] unused_read_bits;
    logic [NarrowSliceWidth-1:0] unused_write_port_data;

    always_comb begin
      padded_write_data = '0;
      padded_write_data[WIDTH-1:0] = write_data;
    end
    assign read_data = padded_read_data[WIDTH-1:0];
    assign unused_read_bits = {padded_read_data[NarrowSliceWidth-1:WIDTH-1]};

    // Port A writes, port B reads, BIST tied off, _DLY tied high as mandated
    RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
        .A_CLK      (clk),
        .A_MEN      (write_enable),
        .A_WEN      (write_enable),
        .A_REN      (1'b0),
        .A_ADDR     (write_address),
        .A_DIN      (padded_write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (unused_write_port_data),
        .A_BM       ({16{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk),
        .B_MEN      (read_enable),
        .B_WEN      (1'b0),
        .B_REN      (read_enable),
        .B_ADDR     (read_address),
        .B_DIN      ('0),
        .B_DLY      (1'b1),
        .B_DOUT     (padded_read_data),
        .B_BM       ('0),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );

  end else if (DEPTH == 256) begin : gen_256xwide
    // A remainder of up to 16 bits takes a narrow slice, a larger one another wide slice
    localparam int unsigned NarrowSlices =
        ((WIDTH % WideSliceWidth) != 0 && (WIDTH % WideSliceWidth) <= NarrowSliceWidth) ? 1 : 0;
    localparam int unsigned WideSlices =
        (WIDTH - NarrowSlices * NarrowSliceWidth + WideSliceWidth - 1) / WideSliceWidth;
    localparam int unsigned WideBits = WideSlices * WideSliceWidth;
    localparam int unsigned PaddedWidth = WideBits + NarrowSlices * NarrowSliceWidth;

    logic [PaddedWidth-1:0] padded_write_data;
    logic [PaddedWidth-1:0] padded_read_data;

    always_comb begin
      padded_write_data = '0;
      padded_write_data[WIDTH-1:0] = write_data;
    end
    assign read_data = padded_read_data[WIDTH-1:0];

    if (PaddedWidth > WIDTH) begin : gen_padding
      logic [PaddedWidth-WIDTH-1:0] unused_read_bits;

      assign unused_read_bits = padded_read_data[PaddedWidth-1:WIDTH];
    end

    // Port A writes, port B reads, BIST tied off, _DLY tied high as mandated
    for (genvar slice = 0; slice < WideSlices; slice++) begin : gen_slice
      logic [WideSliceWidth-1:0] unused_write_port_data;

      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_enable),
          .A_WEN      (write_enable),
          .A_REN      (1'b0),
          .A_ADDR     (write_address),
          .A_DIN      (padded_write_data[slice*WideSliceWidth+:WideSliceWidth]),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_write_port_data),
          .A_BM       ({WideSliceWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_enable),
          .B_WEN      (1'b0),
          .B_REN      (read_enable),
          .B_ADDR     (read_address),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (padded_read_data[slice*WideSliceWidth+:WideSliceWidth]),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end

    if (NarrowSlices != 0) begin : gen_narrow
      logic [NarrowSliceWidth-1:0] unused_write_port_data;

      RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (write_enable),
          .A_WEN      (write_enable),
          .A_REN      (1'b0),
          .A_ADDR     (write_address),
          .A_DIN      (padded_write_data[PaddedWidth-1:WideBits]),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_write_port_data),
          .A_BM       ({NarrowSliceWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk),
          .B_MEN      (read_enable),
          .B_WEN      (1'b0),
          .B_REN      (read_enable),
          .B_ADDR     (read_address),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (padded_read_data[PaddedWidth-1:WideBits]),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end

  end else begin : gen_no_mapping
    $fatal(1, "gld_ram_2p: no SRAM mapping for %0d x %0d", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  write_address_known_a :
  assert property (@(posedge clk) write_enable |-> !$isunknown(write_address));

  read_address_known_a :
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_address));

  no_collision_a :
  assert property (@(posedge clk)
      (write_enable && read_enable) |-> (read_address != write_address));
`endif

endmodule
