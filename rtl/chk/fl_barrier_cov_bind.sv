// Cover point binding for the barrier unit
bind fl_barrier fl_barrier_cov u_barrier_cov (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .arrival_closes      (cmp_valid_q && (cmp_q.kind == ACC_ARRIVE) && cmp_update.close),
    .arrival_at_deadline ((entry_rd_data.timeout != '0) && (entry_rd_data.deadline == tick_q)),
    .sweep_close         (cmp_valid_q && (cmp_q.kind == ACC_SWEEP) && sweep_close),
    .sweep_barrier       (cmp_q.barrier),
    .arrival_behind_sweep(rd_valid && (rd_access.kind == ACC_ARRIVE) &&
                          (rd_access.barrier == cmp_q.barrier)),
    .arrival_read        (rd_valid && (rd_access.kind == ACC_ARRIVE)),
    .read_barrier        (rd_access.barrier)
);
