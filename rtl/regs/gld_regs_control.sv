// Control registers and pulses
//
// CTRL, UPLINK_CTRL and ECC_INJECT act on the edge after their write. CTRL holds RECLAIM and the
// per-chip reset and quarantine bits, and a write to it also starts one-cycle pulses for the
// release requests and the counter clear, as a commit does for the commit request. UPLINK_CTRL
// follows no epoch. Every register here is protected.
module gld_regs_control
  import gld_pkg::*;
  import gld_regs_pkg::*;
#(
    parameter type ecc_inject_t  = gld_pkg::gld_ecc_inject_t,
    parameter type uplink_ctrl_t = gld_pkg::gld_uplink_ctrl_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        is_ctrl,
    input  logic                        is_ecc_inject,
    input  logic                        is_uplink_ctrl,
    input  logic                        write_ok,
    input  logic                        commit,
    input  logic                        refused,
    input  logic         [ApbDataW-1:0] written_word,
    input  logic                        rebuild,
    input  logic                        ecc_inject_taken,
    output logic         [ApbDataW-1:0] ctrl_word,
    output logic         [ApbDataW-1:0] inject_word,
    output logic         [ApbDataW-1:0] uplink_ctrl_word,
    output logic                        reclaim,
    output logic         [NumChips-1:0] chip_reset,
    output logic         [NumChips-1:0] force_quarantine,
    output logic         [NumChips-1:0] release_request,
    output logic                        counter_clear,
    output logic                        commit_request,
    output ecc_inject_t                 ecc_inject,
    output logic                        inject_written,
    output uplink_ctrl_t                uplink_ctrl,
    output logic                        mismatch
);

  logic inject_spent;

  // Read words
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
    inject_word[InjectArmedBit] = ecc_inject.armed && !inject_spent;
  end

  always_comb begin
    uplink_ctrl_word = '0;
    uplink_ctrl_word[UplinkCtrlMonitorLsb+:UplinkW] = uplink_ctrl.monitor;
    uplink_ctrl_word[UplinkCtrlEnableLsb+:NumUplinks] = uplink_ctrl.enable;
  end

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
    end else if (rebuild) begin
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

  // Error injection
  //
  // The buffer reports a take from a register, so ARMED clears one edge late. While the report
  // is up, ARMED is spent, and the buffer and the read of ECC_INJECT both treat it as clear. A
  // report that follows a write to ECC_INJECT belongs to the old request, and we ignore it, so a
  // write still wins over a take on the same edge.
  ecc_inject_t inject_next;
  logic        inject_mismatch;
  logic        written_mismatch;

  assign inject_spent = ecc_inject_taken && !inject_written;

  always_comb begin
    inject_next = ecc_inject;
    if (write_ok && is_ecc_inject) begin
      inject_next.check_bit = written_word[InjectCheckBitW-1:0];
      inject_next.codeword = written_word[InjectCodewordBit];
      inject_next.double_flip = written_word[InjectDoubleBit];
      inject_next.armed = written_word[InjectArmedBit];
    end else if (inject_spent) begin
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

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_inject_written (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (write_ok && is_ecc_inject),
      .value   (inject_written),
      .mismatch(written_mismatch)
  );

  assign mismatch = ctrl_mismatch || pulses_mismatch || uplink_ctrl_mismatch || inject_mismatch
      || written_mismatch;

`ifndef SYNTHESIS
  // A refused access changes no register and starts no pulse
  error_changes_nothing_a :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> $stable(
      {chip_reset, force_quarantine, ecc_inject.check_bit, ecc_inject.codeword,
       ecc_inject.double_flip, uplink_ctrl}
  ) && !commit_request && !counter_clear && (release_request == '0));

  commit_request_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_request |=> !commit_request);

  release_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_request != '0 |=> release_request == '0);
`endif

endmodule
