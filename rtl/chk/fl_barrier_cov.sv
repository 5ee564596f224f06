// Cover points of the barrier unit: a last arrival and the timeout sweep on
// the same generation in the same sweeper tick
module fl_barrier_cov (
    input logic clk_i,
    input logic rst_ni,
    input logic arrival_closes,
    input logic arrival_at_deadline,
    input logic sweep_close,
    input logic arrival_behind_sweep
);

  c_last_arrival_at_deadline :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arrival_closes && arrival_at_deadline);

  c_timeout_ahead_of_last_arrival :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sweep_close && arrival_behind_sweep);

endmodule
