// Registers and counters
//
// An APB4 slave with no wait state. We decode the address here, merge the write data with the
// old word under the strobes, and refuse an unmapped address as well as a write to a read-only
// register, an illegal configuration, a second commit or a write to a full CAM queue. The
// configuration shadow and commit, the CAM staging queue, the control registers and the counters
// and status sit in modules of their own, and reads go through one-hot selects decoded in the
// setup phase.
module gld_regs
  import gld_pkg::*;
  import gld_regs_pkg::*;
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
    output logic        ecc_inject_written,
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

  // Write merge
  logic [ApbDataW-1:0] inject_word;
  logic [ApbDataW-1:0] uplink_ctrl_word;
  logic [CfgWords-1:0][ApbDataW-1:0] cfg_words;
  logic [CfgWords-1:0] cfg_selected;
  logic [ApbDataW-1:0] cfg_addressed_word;
  logic commit;
  logic counter_clear;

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
      current_word = cfg_addressed_word;
    end
  end

  assign written_word = (current_word & ~strobe_mask) | (pwdata & strobe_mask);

  // CTRL.COMMIT reads as zero, so the bit is taken from the write data alone and the read of the
  // old word stays off the error decode
  assign commit_bit = is_ctrl && pwdata[CtrlCommit] && strobe_mask[CtrlCommit];

  // Refusal
  assign error = !mapped || (pwrite && (read_only || illegal || (commit_bit && commit_pending)
      || (is_cam && staging_full)));
  assign write_ok = access && pwrite && !error;
  assign commit = write_ok && commit_bit;

  // Read select
  //
  // APB holds paddr from the setup phase through the access phase, so we decode it on every edge
  // into one-hot selects and read through them. This keeps the input delay of paddr and its
  // decode off prdata. The CAMs take the index in the setup phase instead and answer from a
  // register of their own in the access phase, so no path runs through a CAM and the read mux in
  // one cycle. The selects have no reset, because an access held through reset completes on the
  // first edge after it and must find them loaded. They are not protected, since they are
  // reloaded on every edge and hold nothing beyond one transfer.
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

  assign cam_read_index = read_select_next.cam_index;

  // Configuration and commit
  logic config_mismatch;

  gld_regs_config #(
      .cfg_t(cfg_t)
  ) u_config (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .strobe_mask     (strobe_mask),
      .written_word    (written_word),
      .is_cfg          (is_cfg),
      .write_ok        (write_ok),
      .commit          (commit),
      .refused         (pslverr),
      .epoch           (epoch),
      .old_epoch_open  (old_epoch_open),
      .sched_epoch_busy(sched_epoch_busy),
      .cfg_words       (cfg_words),
      .cfg_selected    (cfg_selected),
      .addressed_word  (cfg_addressed_word),
      .illegal         (illegal),
      .cfg_epoch       (cfg_epoch),
      .cfg_now         (cfg_now),
      .commit_pending  (commit_pending),
      .mismatch        (config_mismatch)
  );

  // CAM staging
  logic cam_mismatch;

  gld_regs_cam_staging #(
      .cam_entry_t(cam_entry_t),
      .cam_load_t (cam_load_t)
  ) u_cam_staging (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (access),
      .is_cam        (is_cam),
      .write_ok      (write_ok),
      .commit        (commit),
      .refused       (pslverr),
      .epoch         (epoch),
      .cam_chip      (cam_chip),
      .cam_index     (cam_index),
      .written_word  (written_word),
      .read_chip     (read_select.cam_chip),
      .read_index    (read_select.cam_index),
      .cam_read_entry(cam_read_entry),
      .cam_word      (cam_word),
      .staging_full  (staging_full),
      .cam_load_valid(cam_load_valid),
      .cam_load      (cam_load),
      .mismatch      (cam_mismatch)
  );

  // Control registers
  logic control_mismatch;

  gld_regs_control #(
      .ecc_inject_t (ecc_inject_t),
      .uplink_ctrl_t(uplink_ctrl_t)
  ) u_control (
      .clk             (clk),
      .rst_n           (rst_n),
      .is_ctrl         (is_ctrl),
      .is_ecc_inject   (is_ecc_inject),
      .is_uplink_ctrl  (is_uplink_ctrl),
      .write_ok        (write_ok),
      .commit          (commit),
      .refused         (pslverr),
      .written_word    (written_word),
      .rebuild         (ecc_report.rebuild),
      .ecc_inject_taken(ecc_inject_taken),
      .ctrl_word       (ctrl_word),
      .inject_word     (inject_word),
      .uplink_ctrl_word(uplink_ctrl_word),
      .reclaim         (reclaim),
      .chip_reset      (chip_reset),
      .force_quarantine(force_quarantine),
      .release_request (release_request),
      .counter_clear   (counter_clear),
      .commit_request  (commit_request),
      .ecc_inject      (ecc_inject),
      .inject_written  (ecc_inject_written),
      .uplink_ctrl     (uplink_ctrl),
      .mismatch        (control_mismatch)
  );

  // Counters and status
  logic [NumChips-1:0][ChipCounters-1:0][CounterW-1:0] chip_value;
  logic [AllGlobal-1:0][CounterW-1:0] global_value;
  logic [ApbDataW-1:0] status_word;
  logic [ApbDataW-1:0] occupancy_word;
  logic [ApbDataW-1:0] error_info_word;
  logic [ApbDataW-1:0] pages_lost_word;
  logic status_mismatch;

  gld_regs_status #(
      .counts_t       (counts_t),
      .global_counts_t(global_counts_t),
      .ecc_report_t   (ecc_report_t),
      .uplink_counts_t(uplink_counts_t),
      .CountSources   (CountSources),
      .FullSources    (FullSources)
  ) u_status (
      .clk               (clk),
      .rst_n             (rst_n),
      .chip_counts       (chip_counts),
      .global_counts     (global_counts),
      .uplink_counts     (uplink_counts),
      .ecc_report        (ecc_report),
      .tmr_mismatch_units(tmr_mismatch_units),
      .counter_clear     (counter_clear),
      .commit_pending    (commit_pending),
      .busy              (busy),
      .epoch             (epoch),
      .link_locked       (link_locked),
      .health            (health),
      .open_entries      (open_entries),
      .used_pages        (used_pages),
      .chip_value        (chip_value),
      .global_value      (global_value),
      .status_word       (status_word),
      .occupancy_word    (occupancy_word),
      .error_info_word   (error_info_word),
      .pages_lost_word   (pages_lost_word),
      .mismatch          (status_mismatch)
  );

  // Read data
  logic [NumChips-1:0][ApbDataW-1:0] chip_word;
  logic [ApbDataW-1:0] read_word;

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

  assign any_mismatch = config_mismatch || cam_mismatch || control_mismatch || status_mismatch;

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

  commit_bit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_bit == (is_ctrl && written_word[CtrlCommit]));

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
      read_by_address = cfg_addressed_word;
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
`endif

endmodule
