// Shared fragment buffer
//
// The writers pack their chips' records into page chains of one single-port SRAM, and the reader
// walks the chains the scheduler asks for and frees their pages. The page allocator enforces the
// per-chip quota when it grants a writer its spare page. Every SRAM word is stored with SECDED
// check bits, and the buffer words' check bits sit in a macro of their own that is accessed with
// the data macros. Control state is held in protected registers.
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
    output logic                desc_rsp_corrupt,
    input  logic                read_cmd_valid,
    output logic                read_cmd_ready,
    input  read_cmd_t           read_cmd,
    output logic                read_valid,
    input  logic                read_ready,
    output logic      [UpW-1:0] read_data,
    output logic                read_corrupt,

    output logic    [PageCountW-1:0] used_pages,
    output counts_t [  NumChips-1:0] counts,

    // Error correction
    input  gld_ecc_inject_t ecc_inject,
    output logic            ecc_inject_taken,
    input  logic            reclaim,
    output gld_ecc_report_t ecc_report,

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
  logic [LinkCheckW+LinkDataW-1:0] link_write_word;
  logic [LinkCheckW-1:0] link_write_check;
  logic [LinkCheckW+LinkDataW-1:0] link_read_data;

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
  logic [1:0][HalfWordW-1:0] write_half;
  logic [1:0][HalfCheckW-1:0] write_check;
  logic [WordCheckW-1:0] inject_flip;
  logic [WordCheckW-1:0] ram_write_check;
  logic [WordCheckW-1:0] ram_read_check;

  // Descriptors and releases
  logic [NumChips-1:0] done_request_valid;
  logic [NumChips-1:0] done_request_ready;
  logic [NumChips-1:0][EntryW-1:0] done_request_entry;
  desc_t [NumChips-1:0] done_request_desc;
  logic release_valid;
  logic release_ready;
  gld_page_free_t release_page;
  logic [NumChips-1:0] chain_stored;
  logic [NumChips-1:0][PageCountW-1:0] chain_pages;
  logic [NumChips-1:0] chain_stranded;
  logic reader_idle;
  logic abandon_valid;
  logic abandon_ready;
  logic [ChipW-1:0] abandon_owner;
  logic [PageCountW-1:0] abandon_pages;

  // Error report
  logic [1:0] word_corrected;
  logic [1:0] word_uncorrectable;
  logic link_corrected;
  logic link_uncorrectable;
  logic [PageW-1:0] link_error_page;
  logic [NumChips-1:0] reader_corrupted;
  logic desc_corrected;
  logic stranded_any;
  logic [ChipW-1:0] desc_rsp_chip;
  logic [EntryW+ChipW-1:0] desc_rsp_address;
  logic free_corrected;
  logic free_uncorrectable;
  logic [PageW-1:0] free_error_slot;
  logic [PageCountW-1:0] lost_pages;
  logic rebuild;
  logic guarantee_at_risk;
  gld_ecc_report_t report_next;
  logic report_mismatch;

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
      counts[chip].fragment_corrupted = 2'(reader_corrupted[chip])
          + 2'(desc_rsp_corrupt && (desc_rsp_chip == ChipW'(chip)));
    end

    // Chains handed to the descriptor store, with their pages
    assign chain_stored[chip] = done_request_valid[chip] && done_request_ready[chip]
        && (done_request_desc[chip].words != '0);
    assign chain_pages[chip] = PageCountW'((32'(done_request_desc[chip].words) + PageLanes - 1)
        / PageLanes);
    assign chain_stranded[chip] = stranded_any && (desc_rsp_chip == ChipW'(chip));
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
      .chain_stored      (chain_stored),
      .chain_pages       (chain_pages),
      .chain_stranded    (chain_stranded),
      .reader_idle       (reader_idle),
      .abandon_valid     (abandon_valid),
      .abandon_ready     (abandon_ready),
      .abandon_owner     (abandon_owner),
      .abandon_pages     (abandon_pages),
      .reclaim           (reclaim),
      .used_pages        (used_pages),
      .free_pages        (free_pages),
      .lost_pages        (lost_pages),
      .rebuild           (rebuild),
      .guarantee_at_risk (guarantee_at_risk),
      .free_corrected    (free_corrected),
      .free_uncorrectable(free_uncorrectable),
      .free_error_slot   (free_error_slot),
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

  gld_secded_enc #(
      .DataW(LinkDataW)
  ) u_link_encoder (
      .data (link_write[link_index].entry),
      .check(link_write_check)
  );

  assign link_write_word = {link_write_check, link_write[link_index].entry};

  gld_ram_2p #(
      .WIDTH(LinkCheckW + LinkDataW),
      .DEPTH(Pages)
  ) u_link_table (
      .clk          (clk),
      .write_enable (link_write_any),
      .write_address(link_write[link_index].page),
      .write_data   (link_write_word),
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

  // Check bits, codeword 0 over the even data bits and codeword 1 over the odd ones
  always_comb begin
    for (int unsigned i = 0; i < HalfWordW; i++) begin
      write_half[0][i] = ram_write_data[2*i];
      write_half[1][i] = ram_write_data[2*i+1];
    end
  end

  for (genvar half = 0; half < 2; half++) begin : gen_encoder
    gld_secded_enc #(
        .DataW(HalfWordW)
    ) u_encoder (
        .data (write_half[half]),
        .check(write_check[half])
    );
  end

  // Injected flips go into the first word written while armed
  assign ecc_inject_taken = ecc_inject.armed && ram_enable && ram_write;

  always_comb begin
    inject_flip = '0;
    if (ecc_inject.armed) begin
      inject_flip[{ecc_inject.codeword, ecc_inject.check_bit}] = 1'b1;
      if (ecc_inject.double_flip) begin
        inject_flip[{ecc_inject.codeword, ecc_inject.check_bit + 3'd1}] = 1'b1;
      end
    end
  end

  assign ram_write_check = write_check ^ inject_flip;

  gld_ram_1p #(
      .WIDTH(WordCheckW),
      .DEPTH(Pages * WordsPerPage)
  ) u_check (
      .clk       (clk),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(ram_write_check),
      .read_data (ram_read_check)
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
      .read_corrupt    (read_corrupt),
      .link_read_enable(link_read_enable),
      .link_read_page  (link_read_page),
      .link_read_data  (link_read_data),
      .buf_read_request(buf_read_request),
      .buf_read_address(buf_read_address),
      .buf_read_grant  (buf_read_grant),
      .buf_read_data   (ram_read_data),
      .buf_read_check  (ram_read_check),
      .release_valid   (release_valid),
      .release_ready   (release_ready),
      .release_page    (release_page),
      .abandon_valid   (abandon_valid),
      .abandon_ready   (abandon_ready),
      .abandon_owner   (abandon_owner),
      .abandon_pages   (abandon_pages),
      .word_corrected    (word_corrected),
      .word_uncorrectable(word_uncorrectable),
      .link_corrected    (link_corrected),
      .link_uncorrectable(link_uncorrectable),
      .link_error_page   (link_error_page),
      .fragment_corrupted(reader_corrupted),
      .idle            (reader_idle),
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
      .desc_rsp_corrupt  (desc_rsp_corrupt),
      .desc_corrected    (desc_corrected),
      .chain_stranded    (stranded_any),
      .desc_rsp_chip     (desc_rsp_chip),
      .desc_rsp_address  (desc_rsp_address),
      .tmr_mismatch      (desc_mismatch)
  );

  // Error report, the descriptors ahead of the link table and the link table ahead of the FIFO
  always_comb begin
    report_next = '0;
    report_next.corrected = 3'(word_corrected) + 3'(link_corrected) + 3'(desc_corrected)
        + 3'(free_corrected);
    report_next.uncorrectable = 3'(word_uncorrectable) + 3'(link_uncorrectable)
        + 3'(desc_rsp_corrupt) + 3'(free_uncorrectable);
    report_next.fatal = desc_rsp_corrupt || link_uncorrectable || free_uncorrectable;
    if (desc_rsp_corrupt) begin
      report_next.fatal_array = 2'd0;
      report_next.fatal_address = 9'(desc_rsp_address);
    end else if (link_uncorrectable) begin
      report_next.fatal_array = 2'd1;
      report_next.fatal_address = link_error_page;
    end else if (free_uncorrectable) begin
      report_next.fatal_array = 2'd2;
      report_next.fatal_address = free_error_slot;
    end
    report_next.rebuild = rebuild;
    report_next.pages_lost = lost_pages;
    report_next.guarantee_at_risk = guarantee_at_risk;
  end

  gld_tmr_reg #(
      .T(gld_ecc_report_t)
  ) u_tmr_report (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (report_next),
      .value   (ecc_report),
      .mismatch(report_mismatch)
  );

  // Upset report, a statistic and not protected
  assign mismatch_any = (writer_mismatch != '0) || alloc_mismatch || link_arb_mismatch
      || arbiter_mismatch || reader_mismatch || desc_mismatch || report_mismatch;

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
