// Third stage of an FP unit: the sum is shifted left until its leading one
// reaches the top, but never past the minimum normal exponent of the result
// format, so subnormal results come out already aligned. A sum that lies
// below that exponent before any shift can only come from a narrowing add
// and is shifted right instead.
module fl_fp_normalize #(
    parameter  int unsigned SIG_W  = 53,
    parameter  int unsigned EXP_W  = 11,
    localparam int unsigned SUM_W  = SIG_W + 4,
    localparam int unsigned HEAD_W = EXP_W + 2
) (
    input logic [SUM_W-1:0] norm_sum_i,
    input logic signed [HEAD_W-1:0] norm_head_i,
    output logic [SUM_W-1:0] norm_sig_o,
    output logic [HEAD_W-1:0] norm_exp_o,
    output logic norm_sticky_o,
    output logic norm_zero_o
);

  localparam int unsigned COUNT_W = $clog2(SUM_W + 1);
  localparam int unsigned PAD_W = 128 - SUM_W;

  logic [COUNT_W-1:0] lead_zeros;
  logic [HEAD_W-1:0] head_pos;
  logic [HEAD_W-1:0] head_neg;
  logic below;
  logic [COUNT_W-1:0] left_shift;
  logic [COUNT_W-1:0] right_shift;
  logic [SUM_W-1:0] left_sig;
  logic [SUM_W-1:0] right_sig;
  logic right_sticky;

  assign lead_zeros = COUNT_W'(fl_fp_pkg::count_leading_zeros({norm_sum_i, PAD_W'(0)}, 8'(SUM_W)));
  assign norm_zero_o = norm_sum_i == '0;

  // Left shift, clamped at the minimum normal exponent
  assign below = norm_head_i < 0;
  assign head_pos = norm_head_i;
  assign left_shift = (head_pos >= HEAD_W'(lead_zeros)) ? lead_zeros : COUNT_W'(head_pos);
  assign left_sig = norm_sum_i << left_shift;

  // Right shift of a result that is tiny before rounding
  assign head_neg = -norm_head_i;
  assign right_shift = (head_neg >= HEAD_W'(SUM_W)) ? COUNT_W'(SUM_W) : COUNT_W'(head_neg);
  assign right_sig = norm_sum_i >> right_shift;
  assign right_sticky = |(norm_sum_i & ~({SUM_W{1'b1}} << right_shift));

  assign norm_sig_o = below ? right_sig : left_sig;
  assign norm_sticky_o = below & right_sticky;
  assign norm_exp_o = below ? HEAD_W'(1) : head_pos + HEAD_W'(1) - HEAD_W'(left_shift);

endmodule
