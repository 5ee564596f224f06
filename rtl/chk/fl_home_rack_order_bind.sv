// Checker binding for fl_home_rack_order
bind fl_home_rack_order fl_home_rack_order_chk #(
    .DEPTH(DEPTH)
) u_home_rack_order_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .first_valid_i (first_valid_i),
    .second_valid_i(second_valid_i),
    .pop           (pop),
    .count_q       (count_q)
);
