// Page allocator checker
bind gld_page_alloc gld_page_alloc_props #(
    .NumPages(NumPages)
) u_page_alloc_props (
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
