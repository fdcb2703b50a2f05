// Counters and status
//
// The event counters take the units' counts, the ECC report's corrected and uncorrectable steps
// and the units' upset flags, and CTRL.COUNTER_CLEAR clears them. The first fatal ECC error after
// a clear is kept with its array and address until the next clear. We build the STATUS,
// OCCUPANCY, ECC_ERROR_INFO and PAGES_LOST words here for the read multiplexer.
module gld_regs_status
  import gld_pkg::*;
  import gld_regs_pkg::*;
#(
    parameter type counts_t = gld_pkg::gld_chip_counts_t,
    parameter type global_counts_t = gld_pkg::gld_global_counts_t,
    parameter type ecc_report_t = gld_pkg::gld_ecc_report_t,
    parameter type uplink_counts_t = gld_pkg::gld_uplink_counts_t,
    parameter int unsigned CountSources = CounterSources,
    parameter int unsigned FullSources = CountSources
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  counts_t        [CountSources-1:0][    NumChips-1:0]               chip_counts,
    input  global_counts_t                                                    global_counts,
    input  uplink_counts_t [  NumUplinks-1:0]                                 uplink_counts,
    // The rebuild flag goes to the control registers
    // verilator lint_off UNUSEDSIGNAL
    input  ecc_report_t                                                       ecc_report,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                              tmr_mismatch_units,
    input  logic                                                              counter_clear,
    input  logic                                                              commit_pending,
    input  logic                                                              busy,
    input  logic                                                              epoch,
    input  logic           [    NumChips-1:0]                                 link_locked,
    input  gld_health_e    [    NumChips-1:0]                                 health,
    input  logic           [ EntryCountW-1:0]                                 open_entries,
    input  logic           [  PageCountW-1:0]                                 used_pages,
    output logic           [    NumChips-1:0][ChipCounters-1:0][CounterW-1:0] chip_value,
    output logic           [   AllGlobal-1:0][    CounterW-1:0]               global_value,
    output logic           [    ApbDataW-1:0]                                 status_word,
    output logic           [    ApbDataW-1:0]                                 occupancy_word,
    output logic           [    ApbDataW-1:0]                                 error_info_word,
    output logic           [    ApbDataW-1:0]                                 pages_lost_word,
    output logic                                                              mismatch
);

  localparam int unsigned EccStepW = $bits(ecc_report.corrected);

  // Fatal error record
  //
  // The report is staged for one edge like the counter steps, so a fatal error reported in the
  // cycle of a clear write meets the clear pulse in the stage and is kept.
  typedef struct packed {
    logic                                       fatal;
    logic [$bits(ecc_report.fatal_array)-1:0]   array;
    logic [$bits(ecc_report.fatal_address)-1:0] address;
  } fatal_t;

  fatal_t fatal_stage;
  fatal_t fatal_stage_next;
  fatal_t fatal_record;
  fatal_t fatal_record_next;
  logic   fatal_stage_mismatch;
  logic   fatal_record_mismatch;

  always_comb begin
    fatal_stage_next.fatal   = ecc_report.fatal;
    fatal_stage_next.array   = ecc_report.fatal_array;
    fatal_stage_next.address = ecc_report.fatal_address;
  end

  gld_tmr_reg #(
      .T(fatal_t)
  ) u_tmr_fatal_stage (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (fatal_stage_next),
      .value   (fatal_stage),
      .mismatch(fatal_stage_mismatch)
  );

  always_comb begin
    fatal_record_next = fatal_record;
    if (counter_clear) begin
      fatal_record_next = fatal_stage.fatal ? fatal_stage : '0;
    end else if (!fatal_record.fatal && fatal_stage.fatal) begin
      fatal_record_next = fatal_stage;
    end
  end

  gld_tmr_reg #(
      .T(fatal_t)
  ) u_tmr_fatal_record (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (fatal_record_next),
      .value   (fatal_record),
      .mismatch(fatal_record_mismatch)
  );

  // Counters
  logic [EccCounters-1:0][EccStepW-1:0] ecc_counts;
  global_counts_t counted;
  logic tmr_upset;

  // The units' upset flags are counted with the global counts
  always_comb begin
    counted = global_counts;
    counted.tmr_correction = tmr_mismatch_units;
  end

  assign ecc_counts[0] = ecc_report.corrected;
  assign ecc_counts[1] = ecc_report.uncorrectable;

  gld_regs_counters #(
      .counts_t       (counts_t),
      .global_counts_t(global_counts_t),
      .uplink_counts_t(uplink_counts_t),
      .CountSources   (CountSources),
      .FullSources    (FullSources),
      .EccCounters    (EccCounters),
      .EccStepW       (EccStepW)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .chip_counts  (chip_counts),
      .global_counts(counted),
      .ecc_counts   (ecc_counts),
      .uplink_counts(uplink_counts),
      .clear        (counter_clear),
      .chip_value   (chip_value),
      .global_value (global_value),
      .tmr_upset    (tmr_upset)
  );

  // Status words
  always_comb begin
    status_word = '0;
    status_word[StatusCommitPendingBit] = commit_pending;
    status_word[StatusBusyBit] = busy;
    status_word[StatusEpochBit] = epoch;
    status_word[StatusTmrUpsetBit] = tmr_upset;
    status_word[StatusEccFatalBit] = fatal_record.fatal;
    status_word[StatusGuaranteeAtRiskBit] = ecc_report.guarantee_at_risk;
    status_word[StatusLockedLsb+:NumChips] = link_locked;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      status_word[StatusHealthLsb+HealthW*chip+:HealthW] = health[chip];
    end
  end

  always_comb begin
    occupancy_word = '0;
    occupancy_word[EntryCountW-1:0] = open_entries;
    occupancy_word[OccupancyUsedPagesLsb+:PageCountW] = used_pages;
  end

  always_comb begin
    error_info_word = '0;
    error_info_word[$bits(fatal_record.address)-1:0] = fatal_record.address;
    error_info_word[ErrorInfoArrayLsb+:$bits(fatal_record.array)] = fatal_record.array;
    pages_lost_word = '0;
    pages_lost_word[PageCountW-1:0] = ecc_report.pages_lost;
  end

  assign mismatch = fatal_stage_mismatch || fatal_record_mismatch;

`ifndef SYNTHESIS
  // The first fatal error is kept until a clear
  fatal_recorded_a :
  assert property (@(posedge clk) disable iff (!rst_n) fatal_stage.fatal |=> fatal_record.fatal);

  fatal_record_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fatal_record.fatal && !counter_clear |=> $stable(
      fatal_record
  ));
`endif

endmodule
