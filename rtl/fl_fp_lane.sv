// One 64-bit lane of the FP datapath. The lane splits its operands into the
// elements of four slices (FP64 or element 0, FP32 element 1, and two 16-bit
// slices for elements 2 and 3) and keeps, per stage, which slices hold a pass.
// At the last stage it merges the slice results over the bypass bytes it is
// given, or puts a narrowed result in its low 32 bits, and ORs the flags of
// the slices that computed.
module fl_fp_lane
  import fl_pkg::*;
  import fl_fp_pkg::*;
(
    input logic clk_i,

    input logic                     lane_load_f1_i,
    input logic                     lane_load_f2_i,
    input logic                     lane_load_f3_i,
    input fp_ctrl_t                 lane_ctrl_i,
    input logic     [   LANE_W-1:0] lane_a_i,
    input logic     [   LANE_W-1:0] lane_b_i,
    input logic     [NUM_SLICE-1:0] lane_a_valid_i,
    input logic     [NUM_SLICE-1:0] lane_b_valid_i,

    input fp_fmt_e              lane_fmt_f4_i,
    input logic                 lane_narrow_f4_i,
    input logic    [LANE_W-1:0] lane_pass_f4_i,

    output logic      [LANE_W-1:0] lane_result_o,
    output fp_flags_t              lane_flags_o
);

  // Slice geometry, sized by the widest format each slice carries
  typedef struct packed {
    int unsigned elem_w;
    int unsigned sig_w;
    int unsigned exp_w;
  } slice_geometry_t;

  // The 16-bit slices take FP16 significands and BF16 exponents
  localparam slice_geometry_t SLICE_GEOMETRY[NUM_SLICE] = '{
      '{elem_w: FP64_W, sig_w: FP64_FRAC_W + 1, exp_w: FP64_EXP_W},
      '{elem_w: FP32_W, sig_w: FP32_FRAC_W + 1, exp_w: FP32_EXP_W},
      '{elem_w: FP16_W, sig_w: FP16_FRAC_W + 1, exp_w: BF16_EXP_W},
      '{elem_w: FP16_W, sig_w: FP16_FRAC_W + 1, exp_w: BF16_EXP_W}
  };

  fp_ctrl_t ctrl;
  fp_fmt_e out_fmt;
  logic [NUM_SLICE-1:0] slice_a_valid;
  logic [NUM_SLICE-1:0] slice_b_valid;
  logic [NUM_SLICE-1:0] present;
  logic [NUM_SLICE-1:0][LANE_W-1:0] slice_a;
  logic [NUM_SLICE-1:0][LANE_W-1:0] slice_b;

  logic [NUM_SLICE-1:0] use_f1;
  logic [NUM_SLICE-1:0] use_f2_q;
  logic [NUM_SLICE-1:0] use_f3_q;
  logic [NUM_SLICE-1:0] use_f4_q;

  logic [NUM_SLICE-1:0][LANE_W-1:0] result;
  fp_flags_t [NUM_SLICE-1:0] flags;

  assign ctrl = lane_ctrl_i;
  assign out_fmt = ctrl.narrow ? ctrl.narrow_fmt : ctrl.fmt;

  // Element of each slice
  always_comb begin
    unique case (ctrl.fmt)
      FMT_FP64: begin
        slice_a[0] = lane_a_i;
        slice_b[0] = lane_b_i;
        slice_a[1] = LANE_W'(lane_a_i[FP32_W+:FP32_W]);
        slice_b[1] = LANE_W'(lane_b_i[FP32_W+:FP32_W]);
        slice_a_valid[1] = lane_a_valid_i[2];
        slice_b_valid[1] = lane_b_valid_i[2];
        present = 4'b0001;
      end
      FMT_FP32: begin
        slice_a[0] = LANE_W'(lane_a_i[0+:FP32_W]);
        slice_b[0] = LANE_W'(lane_b_i[0+:FP32_W]);
        slice_a[1] = LANE_W'(lane_a_i[FP32_W+:FP32_W]);
        slice_b[1] = LANE_W'(lane_b_i[FP32_W+:FP32_W]);
        slice_a_valid[1] = lane_a_valid_i[2];
        slice_b_valid[1] = lane_b_valid_i[2];
        present = 4'b0011;
      end
      default: begin
        slice_a[0] = LANE_W'(lane_a_i[0+:FP16_W]);
        slice_b[0] = LANE_W'(lane_b_i[0+:FP16_W]);
        slice_a[1] = LANE_W'(lane_a_i[FP16_W+:FP16_W]);
        slice_b[1] = LANE_W'(lane_b_i[FP16_W+:FP16_W]);
        slice_a_valid[1] = lane_a_valid_i[1];
        slice_b_valid[1] = lane_b_valid_i[1];
        present = 4'b1111;
      end
    endcase
    slice_a_valid[0] = lane_a_valid_i[0];
    slice_b_valid[0] = lane_b_valid_i[0];
    slice_a_valid[2] = lane_a_valid_i[2];
    slice_b_valid[2] = lane_b_valid_i[2];
    slice_a_valid[3] = lane_a_valid_i[3];
    slice_b_valid[3] = lane_b_valid_i[3];
    slice_a[2] = LANE_W'(lane_a_i[2*FP16_W+:FP16_W]);
    slice_b[2] = LANE_W'(lane_b_i[2*FP16_W+:FP16_W]);
    slice_a[3] = LANE_W'(lane_a_i[3*FP16_W+:FP16_W]);
    slice_b[3] = LANE_W'(lane_b_i[3*FP16_W+:FP16_W]);
  end

  // Slices in use
  // A narrowing add takes an element with one valid operand as well.
  assign use_f1 = present & ((slice_a_valid & slice_b_valid) |
                             ({NUM_SLICE{ctrl.narrow}} & (slice_a_valid | slice_b_valid)));

  always_ff @(posedge clk_i) begin
    if (lane_load_f1_i) begin
      use_f2_q <= use_f1;
    end
    if (lane_load_f2_i) begin
      use_f3_q <= use_f2_q;
    end
    if (lane_load_f3_i) begin
      use_f4_q <= use_f3_q;
    end
  end

  // Slices
  for (genvar slice = 0; slice < NUM_SLICE; slice++) begin : g_slice
    localparam int unsigned ELEM_W = SLICE_GEOMETRY[slice].elem_w;

    logic [ELEM_W-1:0] slice_result;

    fl_fp_unit #(
        .ELEM_W(ELEM_W),
        .SIG_W (SLICE_GEOMETRY[slice].sig_w),
        .EXP_W (SLICE_GEOMETRY[slice].exp_w)
    ) u_slice (
        .clk_i         (clk_i),
        .unit_load_f1_i(lane_load_f1_i & use_f1[slice]),
        .unit_load_f2_i(lane_load_f2_i & use_f2_q[slice]),
        .unit_load_f3_i(lane_load_f3_i & use_f3_q[slice]),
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
        .unit_flags_o  (flags[slice])
    );

    assign result[slice] = LANE_W'(slice_result);
  end

  // Result merge
  // A narrowed result sits in the low 32 bits, with zeros above it.
  always_comb begin
    lane_result_o = lane_pass_f4_i;
    if (!lane_narrow_f4_i) begin
      unique case (lane_fmt_f4_i)
        FMT_FP64: begin
          if (use_f4_q[0]) begin
            lane_result_o = result[0];
          end
        end
        FMT_FP32: begin
          for (int slice = 0; slice < 2; slice++) begin
            if (use_f4_q[slice]) begin
              lane_result_o[slice*FP32_W+:FP32_W] = result[slice][FP32_W-1:0];
            end
          end
        end
        default: begin
          for (int slice = 0; slice < NUM_SLICE; slice++) begin
            if (use_f4_q[slice]) begin
              lane_result_o[slice*FP16_W+:FP16_W] = result[slice][FP16_W-1:0];
            end
          end
        end
      endcase
    end else if (lane_fmt_f4_i == FMT_FP64) begin
      lane_result_o = '0;
      if (use_f4_q[0]) begin
        lane_result_o[0+:FP32_W] = result[0][FP32_W-1:0];
      end
    end else begin
      lane_result_o = '0;
      for (int slice = 0; slice < 2; slice++) begin
        if (use_f4_q[slice]) begin
          lane_result_o[slice*FP16_W+:FP16_W] = result[slice][FP16_W-1:0];
        end
      end
    end
  end

  // Flags of the slices that computed
  always_comb begin
    lane_flags_o = '0;
    for (int slice = 0; slice < NUM_SLICE; slice++) begin
      if (use_f4_q[slice]) begin
        lane_flags_o |= flags[slice];
      end
    end
  end

endmodule
