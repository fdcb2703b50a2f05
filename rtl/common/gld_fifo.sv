// Flop-based first-word-fall-through FIFO
//
// Pointers and occupancy are protected registers. With PROTECT_DATA set the
// slots are protected too, for FIFOs that carry entries, pages, lengths or
// valid bits. tmr_mismatch is the OR of the copies' mismatch flags.
module gld_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    parameter bit PROTECT_DATA = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  T                           in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output T                           out_data,
    output logic [$clog2(DEPTH+1)-1:0] count,
    output logic                       tmr_mismatch
);

  localparam int unsigned PointerWidth = $clog2(DEPTH);
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  if (DEPTH < 2) begin : gen_depth_check
    $fatal(1, "gld_fifo: DEPTH must be at least 2");
  end

  typedef struct packed {
    logic [PointerWidth-1:0] write_pointer;
    logic [PointerWidth-1:0] read_pointer;
    logic [CountWidth-1:0]   count;
  } control_t;

  control_t             control;
  control_t             control_next;
  logic                 control_mismatch;
  logic     [DEPTH-1:0] slot_mismatch;
  T                     storage          [DEPTH];
  logic                 push;
  logic                 pop;

  assign count = control.count;
  assign in_ready = (control.count != FullCount);
  assign out_valid = (control.count != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Pointer values past the last entry never occur, but we send them to the first entry so
  // that no read leaves the array, where synthesis may pick any value.
  always_comb begin
    out_data = storage[0];
    for (int unsigned slot = 1; slot < DEPTH; slot++) begin
      if (control.read_pointer == PointerWidth'(slot)) begin
        out_data = storage[slot];
      end
    end
  end

  // Pointers and occupancy
  always_comb begin
    control_next = control;
    if (push) begin
      control_next.write_pointer = (control.write_pointer == LastSlot) ? '0 :
          control.write_pointer + 1'b1;
    end
    if (pop) begin
      control_next.read_pointer = (control.read_pointer == LastSlot) ? '0 :
          control.read_pointer + 1'b1;
    end
    if (push && !pop) begin
      control_next.count = control.count + 1'b1;
    end else if (pop && !push) begin
      control_next.count = control.count - 1'b1;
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
      .mismatch(control_mismatch)
  );

  // Storage
  if (PROTECT_DATA) begin : gen_protected_storage
    for (genvar slot = 0; slot < DEPTH; slot++) begin : gen_slot
      gld_tmr_reg #(
          .T(T)
      ) u_tmr_slot (
          .clk     (clk),
          .rst_n   (rst_n),
          .load    (push && control.write_pointer == PointerWidth'(slot)),
          .next    (in_data),
          .value   (storage[slot]),
          .mismatch(slot_mismatch[slot])
      );
    end
  end else begin : gen_plain_storage
    // Payload, not reset
    always_ff @(posedge clk) begin
      if (push) begin
        storage[control.write_pointer] <= in_data;
      end
    end

    assign slot_mismatch = '0;
  end

  assign tmr_mismatch = control_mismatch || (slot_mismatch != '0);

`ifndef SYNTHESIS
  count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FullCount);

  // First word falls through and holds until it is popped
  head_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && out_data == $past(
      out_data
  ));
`endif

endmodule
