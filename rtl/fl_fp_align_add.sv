// Second stage of an FP unit: the smaller operand is shifted right by the
// exponent difference, keeping guard, round and sticky bits, and added to or
// subtracted from the larger one. The larger magnitude goes first, so the
// sum is never negative.
module fl_fp_align_add #(
    parameter  int unsigned SIG_W   = 53,
    localparam int unsigned SHIFT_W = $clog2(SIG_W + 3),
    localparam int unsigned SUM_W   = SIG_W + 4
) (
    input logic [SIG_W-1:0] add_a_sig_i,
    input logic [SIG_W-1:0] add_b_sig_i,
    input logic add_x_is_b_i,
    input logic add_y_zero_i,
    input logic add_sub_i,
    input logic [SHIFT_W-1:0] add_shift_i,
    output logic [SUM_W-1:0] add_sum_o
);

  localparam int unsigned EXT_W = SIG_W + 2;

  logic [SIG_W-1:0] x_sig;
  logic [SIG_W-1:0] y_sig;
  logic [EXT_W-1:0] y_ext;
  logic [EXT_W-1:0] y_lost;
  logic y_sticky;
  logic [SUM_W-1:0] x_term;
  logic [SUM_W-1:0] y_term;

  // Swap
  assign x_sig = add_x_is_b_i ? add_b_sig_i : add_a_sig_i;
  assign y_sig = add_y_zero_i ? '0 : (add_x_is_b_i ? add_a_sig_i : add_b_sig_i);

  // Align
  assign y_ext = {y_sig, 2'b00};
  assign y_lost = y_ext & ~({EXT_W{1'b1}} << add_shift_i);
  assign y_sticky = |y_lost;

  // Add
  assign x_term = {1'b0, x_sig, 3'b000};
  assign y_term = {1'b0, y_ext >> add_shift_i, y_sticky} ^ {SUM_W{add_sub_i}};
  assign add_sum_o = x_term + y_term + SUM_W'(add_sub_i);

endmodule
