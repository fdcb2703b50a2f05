// Per-chip link front end
//
// The gearbox cuts blocks out of the link word stream, the lock logic finds the
// block boundary from the sync headers, and the descrambler restores the payload. Blocks
// are handed on only while locked, two cycles after the word that completes them. Control state
// is held in protected registers.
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
    output status_t             status,

    // Upset report
    output logic tmr_mismatch
);

  logic raw_valid;
  logic [BlockW-1:0] raw_block;
  logic slip;
  logic deliver;
  logic locked;
  logic lock_lost;
  logic bit_error;
  logic [PayloadW-1:0] plain;
  logic gearbox_mismatch;
  logic lock_mismatch;
  logic block_mismatch;

  typedef struct packed {
    logic valid;
    logic control;
  } block_control_t;

  block_control_t block_control;
  block_control_t block_control_next;
  logic [PayloadW-1:0] block_payload;

  gld_gearbox u_gearbox (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip_reset  (chip_reset),
      .link_data   (link_data),
      .link_valid  (link_valid),
      .slip        (slip),
      .raw_valid   (raw_valid),
      .raw_block   (raw_block),
      .tmr_mismatch(gearbox_mismatch)
  );

  gld_block_lock u_block_lock (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip_reset  (chip_reset),
      .raw_valid   (raw_valid),
      .sync        (raw_block[SyncW-1:0]),
      .slip        (slip),
      .deliver     (deliver),
      .locked      (locked),
      .lock_lost   (lock_lost),
      .bit_error   (bit_error),
      .tmr_mismatch(lock_mismatch)
  );

  gld_descrambler u_descrambler (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (chip_reset),
      .enable   (raw_valid),
      .scrambled(raw_block[BlockW-1:SyncW]),
      .plain    (plain)
  );

  // Output stage, the payload unprotected
  always_comb begin
    block_control_next = block_control;
    block_control_next.valid = deliver && !chip_reset;
    if (deliver) begin
      block_control_next.control = (raw_block[SyncW-1:0] == SyncControl);
    end
  end

  gld_tmr_reg #(
      .T(block_control_t)
  ) u_tmr_block (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (block_control_next),
      .value   (block_control),
      .mismatch(block_mismatch)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_payload <= '0;
    end else if (deliver) begin
      block_payload <= plain;
    end
  end

  assign block_valid = block_control.valid;

  always_comb begin
    block = '0;
    block.control = block_control.control;
    block.payload = block_payload;
  end

  always_comb begin
    status = '0;
    status.locked = locked;
    status.lock_lost = lock_lost;
    status.bit_error = bit_error;
  end

  // Upset report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_mismatch <= 1'b0;
    end else begin
      tmr_mismatch <= gearbox_mismatch || lock_mismatch || block_mismatch;
    end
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
