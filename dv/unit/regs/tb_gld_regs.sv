// Register and counter unit test against a model of the register map
module tb_gld_regs;
  import gld_pkg::*;

  localparam int unsigned CountSources = 8;
  localparam int unsigned FullSources = 6;
  localparam int unsigned CfgRegs = 10;

  // Register map as software sees it
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrOccupancy = 12'h00C;
  localparam logic [11:0] AddrCfgFirst = 12'h010;
  localparam logic [11:0] AddrEccInject = 12'h040;
  localparam logic [11:0] AddrEccErrorInfo = 12'h044;
  localparam logic [11:0] AddrPagesLost = 12'h048;
  localparam logic [11:0] AddrUplinkMap = 12'h034;
  localparam logic [11:0] AddrUplinkCtrl = 12'h04C;
  localparam logic [11:0] AddrGlobal = 12'h080;
  localparam logic [11:0] AddrTriggersAccepted = 12'h080;
  localparam logic [11:0] AddrTriggersRejected = 12'h084;
  localparam logic [11:0] AddrEventsSent0 = 12'h088;
  localparam logic [11:0] AddrUplinkWords0 = 12'h08C;
  localparam logic [11:0] AddrBusyCycles = 12'h090;
  localparam logic [11:0] AddrMonitorPackets = 12'h094;
  localparam logic [11:0] AddrTmrCorrections = 12'h098;
  localparam logic [11:0] AddrEccCorrected = 12'h09C;
  localparam logic [11:0] AddrEccUncorrectable = 12'h0A0;
  localparam logic [11:0] AddrEventsSent1 = 12'h0A4;
  localparam logic [11:0] AddrUplinkWords1 = 12'h0A8;
  localparam logic [11:0] AddrEventsDiscarded0 = 12'h0AC;
  localparam logic [11:0] AddrEventsDiscarded1 = 12'h0B0;
  localparam int unsigned AllGlobal = 13;
  localparam logic [31:0] BlockId = 32'h474C_4403;
  localparam logic [31:0] UplinkCtrlMask = 32'h0000_0301;
  localparam logic [31:0] UplinkCtrlReset = 32'h0000_0300;
  localparam logic [11:0] UplinkUntouched[7] = '{
      AddrTriggersAccepted,
      AddrTriggersRejected,
      AddrBusyCycles,
      AddrMonitorPackets,
      AddrTmrCorrections,
      AddrEccCorrected,
      AddrEccUncorrectable
  };
  localparam logic [11:0] AddrChip = 12'h100;
  localparam logic [11:0] AddrCam = 12'h400;
  localparam logic [11:0] AddrCamEnd = 12'h800;
  localparam logic [31:0] CamFields = 32'h80FF_7FFF;
  localparam int unsigned TmrCounter = 6;
  localparam int unsigned StatusTmrUpsetBit = 3;
  localparam int unsigned StatusEccFatalBit = 4;
  localparam int unsigned CtrlReclaimBit = 4;
  localparam logic [31:0] InjectMask = 32'h0001_0307;

  localparam logic [31:0] CfgMask[CfgRegs] = '{
      32'h0000_FFFF,
      32'h0FFF_000F,
      32'h0007_01FF,
      32'hFFFF_0FFF,
      32'h03FF_03FF,
      32'h007F_007F,
      32'h0000_FFFF,
      32'h000F_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF
  };
  localparam logic [31:0] CfgResetWord[CfgRegs] = '{
      32'h0000_07D0,
      32'h00FF_0000,
      32'h0003_0030,
      32'h0400_0078,
      32'h0180_01C0,
      32'h0030_0038,
      32'h0000_0000,
      32'h0004_2000,
      32'h0000_1000,
      32'h0000_0000
  };
  localparam logic [31:0] CtrlMask = 32'h000F_0F10;
  localparam logic [11:0] UnmappedAddress[16] = '{
      12'h001,
      12'h006,
      12'h013,
      12'h038,
      12'h03C,
      12'h050,
      12'h0B4,
      12'h148,
      12'h17C,
      12'h2C8,
      12'h300,
      12'h3FC,
      12'h401,
      12'h5A6,
      12'h800,
      12'hFFC
  };

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned max_cycles;
  int unsigned errors = 0;

  always #6.25ns clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $fatal(1, "WATCHDOG: no finish after %0d cycles", max_cycles);
    end
  end

  // Device under test
  logic                                                psel = 1'b0;
  logic                                                penable = 1'b0;
  logic                                                pwrite = 1'b0;
  logic               [            11:0]               paddr = '0;
  logic               [            31:0]               pwdata = '0;
  logic               [             3:0]               pstrb = '0;
  logic               [            31:0]               prdata;
  logic                                                pready;
  logic                                                pslverr;
  gld_cfg_t           [             1:0]               cfg_epoch;
  gld_cfg_t                                            cfg_now;
  logic                                                commit_request;
  logic                                                commit_pending;
  logic               [   CamIndexW-1:0]               cam_read_index;
  gld_cam_entry_t     [    NumChips-1:0]               cam_read_entry;
  logic                                                cam_load_valid;
  gld_cam_load_t                                       cam_load;
  logic                                                epoch = 1'b0;
  logic                                                old_epoch_open = 1'b0;
  logic               [             1:0]               sched_epoch_busy = '0;
  logic               [    NumChips-1:0]               chip_reset;
  logic               [    NumChips-1:0]               force_quarantine;
  logic               [    NumChips-1:0]               release_request;
  logic                                                busy = 1'b1;
  logic               [    NumChips-1:0]               link_locked = '0;
  gld_health_e        [    NumChips-1:0]               health;
  logic               [ EntryCountW-1:0]               open_entries = '0;
  logic               [  PageCountW-1:0]               used_pages = '0;
  gld_chip_counts_t   [CountSources-1:0][NumChips-1:0] chip_counts = '0;
  gld_global_counts_t                                  global_counts = '0;
  logic                                                tmr_mismatch_units = 1'b0;
  logic                                                tmr_mismatch;
  gld_ecc_inject_t                                     ecc_inject;
  logic                                                ecc_inject_written;
  logic                                                ecc_inject_taken;
  logic                                                reclaim;
  gld_ecc_report_t                                     ecc_report = '0;
  gld_uplink_ctrl_t                                    uplink_ctrl;
  gld_uplink_counts_t [  NumUplinks-1:0]               uplink_counts = '0;

  gld_regs #(
      .cfg_t          (gld_cfg_t),
      .counts_t       (gld_chip_counts_t),
      .global_counts_t(gld_global_counts_t),
      .cam_entry_t    (gld_cam_entry_t),
      .cam_load_t     (gld_cam_load_t),
      .CountSources   (CountSources),
      .FullSources    (FullSources)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .cfg_epoch         (cfg_epoch),
      .cfg_now           (cfg_now),
      .commit_request    (commit_request),
      .commit_pending    (commit_pending),
      .cam_read_index    (cam_read_index),
      .cam_read_entry    (cam_read_entry),
      .cam_load_valid    (cam_load_valid),
      .cam_load          (cam_load),
      .epoch             (epoch),
      .old_epoch_open    (old_epoch_open),
      .sched_epoch_busy  (sched_epoch_busy),
      .chip_reset        (chip_reset),
      .force_quarantine  (force_quarantine),
      .release_request   (release_request),
      .busy              (busy),
      .link_locked       (link_locked),
      .health            (health),
      .open_entries      (open_entries),
      .used_pages        (used_pages),
      .chip_counts       (chip_counts),
      .global_counts     (global_counts),
      .ecc_inject        (ecc_inject),
      .ecc_inject_written(ecc_inject_written),
      .ecc_inject_taken  (ecc_inject_taken),
      .reclaim           (reclaim),
      .ecc_report        (ecc_report),
      .uplink_ctrl       (uplink_ctrl),
      .uplink_counts     (uplink_counts),
      .tmr_mismatch_units(tmr_mismatch_units),
      .tmr_mismatch      (tmr_mismatch)
  );

  // Model state
  logic [31:0] cfg_word[CfgRegs];
  logic [31:0] ctrl_rw;
  logic [31:0] uplink_ctrl_rw;
  logic [31:0] bank_word[2][CfgRegs];
  logic [31:0] now_word[CfgRegs];
  logic pending;
  logic pending_epoch;
  logic drained_last;
  logic clear_step;
  logic tmr_upset;
  logic [31:0] chip_model[NumChips][ChipCounters];
  logic [31:0] global_model[AllGlobal];
  longint unsigned chip_step[NumChips][ChipCounters];
  longint unsigned global_step[AllGlobal];
  logic [31:0] inject_rw;
  logic fatal_set;
  logic [31:0] error_info;
  logic fatal_step;
  logic [31:0] error_info_step;
  logic [NumChips-1:0] release_expected;

  // CAM model: every accepted write as software sees it, the staging queue, the load due on
  // the next edge, and each filter's CAM with its loaded writes applied
  typedef struct {
    logic [ChipW-1:0] chip;
    logic [CamIndexW-1:0] index;
    logic [31:0] word;
  } cam_write_t;

  logic [31:0] cam_model[NumChips][CamEntries];
  cam_write_t staged[$];
  cam_write_t load_expected[$];
  logic load_due;
  logic load_epoch;
  gld_cam_entry_t filter_cam[NumChips][CamEntries];

  // Statistics of what ran
  int unsigned accesses = 0;
  int unsigned slave_errors = 0;
  int unsigned illegal_writes = 0;
  int unsigned commits = 0;
  int unsigned commits_refused = 0;
  int unsigned clears = 0;
  int unsigned counter_reads = 0;
  int unsigned pending_clears = 0;
  int unsigned first_cycle_accesses = 0;
  int unsigned counter_wraps = 0;
  int unsigned cam_writes = 0;
  int unsigned cam_refused = 0;
  int unsigned cam_loads = 0;
  int unsigned cam_loads_empty = 0;
  int unsigned cam_reads_staged = 0;
  int unsigned cam_reads_loaded = 0;
  int unsigned tmr_counts = 0;
  int unsigned tmr_reads_set = 0;
  int unsigned own_flag_cycles = 0;
  int unsigned own_flips = 0;
  int unsigned injects_taken = 0;
  int unsigned injects_replaced = 0;
  int unsigned inject_write_wins = 0;
  int unsigned reclaims_cleared = 0;
  int unsigned reclaim_write_wins = 0;
  int unsigned fatal_records = 0;
  int unsigned fatal_kept_at_clear = 0;
  int unsigned ecc_multi_steps = 0;
  int unsigned uplink_ctrl_writes = 0;

  function automatic int cfg_index(logic [11:0] address);
    if (address[1:0] == 2'b00 && address >= AddrCfgFirst &&
        address < AddrCfgFirst + 12'(4 * CfgRegs)) begin
      return int'((address - AddrCfgFirst) >> 2);
    end
    return -1;
  endfunction

  function automatic logic cfg_word_legal(int index, logic [31:0] word);
    case (index)
      0: return word[15:0] != 0;
      2: return (4 * word[8:0] <= 512) && (word[18:16] != 3'd7);
      4: return word[25:16] <= word[9:0];
      5: return word[22:16] <= word[6:0];
      default: return 1'b1;
    endcase
  endfunction

  function automatic gld_cfg_t words_to_cfg(logic [31:0] words[CfgRegs]);
    gld_cfg_t cfg;
    cfg.timeout = words[0][15:0];
    cfg.tot_threshold = words[1][3:0];
    cfg.region_cap = words[1][27:16];
    cfg.guarantee_pages = words[2][8:0];
    cfg.pool_alpha_log2 = words[2][18:16];
    cfg.credit_rate = words[3][11:0];
    cfg.credit_depth = words[3][31:16];
    cfg.busy_pages_high = words[4][9:0];
    cfg.busy_pages_low = words[4][25:16];
    cfg.busy_entries_high = words[5][6:0];
    cfg.busy_entries_low = words[5][22:16];
    cfg.status_period = words[6][15:0];
    cfg.health_window = words[7][15:0];
    cfg.health_errors = words[7][19:16];
    cfg.lock_loss_limit = words[8][15:0];
    cfg.uplink_map = words[9][15:0];
    return cfg;
  endfunction

  function automatic logic [15:0] chip_field(gld_chip_counts_t counts, int unsigned counter);
    case (counter)
      0: return 16'(counts.lock_loss);
      1: return 16'(counts.bit_error);
      2: return 16'(counts.crc_error);
      3: return 16'(counts.region_received);
      4: return 16'(counts.regions_masked);
      5: return counts.regions_truncated;
      6: return counts.regions_dropped;
      7: return 16'(counts.fragment_late);
      8: return 16'(counts.fragment_duplicate);
      9: return 16'(counts.fragment_unmatched);
      10: return 16'(counts.fragment_desync);
      11: return 16'(counts.fragment_quarantined);
      12: return 16'(counts.fragment_truncated);
      13: return 16'(counts.fragment_lost);
      14: return 16'(counts.data_outside);
      15: return 16'(counts.timeout);
      16: return 16'(counts.quarantine);
      17: return 16'(counts.readback_overflow);
      default: return 16'(counts.fragment_corrupted);
    endcase
  endfunction

  // Global counters by address, TMR_CORRECTIONS aside
  function automatic logic [2:0] global_field(gld_global_counts_t counts, gld_ecc_report_t report,
                                             gld_uplink_counts_t [NumUplinks-1:0] uplinks,
                                             logic [11:0] address);
    case (address)
      AddrTriggersAccepted: return 3'(counts.trigger_accepted);
      AddrTriggersRejected: return 3'(counts.trigger_rejected);
      AddrEventsSent0: return 3'(uplinks[0].event_sent);
      AddrUplinkWords0: return 3'(uplinks[0].uplink_word);
      AddrBusyCycles: return 3'(counts.busy_cycle);
      AddrMonitorPackets: return 3'(counts.monitor_packet);
      AddrEccCorrected: return report.corrected;
      AddrEccUncorrectable: return report.uncorrectable;
      AddrEventsSent1: return 3'(uplinks[1].event_sent);
      AddrUplinkWords1: return 3'(uplinks[1].uplink_word);
      AddrEventsDiscarded0: return 3'(uplinks[0].event_discarded);
      AddrEventsDiscarded1: return 3'(uplinks[1].event_discarded);
      default: return 3'd0;
    endcase
  endfunction

  function automatic bit cam_address(logic [11:0] address);
    return address[1:0] == 2'b00 && address >= AddrCam && address < AddrCamEnd;
  endfunction

  function automatic gld_cam_entry_t cam_entry(logic [31:0] word);
    gld_cam_entry_t entry;
    entry.valid = word[31];
    entry.mask = word[23:16];
    entry.address = word[14:0];
    return entry;
  endfunction

  // The buffer takes a request it sees armed, and reports the take from a register. It treats
  // the request as spent while its report is up, unless ECC_INJECT was written on that edge.
  logic buffer_take = 1'b0;
  logic inject_armed_seen;

  assign inject_armed_seen = ecc_inject.armed && !(ecc_inject_taken && !ecc_inject_written);

  // Expected result of an access at this edge, from the model before the edge
  function automatic void expect_access(output logic [31:0] read_value, output logic error,
                                        output logic read_only);
    int index = cfg_index(paddr);
    logic [31:0] mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
    read_value = '0;
    error = 1'b0;
    read_only = 1'b1;
    if (paddr[1:0] != 2'b00) begin
      error = 1'b1;
    end else if (paddr == AddrId) begin
      read_value = BlockId;
    end else if (paddr == AddrCtrl) begin
      read_only  = 1'b0;
      read_value = ctrl_rw;
      if (pwrite && pstrb[0] && pwdata[0] && pending) begin
        error = 1'b1;
      end
    end else if (paddr == AddrStatus) begin
      read_value = {8'h00, health, 4'h0, link_locked, 2'b00, ecc_report.guarantee_at_risk,
                    fatal_set, tmr_upset, epoch, busy, pending};
    end else if (paddr == AddrOccupancy) begin
      read_value = {6'h00, used_pages, 9'h000, open_entries};
    end else if (paddr == AddrEccInject) begin
      read_only  = 1'b0;
      read_value = inject_rw;
    end else if (paddr == AddrEccErrorInfo) begin
      read_value = error_info;
    end else if (paddr == AddrPagesLost) begin
      read_value = {22'h0, ecc_report.pages_lost};
    end else if (paddr == AddrUplinkCtrl) begin
      read_only  = 1'b0;
      read_value = uplink_ctrl_rw;
    end else if (index >= 0) begin
      read_only  = 1'b0;
      read_value = cfg_word[index];
      if (pwrite && !cfg_word_legal(index, (cfg_word[index] & ~mask) | (pwdata & mask))) begin
        error = 1'b1;
      end
    end else if (paddr >= AddrGlobal && paddr < AddrGlobal + 12'(4 * AllGlobal)) begin
      read_value = global_model[(paddr-AddrGlobal)>>2];
      tmr_reads_set += (paddr == AddrTmrCorrections && read_value != '0);
    end else if (paddr >= AddrChip && paddr < 12'h300 && paddr[6:2] < 5'(ChipCounters)) begin
      read_value = chip_model[(paddr-AddrChip)>>7][paddr[6:2]];
      counter_reads++;
    end else if (cam_address(paddr)) begin
      read_only  = 1'b0;
      read_value = cam_model[paddr[9:8]][paddr[7:2]];
      if (pwrite && staged.size() >= CamStaged) begin
        error = 1'b1;
      end
      if (!pwrite) begin
        foreach (staged[i]) begin
          if (staged[i].chip == paddr[9:8] && staged[i].index == paddr[7:2]) begin
            cam_reads_staged++;
            break;
          end
        end
        cam_reads_loaded += (filter_cam[paddr[9:8]][paddr[7:2]] != '0);
      end
    end else begin
      error = 1'b1;
    end
    if (pwrite && read_only) begin
      error = 1'b1;
    end
    if (error || pwrite) begin
      read_value = '0;
    end
  endfunction

  // Model, stepped on every edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (cfg_word[i]) begin
        cfg_word[i] = CfgResetWord[i];
        now_word[i] = CfgResetWord[i];
        bank_word[0][i] = CfgResetWord[i];
        bank_word[1][i] = CfgResetWord[i];
      end
      foreach (cam_model[c, i]) begin
        cam_model[c][i]  = '0;
        filter_cam[c][i] = '0;
      end
      staged.delete();
      load_expected.delete();
      load_due = 1'b0;
      load_epoch = 1'b0;
      ctrl_rw = '0;
      uplink_ctrl_rw = UplinkCtrlReset;
      pending = 1'b0;
      pending_epoch = 1'b0;
      drained_last = 1'b0;
      clear_step = 1'b0;
      tmr_upset = 1'b0;
      release_expected = '0;
      foreach (chip_model[c, n]) begin
        chip_model[c][n] = '0;
        chip_step[c][n]  = 0;
      end
      foreach (global_model[n]) begin
        global_model[n] = '0;
        global_step[n]  = 0;
      end
      inject_rw = '0;
      cam_read_entry <= '0;
      ecc_inject_taken <= 1'b0;
      fatal_set = 1'b0;
      error_info = '0;
      fatal_step = 1'b0;
      error_info_step = '0;
    end else begin
      logic [31:0] read_value;
      logic error;
      logic read_only;
      logic drained;
      automatic logic clear_now = 1'b0;
      automatic logic [31:0] mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
      automatic logic commit_now = 1'b0;

      // Pending commit: cleared on the second drained cycle in a row
      drained = pending && (epoch != pending_epoch) && !old_epoch_open &&
          !sched_epoch_busy[pending_epoch];

      // Outputs before this edge
      if (chip_reset !== ctrl_rw[11:8] || force_quarantine !== ctrl_rw[19:16]) begin
        $error("cycle %0d: chip_reset %b force_quarantine %b, expected %b %b", cycle, chip_reset,
               force_quarantine, ctrl_rw[11:8], ctrl_rw[19:16]);
        errors++;
      end
      if (release_request !== release_expected) begin
        $error("cycle %0d: release_request %b, expected %b", cycle, release_request,
               release_expected);
        errors++;
      end
      if (cfg_now !== words_to_cfg(
              now_word
          ) || cfg_epoch[0] !== words_to_cfg(
              bank_word[0]
          ) || cfg_epoch[1] !== words_to_cfg(
              bank_word[1]
          )) begin
        $error("cycle %0d: configuration banks differ from the model", cycle);
        errors++;
      end
      if (inject_armed_seen !== inject_rw[16] || ecc_inject.double_flip !== inject_rw[9] ||
          ecc_inject.codeword !== inject_rw[8] || ecc_inject.check_bit !== inject_rw[2:0]) begin
        $error("cycle %0d: ecc_inject %p, expected ECC_INJECT %h", cycle, ecc_inject, inject_rw);
        errors++;
      end
      if (uplink_ctrl.monitor !== uplink_ctrl_rw[0] || uplink_ctrl.enable !== uplink_ctrl_rw[9:8])
      begin
        $error("cycle %0d: uplink_ctrl %p, expected UPLINK_CTRL %h", cycle, uplink_ctrl,
               uplink_ctrl_rw);
        errors++;
      end
      if (reclaim !== ctrl_rw[CtrlReclaimBit]) begin
        $error("cycle %0d: reclaim %b, expected %b", cycle, reclaim, ctrl_rw[CtrlReclaimBit]);
        errors++;
      end
      release_expected = '0;
      if (commit_pending !== pending) begin
        $error("cycle %0d: commit_pending %b, expected %b", cycle, commit_pending, pending);
        errors++;
      end

      // CAM load in the cycle after a commit, slot 0 the oldest write
      if (cam_load_valid !== load_due) begin
        $error("cycle %0d: cam_load_valid %b, expected %b", cycle, cam_load_valid, load_due);
        errors++;
      end else if (load_due) begin
        if (cam_load.epoch !== load_epoch) begin
          $error("cycle %0d: CAM load for epoch %b, expected %b", cycle, cam_load.epoch,
                 load_epoch);
          errors++;
        end
        for (int unsigned slot = 0; slot < CamStaged; slot++) begin
          if (cam_load.writes[slot].valid !== (slot < load_expected.size())) begin
            $error("cycle %0d: CAM load slot %0d valid %b, %0d writes staged", cycle, slot,
                   cam_load.writes[slot].valid, load_expected.size());
            errors++;
          end else if (slot < load_expected.size()) begin
            if (cam_load.writes[slot].chip !== load_expected[slot].chip ||
                cam_load.writes[slot].index !== load_expected[slot].index ||
                cam_load.writes[slot].entry !== cam_entry(
                    load_expected[slot].word
                )) begin
              $error("cycle %0d: CAM load slot %0d %p, expected chip %0d index %0d word %h", cycle,
                     slot, cam_load.writes[slot], load_expected[slot].chip,
                     load_expected[slot].index, load_expected[slot].word);
              errors++;
            end
          end
          if (cam_load.writes[slot].valid) begin
            filter_cam[cam_load.writes[slot].chip][cam_load.writes[slot].index] =
                cam_load.writes[slot].entry;
          end
        end
        cam_loads++;
        cam_loads_empty += (load_expected.size() == 0);
      end
      load_due = 1'b0;

      // The filters answer a CAM read from a register, one edge after its index
      for (int unsigned c = 0; c < NumChips; c++) begin
        cam_read_entry[c] <= filter_cam[c][cam_read_index];
      end
      ecc_inject_taken <= buffer_take;

      // Access completing on this edge
      if (psel && penable) begin
        accesses++;
        if (!pready) begin
          $error("cycle %0d: pready low in an access phase", cycle);
          errors++;
        end
        expect_access(read_value, error, read_only);
        if (prdata !== read_value || pslverr !== error) begin
          $error("cycle %0d: %s 0x%03h data %h strobes %b: prdata %h pslverr %b, expected %h %b",
                 cycle, pwrite ? "write" : "read", paddr, pwdata, pstrb, prdata, pslverr,
                 read_value, error);
          errors++;
        end
        slave_errors += error;
        cam_refused += (error && pwrite && cam_address(paddr));
        if (error && pwrite && !read_only && paddr[1:0] == 2'b00) begin
          if (paddr == AddrCtrl) begin
            commits_refused++;
          end else begin
            illegal_writes++;
          end
        end
        if (pwrite && !error) begin
          automatic int index = cfg_index(paddr);
          if (index >= 0) begin
            cfg_word[index] = ((cfg_word[index] & ~mask) | (pwdata & mask)) & CfgMask[index];
          end else if (cam_address(paddr)) begin
            automatic cam_write_t write;
            write.chip = paddr[9:8];
            write.index = paddr[7:2];
            write.word = ((cam_model[write.chip][write.index] & ~mask) | (pwdata & mask)) &
                CamFields;
            cam_model[write.chip][write.index] = write.word;
            staged.push_back(write);
            cam_writes++;
          end else if (paddr == AddrUplinkCtrl) begin
            uplink_ctrl_rw = ((uplink_ctrl_rw & ~mask) | (pwdata & mask)) & UplinkCtrlMask;
            uplink_ctrl_writes++;
          end else if (paddr == AddrEccInject) begin
            injects_replaced += inject_rw[16];
            inject_write_wins += buffer_take;
            inject_rw = ((inject_rw & ~mask) | (pwdata & mask)) & InjectMask;
          end else if (paddr == AddrCtrl) begin
            automatic logic [31:0] word = (ctrl_rw & ~mask) | (pwdata & mask);
            reclaim_write_wins += (ecc_report.rebuild && word[CtrlReclaimBit]);
            ctrl_rw = word & CtrlMask;
            release_expected = word[23:20];
            clear_now = word[1];
            clears += word[1];
            if (word[0]) begin
              foreach (cfg_word[i]) begin
                now_word[i] = cfg_word[i];
                bank_word[!epoch][i] = cfg_word[i];
              end
              commit_now = 1'b1;
              commits++;
              load_expected = staged;
              staged.delete();
              load_due   = 1'b1;
              load_epoch = !epoch;
            end
          end
        end
      end else if (pslverr !== 1'b0 || prdata !== '0) begin
        $error("cycle %0d: pslverr or prdata outside an access", cycle);
        errors++;
      end

      // The buffer's take and rebuild lose to a write on the same edge
      if (!(psel && penable && pwrite && !error && paddr == AddrEccInject) && buffer_take) begin
        injects_taken += inject_rw[16];
        inject_rw[16] = 1'b0;
      end
      if (!(psel && penable && pwrite && !error && paddr == AddrCtrl) && ecc_report.rebuild) begin
        reclaims_cleared += ctrl_rw[CtrlReclaimBit];
        ctrl_rw[CtrlReclaimBit] = 1'b0;
      end

      if (commit_now) begin
        pending = 1'b1;
        pending_epoch = epoch;
      end else if (drained && drained_last) begin
        pending = 1'b0;
        pending_clears++;
      end
      drained_last = drained;

      // Counters move one edge after their sources, and the clear drops that cycle's steps
      foreach (chip_model[c, n]) begin
        automatic logic [31:0] previous = chip_model[c][n];
        chip_model[c][n] = clear_step ? '0 : chip_model[c][n] + 32'(chip_step[c][n]);
        counter_wraps += (!clear_step && chip_model[c][n] < previous);
        chip_step[c][n] = 0;
        // The reader and descriptor sources above FullSources count corrupted fragments alone
        for (int unsigned s = 0; s < CountSources; s++) begin
          if (s < FullSources || n == CntFragmentsCorrupted) begin
            chip_step[c][n] += chip_field(chip_counts[s][c], n);
          end
        end
      end
      // The upset flags come in on their own port, and the field of the counts is ignored
      tmr_upset = !clear_step && (tmr_upset || global_step[TmrCounter] != 0);
      tmr_counts += (!clear_step && global_step[TmrCounter] != 0);
      foreach (global_model[n]) begin
        automatic logic [11:0] address = AddrGlobal + 12'(4 * n);
        global_model[n] = clear_step ? '0 : global_model[n] + 32'(global_step[n]);
        global_step[n]  = global_field(global_counts, ecc_report, uplink_counts, address);
        ecc_multi_steps += ((address == AddrEccCorrected || address == AddrEccUncorrectable) &&
                            global_step[n] > 1);
      end
      global_step[TmrCounter] = longint'(tmr_mismatch_units);

      // A fatal error is recorded one edge after its report like a counter step, and one that
      // meets the clear is kept
      if (clear_step) begin
        fatal_kept_at_clear += fatal_step;
        fatal_set  = fatal_step;
        error_info = fatal_step ? error_info_step : '0;
      end else if (!fatal_set && fatal_step) begin
        fatal_records++;
        fatal_set  = 1'b1;
        error_info = error_info_step;
      end
      fatal_step = ecc_report.fatal;
      error_info_step = {14'h0, ecc_report.fatal_array, 7'h0, ecc_report.fatal_address};
      clear_step = clear_now;
    end
  end

  // Event core: takes a commit some cycles after the request, then drains the old epoch
  int unsigned take_delay = 0;
  bit take_waiting = 1'b0;
  int unsigned open_left = 0;
  int unsigned sched_start = 0;
  int unsigned sched_left = 0;
  bit old_epoch;

  always @(negedge clk) begin
    if (!rst_n) begin
      epoch = 1'b0;
      old_epoch_open = 1'b0;
      sched_epoch_busy = '0;
      take_waiting = 1'b0;
      open_left = 0;
      sched_left = 0;
      sched_start = 0;
    end else begin
      if (commit_request) begin
        take_waiting = 1'b1;
        take_delay   = $urandom_range(3) == 0 ? 1 : $urandom_range(12, 1);
      end
      if (take_waiting) begin
        if (take_delay == 0) begin
          take_waiting = 1'b0;
          old_epoch = epoch;
          epoch = !epoch;
          open_left = $urandom_range(2) == 0 ? 0 : $urandom_range(20);
          sched_start = $urandom_range(open_left + 1);
          sched_left = $urandom_range(2) == 0 ? 0 : $urandom_range(15);
        end else begin
          take_delay--;
        end
      end
      // The old epoch's entries leave the table, then its events leave the scheduler. A gap
      // of one cycle between the two tests that a single drained cycle is not enough.
      old_epoch_open = (open_left != 0);
      if (open_left != 0) begin
        open_left--;
      end
      if (sched_start != 0) begin
        sched_start--;
        sched_epoch_busy[old_epoch] = 1'b0;
      end else if (sched_left != 0) begin
        sched_left--;
        sched_epoch_busy[old_epoch] = 1'b1;
      end else begin
        sched_epoch_busy[old_epoch] = 1'b0;
      end
      // Events of the new epoch come and go at random
      sched_epoch_busy[epoch] = ($urandom_range(1) == 0);
    end
  end

  // Status inputs and counter sources
  int unsigned upset_cycles = 0;
  bit count_traffic = 1'b0;
  bit big_steps = 1'b0;
  bit every_source = 1'b0;
  bit directed_ecc = 1'b0;
  bit directed_uplink = 1'b0;
  bit quiet_inputs = 1'b0;
  bit corrupt_pulse = 1'b0;

  always @(negedge clk) begin
    busy = $urandom_range(1);
    link_locked = NumChips'($urandom());
    for (int unsigned c = 0; c < NumChips; c++) begin
      health[c] = gld_health_e'($urandom_range(3));
    end
    open_entries = EntryCountW'($urandom());
    used_pages = PageCountW'($urandom());
    // Status inputs as they are out of reset, for reads against the header's reset values
    if (quiet_inputs) begin
      busy = 1'b1;
      link_locked = '0;
      for (int unsigned c = 0; c < NumChips; c++) begin
        health[c] = HealthNormal;
      end
      open_entries = '0;
      used_pages = '0;
    end
    chip_counts = '0;
    global_counts = '0;
    if (!directed_uplink) begin
      uplink_counts = '0;
    end
    if (!directed_ecc) begin
      ecc_report.pages_lost = PageCountW'($urandom());
      ecc_report.guarantee_at_risk = $urandom_range(1);
      ecc_report.corrected = '0;
      ecc_report.uncorrectable = '0;
      ecc_report.fatal = 1'b0;
      ecc_report.fatal_array = 2'($urandom_range(2));
      ecc_report.fatal_address = 9'($urandom());
      ecc_report.rebuild = ($urandom_range(15) == 0);
      buffer_take = inject_armed_seen && ($urandom_range(15) == 0);
    end
    if (corrupt_pulse) begin
      chip_counts[SourceBuffer][2].fragment_corrupted = 1'b1;
      corrupt_pulse = 1'b0;
    end
    if (count_traffic) begin
      for (int unsigned s = 0; s < CountSources; s++) begin
        for (int unsigned c = 0; c < NumChips; c++) begin
          if (every_source || $urandom_range(3) == 0) begin
            chip_counts[s][c] = random_counts(big_steps);
          end
        end
      end
      global_counts = $bits(gld_global_counts_t)'($urandom());
      uplink_counts = $bits(uplink_counts)'($urandom());
    end
    if (count_traffic && !directed_ecc) begin
      ecc_report.corrected = 3'($urandom());
      ecc_report.uncorrectable = ($urandom_range(3) == 0) ? 3'($urandom()) : 3'd0;
      ecc_report.fatal = ($urandom_range(63) == 0);
      if (every_source) begin
        ecc_report.corrected = 3'd7;
        ecc_report.uncorrectable = 3'd7;
        ecc_report.fatal = 1'b1;
      end
    end
    if (count_traffic && every_source) begin
      global_counts = '1;
      uplink_counts = '1;
    end

    // Upset flags from the units, at random with traffic or as the directed test asks
    tmr_mismatch_units = 1'b0;
    if (upset_cycles != 0) begin
      tmr_mismatch_units = 1'b1;
      upset_cycles--;
    end else if (count_traffic) begin
      tmr_mismatch_units = every_source || ($urandom_range(7) == 0);
    end
  end

  // The registers' own flag is high one cycle for each flipped copy
  always @(posedge clk) begin
    if (rst_n && tmr_mismatch !== 1'b0) begin
      own_flag_cycles++;
    end
  end

  function automatic gld_chip_counts_t random_counts(bit big);
    gld_chip_counts_t counts;
    logic [31:0] bits = $urandom();
    counts.lock_loss = bits[0];
    counts.bit_error = bits[1];
    counts.crc_error = bits[2];
    counts.region_received = bits[3];
    counts.regions_masked = bits[7:4];
    counts.fragment_late = bits[8];
    counts.fragment_duplicate = bits[9];
    counts.fragment_unmatched = bits[10];
    counts.fragment_desync = bits[11];
    counts.fragment_quarantined = bits[12];
    counts.fragment_truncated = bits[13];
    counts.fragment_lost = bits[14];
    counts.data_outside = bits[15];
    counts.timeout = bits[16];
    counts.quarantine = bits[17];
    counts.readback_overflow = bits[18];
    counts.fragment_corrupted = {bits[19] & bits[18], bits[19] & ~bits[18]};
    counts.regions_truncated = big ? 16'($urandom_range(65535, 49152)) : 16'($urandom_range(3));
    counts.regions_dropped = big ? 16'($urandom_range(65535, 49152)) : 16'($urandom_range(3));
    return counts;
  endfunction

  // Bus functional model
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobes);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobes : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    apb(1'b1, address, data, 4'hF);
  endtask

  task automatic read_reg(input logic [11:0] address);
    apb(1'b0, address, '0, 4'h0);
  endtask

  function automatic logic [11:0] random_address();
    case ($urandom_range(
        9
    ))
      0: return AddrId + 12'(4 * $urandom_range(3));
      1: return AddrCtrl;
      2: return ($urandom_range(1) == 0) ? AddrEccInject : AddrEccInject + 12'(4 * $urandom_range(3));
      3, 4, 5: return AddrCfgFirst + 12'(4 * $urandom_range(CfgRegs - 1));
      6: return AddrGlobal + 12'(4 * $urandom_range(AllGlobal));
      7: return AddrChip + 12'(128 * $urandom_range(3)) + 12'(4 * $urandom_range(31));
      8: return 12'(4 * $urandom_range(1023));
      default: return 12'($urandom());
    endcase
  endfunction

  function automatic logic [31:0] random_data(logic [11:0] address);
    logic [31:0] data = $urandom();
    if (address == AddrCtrl) begin
      // Commit and clear now and then, so that most commits find the epoch idle
      data[0] = ($urandom_range(7) == 0);
      data[1] = ($urandom_range(7) == 0);
    end else if (address == AddrEccInject) begin
      data[16] = ($urandom_range(3) != 0);
    end else if ($urandom_range(1) == 0) begin
      data = data & 32'h0000_03FF;
    end
    return data;
  endfunction

  task automatic random_accesses(int unsigned count);
    repeat (count) begin
      logic [11:0] address = random_address();
      bit write = $urandom_range(1);
      apb(write, address, random_data(address), 4'($urandom()));
    end
  endtask

  // Every reset value through the bus
  task automatic read_every_register();
    read_reg(AddrId);
    read_reg(AddrCtrl);
    read_reg(AddrStatus);
    read_reg(AddrOccupancy);
    for (int unsigned i = 0; i < CfgRegs; i++) begin
      read_reg(AddrCfgFirst + 12'(4 * i));
    end
    read_reg(AddrEccInject);
    read_reg(AddrEccErrorInfo);
    read_reg(AddrPagesLost);
    read_reg(AddrUplinkCtrl);
    for (int unsigned i = 0; i < AllGlobal; i++) begin
      read_reg(AddrGlobal + 12'(4 * i));
    end
    for (int unsigned c = 0; c < NumChips; c++) begin
      for (int unsigned n = 0; n < ChipCounters; n++) begin
        read_reg(AddrChip + 12'(128 * c + 4 * n));
      end
    end
  endtask

  task automatic directed_accesses();
    // Read-only registers refuse writes
    write_reg(AddrId, 32'h0);
    write_reg(AddrStatus, 32'hFFFF_FFFF);
    write_reg(AddrOccupancy, 32'h1);
    write_reg(AddrGlobal, 32'h5);
    write_reg(AddrTmrCorrections, 32'h5);
    write_reg(AddrChip + 12'h084, 32'h5);
    write_reg(AddrEccErrorInfo, 32'h1);
    write_reg(AddrPagesLost, 32'h1);
    write_reg(AddrEccCorrected, 32'h1);
    write_reg(AddrEccUncorrectable, 32'h1);
    write_reg(AddrChip + 12'(4 * CntFragmentsCorrupted), 32'h1);
    write_reg(AddrEventsSent1, 32'h1);
    write_reg(AddrUplinkWords1, 32'h1);
    write_reg(AddrEventsDiscarded0, 32'h1);
    write_reg(AddrEventsDiscarded1, 32'h1);
    // Illegal values, also made by strobes
    write_reg(AddrCfgFirst, 32'h0000_0000);
    write_reg(AddrCfgFirst, 32'hFFFF_0000);
    apb(1'b1, AddrCfgFirst, 32'h0000_0000, 4'b0001);
    apb(1'b1, AddrCfgFirst, 32'h0000_0000, 4'b0011);
    apb(1'b1, AddrCfgFirst, 32'h0000_0001, 4'b0001);
    write_reg(AddrCfgFirst + 12'h008, 32'h0007_0010);
    write_reg(AddrCfgFirst + 12'h008, 32'h0006_0081);
    write_reg(AddrCfgFirst + 12'h008, 32'h0006_0080);
    write_reg(AddrCfgFirst + 12'h010, 32'h0100_00FF);
    write_reg(AddrCfgFirst + 12'h010, 32'h0100_0100);
    apb(1'b1, AddrCfgFirst + 12'h010, 32'h0300_0000, 4'b1000);
    write_reg(AddrCfgFirst + 12'h014, 32'h0011_0010);
    write_reg(AddrCfgFirst + 12'h014, 32'h0010_0010);
    apb(1'b1, AddrCfgFirst + 12'h014, 32'h0000_0000, 4'b0000);
    // Misaligned, unmapped and CAM addresses
    foreach (UnmappedAddress[i]) begin
      read_reg(UnmappedAddress[i]);
      write_reg(UnmappedAddress[i], 32'h8001_0203);
    end
    // Control bits, release pulses and strobes on CTRL
    write_reg(AddrCtrl, 32'h00F5_0300);
    read_reg(AddrCtrl);
    apb(1'b1, AddrCtrl, 32'h0000_0000, 4'b0010);
    apb(1'b1, AddrCtrl, 32'h0000_0000, 4'b0100);
    apb(1'b1, AddrCtrl, 32'h0000_0003, 4'b0000);
    read_reg(AddrCtrl);
  endtask

  // A commit that the core takes, a refused second commit, then the drain
  task automatic commit_sequence();
    write_reg(AddrCfgFirst + 12'h004, 32'($urandom()) & 32'h0FFF_000F);
    write_reg(AddrCtrl, 32'h0000_0001);
    read_reg(AddrStatus);
    write_reg(AddrCtrl, 32'h0000_0001);
    write_reg(AddrCfgFirst, 32'h0000_0100 + 32'($urandom_range(255)));
    repeat (50) begin
      read_reg(AddrStatus);
    end
    write_reg(AddrCtrl, 32'h0000_0001);
  endtask

  // Staged CAM writes: a full queue, a refused ninth write, reads through the queue and the
  // filters, and the load at a commit that the core takes
  task automatic cam_sequence();
    logic [11:0] address[CamStaged+1];
    while (commit_pending) begin
      read_reg(AddrStatus);
    end
    foreach (address[i]) begin
      address[i] = AddrCam + 12'(256 * $urandom_range(3)) + 12'(4 * $urandom_range(7));
      write_reg(address[i], $urandom());
    end
    apb(1'b1, address[0], 32'hFFFF_FFFF, 4'b0100);
    foreach (address[i]) begin
      read_reg(address[i]);
      read_reg(address[i] ^ 12'h100);
    end
    write_reg(AddrCtrl, 32'h0000_0001);
    foreach (address[i]) begin
      read_reg(address[i]);
    end
    apb(1'b1, address[1], 32'h0000_0000, 4'b1000);
    read_reg(address[1]);
    write_reg(AddrCtrl, 32'h0000_0001);
    while (commit_pending) begin
      read_reg(AddrStatus);
    end
    write_reg(AddrCtrl, 32'h0000_0001);
    read_reg(address[1]);
  endtask

  // An increment in the cycle of a clear write, from every source
  task automatic clear_with_increments();
    every_source = 1'b1;
    write_reg(AddrCtrl, 32'h0000_0002);
    every_source = 1'b0;
    for (int unsigned n = 0; n < ChipCounters; n++) begin
      read_reg(AddrChip + 12'(4 * n));
    end
    for (int unsigned n = 0; n < AllGlobal; n++) begin
      read_reg(AddrGlobal + 12'(4 * n));
    end
  endtask

  // A read whose data the caller checks against a fixed value
  task automatic read_value(input logic [11:0] address, output logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    pstrb = 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1ns;
    data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_value(input logic [11:0] address, input logic [31:0] mask,
                              input logic [31:0] value, input string what);
    logic [31:0] data;
    read_value(address, data);
    if ((data & mask) !== value) begin
      $error("%s: 0x%03h reads %h under mask %h, expected %h", what, address, data, mask, value);
      errors++;
    end
  endtask

  // TMR_CORRECTIONS counts the cycles with a unit's flag high, STATUS.TMR_UPSET follows it, and
  // the counter clear clears both
  task automatic upset_counting();
    localparam logic [31:0] UpsetMask = 32'(1) << StatusTmrUpsetBit;
    write_reg(AddrCtrl, 32'h0000_0002);
    expect_value(AddrTmrCorrections, '1, 32'd0, "after a clear");
    expect_value(AddrStatus, UpsetMask, 32'd0, "after a clear");
    repeat (5) begin
      upset_cycles = 1;
      repeat (4) @(negedge clk);
    end
    upset_cycles = 7;
    repeat (10) @(negedge clk);
    expect_value(AddrTmrCorrections, '1, 32'd12, "five single cycles and a run of seven");
    expect_value(AddrStatus, UpsetMask, UpsetMask, "after counts");
    write_reg(AddrCtrl, 32'h0000_0002);
    expect_value(AddrTmrCorrections, '1, 32'd0, "cleared");
    expect_value(AddrStatus, UpsetMask, 32'd0, "cleared");
    upset_cycles = 1;
    repeat (4) @(negedge clk);
    expect_value(AddrTmrCorrections, '1, 32'd1, "one cycle after the clear");
    expect_value(AddrStatus, UpsetMask, UpsetMask, "one cycle after the clear");
  endtask

  // One copy of CTRL flipped: the outputs hold, the copy is repaired on the next edge and the
  // registers' own flag is high for one cycle after it
  task automatic own_flag_flip();
    logic [2*NumChips:0] copy_bits;
    logic [  NumChips-1:0] reset_before;
    @(negedge clk);
    reset_before = chip_reset;
    copy_bits = u_dut.u_control.u_tmr_ctrl.copies[1];
    copy_bits[2*NumChips-1] = !copy_bits[2*NumChips-1];
    u_dut.u_control.u_tmr_ctrl.copies[1] <= copy_bits;
    own_flips++;
    #1ns;
    if (u_dut.u_control.u_tmr_ctrl.mismatch !== 1'b1 || chip_reset !== reset_before) begin
      $error("flipped CTRL copy: mismatch %b, chip_reset %b, expected 1 and %b",
             u_dut.u_control.u_tmr_ctrl.mismatch, chip_reset, reset_before);
      errors++;
    end
    @(posedge clk);
    #1ns;
    if (tmr_mismatch !== 1'b1 || u_dut.u_control.u_tmr_ctrl.mismatch !== 1'b0) begin
      $error("flipped CTRL copy: tmr_mismatch %b and copy mismatch %b after the edge",
             tmr_mismatch, u_dut.u_control.u_tmr_ctrl.mismatch);
      errors++;
    end
    @(posedge clk);
    #1ns;
    if (tmr_mismatch !== 1'b0) begin
      $error("flipped CTRL copy: tmr_mismatch still high two edges later");
      errors++;
    end
  endtask

  // Error correction registers with fixed expectations from the specification
  task automatic ecc_registers();
    localparam logic [31:0] FatalMask = 32'(1) << StatusEccFatalBit;
    localparam logic [31:0] ReclaimMask = 32'(1) << CtrlReclaimBit;
    directed_ecc = 1'b1;
    @(negedge clk);
    ecc_report = '0;
    buffer_take = 1'b0;
    // Injection: armed until taken, a write while armed replaces the request, ARMED clear cancels
    write_reg(AddrEccInject, 32'hFFFF_FFFF);
    expect_value(AddrEccInject, '1, 32'h0001_0307, "armed with every field");
    write_reg(AddrEccInject, 32'h0001_0105);
    expect_value(AddrEccInject, '1, 32'h0001_0105, "replaced while armed");
    write_reg(AddrEccInject, 32'h0000_0105);
    expect_value(AddrEccInject, '1, 32'h0000_0105, "cancelled");
    write_reg(AddrEccInject, 32'h0001_0202);
    @(negedge clk);
    buffer_take = 1'b1;
    @(negedge clk);
    buffer_take = 1'b0;
    expect_value(AddrEccInject, '1, 32'h0000_0202, "taken");
    // A take on the edge of a write loses to the write
    write_reg(AddrEccInject, 32'h0001_0001);
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = AddrEccInject;
    pwdata = 32'h0001_0306;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    buffer_take = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    buffer_take = 1'b0;
    expect_value(AddrEccInject, '1, 32'h0001_0306, "write on the edge of a take");
    // A read whose access phase follows the take finds ARMED clear
    write_reg(AddrEccInject, 32'h0001_0203);
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = AddrEccInject;
    buffer_take = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    buffer_take = 1'b0;
    #1ns;
    if (prdata !== 32'h0000_0203) begin
      $error("cycle %0d: ECC_INJECT read %h in the cycle after a take, expected 00000203", cycle,
             prdata);
      errors++;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    write_reg(AddrEccInject, 32'h0);

    // Reclaim: set by software, cleared by the rebuild, and a set on the rebuild edge stays
    write_reg(AddrCtrl, ReclaimMask);
    expect_value(AddrCtrl, '1, ReclaimMask, "reclaim set");
    @(negedge clk);
    ecc_report.rebuild = 1'b1;
    @(negedge clk);
    ecc_report.rebuild = 1'b0;
    expect_value(AddrCtrl, '1, 32'h0, "reclaim cleared by a rebuild");
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = AddrCtrl;
    pwdata = ReclaimMask;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    ecc_report.rebuild = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    ecc_report.rebuild = 1'b0;
    expect_value(AddrCtrl, '1, ReclaimMask, "reclaim set on the rebuild edge");
    write_reg(AddrCtrl, 32'h0);
    expect_value(AddrCtrl, '1, 32'h0, "reclaim cleared by software");

    // Fatal errors: the first is recorded until a clear, and one in the cycle of the clear
    // write is kept
    write_reg(AddrCtrl, 32'h0000_0002);
    expect_value(AddrStatus, FatalMask, 32'h0, "no fatal error after a clear");
    expect_value(AddrEccErrorInfo, '1, 32'h0, "no fatal error after a clear");
    @(negedge clk);
    ecc_report.fatal = 1'b1;
    ecc_report.fatal_array = 2'd1;
    ecc_report.fatal_address = 9'h1A5;
    @(negedge clk);
    ecc_report.fatal_array = 2'd2;
    ecc_report.fatal_address = 9'h003;
    @(negedge clk);
    ecc_report.fatal = 1'b0;
    repeat (2) @(negedge clk);
    expect_value(AddrStatus, FatalMask, FatalMask, "fatal error");
    expect_value(AddrEccErrorInfo, '1, 32'h0001_01A5, "first fatal error kept");
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = AddrCtrl;
    pwdata = 32'h0000_0002;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    ecc_report.fatal = 1'b1;
    ecc_report.fatal_array = 2'd0;
    ecc_report.fatal_address = 9'h0FE;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    ecc_report.fatal = 1'b0;
    repeat (2) @(negedge clk);
    expect_value(AddrStatus, FatalMask, FatalMask, "fatal error in the cycle of a clear");
    expect_value(AddrEccErrorInfo, '1, 32'h0000_00FE, "fatal error in the cycle of a clear");
    write_reg(AddrCtrl, 32'h0000_0002);
    expect_value(AddrStatus, FatalMask, 32'h0, "fatal error cleared");
    expect_value(AddrEccErrorInfo, '1, 32'h0, "fatal error cleared");

    // Multi-step ECC counters and the corrupted-fragment counter
    @(negedge clk);
    ecc_report.corrected = 3'd5;
    ecc_report.uncorrectable = 3'd2;
    corrupt_pulse = 1'b1;
    @(negedge clk);
    ecc_report.corrected = 3'd7;
    ecc_report.uncorrectable = 3'd0;
    @(negedge clk);
    ecc_report.corrected = 3'd0;
    repeat (2) @(negedge clk);
    expect_value(AddrEccCorrected, '1, 32'd12, "corrected codewords");
    expect_value(AddrEccUncorrectable, '1, 32'd2, "uncorrectable codewords");
    expect_value(AddrChip + 12'(128 * 2 + 4 * CntFragmentsCorrupted), '1, 32'd1,
                 "corrupted fragment");

    // Status levels and the lost-page mirror, which a clear leaves alone
    @(negedge clk);
    ecc_report.pages_lost = 10'd321;
    ecc_report.guarantee_at_risk = 1'b1;
    write_reg(AddrCtrl, 32'h0000_0002);
    expect_value(AddrPagesLost, '1, 32'd321, "lost pages after a clear");
    expect_value(AddrStatus, 32'h0000_0020, 32'h0000_0020, "guarantee at risk");
    directed_ecc = 1'b0;
  endtask

  // Register header: every offset it names against the register map above, and the reset
  // values and field masks it gives against reads and writes through the bus
  typedef struct {
    string name;
    logic [11:0] address;
    string reset_name;
  } map_row_t;

  logic [31:0] header[string];
  int unsigned header_checks = 0;

  function automatic void read_header();
    int file;
    string line;
    string name;
    string text;
    logic [31:0] value;
    file = $fopen("sw/gld_regs.h", "r");
    if (file == 0) begin
      $error("the register header sw/gld_regs.h cannot be opened");
      errors++;
      return;
    end
    while ($fgets(line, file) != 0) begin
      if ($sscanf(line, "#define %s %s", name, text) == 2 && text.len() > 3 &&
          text.substr(0, 1) == "0x" && text[text.len()-1] == "u") begin
        if ($sscanf(text.substr(2, text.len() - 2), "%h", value) == 1) begin
          header[name] = value;
        end
      end
    end
    $fclose(file);
  endfunction

  function automatic logic [31:0] header_value(string name);
    if (!header.exists(name)) begin
      $error("the register header has no %s", name);
      errors++;
      return 'x;
    end
    return header[name];
  endfunction

  task automatic header_sweep();
    map_row_t rows[$];
    bit listed[string];
    rows.push_back('{"ID", AddrId, "ID_RESET"});
    rows.push_back('{"CTRL", AddrCtrl, "CTRL_RESET"});
    rows.push_back('{"STATUS", AddrStatus, "STATUS_RESET"});
    rows.push_back('{"OCCUPANCY", AddrOccupancy, "OCCUPANCY_RESET"});
    rows.push_back('{"TIMEOUT", 12'h010, "TIMEOUT_RESET"});
    rows.push_back('{"FILTER", 12'h014, "FILTER_RESET"});
    rows.push_back('{"QUOTA", 12'h018, "QUOTA_RESET"});
    rows.push_back('{"CREDIT", 12'h01C, "CREDIT_RESET"});
    rows.push_back('{"BUSY_PAGES", 12'h020, "BUSY_PAGES_RESET"});
    rows.push_back('{"BUSY_ENTRIES", 12'h024, "BUSY_ENTRIES_RESET"});
    rows.push_back('{"STATUS_PERIOD", 12'h028, "STATUS_PERIOD_RESET"});
    rows.push_back('{"HEALTH", 12'h02C, "HEALTH_RESET"});
    rows.push_back('{"LOCK_LOSS_LIMIT", 12'h030, "LOCK_LOSS_LIMIT_RESET"});
    rows.push_back('{"UPLINK_MAP", AddrUplinkMap, "UPLINK_MAP_RESET"});
    rows.push_back('{"ECC_INJECT", AddrEccInject, "ECC_INJECT_RESET"});
    rows.push_back('{"ECC_ERROR_INFO", AddrEccErrorInfo, "ECC_ERROR_INFO_RESET"});
    rows.push_back('{"PAGES_LOST", AddrPagesLost, "PAGES_LOST_RESET"});
    rows.push_back('{"UPLINK_CTRL", AddrUplinkCtrl, "UPLINK_CTRL_RESET"});
    rows.push_back('{"TRIGGERS_ACCEPTED", AddrTriggersAccepted, "COUNTER_RESET"});
    rows.push_back('{"TRIGGERS_REJECTED", AddrTriggersRejected, "COUNTER_RESET"});
    rows.push_back('{"EVENTS_SENT", AddrEventsSent0, "COUNTER_RESET"});
    rows.push_back('{"UPLINK_WORDS", AddrUplinkWords0, "COUNTER_RESET"});
    rows.push_back('{"BUSY_CYCLES", AddrBusyCycles, "COUNTER_RESET"});
    rows.push_back('{"MONITOR_PACKETS", AddrMonitorPackets, "COUNTER_RESET"});
    rows.push_back('{"TMR_CORRECTIONS", AddrTmrCorrections, "COUNTER_RESET"});
    rows.push_back('{"ECC_CORRECTED", AddrEccCorrected, "COUNTER_RESET"});
    rows.push_back('{"ECC_UNCORRECTABLE", AddrEccUncorrectable, "COUNTER_RESET"});
    rows.push_back('{"EVENTS_SENT_1", AddrEventsSent1, "COUNTER_RESET"});
    rows.push_back('{"UPLINK_WORDS_1", AddrUplinkWords1, "COUNTER_RESET"});
    rows.push_back('{"EVENTS_DISCARDED_0", AddrEventsDiscarded0, "COUNTER_RESET"});
    rows.push_back('{"EVENTS_DISCARDED_1", AddrEventsDiscarded1, "COUNTER_RESET"});
    rows.push_back('{"CHIP_COUNTERS", AddrChip, "COUNTER_RESET"});
    rows.push_back('{"CAM_BASE", AddrCam, "CAM_RESET"});

    read_header();
    foreach (rows[i]) begin
      automatic string offset_name = {"GLD_", rows[i].name, "_OFFSET"};
      listed[offset_name] = 1'b1;
      if (header_value(offset_name) !== 32'(rows[i].address)) begin
        $error("header %s is %h, the register map has %h", offset_name, header[offset_name],
               rows[i].address);
        errors++;
      end
      expect_value(rows[i].address, '1, header_value({"GLD_", rows[i].reset_name}),
                   {rows[i].name, " reset value from the header"});
      header_checks++;
    end
    foreach (header[name]) begin
      if (name.len() > 7 && name.substr(name.len() - 7, name.len() - 1) == "_OFFSET" &&
          !listed.exists(name)) begin
        $error("header %s = %h is not in the register map", name, header[name]);
        errors++;
      end
    end

    // Field masks of the new registers, written with every bit set
    write_reg(AddrUplinkMap, 32'hFFFF_FFFF);
    expect_value(AddrUplinkMap, '1, header_value("GLD_UPLINK_MAP_MAP_MASK"), "UPLINK_MAP fields");
    write_reg(AddrUplinkCtrl, 32'hFFFF_FFFF);
    expect_value(AddrUplinkCtrl, '1, header_value("GLD_UPLINK_CTRL_MONITOR_MASK") |
                 header_value("GLD_UPLINK_CTRL_ENABLE_MASK"), "UPLINK_CTRL fields");
    if (header_value("GLD_UPLINK_CTRL_RESET") !== header_value("GLD_UPLINK_CTRL_ENABLE_MASK") ||
        header_value("GLD_ID_RESET") !== BlockId) begin
      $error("header: UPLINK_CTRL does not reset with both uplinks enabled, or ID is not %h",
             BlockId);
      errors++;
    end
    write_reg(AddrUplinkMap, 32'h0);
    write_reg(AddrUplinkCtrl, UplinkCtrlReset);
    header_checks += 3;
  endtask

  // An access whose pslverr the caller checks
  task automatic apb_result(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobes, input logic expected_error,
                            input string what);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobes : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1ns;
    if (pslverr !== expected_error) begin
      $error("%s: 0x%03h pslverr %b, expected %b", what, address, pslverr, expected_error);
      errors++;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_maps(input logic [15:0] now, input logic [15:0] bank0,
                             input logic [15:0] bank1, input string what);
    if (cfg_now.uplink_map !== now || cfg_epoch[0].uplink_map !== bank0 ||
        cfg_epoch[1].uplink_map !== bank1) begin
      $error("%s: maps now %h banks %h %h, expected %h %h %h", what, cfg_now.uplink_map,
             cfg_epoch[0].uplink_map, cfg_epoch[1].uplink_map, now, bank0, bank1);
      errors++;
    end
  endtask

  task automatic wait_commit_taken();
    repeat (200) begin
      if (!commit_pending) break;
      @(negedge clk);
    end
    if (commit_pending) begin
      $error("a commit is still pending after 200 cycles");
      errors++;
    end
  endtask

  // UPLINK_MAP is shadowed and goes to the idle bank at a commit, so events of the running
  // epoch keep their map
  int unsigned map_commits = 0;

  task automatic uplink_map_epochs();
    logic running;
    wait_commit_taken();
    expect_maps(16'h0000, 16'h0000, 16'h0000, "out of reset");
    apb_result(1'b1, AddrUplinkMap, 32'hFFFF_AAAA, 4'hF, 1'b0, "map write");
    expect_value(AddrUplinkMap, '1, 32'h0000_AAAA, "map written, reserved bits ignored");
    repeat (4) @(negedge clk);
    expect_maps(16'h0000, 16'h0000, 16'h0000, "map in the shadow only");

    running = epoch;
    write_reg(AddrCtrl, 32'h0000_0001);
    if (running == 1'b0) begin
      expect_maps(16'hAAAA, 16'h0000, 16'hAAAA, "map in the idle bank at the commit");
    end else begin
      expect_maps(16'hAAAA, 16'hAAAA, 16'h0000, "map in the idle bank at the commit");
    end
    wait_commit_taken();
    if (epoch == running || cfg_epoch[epoch].uplink_map !== 16'hAAAA ||
        cfg_epoch[running].uplink_map !== 16'h0000) begin
      $error("after the epoch change: epoch %b, banks %h %h", epoch, cfg_epoch[0].uplink_map,
             cfg_epoch[1].uplink_map);
      errors++;
    end
    map_commits++;

    // Byte strobes, and a write with none
    apb_result(1'b1, AddrUplinkMap, 32'h1234_5655, 4'b0001, 1'b0, "map low byte");
    expect_value(AddrUplinkMap, '1, 32'h0000_AA55, "map low byte");
    apb_result(1'b1, AddrUplinkMap, 32'h0000_0F00, 4'b0000, 1'b0, "map with no strobe");
    expect_value(AddrUplinkMap, '1, 32'h0000_AA55, "map with no strobe");
    apb_result(1'b1, AddrUplinkMap, 32'h0000_3C00, 4'b1110, 1'b0, "map high byte");
    expect_value(AddrUplinkMap, '1, 32'h0000_3C55, "map high byte");

    // A second commit: the bank of the old epoch keeps 0xAAAA until its own commit
    running = epoch;
    write_reg(AddrCtrl, 32'h0000_0001);
    if (cfg_now.uplink_map !== 16'h3C55 || cfg_epoch[!running].uplink_map !== 16'h3C55 ||
        cfg_epoch[running].uplink_map !== 16'hAAAA) begin
      $error("second commit: now %h banks %h %h", cfg_now.uplink_map, cfg_epoch[0].uplink_map,
             cfg_epoch[1].uplink_map);
      errors++;
    end
    wait_commit_taken();
    map_commits++;

    // Back to one uplink, committed twice to reach both banks
    write_reg(AddrUplinkMap, 32'h0);
    repeat (2) begin
      write_reg(AddrCtrl, 32'h0000_0001);
      wait_commit_taken();
      map_commits++;
    end
    expect_maps(16'h0000, 16'h0000, 16'h0000, "reset map committed twice");
  endtask

  // UPLINK_CTRL acts on the edge that completes its write, follows no commit and survives a
  // counter clear
  int unsigned control_checks = 0;

  task automatic expect_control(input logic monitor, input logic [1:0] enable, input string what);
    if (uplink_ctrl.monitor !== monitor || uplink_ctrl.enable !== enable) begin
      $error("%s: uplink_ctrl %p, expected monitor %b enable %b", what, uplink_ctrl, monitor,
             enable);
      errors++;
    end
    control_checks++;
  endtask

  task automatic control_write_edge(input logic [31:0] data, input logic before_monitor,
                                    input logic [1:0] before_enable, input logic monitor,
                                    input logic [1:0] enable, input string what);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = AddrUplinkCtrl;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    expect_control(before_monitor, before_enable, {what, ", in the access phase"});
    @(posedge clk);
    #1ns;
    expect_control(monitor, enable, {what, ", after the completing edge"});
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic uplink_control();
    logic running;
    expect_control(1'b0, 2'b11, "out of reset");
    expect_value(AddrUplinkCtrl, '1, 32'h0000_0300, "out of reset");
    control_write_edge(32'h0000_0001, 1'b0, 2'b11, 1'b1, 2'b00, "monitor 1, both disabled");
    expect_value(AddrUplinkCtrl, '1, 32'h0000_0001, "monitor 1, both disabled");
    control_write_edge(32'hFFFF_FFFF, 1'b1, 2'b00, 1'b1, 2'b11, "every bit written");
    expect_value(AddrUplinkCtrl, '1, 32'h0000_0301, "every bit written");
    control_write_edge(32'h0000_0200, 1'b1, 2'b11, 1'b0, 2'b10, "uplink 0 disabled");
    expect_value(AddrUplinkCtrl, '1, 32'h0000_0200, "uplink 0 disabled");

    // Byte strobes
    apb_result(1'b1, AddrUplinkCtrl, 32'h0000_0101, 4'b0001, 1'b0, "monitor byte");
    expect_value(AddrUplinkCtrl, '1, 32'h0000_0201, "monitor byte alone");
    apb_result(1'b1, AddrUplinkCtrl, 32'h0000_0100, 4'b0010, 1'b0, "enable byte");
    expect_value(AddrUplinkCtrl, '1, 32'h0000_0101, "enable byte alone");
    expect_control(1'b1, 2'b01, "after the strobed writes");

    // A commit, its epoch change and a counter clear leave it alone
    wait_commit_taken();
    running = epoch;
    apb_result(1'b1, AddrCtrl, 32'h0000_0003, 4'hF, 1'b0, "commit and clear");
    expect_control(1'b1, 2'b01, "at a commit and a clear");
    wait_commit_taken();
    if (epoch == running) begin
      $error("the commit was not taken");
      errors++;
    end
    expect_control(1'b1, 2'b01, "after the epoch change");
    expect_value(AddrUplinkCtrl, '1, 32'h0000_0101, "after the epoch change");

    // Refused accesses leave it alone
    apb_result(1'b1, AddrUplinkCtrl + 12'h1, 32'h0000_0000, 4'hF, 1'b1, "misaligned");
    apb_result(1'b1, AddrCfgFirst, 32'h0000_0000, 4'hF, 1'b1, "illegal TIMEOUT");
    expect_control(1'b1, 2'b01, "after refused writes");
    write_reg(AddrUplinkCtrl, UplinkCtrlReset);
    expect_control(1'b0, 2'b11, "back to the reset value");
  endtask

  // One copy of UPLINK_CTRL flipped: the outputs hold and the copy is repaired
  task automatic uplink_control_flip();
    gld_uplink_ctrl_t copy;
    @(negedge clk);
    copy = u_dut.u_control.u_tmr_uplink_ctrl.copies[2];
    copy.enable[1] = !copy.enable[1];
    u_dut.u_control.u_tmr_uplink_ctrl.copies[2] <= copy;
    own_flips++;
    #1ns;
    if (u_dut.u_control.u_tmr_uplink_ctrl.mismatch !== 1'b1) begin
      $error("flipped UPLINK_CTRL copy: no mismatch");
      errors++;
    end
    expect_control(1'b0, 2'b11, "one copy flipped");
    @(posedge clk);
    #1ns;
    if (tmr_mismatch !== 1'b1 || u_dut.u_control.u_tmr_uplink_ctrl.mismatch !== 1'b0) begin
      $error("flipped UPLINK_CTRL copy: tmr_mismatch %b and copy mismatch %b after the edge",
             tmr_mismatch, u_dut.u_control.u_tmr_uplink_ctrl.mismatch);
      errors++;
    end
    expect_control(1'b0, 2'b11, "copy repaired");
  endtask

  // Uplink counters from fixed pulse trains
  int unsigned uplink_counter_checks = 0;

  task automatic expect_uplink_counters(input logic [31:0] sent0, input logic [31:0] words0,
                                        input logic [31:0] sent1, input logic [31:0] words1,
                                        input logic [31:0] discarded0,
                                        input logic [31:0] discarded1, input string what);
    expect_value(AddrEventsSent0, '1, sent0, {what, ", EVENTS_SENT[0]"});
    expect_value(AddrUplinkWords0, '1, words0, {what, ", UPLINK_WORDS[0]"});
    expect_value(AddrEventsSent1, '1, sent1, {what, ", EVENTS_SENT[1]"});
    expect_value(AddrUplinkWords1, '1, words1, {what, ", UPLINK_WORDS[1]"});
    expect_value(AddrEventsDiscarded0, '1, discarded0, {what, ", EVENTS_DISCARDED[0]"});
    expect_value(AddrEventsDiscarded1, '1, discarded1, {what, ", EVENTS_DISCARDED[1]"});
    uplink_counter_checks++;
  endtask

  task automatic uplink_counters();
    directed_uplink = 1'b1;
    write_reg(AddrCtrl, 32'h0000_0002);
    expect_uplink_counters(0, 0, 0, 0, 0, 0, "after a clear");

    for (int unsigned i = 0; i < 40; i++) begin
      @(negedge clk);
      uplink_counts = '0;
      uplink_counts[0].event_sent = (i < 3);
      uplink_counts[1].event_sent = (i % 5 == 0) && (i < 25);
      uplink_counts[0].uplink_word = (i < 17);
      uplink_counts[1].uplink_word = (i >= 3) && (i < 32);
      uplink_counts[0].event_discarded = (i == 4) || (i == 9);
      uplink_counts[1].event_discarded = (i >= 10) && (i < 17);
    end
    @(negedge clk);
    uplink_counts = '0;
    expect_uplink_counters(3, 17, 5, 29, 2, 7, "fixed pulse trains");
    foreach (UplinkUntouched[i]) begin
      expect_value(UplinkUntouched[i], '1, 32'd0, "a counter the uplinks do not step");
    end

    // The new counters are read only
    apb_result(1'b1, AddrEventsSent1, 32'h1, 4'hF, 1'b1, "EVENTS_SENT[1] write");
    apb_result(1'b1, AddrUplinkWords1, 32'h1, 4'hF, 1'b1, "UPLINK_WORDS[1] write");
    apb_result(1'b1, AddrEventsDiscarded0, 32'h1, 4'hF, 1'b1, "EVENTS_DISCARDED[0] write");
    apb_result(1'b1, AddrEventsDiscarded1, 32'h1, 4'hF, 1'b1, "EVENTS_DISCARDED[1] write");
    expect_uplink_counters(3, 17, 5, 29, 2, 7, "after refused writes");

    // Every pulse in the cycle of the clear write is lost, and the next one counts
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = AddrCtrl;
    pwdata = 32'h0000_0002;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    uplink_counts = '1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    uplink_counts = '1;
    @(negedge clk);
    uplink_counts = '0;
    expect_uplink_counters(1, 1, 1, 1, 1, 1, "pulses at the clear and one cycle after");
    directed_uplink = 1'b0;
  endtask

  // The scenario for the registers of two uplinks
  task automatic uplink_scenario();
    quiet_inputs = 1'b1;
    directed_ecc = 1'b1;
    ecc_report = '0;
    buffer_take = 1'b0;
    header_sweep();
    uplink_control();
    uplink_control_flip();
    uplink_map_epochs();
    uplink_counters();
    quiet_inputs = 1'b0;
    directed_ecc = 1'b0;

    // The model goes on checking with the new registers in random traffic
    count_traffic = 1'b1;
    random_accesses(1500);
    clear_with_increments();
    random_accesses(500);
    count_traffic = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    string scenario;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 200000;
    end
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "random";
    end
    if (scenario != "random" && scenario != "uplink") begin
      $fatal(1, "unknown scenario %s", scenario);
    end
    for (int unsigned c = 0; c < NumChips; c++) begin
      health[c] = HealthNormal;
    end

    // An access held through reset completes on the first edge after it
    #1ns rst_n = 1'b0;
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = AddrCfgFirst;
    pwdata = 32'h0000_1234;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) @(negedge clk);
    if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) begin
      $error("APB outputs active in reset");
      errors++;
    end
    rst_n = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    first_cycle_accesses++;
    read_reg(AddrCfgFirst);

    // Reset values, access types and illegal values
    read_every_register();
    directed_accesses();

    // Reset in mid-access, then every reset value again
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = AddrCfgFirst + 12'h004;
    pwdata = 32'h0123_0005;
    pstrb  = 4'hF;
    @(negedge clk);
    rst_n   = 1'b0;
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    read_every_register();

    if (scenario == "uplink") begin
      uplink_scenario();
      $display("header checks %0d, UPLINK_CTRL output checks %0d, map commits %0d",
               header_checks, control_checks, map_commits);
      $display("uplink counter checks %0d, UPLINK_CTRL writes %0d, accesses %0d, commits %0d",
               uplink_counter_checks, uplink_ctrl_writes, accesses, commits);
      if (header_checks < 36 || control_checks < 14 || map_commits != 4 ||
          uplink_counter_checks != 4 || own_flips != 1 || uplink_ctrl_writes < 15) begin
        $error("a planned case never ran");
        errors++;
      end
      if (errors != 0) begin
        $fatal(1, "%0d errors", errors);
      end
      $display("TEST PASSED");
      $finish;
    end

    // Commits against the core's epoch
    repeat (12) begin
      commit_sequence();
    end
    repeat (6) begin
      cam_sequence();
    end

    // Error correction registers
    ecc_registers();

    // Upset counter and the registers' own flag
    upset_counting();
    write_reg(AddrCtrl, 32'h0000_0500);
    own_flag_flip();
    write_reg(AddrCtrl, 32'h0000_0000);
    own_flag_flip();

    // Counters with reads between increments from every source
    count_traffic = 1'b1;
    random_accesses(300);
    repeat (4) begin
      clear_with_increments();
      random_accesses(100);
    end

    // Large steps wrap the 32-bit counters
    big_steps = 1'b1;
    every_source = 1'b1;
    repeat (5000) begin
      read_reg(AddrChip + 12'(128 * $urandom_range(3) + 4 * $urandom_range(4, 7)));
    end
    big_steps = 1'b0;
    every_source = 1'b0;
    clear_with_increments();

    // Everything at random
    random_accesses(3000);
    count_traffic = 1'b0;
    repeat (4) @(negedge clk);

    $display("accesses %0d, errors %0d, illegal writes %0d, commits %0d refused %0d drained %0d",
             accesses, slave_errors, illegal_writes, commits, commits_refused, pending_clears);
    $display("clears %0d, counter reads %0d, counter wraps %0d", clears, counter_reads,
             counter_wraps);
    $display("CAM writes %0d refused %0d, loads %0d (%0d empty), reads through staging %0d",
             cam_writes, cam_refused, cam_loads, cam_loads_empty, cam_reads_staged);
    $display("CAM reads of loaded entries %0d", cam_reads_loaded);
    $display("upset flag cycles counted %0d, nonzero TMR_CORRECTIONS reads %0d", tmr_counts,
             tmr_reads_set);
    $display("CTRL copies flipped %0d, cycles with the registers' own flag %0d", own_flips,
             own_flag_cycles);
    $display("injections taken %0d, replaced %0d, write over take %0d", injects_taken,
             injects_replaced, inject_write_wins);
    $display("reclaims cleared %0d, set on a rebuild edge %0d", reclaims_cleared,
             reclaim_write_wins);
    $display("fatal errors recorded %0d, kept at a clear %0d, ECC steps above one %0d",
             fatal_records, fatal_kept_at_clear, ecc_multi_steps);
    $display("UPLINK_CTRL writes %0d", uplink_ctrl_writes);
    if (own_flag_cycles != own_flips) begin
      $error("tmr_mismatch high in %0d cycles for %0d flipped copies", own_flag_cycles, own_flips);
      errors++;
    end
    if (illegal_writes < 8 || commits < 12 || commits_refused < 8 || pending_clears < 10 ||
        clears < 5 || counter_reads < 1000 || counter_wraps == 0 || first_cycle_accesses == 0 ||
        cam_refused < 6 || cam_loads < 12 || cam_loads_empty == 0 || cam_reads_staged < 12 ||
        cam_reads_loaded < 12 || tmr_counts < 100 || tmr_reads_set < 10 || own_flips < 2 ||
        injects_taken < 10 || injects_replaced < 5 || inject_write_wins == 0 ||
        reclaims_cleared < 5 || reclaim_write_wins == 0 || fatal_records < 5 ||
        fatal_kept_at_clear < 2 || ecc_multi_steps < 100 || uplink_ctrl_writes < 5) begin
      $error("a planned case never ran");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
