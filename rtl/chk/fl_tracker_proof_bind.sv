// Binding of the tracker proof twins
bind fl_tracker fl_tracker_proof_chk u_tracker_proof_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ing_trk_alloc_valid_i(ing_trk_alloc_valid_i),
    .ing_trk_alloc_i      (ing_trk_alloc_i),
    .alloc_idx            (alloc_idx),
    .trk_ing_free_count_o (trk_ing_free_count_o),
    .hif_trk_slot_line_i  (hif_trk_slot_line_i),
    .hif_trk_slot_owned_i (hif_trk_slot_owned_i),
    .trk_lb_issue_valid_o (trk_lb_issue_valid_o),
    .trk_lb_issue_o       (trk_lb_issue_o),
    .lb_trk_free_valid_i  (lb_trk_free_valid_i),
    .lb_trk_free_i        (lb_trk_free_i),
    .lb_trk_rearm_valid_i (lb_trk_rearm_valid_i)
);
