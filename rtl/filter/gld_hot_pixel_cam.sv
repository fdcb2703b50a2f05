// Hot-pixel CAM of one chip
//
// Flop entries are compared in parallel with the region address and the masks of the valid
// matches are ORed. Writes loaded at a commit wait in pending slots until the first header of
// the new epoch passes, or until the old epoch drains if the chip sends none. Control state is
// held in protected registers. The entries, pending ones included, are not, because software can
// read them back and rewrite them. A register read is answered one edge after its index.
module gld_hot_pixel_cam
  import gld_pkg::*;
#(
    parameter type cam_entry_t = gld_pkg::gld_cam_entry_t,
    parameter type cam_load_t = gld_pkg::gld_cam_load_t,
    parameter int unsigned Chip = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Record lookup
    input  logic                         lookup_valid,
    input  logic                         lookup_epoch,
    input  logic       [RegionAddrW-1:0] lookup_address,
    output logic       [    HitMapW-1:0] lookup_mask,
    // Writes of a commit and the epoch boundary
    input  logic                         load_valid,
    input  cam_load_t                    load,
    input  logic                         boundary_valid,
    input  logic                         boundary_epoch,
    input  logic                         commit_pending,
    // Register read
    input  logic       [  CamIndexW-1:0] read_index,
    output cam_entry_t                   read_entry,
    output logic                         tmr_mismatch
);

  cam_entry_t [CamEntries-1:0] entries;
  cam_entry_t [CamEntries-1:0] applied;

  // Compare and OR tree
  always_comb begin
    lookup_mask = '0;
    for (int unsigned index = 0; index < CamEntries; index++) begin
      if (entries[index].valid && (entries[index].address == lookup_address)) begin
        lookup_mask = lookup_mask | entries[index].mask;
      end
    end
  end

  // Pending writes of this chip
  typedef struct packed {
    logic [CamStaged-1:0] valid;
    logic epoch;
    logic [CamStaged-1:0][CamIndexW-1:0] index;
  } staging_t;

  staging_t                                  staging;
  staging_t                                  staging_next;
  logic       [CamStaged-1:0]                pending_valid;
  logic       [CamStaged-1:0][CamIndexW-1:0] pending_index;
  cam_entry_t                                pending_entry [CamStaged];
  logic                                      pending_epoch;
  logic                                      apply;

  assign apply = (pending_valid != '0)
      && (!commit_pending || (boundary_valid && (boundary_epoch == pending_epoch)));

  always_comb begin
    staging_next = staging;
    if (load_valid) begin
      for (int unsigned slot = 0; slot < CamStaged; slot++) begin
        staging_next.valid[slot] = load.writes[slot].valid
            && (load.writes[slot].chip == ChipW'(Chip));
        staging_next.index[slot] = load.writes[slot].index;
      end
      staging_next.epoch = load.epoch;
    end else if (apply) begin
      staging_next.valid = '0;
    end
  end

  gld_tmr_reg #(
      .T(staging_t)
  ) u_tmr_staging (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (staging_next),
      .value   (staging),
      .mismatch(tmr_mismatch)
  );

  assign pending_valid = staging.valid;
  assign pending_epoch = staging.epoch;
  assign pending_index = staging.index;

  always_ff @(posedge clk) begin
    if (load_valid) begin
      for (int unsigned slot = 0; slot < CamStaged; slot++) begin
        pending_entry[slot] <= load.writes[slot].entry;
      end
    end
  end

  // Later slots win
  always_comb begin
    applied = entries;
    for (int unsigned slot = 0; slot < CamStaged; slot++) begin
      if (pending_valid[slot]) begin
        applied[pending_index[slot]] = pending_entry[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries <= '0;
    end else if (apply) begin
      entries <= applied;
    end
  end

  // Register read
  //
  // The read is registered here so that the answer to the register file leaves a flop. We look
  // up the entry as it will stand after this edge: a load replaces the pending writes, and an
  // apply moves them into the entries without changing what a read returns. The flop resets
  // with the entries, which read as zero then.
  cam_entry_t read_next;

  always_comb begin
    read_next = entries[read_index];
    for (int unsigned slot = 0; slot < CamStaged; slot++) begin
      if (load_valid) begin
        if (load.writes[slot].valid && (load.writes[slot].chip == ChipW'(Chip))
            && (load.writes[slot].index == read_index)) begin
          read_next = load.writes[slot].entry;
        end
      end else if (pending_valid[slot] && (pending_index[slot] == read_index)) begin
        read_next = pending_entry[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_entry <= '0;
    end else begin
      read_entry <= read_next;
    end
  end

`ifndef SYNTHESIS
  // Load finds no pending writes
  load_finds_pending_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> pending_valid == '0);

  load_while_commit_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> commit_pending);

  // Old-epoch lookups only
  no_new_epoch_record_before_apply_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && (pending_valid != '0) |-> lookup_epoch != pending_epoch);

  // Reference copy of the written entries
  cam_entry_t [CamEntries-1:0] written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (load_valid) begin
      for (int unsigned slot = 0; slot < CamStaged; slot++) begin
        if (load.writes[slot].valid && (load.writes[slot].chip == ChipW'(Chip))) begin
          written[load.writes[slot].index] <= load.writes[slot].entry;
        end
      end
    end
  end

  // Arguments only, because a concurrent assertion samples them and not the variables a
  // function reads directly.
  function automatic logic [HitMapW-1:0] written_mask(
      input cam_entry_t [CamEntries-1:0] table_entries, input logic [RegionAddrW-1:0] address);
    logic [HitMapW-1:0] mask;
    mask = '0;
    for (int unsigned index = 0; index < CamEntries; index++) begin
      if (table_entries[index].valid && (table_entries[index].address == address)) begin
        mask = mask | table_entries[index].mask;
      end
    end
    return mask;
  endfunction

  // The read answers the index of the cycle before
  read_matches_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      $past(read_index)
  ) |-> read_entry == written[$past(
      read_index
  )]);

  // Lookups see the last commit once its writes are applied
  lookup_matches_written_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && (pending_valid == '0) |-> lookup_mask == written_mask(
      written, lookup_address
  ));
`endif

endmodule
