// Reset synchronizer and L1 accept input register of the top level
//
// The top level keeps its own registers here, so that it holds only wiring and the units can be
// laid out one by one with nothing left over. The L1 accept is registered in three copies and
// ignored in reset by the reset of that register. The upset flag of both is registered once.
module gld_glue
  import gld_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timing interface
    input logic             l1a_valid,
    input logic [L1IdW-1:0] l1a_id,
    input logic [BcidW-1:0] l1a_bcid,

    // Synchronized reset and registered trigger
    output logic         core_rst_n,
    output logic         trigger_valid,
    output gld_trigger_t trigger,

    // Upset report
    output logic tmr_mismatch
);

  typedef struct packed {
    logic         valid;
    gld_trigger_t trigger;
  } trigger_input_t;

  logic reset_sync_mismatch;
  logic trigger_mismatch;
  trigger_input_t trigger_input;
  trigger_input_t trigger_input_next;

  gld_reset_sync u_reset_sync (
      .clk         (clk),
      .rst_n_in    (rst_n),
      .rst_n_out   (core_rst_n),
      .tmr_mismatch(reset_sync_mismatch)
  );

  // Trigger input
  assign trigger_input_next.valid   = l1a_valid;
  assign trigger_input_next.trigger = '{l1id: l1a_id, bcid: l1a_bcid};

  gld_tmr_reg #(
      .T(trigger_input_t)
  ) u_tmr_trigger (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .load    (1'b1),
      .next    (trigger_input_next),
      .value   (trigger_input),
      .mismatch(trigger_mismatch)
  );

  assign trigger_valid = trigger_input.valid;
  assign trigger = trigger_input.trigger;

  // Upset report
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tmr_mismatch <= 1'b0;
    end else begin
      tmr_mismatch <= trigger_mismatch || reset_sync_mismatch;
    end
  end

`ifndef SYNTHESIS
  // Trigger one edge behind the port
  trigger_registered_a :
  assert property (@(posedge clk) disable iff (!core_rst_n) $past(
      core_rst_n
  ) |-> trigger_valid == $past(
      l1a_valid
  ) && (!trigger_valid || trigger == $past(
      {l1a_id, l1a_bcid}
  )));
`endif

endmodule
