// The event counters with their global outputs only, for the proofs of mutants in the global
// counters
module regs_counters_global
  import gld_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  gld_global_counts_t                            global_counts,
    input  logic               [1:0][2:0]                 ecc_counts,
    input  gld_uplink_counts_t [NumUplinks-1:0]           uplink_counts,
    input  logic                                          clear,
    output logic [GlobalCounters+2+3*NumUplinks-1:0][CounterW-1:0] global_value,
    output logic                                          tmr_upset
);

  // The chip counters share no state with the global ones. With their values left unread,
  // synthesis removes them, and the induction carries the global registers alone.
  logic [NumChips-1:0][ChipCounters-1:0][CounterW-1:0] chip_value;

  gld_regs_counters #(
      .EccCounters(2),
      .EccStepW   (3)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .chip_counts  ('0),
      .global_counts(global_counts),
      .ecc_counts   (ecc_counts),
      .uplink_counts(uplink_counts),
      .clear        (clear),
      .chip_value   (chip_value),
      .global_value (global_value),
      .tmr_upset    (tmr_upset)
  );

endmodule
