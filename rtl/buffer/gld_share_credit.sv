// Share credit of one fragment writer
//
// The balance refills by the configured rate each cycle up to the configured depth, and a kept
// record costs its length. The writer registers that length and we take it from the balance on
// the next cycle, so a record is checked against the balance less the pending spend. A change
// of depth or rate makes one stale cycle, in which records wait while the excess over the depth
// is rebuilt. Every term is in sixteenths of a bit and held in protected registers.
module gld_share_credit
  import gld_pkg::*;
  import gld_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [CreditDepthW-1:0] cfg_depth,
    input logic [ CreditRateW-1:0] cfg_rate,

    // Record decision
    input  logic                         keep_record,
    input  logic        [RecordLenW-1:0] record_len,
    input  logic signed [   HitCountW:0] hit_count,
    output logic                         credit_ok,
    output logic                         credit_stale,

    // Upset report
    output logic tmr_mismatch
);

  localparam logic [CreditW-1:0] CreditTop = {1'b0, {(CreditW - 1) {1'b1}}};
  localparam int unsigned UnitsLowW = RecordLenW + 1;

  // The refill is the last balance plus one cycle's rate, before the clamp at the depth and before
  // the spend of the record kept last cycle. The excess is the refill minus the depth.
  typedef struct packed {
    logic [CreditW-1:0] credit_limit;
    logic [CreditW-1:0] credit_rate;
    logic credit_stale;
    logic [CreditW-1:0] credit_refill;
    logic [CreditW-1:0] credit_excess;
  } credit_t;

  // The balance resets above any depth
  localparam credit_t CreditReset = '{
      credit_limit: '0,
      credit_rate: '0,
      credit_stale: 1'b1,
      credit_refill: CreditTop,
      credit_excess: CreditTop
  };

  // Units of refill left after the pending spend, saturated. Past 2^UnitsLowW units the spend
  // cannot bring it below the saturation, so only the low bits are subtracted.
  function automatic logic [RecordLenW-1:0] units_after_spend(
      input logic [CreditW-CreditFracW-1:0] refill, input logic [RecordLenW-1:0] spent);
    logic [UnitsLowW:0] low;
    if (refill[CreditW-CreditFracW-1:UnitsLowW] != '0) begin
      return '1;
    end
    low = {1'b0, refill[UnitsLowW-1:0]} - {2'b0, spent};
    if (low[UnitsLowW]) begin
      return '0;
    end
    return (low[UnitsLowW-1:0] >= UnitsLowW'({RecordLenW{1'b1}})) ? '1 : low[RecordLenW-1:0];
  endfunction

  // Credit steps are carry selected: the rate and the spend reach only the low bits, and the high
  // bits move by at most one
  localparam int unsigned StepLowW = CreditRateW + 1;
  localparam int unsigned StepHighW = CreditW - StepLowW;

  // Low bits plus the rate less the spend, with the borrow and carry on top
  function automatic logic [StepLowW+1:0] step_low(input logic [StepLowW-1:0] low,
                                                   input logic [CreditRateW-1:0] rate,
                                                   input logic [RecordLenW-1:0] spent);
    return {2'b0, low} + (StepLowW + 2)'(rate) - ((StepLowW + 2)'(spent) << CreditFracW);
  endfunction

  // Credit registers
  credit_t credit;
  credit_t credit_next;
  logic [CreditW-1:0] credit_refill;
  logic [CreditW-1:0] credit_excess;
  logic [CreditW-1:0] credit_limit;
  logic [CreditW-1:0] credit_rate;
  logic [CreditW-1:0] credit_limit_next;
  logic [CreditW-1:0] credit_rate_next;
  logic credit_config_change;
  logic [RecordLenW-1:0] spend;
  logic [RecordLenW-1:0] spend_next;

  // Balance and decision
  logic [CreditW-1:0] spend_cost;
  logic [RecordLenW-1:0] limit_units;
  logic [RecordLenW-1:0] refill_units;
  logic [RecordLenW-1:0] excess_units;
  logic credit_clamp;
  logic [CreditW-1:0] credit_balance;

  // Kept apart so that synthesis does not fold the selects below back into the carry chains
  logic [CreditW-1:0] credit_full_refill;
  logic [StepLowW-1:0] limit_low_step;
  (* keep *) logic [StepHighW:0] limit_high_up;
  logic [CreditW-1:0] credit_excess_rebuilt;
  (* keep *) logic [StepHighW-1:0] refill_high_up;
  (* keep *) logic [StepHighW-1:0] refill_high_down;
  (* keep *) logic [StepHighW-1:0] excess_high_up;
  (* keep *) logic [StepHighW-1:0] excess_high_down;
  logic [StepLowW+1:0] refill_low_step;
  logic [StepLowW+1:0] excess_low_step;
  logic [CreditW-1:0] credit_refill_spent;
  logic [CreditW-1:0] credit_excess_spent;
  logic [CreditW-1:0] credit_refill_next;
  logic [CreditW-1:0] credit_excess_next;

  // Copy mismatches
  logic credit_mismatch;
  logic spend_mismatch;

  // Share credit
  // The balance is the refill less the pending spend, clamped at the depth. A record is kept if
  // it fits both, and the compares use only the low bits of each.
  assign credit_limit_next = CreditW'(cfg_depth) << CreditDepthShift;
  assign credit_rate_next = CreditW'(cfg_rate);
  assign credit_config_change = (credit_limit_next != credit_limit)
      || (credit_rate_next != credit_rate);
  assign spend_cost = CreditW'(spend) << CreditFracW;
  assign limit_units = length_units(credit_limit >> CreditFracW);
  assign refill_units = units_after_spend(credit_refill[CreditW-1:CreditFracW], spend);
  assign credit_ok = (hit_count <= hits_within(
      limit_units
  )) && (hit_count <= hits_within(
      refill_units
  ));

  // Clamp at the depth
  assign excess_units = length_units(credit_excess >> CreditFracW);
  assign credit_clamp = !credit_excess[CreditW-1] && (excess_units >= spend);
  assign credit_balance = credit_clamp ? credit_limit : credit_refill - spend_cost;

  // Register-only sums
  assign limit_low_step = {1'b0, credit_limit[StepLowW-2:0]} + StepLowW'(credit_rate);
  assign limit_high_up = credit_limit[CreditW-1:StepLowW-1] + 1'b1;
  assign credit_full_refill = {
    limit_low_step[StepLowW-1] ? limit_high_up : credit_limit[CreditW-1:StepLowW-1],
    limit_low_step[StepLowW-2:0]
  };
  assign credit_excess_rebuilt = {
    credit_refill[CreditW-1:CreditDepthShift] - credit_limit[CreditW-1:CreditDepthShift],
    credit_refill[CreditDepthShift-1:0]
  };

  assign refill_high_up = credit_refill[CreditW-1:StepLowW] + 1'b1;
  assign refill_high_down = credit_refill[CreditW-1:StepLowW] - 1'b1;
  assign excess_high_up = credit_excess[CreditW-1:StepLowW] + 1'b1;
  assign excess_high_down = credit_excess[CreditW-1:StepLowW] - 1'b1;
  assign refill_low_step = step_low(
      credit_refill[StepLowW-1:0], credit_rate[CreditRateW-1:0], spend
  );
  assign excess_low_step = step_low(
      credit_excess[StepLowW-1:0], credit_rate[CreditRateW-1:0], spend
  );

  always_comb begin
    credit_refill_spent = credit_refill;
    credit_excess_spent = credit_excess;
    credit_refill_spent[StepLowW-1:0] = refill_low_step[StepLowW-1:0];
    credit_excess_spent[StepLowW-1:0] = excess_low_step[StepLowW-1:0];
    if (refill_low_step[StepLowW+1]) begin
      credit_refill_spent[CreditW-1:StepLowW] = refill_high_down;
    end else if (refill_low_step[StepLowW]) begin
      credit_refill_spent[CreditW-1:StepLowW] = refill_high_up;
    end
    if (excess_low_step[StepLowW+1]) begin
      credit_excess_spent[CreditW-1:StepLowW] = excess_high_down;
    end else if (excess_low_step[StepLowW]) begin
      credit_excess_spent[CreditW-1:StepLowW] = excess_high_up;
    end
  end

  // A stale cycle holds the refill and the pending spend, and rebuilds the excess against the new
  // depth. The depth has no bits below CreditDepthShift.
  always_comb begin
    if (credit_stale) begin
      credit_refill_next = credit_refill;
      credit_excess_next = credit_excess_rebuilt;
    end else if (credit_clamp) begin
      credit_refill_next = credit_full_refill;
      credit_excess_next = credit_rate;
    end else begin
      credit_refill_next = credit_refill_spent;
      credit_excess_next = credit_excess_spent;
    end
  end

  // Credit register
  // After a depth or rate change the excess is rebuilt for one stale cycle while records wait.
  always_comb begin
    credit_next.credit_limit  = credit_limit_next;
    credit_next.credit_rate   = credit_rate_next;
    credit_next.credit_stale  = credit_config_change;
    credit_next.credit_refill = credit_refill_next;
    credit_next.credit_excess = credit_excess_next;
  end

  gld_tmr_reg #(
      .T(credit_t),
      .RESET_VALUE(CreditReset)
  ) u_tmr_credit (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (credit_next),
      .value   (credit),
      .mismatch(credit_mismatch)
  );

  assign credit_limit = credit.credit_limit;
  assign credit_rate = credit.credit_rate;
  assign credit_stale = credit.credit_stale;
  assign credit_refill = credit.credit_refill;
  assign credit_excess = credit.credit_excess;

  // Length of the record kept this cycle, spent from the balance on the next cycle that is not
  // stale
  assign spend_next = credit_stale ? spend : (keep_record ? record_len : '0);

  gld_tmr_reg #(
      .T(logic [RecordLenW-1:0])
  ) u_tmr_spend (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (spend_next),
      .value   (spend),
      .mismatch(spend_mismatch)
  );

  assign tmr_mismatch = credit_mismatch || spend_mismatch;

`ifndef SYNTHESIS
  // Credit terms kept ahead
  credit_ahead_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !credit_stale |-> (credit_balance <= credit_limit) && (credit_refill >= spend_cost)
      && (credit_excess == credit_refill - credit_limit));

  credit_limit_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n) credit_limit[CreditDepthShift-1:0] == '0);

  // The balance follows from the last one, the rate and the spend
  credit_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) !credit_stale && !$past(
      credit_stale
  ) && $stable(
      credit_limit
  ) && $stable(
      credit_rate
  ) |-> credit_balance == (($past(
      credit_balance
  ) + credit_rate - spend_cost > credit_limit) ? credit_limit : $past(
      credit_balance
  ) + credit_rate - spend_cost));

  // Kept records are covered by the balance
  credit_covers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep_record |-> !credit_stale && (CreditW'(record_len) << CreditFracW) <= credit_balance);

  // Hit-count compares give the length compares
  credit_compares_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_ok == ((record_len <= limit_units) && (record_len <= refill_units)));
`endif

endmodule
