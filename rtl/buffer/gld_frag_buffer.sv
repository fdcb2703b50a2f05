// Shared fragment buffer
//
// The writers pack their chips' records into page chains of one single-port SRAM, and the reader
// walks the chains the scheduler asks for and frees their pages. The page allocator enforces the
// per-chip quota when it grants a writer its spare page. Control state is held in protected
// registers.
module gld_frag_buffer
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter type token_t = gld_token_t,
    parameter type done_t = gld_done_t,
    parameter type desc_t = gld_desc_t,
    parameter type desc_req_t = gld_desc_req_t,
    parameter type read_cmd_t = gld_read_cmd_t,
    parameter type cfg_t = gld_cfg_t,
    parameter type counts_t = gld_chip_counts_t
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg_now,
    input logic [NumChips-1:0] chip_reset,

    // Tokens from the filters
    input  logic   [NumChips-1:0] token_valid,
    output logic   [NumChips-1:0] token_ready,
    input  token_t [NumChips-1:0] token,

    // Event table
    output logic  [NumChips-1:0]             writer_active,
    output logic  [NumChips-1:0][EntryW-1:0] writer_entry,
    input  logic  [NumChips-1:0]             writer_truncate,
    output logic                             done_valid,
    output done_t                            done,

    // Uplink scheduler
    input  logic                desc_req_valid,
    input  desc_req_t           desc_req,
    output logic                desc_rsp_valid,
    output desc_t               desc_rsp,
    input  logic                read_cmd_valid,
    output logic                read_cmd_ready,
    input  read_cmd_t           read_cmd,
    output logic                read_valid,
    input  logic                read_ready,
    output logic      [UpW-1:0] read_data,

    output logic    [PageCountW-1:0] used_pages,
    output counts_t [  NumChips-1:0] counts,

    // Upset report
    output logic tmr_mismatch
);

  // Allocator and writers
  logic [NumChips-1:0] page_request;
  logic [NumChips-1:0] page_grant;
  logic [PageW-1:0] page_granted;
  logic page_available;
  logic [NumChips-1:0] quota_refused;
  logic [NumChips-1:0] spare_return_valid;
  logic [NumChips-1:0] spare_return_ready;
  logic [NumChips-1:0][PageW-1:0] spare_return_page;
  logic [PageCountW-1:0] free_pages;

  // Link table
  logic [NumChips-1:0] link_write_valid;
  logic [NumChips-1:0] link_write_ready;
  gld_link_write_t [NumChips-1:0] link_write;
  logic [ChipW-1:0] link_index;
  logic link_write_any;
  logic link_read_enable;
  logic [PageW-1:0] link_read_page;
  gld_link_entry_t link_read_data;

  // Buffer SRAM
  logic [NumChips-1:0] buf_write_valid;
  logic [NumChips-1:0] buf_write_urgent;
  logic [NumChips-1:0] buf_write_ready;
  gld_buf_write_t [NumChips-1:0] buf_write;
  logic buf_read_request;
  logic [BufAddrW-1:0] buf_read_address;
  logic buf_read_grant;
  logic ram_enable;
  logic ram_write;
  logic [BufAddrW-1:0] ram_address;
  logic [BufWordW-1:0] ram_write_data;
  logic [BufWordW-1:0] ram_read_data;

  // Descriptors and releases
  logic [NumChips-1:0] done_request_valid;
  logic [NumChips-1:0] done_request_ready;
  logic [NumChips-1:0][EntryW-1:0] done_request_entry;
  desc_t [NumChips-1:0] done_request_desc;
  logic release_valid;
  logic release_ready;
  gld_page_free_t release_page;

  // Counter increments
  logic [NumChips-1:0] region_truncated;
  logic [NumChips-1:0] fragment_truncated;

  // Upset flags
  logic [NumChips-1:0] writer_mismatch;
  logic alloc_mismatch;
  logic link_arb_mismatch;
  logic arbiter_mismatch;
  logic reader_mismatch;
  logic desc_mismatch;
  logic mismatch_any;

  for (genvar chip = 0; chip < NumChips; chip++) begin : gen_writer
    gld_frag_writer #(
        .token_t(token_t),
        .desc_t (desc_t),
        .cfg_t  (cfg_t),
        .Chip   (chip)
    ) u_writer (
        .clk               (clk),
        .rst_n             (rst_n),
        .cfg_now           (cfg_now),
        .chip_reset        (chip_reset[chip]),
        .token_valid       (token_valid[chip]),
        .token_ready       (token_ready[chip]),
        .token             (token[chip]),
        .writer_active     (writer_active[chip]),
        .writer_entry      (writer_entry[chip]),
        .writer_truncate   (writer_truncate[chip]),
        .page_request      (page_request[chip]),
        .page_grant        (page_grant[chip]),
        .page_granted      (page_granted),
        .page_available    (page_available),
        .quota_refused     (quota_refused[chip]),
        .spare_return_valid(spare_return_valid[chip]),
        .spare_return_ready(spare_return_ready[chip]),
        .spare_return_page (spare_return_page[chip]),
        .link_write_valid  (link_write_valid[chip]),
        .link_write_ready  (link_write_ready[chip]),
        .link_write        (link_write[chip]),
        .buf_write_valid   (buf_write_valid[chip]),
        .buf_write_urgent  (buf_write_urgent[chip]),
        .buf_write_ready   (buf_write_ready[chip]),
        .buf_write         (buf_write[chip]),
        .done_request_valid(done_request_valid[chip]),
        .done_request_ready(done_request_ready[chip]),
        .done_request_entry(done_request_entry[chip]),
        .done_request_desc (done_request_desc[chip]),
        .region_truncated  (region_truncated[chip]),
        .fragment_truncated(fragment_truncated[chip]),
        .tmr_mismatch      (writer_mismatch[chip])
    );

    always_comb begin
      counts[chip] = '0;
      counts[chip].regions_truncated = TrailerCountW'(region_truncated[chip]);
      counts[chip].fragment_truncated = fragment_truncated[chip];
    end
  end

  gld_page_alloc #(
      .cfg_t(cfg_t)
  ) u_page_alloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_now           (cfg_now),
      .page_request      (page_request),
      .page_grant        (page_grant),
      .page_granted      (page_granted),
      .page_available    (page_available),
      .quota_refused     (quota_refused),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_page      (release_page),
      .spare_return_valid(spare_return_valid),
      .spare_return_ready(spare_return_ready),
      .spare_return_page (spare_return_page),
      .used_pages        (used_pages),
      .free_pages        (free_pages),
      .tmr_mismatch      (alloc_mismatch)
  );

  // Link table writes by round robin
  gld_rr_arb #(
      .N(NumChips)
  ) u_link_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (link_write_valid),
      .advance     (1'b1),
      .grant       (link_write_ready),
      .grant_index (link_index),
      .grant_valid (link_write_any),
      .tmr_mismatch(link_arb_mismatch)
  );

  gld_ram_2p #(
      .WIDTH($bits(gld_link_entry_t)),
      .DEPTH(Pages)
  ) u_link_table (
      .clk          (clk),
      .write_enable (link_write_any),
      .write_address(link_write[link_index].page),
      .write_data   (link_write[link_index].entry),
      .read_enable  (link_read_enable),
      .read_address (link_read_page),
      .read_data    (link_read_data)
  );

  // Buffer SRAM
  gld_buf_arbiter u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .reader_request(buf_read_request),
      .reader_address(buf_read_address),
      .reader_grant  (buf_read_grant),
      .writer_valid  (buf_write_valid),
      .writer_urgent (buf_write_urgent),
      .writer_write  (buf_write),
      .writer_grant  (buf_write_ready),
      .ram_enable    (ram_enable),
      .ram_write     (ram_write),
      .ram_address   (ram_address),
      .ram_write_data(ram_write_data),
      .tmr_mismatch  (arbiter_mismatch)
  );

  gld_ram_1p #(
      .WIDTH(BufWordW),
      .DEPTH(Pages * WordsPerPage)
  ) u_storage (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(ram_write_data),
      .read_data (ram_read_data)
  );

  gld_frag_reader #(
      .read_cmd_t(read_cmd_t)
  ) u_reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_cmd_valid  (read_cmd_valid),
      .read_cmd_ready  (read_cmd_ready),
      .read_cmd        (read_cmd),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_data       (read_data),
      .link_read_enable(link_read_enable),
      .link_read_page  (link_read_page),
      .link_read_data  (link_read_data),
      .buf_read_request(buf_read_request),
      .buf_read_address(buf_read_address),
      .buf_read_grant  (buf_read_grant),
      .buf_read_data   (ram_read_data),
      .release_valid   (release_valid),
      .release_ready   (release_ready),
      .release_page    (release_page),
      .tmr_mismatch    (reader_mismatch)
  );

  gld_desc_store #(
      .desc_t    (desc_t),
      .done_t    (done_t),
      .desc_req_t(desc_req_t)
  ) u_desc_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .done_request_valid(done_request_valid),
      .done_request_ready(done_request_ready),
      .done_request_entry(done_request_entry),
      .done_request_desc (done_request_desc),
      .done_valid        (done_valid),
      .done              (done),
      .desc_req_valid    (desc_req_valid),
      .desc_req          (desc_req),
      .desc_rsp_valid    (desc_rsp_valid),
      .desc_rsp          (desc_rsp),
      .tmr_mismatch      (desc_mismatch)
  );

  // Upset report, a statistic and not protected
  assign mismatch_any = (writer_mismatch != '0) || alloc_mismatch || link_arb_mismatch
      || arbiter_mismatch || reader_mismatch || desc_mismatch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_mismatch <= 1'b0;
    end else begin
      tmr_mismatch <= mismatch_any;
    end
  end

`ifndef SYNTHESIS
  // Page count bounds
  page_count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (used_pages <= PageCountW'(Pages)) && (free_pages <= PageCountW'(Pages)));

  // Grant of a page still being released
  grant_not_released_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (page_grant != '0) && release_valid |-> page_granted != release_page.page);

  // Link read-write collision
  link_no_collision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_write_any && link_read_enable |-> link_write[link_index].page != link_read_page);

  done_follows_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(
      (done_request_valid & done_request_ready) != '0
  ));
`endif

endmodule
