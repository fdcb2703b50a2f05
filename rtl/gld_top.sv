// Gilding-EVB top level
//
// Four chip receive paths feed the event core (table, matcher, health) and the shared
// fragment buffer. The uplink unit formats the released events of each uplink and the
// monitoring packets onto two uplinks. The registers drive both configuration epochs and the
// uplink control and collect every counter. Control state is held in protected registers, and
// their upset flags are counted at the registers.
module gld_top
  import gld_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Chip links
    input  logic [NumChips-1:0][LinkW-1:0] link_data,
    input  logic [NumChips-1:0]            link_valid,
    output logic [NumChips-1:0]            resync_req,

    // Timing interface
    input  logic             l1a_valid,
    input  logic [L1IdW-1:0] l1a_id,
    input  logic [BcidW-1:0] l1a_bcid,
    output logic             busy,

    // Uplinks
    output logic [NumUplinks-1:0][UpW-1:0] up_data,
    output logic [NumUplinks-1:0]          up_valid,
    input  logic [NumUplinks-1:0]          up_ready,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [  ApbAddrW-1:0] paddr,
    input  logic [  ApbDataW-1:0] pwdata,
    input  logic [ApbDataW/8-1:0] pstrb,
    output logic [  ApbDataW-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  // Reset
  logic core_rst_n;

  // Configuration
  gld_cfg_t [1:0] cfg_epoch;
  gld_cfg_t cfg_now;
  logic commit_request;
  logic epoch;
  logic old_epoch_open;
  logic [1:0] sched_epoch_busy;
  logic [NumChips-1:0] chip_reset;
  logic [NumChips-1:0] force_quarantine;
  logic [NumChips-1:0] release_request;

  // Hot-pixel CAMs
  logic commit_pending;
  logic [CamIndexW-1:0] cam_read_index;
  gld_cam_entry_t [NumChips-1:0] cam_read_entry;
  logic cam_load_valid;
  gld_cam_load_t cam_load;

  // Receive paths
  logic [NumChips-1:0] block_valid;
  gld_block_t [NumChips-1:0] block;
  gld_link_status_t [NumChips-1:0] link_status;
  gld_link_status_t [NumChips-1:0] health_status;
  logic [NumChips-1:0] link_locked;
  logic [NumChips-1:0] bind_req_valid;
  logic [NumChips-1:0] bind_req_ready;
  gld_bind_req_t [NumChips-1:0] bind_req;
  logic [NumChips-1:0] bind_rsp_valid;
  gld_bind_rsp_t [NumChips-1:0] bind_rsp;
  logic [NumChips-1:0] parse_token_valid;
  gld_token_t [NumChips-1:0] parse_token;
  logic [NumChips-1:0] filter_token_valid;
  logic [NumChips-1:0] filter_token_ready;
  gld_token_t [NumChips-1:0] filter_token;
  logic [NumChips-1:0] readback_valid;
  gld_readback_t [NumChips-1:0] readback;
  logic [NumChips-1:0] crc_error_seen;

  // Event core and buffer
  logic trigger_valid;
  gld_trigger_t trigger;
  logic [NumChips-1:0] writer_active;
  logic [NumChips-1:0][EntryW-1:0] writer_entry;
  logic [NumChips-1:0] writer_truncate;
  logic done_valid;
  gld_done_t done;
  logic [NumUplinks-1:0] release_valid;
  logic [NumUplinks-1:0] release_ready;
  gld_release_t [NumUplinks-1:0] release_event;
  gld_health_e [NumChips-1:0] health;
  logic [NumChips-1:0][ResyncCountW-1:0] resync_count;
  logic [EntryCountW-1:0] open_entries;
  logic [PageCountW-1:0] used_pages;
  logic trigger_accepted;
  logic trigger_rejected;

  // Schedulers, one descriptor port and a reader per uplink
  logic desc_req_valid;
  gld_desc_req_t desc_req;
  logic desc_rsp_valid;
  gld_desc_t desc_rsp;
  logic desc_rsp_corrupt;
  logic [NumUplinks-1:0] read_cmd_valid;
  logic [NumUplinks-1:0] read_cmd_ready;
  gld_read_cmd_t [NumUplinks-1:0] read_cmd;
  logic [NumUplinks-1:0] read_valid;
  logic [NumUplinks-1:0] read_ready;
  logic [NumUplinks-1:0][UpW-1:0] read_data;
  logic [NumUplinks-1:0] read_corrupt;
  logic [NumUplinks-1:0] read_fetched;
  logic monitor_packet;

  // Uplink control and counts
  gld_uplink_ctrl_t uplink_ctrl;
  gld_uplink_counts_t [NumUplinks-1:0] uplink_counts;

  // Error correction
  gld_ecc_inject_t ecc_inject;
  logic ecc_inject_written;
  logic ecc_inject_taken;
  logic reclaim;
  gld_ecc_report_t ecc_report;

  // Counters
  gld_chip_counts_t [CounterSources-1:0][NumChips-1:0] chip_counts;
  gld_global_counts_t global_counts;

  // Upset flags
  logic [NumChips-1:0] frontend_mismatch;
  logic [NumChips-1:0] parser_mismatch;
  logic [NumChips-1:0] filter_mismatch;
  logic event_core_mismatch;
  logic frag_buffer_mismatch;
  logic uplink_mismatch;
  logic throttle_mismatch;
  logic regs_mismatch;
  logic glue_mismatch;
  logic tmr_mismatch_units;

  // Reset synchronizer and trigger input register
  gld_glue u_glue (
      .clk          (clk),
      .rst_n        (rst_n),
      .l1a_valid    (l1a_valid),
      .l1a_id       (l1a_id),
      .l1a_bcid     (l1a_bcid),
      .core_rst_n   (core_rst_n),
      .trigger_valid(trigger_valid),
      .trigger      (trigger),
      .tmr_mismatch (glue_mismatch)
  );

  // Per-chip receive paths
  for (genvar chip = 0; chip < NumChips; chip++) begin : g_chip
    gld_link_frontend u_frontend (
        .clk         (clk),
        .rst_n       (core_rst_n),
        .chip_reset  (chip_reset[chip]),
        .link_data   (link_data[chip]),
        .link_valid  (link_valid[chip]),
        .block_valid (block_valid[chip]),
        .block       (block[chip]),
        .status      (link_status[chip]),
        .tmr_mismatch(frontend_mismatch[chip])
    );

    gld_frag_parser u_parser (
        .clk           (clk),
        .rst_n         (core_rst_n),
        .chip_reset    (chip_reset[chip]),
        .block_valid   (block_valid[chip]),
        .block         (block[chip]),
        .locked        (link_status[chip].locked),
        .lock_lost     (link_status[chip].lock_lost),
        .resync_count  (resync_count[chip]),
        .bind_req_valid(bind_req_valid[chip]),
        .bind_req_ready(bind_req_ready[chip]),
        .bind_req      (bind_req[chip]),
        .token_valid   (parse_token_valid[chip]),
        .token         (parse_token[chip]),
        .readback_valid(readback_valid[chip]),
        .readback      (readback[chip]),
        .counts        (chip_counts[SourceParser][chip]),
        .tmr_mismatch  (parser_mismatch[chip])
    );

    gld_hit_filter #(
        .Chip(chip)
    ) u_filter (
        .clk           (clk),
        .rst_n         (core_rst_n),
        .chip_reset    (chip_reset[chip]),
        .cfg_epoch     (cfg_epoch),
        .cam_load_valid(cam_load_valid),
        .cam_load      (cam_load),
        .commit_pending(commit_pending),
        .cam_read_index(cam_read_index),
        .cam_read_entry(cam_read_entry[chip]),
        .in_valid      (parse_token_valid[chip]),
        .in_token      (parse_token[chip]),
        .bind_rsp_valid(bind_rsp_valid[chip]),
        .bind_rsp      (bind_rsp[chip]),
        .out_valid     (filter_token_valid[chip]),
        .out_ready     (filter_token_ready[chip]),
        .out_token     (filter_token[chip]),
        .counts        (chip_counts[SourceFilter][chip]),
        .tmr_mismatch  (filter_mismatch[chip])
    );

    assign link_locked[chip] = link_status[chip].locked;
    assign crc_error_seen[chip] = chip_counts[SourceParser][chip].crc_error;

    // Unknown control blocks count as bit errors for the chip's health too
    always_comb begin
      health_status[chip] = link_status[chip];
      health_status[chip].bit_error = link_status[chip].bit_error || chip_counts[SourceParser][chip].bit_error;
    end

    always_comb begin
      chip_counts[SourceLink][chip] = '0;
      chip_counts[SourceLink][chip].lock_loss = link_status[chip].lock_lost;
      chip_counts[SourceLink][chip].bit_error = link_status[chip].bit_error;
    end
  end

  // Event table, matcher and chip health
  gld_event_core u_event_core (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .cfg_epoch       (cfg_epoch),
      .cfg_now         (cfg_now),
      .commit_request  (commit_request),
      .epoch           (epoch),
      .old_epoch_open  (old_epoch_open),
      .trigger_valid   (trigger_valid),
      .trigger         (trigger),
      .bind_req_valid  (bind_req_valid),
      .bind_req_ready  (bind_req_ready),
      .bind_req        (bind_req),
      .bind_rsp_valid  (bind_rsp_valid),
      .bind_rsp        (bind_rsp),
      .writer_active   (writer_active),
      .writer_entry    (writer_entry),
      .writer_truncate (writer_truncate),
      .done_valid      (done_valid),
      .done            (done),
      .release_valid   (release_valid),
      .release_ready   (release_ready),
      .release_event   (release_event),
      .link_status     (health_status),
      .crc_error       (crc_error_seen),
      .force_quarantine(force_quarantine),
      .release_request (release_request),
      .chip_reset      (chip_reset),
      .health          (health),
      .resync_req      (resync_req),
      .resync_count    (resync_count),
      .open_entries    (open_entries),
      .trigger_accepted(trigger_accepted),
      .trigger_rejected(trigger_rejected),
      .counts          (chip_counts[SourceCore]),
      .tmr_mismatch    (event_core_mismatch)
  );

  // Shared fragment buffer
  gld_frag_buffer u_frag_buffer (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .cfg_now             (cfg_now),
      .chip_reset          (chip_reset),
      .token_valid         (filter_token_valid),
      .token_ready         (filter_token_ready),
      .token               (filter_token),
      .writer_active       (writer_active),
      .writer_entry        (writer_entry),
      .writer_truncate     (writer_truncate),
      .done_valid          (done_valid),
      .done                (done),
      .desc_req_valid      (desc_req_valid),
      .desc_req            (desc_req),
      .desc_rsp_valid      (desc_rsp_valid),
      .desc_rsp            (desc_rsp),
      .read_cmd_valid      (read_cmd_valid),
      .read_cmd_ready      (read_cmd_ready),
      .read_cmd            (read_cmd),
      .read_valid          (read_valid),
      .read_ready          (read_ready),
      .read_data           (read_data),
      .read_corrupt        (read_corrupt),
      .read_fetched        (read_fetched),
      .desc_rsp_corrupt    (desc_rsp_corrupt),
      .used_pages          (used_pages),
      .counts              (chip_counts[SourceBuffer]),
      .second_reader_counts(chip_counts[SourceSecondReader]),
      .descriptor_counts   (chip_counts[SourceDescriptors]),
      .ecc_inject          (ecc_inject),
      .ecc_inject_written  (ecc_inject_written),
      .ecc_inject_taken    (ecc_inject_taken),
      .reclaim             (reclaim),
      .ecc_report          (ecc_report),
      .tmr_mismatch        (frag_buffer_mismatch)
  );

  // Schedulers and formatters of both uplinks
  gld_uplink_sched u_uplink_sched (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .cfg_now         (cfg_now),
      .release_valid   (release_valid),
      .release_ready   (release_ready),
      .release_event   (release_event),
      .desc_req_valid  (desc_req_valid),
      .desc_req        (desc_req),
      .desc_rsp_valid  (desc_rsp_valid),
      .desc_rsp        (desc_rsp),
      .desc_rsp_corrupt(desc_rsp_corrupt),
      .read_cmd_valid  (read_cmd_valid),
      .read_cmd_ready  (read_cmd_ready),
      .read_cmd        (read_cmd),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_data       (read_data),
      .read_corrupt    (read_corrupt),
      .read_fetched    (read_fetched),
      .readback_valid  (readback_valid),
      .readback        (readback),
      .health          (health),
      .link_locked     (link_locked),
      .busy            (busy),
      .used_pages      (used_pages),
      .open_entries    (open_entries),
      .up_data         (up_data),
      .up_valid        (up_valid),
      .up_ready        (up_ready),
      .uplink_ctrl     (uplink_ctrl),
      .uplink_counts   (uplink_counts),
      .epoch_busy      (sched_epoch_busy),
      .monitor_packet  (monitor_packet),
      .counts          (chip_counts[SourceUplink]),
      .tmr_mismatch    (uplink_mismatch)
  );

  // Trigger throttle
  gld_trigger_throttle u_throttle (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .cfg_now     (cfg_now),
      .used_pages  (used_pages),
      .open_entries(open_entries),
      .reclaim     (reclaim),
      .busy        (busy),
      .tmr_mismatch(throttle_mismatch)
  );

  always_comb begin
    global_counts = '0;
    global_counts.trigger_accepted = trigger_accepted;
    global_counts.trigger_rejected = trigger_rejected;
    global_counts.busy_cycle = busy;
    global_counts.monitor_packet = monitor_packet;
  end

  assign tmr_mismatch_units = (frontend_mismatch != '0) || (parser_mismatch != '0)
      || (filter_mismatch != '0) || event_core_mismatch || frag_buffer_mismatch
      || uplink_mismatch || throttle_mismatch || regs_mismatch || glue_mismatch;

  // Registers and counters
  gld_regs #(
      .CountSources(CounterSources),
      .FullSources (FullCounterSources)
  ) u_regs (
      .clk               (clk),
      .rst_n             (core_rst_n),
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
      .tmr_mismatch      (regs_mismatch)
  );

`ifndef SYNTHESIS
  // Addresses refused without a register decode: misaligned, the gaps after UPLINK_MAP and
  // after UPLINK_CTRL up to the global counters, and above the CAM
  localparam logic [ApbAddrW-1:0] AddrConfigEnd = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrEccFirst = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrEccEnd = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrGlobalCounters = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrCamEnd = 12'h800;

  logic [1:0] release_edges;
  logic in_reset;
  logic apb_access;
  logic apb_unlisted;

  // Reset as seen at the ports, left on the second edge after rst_n rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= '0;
    end else begin
      release_edges <= {release_edges[0], 1'b1};
    end
  end

  assign in_reset = !release_edges[1];
  assign apb_access = psel && penable;
  assign apb_unlisted = (paddr[1:0] != 2'b00) || ((paddr >= AddrConfigEnd) &&
      (paddr < AddrEccFirst)) || ((paddr >= AddrEccEnd) && (paddr < AddrGlobalCounters))
      || (paddr >= AddrCamEnd);

  // Uplinks hold a word they offer, unless software disables the uplink meanwhile
  for (genvar uplink = 0; uplink < NumUplinks; uplink++) begin : g_uplink_check
    uplink_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        up_valid[uplink] && !up_ready[uplink] |=> !uplink_ctrl.enable[uplink]
        || (up_valid[uplink] && $stable(
        up_data[uplink]
    )));
  end

  // Resync requests
  for (genvar chip = 0; chip < NumChips; chip++) begin : g_chip_check
    resync_pulse_a :
    assert property (@(posedge clk) disable iff (!rst_n) resync_req[chip] |=> !resync_req[chip]);
  end

  // Reset values from the edge after rst_n is seen low until the logic leaves reset. We skip
  // the first low edge, because a simulation started from random values can leave the internal
  // reset low with no falling edge, so the flops take their reset only on that clock edge.
  reset_outputs_a :
  assert property (@(posedge clk) !rst_n |=> (!pready && (up_valid == '0) && busy) [* 2]);

  // Known outputs
  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {busy, up_valid, pready, resync_req}
  ));

  // APB
  apb_no_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && !in_reset |-> pready);

  apb_error_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> !$isunknown(pslverr));

  apb_read_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && pready && !pwrite |-> !$isunknown(
      prdata
  ));

  apb_unlisted_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && pready && apb_unlisted |-> pslverr && (pwrite || (prdata == '0)));
`endif

endmodule
