// Last stage of an FP unit: rounding to the result format, packing and the
// flags. The biased exponent and the fraction are added as one word, so a
// carry out of the fraction moves a subnormal to the minimum normal and the
// largest finite value to infinity without extra logic. Tininess is judged
// after rounding, as with an unbounded exponent range.
module fl_fp_round
  import fl_pkg::*;
  import fl_fp_pkg::*;
#(
    parameter  int unsigned ELEM_W = 64,
    parameter  int unsigned SIG_W  = 53,
    parameter  int unsigned EXP_W  = 11,
    localparam int unsigned SUM_W  = SIG_W + 4,
    localparam int unsigned HEAD_W = EXP_W + 2
) (
    input fp_fmt_e round_fmt_i,
    input round_mode_e round_rm_i,
    input logic round_ftz_i,
    input logic [SUM_W-1:0] round_sig_i,
    input logic [HEAD_W-1:0] round_exp_i,
    input logic round_sticky_i,
    input logic round_zero_i,
    input logic round_sign_i,
    input logic round_zero_sign_i,
    input logic round_nan_i,
    input logic round_inf_i,
    input logic round_invalid_i,
    input logic round_exact_i,
    output logic [ELEM_W-1:0] round_result_o,
    output fp_flags_t round_flags_o
);

  localparam int unsigned FRAC_W = SIG_W - 1;
  localparam int unsigned WORD_W = HEAD_W + FRAC_W;

  logic [NUM_FMT-1:0] fmt_lsb;
  logic [NUM_FMT-1:0] fmt_guard;
  logic [NUM_FMT-1:0] fmt_sticky;
  logic [NUM_FMT-1:0] fmt_fine_ones;
  logic [NUM_FMT-1:0] fmt_fine_guard;
  logic [NUM_FMT-1:0] fmt_fine_sticky;
  logic [NUM_FMT-1:0][FRAC_W-1:0] fmt_frac_mask;
  logic [NUM_FMT-1:0][WORD_W-1:0] fmt_inc;
  logic [NUM_FMT-1:0][HEAD_W-1:0] fmt_exp_max;
  logic [NUM_FMT-1:0][ELEM_W-1:0] fmt_finite;
  logic [NUM_FMT-1:0][ELEM_W-1:0] fmt_inf;
  logic [NUM_FMT-1:0][ELEM_W-1:0] fmt_max;
  logic [NUM_FMT-1:0][ELEM_W-1:0] fmt_nan;
  logic [NUM_FMT-1:0][ELEM_W-1:0] fmt_sign_bit;

  logic sign;
  logic lsb;
  logic guard;
  logic sticky;
  logic up;
  logic fine_up;
  logic [WORD_W-1:0] word;
  logic [WORD_W-1:0] word_up;
  logic [WORD_W-1:0] word_round;
  logic [HEAD_W-1:0] exp_round;
  logic inexact;
  logic tiny;
  logic overflow;
  logic to_inf;
  logic flush;

  assign sign = round_sign_i;

  // Per format rounding positions and special encodings
  for (genvar f = 0; f < NUM_FMT; f++) begin : g_fmt
    localparam int unsigned WIDTH = fmt_width(f);
    localparam int unsigned EW = fmt_exp_width(f);
    localparam int unsigned PREC = fmt_prec(f);

    if (WIDTH <= ELEM_W && PREC <= SIG_W && EW <= EXP_W) begin : g_on
      logic [PREC-2:0] frac;
      assign fmt_lsb[f] = round_sig_i[SUM_W-PREC];
      assign fmt_guard[f] = round_sig_i[SUM_W-1-PREC];
      assign fmt_sticky[f] = |round_sig_i[SUM_W-2-PREC:0];
      assign fmt_fine_ones[f] = &round_sig_i[SUM_W-2:SUM_W-1-PREC];
      assign fmt_fine_guard[f] = round_sig_i[SUM_W-2-PREC];
      assign fmt_fine_sticky[f] = |round_sig_i[SUM_W-3-PREC:0];
      assign fmt_frac_mask[f] = {FRAC_W{1'b1}} << (SIG_W - PREC);
      assign fmt_inc[f] = WORD_W'(1) << (SIG_W - PREC);
      assign fmt_exp_max[f] = HEAD_W'((1 << EW) - 1);
      assign frac = word_round[FRAC_W-1-:PREC-1];
      assign fmt_finite[f] = ELEM_W'({sign, exp_round[EW-1:0], frac});
      assign fmt_inf[f] = ELEM_W'({sign, {EW{1'b1}}, {(PREC - 1) {1'b0}}});
      assign fmt_max[f] = ELEM_W'({sign, {(EW - 1) {1'b1}}, 1'b0, {(PREC - 1) {1'b1}}});
      assign fmt_nan[f] = ELEM_W'({1'b0, {EW{1'b1}}, 1'b1, {(PREC - 2) {1'b0}}});
      assign fmt_sign_bit[f] = ELEM_W'(1) << (WIDTH - 1);
    end else begin : g_off
      assign fmt_lsb[f] = 1'b0;
      assign fmt_guard[f] = 1'b0;
      assign fmt_sticky[f] = 1'b0;
      assign fmt_fine_ones[f] = 1'b0;
      assign fmt_fine_guard[f] = 1'b0;
      assign fmt_fine_sticky[f] = 1'b0;
      assign fmt_frac_mask[f] = '0;
      assign fmt_inc[f] = '0;
      assign fmt_exp_max[f] = '0;
      assign fmt_finite[f] = '0;
      assign fmt_inf[f] = '0;
      assign fmt_max[f] = '0;
      assign fmt_nan[f] = '0;
      assign fmt_sign_bit[f] = '0;
    end
  end

  // Rounding
  assign lsb = fmt_lsb[round_fmt_i];
  assign guard = fmt_guard[round_fmt_i];
  assign sticky = fmt_sticky[round_fmt_i] | round_sticky_i;
  assign up = round_up(round_rm_i, sign, lsb, guard, sticky);

  assign word = {
    round_sig_i[SUM_W-1] ? round_exp_i : HEAD_W'(0),
    round_sig_i[SUM_W-2:SUM_W-SIG_W] & fmt_frac_mask[round_fmt_i]
  };
  assign word_up = word + fmt_inc[round_fmt_i];
  assign word_round = up ? word_up : word;
  assign exp_round = word_round[FRAC_W+:HEAD_W];

  // Tininess
  // Only a value in [2^(emin-1), 2^emin) can reach 2^emin when rounded at
  // full precision. That rounding keeps one more bit than the subnormal one.
  assign fine_up = fmt_fine_ones[round_fmt_i] & round_up(
      round_rm_i,
      sign,
      1'b1,
      fmt_fine_guard[round_fmt_i],
      fmt_fine_sticky[round_fmt_i] | round_sticky_i
  );
  assign tiny = !round_sig_i[SUM_W-1] & !fine_up;

  // Exceptions
  assign inexact = guard | sticky;
  assign overflow = exp_round >= fmt_exp_max[round_fmt_i];
  assign flush = round_ftz_i & !round_exact_i & tiny;

  always_comb begin
    unique case (round_rm_i)
      RM_RTZ:  to_inf = 1'b0;
      RM_RDN:  to_inf = sign;
      RM_RUP:  to_inf = !sign;
      default: to_inf = 1'b1;
    endcase
  end

  // Result
  always_comb begin
    round_flags_o = '0;
    round_flags_o.invalid = round_invalid_i;
    if (round_nan_i) begin
      round_result_o = fmt_nan[round_fmt_i];
    end else if (round_inf_i) begin
      round_result_o = fmt_inf[round_fmt_i];
    end else if (round_zero_i) begin
      round_result_o = round_zero_sign_i ? fmt_sign_bit[round_fmt_i] : '0;
    end else if (flush) begin
      round_result_o = sign ? fmt_sign_bit[round_fmt_i] : '0;
      round_flags_o.underflow = 1'b1;
      round_flags_o.inexact = 1'b1;
    end else if (overflow) begin
      round_result_o = to_inf ? fmt_inf[round_fmt_i] : fmt_max[round_fmt_i];
      round_flags_o.overflow = 1'b1;
      round_flags_o.inexact = 1'b1;
    end else begin
      round_result_o = fmt_finite[round_fmt_i];
      round_flags_o.underflow = tiny & inexact;
      round_flags_o.inexact = inexact;
    end
  end

endmodule
