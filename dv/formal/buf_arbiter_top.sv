// Buffer port arbiter proof harness: free requesters, reset held in the first cycle
module buf_arbiter_top
  import gld_pkg::*;
  import gld_buf_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic           [NumUplinks-1:0]               reader_request,
    input logic           [NumUplinks-1:0][BufAddrW-1:0] reader_address,
    input logic           [  NumChips-1:0]               writer_valid,
    input logic           [  NumChips-1:0]               writer_urgent,
    input gld_buf_write_t [  NumChips-1:0]               writer_write
);

  logic [NumUplinks-1:0] reader_grant;
  logic [NumChips-1:0] writer_grant;
  logic ram_enable;
  logic ram_write;
  logic [BufAddrW-1:0] ram_address;
  logic [BufWordW-1:0] ram_write_data;
  logic ram_write_full;
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  gld_buf_arbiter u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .reader_request(reader_request),
      .reader_address(reader_address),
      .reader_grant  (reader_grant),
      .writer_valid  (writer_valid),
      .writer_urgent (writer_urgent),
      .writer_write  (writer_write),
      .writer_grant  (writer_grant),
      .ram_enable    (ram_enable),
      .ram_write     (ram_write),
      .ram_address   (ram_address),
      .ram_write_data(ram_write_data),
      .ram_write_full(ram_write_full),
      .tmr_mismatch  ()
  );

  gld_buf_arbiter_props u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .reader_request(reader_request),
      .reader_address(reader_address),
      .reader_grant  (reader_grant),
      .writer_valid  (writer_valid),
      .writer_urgent (writer_urgent),
      .writer_write  (writer_write),
      .writer_grant  (writer_grant),
      .ram_enable    (ram_enable),
      .ram_write     (ram_write),
      .ram_address   (ram_address),
      .ram_write_data(ram_write_data),
      .ram_write_full(ram_write_full)
  );

endmodule
