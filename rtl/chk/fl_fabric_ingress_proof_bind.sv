// Binding of the ingress link credit proof twins
bind fl_fabric_ingress fl_fabric_ingress_proof_chk u_ingress_proof_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .fab_ing_req_valid_i  (fab_ing_req_valid_i),
    .ing_fab_req_credit_o (ing_fab_req_credit_o),
    .fab_ing_dat_valid_i  (fab_ing_dat_valid_i),
    .ing_fab_dat_credit_o (ing_fab_dat_credit_o),
    .ing_trk_alloc_valid_o(ing_trk_alloc_valid_o),
    .rsp_fire             (rsp_fire),
    .dec_valid_q          (dec_valid_q),
    .hdr_count            (hdr_count),
    .beat_count           (beat_count),
    .req_pending          (u_req_credit.pending_q),
    .dat_pending          (u_dat_credit.pending_q)
);
