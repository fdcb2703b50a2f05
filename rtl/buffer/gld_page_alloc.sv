// Page allocator
//
// Pages come from a fresh-page counter until every page has been handed out once, then from a
// FIFO of returned pages in a two-port RAM, so reset needs no sweep. One spare page is granted
// per cycle by round robin among the writers. A writer charges a page to its chip when it takes
// its spare into a chain and the reader's release uncharges it, which gives the per-chip counts
// behind the guarantee and the shared pool.
module gld_page_alloc
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter type cfg_t = gld_cfg_t,
    // Proofs use a smaller power of two. Page numbers then sit in the low bits of the ports.
    parameter int unsigned NumPages = Pages
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_now,

    // Spare pages for the writers
    input  logic [NumChips-1:0] page_request,
    output logic [NumChips-1:0] page_grant,
    output logic [   PageW-1:0] page_granted,
    output logic                page_available,
    output logic [NumChips-1:0] quota_ok,
    input  logic [NumChips-1:0] page_take,

    // Pages released by the reader
    input  logic           release_valid,
    output logic           release_ready,
    input  gld_page_free_t release_page,

    // Spare pages returned by the writers
    input  logic [NumChips-1:0]            spare_return_valid,
    output logic [NumChips-1:0]            spare_return_ready,
    input  logic [NumChips-1:0][PageW-1:0] spare_return_page,

    output logic [PageCountW-1:0] used_pages,
    output logic [PageCountW-1:0] free_pages
);

  localparam int unsigned PageIndexW = $clog2(NumPages);
  localparam int unsigned CountW = $clog2(NumPages + 1);
  localparam logic [CountW-1:0] AllPages = CountW'(NumPages);
  localparam int unsigned Sources = NumChips + 1;
  localparam int unsigned SourceW = $clog2(Sources);
  localparam int unsigned PrefetchDepth = 2;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam logic [NumChips-1:0] FirstChip = NumChips'(1'b1);

  // The FIFO pointers wrap at a power of two
  if (NumPages != (1 << PageIndexW) || NumPages > Pages) begin : g_size_check
    $fatal(1, "gld_page_alloc: NumPages must be a power of two up to %0d", Pages);
  end

  // Quota widths
  localparam int unsigned QuotaW = (CountW > PageW) ? CountW : PageW;
  localparam int unsigned PoolTotalW = QuotaW + ChipW;
  localparam int unsigned AlphaFractionW = 3;
  localparam int unsigned AlphaLog2Max = 7;
  localparam int unsigned ScaledW = CountW + AlphaLog2Max;
  localparam int unsigned CompareW = ScaledW + AlphaFractionW;

  // Fresh pages
  logic [CountW-1:0] fresh_next;
  logic fresh_left;

  // Returned-page FIFO
  logic [PageIndexW-1:0] ram_write_pointer;
  logic [PageIndexW-1:0] ram_read_pointer;
  logic [CountW-1:0] ram_count;
  logic ram_write;
  logic [PageIndexW-1:0] ram_write_page;
  logic ram_read;
  logic [PageIndexW-1:0] ram_read_data;
  logic fetch_inflight;
  logic prefetch_in_ready;
  logic prefetch_valid;
  logic prefetch_pop;
  logic [PageIndexW-1:0] prefetch_page;
  logic [PrefetchCountW-1:0] prefetch_count;

  // Grants
  logic offer_valid;
  logic grant_any;
  logic [$clog2(NumChips)-1:0] grant_index;

  // Releases and returns
  logic [Sources-1:0] source_request;
  logic [Sources-1:0] source_grant;
  logic [SourceW-1:0] source_index;
  logic source_valid;
  gld_page_free_t released;

  // Quota
  logic [NumChips-1:0][CountW-1:0] chip_used;
  logic [NumChips-1:0][CountW-1:0] pool_used;
  logic [NumChips-1:0] below_guarantee;
  logic [QuotaW-1:0] guarantee;
  logic [PoolTotalW-1:0] guaranteed_total;
  logic [PoolTotalW-1:0] pool_total;
  logic [PoolTotalW-1:0] pool_size;
  logic [PoolTotalW-1:0] pool_free;
  logic [ScaledW-1:0] pool_free_scaled;

  // Page on offer
  assign fresh_left = (fresh_next != AllPages);
  assign offer_valid = fresh_left || prefetch_valid;
  assign page_granted = fresh_left ? fresh_next[PageIndexW-1:0] : prefetch_page;
  assign page_available = offer_valid || fetch_inflight || (ram_count != '0);

  gld_rr_arb #(
      .N(NumChips)
  ) u_grant_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (page_request & {NumChips{offer_valid}}),
      .advance    (1'b1),
      .grant      (page_grant),
      .grant_index(grant_index),
      .grant_valid(grant_any)
  );

  // Releases and spare returns share the FIFO's write port
  assign source_request = {spare_return_valid, release_valid};

  gld_rr_arb #(
      .N(Sources)
  ) u_release_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .advance    (1'b1),
      .grant      (source_grant),
      .grant_index(source_index),
      .grant_valid(source_valid)
  );

  assign release_ready = source_grant[0];
  assign spare_return_ready = source_grant[Sources-1:1];

  always_comb begin
    released = release_page;
    if (source_index != '0) begin
      released.page = spare_return_page[ChipW'(source_index-1'b1)];
      released.owner = '0;
      released.charged = 1'b0;
    end
  end

  assign ram_write = source_valid;
  assign ram_write_page = released.page[PageIndexW-1:0];

  // Read ahead into the prefetch FIFO, one page in flight
  assign prefetch_pop = grant_any && !fresh_left;
  assign ram_read = (ram_count != '0)
      && ((32'(prefetch_count) + 32'(fetch_inflight) - 32'(prefetch_pop)) < PrefetchDepth);

  gld_ram_2p #(
      .WIDTH(PageIndexW),
      .DEPTH(NumPages)
  ) u_returned_pages (
      .clk          (clk),
      .write_enable (ram_write),
      .write_address(ram_write_pointer),
      .write_data   (ram_write_page),
      .read_enable  (ram_read),
      .read_address (ram_read_pointer),
      .read_data    (ram_read_data)
  );

  gld_fifo #(
      .T    (logic [PageIndexW-1:0]),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_inflight),
      .in_ready (prefetch_in_ready),
      .in_data  (ram_read_data),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_pop),
      .out_data (prefetch_page),
      .count    (prefetch_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next <= '0;
      ram_write_pointer <= '0;
      ram_read_pointer <= '0;
      ram_count <= '0;
      fetch_inflight <= 1'b0;
      used_pages <= '0;
    end else begin
      if (grant_any && fresh_left) begin
        fresh_next <= fresh_next + 1'b1;
      end
      if (ram_write) begin
        ram_write_pointer <= ram_write_pointer + 1'b1;
      end
      if (ram_read) begin
        ram_read_pointer <= ram_read_pointer + 1'b1;
      end
      ram_count <= ram_count + CountW'(ram_write) - CountW'(ram_read);
      fetch_inflight <= ram_read;
      used_pages <= used_pages + PageCountW'(grant_any) - PageCountW'(ram_write);
    end
  end

  assign free_pages = (AllPages - fresh_next) + ram_count + CountW'(prefetch_count)
      + CountW'(fetch_inflight);

  // Pages charged to each chip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_used <= '0;
    end else begin
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        chip_used[chip] <= chip_used[chip] + CountW'(page_take[chip])
            - CountW'(ram_write && released.charged && (released.owner == ChipW'(chip)));
      end
    end
  end

  // Quota, two register stages, so a decision sees counts up to two cycles old
  assign guarantee = QuotaW'(cfg_now.guarantee_pages);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_used <= '0;
      below_guarantee <= '0;
      pool_total <= '0;
    end else begin
      automatic logic [PoolTotalW-1:0] total = '0;
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        below_guarantee[chip] <= (chip_used[chip] < guarantee);
        if (chip_used[chip] >= guarantee) begin
          pool_used[chip] <= chip_used[chip] - guarantee;
          total = total + PoolTotalW'(chip_used[chip] - guarantee);
        end else begin
          pool_used[chip] <= '0;
        end
      end
      pool_total <= total;
    end
  end

  assign guaranteed_total = PoolTotalW'(NumChips) * PoolTotalW'(guarantee);
  assign pool_size = (guaranteed_total >= PoolTotalW'(NumPages)) ? '0
      : PoolTotalW'(NumPages) - guaranteed_total;
  assign pool_free = (pool_size > pool_total) ? pool_size - pool_total : '0;
  assign pool_free_scaled = ScaledW'(pool_free) << cfg_now.pool_alpha_log2;

  // Alpha is 2^POOL_ALPHA eighths. We compare eight times the pool pages with the free pool
  // pages shifted by POOL_ALPHA, so no divide is needed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_ok <= '0;
    end else begin
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        quota_ok[chip] <= below_guarantee[chip]
            || ((CompareW'(pool_used[chip]) << AlphaFractionW) < CompareW'(pool_free_scaled));
      end
    end
  end

`ifndef SYNTHESIS
  logic [PoolTotalW-1:0] charged_total;

  always_comb begin
    charged_total = '0;
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      charged_total = charged_total + PoolTotalW'(chip_used[chip]);
    end
  end

  cfg_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_now));

  grant_index_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_grant == (grant_any ? (FirstChip << grant_index) : '0));

  page_conservation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      used_pages + free_pages == PageCountW'(NumPages));

  prefetch_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_inflight |-> prefetch_in_ready);

  release_needs_used_a :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> used_pages != '0);

  returned_count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= AllPages);

  for (genvar chip = 0; chip < NumChips; chip++) begin : g_chip_checks
    charge_no_underflow_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_write && released.charged && (released.owner == ChipW'(unsigned'(chip)))
        |-> chip_used[chip] != '0 || page_take[chip]);
  end

  charged_within_used_a :
  assert property (@(posedge clk) disable iff (!rst_n) charged_total <= PoolTotalW'(used_pages));

  release_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready |=> release_valid && $stable(
      release_page
  ));
`endif

endmodule
