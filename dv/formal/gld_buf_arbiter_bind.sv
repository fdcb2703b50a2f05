// Buffer port arbiter checker
bind gld_buf_arbiter gld_buf_arbiter_props u_buf_arbiter_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .reader_request(reader_request),
    .reader_address(reader_address),
    .reader_grant  (reader_grant),
    .writer_valid  (writer_valid),
    .writer_urgent (writer_urgent),
    .writer_write  (writer_write),
    .writer_grant  (writer_grant),
    .ram_enable    (ram_enable),
    .ram_write     (ram_write),
    .ram_address   (ram_address),
    .ram_write_data(ram_write_data),
    .ram_write_full(ram_write_full)
);
