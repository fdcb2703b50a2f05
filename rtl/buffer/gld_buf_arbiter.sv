// Buffer SRAM port arbiter
//
// A writer whose write queue is full or that is closing a fragment is urgent and goes first, by
// round robin among the urgent writers. Otherwise the reader wins while it asks, and the other
// writers share the remaining cycles by round robin. Control state is held in protected registers.
module gld_buf_arbiter
  import gld_pkg::*;
  import gld_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reader
    input  logic                reader_request,
    input  logic [BufAddrW-1:0] reader_address,
    output logic                reader_grant,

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

    // Upset report
    output logic tmr_mismatch
);

  logic [NumChips-1:0] urgent_request;
  logic urgent_any;
  logic [NumChips-1:0] writer_request;
  logic [NumChips-1:0] writer_pick;
  logic [ChipW-1:0] writer_index;
  logic writer_pick_valid;
  logic writer_wins;

  assign urgent_request = writer_valid & writer_urgent;
  assign urgent_any = (urgent_request != '0);
  assign writer_request = urgent_any ? urgent_request : writer_valid;
  assign writer_wins = writer_pick_valid && (urgent_any || !reader_request);

  gld_rr_arb #(
      .N(NumChips)
  ) u_writer_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (writer_request),
      .advance     (writer_wins),
      .grant       (writer_pick),
      .grant_index (writer_index),
      .grant_valid (writer_pick_valid),
      .tmr_mismatch(tmr_mismatch)
  );

  assign writer_grant = writer_wins ? writer_pick : '0;
  assign reader_grant = reader_request && !writer_wins;

  assign ram_enable = reader_grant || writer_wins;
  assign ram_write = writer_wins;
  assign ram_address = writer_wins ? writer_write[writer_index].address : reader_address;
  assign ram_write_data = writer_write[writer_index].data;

`ifndef SYNTHESIS
  reader_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_request && !reader_grant |=> reader_request && $stable(
      reader_address
  ));

  for (genvar chip = 0; chip < NumChips; chip++) begin : g_chip_check
    writer_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_valid[chip] && !writer_grant[chip] |=> writer_valid[chip] && $stable(
        writer_write[chip]
    ));

    // Urgent wait bound
    urgent_wait_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_valid[chip] && writer_urgent[chip] |-> ##[0:NumChips-1] writer_grant[chip]);
  end
`endif

endmodule
