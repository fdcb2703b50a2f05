// Link gearbox
//
// Link words are appended behind the bits still held, and a block is taken from the bottom
// once a block's bits are there. A slip request makes the next block start one bit later,
// which drops that bit from the stream. Words with link_valid low add nothing. Control state is
// held in protected registers.
module gld_gearbox
  import gld_pkg::*;
(
    input  logic              clk,
    // Reset in assertion disables
    // verilator lint_off SYNCASYNCNET
    input  logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic              chip_reset,
    input  logic [ LinkW-1:0] link_data,
    input  logic              link_valid,
    input  logic              slip,
    output logic              raw_valid,
    output logic [BlockW-1:0] raw_block,
    output logic              tmr_mismatch
);

  // A slip pending at a full block can add one more word before the block is taken
  localparam int unsigned HoldW = BlockW + LinkW;
  localparam int unsigned FillW = $clog2(HoldW + 1);
  localparam logic [FillW-1:0] BlockBits = FillW'(BlockW);
  localparam logic [FillW-1:0] WordBits = FillW'(LinkW);

  typedef struct packed {
    logic [FillW-1:0] fill;
    logic slip_pending;
    logic raw_valid;
  } control_t;

  control_t control;
  control_t control_next;

  logic [HoldW-1:0] hold;
  logic [FillW-1:0] fill;
  logic slip_pending;

  logic [FillW-1:0] need;
  logic take;
  logic [HoldW-1:0] kept;
  logic [FillW-1:0] kept_fill;
  logic [HoldW-1:0] kept_mask;
  logic [HoldW-1:0] word_placed;
  logic [HoldW-1:0] hold_next;
  logic [FillW-1:0] fill_next;
  logic [BlockW-1:0] block_out;

  // Block extraction
  assign need = slip_pending ? BlockBits + 1'b1 : BlockBits;
  assign take = (fill >= need);
  assign block_out = slip_pending ? hold[BlockW:1] : hold[BlockW-1:0];

  always_comb begin
    kept = hold;
    kept_fill = fill;
    if (take) begin
      kept = slip_pending ? hold >> (BlockW + 1) : hold >> BlockW;
      kept_fill = fill - need;
    end
  end

  // Word append, kept bits masked
  always_comb begin
    kept_mask   = ~({HoldW{1'b1}} << kept_fill);
    word_placed = HoldW'(link_data) << kept_fill;
    hold_next   = kept & kept_mask;
    if (link_valid) begin
      hold_next = hold_next | word_placed;
    end
    fill_next = link_valid ? kept_fill + WordBits : kept_fill;
  end

  // Bit position and block valid
  always_comb begin
    control_next = control;
    if (chip_reset) begin
      control_next = '0;
    end else begin
      control_next.fill = fill_next;
      control_next.raw_valid = take;
      if (slip) begin
        control_next.slip_pending = 1'b1;
      end else if (take) begin
        control_next.slip_pending = 1'b0;
      end
    end
  end

  gld_tmr_reg #(
      .T(control_t)
  ) u_tmr_control (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (control_next),
      .value   (control),
      .mismatch(tmr_mismatch)
  );

  assign fill = control.fill;
  assign slip_pending = control.slip_pending;
  assign raw_valid = control.raw_valid;

  // Held bits and the block taken, payload
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= '0;
      raw_block <= '0;
    end else begin
      hold <= hold_next;
      if (take) begin
        raw_block <= block_out;
      end
    end
  end

`ifndef SYNTHESIS
  fill_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= FillW'(HoldW));

  // One slip per block
  slip_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) slip |-> !slip_pending && !take);

  block_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n || chip_reset) raw_valid |=> !raw_valid);
`endif

endmodule
