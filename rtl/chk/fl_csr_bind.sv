// Checker binding for fl_csr
bind fl_csr fl_csr_chk #(
    .HAS_FP  (HAS_FP),
    .FEATURES(FEATURES)
) u_fl_csr_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .apb_psel_i    (apb_psel_i),
    .apb_penable_i (apb_penable_i),
    .apb_pwrite_i  (apb_pwrite_i),
    .apb_paddr_i   (apb_paddr_i),
    .apb_pwdata_i  (apb_pwdata_i),
    .apb_pstrb_i   (apb_pstrb_i),
    .apb_prdata_o  (apb_prdata_o),
    .apb_pready_o  (apb_pready_o),
    .apb_pslverr_o (apb_pslverr_o),
    .csr_cfg_o     (csr_cfg_o),
    .ing_csr_err_i (ing_csr_err_i),
    .lb_csr_err_i  (lb_csr_err_i),
    .hif_csr_err_i (hif_csr_err_i),
    .csr_irq_o     (csr_irq_o),
    .err_valid_q   (err_valid_q),
    .err_overflow_q(err_overflow_q),
    .err_code_q    (err_code_q),
    .err_rid_q     (err_rid_q),
    .err_txn_q     (err_txn_q),
    .err_line_q    (err_line_q),
    .err_count_q   (err_count_q),
    .irq_enable_q  (irq_enable_q)
);
