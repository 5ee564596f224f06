// Bound checker of fl_monitor_table
module fl_monitor_table_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic head_pop_o,
    input logic valid_cmp_q
);

  `include "fl_chk_enable.svh"

  // The compare stage holds an op only in the cycle after it left the queue,
  // and never in the first cycle after reset
  a_compare_after_pop :
  assert property (@(posedge clk_i) disable iff (!reset_seen)
      valid_cmp_q |-> active && $past(head_pop_o));

endmodule
