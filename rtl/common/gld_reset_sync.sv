// Reset synchronizer, asynchronous assert and two-flop release
module gld_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic release_stage;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      release_stage <= 1'b0;
      rst_n_out <= 1'b0;
    end else begin
      release_stage <= 1'b1;
      rst_n_out <= release_stage;
    end
  end

endmodule
