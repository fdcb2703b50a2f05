// Per-chip link front end
//
// The gearbox cuts blocks out of the link word stream, the lock logic finds the
// block boundary from the sync headers, and the descrambler restores the payload. Blocks
// are handed on only while locked, two cycles after the word that completes them.
module gld_link_frontend
  import gld_pkg::*;
#(
    parameter type block_t  = gld_pkg::gld_block_t,
    parameter type status_t = gld_pkg::gld_link_status_t
) (
    input  logic                clk,
    // Reset in assertion disables
    // verilator lint_off SYNCASYNCNET
    input  logic                rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                chip_reset,
    input  logic    [LinkW-1:0] link_data,
    input  logic                link_valid,
    output logic                block_valid,
    output block_t              block,
    output status_t             status
);

  logic raw_valid;
  logic [BlockW-1:0] raw_block;
  logic slip;
  logic deliver;
  logic locked;
  logic lock_lost;
  logic bit_error;
  logic [PayloadW-1:0] plain;

  gld_gearbox u_gearbox (
      .clk       (clk),
      .rst_n     (rst_n),
      .chip_reset(chip_reset),
      .link_data (link_data),
      .link_valid(link_valid),
      .slip      (slip),
      .raw_valid (raw_valid),
      .raw_block (raw_block)
  );

  gld_block_lock u_block_lock (
      .clk       (clk),
      .rst_n     (rst_n),
      .chip_reset(chip_reset),
      .raw_valid (raw_valid),
      .sync      (raw_block[SyncW-1:0]),
      .slip      (slip),
      .deliver   (deliver),
      .locked    (locked),
      .lock_lost (lock_lost),
      .bit_error (bit_error)
  );

  gld_descrambler u_descrambler (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (chip_reset),
      .enable   (raw_valid),
      .scrambled(raw_block[BlockW-1:SyncW]),
      .plain    (plain)
  );

  // Output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid <= 1'b0;
    end else begin
      block_valid <= deliver && !chip_reset;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block <= '0;
    end else if (deliver) begin
      block.control <= (raw_block[SyncW-1:0] == SyncControl);
      block.payload <= plain;
    end
  end

  always_comb begin
    status = '0;
    status.locked = locked;
    status.lock_lost = lock_lost;
    status.bit_error = bit_error;
  end

`ifndef SYNTHESIS
  block_only_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid |-> locked);

  block_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid |=> !block_valid);

  // Link word to block, through the gearbox, lock and output stages
  localparam int unsigned WordToBlock = 3;

  block_after_word_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid |-> $past(
      link_valid, WordToBlock
  ));
`endif

endmodule
