// Configuration shadow, epoch banks and commit
//
// Configuration writes land in a protected shadow, and a commit copies the shadow into cfg_now
// and into the bank of the epoch that is not running. Every register word gets its written value
// and legality check without the address, which then only picks one. The commit stays pending
// until the event core has switched epochs and the old epoch has left the table and the uplink
// schedulers.
module gld_regs_config
  import gld_pkg::*;
  import gld_regs_pkg::*;
#(
    parameter type cfg_t = gld_pkg::gld_cfg_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [ApbAddrW-1:0]               paddr,
    input  logic [ApbDataW-1:0]               pwdata,
    input  logic [ApbDataW-1:0]               strobe_mask,
    input  logic [ApbDataW-1:0]               written_word,
    input  logic                              is_cfg,
    input  logic                              write_ok,
    input  logic                              commit,
    input  logic                              refused,
    input  logic                              epoch,
    input  logic                              old_epoch_open,
    input  logic [         1:0]               sched_epoch_busy,
    output logic [CfgWords-1:0][ApbDataW-1:0] cfg_words,
    output logic [CfgWords-1:0]               cfg_selected,
    output logic [ApbDataW-1:0]               addressed_word,
    output logic                              illegal,
    output cfg_t [         1:0]               cfg_epoch,
    output cfg_t                              cfg_now,
    output logic                              commit_pending,
    output logic                              mismatch
);

  localparam int unsigned CfgW = $bits(cfg_t);

  // Configuration register layouts
  function automatic logic [ApbDataW-1:0] cfg_word(input cfg_t cfg,
                                                   input logic [ApbAddrW-1:0] address);
    logic [ApbDataW-1:0] word;
    word = '0;
    case (address)
      AddrTimeout: word[$bits(cfg.timeout)-1:0] = cfg.timeout;
      AddrFilter: begin
        word[$bits(cfg.tot_threshold)-1:0] = cfg.tot_threshold;
        word[FilterRegionCapLsb+:$bits(cfg.region_cap)] = cfg.region_cap;
      end
      AddrQuota: begin
        word[$bits(cfg.guarantee_pages)-1:0] = cfg.guarantee_pages;
        word[QuotaPoolAlphaLsb+:$bits(cfg.pool_alpha_log2)] = cfg.pool_alpha_log2;
      end
      AddrCredit: begin
        word[$bits(cfg.credit_rate)-1:0] = cfg.credit_rate;
        word[CreditDepthLsb+:$bits(cfg.credit_depth)] = cfg.credit_depth;
      end
      AddrBusyPages: begin
        word[$bits(cfg.busy_pages_high)-1:0] = cfg.busy_pages_high;
        word[BusyPagesLowLsb+:$bits(cfg.busy_pages_low)] = cfg.busy_pages_low;
      end
      AddrBusyEntries: begin
        word[$bits(cfg.busy_entries_high)-1:0] = cfg.busy_entries_high;
        word[BusyEntriesLowLsb+:$bits(cfg.busy_entries_low)] = cfg.busy_entries_low;
      end
      AddrStatusPeriod: word[$bits(cfg.status_period)-1:0] = cfg.status_period;
      AddrHealth: begin
        word[$bits(cfg.health_window)-1:0] = cfg.health_window;
        word[HealthErrorsLsb+:$bits(cfg.health_errors)] = cfg.health_errors;
      end
      AddrLockLossLimit: word[$bits(cfg.lock_loss_limit)-1:0] = cfg.lock_loss_limit;
      AddrUplinkMap: word[$bits(cfg.uplink_map)-1:0] = cfg.uplink_map;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic cfg_t cfg_written(input cfg_t cfg, input logic [ApbAddrW-1:0] address,
                                       input logic [ApbDataW-1:0] word);
    cfg_t result;
    result = cfg;
    case (address)
      AddrTimeout: result.timeout = word[$bits(cfg.timeout)-1:0];
      AddrFilter: begin
        result.tot_threshold = word[$bits(cfg.tot_threshold)-1:0];
        result.region_cap = word[FilterRegionCapLsb+:$bits(cfg.region_cap)];
      end
      AddrQuota: begin
        result.guarantee_pages = word[$bits(cfg.guarantee_pages)-1:0];
        result.pool_alpha_log2 = word[QuotaPoolAlphaLsb+:$bits(cfg.pool_alpha_log2)];
      end
      AddrCredit: begin
        result.credit_rate  = word[$bits(cfg.credit_rate)-1:0];
        result.credit_depth = word[CreditDepthLsb+:$bits(cfg.credit_depth)];
      end
      AddrBusyPages: begin
        result.busy_pages_high = word[$bits(cfg.busy_pages_high)-1:0];
        result.busy_pages_low  = word[BusyPagesLowLsb+:$bits(cfg.busy_pages_low)];
      end
      AddrBusyEntries: begin
        result.busy_entries_high = word[$bits(cfg.busy_entries_high)-1:0];
        result.busy_entries_low  = word[BusyEntriesLowLsb+:$bits(cfg.busy_entries_low)];
      end
      AddrStatusPeriod: result.status_period = word[$bits(cfg.status_period)-1:0];
      AddrHealth: begin
        result.health_window = word[$bits(cfg.health_window)-1:0];
        result.health_errors = word[HealthErrorsLsb+:$bits(cfg.health_errors)];
      end
      AddrLockLossLimit: result.lock_loss_limit = word[$bits(cfg.lock_loss_limit)-1:0];
      AddrUplinkMap: result.uplink_map = word[$bits(cfg.uplink_map)-1:0];
      default: result = cfg;
    endcase
    return result;
  endfunction

  // Checking the whole candidate is enough because the shadow stays legal
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic cfg_legal(input cfg_t cfg);
    return (cfg.timeout != '0) && (cfg.guarantee_pages <= PageW'(MaxGuarantee))
        && (cfg.pool_alpha_log2 != IllegalPoolAlpha) && (cfg.busy_pages_low <= cfg.busy_pages_high)
        && (cfg.busy_entries_low <= cfg.busy_entries_high);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  cfg_t                          shadow;
  cfg_t                          candidate;
  logic [    CfgW-1:0]           candidate_bits;
  logic [CfgWords-1:0][CfgW-1:0] cfg_candidates;
  logic [CfgWords-1:0]           cfg_refused;
  logic                          commit_epoch;
  logic                          drained;
  logic                          drained_last;

  assign addressed_word = cfg_word(shadow, paddr);

  // Configuration write. Every register gets its written value and legality check without the
  // address, which then only picks one. This keeps the decode, the read of the old word and the
  // legality compares from following each other between paddr and the shadow.
  for (genvar word = 0; word < CfgWords; word++) begin : gen_cfg_write
    localparam logic [ApbAddrW-1:0] Address = AddrTimeout + (ApbAddrW'(word) << WordLsb);

    logic [ApbDataW-1:0] merged;

    assign cfg_words[word] = cfg_word(shadow, Address);
    assign merged = (cfg_words[word] & ~strobe_mask) | (pwdata & strobe_mask);
    assign cfg_candidates[word] = cfg_written(shadow, Address, merged);
    assign cfg_selected[word] = paddr == Address;
    assign cfg_refused[word] = !cfg_legal(cfg_candidates[word]);
  end

  always_comb begin
    candidate_bits = '0;
    for (int unsigned word = 0; word < CfgWords; word++) begin
      candidate_bits = candidate_bits | (cfg_candidates[word] & {CfgW{cfg_selected[word]}});
    end
  end

  assign candidate = cfg_t'(candidate_bits);

  assign illegal   = |(cfg_selected & cfg_refused);

  // Shadow, banks and the commit
  logic       shadow_mismatch;
  logic       now_mismatch;
  logic [1:0] bank_mismatch;

  gld_tmr_reg #(
      .T          (cfg_t),
      .RESET_VALUE(cfg_t'(CfgReset))
  ) u_tmr_shadow (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (write_ok && is_cfg),
      .next    (candidate),
      .value   (shadow),
      .mismatch(shadow_mismatch)
  );

  gld_tmr_reg #(
      .T          (cfg_t),
      .RESET_VALUE(cfg_t'(CfgReset))
  ) u_tmr_cfg_now (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (commit),
      .next    (shadow),
      .value   (cfg_now),
      .mismatch(now_mismatch)
  );

  // The commit fills the bank of the epoch that is not running
  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    gld_tmr_reg #(
        .T          (cfg_t),
        .RESET_VALUE(cfg_t'(CfgReset))
    ) u_tmr_cfg_epoch (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (commit && (epoch != 1'(bank))),
        .next    (shadow),
        .value   (cfg_epoch[bank]),
        .mismatch(bank_mismatch[bank])
    );
  end

  // We wait two drained cycles because an event moving from the table to the scheduler can be
  // missing from both busy signals for one cycle.
  assign drained = commit_pending && (epoch != commit_epoch) && !old_epoch_open
      && !sched_epoch_busy[commit_epoch];

  typedef struct packed {
    logic pending;
    logic epoch;
    logic drained_last;
  } commit_state_t;

  commit_state_t commit_state;
  commit_state_t commit_state_next;
  logic          commit_mismatch;

  always_comb begin
    commit_state_next = commit_state;
    commit_state_next.drained_last = drained;
    if (commit) begin
      commit_state_next.pending = 1'b1;
      commit_state_next.epoch   = epoch;
    end else if (drained && drained_last) begin
      commit_state_next.pending = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(commit_state_t)
  ) u_tmr_commit (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (commit_state_next),
      .value   (commit_state),
      .mismatch(commit_mismatch)
  );

  assign commit_pending = commit_state.pending;
  assign commit_epoch = commit_state.epoch;
  assign drained_last = commit_state.drained_last;

  assign mismatch = shadow_mismatch || now_mismatch || (bank_mismatch != '0) || commit_mismatch;

`ifndef SYNTHESIS
  // A refused access changes no register
  error_changes_nothing_a :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> $stable(
      {shadow, cfg_now, cfg_epoch}
  ));

  // Outside a commit the epoch in use runs on cfg_now
  idle_bank_matches_now_a :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_pending |-> cfg_epoch[epoch] == cfg_now);

  // The per-register write agrees with the write through the address
  cfg_select_a :
  assert property (@(posedge clk) disable iff (!rst_n) is_cfg == (cfg_selected != '0));

  cfg_t cfg_by_address;

  assign cfg_by_address = cfg_written(shadow, paddr, written_word);

  cfg_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) is_cfg |-> candidate == cfg_by_address);

  cfg_illegal_a :
  assert property (@(posedge clk) disable iff (!rst_n) illegal == (is_cfg && !cfg_legal(
      cfg_by_address
  )));

  shadow_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_legal(shadow) && cfg_legal(cfg_now));

  // The event core switches epochs only to take a commit
  epoch_stable_without_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_pending |=> $stable(epoch));
`endif

endmodule
