// Assertions on the recall ack order queue of the home interface
module fl_home_rack_order_chk #(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic first_valid_i,
    input logic second_valid_i,
    input logic pop,
    input logic [CNT_W-1:0] count_q
);

  `include "fl_chk_enable.svh"

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active || !reset_seen);

  // The queue has no full check. Each held slot owes at most one ack and
  // the not-held queue bounds the rest, so the pushes must always fit.
  a_push_fits :
  assert property (int'(count_q) + int'(first_valid_i) + int'(second_valid_i) - int'(pop)
      <= int'(DEPTH));

  a_count_range :
  assert property (count_q <= CNT_W'(DEPTH));

endmodule
