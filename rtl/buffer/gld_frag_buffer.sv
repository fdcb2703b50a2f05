// Shared fragment buffer
//
// The writers pack their chips' records into page chains of one single-port SRAM, and one reader
// per uplink walks the chains its scheduler asks for and frees their pages. The readers share the
// SRAM port with the writers through a slot frame, and share the link table's read port and the
// allocator's release and abandon ports by round robin. The page allocator enforces the per-chip
// quota when it grants a writer its spare page. Every SRAM word is stored with SECDED check bits,
// and the buffer words' check bits sit in a macro of their own that is accessed with the data
// macros. An injected flip goes into the check bits of the next full buffer word stored, since
// only full words are ever read. Control state is held in protected registers.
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

    // Uplink schedulers, one descriptor port and a reader per uplink
    input  logic                                desc_req_valid,
    input  desc_req_t                           desc_req,
    output logic                                desc_rsp_valid,
    output desc_t                               desc_rsp,
    output logic                                desc_rsp_corrupt,
    input  logic      [NumUplinks-1:0]          read_cmd_valid,
    output logic      [NumUplinks-1:0]          read_cmd_ready,
    input  read_cmd_t [NumUplinks-1:0]          read_cmd,
    output logic      [NumUplinks-1:0]          read_valid,
    input  logic      [NumUplinks-1:0]          read_ready,
    output logic      [NumUplinks-1:0][UpW-1:0] read_data,
    output logic      [NumUplinks-1:0]          read_corrupt,
    output logic      [NumUplinks-1:0]          read_fetched,

    // Counter increments: writers and reader 0, reader 1, descriptors
    output logic    [PageCountW-1:0] used_pages,
    output counts_t [  NumChips-1:0] counts,
    output counts_t [  NumChips-1:0] second_reader_counts,
    output counts_t [  NumChips-1:0] descriptor_counts,

    // Error correction
    input  gld_ecc_inject_t ecc_inject,
    input  logic            ecc_inject_written,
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
  logic [NumUplinks-1:0] link_read_request;
  logic [NumUplinks-1:0][PageW-1:0] link_read_page;
  logic [NumUplinks-1:0] link_read_grant;
  logic link_read_index;
  logic link_read_any;
  logic [LinkCheckW+LinkDataW-1:0] link_write_word;
  logic [LinkCheckW-1:0] link_write_check;
  logic [LinkCheckW+LinkDataW-1:0] link_read_data;

  // Buffer SRAM
  logic [NumChips-1:0] buf_write_valid;
  logic [NumChips-1:0] buf_write_urgent;
  logic [NumChips-1:0] buf_write_ready;
  gld_buf_write_t [NumChips-1:0] buf_write;
  logic [NumUplinks-1:0] buf_read_request;
  logic [NumUplinks-1:0][BufAddrW-1:0] buf_read_address;
  logic [NumUplinks-1:0] buf_read_grant;
  logic ram_enable;
  logic ram_write;
  logic [BufAddrW-1:0] ram_address;
  logic [BufWordW-1:0] ram_write_data;
  logic ram_write_full;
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

  // Readers' release and abandon requests, shared by round robin
  logic [NumUplinks-1:0] reader_release_valid;
  logic [NumUplinks-1:0] reader_release_ready;
  gld_page_free_t [NumUplinks-1:0] reader_release_page;
  logic [NumUplinks-1:0] reader_release_urgent;
  logic [NumUplinks-1:0] release_grant;
  logic release_index;
  logic [NumUplinks-1:0] reader_abandon_valid;
  logic [NumUplinks-1:0] reader_abandon_ready;
  logic [NumUplinks-1:0][ChipW-1:0] reader_abandon_owner;
  logic [NumUplinks-1:0][PageCountW-1:0] reader_abandon_pages;
  logic [NumUplinks-1:0] abandon_grant;
  logic abandon_index;
  logic [NumUplinks-1:0] reader_idle_each;

  // Error report
  logic [NumUplinks-1:0][1:0] word_corrected;
  logic [NumUplinks-1:0][1:0] word_uncorrectable;
  logic [NumUplinks-1:0] link_corrected;
  logic [NumUplinks-1:0] link_uncorrectable;
  logic [NumUplinks-1:0][PageW-1:0] link_error_page;
  logic [NumUplinks-1:0][NumChips-1:0] reader_corrupted;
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
  (* keep *) logic [2:0] corrected_early;
  (* keep *) logic [2:0] corrected_early_up;
  (* keep *) logic [2:0] uncorrectable_early;
  (* keep *) logic [2:0] uncorrectable_early_up;
  logic report_mismatch;

  // Counter increments
  logic [NumChips-1:0] region_truncated;
  logic [NumChips-1:0] fragment_truncated;

  // Upset flags
  logic [NumChips-1:0] writer_mismatch;
  logic alloc_mismatch;
  logic link_arb_mismatch;
  logic link_read_arb_mismatch;
  logic release_arb_mismatch;
  logic abandon_arb_mismatch;
  logic arbiter_mismatch;
  logic [NumUplinks-1:0] reader_mismatch;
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

    // Two fragments of one chip can be marked corrupt in a cycle, so each marker has its own set
    always_comb begin
      counts[chip] = '0;
      counts[chip].regions_truncated = TrailerCountW'(region_truncated[chip]);
      counts[chip].fragment_truncated = fragment_truncated[chip];
      counts[chip].fragment_corrupted = 2'(reader_corrupted[0][chip]);
      second_reader_counts[chip] = '0;
      second_reader_counts[chip].fragment_corrupted = 2'(reader_corrupted[1][chip]);
      descriptor_counts[chip] = '0;
      descriptor_counts[chip].fragment_corrupted = 2'(desc_rsp_corrupt
          && (desc_rsp_chip == ChipW'(chip)));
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

  // Link table reads by round robin. Both walkers see the read data, and each takes it only in
  // the cycle after its own grant.
  gld_rr_arb #(
      .N(NumUplinks)
  ) u_link_read_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (link_read_request),
      .advance     (1'b1),
      .grant       (link_read_grant),
      .grant_index (link_read_index),
      .grant_valid (link_read_any),
      .tmr_mismatch(link_read_arb_mismatch)
  );

  gld_ram_2p #(
      .WIDTH(LinkCheckW + LinkDataW),
      .DEPTH(Pages)
  ) u_link_table (
      .clk          (clk),
      .write_enable (link_write_any),
      .write_address(link_write[link_index].page),
      .write_data   (link_write_word),
      .read_enable  (link_read_any),
      .read_address (link_read_page[link_read_index]),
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
      .ram_write_full(ram_write_full),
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

  // Injected flips go into the first full word written while armed
  //
  // The take is reported from a register, and ARMED clears in the register file on the edge
  // after the report. We treat the request as spent while the report is up, unless ECC_INJECT
  // was written on the edge of the take, because that write holds a new request. A partial last
  // word is stored with its true check bits and leaves the request armed. The full flag comes
  // from the write queue through the port mux, so it gates the flip beside the encoders and not
  // behind them.
  logic inject_armed;
  logic inject_take;
  logic inject_taken_mismatch;

  assign inject_armed = ecc_inject.armed && !(ecc_inject_taken && !ecc_inject_written);
  assign inject_take  = inject_armed && ram_enable && ram_write && ram_write_full;

  gld_tmr_reg #(
      .T(logic)
  ) u_tmr_inject_taken (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (1'b1),
      .next    (inject_take),
      .value   (ecc_inject_taken),
      .mismatch(inject_taken_mismatch)
  );

  always_comb begin
    inject_flip = '0;
    if (inject_armed && ram_write_full) begin
      inject_flip[{ecc_inject.codeword, ecc_inject.check_bit}] = 1'b1;
      if (ecc_inject.double_flip) begin
        inject_flip[{ecc_inject.codeword, ecc_inject.check_bit+3'd1}] = 1'b1;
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

  // Readers, one per uplink
  for (genvar uplink = 0; uplink < NumUplinks; uplink++) begin : gen_reader
    gld_frag_reader #(
        .read_cmd_t(read_cmd_t)
    ) u_reader (
        .clk               (clk),
        .rst_n             (rst_n),
        .read_cmd_valid    (read_cmd_valid[uplink]),
        .read_cmd_ready    (read_cmd_ready[uplink]),
        .read_cmd          (read_cmd[uplink]),
        .read_valid        (read_valid[uplink]),
        .read_ready        (read_ready[uplink]),
        .read_data         (read_data[uplink]),
        .read_corrupt      (read_corrupt[uplink]),
        .read_fetched      (read_fetched[uplink]),
        .link_read_request (link_read_request[uplink]),
        .link_read_page    (link_read_page[uplink]),
        .link_read_grant   (link_read_grant[uplink]),
        .link_read_data    (link_read_data),
        .buf_read_request  (buf_read_request[uplink]),
        .buf_read_address  (buf_read_address[uplink]),
        .buf_read_grant    (buf_read_grant[uplink]),
        .buf_read_data     (ram_read_data),
        .buf_read_check    (ram_read_check),
        .release_valid     (reader_release_valid[uplink]),
        .release_ready     (reader_release_ready[uplink]),
        .release_page      (reader_release_page[uplink]),
        .release_urgent    (reader_release_urgent[uplink]),
        .abandon_valid     (reader_abandon_valid[uplink]),
        .abandon_ready     (reader_abandon_ready[uplink]),
        .abandon_owner     (reader_abandon_owner[uplink]),
        .abandon_pages     (reader_abandon_pages[uplink]),
        .word_corrected    (word_corrected[uplink]),
        .word_uncorrectable(word_uncorrectable[uplink]),
        .link_corrected    (link_corrected[uplink]),
        .link_uncorrectable(link_uncorrectable[uplink]),
        .link_error_page   (link_error_page[uplink]),
        .fragment_corrupted(reader_corrupted[uplink]),
        .idle              (reader_idle_each[uplink]),
        .tmr_mismatch      (reader_mismatch[uplink])
    );
  end

  // Page releases and abandoned chains into the allocator. The allocator takes every release.
  // A reader whose release FIFO is past its empty-page limit goes first, which keeps room in
  // both FIFOs for every read, and otherwise the two readers alternate when both offer one. A
  // page waiting in a reader keeps that reader busy, which holds off the rebuild.
  gld_release_arb u_release_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (reader_release_valid),
      .urgent      (reader_release_urgent),
      .taken       (release_ready),
      .grant       (release_grant),
      .grant_index (release_index),
      .tmr_mismatch(release_arb_mismatch)
  );

  assign release_valid = (reader_release_valid != '0);
  assign release_page = reader_release_page[release_index];
  assign reader_release_ready = release_grant & {NumUplinks{release_ready}};

  gld_pair_arb u_abandon_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (reader_abandon_valid),
      .taken       (abandon_ready),
      .grant       (abandon_grant),
      .grant_index (abandon_index),
      .tmr_mismatch(abandon_arb_mismatch)
  );

  assign abandon_valid = (reader_abandon_valid != '0);
  assign abandon_owner = reader_abandon_owner[abandon_index];
  assign abandon_pages = reader_abandon_pages[abandon_index];
  assign reader_abandon_ready = abandon_grant & {NumUplinks{abandon_ready}};

  assign reader_idle = (reader_idle_each == '1);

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

  // Error report, the descriptors ahead of the link table and the link table ahead of the FIFO.
  // One buffer word is read a cycle, so only one reader has word counts, but both walkers may
  // decode a link entry in the same cycle. The sum stays within the three-bit counts.
  always_comb begin
    report_next = '0;
    corrected_early = 3'(word_corrected[0]) + 3'(word_corrected[1])
        + 3'(link_corrected[0]) + 3'(link_corrected[1]) + 3'(desc_corrected);
    uncorrectable_early = 3'(word_uncorrectable[0]) + 3'(word_uncorrectable[1])
        + 3'(link_uncorrectable[0]) + 3'(link_uncorrectable[1]) + 3'(desc_rsp_corrupt);

    corrected_early_up = corrected_early + 3'd1;
    uncorrectable_early_up = uncorrectable_early + 3'd1;

    // The FIFO's decode comes straight from its macro late in the cycle, so it only picks
    // between two sums formed ahead of it. The sums are kept nets, because synthesis otherwise
    // folds the late flags back into the adders.
    report_next.corrected = free_corrected ? corrected_early_up : corrected_early;
    report_next.uncorrectable = free_uncorrectable ? uncorrectable_early_up : uncorrectable_early;
    report_next.fatal = desc_rsp_corrupt || (link_uncorrectable != '0) || free_uncorrectable;
    if (desc_rsp_corrupt) begin
      report_next.fatal_array   = 2'd0;
      report_next.fatal_address = 9'(desc_rsp_address);
    end else if (link_uncorrectable[0]) begin
      report_next.fatal_array   = 2'd1;
      report_next.fatal_address = link_error_page[0];
    end else if (link_uncorrectable[1]) begin
      report_next.fatal_array   = 2'd1;
      report_next.fatal_address = link_error_page[1];
    end else if (free_uncorrectable) begin
      report_next.fatal_array   = 2'd2;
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
      || link_read_arb_mismatch || release_arb_mismatch || abandon_arb_mismatch
      || arbiter_mismatch || (reader_mismatch != '0) || desc_mismatch || report_mismatch
      || inject_taken_mismatch;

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

  // Grant of a page still being released, on the port or held back in either reader
  for (genvar uplink = 0; uplink < NumUplinks; uplink++) begin : g_release_check
    grant_not_released_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (page_grant != '0) && reader_release_valid[uplink]
        |-> page_granted != reader_release_page[uplink].page);
  end

  // Link read-write collision
  link_no_collision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_write_any && link_read_any |-> link_write[link_index].page
      != link_read_page[link_read_index]);

  // Two readers never walk or free the same page
  readers_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reader_release_valid == '1) |-> reader_release_page[0].page != reader_release_page[1].page);

  // Only one reader at a time is past its empty-page limit, and it is offering
  urgent_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) reader_release_urgent != '1);

  urgent_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reader_release_urgent & ~reader_release_valid) == '0);

  // A release held back by the other reader keeps the buffer from idle
  held_release_not_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reader_release_valid != '0) |-> !reader_idle);

  // A head page that waits in its reader for the decode is not offered, so the strand check does
  // not see it. Its chain stays stored until the chain's last page is taken, so its chip cannot
  // be stranded meanwhile.
  for (genvar uplink = 0; uplink < NumUplinks; uplink++) begin : g_unoffered_check
    unoffered_release_stored_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        gen_reader[uplink].u_reader.release_held && !reader_release_valid[uplink]
        |-> u_page_alloc.chains[gen_reader[uplink].u_reader.release_out.page.owner].stored != '0);
  end

  // A flip is stored exactly when the request is taken, and a partial word keeps its true check
  // bits and the request
  inject_flip_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_enable && ram_write && (ram_write_check != write_check)) == inject_take);

  inject_partial_word_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_enable && ram_write && !ram_write_full |-> (ram_write_check == write_check)
      && !inject_take);

  done_follows_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(
      (done_request_valid & done_request_ready) != '0
  ));
`endif

endmodule
