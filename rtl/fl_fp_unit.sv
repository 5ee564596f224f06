// One FP element slice of a lane: add, min and max over four stages, with
// the operands in fmt and the result rounded to a format that may be
// narrower. ELEM_W, SIG_W and EXP_W size the widest format the slice has to
// carry, and narrower formats ride in the same hardware. The data flops load
// only when their stage holds a pass, and none of them is reset.
module fl_fp_unit
  import fl_pkg::*;
#(
    parameter int unsigned ELEM_W = 64,
    parameter int unsigned SIG_W  = 53,
    parameter int unsigned EXP_W  = 11
) (
    input logic clk_i,
    input logic unit_load_f1_i,
    input logic unit_load_f2_i,
    input logic unit_load_f3_i,
    input opcode_e unit_opcode_i,
    input fp_fmt_e unit_fmt_i,
    input fp_fmt_e unit_out_fmt_i,
    input round_mode_e unit_rm_i,
    input logic unit_ftz_in_i,
    input logic unit_ftz_out_i,
    input logic unit_a_valid_i,
    input logic unit_b_valid_i,
    input logic [ELEM_W-1:0] unit_a_i,
    input logic [ELEM_W-1:0] unit_b_i,
    output logic [ELEM_W-1:0] unit_result_o,
    output fp_flags_t unit_flags_o
);

  localparam int unsigned SHIFT_W = $clog2(SIG_W + 3);
  localparam int unsigned HEAD_W = EXP_W + 2;
  localparam int unsigned SUM_W = SIG_W + 4;

  // Controls that ride to the rounder
  typedef struct packed {
    fp_fmt_e        out_fmt;
    round_mode_e    rm;
    logic           ftz;
    logic           sign;
    logic           zero_sign;
    logic           nan;
    logic infinite;
    logic           invalid;
    logic           exact;
  } tail_t;

  logic [SIG_W-1:0] a_sig_f1;
  logic [SIG_W-1:0] b_sig_f1;
  logic x_is_b_f1;
  logic y_zero_f1;
  logic sub_f1;
  logic [SHIFT_W-1:0] shift_f1;
  logic signed [HEAD_W-1:0] head_f1;
  tail_t tail_f1;

  logic [SIG_W-1:0] a_sig_f2_q;
  logic [SIG_W-1:0] b_sig_f2_q;
  logic x_is_b_f2_q;
  logic y_zero_f2_q;
  logic sub_f2_q;
  logic [SHIFT_W-1:0] shift_f2_q;
  logic signed [HEAD_W-1:0] head_f2_q;
  tail_t tail_f2_q;
  logic [SUM_W-1:0] sum_f2;

  logic [SUM_W-1:0] sum_f3_q;
  logic signed [HEAD_W-1:0] head_f3_q;
  tail_t tail_f3_q;
  logic [SUM_W-1:0] sig_f3;
  logic [HEAD_W-1:0] exp_f3;
  logic sticky_f3;
  logic zero_f3;

  logic [SUM_W-1:0] sig_f4_q;
  logic [HEAD_W-1:0] exp_f4_q;
  logic sticky_f4_q;
  logic zero_f4_q;
  tail_t tail_f4_q;

  // F1 unpack, order and special values
  fl_fp_prep #(
      .ELEM_W(ELEM_W),
      .SIG_W (SIG_W),
      .EXP_W (EXP_W)
  ) u_prep (
      .prep_opcode_i   (unit_opcode_i),
      .prep_fmt_i      (unit_fmt_i),
      .prep_out_fmt_i  (unit_out_fmt_i),
      .prep_rm_i       (unit_rm_i),
      .prep_ftz_i      (unit_ftz_in_i),
      .prep_a_valid_i  (unit_a_valid_i),
      .prep_b_valid_i  (unit_b_valid_i),
      .prep_a_i        (unit_a_i),
      .prep_b_i        (unit_b_i),
      .prep_a_sig_o    (a_sig_f1),
      .prep_b_sig_o    (b_sig_f1),
      .prep_x_is_b_o   (x_is_b_f1),
      .prep_y_zero_o   (y_zero_f1),
      .prep_sub_o      (sub_f1),
      .prep_shift_o    (shift_f1),
      .prep_head_o     (head_f1),
      .prep_sign_o     (tail_f1.sign),
      .prep_zero_sign_o(tail_f1.zero_sign),
      .prep_nan_o      (tail_f1.nan),
      .prep_inf_o      (tail_f1.infinite),
      .prep_invalid_o  (tail_f1.invalid),
      .prep_exact_o    (tail_f1.exact)
  );

  assign tail_f1.out_fmt = unit_out_fmt_i;
  assign tail_f1.rm = unit_rm_i;
  assign tail_f1.ftz = unit_ftz_out_i;

  always_ff @(posedge clk_i) begin
    if (unit_load_f1_i) begin
      a_sig_f2_q <= a_sig_f1;
      b_sig_f2_q <= b_sig_f1;
      x_is_b_f2_q <= x_is_b_f1;
      y_zero_f2_q <= y_zero_f1;
      sub_f2_q <= sub_f1;
      shift_f2_q <= shift_f1;
      head_f2_q <= head_f1;
      tail_f2_q <= tail_f1;
    end
  end

  // F2 align and add
  fl_fp_align_add #(
      .SIG_W(SIG_W)
  ) u_align_add (
      .add_a_sig_i (a_sig_f2_q),
      .add_b_sig_i (b_sig_f2_q),
      .add_x_is_b_i(x_is_b_f2_q),
      .add_y_zero_i(y_zero_f2_q),
      .add_sub_i   (sub_f2_q),
      .add_shift_i (shift_f2_q),
      .add_sum_o   (sum_f2)
  );

  always_ff @(posedge clk_i) begin
    if (unit_load_f2_i) begin
      sum_f3_q  <= sum_f2;
      head_f3_q <= head_f2_q;
      tail_f3_q <= tail_f2_q;
    end
  end

  // F3 normalize
  fl_fp_normalize #(
      .SIG_W(SIG_W),
      .EXP_W(EXP_W)
  ) u_normalize (
      .norm_sum_i   (sum_f3_q),
      .norm_head_i  (head_f3_q),
      .norm_sig_o   (sig_f3),
      .norm_exp_o   (exp_f3),
      .norm_sticky_o(sticky_f3),
      .norm_zero_o  (zero_f3)
  );

  always_ff @(posedge clk_i) begin
    if (unit_load_f3_i) begin
      sig_f4_q <= sig_f3;
      exp_f4_q <= exp_f3;
      sticky_f4_q <= sticky_f3;
      zero_f4_q <= zero_f3;
      tail_f4_q <= tail_f3_q;
    end
  end

  // F4 round and pack
  fl_fp_round #(
      .ELEM_W(ELEM_W),
      .SIG_W (SIG_W),
      .EXP_W (EXP_W)
  ) u_round (
      .round_fmt_i      (tail_f4_q.out_fmt),
      .round_rm_i       (tail_f4_q.rm),
      .round_ftz_i      (tail_f4_q.ftz),
      .round_sig_i      (sig_f4_q),
      .round_exp_i      (exp_f4_q),
      .round_sticky_i   (sticky_f4_q),
      .round_zero_i     (zero_f4_q),
      .round_sign_i     (tail_f4_q.sign),
      .round_zero_sign_i(tail_f4_q.zero_sign),
      .round_nan_i      (tail_f4_q.nan),
      .round_inf_i      (tail_f4_q.infinite),
      .round_invalid_i  (tail_f4_q.invalid),
      .round_exact_i    (tail_f4_q.exact),
      .round_result_o   (unit_result_o),
      .round_flags_o    (unit_flags_o)
  );

endmodule
