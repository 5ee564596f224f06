// Field split of one FP element in any format the unit supports. The
// fraction is left-aligned in the unit's significand and a subnormal keeps
// exponent 1 without the hidden bit, so every format shares one adder. The
// key is the magnitude bits left-aligned, which order like the values.
module fl_fp_unpack
  import fl_pkg::*;
  import fl_fp_pkg::*;
#(
    parameter int unsigned ELEM_W = 64,
    parameter int unsigned SIG_W  = 53,
    parameter int unsigned EXP_W  = 11
) (
    input fp_fmt_e unpack_fmt_i,
    input logic unpack_ftz_i,
    input logic [ELEM_W-1:0] unpack_elem_i,
    output logic unpack_sign_o,
    output logic [EXP_W-1:0] unpack_exp_o,
    output logic [SIG_W-1:0] unpack_sig_o,
    output logic [ELEM_W-2:0] unpack_key_o,
    output logic unpack_inf_o,
    output logic unpack_nan_o,
    output logic unpack_snan_o
);

  localparam int unsigned FRAC_W = SIG_W - 1;
  localparam int unsigned KEY_W = ELEM_W - 1;

  logic [NUM_FMT-1:0] fmt_sign;
  logic [NUM_FMT-1:0][EXP_W-1:0] fmt_exp;
  logic [NUM_FMT-1:0][FRAC_W-1:0] fmt_frac;
  logic [NUM_FMT-1:0][KEY_W-1:0] fmt_key;
  logic [NUM_FMT-1:0] fmt_exp_ones;

  logic sign;
  logic [EXP_W-1:0] exp_field;
  logic [FRAC_W-1:0] frac;
  logic exp_zero;
  logic exp_ones;
  logic frac_zero;
  logic flush;

  // Fields of each format
  for (genvar f = 0; f < NUM_FMT; f++) begin : g_fmt
    localparam int unsigned WIDTH = fmt_width(f);
    localparam int unsigned EW = fmt_exp_width(f);
    localparam int unsigned MW = WIDTH - 1 - EW;

    if (WIDTH <= ELEM_W && MW <= FRAC_W && EW <= EXP_W) begin : g_on
      assign fmt_sign[f] = unpack_elem_i[WIDTH-1];
      assign fmt_exp[f] = EXP_W'(unpack_elem_i[WIDTH-2-:EW]);
      assign fmt_frac[f] = FRAC_W'(unpack_elem_i[MW-1:0]) << (FRAC_W - MW);
      assign fmt_key[f] = KEY_W'(unpack_elem_i[WIDTH-2:0]) << (KEY_W - WIDTH + 1);
      assign fmt_exp_ones[f] = &unpack_elem_i[WIDTH-2-:EW];
    end else begin : g_off
      assign fmt_sign[f] = 1'b0;
      assign fmt_exp[f] = '0;
      assign fmt_frac[f] = '0;
      assign fmt_key[f] = '0;
      assign fmt_exp_ones[f] = 1'b0;
    end
  end

  assign sign = fmt_sign[unpack_fmt_i];
  assign exp_field = fmt_exp[unpack_fmt_i];
  assign frac = fmt_frac[unpack_fmt_i];
  assign exp_ones = fmt_exp_ones[unpack_fmt_i];
  assign exp_zero = exp_field == '0;
  assign frac_zero = frac == '0;
  assign flush = unpack_ftz_i & exp_zero;

  // Classes
  assign unpack_sign_o = sign;
  assign unpack_exp_o = exp_zero ? EXP_W'(1) : exp_field;
  assign unpack_sig_o = flush ? '0 : {!exp_zero, frac};
  assign unpack_key_o = fmt_key[unpack_fmt_i];
  assign unpack_inf_o = exp_ones & frac_zero;
  assign unpack_nan_o = exp_ones & !frac_zero;
  assign unpack_snan_o = exp_ones & !frac_zero & !frac[FRAC_W-1];

endmodule
