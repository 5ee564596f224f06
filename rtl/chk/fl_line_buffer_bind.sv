// Checker binding for the line buffer
bind fl_line_buffer fl_line_buffer_chk u_line_buffer_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .trk_lb_issue_valid_i  (trk_lb_issue_valid_i),
    .trk_lb_issue_i        (trk_lb_issue_i),
    .lb_trk_free_valid_i   (lb_trk_free_valid_o),
    .lb_trk_free_i         (lb_trk_free_o),
    .lb_trk_bank_block_i   (lb_trk_bank_block_o),
    .lb_trk_wb_free_int_i  (lb_trk_wb_free_int_o),
    .hif_lb_fill_valid_i   (hif_lb_fill_valid_i),
    .hif_lb_fill_slot_i    (hif_lb_fill_i.slot),
    .lb_hif_bank_wr_free_i (lb_hif_bank_wr_free_o),
    .hif_lb_rd_valid_i     (hif_lb_rd_valid_i),
    .hif_lb_rd_slot_i      (hif_lb_rd_slot_i),
    .lb_hif_rd_ready_i     (lb_hif_rd_ready_o),
    .lb_hif_rd_data_valid_i(lb_hif_rd_data_valid_o),
    .lb_hif_rd_data_slot_i (lb_hif_rd_data_o.slot),
    .lb_hif_slot_busy_i    (lb_hif_slot_busy_o),
    .lb_egr_rsp_valid_i    (lb_egr_rsp_valid_o),
    .lb_csr_commit_i       (lb_csr_commit_o),
    .lb_wb_write_i         (write_wb),
    .lb_wb_bank_i          (wb_q.slot[0])
);
