// FIFO order checker on every FIFO
bind gld_fifo gld_fifo_props #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_fifo_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
