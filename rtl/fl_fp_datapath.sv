// FP datapath for add, min and max over a whole line, four stages deep
// with one pass per cycle. Each 64-bit lane has an FP64 slice that also
// takes element 0 in the narrower formats, an FP32 slice for element 1 and
// two 16-bit slices for elements 2 and 3. A narrowing add rounds the exact
// sum of two wide elements once to the narrow format, and the narrow results
// are packed into the low half of the line.
module fl_fp_datapath
  import fl_pkg::*;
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

  localparam int unsigned NUM_LANE = LINE_W / 64;
  localparam int unsigned NUM_SLICE = 4;

  typedef logic [NUM_LANE-1:0][NUM_SLICE-1:0] slice_mask_t;

  fp_ctrl_t ctrl;
  fp_fmt_e out_fmt;
  line_data_t pass_f1;
  slice_mask_t use_f1;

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
  slice_mask_t use_f2_q;
  slice_mask_t use_f3_q;
  slice_mask_t use_f4_q;

  // Slice geometry, sized by the widest format each slice carries
  typedef struct packed {
    int unsigned elem_w;
    int unsigned sig_w;
    int unsigned exp_w;
  } slice_geometry_t;

  localparam slice_geometry_t SLICE_GEOMETRY[NUM_SLICE] = '{
      '{elem_w: 64, sig_w: 53, exp_w: 11},
      '{elem_w: 32, sig_w: 24, exp_w: 8},
      '{elem_w: 16, sig_w: 11, exp_w: 8},
      '{elem_w: 16, sig_w: 11, exp_w: 8}
  };

  logic [NUM_LANE-1:0][NUM_SLICE-1:0][63:0] result;
  fp_flags_t [NUM_LANE-1:0][NUM_SLICE-1:0] flags;

  assign ctrl = lb_fp_ctrl_i;
  assign out_fmt = ctrl.narrow ? ctrl.narrow_fmt : ctrl.fmt;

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
      use_f2_q <= use_f1;
    end
    if (valid_f2_q) begin
      fmt_f3_q <= fmt_f2_q;
      narrow_f3_q <= narrow_f2_q;
      pass_f3_q <= pass_f2_q;
      use_f3_q <= use_f2_q;
    end
    if (valid_f3_q) begin
      fmt_f4_q <= fmt_f3_q;
      narrow_f4_q <= narrow_f3_q;
      pass_f4_q <= pass_f3_q;
      use_f4_q <= use_f3_q;
    end
  end

  // Lanes
  for (genvar lane = 0; lane < NUM_LANE; lane++) begin : g_lane
    logic [63:0] a;
    logic [63:0] b;
    logic [3:0] a_valid;
    logic [3:0] b_valid;
    logic [NUM_SLICE-1:0] slice_a_valid;
    logic [NUM_SLICE-1:0] slice_b_valid;
    logic [NUM_SLICE-1:0] present;
    logic [NUM_SLICE-1:0][63:0] slice_a;
    logic [NUM_SLICE-1:0][63:0] slice_b;

    assign a = lb_fp_a_i[lane*64+:64];
    assign b = lb_fp_b_i[lane*64+:64];
    // Masks are uniform within an element, so the even bytes tell every case
    for (genvar k = 0; k < 4; k++) begin : g_mask
      assign a_valid[k] = lb_fp_a_valid_i[lane*8+2*k];
      assign b_valid[k] = lb_fp_b_valid_i[lane*8+2*k];
    end

    // Element of each slice
    always_comb begin
      unique case (ctrl.fmt)
        FMT_FP64: begin
          slice_a[0] = a;
          slice_b[0] = b;
          slice_a[1] = {32'b0, a[63:32]};
          slice_b[1] = {32'b0, b[63:32]};
          slice_a_valid[1] = a_valid[2];
          slice_b_valid[1] = b_valid[2];
          present = 4'b0001;
        end
        FMT_FP32: begin
          slice_a[0] = {32'b0, a[31:0]};
          slice_b[0] = {32'b0, b[31:0]};
          slice_a[1] = {32'b0, a[63:32]};
          slice_b[1] = {32'b0, b[63:32]};
          slice_a_valid[1] = a_valid[2];
          slice_b_valid[1] = b_valid[2];
          present = 4'b0011;
        end
        default: begin
          slice_a[0] = {48'b0, a[15:0]};
          slice_b[0] = {48'b0, b[15:0]};
          slice_a[1] = {48'b0, a[31:16]};
          slice_b[1] = {48'b0, b[31:16]};
          slice_a_valid[1] = a_valid[1];
          slice_b_valid[1] = b_valid[1];
          present = 4'b1111;
        end
      endcase
      slice_a_valid[0] = a_valid[0];
      slice_b_valid[0] = b_valid[0];
      slice_a_valid[2] = a_valid[2];
      slice_b_valid[2] = b_valid[2];
      slice_a_valid[3] = a_valid[3];
      slice_b_valid[3] = b_valid[3];
      slice_a[2] = {48'b0, a[47:32]};
      slice_b[2] = {48'b0, b[47:32]};
      slice_a[3] = {48'b0, a[63:48]};
      slice_b[3] = {48'b0, b[63:48]};
    end

    assign use_f1[lane] = present & ((slice_a_valid & slice_b_valid) |
                                     ({NUM_SLICE{ctrl.narrow}} & (slice_a_valid | slice_b_valid)));

    for (genvar slice = 0; slice < NUM_SLICE; slice++) begin : g_slice
      localparam int unsigned ELEM_W = SLICE_GEOMETRY[slice].elem_w;

      logic [ELEM_W-1:0] slice_result;

      fl_fp_unit #(
          .ELEM_W(ELEM_W),
          .SIG_W (SLICE_GEOMETRY[slice].sig_w),
          .EXP_W (SLICE_GEOMETRY[slice].exp_w)
      ) u_slice (
          .clk_i         (clk_i),
          .unit_load_f1_i(lb_fp_valid_i & use_f1[lane][slice]),
          .unit_load_f2_i(valid_f2_q & use_f2_q[lane][slice]),
          .unit_load_f3_i(valid_f3_q & use_f3_q[lane][slice]),
          .unit_opcode_i (ctrl.opcode),
          .unit_fmt_i    (ctrl.fmt),
          .unit_out_fmt_i(out_fmt),
          .unit_rm_i     (ctrl.rm),
          .unit_ftz_in_i (ctrl.ftz_in),
          .unit_ftz_out_i(ctrl.ftz_out),
          .unit_a_valid_i(slice_a_valid[slice]),
          .unit_b_valid_i(slice_b_valid[slice]),
          .unit_a_i      (slice_a[slice][ELEM_W-1:0]),
          .unit_b_i      (slice_b[slice][ELEM_W-1:0]),
          .unit_result_o (slice_result),
          .unit_flags_o  (flags[lane][slice])
      );

      assign result[lane][slice] = 64'(slice_result);
    end
  end

  // Result merge
  always_comb begin
    fp_lb_result_o = '0;
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      logic [NUM_SLICE-1:0] used;
      logic [63:0] merged;
      used   = use_f4_q[lane];
      merged = pass_f4_q[lane*64+:64];
      if (!narrow_f4_q) begin
        unique case (fmt_f4_q)
          FMT_FP64: begin
            if (used[0]) merged = result[lane][0];
          end
          FMT_FP32: begin
            if (used[0]) merged[31:0] = result[lane][0][31:0];
            if (used[1]) merged[63:32] = result[lane][1][31:0];
          end
          default: begin
            if (used[0]) merged[15:0] = result[lane][0][15:0];
            if (used[1]) merged[31:16] = result[lane][1][15:0];
            if (used[2]) merged[47:32] = result[lane][2][15:0];
            if (used[3]) merged[63:48] = result[lane][3][15:0];
          end
        endcase
        fp_lb_result_o[lane*64+:64] = merged;
      end else if (fmt_f4_q == FMT_FP64) begin
        fp_lb_result_o[lane*32+:32] = used[0] ? result[lane][0][31:0] : 32'b0;
      end else begin
        fp_lb_result_o[lane*32+:16] = used[0] ? result[lane][0][15:0] : 16'b0;
        fp_lb_result_o[lane*32+16+:16] = used[1] ? result[lane][1][15:0] : 16'b0;
      end
    end
  end

  // Flags of the slices that computed
  always_comb begin
    fp_lb_flags_o = '0;
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      for (int slice = 0; slice < NUM_SLICE; slice++) begin
        if (use_f4_q[lane][slice]) fp_lb_flags_o |= flags[lane][slice];
      end
    end
    fp_lb_flags_o.div_zero = 1'b0;
  end

  assign fp_lb_valid_o = valid_f4_q;

endmodule
