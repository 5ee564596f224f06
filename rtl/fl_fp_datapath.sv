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

    input logic       lb_fp_valid_i,
    input fp_ctrl_t   lb_fp_ctrl_i,
    input line_data_t lb_fp_a_i,
    input line_data_t lb_fp_b_i,
    input byte_mask_t lb_fp_a_valid_i,
    input byte_mask_t lb_fp_b_valid_i,

    output logic       fp_lb_valid_o,
    output line_data_t fp_lb_result_o,
    output fp_flags_t  fp_lb_flags_o
);

  localparam int unsigned NUM_LANE = LINE_W / LANE_W;
  localparam int unsigned LANE_BYTES = LANE_W / 8;
  localparam int unsigned SLICE_BYTES = FP16_W / 8;

  fp_ctrl_t ctrl;
  line_data_t pass_f1;

  logic valid_f2_q;
  logic valid_f3_q;
  logic valid_f4_q;
  fp_fmt_e fmt_f2_q;
  fp_fmt_e fmt_f3_q;
  fp_fmt_e fmt_f4_q;
  logic narrow_f2_q;
  logic narrow_f3_q;
  logic narrow_f4_q;
  line_data_t pass_f2_q;
  line_data_t pass_f3_q;
  line_data_t pass_f4_q;

  logic [NUM_LANE-1:0][LANE_W-1:0] lane_result;
  fp_flags_t [NUM_LANE-1:0] lane_flags;

  assign ctrl = lb_fp_ctrl_i;

  // Bytes that bypass the slices
  // An element with one valid operand keeps that operand's bits, and one with
  // none keeps a. Narrowing passes take nothing from here.
  always_comb begin
    for (int i = 0; i < LINE_BYTES; i++) begin
      line_offset_t low;
      logic only_b;
      unique case (ctrl.fmt)
        FMT_FP64: low = OFFSET_W'(i) & ~OFFSET_W'(7);
        FMT_FP32: low = OFFSET_W'(i) & ~OFFSET_W'(3);
        default:  low = OFFSET_W'(i) & ~OFFSET_W'(1);
      endcase
      only_b = !lb_fp_a_valid_i[low] & lb_fp_b_valid_i[low];
      pass_f1[i*8+:8] = (only_b & !ctrl.narrow) ? lb_fp_b_i[i*8+:8] : lb_fp_a_i[i*8+:8];
    end
  end

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_f2_q <= 1'b0;
      valid_f3_q <= 1'b0;
      valid_f4_q <= 1'b0;
    end else begin
      valid_f2_q <= lb_fp_valid_i;
      valid_f3_q <= valid_f2_q;
      valid_f4_q <= valid_f3_q;
    end
  end

  // Pass controls
  always_ff @(posedge clk_i) begin
    if (lb_fp_valid_i) begin
      fmt_f2_q <= ctrl.fmt;
      narrow_f2_q <= ctrl.narrow;
      pass_f2_q <= pass_f1;
    end
    if (valid_f2_q) begin
      fmt_f3_q <= fmt_f2_q;
      narrow_f3_q <= narrow_f2_q;
      pass_f3_q <= pass_f2_q;
    end
    if (valid_f3_q) begin
      fmt_f4_q <= fmt_f3_q;
      narrow_f4_q <= narrow_f3_q;
      pass_f4_q <= pass_f3_q;
    end
  end

  // Lanes
  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_lane
    logic [NUM_SLICE-1:0] a_valid;
    logic [NUM_SLICE-1:0] b_valid;

    // Masks are uniform within an element, so the even bytes tell every case
    for (genvar k = 0; k < NUM_SLICE; k++) begin : g_mask
      assign a_valid[k] = lb_fp_a_valid_i[lane*LANE_BYTES+SLICE_BYTES*k];
      assign b_valid[k] = lb_fp_b_valid_i[lane*LANE_BYTES+SLICE_BYTES*k];
    end

    fl_fp_lane u_lane (
        .clk_i           (clk_i),
        .lane_load_f1_i  (lb_fp_valid_i),
        .lane_load_f2_i  (valid_f2_q),
        .lane_load_f3_i  (valid_f3_q),
        .lane_ctrl_i     (ctrl),
        .lane_a_i        (lb_fp_a_i[lane*LANE_W+:LANE_W]),
        .lane_b_i        (lb_fp_b_i[lane*LANE_W+:LANE_W]),
        .lane_a_valid_i  (a_valid),
        .lane_b_valid_i  (b_valid),
        .lane_fmt_f4_i   (fmt_f4_q),
        .lane_narrow_f4_i(narrow_f4_q),
        .lane_pass_f4_i  (pass_f4_q[lane*LANE_W+:LANE_W]),
        .lane_result_o   (lane_result[lane]),
        .lane_flags_o    (lane_flags[lane])
    );
  end

  // Result packing
  always_comb begin
    fp_lb_result_o = '0;
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      if (narrow_f4_q) begin
        fp_lb_result_o[lane*FP32_W+:FP32_W] = lane_result[lane][FP32_W-1:0];
      end else begin
        fp_lb_result_o[lane*LANE_W+:LANE_W] = lane_result[lane];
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
