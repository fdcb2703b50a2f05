// Self-synchronous descrambler for x^58 + x^39 + 1, one 64-bit payload per block
module gld_descrambler
  import gld_pkg::*;
(
    input  logic                clk,
    // Reset in assertion disables
    // verilator lint_off SYNCASYNCNET
    input  logic                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                clear,
    input  logic                enable,
    input  logic [PayloadW-1:0] scrambled,
    output logic [PayloadW-1:0] plain
);

  localparam int unsigned FarTap = 58;
  localparam int unsigned NearTap = 39;
  localparam int unsigned HistoryW = FarTap;
  localparam int unsigned StreamW = HistoryW + PayloadW;

  // Received bits, oldest first
  logic [HistoryW-1:0] history;
  logic [ StreamW-1:0] stream;

  assign stream = {scrambled, history};

  always_comb begin
    for (int unsigned index = 0; index < PayloadW; index++) begin
      plain[index] = stream[HistoryW+index] ^ stream[HistoryW+index-NearTap]
          ^ stream[HistoryW+index-FarTap];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (clear) begin
      history <= '0;
    end else if (enable) begin
      history <= stream[StreamW-1-:HistoryW];
    end
  end

`ifndef SYNTHESIS
  enable_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(enable));
`endif

endmodule
