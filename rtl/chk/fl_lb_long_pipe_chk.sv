// Assertions on the long-op pipeline: the FP lanes and the barrier unit
// answer in the cycle their op is in F4
module fl_lb_long_pipe_chk
  import fl_pkg::*;
#(
    parameter bit HAS_FP = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic f1_valid_i,
    input logic f1_fp_i,
    input logic [NUM_FP_LANE-1:0] f1_lane_valid_i,
    input logic f1_barrier_i,
    input logic f4_valid_i,
    input logic f4_fp_i,
    input logic f4_barrier_i,
    input logic f4_rearm_i,
    input logic fp_valid_f4_i,
    input logic bar_lb_rsp_valid_i
);

  `include "fl_chk_enable.svh"

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active || !reset_seen); a_fp_result_in_f4 :
  assert property (fp_valid_f4_i == (HAS_FP && f4_valid_i && f4_fp_i));

  a_barrier_result_in_f4 :
  assert property (bar_lb_rsp_valid_i == (f4_valid_i && f4_barrier_i));

  a_rearm_barrier_only :
  assert property (f4_valid_i && f4_rearm_i |-> f4_barrier_i);

  // Accumulate passes and adds take the lanes exactly when they are in F1
  a_lane_valid_matches :
  assert property (f1_lane_valid_i == {NUM_FP_LANE{f1_valid_i && f1_fp_i}});

  a_fp_only_with_lanes :
  assert property (f1_valid_i && f1_fp_i |-> HAS_FP);

  a_kind_unique :
  assert property (f1_valid_i |-> !(f1_fp_i && f1_barrier_i));

endmodule
