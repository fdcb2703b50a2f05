// CAM staging queue
//
// CAM writes are held in a queue of CamStaged slots until the next commit. The queue is broadcast
// as cam_load in the cycle after the commit and emptied on that edge, and no access can complete
// in that cycle because an APB access phase follows a setup phase. A CAM read sees a staged write
// to its entry ahead of the CAM itself.
module gld_regs_cam_staging
  import gld_pkg::*;
  import gld_regs_pkg::*;
#(
    parameter type cam_entry_t = gld_pkg::gld_cam_entry_t,
    parameter type cam_load_t  = gld_pkg::gld_cam_load_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       access,
    input  logic                       is_cam,
    input  logic                       write_ok,
    input  logic                       commit,
    input  logic                       refused,
    input  logic                       epoch,
    input  logic       [    ChipW-1:0] cam_chip,
    input  logic       [CamIndexW-1:0] cam_index,
    input  logic       [ ApbDataW-1:0] written_word,
    input  logic       [    ChipW-1:0] read_chip,
    input  logic       [CamIndexW-1:0] read_index,
    input  cam_entry_t [ NumChips-1:0] cam_read_entry,
    output logic       [ ApbDataW-1:0] cam_word,
    output logic                       staging_full,
    output logic                       cam_load_valid,
    output cam_load_t                  cam_load,
    output logic                       mismatch
);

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
  assign cam_load_valid = staging_control.load_valid;

  always_comb begin
    cam_view = cam_read_entry[read_chip];
    for (int unsigned slot = 0; slot < CamStaged; slot++) begin
      if (staging.writes[slot].valid && (staging.writes[slot].chip == read_chip)
          && (staging.writes[slot].index == read_index)) begin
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

  assign mismatch = staging_mismatch || (slot_mismatch != '0);

`ifndef SYNTHESIS
  // A refused access stages nothing
  error_changes_nothing_a :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> $stable(staged_count));

  // A CAM write in the load cycle would be lost when the queue empties
  no_access_in_cam_load_a :
  assert property (@(posedge clk) disable iff (!rst_n) cam_load_valid |-> !access);

  staged_count_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) staged_count <= StagedCountW'(CamStaged));

  cam_load_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) cam_load_valid |=> !cam_load_valid);
`endif

endmodule
