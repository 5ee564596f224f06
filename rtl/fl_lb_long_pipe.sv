// F1 to F4 of the long ops. FP ops run through the FP lanes, and barrier and
// monitor requests only keep their place so that every long op reaches WB
// exactly FP_WB_DEPTH cycles after issue. Next to the lanes we carry what WB
// needs, including the old line of fetch forms, and at F4 we add the FP flags
// and the barrier outcome.
module fl_lb_long_pipe
  import fl_pkg::*;
#(
    parameter bit HAS_FP = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // F1
    input logic f1_valid_i,
    input logic f1_fp_i,
    input logic f1_barrier_i,
    input logic f1_fetch_i,
    input lb_wb_t f1_wb_i,
    input line_data_t f1_rsp_data_i,
    input logic [NUM_FP_LANE-1:0] f1_lane_valid_i,
    input fp_ctrl_t [NUM_FP_LANE-1:0] f1_fp_ctrl_i,
    input line_data_t f1_a_i,
    input line_data_t f1_b_i,
    input byte_mask_t f1_a_mask_i,
    input byte_mask_t f1_b_mask_i,

    // Barrier outcome, in the cycle the request is in F4
    input logic bar_lb_rsp_valid_i,
    input status_e bar_lb_rsp_status_i,
    input bar_info_t bar_lb_rsp_info_i,
    input logic bar_lb_rsp_rearm_i,

    // F4, registered into WB by the line buffer
    output logic f4_valid_o,
    output lb_wb_t f4_wb_o,
    output line_data_t f4_line_o,
    output line_data_t f4_rsp_data_o,
    output logic f4_lane_valid_o,
    output fp_flags_t f4_lane_flags_o
);

  localparam int unsigned STAGES = FP_WB_DEPTH - INT_WB_DEPTH;

  typedef struct packed {
    logic   fp;
    logic   barrier;
    logic   fetch;
    lb_wb_t wb;
  } carry_t;

  // Index 0 is F2, index STAGES-1 is F4
  logic [STAGES-1:0] valid_q;
  carry_t [STAGES-1:0] carry_q;
  line_data_t [STAGES-1:0] rsp_data_q;

  // The barrier valid runs alongside our own F4 valid, and only the bound
  // checker compares them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bar_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fp_valid_f4;
  line_data_t fp_result_f4;
  fp_flags_t fp_flags_f4;
  carry_t carry_f4;

  // FP lanes
  if (HAS_FP) begin : g_fp
    fl_fp_datapath u_fp_datapath (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .lb_fp_valid_i  (f1_lane_valid_i),
        .lb_fp_ctrl_i   (f1_fp_ctrl_i),
        .lb_fp_a_i      (f1_a_i),
        .lb_fp_b_i      (f1_b_i),
        .lb_fp_a_valid_i(f1_a_mask_i),
        .lb_fp_b_valid_i(f1_b_mask_i),
        .fp_lb_valid_o  (fp_valid_f4),
        .fp_lb_result_o (fp_result_f4),
        .fp_lb_flags_o  (fp_flags_f4)
    );
  end else begin : g_no_fp
    // Variant I refuses FP ops at ingress, so only barrier and monitor
    // requests come through here.
    logic unused_fp_inputs;
    assign unused_fp_inputs = ^{f1_lane_valid_i, f1_fp_ctrl_i, f1_a_i, f1_b_i, f1_a_mask_i,
                                f1_b_mask_i};
    assign fp_valid_f4 = 1'b0;
    assign fp_result_f4 = '0;
    assign fp_flags_f4 = '0;
  end

  // Side pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], f1_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_valid_i) begin
      carry_q[0].fp <= f1_fp_i;
      carry_q[0].barrier <= f1_barrier_i;
      carry_q[0].fetch <= f1_fetch_i;
      carry_q[0].wb <= f1_wb_i;
      rsp_data_q[0] <= f1_rsp_data_i;
    end
    for (int k = 1; k < STAGES; k++) begin
      if (valid_q[k-1]) begin
        carry_q[k] <= carry_q[k-1];
        rsp_data_q[k] <= rsp_data_q[k-1];
      end
    end
  end

  assign carry_f4 = carry_q[STAGES-1];

  // F4 outcome
  // A request that ends with an error status raises no flag. Poisoned ops
  // already entered the lanes with empty masks, so their flags are 0 too.
  always_comb begin
    f4_wb_o = carry_f4.wb;
    if (carry_f4.fp && (carry_f4.wb.status == ST_OK)) begin
      f4_wb_o.flags  = fp_flags_f4;
      f4_wb_o.sticky = !carry_f4.fetch;
    end
    if (carry_f4.barrier) begin
      f4_wb_o.status = bar_lb_rsp_status_i;
      f4_wb_o.sync_info = bar_lb_rsp_info_i;
      f4_wb_o.rearm = bar_lb_rsp_rearm_i;
    end
  end

  assign unused_bar_valid = bar_lb_rsp_valid_i;
  assign f4_valid_o = valid_q[STAGES-1];
  assign f4_line_o = fp_result_f4;
  assign f4_lane_valid_o = fp_valid_f4;
  assign f4_lane_flags_o = fp_flags_f4;
  assign f4_rsp_data_o = rsp_data_q[STAGES-1];

endmodule
