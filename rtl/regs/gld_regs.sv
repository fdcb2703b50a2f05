// Registers and counters
//
// An APB4 slave with no wait state. Configuration writes land in a shadow that a commit copies
// into the idle epoch bank, and CAM writes are staged until the same commit. The commit stays
// pending until the event core has switched epochs and the old epoch has left the table and the
// uplink schedulers. CTRL and UPLINK_CTRL act on the edge after their write. Reads go through
// one-hot selects decoded in the setup phase. Control state is held in protected registers.
module gld_regs
  import gld_pkg::*;
#(
    parameter type cfg_t = gld_pkg::gld_cfg_t,
    parameter type counts_t = gld_pkg::gld_chip_counts_t,
    parameter type global_counts_t = gld_pkg::gld_global_counts_t,
    parameter type cam_entry_t = gld_pkg::gld_cam_entry_t,
    parameter type cam_load_t = gld_pkg::gld_cam_load_t,
    parameter type ecc_inject_t = gld_pkg::gld_ecc_inject_t,
    parameter type ecc_report_t = gld_pkg::gld_ecc_report_t,
    parameter type uplink_ctrl_t = gld_pkg::gld_uplink_ctrl_t,
    parameter type uplink_counts_t = gld_pkg::gld_uplink_counts_t,
    parameter int unsigned CountSources = CounterSources,
    parameter int unsigned FullSources = CountSources
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            psel,
    input  logic                                            penable,
    input  logic                                            pwrite,
    input  logic           [    ApbAddrW-1:0]               paddr,
    input  logic           [    ApbDataW-1:0]               pwdata,
    input  logic           [  ApbStrobeW-1:0]               pstrb,
    output logic           [    ApbDataW-1:0]               prdata,
    output logic                                            pready,
    output logic                                            pslverr,
    output cfg_t           [             1:0]               cfg_epoch,
    output cfg_t                                            cfg_now,
    output logic                                            commit_request,
    output logic                                            commit_pending,
    output logic           [   CamIndexW-1:0]               cam_read_index,
    input  cam_entry_t     [    NumChips-1:0]               cam_read_entry,
    output logic                                            cam_load_valid,
    output cam_load_t                                       cam_load,
    input  logic                                            epoch,
    input  logic                                            old_epoch_open,
    input  logic           [             1:0]               sched_epoch_busy,
    output logic           [    NumChips-1:0]               chip_reset,
    output logic           [    NumChips-1:0]               force_quarantine,
    output logic           [    NumChips-1:0]               release_request,
    input  logic                                            busy,
    input  logic           [    NumChips-1:0]               link_locked,
    input  gld_health_e    [    NumChips-1:0]               health,
    input  logic           [ EntryCountW-1:0]               open_entries,
    input  logic           [  PageCountW-1:0]               used_pages,
    input  counts_t        [CountSources-1:0][NumChips-1:0] chip_counts,
    input  global_counts_t                                  global_counts,

    // Error correction
    output ecc_inject_t ecc_inject,
    input  logic        ecc_inject_taken,
    output logic        reclaim,
    input  ecc_report_t ecc_report,

    // Uplinks
    output uplink_ctrl_t                    uplink_ctrl,
    input  uplink_counts_t [NumUplinks-1:0] uplink_counts,

    // Upset report
    input  logic tmr_mismatch_units,
    output logic tmr_mismatch
);

  // Register map
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrOccupancy = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrTimeout = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrFilter = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrQuota = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrCredit = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrBusyPages = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrBusyEntries = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrStatusPeriod = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrHealth = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrLockLossLimit = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrUplinkMap = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrEccInject = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrEccErrorInfo = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrPagesLost = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrUplinkCtrl = 12'h04C;
  localparam logic [ApbAddrW-1:0] AddrGlobalCounters = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrChipCounters = 12'h100;
  localparam logic [ApbAddrW-1:0] AddrChipCountersEnd = 12'h300;
  localparam logic [ApbAddrW-1:0] AddrCam = 12'h400;
  localparam logic [ApbAddrW-1:0] AddrCamEnd = 12'h800;
  localparam logic [ApbDataW-1:0] BlockId = 32'h474C_4403;
  localparam int unsigned MaxGuarantee = Pages / NumChips;
  localparam logic [PoolAlphaW-1:0] IllegalPoolAlpha = PoolAlphaW'(7);

  // CTRL and UPLINK_CTRL fields
  localparam int unsigned CtrlCommit = 0;
  localparam int unsigned CtrlCounterClear = 1;
  localparam int unsigned CtrlReclaim = 4;
  localparam int unsigned CtrlChipResetLsb = 8;
  localparam int unsigned CtrlForceQuarantineLsb = 16;
  localparam int unsigned CtrlReleaseLsb = 20;
  localparam int unsigned UplinkCtrlMonitorLsb = 0;
  localparam int unsigned UplinkCtrlEnableLsb = 8;

  // STATUS and OCCUPANCY fields
  localparam int unsigned StatusCommitPendingBit = 0;
  localparam int unsigned StatusBusyBit = 1;
  localparam int unsigned StatusEpochBit = 2;
  localparam int unsigned StatusTmrUpsetBit = 3;
  localparam int unsigned StatusEccFatalBit = 4;
  localparam int unsigned StatusGuaranteeAtRiskBit = 5;
  localparam int unsigned StatusLockedLsb = 8;
  localparam int unsigned StatusHealthLsb = 16;
  localparam int unsigned HealthW = $bits(gld_health_e);
  localparam int unsigned OccupancyUsedPagesLsb = 16;

  // Configuration fields above bit 0
  localparam int unsigned FilterRegionCapLsb = 16;
  localparam int unsigned QuotaPoolAlphaLsb = 16;
  localparam int unsigned CreditDepthLsb = 16;
  localparam int unsigned BusyPagesLowLsb = 16;
  localparam int unsigned BusyEntriesLowLsb = 16;
  localparam int unsigned HealthErrorsLsb = 16;

  // ECC register fields
  localparam int unsigned InjectCheckBitW = 3;
  localparam int unsigned InjectCodewordBit = 8;
  localparam int unsigned InjectDoubleBit = 9;
  localparam int unsigned InjectArmedBit = 16;
  localparam int unsigned ErrorInfoArrayLsb = 16;

  // CAM entry fields
  localparam int unsigned CamPixelMaskLsb = 16;
  localparam int unsigned CamValidBit = ApbDataW - 1;

  // Address fields
  localparam int unsigned WordLsb = 2;
  localparam int unsigned EccCounters = 2;
  localparam int unsigned EccStepW = $bits(ecc_report.corrected);
  localparam int unsigned AllGlobal = GlobalCounters + EccCounters + 3 * NumUplinks;
  localparam int unsigned GlobalIndexW = $clog2(AllGlobal);
  localparam int unsigned GlobalBlockLsb = WordLsb + GlobalIndexW;
  localparam int unsigned CounterIndexW = $bits(gld_chip_counter_e);
  localparam int unsigned CounterChipLsb = 7;
  localparam int unsigned CamChipLsb = 8;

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

  // Access decode
  logic                     access;
  logic                     aligned;
  logic                     is_id;
  logic                     is_ctrl;
  logic                     is_status;
  logic                     is_occupancy;
  logic                     is_ecc_inject;
  logic                     is_ecc_error_info;
  logic                     is_pages_lost;
  logic                     is_uplink_ctrl;
  logic                     is_cfg;
  logic                     is_global_counter;
  logic                     is_chip_counter;
  logic                     is_cam;
  logic                     mapped;
  logic                     read_only;
  logic [        ChipW-1:0] counter_chip;
  logic [CounterIndexW-1:0] counter_index;
  logic [ GlobalIndexW-1:0] global_index;
  logic [        ChipW-1:0] cam_chip;
  logic [    CamIndexW-1:0] cam_index;
  logic [     ApbDataW-1:0] cam_word;
  logic [     ApbDataW-1:0] strobe_mask;
  logic [     ApbDataW-1:0] ctrl_word;
  logic [     ApbDataW-1:0] written_word;
  logic                     commit_bit;
  logic [     ApbDataW-1:0] current_word;
  logic                     illegal;
  logic                     staging_full;
  logic                     error;
  logic                     write_ok;

  assign pready = rst_n;
  assign access = psel && penable && rst_n;
  assign aligned = paddr[WordLsb-1:0] == '0;
  assign is_id = paddr == AddrId;
  assign is_ctrl = paddr == AddrCtrl;
  assign is_status = paddr == AddrStatus;
  assign is_occupancy = paddr == AddrOccupancy;
  assign is_ecc_inject = paddr == AddrEccInject;
  assign is_ecc_error_info = paddr == AddrEccErrorInfo;
  assign is_pages_lost = paddr == AddrPagesLost;
  assign is_uplink_ctrl = paddr == AddrUplinkCtrl;
  assign is_cfg = aligned && (paddr >= AddrTimeout) && (paddr <= AddrUplinkMap);
  assign global_index = paddr[WordLsb+:GlobalIndexW];
  assign is_global_counter = aligned
      && (paddr[ApbAddrW-1:GlobalBlockLsb] == AddrGlobalCounters[ApbAddrW-1:GlobalBlockLsb])
      && (global_index < GlobalIndexW'(AllGlobal));
  assign counter_chip = ChipW'((paddr - AddrChipCounters) >> CounterChipLsb);
  assign counter_index = paddr[WordLsb+:CounterIndexW];
  assign is_chip_counter = aligned && (paddr >= AddrChipCounters) && (paddr < AddrChipCountersEnd)
      && (counter_index < CounterIndexW'(ChipCounters));
  assign cam_chip = paddr[CamChipLsb+:ChipW];
  assign cam_index = paddr[WordLsb+:CamIndexW];
  assign is_cam = aligned && (paddr >= AddrCam) && (paddr < AddrCamEnd);
  assign mapped = is_id || is_ctrl || is_status || is_occupancy || is_cfg || is_global_counter
      || is_chip_counter || is_cam || is_ecc_inject || is_ecc_error_info || is_pages_lost
      || is_uplink_ctrl;
  assign read_only = is_id || is_status || is_occupancy || is_global_counter || is_chip_counter
      || is_ecc_error_info || is_pages_lost;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < ApbStrobeW; byte_index++) begin
      strobe_mask[byte_index*8+:8] = {8{pstrb[byte_index]}};
    end
  end

  // Configuration shadow and epochs
  localparam logic [ApbAddrW-1:0] CfgSpan = AddrUplinkMap - AddrTimeout;
  localparam int unsigned CfgWords = 32'(CfgSpan >> WordLsb) + 1;
  localparam int unsigned CfgW = $bits(cfg_t);

  cfg_t shadow;
  cfg_t candidate;
  logic [CfgW-1:0] candidate_bits;
  logic [CfgWords-1:0][CfgW-1:0] cfg_candidates;
  logic [CfgWords-1:0][ApbDataW-1:0] cfg_words;
  logic [CfgWords-1:0] cfg_selected;
  logic [CfgWords-1:0] cfg_refused;
  logic commit;
  logic commit_epoch;
  logic drained;
  logic drained_last;

  // Control bits
  logic counter_clear;
  logic [ApbDataW-1:0] inject_word;
  logic [ApbDataW-1:0] uplink_ctrl_word;

  always_comb begin
    ctrl_word = '0;
    ctrl_word[CtrlReclaim] = reclaim;
    ctrl_word[CtrlChipResetLsb+:NumChips] = chip_reset;
    ctrl_word[CtrlForceQuarantineLsb+:NumChips] = force_quarantine;
  end

  always_comb begin
    inject_word = '0;
    inject_word[InjectCheckBitW-1:0] = ecc_inject.check_bit;
    inject_word[InjectCodewordBit] = ecc_inject.codeword;
    inject_word[InjectDoubleBit] = ecc_inject.double_flip;
    inject_word[InjectArmedBit] = ecc_inject.armed;
  end

  always_comb begin
    uplink_ctrl_word = '0;
    uplink_ctrl_word[UplinkCtrlMonitorLsb+:UplinkW] = uplink_ctrl.monitor;
    uplink_ctrl_word[UplinkCtrlEnableLsb+:NumUplinks] = uplink_ctrl.enable;
  end

  always_comb begin
    if (is_ctrl) begin
      current_word = ctrl_word;
    end else if (is_ecc_inject) begin
      current_word = inject_word;
    end else if (is_uplink_ctrl) begin
      current_word = uplink_ctrl_word;
    end else if (is_cam) begin
      current_word = cam_word;
    end else begin
      current_word = cfg_word(shadow, paddr);
    end
  end

  assign written_word = (current_word & ~strobe_mask) | (pwdata & strobe_mask);

  // CTRL.COMMIT reads as zero, so the bit is taken from the write data alone and the read of the
  // old word stays off the error decode
  assign commit_bit   = is_ctrl && pwdata[CtrlCommit] && strobe_mask[CtrlCommit];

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

  assign illegal = |(cfg_selected & cfg_refused);
  assign error = !mapped || (pwrite && (read_only || illegal || (commit_bit && commit_pending)
      || (is_cam && staging_full)));
  assign write_ok = access && pwrite && !error;
  assign commit = write_ok && commit_bit;

  // Read select
  //
  // APB holds paddr from the setup phase through the access phase, so we decode it on every edge
  // into one-hot selects and read through them. This keeps the input delay of paddr and its
  // decode off prdata and off the CAM read. The selects have no reset, because an access held
  // through reset completes on the first edge after it and must find them loaded. They are not
  // protected, since they are reloaded on every edge and hold nothing beyond one transfer.
  typedef struct packed {
    logic                    id;
    logic                    ctrl;
    logic                    status;
    logic                    occupancy;
    logic                    ecc_inject;
    logic                    ecc_error_info;
    logic                    pages_lost;
    logic                    uplink_ctrl;
    logic                    cam;
    logic [CfgWords-1:0]     cfg;
    logic [AllGlobal-1:0]    global_counter;
    logic [NumChips-1:0]     counter_chip;
    logic [ChipCounters-1:0] chip_counter;
    logic [ChipW-1:0]        cam_chip;
    logic [CamIndexW-1:0]    cam_index;
  } read_select_t;

  read_select_t read_select;
  read_select_t read_select_next;

  always_comb begin
    read_select_next.id = is_id;
    read_select_next.ctrl = is_ctrl;
    read_select_next.status = is_status;
    read_select_next.occupancy = is_occupancy;
    read_select_next.ecc_inject = is_ecc_inject;
    read_select_next.ecc_error_info = is_ecc_error_info;
    read_select_next.pages_lost = is_pages_lost;
    read_select_next.uplink_ctrl = is_uplink_ctrl;
    read_select_next.cam = is_cam;
    read_select_next.cfg = cfg_selected;
    for (int unsigned counter = 0; counter < AllGlobal; counter++) begin
      read_select_next.global_counter[counter] = is_global_counter
          && (global_index == GlobalIndexW'(counter));
    end
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      read_select_next.counter_chip[chip] = is_chip_counter && (counter_chip == ChipW'(chip));
    end
    for (int unsigned counter = 0; counter < ChipCounters; counter++) begin
      read_select_next.chip_counter[counter] = counter_index == CounterIndexW'(counter);
    end
    read_select_next.cam_chip  = cam_chip;
    read_select_next.cam_index = cam_index;
  end

  always_ff @(posedge clk) begin
    read_select <= read_select_next;
  end

  // CAM staging queue
  //
  // The queue is broadcast as cam_load in the cycle after the commit and emptied on that edge.
  // No access can complete in that cycle because an APB access phase follows a setup phase.
  localparam int unsigned StagedCountW = $clog2(CamStaged + 1);
  localparam int unsigned SlotW = $clog2(CamStaged);

  typedef struct packed {
    logic                    load_valid;
    logic                    epoch;
    logic [StagedCountW-1:0] count;
  } staging_control_t;

  typedef struct packed {
    logic                 valid;
    logic [ChipW-1:0]     chip;
    logic [CamIndexW-1:0] index;
  } slot_control_t;

  cam_load_t                           staging;
  staging_control_t                    staging_control;
  staging_control_t                    staging_control_next;
  slot_control_t                       slot_control         [CamStaged];
  slot_control_t                       slot_control_next    [CamStaged];
  cam_entry_t       [   CamStaged-1:0] staged_entry;
  logic             [StagedCountW-1:0] staged_count;
  logic             [       SlotW-1:0] staged_slot;
  logic                                stage_write;
  logic                                staging_mismatch;
  logic             [   CamStaged-1:0] slot_mismatch;
  cam_entry_t                          cam_view;
  cam_entry_t                          cam_written;

  assign staged_count = staging_control.count;
  assign staging_full = staged_count == StagedCountW'(CamStaged);
  assign staged_slot = staged_count[SlotW-1:0];
  assign stage_write = !staging_control.load_valid && write_ok && is_cam;
  assign cam_read_index = read_select.cam_index;
  assign cam_load_valid = staging_control.load_valid;

  always_comb begin
    cam_view = cam_read_entry[read_select.cam_chip];
    for (int unsigned slot = 0; slot < CamStaged; slot++) begin
      if (staging.writes[slot].valid && (staging.writes[slot].chip == read_select.cam_chip)
          && (staging.writes[slot].index == read_select.cam_index)) begin
        cam_view = staging.writes[slot].entry;
      end
    end
  end

  always_comb begin
    cam_word = '0;
    cam_word[RegionAddrW-1:0] = cam_view.address;
    cam_word[CamPixelMaskLsb+:HitMapW] = cam_view.mask;
    cam_word[CamValidBit] = cam_view.valid;
  end

  always_comb begin
    cam_written = '0;
    cam_written.address = written_word[RegionAddrW-1:0];
    cam_written.mask = written_word[CamPixelMaskLsb+:HitMapW];
    cam_written.valid = written_word[CamValidBit];
  end

  // Queue control
  always_comb begin
    staging_control_next = staging_control;
    staging_control_next.load_valid = commit;
    if (commit) begin
      staging_control_next.epoch = !epoch;
    end
    if (staging_control.load_valid) begin
      staging_control_next.count = '0;
    end else if (stage_write) begin
      staging_control_next.count = staging_control.count + 1'b1;
    end
  end

  gld_tmr_reg #(
      .T(staging_control_t)
  ) u_tmr_staging (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (staging_control_next),
      .value   (staging_control),
      .mismatch(staging_mismatch)
  );

  // Slot chip, index and valid
  always_comb begin
    for (int unsigned slot = 0; slot < CamStaged; slot++) begin
      slot_control_next[slot] = slot_control[slot];
      if (staging_control.load_valid) begin
        slot_control_next[slot].valid = 1'b0;
      end else if (stage_write && (staged_slot == SlotW'(slot))) begin
        slot_control_next[slot].valid = 1'b1;
        slot_control_next[slot].chip  = cam_chip;
        slot_control_next[slot].index = cam_index;
      end
    end
  end

  for (genvar slot = 0; slot < CamStaged; slot++) begin : gen_slot
    gld_tmr_reg #(
        .T(slot_control_t)
    ) u_tmr_slot (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (slot_control_next[slot]),
        .value   (slot_control[slot]),
        .mismatch(slot_mismatch[slot])
    );
  end

  // Staged entries, payload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_entry <= '0;
    end else if (stage_write) begin
      staged_entry[staged_slot] <= cam_written;
    end
  end

  always_comb begin
    staging = '0;
    staging.epoch = staging_control.epoch;
    for (int unsigned slot = 0; slot < CamStaged; slot++) begin
      staging.writes[slot].valid = slot_control[slot].valid;
      staging.writes[slot].chip  = slot_control[slot].chip;
      staging.writes[slot].index = slot_control[slot].index;
      staging.writes[slot].entry = staged_entry[slot];
    end
  end

  assign cam_load = staging;

  // Control register and pulses
  typedef struct packed {
    logic                reclaim;
    logic [NumChips-1:0] chip_reset;
    logic [NumChips-1:0] force_quarantine;
  } ctrl_t;

  typedef struct packed {
    logic [NumChips-1:0] release_request;
    logic                counter_clear;
    logic                commit_request;
  } pulses_t;

  ctrl_t   ctrl;
  ctrl_t   ctrl_next;
  pulses_t pulses;
  pulses_t pulses_next;
  logic    ctrl_mismatch;
  logic    pulses_mismatch;

  // A rebuild clears RECLAIM, and a write on the same edge wins
  always_comb begin
    ctrl_next = ctrl;
    if (write_ok && is_ctrl) begin
      ctrl_next.reclaim = written_word[CtrlReclaim];
      ctrl_next.chip_reset = written_word[CtrlChipResetLsb+:NumChips];
      ctrl_next.force_quarantine = written_word[CtrlForceQuarantineLsb+:NumChips];
    end else if (ecc_report.rebuild) begin
      ctrl_next.reclaim = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(ctrl_t)
  ) u_tmr_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (ctrl_next),
      .value   (ctrl),
      .mismatch(ctrl_mismatch)
  );

  always_comb begin
    pulses_next.release_request = (write_ok && is_ctrl) ? written_word[CtrlReleaseLsb+:NumChips]
        : '0;
    pulses_next.counter_clear = write_ok && is_ctrl && written_word[CtrlCounterClear];
    pulses_next.commit_request = commit;
  end

  gld_tmr_reg #(
      .T(pulses_t)
  ) u_tmr_pulses (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (pulses_next),
      .value   (pulses),
      .mismatch(pulses_mismatch)
  );

  assign reclaim = ctrl.reclaim;
  assign chip_reset = ctrl.chip_reset;
  assign force_quarantine = ctrl.force_quarantine;
  assign release_request = pulses.release_request;
  assign counter_clear = pulses.counter_clear;
  assign commit_request = pulses.commit_request;

  // Uplink control, which follows no epoch
  uplink_ctrl_t uplink_ctrl_next;
  logic         uplink_ctrl_mismatch;

  always_comb begin
    uplink_ctrl_next.monitor = written_word[UplinkCtrlMonitorLsb+:UplinkW];
    uplink_ctrl_next.enable  = written_word[UplinkCtrlEnableLsb+:NumUplinks];
  end

  gld_tmr_reg #(
      .T          (uplink_ctrl_t),
      .RESET_VALUE(uplink_ctrl_t'(UplinkCtrlReset))
  ) u_tmr_uplink_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (write_ok && is_uplink_ctrl),
      .next    (uplink_ctrl_next),
      .value   (uplink_ctrl),
      .mismatch(uplink_ctrl_mismatch)
  );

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
  assign commit_epoch   = commit_state.epoch;
  assign drained_last   = commit_state.drained_last;

  // Error injection, a write wins over the buffer taking the old request
  ecc_inject_t inject_next;
  logic        inject_mismatch;

  always_comb begin
    inject_next = ecc_inject;
    if (write_ok && is_ecc_inject) begin
      inject_next.check_bit = written_word[InjectCheckBitW-1:0];
      inject_next.codeword = written_word[InjectCodewordBit];
      inject_next.double_flip = written_word[InjectDoubleBit];
      inject_next.armed = written_word[InjectArmedBit];
    end else if (ecc_inject_taken) begin
      inject_next.armed = 1'b0;
    end
  end

  gld_tmr_reg #(
      .T(ecc_inject_t)
  ) u_tmr_inject (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (inject_next),
      .value   (ecc_inject),
      .mismatch(inject_mismatch)
  );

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
  logic [NumChips-1:0][ChipCounters-1:0][CounterW-1:0] chip_value;
  logic [AllGlobal-1:0][CounterW-1:0] global_value;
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

  // Read data
  logic [ApbDataW-1:0] status_word;
  logic [ApbDataW-1:0] occupancy_word;
  logic [ApbDataW-1:0] error_info_word;
  logic [ApbDataW-1:0] pages_lost_word;
  logic [NumChips-1:0][ApbDataW-1:0] chip_word;
  logic [ApbDataW-1:0] read_word;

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

  // Counter words, the counter select shared by the chips
  always_comb begin
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      chip_word[chip] = '0;
      for (int unsigned counter = 0; counter < ChipCounters; counter++) begin
        chip_word[chip] |= {ApbDataW{read_select.chip_counter[counter]}}
            & chip_value[chip][counter];
      end
    end
  end

  always_comb begin
    read_word = ({ApbDataW{read_select.id}} & BlockId)
        | ({ApbDataW{read_select.ctrl}} & ctrl_word)
        | ({ApbDataW{read_select.status}} & status_word)
        | ({ApbDataW{read_select.occupancy}} & occupancy_word)
        | ({ApbDataW{read_select.ecc_inject}} & inject_word)
        | ({ApbDataW{read_select.ecc_error_info}} & error_info_word)
        | ({ApbDataW{read_select.pages_lost}} & pages_lost_word)
        | ({ApbDataW{read_select.uplink_ctrl}} & uplink_ctrl_word)
        | ({ApbDataW{read_select.cam}} & cam_word);
    for (int unsigned word = 0; word < CfgWords; word++) begin
      read_word |= {ApbDataW{read_select.cfg[word]}} & cfg_words[word];
    end
    for (int unsigned counter = 0; counter < AllGlobal; counter++) begin
      read_word |= {ApbDataW{read_select.global_counter[counter]}} & global_value[counter];
    end
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      read_word |= {ApbDataW{read_select.counter_chip[chip]}} & chip_word[chip];
    end
  end

  // An unmapped address selects nothing and reads zero
  assign prdata  = (access && !pwrite) ? read_word : '0;
  assign pslverr = access && error;

  // Upset report
  logic any_mismatch;

  assign any_mismatch = ctrl_mismatch || pulses_mismatch || shadow_mismatch || now_mismatch
      || (bank_mismatch != '0) || commit_mismatch || staging_mismatch || (slot_mismatch != '0)
      || inject_mismatch || fatal_stage_mismatch || fatal_record_mismatch || uplink_ctrl_mismatch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_mismatch <= 1'b0;
    end else begin
      tmr_mismatch <= any_mismatch;
    end
  end

`ifndef SYNTHESIS
  apb_enable_with_select_a :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // A refused access changes no register and starts no pulse
  error_changes_nothing_a :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |=> $stable(
      {shadow, cfg_now, cfg_epoch, chip_reset, force_quarantine, staged_count,
       ecc_inject.check_bit, ecc_inject.codeword, ecc_inject.double_flip, uplink_ctrl}
  ) && !commit_request && !counter_clear && (release_request == '0));

  // Outside a commit the epoch in use runs on cfg_now
  idle_bank_matches_now_a :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_pending |-> cfg_epoch[epoch] == cfg_now);

  commit_request_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_request |=> !commit_request);

  release_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_request != '0 |=> release_request == '0);

  commit_bit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_bit == (is_ctrl && written_word[CtrlCommit]));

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

  // A CAM write in the load cycle would be lost when the queue empties
  no_access_in_cam_load_a :
  assert property (@(posedge clk) disable iff (!rst_n) cam_load_valid |-> !access);

  staged_count_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) staged_count <= StagedCountW'(CamStaged));

  cam_load_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) cam_load_valid |=> !cam_load_valid);

  // APB holds the address from the setup phase, which the read select relies on
  apb_setup_a :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(psel) && $stable(paddr));

  // The selects read what a decode of the address reads
  logic [ApbDataW-1:0] read_by_address;

  always_comb begin
    read_by_address = '0;
    if (is_id) begin
      read_by_address = BlockId;
    end else if (is_ctrl) begin
      read_by_address = ctrl_word;
    end else if (is_status) begin
      read_by_address = status_word;
    end else if (is_occupancy) begin
      read_by_address = occupancy_word;
    end else if (is_ecc_inject) begin
      read_by_address = inject_word;
    end else if (is_ecc_error_info) begin
      read_by_address = error_info_word;
    end else if (is_pages_lost) begin
      read_by_address = pages_lost_word;
    end else if (is_uplink_ctrl) begin
      read_by_address = uplink_ctrl_word;
    end else if (is_cfg) begin
      read_by_address = cfg_word(shadow, paddr);
    end else if (is_cam) begin
      read_by_address = cam_word;
    end else if (is_global_counter) begin
      for (int unsigned counter = 0; counter < AllGlobal; counter++) begin
        if (global_index == GlobalIndexW'(counter)) begin
          read_by_address = global_value[counter];
        end
      end
    end else if (is_chip_counter) begin
      for (int unsigned counter = 0; counter < ChipCounters; counter++) begin
        if (counter_index == CounterIndexW'(counter)) begin
          read_by_address = chip_value[counter_chip][counter];
        end
      end
    end
  end

  read_select_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pwrite |-> prdata == read_by_address);

  cam_select_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access |-> (read_select.cam_chip == cam_chip) && (read_select.cam_index == cam_index));

  // The event core switches epochs only to take a commit
  epoch_stable_without_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_pending |=> $stable(epoch));
`endif

endmodule
