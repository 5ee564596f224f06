// Cover point binding for the accumulate manager
bind fl_acc_manager fl_acc_manager_cov u_acc_manager_cov (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .acc_trk_slot_mode_o  (acc_trk_slot_mode_o),
    .acc_lb_inject_valid_o(acc_lb_inject_valid_o),
    .acc_lb_inject_o      (acc_lb_inject_o),
    .hif_acc_recall_i     (hif_acc_recall_i)
);
