// Checker binding for fl_monitor_table
bind fl_monitor_table fl_monitor_table_chk u_monitor_table_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .head_pop_o (head_pop_o),
    .valid_cmp_q(valid_cmp_q)
);
