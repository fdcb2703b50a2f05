// Page allocator proof harness: free writers and reader, reset held in the first cycle
module page_alloc_top
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter int unsigned NumPages = Pages
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input gld_cfg_t                                 cfg_now,
    input logic           [NumChips-1:0]            page_request,
    input logic                                     release_valid,
    input gld_page_free_t                           release_page,
    input logic           [NumChips-1:0]            spare_return_valid,
    input logic           [NumChips-1:0][PageW-1:0] spare_return_page
);

  logic [NumChips-1:0] page_grant;
  logic [PageW-1:0] page_granted;
  logic release_ready;
  logic [NumChips-1:0] spare_return_ready;
  logic [PageCountW-1:0] free_pages;
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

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
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_page      (release_page),
      .spare_return_valid(spare_return_valid),
      .spare_return_ready(spare_return_ready),
      .spare_return_page (spare_return_page),
      .used_pages        (),
      .free_pages        (free_pages),
      .tmr_mismatch      ()
  );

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
  // returned-page RAM between its pointers, the read in flight and the prefetch FIFO. We only
  // state this below full size, where the RAM is in flops and its words can be named.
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
              PageIndexW'(u_page_alloc.queue.read_pointer + PageIndexW'(slot))]);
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
    end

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
      end
    end
  end

endmodule
