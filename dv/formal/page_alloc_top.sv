// Page allocator proof harness: free writers and reader, reset held in the first cycle
module page_alloc_top
  import gld_pkg::*;
  import gld_buf_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input gld_cfg_t                       cfg_now,
    input logic           [NumChips-1:0]  page_request,
    input logic           [NumChips-1:0]  page_take,
    input logic                           release_valid,
    input gld_page_free_t                 release_page,
    input logic           [NumChips-1:0]  spare_return_valid,
    input logic [NumChips-1:0][PageW-1:0] spare_return_page
);

  logic [NumChips-1:0] page_grant;
  logic [PageW-1:0] page_granted;
  logic release_ready;
  logic [NumChips-1:0] spare_return_ready;
  logic [PageCountW-1:0] free_pages;
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  gld_page_alloc u_page_alloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_now           (cfg_now),
      .page_request      (page_request),
      .page_grant        (page_grant),
      .page_granted      (page_granted),
      .page_available    (),
      .quota_ok          (),
      .page_take         (page_take),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_page      (release_page),
      .spare_return_valid(spare_return_valid),
      .spare_return_ready(spare_return_ready),
      .spare_return_page (spare_return_page),
      .used_pages        (),
      .free_pages        (free_pages)
  );

  gld_page_alloc_props u_props (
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

endmodule
