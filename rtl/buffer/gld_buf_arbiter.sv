// Buffer SRAM port arbiter
//
// A frame of eight slots, counted by a protected register, gives slots 0 and 4 to reader 0,
// slots 2 and 6 to reader 1 and slots 1, 3, 5 and 7 to writers 0 to 3. A slot whose owner does
// not ask is spare: it goes to an urgent writer (write queue full or fragment closing) by round
// robin, then to a reader, then to the writers by round robin. Each reader is therefore served
// within four cycles and each writer within eight while it asks, whatever the others do.
module gld_buf_arbiter
  import gld_pkg::*;
  import gld_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Readers
    input  logic [NumUplinks-1:0]               reader_request,
    input  logic [NumUplinks-1:0][BufAddrW-1:0] reader_address,
    output logic [NumUplinks-1:0]               reader_grant,

    // Writers
    input  logic           [NumChips-1:0] writer_valid,
    input  logic           [NumChips-1:0] writer_urgent,
    input  gld_buf_write_t [NumChips-1:0] writer_write,
    output logic           [NumChips-1:0] writer_grant,

    // SRAM
    output logic                ram_enable,
    output logic                ram_write,
    output logic [BufAddrW-1:0] ram_address,
    output logic [BufWordW-1:0] ram_write_data,
    output logic                ram_write_full,

    // Upset report
    output logic tmr_mismatch
);

  localparam int unsigned FrameSlots = 8;
  localparam int unsigned SlotW = $clog2(FrameSlots);
  localparam int unsigned ReaderWait = 3;
  localparam int unsigned WriterWait = 7;

  if (NumUplinks != 2 || NumChips != 4) begin : g_size_check
    $fatal(1, "gld_buf_arbiter: the frame is laid out for two readers and four writers");
  end

  // Frame
  logic [SlotW-1:0] slot;
  logic [SlotW-1:0] slot_next;
  logic writer_slot;
  logic [UplinkW-1:0] slot_reader;
  logic [ChipW-1:0] slot_writer;

  // Owned slot
  logic reader_owns;
  logic writer_owns;

  // Spare slot
  logic spare;
  logic [NumChips-1:0] urgent_request;
  logic urgent_any;
  logic [NumChips-1:0] spare_writer_request;
  logic [NumChips-1:0] spare_writer_pick;
  logic [ChipW-1:0] spare_writer_index;
  logic spare_writer_valid;
  logic spare_to_urgent;
  logic spare_to_reader;
  logic spare_to_writer;
  logic [UplinkW-1:0] spare_reader;

  // Winner
  logic reader_wins;
  logic [UplinkW-1:0] reader_index;
  logic writer_wins;
  logic [ChipW-1:0] writer_index;

  // Upset flags
  logic slot_mismatch;
  logic writer_arb_mismatch;

  assign slot_next = slot + 1'b1;

  gld_tmr_reg #(
      .T(logic [SlotW-1:0])
  ) u_tmr_slot (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (slot_next),
      .value   (slot),
      .mismatch(slot_mismatch)
  );

  // Slot owner from the frame count alone
  assign writer_slot = slot[0];
  assign slot_reader = slot[1];
  assign slot_writer = ChipW'(slot[SlotW-1:1]);
  assign reader_owns = !writer_slot && reader_request[slot_reader];
  assign writer_owns = writer_slot && writer_valid[slot_writer];
  assign spare = !reader_owns && !writer_owns;

  // Spare slot: urgent writers, then a reader, then the writers
  assign urgent_request = writer_valid & writer_urgent;
  assign urgent_any = (urgent_request != '0);
  assign spare_writer_request = urgent_any ? urgent_request : writer_valid;

  gld_rr_arb #(
      .N(NumChips)
  ) u_writer_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (spare_writer_request),
      .advance     (spare_to_urgent || spare_to_writer),
      .grant       (spare_writer_pick),
      .grant_index (spare_writer_index),
      .grant_valid (spare_writer_valid),
      .tmr_mismatch(writer_arb_mismatch)
  );

  // In a reader's own slot only the other reader can ask. In a writer slot the upper half of
  // the frame prefers reader 1, so neither reader starves the other of spare slots.
  always_comb begin
    if (!writer_slot) begin
      spare_reader = ~slot_reader;
    end else if (reader_request[slot[SlotW-1]]) begin
      spare_reader = slot[SlotW-1];
    end else begin
      spare_reader = ~slot[SlotW-1];
    end
  end

  assign spare_to_urgent = spare && urgent_any;
  assign spare_to_reader = spare && !urgent_any && (reader_request != '0);
  assign spare_to_writer = spare && !urgent_any && (reader_request == '0) && spare_writer_valid;

  assign reader_wins = reader_owns || spare_to_reader;
  assign reader_index = reader_owns ? slot_reader : spare_reader;
  assign writer_wins = writer_owns || spare_to_urgent || spare_to_writer;
  assign writer_index = writer_owns ? slot_writer : spare_writer_index;

  always_comb begin
    reader_grant = '0;
    reader_grant[reader_index] = reader_wins;
    writer_grant = (spare_to_urgent || spare_to_writer) ? spare_writer_pick : '0;
    writer_grant[slot_writer] = writer_grant[slot_writer] || writer_owns;
  end

  // The port is steered by the reader's win, which the writers' round robin does not reach. A
  // read then never waits on that arbiter, nor does the check-bit macro's half select, which is
  // loaded on reads only. The two wins exclude each other, so the port is as before.
  assign ram_enable = reader_wins || writer_wins;
  assign ram_write = ram_enable && !reader_wins;
  assign ram_address = reader_wins ? reader_address[reader_index]
      : writer_write[writer_index].address;
  assign ram_write_data = writer_write[writer_index].data;
  assign ram_write_full = writer_write[writer_index].full;

  assign tmr_mismatch = slot_mismatch || writer_arb_mismatch;

`ifndef SYNTHESIS
  one_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {reader_grant, writer_grant}
  ) && (ram_enable == ({reader_grant, writer_grant} != '0)));

  wins_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(reader_wins && writer_wins));

  for (genvar uplink = 0; uplink < NumUplinks; uplink++) begin : g_reader_check
    reader_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        reader_request[uplink] && !reader_grant[uplink] |=> reader_request[uplink] && $stable(
        reader_address[uplink]
    ));

    reader_grant_asked_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        reader_grant[uplink] |-> reader_request[uplink]);

    // One access in every four cycles
    reader_wait_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        reader_request[uplink] |-> ##[0:ReaderWait] reader_grant[uplink]);
  end

  for (genvar chip = 0; chip < NumChips; chip++) begin : g_chip_check
    writer_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_valid[chip] && !writer_grant[chip] |=> writer_valid[chip] && $stable(
        writer_write[chip]
    ));

    writer_grant_asked_a :
    assert property (@(posedge clk) disable iff (!rst_n) writer_grant[chip] |-> writer_valid[chip]);

    // One access in every eight cycles, urgent or not
    writer_wait_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_valid[chip] |-> ##[0:WriterWait] writer_grant[chip]);
  end

  // A spare slot is never left unused
  work_conserving_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reader_request != '0) || (writer_valid != '0) |-> ram_enable);
`endif

endmodule
