// Page allocator proof harness: free writers and reader, reset held in the first cycle
//
// With Losses clear, the reader and the writers are free inputs that only ever hand back pages
// they hold, and no chain is lost. With Losses set, the harness keeps the pages of each writer,
// each chip's stored chains, the chain being read and the pages given up, lets free inputs store,
// strand, read and abandon chains, and checks grants and rebuilds against those sets.
module page_alloc_top
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter int unsigned NumPages = Pages,
    parameter bit Losses = 1'b0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input gld_cfg_t                                 cfg_now,
    input logic           [NumChips-1:0]            page_request,
    input logic                                     release_valid,
    input gld_page_free_t                           release_page,
    input logic           [NumChips-1:0]            spare_return_valid,
    input logic           [NumChips-1:0][PageW-1:0] spare_return_page,

    // Chain moves, used with Losses set
    input logic [NumChips-1:0]               store_valid,
    input logic [NumChips-1:0][NumPages-1:0] store_select,
    input logic                              strand_valid,
    input logic [   ChipW-1:0]               strand_chip,
    input logic [NumPages-1:0]               strand_select,
    input logic                              read_valid,
    input logic [   ChipW-1:0]               read_chip,
    input logic [NumPages-1:0]               read_select,
    input logic                              free_valid,
    input logic [NumPages-1:0]               free_select,
    input logic                              abandon_now,
    input logic                              reclaim
);

  logic [NumChips-1:0] page_grant;
  logic [PageW-1:0] page_granted;
  logic release_ready;
  logic [NumChips-1:0] spare_return_ready;
  logic [PageCountW-1:0] free_pages;
  logic [PageCountW-1:0] used_pages;
  logic rebuild;
  logic started = 1'b0;

  // Allocator inputs, from the free inputs or from the chain model
  logic alloc_release_valid;
  gld_page_free_t alloc_release_page;
  logic [NumChips-1:0] chain_stored;
  logic [NumChips-1:0][PageCountW-1:0] chain_pages;
  logic [NumChips-1:0] chain_stranded;
  logic reader_idle;
  logic alloc_reclaim;
  logic abandon_valid;
  logic abandon_ready;
  logic [ChipW-1:0] abandon_owner;
  logic [PageCountW-1:0] abandon_pages;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // A writer holds one spare at a time and gets it only by a grant, so it returns at most one
  // page between two grants of its own, and never asks for a page while it returns one
  logic [NumChips-1:0] returned_since_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned_since_grant <= '0;
    end else begin
      returned_since_grant <= (returned_since_grant | spare_return_valid) & ~page_grant;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume ((spare_return_valid & returned_since_grant) == '0);
      assume ((spare_return_valid & page_request) == '0);
    end
  end

  // So a chip's slot is empty whenever its writer returns a spare
  for (genvar chip = 0; chip < NumChips; chip++) begin : g_slot_check
    always @(posedge clk) begin
      if (rst_n) begin
        slot_returned_f : assert (!u_page_alloc.spare_slot[chip].valid
            || returned_since_grant[chip]);
      end
    end
  end

  gld_page_alloc #(
      .NumPages(NumPages)
  ) u_page_alloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_now           (cfg_now),
      .page_request      (page_request),
      .page_grant        (page_grant),
      .page_granted      (page_granted),
      .page_available    (),
      .quota_refused     (),
      .release_valid     (alloc_release_valid),
      .release_ready     (release_ready),
      .release_page      (alloc_release_page),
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
      .reclaim           (alloc_reclaim),
      .used_pages        (used_pages),
      .free_pages        (free_pages),
      .lost_pages        (),
      .rebuild           (rebuild),
      .guarantee_at_risk (),
      .free_corrected    (),
      .free_uncorrectable(),
      .free_error_slot   (),
      .tmr_mismatch      ()
  );

  if (!Losses) begin : g_free
    // No chain is stored, stranded or abandoned, and the reader is never idle, so nothing is lost
    // and no rebuild starts
    assign alloc_release_valid = release_valid;
    assign alloc_release_page = release_page;
    assign chain_stored = '0;
    assign chain_pages = '0;
    assign chain_stranded = '0;
    assign reader_idle = 1'b0;
    assign alloc_reclaim = 1'b0;
    assign abandon_valid = 1'b0;
    assign abandon_owner = '0;
    assign abandon_pages = '0;

    always @(*) begin
      if (rst_n) assume (!release_page.last);
    end

    gld_page_alloc_props #(
        .NumPages(NumPages)
    ) u_props (
        .clk               (clk),
        .rst_n             (rst_n),
        .page_grant        (page_grant),
        .page_granted      (page_granted),
        .release_valid     (release_valid),
        .release_ready     (release_ready),
        .release_page      (release_page),
        .spare_return_valid(spare_return_valid),
        .spare_return_ready(spare_return_ready),
        .spare_return_page (spare_return_page),
        .free_pages        (free_pages)
    );

  // Grants of each page, counted up to two
  logic [NumPages-1:0][1:0] grants;
  logic every_page_reused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants <= '0;
    end else begin
      for (int unsigned page = 0; page < NumPages; page++) begin
        if ((page_grant != '0) && (page_granted == PageW'(page)) && (grants[page] != 2'd2)) begin
          grants[page] <= grants[page] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    every_page_reused = 1'b1;
    for (int unsigned page = 0; page < NumPages; page++) begin
      every_page_reused = every_page_reused && (grants[page] == 2'd2);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      every_page_reused_c : cover (every_page_reused);
    end
  end

  // Induction needs to know where the allocator keeps each free page: the fresh range, the
  // returned-page RAM between its pointers, the read in flight, the prefetch FIFO and the chips'
  // slots of returned spares. We only state this below full size, where the RAM is in flops and
  // its words can be named.
  if (NumPages < Pages) begin : g_queue_invariants
    localparam int unsigned PageIndexW = $clog2(NumPages);
    localparam int unsigned CountW = $clog2(NumPages + 1);
    localparam int unsigned PrefetchDepth = 2;
    localparam int unsigned PrefetchIndexW = $clog2(PrefetchDepth);
    localparam logic [NumPages-1:0] FirstPage = NumPages'(1'b1);

    logic [NumPages-1:0] free_mask;
    logic [PrefetchIndexW-1:0] prefetch_read;
    logic [PrefetchIndexW-1:0] prefetch_write;
    logic fresh_bounded;
    logic returned_pointers;
    logic prefetch_pointers;
    logic free_located;
    logic free_distinct;

    // Voted pointers of the prefetch FIFO
    assign prefetch_read  = u_page_alloc.u_prefetch.control.read_pointer;
    assign prefetch_write = u_page_alloc.u_prefetch.control.write_pointer;

    always_comb begin
      free_mask = '0;
      for (int unsigned page = 0; page < NumPages; page++) begin
        if (CountW'(page) >= u_page_alloc.fresh_count) begin
          free_mask[page] = 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < NumPages; slot++) begin
        if (CountW'(slot) < u_page_alloc.queue.count) begin
          free_mask = free_mask | (FirstPage << u_page_alloc.u_returned_pages.gen_flops.storage[
              PageIndexW'(u_page_alloc.queue.read_pointer + PageIndexW'(slot))][PageIndexW-1:0]);
        end
      end
      if (u_page_alloc.queue.fetch_inflight) begin
        free_mask = free_mask | (FirstPage << u_page_alloc.ram_read_data);
      end
      for (int unsigned slot = 0; slot < PrefetchDepth; slot++) begin
        if (slot < 32'(u_page_alloc.u_prefetch.count)) begin
          free_mask = free_mask | (FirstPage << u_page_alloc.u_prefetch.storage[
              PrefetchIndexW'(prefetch_read + PrefetchIndexW'(slot))]);
        end
      end
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        if (u_page_alloc.spare_slot[chip].valid) begin
          free_mask = free_mask | (FirstPage << u_page_alloc.spare_slot[chip].page);
        end
      end
    end

    // Every returned page waiting in the RAM, or read from it, is a valid codeword
    localparam int unsigned FreeCheckW = secded_check_w(PageIndexW);
    logic [NumPages-1:0] slot_coded;
    logic read_coded;
    logic [FreeCheckW-1:0] read_check;

    for (genvar slot = 0; slot < NumPages; slot++) begin : g_slot_code
      logic [FreeCheckW-1:0] check;
      logic [PageIndexW-1:0] offset;

      gld_secded_enc #(
          .DataW(PageIndexW)
      ) u_encoder (
          .data (u_page_alloc.u_returned_pages.gen_flops.storage[slot][PageIndexW-1:0]),
          .check(check)
      );

      assign offset = PageIndexW'(slot) - u_page_alloc.queue.read_pointer;
      assign slot_coded[slot] = (CountW'(offset) >= u_page_alloc.queue.count) || (check
          == u_page_alloc.u_returned_pages.gen_flops.storage[slot][PageIndexW+:FreeCheckW]);
    end

    gld_secded_enc #(
        .DataW(PageIndexW)
    ) u_read_encoder (
        .data (u_page_alloc.u_returned_pages.read_data[PageIndexW-1:0]),
        .check(read_check)
    );

    assign read_coded = (read_check == u_page_alloc.u_returned_pages.read_data[PageIndexW+:FreeCheckW]);

    assign fresh_bounded = (u_page_alloc.fresh_count <= CountW'(NumPages));
    assign returned_pointers = (32'(u_page_alloc.queue.count) <= NumPages)
        && (u_page_alloc.queue.write_pointer
            == PageIndexW'(u_page_alloc.queue.read_pointer + u_page_alloc.queue.count));
    assign prefetch_pointers = (32'(u_page_alloc.u_prefetch.count) <= PrefetchDepth)
        && (prefetch_write == PrefetchIndexW'(prefetch_read + u_page_alloc.u_prefetch.count));
    assign free_located = (free_mask == ~u_props.out_q);
    assign free_distinct = (32'($countones(free_mask)) == 32'(free_pages));

    always @(posedge clk) begin
      if (rst_n) begin
        fresh_bounded_f : assert (fresh_bounded);
        returned_pointers_f : assert (returned_pointers);
        prefetch_pointers_f : assert (prefetch_pointers);
        free_located_f : assert (free_located);
        free_distinct_f : assert (free_distinct);
        returned_coded_f : assert (&slot_coded);
        read_coded_f : assert (!u_page_alloc.queue.fetch_inflight || read_coded);
        no_drain_f : assert (!u_page_alloc.loss.draining);
        no_hold_f : assert (!u_page_alloc.loss.hold);
        no_drop_f : assert (!u_page_alloc.drop_pending);
      end
    end
  end

  end else begin : g_losses
    localparam int unsigned CountW = $clog2(NumPages + 1);
    localparam logic [NumPages-1:0] FirstPage = NumPages'(1'b1);

    // Where each page out of the allocator is
    logic [NumChips-1:0][NumPages-1:0] held_mask;
    logic [NumChips-1:0][NumPages-1:0] stored_mask;
    logic [NumChips-1:0][CountW-1:0] stored_count;
    logic [NumPages-1:0] reading_mask;
    logic [ChipW-1:0] reading_chip;
    logic [NumPages-1:0] detached_mask;
    logic release_pending;
    gld_page_free_t release_held;

    logic [NumPages-1:0] granted;
    logic [NumChips-1:0][NumPages-1:0] spare_mask;
    logic [NumChips-1:0] spare_taken;
    logic [NumPages-1:0] release_mask;
    logic [NumPages-1:0] out_mask;
    logic [NumChips-1:0][CountW-1:0] waiting;
    logic read_issue;
    logic release_issue;
    logic [CountW-1:0] reading_left;
    gld_page_free_t release_next;

    assign granted = (page_grant != '0) ? (FirstPage << page_granted) : '0;
    assign release_mask = FirstPage << release_held.page;
    assign spare_taken = spare_return_valid & spare_return_ready;

    // Chains of a chip not yet taken by the reader
    for (genvar chip = 0; chip < NumChips; chip++) begin : g_chip
      assign spare_mask[chip] = FirstPage << spare_return_page[chip];
      assign waiting[chip] = stored_count[chip]
          - CountW'((reading_mask != '0 || release_pending) && (reading_chip == ChipW'(chip)));
      assign chain_stored[chip] = store_valid[chip];
      assign chain_pages[chip] = PageCountW'($countones(store_select[chip]));
      assign chain_stranded[chip] = strand_valid && (strand_chip == ChipW'(chip));
    end

    always_comb begin
      out_mask = detached_mask | reading_mask | (release_pending ? release_mask : '0);
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        out_mask = out_mask | held_mask[chip] | stored_mask[chip];
      end
    end

    // The reader takes a chain when it has finished the last one, and frees one page at a time
    assign read_issue = read_valid && (reading_mask == '0) && !release_pending;
    assign release_issue = free_valid && (reading_mask != '0) && !release_pending;
    assign reading_left = CountW'($countones(reading_mask));

    always_comb begin
      release_next.page = '0;
      for (int unsigned page = 0; page < NumPages; page++) begin
        if (free_select[page]) release_next.page = PageW'(page);
      end
      release_next.owner = reading_chip;
      release_next.last = abandon_now || (reading_left == CountW'(1));
    end

    // The pages left in an abandoned chain go to the allocator as the reader stops
    assign abandon_valid = release_issue && abandon_now;
    assign abandon_owner = reading_chip;
    assign abandon_pages = PageCountW'(reading_left - 1'b1);

    assign alloc_release_valid = release_pending;
    assign alloc_release_page = release_held;
    assign reader_idle = (reading_mask == '0) && !release_pending;
    assign alloc_reclaim = reclaim;

    // What a writer, the descriptor store and the reader may do. The quota settings stay
    // fixed, since the other proofs cover them.
    always @(*) begin
      assume (cfg_now.guarantee_pages == PageW'(1) && cfg_now.pool_alpha_log2 == 3'd3);
      // Two chips are enough to meet one chip's stranding while another chip works
      assume (page_request[NumChips-1:2] == '0 && spare_return_valid[NumChips-1:2] == '0
          && store_valid[NumChips-1:2] == '0 && strand_chip < ChipW'(2) && read_chip < ChipW'(2));
      if (rst_n) begin
        for (int unsigned chip = 0; chip < NumChips; chip++) begin
          assume (!spare_return_valid[chip] || ((spare_mask[chip] & held_mask[chip]) != '0));
          assume (!store_valid[chip] || ((store_select[chip] != '0)
              && ((store_select[chip] & ~held_mask[chip]) == '0)
              && !(spare_return_valid[chip] && ((store_select[chip] & spare_mask[chip]) != '0))));
          for (int unsigned other = chip + 1; other < NumChips; other++) begin
            assume (!(spare_return_valid[chip] && spare_return_valid[other])
                    || (spare_return_page[chip] != spare_return_page[other]));
          end
        end
        // A stranded or read chain is part of the chip's stored pages, and the chains left
        // behind keep at least a page each
        assume (!strand_valid || ((waiting[strand_chip] != '0) && (strand_select != '0)
            && ((strand_select & ~stored_mask[strand_chip]) == '0)
            && (32'($countones(stored_mask[strand_chip] & ~strand_select))
                >= 32'(waiting[strand_chip]) - 1)
            && ((waiting[strand_chip] != CountW'(1))
                || (strand_select == stored_mask[strand_chip]))));
        assume (!read_issue || ((waiting[read_chip] != '0) && (read_select != '0)
            && ((read_select & ~stored_mask[read_chip]) == '0)
            && (32'($countones(stored_mask[read_chip] & ~read_select))
                >= 32'(waiting[read_chip]) - 1)
            && ((waiting[read_chip] != CountW'(1)) || (read_select == stored_mask[read_chip]))
            && !(strand_valid && (strand_chip == read_chip)
                 && ((strand_select & read_select) != '0))));
        assume (!release_issue || (($countones(free_select) == 1)
            && ((free_select & ~reading_mask) == '0)));
        assume (!(release_issue && abandon_now) || abandon_ready);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_mask <= '0;
        stored_mask <= '0;
        stored_count <= '0;
        reading_mask <= '0;
        reading_chip <= '0;
        detached_mask <= '0;
        release_pending <= 1'b0;
        release_held <= '0;
      end else begin
        for (int unsigned chip = 0; chip < NumChips; chip++) begin
          held_mask[chip] <= (held_mask[chip] & ~(spare_taken[chip] ? spare_mask[chip] : '0)
              & ~(store_valid[chip] ? store_select[chip] : '0))
              | (page_grant[chip] ? granted : '0);
          stored_mask[chip] <= (stored_mask[chip] | (store_valid[chip] ? store_select[chip] : '0))
              & ~((strand_valid && (strand_chip == ChipW'(chip))) ? strand_select : '0)
              & ~((read_issue && (read_chip == ChipW'(chip))) ? read_select : '0);
          stored_count[chip] <= stored_count[chip] + CountW'(store_valid[chip])
              - CountW'(chain_stranded[chip])
              - CountW'(release_pending && release_ready && release_held.last
                        && (release_held.owner == ChipW'(chip)));
        end
        if (read_issue) begin
          reading_mask <= read_select;
          reading_chip <= read_chip;
        end else if (release_issue) begin
          reading_mask <= abandon_now ? '0 : (reading_mask & ~free_select);
        end
        if (release_issue) begin
          release_pending <= 1'b1;
          release_held <= release_next;
        end else if (release_ready) begin
          release_pending <= 1'b0;
        end
        if (rebuild) begin
          detached_mask <= '0;
        end else begin
          detached_mask <= detached_mask | (strand_valid ? strand_select : '0)
              | ((release_issue && abandon_now) ? (reading_mask & ~free_select) : '0);
        end
      end
    end

    // No page is granted while a writer holds it, while it is in a chain, being read, on its way
    // back or given up, and a rebuild finds every page but the given-up ones back
    logic grant_exclusive;
    logic rebuild_at_idle;
    logic pages_conserved;

    assign grant_exclusive = (granted & out_mask) == '0;
    assign rebuild_at_idle = !rebuild || (out_mask == detached_mask);
    assign pages_conserved = (32'(used_pages) + 32'(free_pages) == NumPages);

    always @(posedge clk) begin
      if (rst_n) begin
        grant_in_range_f : assert ((page_grant == '0) || (granted != '0));
        grant_exclusive_f : assert (grant_exclusive);
        rebuild_at_idle_f : assert (rebuild_at_idle);
        pages_conserved_f : assert (pages_conserved);
        rebuild_c : cover (rebuild && (detached_mask != '0));
        lost_grant_c : cover ((granted & ~out_mask) != '0 && (u_page_alloc.loss.lost != '0));
      end
    end
  end

endmodule
