// Page allocator checker: no page granted while it is out, every page free or out, and releases
// and spare returns taken on the cycle they are offered
module gld_page_alloc_props
  import gld_pkg::*;
  import gld_buf_pkg::*;
#(
    parameter int unsigned NumPages = Pages
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic           [  NumChips-1:0]            page_grant,
    input logic           [     PageW-1:0]            page_granted,
    input logic                                       release_valid,
    input logic                                       release_ready,
    input gld_page_free_t                             release_page,
    input logic           [  NumChips-1:0]            spare_return_valid,
    input logic           [  NumChips-1:0]            spare_return_ready,
    input logic           [  NumChips-1:0][PageW-1:0] spare_return_page,
    input logic           [PageCountW-1:0]            free_pages
);

  localparam int unsigned CountW = $clog2(NumPages + 1);
  localparam logic [NumPages-1:0] FirstPage = NumPages'(1'b1);

  // Page masks. A page number past the last page gives an empty mask.
  logic grant_any;
  logic [NumPages-1:0] granted;
  logic [NumPages-1:0] release_mask;
  logic [NumChips-1:0][NumPages-1:0] spare_mask;

  assign grant_any = |page_grant;
  assign granted = grant_any ? (FirstPage << page_granted) : '0;
  assign release_mask = FirstPage << release_page.page;

  for (genvar chip = 0; chip < NumChips; chip++) begin : g_spare_mask
    assign spare_mask[chip] = FirstPage << spare_return_page[chip];
  end

  // Pages out of the allocator: spares, chains and pages being read
  logic [NumPages-1:0] out_q;
  logic [  CountW-1:0] out_count_q;

  // Pages taken back this cycle
  logic [NumPages-1:0] returned;
  logic [  CountW-1:0] returned_count;

  always_comb begin
    returned = '0;
    returned_count = '0;
    if (release_valid && release_ready) begin
      returned = returned | release_mask;
      returned_count = returned_count + 1'b1;
    end
    for (int unsigned chip = 0; chip < NumChips; chip++) begin
      if (spare_return_valid[chip] && spare_return_ready[chip]) begin
        returned = returned | spare_mask[chip];
        returned_count = returned_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
      out_count_q <= '0;
    end else begin
      out_q <= (out_q & ~returned) | granted;
      out_count_q <= out_count_q + CountW'(grant_any) - returned_count;
    end
  end

  logic grant_in_range;
  logic grant_exclusive;
  logic return_owned;
  logic pages_conserved;
  logic out_counted;

  assign grant_in_range = !grant_any || (granted != '0);
  assign grant_exclusive = (granted & out_q) == '0;
  assign return_owned = ((returned & ~out_q) == '0) && (returned_count == CountW'($countones(
      returned
  )));
  assign pages_conserved = (32'(out_count_q) + 32'(free_pages) == NumPages);
  assign out_counted = (32'(out_count_q) == 32'($countones(out_q)));

  // Releases and spare returns are taken at once
  logic release_taken;
  logic return_served;

  assign release_taken = !release_valid || release_ready;
  assign return_served = (spare_return_valid & ~spare_return_ready) == '0;

`ifdef FORMAL
  // Writers and the reader hand back only pages they hold, each on one port at a time
  always @(*) begin
    if (rst_n) begin
      assume (!release_valid || ((release_mask & out_q) != '0));
      for (int unsigned chip = 0; chip < NumChips; chip++) begin
        assume (!spare_return_valid[chip] || ((spare_mask[chip] & out_q) != '0));
        assume (!(release_valid && spare_return_valid[chip])
                || (release_page.page != spare_return_page[chip]));
        for (int unsigned other = chip + 1; other < NumChips; other++) begin
          assume (!(spare_return_valid[chip] && spare_return_valid[other])
                  || (spare_return_page[chip] != spare_return_page[other]));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      grant_in_range_f : assert (grant_in_range);
      grant_exclusive_f : assert (grant_exclusive);
      pages_conserved_f : assert (pages_conserved);
      out_counted_f : assert (out_counted);
      release_taken_f : assert (release_taken);
      return_served_f : assert (return_served);
    end
  end
`else
  grant_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_in_range);

  grant_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_exclusive);

  return_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n) return_owned);

  pages_conserved_a :
  assert property (@(posedge clk) disable iff (!rst_n) pages_conserved);

  out_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_counted);

  release_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) release_taken);

  return_served_a :
  assert property (@(posedge clk) disable iff (!rst_n) return_served);
`endif

endmodule
