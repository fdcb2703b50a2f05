// Chip health monitor
//
// A chip is taken out after too many health errors in a window, a long lock loss, a slip
// or a forced quarantine. A quarantined chip asks for a resync and rejoins when its first
// header from after the request matches a single recent trigger by BCID. Each header carries
// the chip's resync count as it stood when the header left the link, which tells us which.
// Control state is held in protected registers.
module gld_chip_health
  import gld_pkg::*;
#(
    parameter type trigger_t = gld_trigger_t,
    parameter type cfg_t     = gld_cfg_t
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the health fields of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_now,
    /* verilator lint_on UNUSEDSIGNAL */

    // Error sources
    input gld_link_status_t [NumChips-1:0] link_status,
    input logic             [NumChips-1:0] crc_error,
    input logic             [NumChips-1:0] desync,
    input logic             [NumChips-1:0] duplicate,
    input logic             [NumChips-1:0] timeout,
    input logic             [NumChips-1:0] slip,

    // Software control
    input logic [NumChips-1:0] force_quarantine,
    input logic [NumChips-1:0] release_request,
    input logic [NumChips-1:0] chip_reset,

    // Rejoin
    input logic                        trigger_valid,
    input trigger_t                    trigger,
    input logic                        header_valid,
    input logic     [       ChipW-1:0] header_chip,
    input logic     [        TagW-1:0] header_tag,
    input logic     [       BcidW-1:0] header_bcid,
    input logic     [ResyncCountW-1:0] header_resync_count,

    // State
    output gld_health_e [NumChips-1:0]                   health,
    output logic        [NumChips-1:0]                   chip_excluded,
    output logic        [NumChips-1:0]                   chip_excluded_next,
    output logic        [NumChips-1:0][        TagW-1:0] tag_offset,
    output logic        [NumChips-1:0]                   resync_req,
    output logic        [NumChips-1:0][ResyncCountW-1:0] resync_count,
    output logic        [NumChips-1:0]                   quarantine_count,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned ErrorSources = 6;
  localparam int unsigned ErrorW = $clog2(ErrorSources + 1);
  localparam int unsigned WindowErrorW = $bits(cfg_now.health_errors) + 1;
  localparam int unsigned WindowW = $bits(cfg_now.health_window);
  localparam int unsigned LockTimerW = $bits(cfg_now.lock_loss_limit);
  localparam int unsigned History = 16;
  localparam int unsigned HistoryW = $clog2(History);
  localparam gld_health_e [NumChips-1:0] HealthReset = {NumChips{HealthNormal}};

  // Per chip
  gld_health_e [NumChips-1:0] health_q;
  gld_health_e [NumChips-1:0] health_next;
  logic [NumChips-1:0] hold_q;
  logic [NumChips-1:0] hold_next;
  logic [NumChips-1:0][ErrorW-1:0] errors_q;
  logic [NumChips-1:0][ErrorW-1:0] errors_next;
  logic [NumChips-1:0][WindowW-1:0] window_age_q;
  logic [NumChips-1:0][WindowW-1:0] window_age_next;
  logic [NumChips-1:0][WindowErrorW-1:0] window_errors_q;
  logic [NumChips-1:0][WindowErrorW-1:0] window_errors_next;
  logic [NumChips-1:0][LockTimerW-1:0] lock_timer_q;
  logic [NumChips-1:0][LockTimerW-1:0] lock_timer_next;
  logic [NumChips-1:0] lock_armed_q;
  logic [NumChips-1:0] lock_armed_next;
  logic [NumChips-1:0] lock_limit_hit;
  logic [NumChips-1:0][TagW-1:0] tag_offset_q;
  logic [NumChips-1:0][TagW-1:0] tag_offset_next;
  logic [NumChips-1:0] rejoin;
  logic [NumChips-1:0] resync_q;
  logic [NumChips-1:0] resync_next;
  logic [NumChips-1:0][ResyncCountW-1:0] resync_count_q;
  logic [NumChips-1:0][ResyncCountW-1:0] resync_count_next;
  logic [NumChips-1:0] quarantine_q;
  logic [NumChips-1:0] quarantine_next;

  // Trigger history, newest in slot 0
  typedef struct packed {
    logic [History-1:0] valid;
    logic [History-1:0][TagW-1:0] tag;
    logic [History-1:0][BcidW-1:0] bcid;
  } history_t;

  history_t history_q;
  history_t history_next;
  logic [History-1:0] history_match;
  logic [HistoryW-1:0] history_index;
  logic history_unique;

  logic [WindowErrorW-1:0] error_limit;

  // Mismatch flags
  logic errors_mismatch;
  logic lock_timer_mismatch;
  logic lock_armed_mismatch;
  logic history_mismatch;
  logic health_mismatch;
  logic hold_mismatch;
  logic window_age_mismatch;
  logic window_errors_mismatch;
  logic tag_offset_mismatch;
  logic resync_mismatch;
  logic resync_count_mismatch;
  logic quarantine_mismatch;

  // Errors per cycle
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      errors_next[c] = ErrorW'(link_status[c].lock_lost) + ErrorW'(link_status[c].bit_error) +
          ErrorW'(crc_error[c]) + ErrorW'(desync[c]) + ErrorW'(duplicate[c]) + ErrorW'(timeout[c]);
    end
  end

  gld_tmr_reg #(
      .T(logic [NumChips-1:0][ErrorW-1:0])
  ) u_tmr_errors (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (errors_next),
      .value   (errors_q),
      .mismatch(errors_mismatch)
  );

  // A limit of zero acts as one
  assign error_limit = (cfg_now.health_errors == '0) ? WindowErrorW'(1) :
                                                       WindowErrorW'(cfg_now.health_errors);

  // Lock loss duration
  always_comb begin
    lock_armed_next = lock_armed_q;
    lock_timer_next = lock_timer_q;
    for (int unsigned c = 0; c < NumChips; c++) begin
      // A path held in reset by software has no lock to lose
      if (chip_reset[c]) begin
        lock_armed_next[c] = 1'b0;
      end else if (link_status[c].lock_lost) begin
        lock_armed_next[c] = 1'b1;
        lock_timer_next[c] = '0;
      end else if (link_status[c].locked || lock_limit_hit[c]) begin
        lock_armed_next[c] = 1'b0;
      end else if (lock_armed_q[c] && (lock_timer_q[c] != '1)) begin
        lock_timer_next[c] = lock_timer_q[c] + 1'b1;
      end
    end
  end

  gld_tmr_reg #(
      .T(logic [NumChips-1:0])
  ) u_tmr_lock_armed (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (lock_armed_next),
      .value   (lock_armed_q),
      .mismatch(lock_armed_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumChips-1:0][LockTimerW-1:0])
  ) u_tmr_lock_timer (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (lock_timer_next),
      .value   (lock_timer_q),
      .mismatch(lock_timer_mismatch)
  );

  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      lock_limit_hit[c] = lock_armed_q[c] && (lock_timer_q[c] >= cfg_now.lock_loss_limit);
    end
  end

  // Rejoin by BCID
  always_comb begin
    history_index = '0;
    for (int unsigned i = 0; i < History; i++) begin
      history_match[i] = history_q.valid[i] && (history_q.bcid[i] == header_bcid);
    end
    for (int unsigned i = History; i > 0; i--) begin
      if (history_match[i-1]) begin
        history_index = HistoryW'(i - 1);
      end
    end
  end

  assign history_unique = $onehot(history_match);

  // A header that was on the link before the last resync request carries an older count
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      rejoin[c] = (health_q[c] == HealthResyncing) && header_valid &&
          (header_chip == ChipW'(c)) && (header_resync_count == resync_count_q[c]) &&
          link_status[c].locked && history_unique;
    end
  end

  // Trigger history shift
  always_comb begin
    history_next.valid = {history_q.valid[History-2:0], 1'b1};
    history_next.tag   = {history_q.tag[History-2:0], trigger.l1id[TagW-1:0]};
    history_next.bcid  = {history_q.bcid[History-2:0], trigger.bcid};
  end

  gld_tmr_reg #(
      .T(history_t)
  ) u_tmr_history (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (trigger_valid),
      .next    (history_next),
      .value   (history_q),
      .mismatch(history_mismatch)
  );

  // Health state
  always_comb begin
    health_next = health_q;
    hold_next = hold_q;
    window_age_next = window_age_q;
    window_errors_next = window_errors_q;
    for (int unsigned c = 0; c < NumChips; c++) begin
      logic [WindowErrorW-1:0] total;
      logic [WindowW-1:0] age;
      total = window_errors_q[c] + WindowErrorW'(errors_q[c]);
      if (total < window_errors_q[c]) begin
        total = '1;
      end
      age = window_age_q[c] + 1'b1;
      case (health_q[c])
        HealthNormal, HealthSuspect: begin
          if (force_quarantine[c]) begin
            health_next[c] = HealthQuarantined;
            hold_next[c]   = 1'b1;
          end else if (slip[c] || lock_limit_hit[c]) begin
            health_next[c] = HealthQuarantined;
            hold_next[c]   = 1'b0;
          end else if (health_q[c] == HealthNormal) begin
            if (errors_q[c] != '0) begin
              health_next[c] = (WindowErrorW'(errors_q[c]) >= error_limit) ? HealthQuarantined :
                                                                            HealthSuspect;
              hold_next[c] = 1'b0;
              window_age_next[c] = '0;
              window_errors_next[c] = WindowErrorW'(errors_q[c]);
            end
          end else if ((errors_q[c] != '0) && (total >= error_limit)) begin
            health_next[c] = HealthQuarantined;
            hold_next[c]   = 1'b0;
          end else if (age >= cfg_now.health_window) begin
            // Window closed
            health_next[c] = (total == '0) ? HealthNormal : HealthSuspect;
            window_age_next[c] = '0;
            window_errors_next[c] = '0;
          end else begin
            window_age_next[c] = age;
            window_errors_next[c] = total;
          end
        end
        HealthQuarantined: begin
          if (force_quarantine[c]) begin
            hold_next[c] = 1'b1;
          end else if (!hold_q[c] || release_request[c]) begin
            health_next[c] = HealthResyncing;
            hold_next[c]   = 1'b0;
          end
        end
        HealthResyncing: begin
          if (force_quarantine[c]) begin
            health_next[c] = HealthQuarantined;
            hold_next[c]   = 1'b1;
          end else if (rejoin[c]) begin
            health_next[c] = HealthNormal;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Transitions and offsets
  always_comb begin
    tag_offset_next   = tag_offset_q;
    resync_count_next = resync_count_q;
    for (int unsigned c = 0; c < NumChips; c++) begin
      resync_next[c] = (health_next[c] == HealthResyncing) && (health_q[c] != HealthResyncing);
      if (resync_next[c]) begin
        resync_count_next[c] = resync_count_q[c] + 1'b1;
      end
      quarantine_next[c] = (health_next[c] == HealthQuarantined) &&
          (health_q[c] != HealthQuarantined);
      if (rejoin[c]) begin
        tag_offset_next[c] = header_tag - history_q.tag[history_index];
      end
    end
  end

  gld_tmr_reg #(
      .T(gld_health_e[NumChips-1:0]),
      .RESET_VALUE(HealthReset)
  ) u_tmr_health (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (health_next),
      .value   (health_q),
      .mismatch(health_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumChips-1:0])
  ) u_tmr_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (hold_next),
      .value   (hold_q),
      .mismatch(hold_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumChips-1:0][WindowW-1:0])
  ) u_tmr_window_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (window_age_next),
      .value   (window_age_q),
      .mismatch(window_age_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumChips-1:0][WindowErrorW-1:0])
  ) u_tmr_window_errors (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (window_errors_next),
      .value   (window_errors_q),
      .mismatch(window_errors_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumChips-1:0][TagW-1:0])
  ) u_tmr_tag_offset (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (tag_offset_next),
      .value   (tag_offset_q),
      .mismatch(tag_offset_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumChips-1:0])
  ) u_tmr_resync_req (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (resync_next),
      .value   (resync_q),
      .mismatch(resync_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumChips-1:0][ResyncCountW-1:0])
  ) u_tmr_resync_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (resync_count_next),
      .value   (resync_count_q),
      .mismatch(resync_count_mismatch)
  );

  gld_tmr_reg #(
      .T(logic [NumChips-1:0])
  ) u_tmr_quarantine_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (quarantine_next),
      .value   (quarantine_q),
      .mismatch(quarantine_mismatch)
  );

  assign health = health_q;
  assign tag_offset = tag_offset_q;
  assign resync_req = resync_q;
  assign resync_count = resync_count_q;
  assign quarantine_count = quarantine_q;

  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      chip_excluded[c] = (health_q[c] == HealthQuarantined) ||
          (health_q[c] == HealthResyncing) || force_quarantine[c];
    end
  end

  // Next value of chip_excluded, but for the first cycle of a forced quarantine. From the next
  // cycle on the forced chip is quarantined in health_q.
  always_comb begin
    for (int unsigned c = 0; c < NumChips; c++) begin
      chip_excluded_next[c] = (health_next[c] == HealthQuarantined) ||
          (health_next[c] == HealthResyncing);
    end
  end

  assign tmr_mismatch = errors_mismatch || lock_armed_mismatch || lock_timer_mismatch ||
      history_mismatch || health_mismatch || hold_mismatch || window_age_mismatch ||
      window_errors_mismatch || tag_offset_mismatch || resync_mismatch || resync_count_mismatch ||
      quarantine_mismatch;

`ifndef SYNTHESIS
  // Trigger history hits, counted apart from the rejoin decode
  int unsigned history_hits;

  always_comb begin
    history_hits = 0;
    for (int unsigned i = 0; i < History; i++) begin
      if (history_q.valid[i] && (history_q.bcid[i] == header_bcid)) begin
        history_hits++;
      end
    end
  end

  for (genvar c = 0; c < NumChips; c++) begin : g_chip_check
    // Resync request on leaving quarantine
    resync_request_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        resync_req[c] |-> (health_q[c] == HealthResyncing) && $past(
        health_q[c] == HealthQuarantined
    ));

    // Rejoin on a locked chip's header with one history hit, sent after the last request
    rejoin_checked_a :
    assert property (@(posedge clk) disable iff (!rst_n) (health_q[c] == HealthNormal) && $past(
        health_q[c] == HealthResyncing
    ) |-> $past(
        link_status[c].locked && header_valid && (header_chip == ChipW'(c)) && (history_hits == 1) &&
            (header_resync_count == resync_count[c])
    ));

    // Legal transitions
    transition_a :
    assert property (@(posedge clk) disable iff (!rst_n) (health_q[c] != $past(
        health_q[c]
    )) |-> (health_q[c] == HealthQuarantined) || ((health_q[c] == HealthResyncing) && $past(
        health_q[c] == HealthQuarantined
    )) || ((health_q[c] == HealthSuspect) && $past(
        health_q[c] == HealthNormal
    )) || ((health_q[c] == HealthNormal) && $past(
        health_q[c] != HealthQuarantined
    )));

    // Quarantine count on entry only
    quarantine_edge_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        quarantine_count[c] |-> (health_q[c] == HealthQuarantined) && $past(
        health_q[c] != HealthQuarantined
    ));
  end
`endif

endmodule
