// Two-entry skid buffer with registered ready and valid
//
// The output entry drives the consumer straight from its registers, and the skid entry catches
// the one word that the producer can still send on the edge after the consumer stalls. in_ready
// is the empty skid entry, so no path runs from out_ready to in_ready within a cycle. Every
// word takes one cycle from input to output. Valid bits and the control fields are protected
// registers, the payload is plain.
module gld_skid #(
    parameter type control_t = logic,
    parameter type payload_t = logic,
    parameter control_t RESET_CONTROL = control_t'(0)
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    output logic     in_ready,
    input  control_t in_control,
    input  payload_t in_payload,
    output logic     out_valid,
    input  logic     out_ready,
    output control_t out_control,
    output payload_t out_payload,
    output logic     tmr_mismatch
);

  typedef struct packed {
    logic output_valid;
    logic skid_valid;
  } valid_t;

  valid_t   valid;
  valid_t   valid_next;
  control_t skid_control;
  payload_t skid_payload;
  control_t output_control_next;
  payload_t output_payload_next;
  logic     push;
  logic     output_free;
  logic     output_load;
  logic     skid_load;
  logic     valid_mismatch;
  logic     output_mismatch;
  logic     skid_mismatch;

  assign in_ready = !valid.skid_valid;
  assign out_valid = valid.output_valid;
  assign push = in_valid && in_ready;
  assign output_free = !valid.output_valid || out_ready;

  // The output entry refills from the skid entry first
  assign output_load = output_free && (valid.skid_valid || push);
  assign skid_load = !output_free && push;
  assign output_control_next = valid.skid_valid ? skid_control : in_control;
  assign output_payload_next = valid.skid_valid ? skid_payload : in_payload;

  always_comb begin
    valid_next = valid;
    if (output_free) begin
      valid_next.output_valid = valid.skid_valid || push;
      valid_next.skid_valid   = 1'b0;
    end else if (push) begin
      valid_next.skid_valid = 1'b1;
    end
  end

  gld_tmr_reg #(
      .T(valid_t)
  ) u_tmr_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (valid_next),
      .value   (valid),
      .mismatch(valid_mismatch)
  );

  gld_tmr_reg #(
      .T          (control_t),
      .RESET_VALUE(RESET_CONTROL)
  ) u_tmr_output (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (output_load),
      .next    (output_control_next),
      .value   (out_control),
      .mismatch(output_mismatch)
  );

  gld_tmr_reg #(
      .T          (control_t),
      .RESET_VALUE(RESET_CONTROL)
  ) u_tmr_skid (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (skid_load),
      .next    (in_control),
      .value   (skid_control),
      .mismatch(skid_mismatch)
  );

  // Payload. The output entry is reset because a consumer may register it on every edge, valid
  // or not, and would otherwise hold an unknown value after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_payload <= '0;
    end else if (output_load) begin
      out_payload <= output_payload_next;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_payload <= in_payload;
    end
  end

  assign tmr_mismatch = valid_mismatch || output_mismatch || skid_mismatch;

`ifndef SYNTHESIS
  // The skid entry fills only behind a full output entry
  skid_behind_output_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid.skid_valid |-> valid.output_valid);

  out_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_control
  ) && $stable(
      out_payload
  ));

  // A word taken with the output entry stalled waits in the skid entry
  skid_catch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && out_valid && !out_ready |=> !in_ready && skid_control == $past(
      in_control
  ));

  // A word taken into an empty buffer is offered on the next edge
  one_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !out_valid |=> out_valid && out_control == $past(
      in_control
  ) && out_payload == $past(
      in_payload
  ));
`endif

endmodule
