// Bound checker of fl_monitor_table
module fl_monitor_table_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic head_pop_o,
    input logic valid_cmp_q
);

  logic active_q;

  // Assertions wait for the first reset, because in simulation the flops
  // hold random values until their first reset edge.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // The compare stage holds an op only in the cycle after it left the queue,
  // and never in the first cycle after reset
  a_compare_after_pop :
  assert property (@(posedge clk_i) disable iff (!reset_seen_q)
      valid_cmp_q |-> active_q && $past(head_pop_o));

endmodule
