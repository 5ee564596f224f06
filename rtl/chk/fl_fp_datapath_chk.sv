// Bound checker of fl_fp_datapath: latency, flags and result shape
module fl_fp_datapath_chk
  import fl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports of the checked unit
    input logic       [NUM_FP_LANE-1:0] lb_fp_valid_i,
    input fp_ctrl_t   [NUM_FP_LANE-1:0] lb_fp_ctrl_i,
    input logic                         fp_lb_valid_o,
    input line_data_t                   fp_lb_result_o,
    input fp_flags_t                    fp_lb_flags_o
);

  localparam int unsigned DEPTH = 3;

  logic [DEPTH-1:0] valid_hist_q;
  logic [DEPTH-1:0] narrow_hist_q;
  logic valid;
  fp_ctrl_t ctrl;
  `include "fl_chk_enable.svh"

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!active || !reset_seen);

  // Lane 0 stands for every lane, because the copies must be equal
  assign valid = lb_fp_valid_i[0];
  assign ctrl  = lb_fp_ctrl_i[0];

  // Per-lane copies
  a_lane_copies_equal :
  assert property (lb_fp_valid_i == {NUM_FP_LANE{valid}} && lb_fp_ctrl_i == {NUM_FP_LANE{ctrl}});

  // Pass history, index DEPTH-1 is the pass now in F4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_hist_q  <= '0;
      narrow_hist_q <= '0;
    end else begin
      valid_hist_q  <= {valid_hist_q[DEPTH-2:0], valid};
      narrow_hist_q <= {narrow_hist_q[DEPTH-2:0], valid && ctrl.narrow};
    end
  end

  // Latency
  a_valid_three_cycles :
  assert property (fp_lb_valid_o == valid_hist_q[DEPTH-1]);

  // Inputs of a pass
  a_ctrl_known :
  assert property (valid |-> !$isunknown(lb_fp_ctrl_i));

  a_narrow_only_add :
  assert property (valid && ctrl.narrow |-> ctrl.opcode == OP_FADD);

  a_narrow_formats :
  assert property (
    valid && ctrl.narrow |->
        (ctrl.fmt == FMT_FP64 && ctrl.narrow_fmt == FMT_FP32) ||
        (ctrl.fmt == FMT_FP32 && ctrl.narrow_fmt inside {FMT_FP16, FMT_BF16}));

  // Outputs
  a_no_div_zero :
  assert property (fp_lb_valid_o |-> !fp_lb_flags_o.div_zero);

  a_narrow_upper_zero :
  assert property (fp_lb_valid_o && narrow_hist_q[DEPTH-1] |-> fp_lb_result_o[LINE_W-1:LINE_W/2] == '0);

  a_result_known :
  assert property (fp_lb_valid_o |-> !$isunknown(fp_lb_result_o) && !$isunknown(fp_lb_flags_o));

endmodule
