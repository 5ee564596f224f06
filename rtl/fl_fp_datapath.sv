// FP datapath for add, min and max over a whole line, four stages deep
// with one pass per cycle. It holds the stage valids and the format, narrow
// flag and bypass bytes of each pass, while one fl_fp_lane per 64 bits does
// the arithmetic. A narrowing add rounds the exact sum of two wide elements
// once to the narrow format, and the narrow results are packed into the low
// half of the line.
module fl_fp_datapath
  import fl_pkg::*;
  import fl_fp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       [NUM_FP_LANE-1:0] lb_fp_valid_i,
    input fp_ctrl_t   [NUM_FP_LANE-1:0] lb_fp_ctrl_i,
    input line_data_t                   lb_fp_a_i,
    input line_data_t                   lb_fp_b_i,
    input byte_mask_t                   lb_fp_a_valid_i,
    input byte_mask_t                   lb_fp_b_valid_i,

    output logic       fp_lb_valid_o,
    output line_data_t fp_lb_result_o,
    output fp_flags_t  fp_lb_flags_o
);

  localparam int unsigned NUM_LANE = NUM_FP_LANE;
  localparam int unsigned LANE_BYTES = LANE_W / 8;
  localparam int unsigned SLICE_BYTES = FP16_W / 8;

  typedef struct packed {
    fp_fmt_e fmt;
    logic    narrow;
  } pass_ctrl_t;

  line_data_t pass_f1;

  // Stage valids and pass controls, one copy per lane
  logic [NUM_LANE-1:0] valid_f2_q;
  logic [NUM_LANE-1:0] valid_f3_q;
  logic valid_f4_q;
  pass_ctrl_t [NUM_LANE-1:0] ctrl_f2_q;
  pass_ctrl_t [NUM_LANE-1:0] ctrl_f3_q;
  pass_ctrl_t [NUM_LANE-1:0] ctrl_f4_q;
  line_data_t pass_f2_q;
  line_data_t pass_f3_q;
  line_data_t pass_f4_q;

  logic [NUM_LANE-1:0][LANE_W-1:0] lane_result;
  fp_flags_t [NUM_LANE-1:0] lane_flags;

  // Bytes that bypass the slices
  // An element with one valid operand keeps that operand's bits, and one with
  // none keeps a. Narrowing passes take nothing from here.
  always_comb begin
    for (int i = 0; i < LINE_BYTES; i++) begin
      fp_fmt_e fmt;
      logic narrow;
      line_offset_t low;
      logic only_b;
      fmt = lb_fp_ctrl_i[i/LANE_BYTES].fmt;
      narrow = lb_fp_ctrl_i[i/LANE_BYTES].narrow;
      unique case (fmt)
        FMT_FP64: low = OFFSET_W'(i) & ~OFFSET_W'(7);
        FMT_FP32: low = OFFSET_W'(i) & ~OFFSET_W'(3);
        default:  low = OFFSET_W'(i) & ~OFFSET_W'(1);
      endcase
      only_b = !lb_fp_a_valid_i[low] & lb_fp_b_valid_i[low];
      pass_f1[i*8+:8] = (only_b & !narrow) ? lb_fp_b_i[i*8+:8] : lb_fp_a_i[i*8+:8];
    end
  end

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_f4_q <= 1'b0;
    end else begin
      valid_f4_q <= valid_f3_q[0];
    end
  end

  // Bypass bytes
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      if (lb_fp_valid_i[lane]) begin
        pass_f2_q[lane*LANE_W+:LANE_W] <= pass_f1[lane*LANE_W+:LANE_W];
      end
      if (valid_f2_q[lane]) begin
        pass_f3_q[lane*LANE_W+:LANE_W] <= pass_f2_q[lane*LANE_W+:LANE_W];
      end
      if (valid_f3_q[lane]) begin
        pass_f4_q[lane*LANE_W+:LANE_W] <= pass_f3_q[lane*LANE_W+:LANE_W];
      end
    end
  end

  // Lanes
  // Each lane takes its own copy of the valid and control from the line
  // buffer and keeps its own stage copies, so that no net reaches all eight
  // lane blocks. The copies are equal.
  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_lane
    logic [NUM_SLICE-1:0] a_valid;
    logic [NUM_SLICE-1:0] b_valid;

    fl_keep_reg #(
        .WIDTH(2)
    ) u_valid_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .reg_en_i(1'b1),
        .reg_d_i ({valid_f2_q[lane], lb_fp_valid_i[lane]}),
        .reg_q_o ({valid_f3_q[lane], valid_f2_q[lane]})
    );

    fl_keep_reg #(
        .WIDTH($bits(pass_ctrl_t))
    ) u_ctrl_f2_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .reg_en_i(lb_fp_valid_i[lane]),
        .reg_d_i ({lb_fp_ctrl_i[lane].fmt, lb_fp_ctrl_i[lane].narrow}),
        .reg_q_o (ctrl_f2_q[lane])
    );

    fl_keep_reg #(
        .WIDTH($bits(pass_ctrl_t))
    ) u_ctrl_f3_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .reg_en_i(valid_f2_q[lane]),
        .reg_d_i (ctrl_f2_q[lane]),
        .reg_q_o (ctrl_f3_q[lane])
    );

    fl_keep_reg #(
        .WIDTH($bits(pass_ctrl_t))
    ) u_ctrl_f4_copy (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .reg_en_i(valid_f3_q[lane]),
        .reg_d_i (ctrl_f3_q[lane]),
        .reg_q_o (ctrl_f4_q[lane])
    );

    // Masks are uniform within an element, so the even bytes tell every case
    for (genvar k = 0; k < NUM_SLICE; k++) begin : g_mask
      assign a_valid[k] = lb_fp_a_valid_i[lane*LANE_BYTES+SLICE_BYTES*k];
      assign b_valid[k] = lb_fp_b_valid_i[lane*LANE_BYTES+SLICE_BYTES*k];
    end

    fl_fp_lane u_lane (
        .clk_i           (clk_i),
        .lane_load_f1_i  (lb_fp_valid_i[lane]),
        .lane_load_f2_i  (valid_f2_q[lane]),
        .lane_load_f3_i  (valid_f3_q[lane]),
        .lane_ctrl_i     (lb_fp_ctrl_i[lane]),
        .lane_a_i        (lb_fp_a_i[lane*LANE_W+:LANE_W]),
        .lane_b_i        (lb_fp_b_i[lane*LANE_W+:LANE_W]),
        .lane_a_valid_i  (a_valid),
        .lane_b_valid_i  (b_valid),
        .lane_fmt_f4_i   (ctrl_f4_q[lane].fmt),
        .lane_narrow_f4_i(ctrl_f4_q[lane].narrow),
        .lane_pass_f4_i  (pass_f4_q[lane*LANE_W+:LANE_W]),
        .lane_result_o   (lane_result[lane]),
        .lane_flags_o    (lane_flags[lane])
    );
  end

  // Result packing
  // Each 64 bits of the result take their narrow flag from their own lane.
  // Under narrow, lane k's result lands in the low half at k*32.
  always_comb begin
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      if (!ctrl_f4_q[lane].narrow) begin
        fp_lb_result_o[lane*LANE_W+:LANE_W] = lane_result[lane];
      end else if (lane < NUM_LANE / 2) begin
        fp_lb_result_o[lane*LANE_W+:LANE_W] = {
          lane_result[2*lane+1][FP32_W-1:0], lane_result[2*lane][FP32_W-1:0]
        };
      end else begin
        fp_lb_result_o[lane*LANE_W+:LANE_W] = '0;
      end
    end
  end

  // Flags
  always_comb begin
    fp_lb_flags_o = '0;
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      fp_lb_flags_o |= lane_flags[lane];
    end
    fp_lb_flags_o.div_zero = 1'b0;
  end

  assign fp_lb_valid_o = valid_f4_q;

endmodule
