// Page allocator checker: no page granted while it is out, and every page free or out
module gld_page_alloc_props
  import gld_pkg::*;
  import gld_buf_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic           [      NumChips-1:0] page_grant,
    input logic           [         PageW-1:0] page_granted,
    input logic                                 release_valid,
    input logic                                 release_ready,
    input gld_page_free_t                       release_page,
    input logic           [      NumChips-1:0] spare_return_valid,
    input logic           [      NumChips-1:0] spare_return_ready,
    input logic           [NumChips-1:0][PageW-1:0] spare_return_page,
    input logic           [    PageCountW-1:0] free_pages
);

  // Grants and the pages taken back this cycle
  logic grant_any;
  logic [Pages-1:0] returned;
  logic [PageCountW-1:0] returned_count;
  logic return_owned;

  assign grant_any = |page_grant;

  always_comb begin
    returned = '0;
    returned_count = '0;
    if (release_valid && release_ready) begin
      returned[release_page.page] = 1'b1;
      returned_count = returned_count + 1'b1;
    end
    for (int unsigned c = 0; c < NumChips; c++) begin
      if (spare_return_valid[c] && spare_return_ready[c]) begin
        returned[spare_return_page[c]] = 1'b1;
        returned_count = returned_count + 1'b1;
      end
    end
  end

  // Pages out of the allocator: spares, chains and pages being read
  logic [Pages-1:0] out_q;
  logic [PageCountW-1:0] out_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
      out_count_q <= '0;
    end else begin
      out_q <= (out_q & ~returned) | (grant_any ? (Pages'(1'b1) << page_granted) : '0);
      out_count_q <= out_count_q + PageCountW'(grant_any) - returned_count;
    end
  end

  logic grant_exclusive;
  logic pages_conserved;
  logic out_counted;

  assign grant_exclusive = !grant_any || !out_q[page_granted];
  assign return_owned = ((returned & ~out_q) == '0) && (returned_count == PageCountW'($countones(returned)));
  assign pages_conserved = (32'(out_count_q) + 32'(free_pages) == Pages);
  assign out_counted = (32'(out_count_q) == 32'($countones(out_q)));

`ifdef FORMAL
  // Writers and the reader hand back only pages they hold, each on one port at a time
  always @(*) begin
    if (rst_n) begin
      assume (!release_valid || out_q[release_page.page]);
      for (int unsigned c = 0; c < NumChips; c++) begin
        assume (!spare_return_valid[c] || out_q[spare_return_page[c]]);
        assume (!(release_valid && spare_return_valid[c]) || (release_page.page != spare_return_page[c]));
        for (int unsigned d = c + 1; d < NumChips; d++) begin
          assume (!(spare_return_valid[c] && spare_return_valid[d]) ||
                  (spare_return_page[c] != spare_return_page[d]));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      grant_exclusive_f : assert (grant_exclusive);
      pages_conserved_f : assert (pages_conserved);
      out_counted_f : assert (out_counted);
    end
  end
`else
  grant_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |-> !out_q[page_granted]);

  return_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n) return_owned);

  pages_conserved_a :
  assert property (@(posedge clk) disable iff (!rst_n) pages_conserved);

  out_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_counted);
`endif

endmodule
