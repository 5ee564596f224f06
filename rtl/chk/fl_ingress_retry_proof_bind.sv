// Binding of the retry credit proof twins
bind fl_ingress_retry fl_ingress_retry_proof_chk u_retry_proof_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lookup_rid_i (lookup_rid_i),
    .retry_i      (retry_i),
    .consume_i    (consume_i),
    .owed_any_o   (owed_any_o),
    .reserved_o   (reserved_o),
    .free_count_i (free_count_i),
    .grant_room_i (grant_room_i),
    .grant_valid_o(grant_valid_o),
    .grant_rid_o  (grant_rid_o)
);
