// Assertions on every flop FIFO
module fl_fifo_chk #(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic pop_i,
    input logic full_o,
    input logic [CNT_W-1:0] count_o
);

  `include "fl_chk_enable.svh"

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active || !reset_seen);

  // The FIFO ignores a push while full, so every caller must hold it back.
  // A pop while empty is harmless and some callers rely on that.
  a_push_fits :
  assert property (push_i |-> !full_o || pop_i);

  a_count_range :
  assert property (count_o <= CNT_W'(DEPTH));

endmodule
