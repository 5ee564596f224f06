// Binding of the beat buffer proof twins
bind fl_ingress_beat_buffer fl_ingress_beat_buffer_proof_chk #(
    .DEPTH(DEPTH)
) u_beats_proof_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (push_i),
    .push_beat_i  (push_beat_i),
    .pop_count_i  (pop_count_i),
    .first_beat_o (first_beat_o),
    .second_beat_o(second_beat_o),
    .count_o      (count_o)
);
