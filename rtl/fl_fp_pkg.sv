// Format constants and rounding helpers of the FP lanes
package fl_fp_pkg;
  import fl_pkg::*;

  localparam int unsigned NUM_FMT = 4;

  // Format geometry, indexed like fp_fmt_e
  function automatic int unsigned fmt_width(int unsigned fmt);
    unique case (fmt)
      0: return 64;
      1: return 32;
      default: return 16;
    endcase
  endfunction

  function automatic int unsigned fmt_exp_width(int unsigned fmt);
    unique case (fmt)
      0: return 11;
      1: return 8;
      2: return 5;
      default: return 8;
    endcase
  endfunction

  // Significand bits including the hidden one
  function automatic int unsigned fmt_prec(int unsigned fmt);
    return fmt_width(fmt) - fmt_exp_width(fmt);
  endfunction

  function automatic logic [10:0] fmt_bias(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP64: return 11'd1023;
      FMT_FP32: return 11'd127;
      FMT_FP16: return 11'd15;
      default:  return 11'd127;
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
