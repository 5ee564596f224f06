// Binding of the home interface proof twins
bind fl_home_if fl_home_if_proof_chk u_home_if_proof_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .home_hif_b_valid_i  (home_hif_b_valid_i),
    .home_hif_b_i        (home_hif_b_i),
    .hif_home_b_ready_o  (hif_home_b_ready_o),
    .hif_home_c_valid_o  (hif_home_c_valid_o),
    .hif_home_c_o        (hif_home_c_o),
    .home_hif_c_ready_i  (home_hif_c_ready_i),
    .home_hif_d_valid_i  (home_hif_d_valid_i),
    .home_hif_d_i        (home_hif_d_i),
    .hif_home_d_ready_o  (hif_home_d_ready_o),
    .trk_hif_acq_valid_i (trk_hif_acq_valid_i),
    .trk_hif_acq_i       (trk_hif_acq_i),
    .slot_line_q         (slot_line_q),
    .is_free             (is_free),
    .lb_hif_rd_ready_i   (lb_hif_rd_ready_i),
    .lb_hif_slot_busy_i  (lb_hif_slot_busy_i),
    .lb_hif_touch_valid_i(lb_hif_touch_valid_i),
    .lb_hif_touch_slot_i (lb_hif_touch_slot_i),
    .acc_hif_slot_hold_i (acc_hif_slot_hold_i)
);
