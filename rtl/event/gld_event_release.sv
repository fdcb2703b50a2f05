// Event table release pointers
//
// One pointer per uplink walks the ring a step a cycle from the head towards the tail. It
// passes over an entry of the other uplink or one already released, and offers its own
// entry once no chip of it is waiting or bound. The offer holds until the scheduler takes it,
// and the entries taken on an edge are marked released in the table.
module gld_event_release
  import gld_pkg::*;
  import gld_event_pkg::*;
#(
    parameter  int unsigned NumEntries = Entries,
    localparam int unsigned IndexW     = $clog2(NumEntries),
    localparam int unsigned CountW     = $clog2(NumEntries + 1),
    parameter  type         release_t  = gld_release_t
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Entries
    input logic            [NumEntries-1:0]               open_q,
    input logic            [NumEntries-1:0]               released_q,
    input gld_uplink_t     [NumEntries-1:0]               uplink_q,
    input gld_chip_state_e [NumEntries-1:0][NumChips-1:0] state_q,
    input logic            [NumEntries-1:0][   L1IdW-1:0] l1id_q,
    input logic            [NumEntries-1:0][   BcidW-1:0] bcid_q,
    input logic            [NumEntries-1:0]               epoch_bit_q,

    // Ring
    input logic [    IndexW-1:0] head_q,
    input logic [NumEntries-1:0] head_at,
    input logic [    CountW-1:0] count_q,
    input logic                  full,

    // Release, one pointer per uplink
    output logic     [NumUplinks-1:0]             release_valid,
    input  logic     [NumUplinks-1:0]             release_ready,
    output release_t [NumUplinks-1:0]             release_event,
    output logic     [NumUplinks-1:0]             release_fire,
    output logic     [NumUplinks-1:0][IndexW-1:0] pointer_q,
    output logic     [NumUplinks-1:0]             offer_at_head,
    output logic     [NumEntries-1:0]             release_mark,

    // Upset report
    output logic tmr_mismatch
);

  logic [NumEntries-1:0] complete;
  logic [NumUplinks-1:0][NumEntries-1:0] offered;
  logic [NumUplinks-1:0][NumEntries-1:0] passed;
  logic [NumUplinks-1:0][IndexW-1:0] pointer_next;
  logic [NumUplinks-1:0][NumEntries-1:0] pointer_at;
  logic [NumUplinks-1:0][NumEntries-1:0] pointer_at_step;
  logic [NumUplinks-1:0][NumEntries-1:0] pointer_at_next;
  logic [NumUplinks-1:0] pointer_pass;
  logic [NumUplinks-1:0] pointer_last;
  logic [NumUplinks-1:0] pointer_step;

  // Upset report
  logic [NumUplinks-1:0] pointer_mismatch;
  logic [NumUplinks-1:0] pointer_at_mismatch;

  // Entries from the head up to but not including the given one, on the ring
  function automatic logic [NumEntries-1:0] ring_before(input logic [IndexW-1:0] head,
                                                        input logic [IndexW-1:0] entry);
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (head <= entry) begin
        ring_before[e] = (IndexW'(e) >= head) && (IndexW'(e) < entry);
      end else begin
        ring_before[e] = (IndexW'(e) >= head) || (IndexW'(e) < entry);
      end
    end
  endfunction

  // Entries with no chip waiting or bound
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      complete[e] = 1'b1;
      for (int unsigned c = 0; c < NumChips; c++) begin
        if ((state_q[e][c] == ChipWaiting) || (state_q[e][c] == ChipBound)) begin
          complete[e] = 1'b0;
        end
      end
    end
  end

  // Each pointer offers the unreleased entry of its own uplink that it stands on, and passes
  // over an allocated entry of the other uplink or one already released. The open bit stands
  // for a count above zero and keeps the count off the release handshake, which returns from
  // the scheduler as release_ready within the same cycle.
  always_comb begin
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        offered[u][e] = open_q[e] && !released_q[e] && (uplink_q[e] == UplinkW'(u)) && complete[e];
        passed[u][e]  = open_q[e] && (released_q[e] || (uplink_q[e] != UplinkW'(u)));
      end
    end
  end

  for (genvar u = 0; u < NumUplinks; u++) begin : g_pointer
    logic [L1IdW-1:0] release_l1id;
    logic [BcidW-1:0] release_bcid;
    logic release_epoch;
    logic [NumChips-1:0][$bits(gld_chip_state_e)-1:0] release_state;

    assign release_valid[u] = |(offered[u] & pointer_at[u]);
    assign release_fire[u] = release_valid[u] && release_ready[u];
    assign pointer_pass[u] = |(passed[u] & pointer_at[u]);
    assign offer_at_head[u] = |(offered[u] & pointer_at[u] & head_at);

    // A pointer on the newest entry of a full ring holds, because one step more would land on
    // the head and read as the oldest entry again. The step is taken once the head frees.
    assign pointer_at_step[u] = {pointer_at[u][NumEntries-2:0], pointer_at[u][NumEntries-1]};
    assign pointer_last[u] = |(pointer_at_step[u] & head_at);
    assign pointer_step[u] = (pointer_pass[u] || release_fire[u]) && !pointer_last[u];
    assign pointer_next[u] = pointer_step[u] ? pointer_q[u] + 1'b1 : pointer_q[u];
    assign pointer_at_next[u] = pointer_step[u] ? pointer_at_step[u] : pointer_at[u];

    gld_tmr_reg #(
        .T(logic [IndexW-1:0])
    ) u_tmr_pointer (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (pointer_next[u]),
        .value   (pointer_q[u]),
        .mismatch(pointer_mismatch[u])
    );

    // The one-hot copy of the pointer selects the fields without a decode
    gld_tmr_reg #(
        .T          (logic [NumEntries-1:0]),
        .RESET_VALUE(NumEntries'(1))
    ) u_tmr_pointer_at (
        .clk     (clk),
        .rst_n   (rst_n),
        .load    (1'b1),
        .next    (pointer_at_next[u]),
        .value   (pointer_at[u]),
        .mismatch(pointer_at_mismatch[u])
    );

    // Entry fields at the pointer
    always_comb begin
      release_l1id  = '0;
      release_bcid  = '0;
      release_epoch = 1'b0;
      release_state = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        release_l1id |= {L1IdW{pointer_at[u][e]}} & l1id_q[e];
        release_bcid |= {BcidW{pointer_at[u][e]}} & bcid_q[e];
        release_epoch |= pointer_at[u][e] & epoch_bit_q[e];
        release_state |= {$bits(
            release_state
        ) {pointer_at[u][e]}} & $bits(
            release_state
        )'(state_q[e]);
      end
    end

    always_comb begin
      release_event[u].entry = pointer_q[u];
      release_event[u].l1id  = release_l1id;
      release_event[u].bcid  = release_bcid;
      release_event[u].epoch = release_epoch;
      for (int unsigned c = 0; c < NumChips; c++) begin
        release_event[u].state[c] = gld_chip_state_e'(release_state[c]);
      end
    end
  end

  // Entries released on this edge
  always_comb begin
    release_mark = '0;
    for (int unsigned u = 0; u < NumUplinks; u++) begin
      release_mark |= {NumEntries{release_fire[u]}} & pointer_at[u];
    end
  end

  assign tmr_mismatch = |{pointer_mismatch, pointer_at_mismatch};

`ifndef SYNTHESIS
  // Each pointer stays between the head and the tail with no unreleased entry of its uplink
  // behind it, offers the entry it stands on, and holds the offer until taken
  for (genvar u = 0; u < NumUplinks; u++) begin : g_pointer_check
    logic [NumEntries-1:0] waiting_own;
    logic [IndexW-1:0] position;

    assign position = pointer_q[u] - head_q;

    always_comb begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        waiting_own[e] = open_q[e] && !released_q[e] && (uplink_q[e] == UplinkW'(u));
      end
    end

    pointer_at_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        pointer_at[u] == (NumEntries'(1) << pointer_q[u]));

    pointer_range_a :
    assert property (@(posedge clk) disable iff (!rst_n) full || (CountW'(position) <= count_q));

    pointer_order_a :
    assert property (@(posedge clk) disable iff (!rst_n) (ring_before(
        head_q, pointer_q[u]
    ) & waiting_own) == '0);

    release_offer_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[u] == (waiting_own[pointer_q[u]] && complete[pointer_q[u]]));

    release_fields_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (release_event[u].l1id == l1id_q[pointer_q[u]])
        && (release_event[u].bcid == bcid_q[pointer_q[u]])
        && (release_event[u].epoch == epoch_bit_q[pointer_q[u]])
        && (release_event[u].state == state_q[pointer_q[u]]));

    release_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[u] && !release_ready[u] |=> release_valid[u] && $stable(
        release_event[u]
    ));
  end
`endif

endmodule
