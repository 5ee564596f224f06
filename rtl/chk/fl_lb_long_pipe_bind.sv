// Checker binding for the long-op pipeline of the line buffer
bind fl_lb_long_pipe fl_lb_long_pipe_chk #(
    .HAS_FP(HAS_FP)
) u_lb_long_pipe_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .f1_valid_i        (f1_valid_i),
    .f1_fp_i           (f1_fp_i),
    .f1_lane_valid_i   (f1_lane_valid_i),
    .f1_barrier_i      (f1_barrier_i),
    .f4_valid_i        (f4_valid_o),
    .f4_fp_i           (carry_f4.fp),
    .f4_barrier_i      (carry_f4.barrier),
    .f4_rearm_i        (f4_wb_o.rearm),
    .fp_valid_f4_i     (fp_valid_f4),
    .bar_lb_rsp_valid_i(bar_lb_rsp_valid_i)
);
