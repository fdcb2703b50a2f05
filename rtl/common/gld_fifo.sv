// Flop-based first-word-fall-through FIFO
module gld_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  T                           in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output T                           out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PointerWidth = $clog2(DEPTH);
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  if (DEPTH < 2) begin : gen_depth_check
    $fatal(1, "gld_fifo: DEPTH must be at least 2");
  end

  T                        storage       [DEPTH];
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic                    push;
  logic                    pop;

  assign in_ready = (count != FullCount);
  assign out_valid = (count != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Pointer values past the last entry never occur, but we send them to the first entry so
  // that no read leaves the array, where synthesis may pick any value.
  always_comb begin
    out_data = storage[0];
    for (int unsigned slot = 1; slot < DEPTH; slot++) begin
      if (read_pointer == PointerWidth'(slot)) begin
        out_data = storage[slot];
      end
    end
  end

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_pointer <= (write_pointer == LastSlot) ? '0 : write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= (read_pointer == LastSlot) ? '0 : read_pointer + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage, not reset
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= in_data;
    end
  end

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
