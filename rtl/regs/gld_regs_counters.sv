// Per-chip and global event counters
//
// Each unit reports its increments every cycle. We sum them into a registered step and add the
// step on the next edge, and a clear drops the increments reported in the cycle of the clear
// write. The global counters are kept in register order, the two ECC counters among them
// stepping by more than one, and each uplink's sent, word and discard pulses step counters of
// their own. A counter is kept as a low part that takes the step, its carry out, and a high part
// that takes that carry one edge later, and the value read is the high part plus the carry. The
// upset flag is a global count like the others, and tmr_upset is set with each of its counts
// until the next clear.
module gld_regs_counters
  import gld_pkg::*;
#(
    parameter type counts_t = gld_pkg::gld_chip_counts_t,
    parameter type global_counts_t = gld_pkg::gld_global_counts_t,
    parameter type uplink_counts_t = gld_pkg::gld_uplink_counts_t,
    parameter int unsigned CountSources = CounterSources,
    parameter int unsigned FullSources = CountSources,
    parameter int unsigned EccCounters = 2,
    parameter int unsigned EccStepW = 3
) (
    input logic clk,
    input logic rst_n,
    input counts_t [CountSources-1:0][NumChips-1:0] chip_counts,
    input global_counts_t global_counts,
    input logic [EccCounters-1:0][EccStepW-1:0] ecc_counts,
    input uplink_counts_t [NumUplinks-1:0] uplink_counts,
    input logic clear,
    output logic [NumChips-1:0][ChipCounters-1:0][CounterW-1:0] chip_value,
    output logic [GlobalCounters+EccCounters+3*NumUplinks-1:0][CounterW-1:0] global_value,
    output logic tmr_upset
);

  localparam int unsigned SourceW = $clog2(CountSources);
  localparam int unsigned StepW = TrailerCountW + SourceW;
  localparam int unsigned LowW = StepW + 1;
  localparam int unsigned HighW = CounterW - LowW;
  localparam int unsigned AllGlobal = GlobalCounters + EccCounters + 3 * NumUplinks;

  // Global counter index, four times the index above 0x080 on the bus. EVENTS_SENT and
  // UPLINK_WORDS of uplink 0 keep the addresses of the single counters of one uplink.
  localparam int unsigned TriggersAccepted = 0;
  localparam int unsigned TriggersRejected = 1;
  localparam int unsigned EventsSentFirst = 2;
  localparam int unsigned UplinkWordsFirst = 3;
  localparam int unsigned BusyCycles = 4;
  localparam int unsigned MonitorPackets = 5;
  localparam int unsigned TmrCorrections = 6;
  localparam int unsigned EccFirst = 7;
  localparam int unsigned OtherUplinks = EccFirst + EccCounters;
  localparam int unsigned EventsDiscardedFirst = OtherUplinks + 2 * (NumUplinks - 1);

  if ($bits(global_counts_t) != 5) begin : g_layout_check
    $fatal(1, "gld_regs_counters: the register order holds five global counts");
  end

  typedef logic [ChipCounters-1:0][TrailerCountW-1:0] chip_steps_t;

  // One step per counter from one source
  function automatic chip_steps_t source_steps(input counts_t counts);
    chip_steps_t steps;
    steps = '0;
    steps[CntLockLosses] = TrailerCountW'(counts.lock_loss);
    steps[CntBitErrors] = TrailerCountW'(counts.bit_error);
    steps[CntCrcErrors] = TrailerCountW'(counts.crc_error);
    steps[CntRegionsReceived] = TrailerCountW'(counts.region_received);
    steps[CntRegionsMasked] = TrailerCountW'(counts.regions_masked);
    steps[CntRegionsTruncated] = counts.regions_truncated;
    steps[CntRegionsDropped] = counts.regions_dropped;
    steps[CntFragmentsLate] = TrailerCountW'(counts.fragment_late);
    steps[CntFragmentsDuplicate] = TrailerCountW'(counts.fragment_duplicate);
    steps[CntFragmentsUnmatched] = TrailerCountW'(counts.fragment_unmatched);
    steps[CntFragmentsDesync] = TrailerCountW'(counts.fragment_desync);
    steps[CntFragmentsQuarantined] = TrailerCountW'(counts.fragment_quarantined);
    steps[CntFragmentsTruncated] = TrailerCountW'(counts.fragment_truncated);
    steps[CntFragmentsLost] = TrailerCountW'(counts.fragment_lost);
    steps[CntDataOutside] = TrailerCountW'(counts.data_outside);
    steps[CntTimeouts] = TrailerCountW'(counts.timeout);
    steps[CntQuarantines] = TrailerCountW'(counts.quarantine);
    steps[CntReadbackOverflows] = TrailerCountW'(counts.readback_overflow);
    steps[CntFragmentsCorrupted] = TrailerCountW'(counts.fragment_corrupted);
    return steps;
  endfunction

  // Steps summed over the sources. A source from FullSources on carries only corrupted-fragment
  // marks, and leaving its other fields out of the sums keeps the adders as deep as with
  // FullSources sources.
  logic [NumChips-1:0][ChipCounters-1:0][StepW-1:0] chip_step_sum;
  logic [NumChips-1:0][ChipCounters-1:0][StepW-1:0] chip_step;
  logic [AllGlobal-1:0][EccStepW-1:0] global_step;

  always_comb begin
    chip_steps_t steps;
    chip_step_sum = '0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      for (int unsigned source = 0; source < CountSources; source++) begin
        steps = source_steps(chip_counts[source][chip]);
        for (int unsigned counter = 0; counter < ChipCounters; counter++) begin
          if (source < FullSources || counter == int'(CntFragmentsCorrupted)) begin
            chip_step_sum[chip][counter] += StepW'(steps[counter]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_step   <= '0;
      global_step <= '0;
    end else begin
      chip_step <= chip_step_sum;
      global_step[TriggersAccepted] <= EccStepW'(global_counts.trigger_accepted);
      global_step[TriggersRejected] <= EccStepW'(global_counts.trigger_rejected);
      global_step[EventsSentFirst] <= EccStepW'(uplink_counts[0].event_sent);
      global_step[UplinkWordsFirst] <= EccStepW'(uplink_counts[0].uplink_word);
      global_step[BusyCycles] <= EccStepW'(global_counts.busy_cycle);
      global_step[MonitorPackets] <= EccStepW'(global_counts.monitor_packet);
      global_step[TmrCorrections] <= EccStepW'(global_counts.tmr_correction);
      for (int unsigned counter = 0; counter < EccCounters; counter++) begin
        global_step[EccFirst+counter] <= ecc_counts[counter];
      end
      for (int unsigned uplink = 1; uplink < NumUplinks; uplink++) begin
        global_step[OtherUplinks+2*(uplink-1)]   <= EccStepW'(uplink_counts[uplink].event_sent);
        global_step[OtherUplinks+2*(uplink-1)+1] <= EccStepW'(uplink_counts[uplink].uplink_word);
      end
      for (int unsigned uplink = 0; uplink < NumUplinks; uplink++) begin
        global_step[EventsDiscardedFirst+uplink] <= EccStepW'(uplink_counts[uplink].event_discarded);
      end
    end
  end

  // Counters
  //
  // The high part takes the carry of the low sum on the edge after it, so no carry crosses from
  // the step to the top bit in one cycle. Adding the held carry back for the read costs a short
  // increment of registers.
  logic [NumChips-1:0][ChipCounters-1:0][LowW-1:0] chip_low;
  logic [NumChips-1:0][ChipCounters-1:0][HighW-1:0] chip_high;
  logic [NumChips-1:0][ChipCounters-1:0] chip_carry;
  logic [AllGlobal-1:0][LowW-1:0] global_low;
  logic [AllGlobal-1:0][HighW-1:0] global_high;
  logic [AllGlobal-1:0] global_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_low     <= '0;
      chip_high    <= '0;
      chip_carry   <= '0;
      global_low   <= '0;
      global_high  <= '0;
      global_carry <= '0;
    end else if (clear) begin
      chip_low     <= '0;
      chip_high    <= '0;
      chip_carry   <= '0;
      global_low   <= '0;
      global_high  <= '0;
      global_carry <= '0;
    end else begin
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        for (int unsigned counter = 0; counter < ChipCounters; counter++) begin
          {chip_carry[chip][counter], chip_low[chip][counter]} <=
              {1'b0, chip_low[chip][counter]} + (LowW + 1)'(chip_step[chip][counter]);
          chip_high[chip][counter] <= chip_high[chip][counter] + HighW'(chip_carry[chip][counter]);
        end
      end
      for (int unsigned counter = 0; counter < AllGlobal; counter++) begin
        {global_carry[counter], global_low[counter]} <=
            {1'b0, global_low[counter]} + (LowW + 1)'(global_step[counter]);
        global_high[counter] <= global_high[counter] + HighW'(global_carry[counter]);
      end
    end
  end

  always_comb begin
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      for (int unsigned counter = 0; counter < ChipCounters; counter++) begin
        chip_value[chip][counter] = {
          chip_high[chip][counter] + HighW'(chip_carry[chip][counter]), chip_low[chip][counter]
        };
      end
    end
    for (int unsigned counter = 0; counter < AllGlobal; counter++) begin
      global_value[counter] = {
        global_high[counter] + HighW'(global_carry[counter]), global_low[counter]
      };
    end
  end

  // Sticky upset flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_upset <= 1'b0;
    end else if (clear) begin
      tmr_upset <= 1'b0;
    end else if (global_step[TmrCorrections] != '0) begin
      tmr_upset <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Model counters with a plain add, which also checks the held carry
  for (genvar chip = 0; chip < NumChips; chip++) begin : g_chip_check
    for (genvar counter = 0; counter < ChipCounters; counter++) begin : g_counter_check
      logic [CounterW-1:0] model_value;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          model_value <= '0;
        end else if (clear) begin
          model_value <= '0;
        end else begin
          model_value <= model_value + CounterW'(chip_step[chip][counter]);
        end
      end

      chip_counter_matches_model_a :
      assert property (@(posedge clk) disable iff (!rst_n) chip_value[chip][counter] == model_value);
    end
  end

  for (genvar counter = 0; counter < AllGlobal; counter++) begin : g_global_check
    logic [CounterW-1:0] model_value;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_value <= '0;
      end else if (clear) begin
        model_value <= '0;
      end else begin
        model_value <= model_value + CounterW'(global_step[counter]);
      end
    end

    global_counter_matches_model_a :
    assert property (@(posedge clk) disable iff (!rst_n) global_value[counter] == model_value);
  end

  tmr_upset_with_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (global_step[TmrCorrections] != '0) && !clear |=> tmr_upset);
`endif

endmodule
