// First stage of an FP unit. Both operands are unpacked and ordered by
// magnitude, and NaN, infinity and the min and max choice are settled here.
// Min, max and a lone operand being converted all become a sum with a zero
// second operand, so the later stages only ever see an add.
module fl_fp_prep
  import fl_pkg::*;
  import fl_fp_pkg::*;
#(
    parameter  int unsigned ELEM_W  = 64,
    parameter  int unsigned SIG_W   = 53,
    parameter  int unsigned EXP_W   = 11,
    localparam int unsigned SHIFT_W = $clog2(SIG_W + 3),
    localparam int unsigned HEAD_W  = EXP_W + 2
) (
    input opcode_e prep_opcode_i,
    input fp_fmt_e prep_fmt_i,
    input fp_fmt_e prep_out_fmt_i,
    input round_mode_e prep_rm_i,
    input logic prep_ftz_i,
    input logic prep_a_valid_i,
    input logic prep_b_valid_i,
    input logic [ELEM_W-1:0] prep_a_i,
    input logic [ELEM_W-1:0] prep_b_i,
    output logic [SIG_W-1:0] prep_a_sig_o,
    output logic [SIG_W-1:0] prep_b_sig_o,
    output logic prep_x_is_b_o,
    output logic prep_y_zero_o,
    output logic prep_sub_o,
    output logic [SHIFT_W-1:0] prep_shift_o,
    output logic signed [HEAD_W-1:0] prep_head_o,
    output logic prep_sign_o,
    output logic prep_zero_sign_o,
    output logic prep_nan_o,
    output logic prep_inf_o,
    output logic prep_invalid_o,
    output logic prep_exact_o
);

  localparam int unsigned SHIFT_MAX = SIG_W + 2;

  logic a_sign;
  logic b_sign;
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic [ELEM_W-2:0] a_key;
  logic [ELEM_W-2:0] b_key;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic a_snan;
  logic b_snan;

  logic both;
  logic op_add;
  logic op_min;
  logic op_number;
  logic a_ge_b;
  logic a_lt_b;
  logic pick_b;
  logic any_snan;
  logic inf_clash;

  logic [EXP_W:0] diff_ab;
  logic [EXP_W:0] diff_ba;
  logic [EXP_W:0] diff;
  logic signed [HEAD_W-1:0] head_const;
  logic signed [HEAD_W-1:0] a_head;
  logic signed [HEAD_W-1:0] b_head;

  fl_fp_unpack #(
      .ELEM_W(ELEM_W),
      .SIG_W (SIG_W),
      .EXP_W (EXP_W)
  ) u_unpack_a (
      .unpack_fmt_i (prep_fmt_i),
      .unpack_ftz_i (prep_ftz_i),
      .unpack_elem_i(prep_a_i),
      .unpack_sign_o(a_sign),
      .unpack_exp_o (a_exp),
      .unpack_sig_o (prep_a_sig_o),
      .unpack_key_o (a_key),
      .unpack_inf_o (a_inf),
      .unpack_nan_o (a_nan),
      .unpack_snan_o(a_snan)
  );

  fl_fp_unpack #(
      .ELEM_W(ELEM_W),
      .SIG_W (SIG_W),
      .EXP_W (EXP_W)
  ) u_unpack_b (
      .unpack_fmt_i (prep_fmt_i),
      .unpack_ftz_i (prep_ftz_i),
      .unpack_elem_i(prep_b_i),
      .unpack_sign_o(b_sign),
      .unpack_exp_o (b_exp),
      .unpack_sig_o (prep_b_sig_o),
      .unpack_key_o (b_key),
      .unpack_inf_o (b_inf),
      .unpack_nan_o (b_nan),
      .unpack_snan_o(b_snan)
  );

  // Operation
  assign both = prep_a_valid_i & prep_b_valid_i;
  assign op_add = prep_opcode_i == OP_FADD;
  assign op_min = prep_opcode_i inside {OP_FMIN, OP_FMINNUM};
  assign op_number = prep_opcode_i inside {OP_FMINNUM, OP_FMAXNUM};

  // Order
  // Zeros flushed by FTZ may compare unequal here, but they then stand for
  // zeros of one sign or of different signs, and either way the choice below
  // gives the same result.
  assign a_ge_b = a_key >= b_key;
  assign a_lt_b = (a_sign != b_sign) ? a_sign : !(a_sign ^ a_ge_b);

  always_comb begin
    if (!both) begin
      pick_b = !prep_a_valid_i;
    end else if (op_number && a_nan) begin
      pick_b = 1'b1;
    end else if (op_number && b_nan) begin
      pick_b = 1'b0;
    end else begin
      pick_b = op_min ? !a_lt_b : a_lt_b;
    end
  end

  // Special values
  assign any_snan  = (prep_a_valid_i & a_snan) | (prep_b_valid_i & b_snan);
  assign inf_clash = a_inf & b_inf & (a_sign != b_sign);

  always_comb begin
    prep_x_is_b_o = pick_b;
    prep_y_zero_o = 1'b1;
    prep_nan_o = pick_b ? b_nan : a_nan;
    prep_inf_o = pick_b ? b_inf : a_inf;
    prep_exact_o = both;
    if (both && op_add) begin
      prep_x_is_b_o = !a_ge_b;
      prep_y_zero_o = 1'b0;
      prep_nan_o = a_nan | b_nan | inf_clash;
      prep_inf_o = a_inf | b_inf;
      prep_exact_o = 1'b0;
    end else if (both && !op_number) begin
      prep_nan_o = a_nan | b_nan;
    end else if (both) begin
      prep_nan_o = a_nan & b_nan;
    end
  end

  assign prep_invalid_o = any_snan | (both & op_add & inf_clash);
  assign prep_sign_o = prep_x_is_b_o ? b_sign : a_sign;
  assign prep_sub_o = !prep_y_zero_o & (a_sign ^ b_sign);
  assign prep_zero_sign_o = prep_y_zero_o ? prep_sign_o :
      ((a_sign & b_sign) | ((a_sign ^ b_sign) & (prep_rm_i == RM_RDN)));

  // Alignment distance, saturated once the smaller operand is all sticky
  assign diff_ab = {1'b0, a_exp} - {1'b0, b_exp};
  assign diff_ba = {1'b0, b_exp} - {1'b0, a_exp};
  assign diff = a_ge_b ? diff_ab : diff_ba;
  assign prep_shift_o = (diff > (EXP_W + 1)'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : SHIFT_W'(diff);

  // Headroom of the larger exponent above the minimum normal exponent of the
  // result format, counted from the carry position of the sum
  assign head_const = HEAD_W'(fmt_bias(prep_out_fmt_i)) - HEAD_W'(fmt_bias(prep_fmt_i));
  assign a_head = $signed({2'b00, a_exp}) + head_const;
  assign b_head = $signed({2'b00, b_exp}) + head_const;
  assign prep_head_o = prep_x_is_b_o ? b_head : a_head;

endmodule
