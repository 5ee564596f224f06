// Checker binding for every fl_fifo
bind fl_fifo fl_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .pop_i  (pop_i),
    .full_o (full_o),
    .count_o(count_o)
);
