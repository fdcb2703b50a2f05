// Truncation bound harness: one writer and the port arbiter, every other requester free
//
// The writer is told to stop while its fragment is open, and its done must reach the table
// within 24 cycles of the first cycle of the order, and one cycle later for each other writer
// whose done request may be taken first. The readers and the other writers ask for the port as
// they like, and the link table and the descriptor store take requests by round robin. Each has
// free requesters beside the writer, where Closing gives the number of other done requesters.
module buf_arbiter_truncate_top
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter int unsigned Chip = 0,
    parameter int unsigned Closing = 0
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input gld_cfg_t                                      cfg_now,
    input logic                                          chip_reset,
    input logic                                          token_valid,
    input gld_token_t                                    token,
    input logic                                          writer_truncate,
    input logic                                          page_grant,
    input logic           [     PageW-1:0]               page_granted,
    input logic                                          page_available,
    input logic                                          quota_refused,
    input logic                                          spare_return_ready,
    input logic           [  NumChips-1:0]               other_link,
    input logic           [  NumChips-1:0]               other_done,
    input logic           [NumUplinks-1:0]               reader_request,
    input logic           [NumUplinks-1:0][BufAddrW-1:0] reader_address,
    input logic           [  NumChips-1:0]               other_valid,
    input logic           [  NumChips-1:0]               other_urgent,
    input gld_buf_write_t [  NumChips-1:0]               other_write
);

  // Cycles from the first cycle of the order to the done at the table
  localparam int unsigned TruncateBound = 24 + Closing;

  logic started = 1'b0;

  // Writer 0
  logic token_ready;
  logic writer_active;
  logic page_request;
  logic spare_return_valid;
  logic link_write_valid;
  logic link_write_ready;
  gld_link_write_t link_write;
  logic buf_write_valid;
  logic buf_write_urgent;
  logic buf_write_ready;
  gld_buf_write_t buf_write;
  logic done_request_valid;
  logic done_request_ready;
  logic writer_open;

  // Port and link arbiters
  logic [NumChips-1:0] writer_valid;
  logic [NumChips-1:0] writer_urgent;
  gld_buf_write_t [NumChips-1:0] writer_write;
  logic [NumChips-1:0] writer_grant;
  logic [NumChips-1:0] link_grant;
  logic [NumChips-1:0] done_grant;
  logic [NumChips-1:0] link_request;
  logic [NumChips-1:0] done_request;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  gld_frag_writer #(
      .Chip(Chip)
  ) u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_now           (cfg_now),
      .chip_reset        (chip_reset),
      .token_valid       (token_valid),
      .token_ready       (token_ready),
      .token             (token),
      .writer_active     (writer_active),
      .writer_entry      (),
      .writer_truncate   (writer_truncate),
      .page_request      (page_request),
      .page_grant        (page_grant),
      .page_granted      (page_granted),
      .page_available    (page_available),
      .quota_refused     (quota_refused),
      .spare_return_valid(spare_return_valid),
      .spare_return_ready(spare_return_ready),
      .spare_return_page (),
      .link_write_valid  (link_write_valid),
      .link_write_ready  (link_write_ready),
      .link_write        (link_write),
      .buf_write_valid   (buf_write_valid),
      .buf_write_urgent  (buf_write_urgent),
      .buf_write_ready   (buf_write_ready),
      .buf_write         (buf_write),
      .done_request_valid(done_request_valid),
      .done_request_ready(done_request_ready),
      .done_request_entry(),
      .done_request_desc (),
      .region_truncated  (),
      .fragment_truncated(),
      .tmr_mismatch      ()
  );

  always_comb begin
    writer_valid = other_valid;
    writer_urgent = other_urgent;
    writer_write = other_write;
    writer_valid[Chip] = buf_write_valid;
    writer_urgent[Chip] = buf_write_urgent;
    writer_write[Chip] = buf_write;
  end

  assign buf_write_ready = writer_grant[Chip];

  // Requests of the other writers, of which only the first Closing send done requests
  always_comb begin
    int unsigned others;
    link_request = other_link;
    link_request[Chip] = link_write_valid;
    done_request = '0;
    others = 0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      if (chip != Chip) begin
        done_request[chip] = other_done[chip] && (others < Closing);
        others = others + 1;
      end
    end
    done_request[Chip] = done_request_valid;
  end

  gld_buf_arbiter u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .reader_request(reader_request),
      .reader_address(reader_address),
      .reader_grant  (),
      .writer_valid  (writer_valid),
      .writer_urgent (writer_urgent),
      .writer_write  (writer_write),
      .writer_grant  (writer_grant),
      .ram_enable    (),
      .ram_write     (),
      .ram_address   (),
      .ram_write_data(),
      .ram_write_full(),
      .tmr_mismatch  ()
  );

  gld_rr_arb #(
      .N(NumChips)
  ) u_link_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (link_request),
      .advance     (1'b1),
      .grant       (link_grant),
      .grant_index (),
      .grant_valid (),
      .tmr_mismatch()
  );

  assign link_write_ready = link_grant[Chip];

  gld_rr_arb #(
      .N(NumChips)
  ) u_done_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (done_request),
      .advance     (1'b1),
      .grant       (done_grant),
      .grant_index (),
      .grant_valid (),
      .tmr_mismatch()
  );

  assign done_request_ready = done_grant[Chip];

  // The writer's open state, named inside it, so that a rename ends the proof with an error
  assign writer_open = (u_writer.state == 2'd1);

  logic order_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_seen <= 1'b0;
    end else begin
      order_seen <= writer_open && writer_truncate;
    end
  end

  // What the filter, the allocator and the event table do. The table holds its order until the
  // writer has closed the fragment.
  always @(*) begin
    if (rst_n) begin
      assume (!token_valid || (token.kind != 2'd3));
      assume (!token_valid || (token.kind != TokenRecord) || (token.region.hit_map != '0));
      assume (!page_grant || page_request);
      assume (!(order_seen && writer_open) || writer_truncate);
    end
  end

  // Time since the first cycle of the order, until the done request is taken
  logic [4:0] order_age;
  logic order_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_pending <= 1'b0;
      order_age <= '0;
    end else if (order_pending) begin
      if (done_request_ready) begin
        order_pending <= 1'b0;
      end else if (order_age != '1) begin
        order_age <= order_age + 1'b1;
      end
    end else if (writer_open && writer_truncate) begin
      order_pending <= 1'b1;
      order_age <= 5'd1;
    end
  end

  // The done reaches the table on the edge after its request is taken
  always @(posedge clk) begin
    if (rst_n) begin
      truncate_bound_f :
      assert (!order_pending || done_request_ready || (order_age < 5'(TruncateBound - 1)));
      truncate_bound_c :
      cover (order_pending && done_request_ready && (order_age == 5'(TruncateBound - 1)));
    end
  end

endmodule
