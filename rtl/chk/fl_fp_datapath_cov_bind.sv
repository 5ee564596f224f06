// Cover point binding for fl_fp_datapath
bind fl_fp_datapath fl_fp_datapath_cov u_fl_fp_datapath_cov (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lb_fp_valid_i  (lb_fp_valid_i[0]),
    .lb_fp_ctrl_i   (lb_fp_ctrl_i[0]),
    .lb_fp_a_i      (lb_fp_a_i),
    .lb_fp_b_i      (lb_fp_b_i),
    .lb_fp_a_valid_i(lb_fp_a_valid_i),
    .lb_fp_b_valid_i(lb_fp_b_valid_i),
    .fp_lb_valid_o  (fp_lb_valid_o),
    .fp_lb_flags_o  (fp_lb_flags_o)
);
