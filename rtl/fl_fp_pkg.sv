// Format constants and rounding helpers of the FP lanes
package fl_fp_pkg;
  import fl_pkg::*;

  localparam int unsigned NUM_FMT = 4;

  // Format fields
  localparam int unsigned FP64_W = 64;
  localparam int unsigned FP64_EXP_W = 11;
  localparam int unsigned FP64_FRAC_W = FP64_W - 1 - FP64_EXP_W;
  localparam int unsigned FP64_BIAS = 1023;
  localparam int unsigned FP32_W = 32;
  localparam int unsigned FP32_EXP_W = 8;
  localparam int unsigned FP32_FRAC_W = FP32_W - 1 - FP32_EXP_W;
  localparam int unsigned FP32_BIAS = 127;
  localparam int unsigned FP16_W = 16;
  localparam int unsigned FP16_EXP_W = 5;
  localparam int unsigned FP16_FRAC_W = FP16_W - 1 - FP16_EXP_W;
  localparam int unsigned FP16_BIAS = 15;
  localparam int unsigned BF16_W = 16;
  localparam int unsigned BF16_EXP_W = 8;
  localparam int unsigned BF16_FRAC_W = BF16_W - 1 - BF16_EXP_W;

  // One lane carries an FP64 element, split into 16-bit slices
  localparam int unsigned LANE_W = FP64_W;
  localparam int unsigned NUM_SLICE = LANE_W / FP16_W;

  // Format geometry, indexed like fp_fmt_e
  function automatic int unsigned fmt_width(int unsigned fmt);
    unique case (fmt)
      0: return FP64_W;
      1: return FP32_W;
      2: return FP16_W;
      default: return BF16_W;
    endcase
  endfunction

  function automatic int unsigned fmt_exp_width(int unsigned fmt);
    unique case (fmt)
      0: return FP64_EXP_W;
      1: return FP32_EXP_W;
      2: return FP16_EXP_W;
      default: return BF16_EXP_W;
    endcase
  endfunction

  // Significand bits including the hidden one
  function automatic int unsigned fmt_prec(int unsigned fmt);
    return fmt_width(fmt) - fmt_exp_width(fmt);
  endfunction

  function automatic logic [FP64_EXP_W-1:0] fmt_bias(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP64: return FP64_EXP_W'(FP64_BIAS);
      FMT_FP32: return FP64_EXP_W'(FP32_BIAS);
      FMT_FP16: return FP64_EXP_W'(FP16_BIAS);
      default:  return FP64_EXP_W'(FP32_BIAS);
    endcase
  endfunction

  function automatic logic round_up(round_mode_e rm, logic sign, logic lsb, logic guard,
                                    logic sticky);
    unique case (rm)
      RM_RTZ:  return 1'b0;
      RM_RDN:  return sign & (guard | sticky);
      RM_RUP:  return !sign & (guard | sticky);
      RM_RMM:  return guard;
      default: return guard & (lsb | sticky);
    endcase
  endfunction

  // Leading zeros of a vector, as a balanced tree. An all-zero input gives
  // the vector width.
  function automatic logic [7:0] count_leading_zeros(logic [127:0] value, logic [7:0] width);
    logic [127:0] zero;
    logic [127:0][7:0] count;
    for (int i = 0; i < 128; i++) begin
      zero[i]  = !value[i];
      count[i] = '0;
    end
    for (int level = 0; level < 7; level++) begin
      for (int i = 0; i < (64 >> level); i++) begin
        count[i] = zero[2*i+1] ? (count[2*i] | 8'(1 << level)) : count[2*i+1];
        zero[i]  = zero[2*i+1] & zero[2*i];
      end
    end
    return zero[0] ? width : count[0];
  endfunction

endpackage
