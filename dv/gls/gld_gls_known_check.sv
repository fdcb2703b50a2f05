// Gate-level check: control outputs known on every edge once reset is released
module gld_gls_known_check #(
    parameter int unsigned NumChips   = 4,
    parameter int unsigned NumUplinks = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  busy,
    input logic [NumUplinks-1:0] up_valid,
    input logic                  pready,
    input logic                  pslverr,
    input logic [NumChips-1:0]   resync_req
);

  int unsigned checked_edges;
  int unsigned unknown_edges;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      checked_edges <= checked_edges + 1;
      if ($isunknown({busy, up_valid, pready, pslverr, resync_req})) begin
        unknown_edges <= unknown_edges + 1;
        $error("GLS: unknown control output after reset: busy=%b up_valid=%b pready=%b pslverr=%b resync_req=%b",
               busy, up_valid, pready, pslverr, resync_req);
      end
    end
  end

  // A run that never left reset proves nothing
  final begin
    if (checked_edges == 0) begin
      $error("GLS: reset was never released, no edge was checked");
    end else begin
      $display("GLS: control outputs checked on %0d edges after reset, %0d unknown", checked_edges,
               unknown_edges);
    end
  end

endmodule

bind tb gld_gls_known_check #(
    .NumChips  (gld_tb_pkg::NumChips),
    .NumUplinks(gld_tb_pkg::NumUplinks)
) u_known_check (
    .clk       (clk),
    .rst_n     (vif.rst_n),
    .busy      (vif.busy),
    .up_valid  (vif.up_valid),
    .pready    (vif.pready),
    .pslverr   (vif.pslverr),
    .resync_req(vif.resync_req)
);
