// Exact widening of 32 bytes of storage elements to a full line, FP32 to
// FP64 and FP16 or BF16 to FP32. Subnormals are normalized, or flushed to a
// signed zero when FTZ is set for the storage format. A NaN keeps its
// payload shifted up, so a signaling NaN stays signaling.
module fl_fp_widen
  import fl_pkg::*;
  import fl_fp_pkg::*;
(
    input  fp_fmt_e    widen_fmt_i,
    input  logic       widen_ftz_i,
    input  beat_data_t widen_narrow_i,
    output line_data_t widen_wide_o
);

  localparam int unsigned NUM_WORD = BEAT_W / FP32_W;
  localparam int unsigned NUM_HALF = BEAT_W / FP16_W;
  localparam int unsigned LEAD_ZEROS_W = 8;

  // Fraction bits added at the bottom and bias added to the exponent
  localparam int unsigned FP32_FRAC_PAD = FP64_FRAC_W - FP32_FRAC_W;
  localparam int unsigned FP32_REBIAS = FP64_BIAS - FP32_BIAS;
  localparam int unsigned FP16_FRAC_PAD = FP32_FRAC_W - FP16_FRAC_W;
  localparam int unsigned FP16_REBIAS = FP32_BIAS - FP16_BIAS;

  line_data_t from_fp32;
  line_data_t from_fp16;
  line_data_t from_bf16;

  // Leading zeros of a subnormal fraction, left-aligned in 23 bits. We keep
  // this one small because the shared 128-bit count, used for 24 elements,
  // runs past the unroll limit of the Yosys elaboration.
  function automatic logic [LEAD_ZEROS_W-1:0] fraction_lead_zeros(logic [FP32_FRAC_W-1:0] fraction);
    logic [LEAD_ZEROS_W-1:0] count;
    count = LEAD_ZEROS_W'(FP32_FRAC_W);
    for (int b = 0; b < FP32_FRAC_W; b++) begin
      if (fraction[b]) begin
        count = LEAD_ZEROS_W'(FP32_FRAC_W - 1 - b);
      end
    end
    return count;
  endfunction

  // FP32 to FP64
  always_comb begin
    for (int i = 0; i < NUM_WORD; i++) begin
      logic sign;
      logic [FP32_EXP_W-1:0] exp_in;
      logic [FP32_FRAC_W-1:0] frac_in;
      logic [LEAD_ZEROS_W-1:0] lead_zeros;
      logic [FP32_FRAC_W-1:0] frac_norm;
      logic [FP64_EXP_W-1:0] exp_out;
      logic [FP64_FRAC_W-1:0] frac_out;

      {sign, exp_in, frac_in} = widen_narrow_i[i*FP32_W+:FP32_W];
      lead_zeros = fraction_lead_zeros(frac_in);
      frac_norm = frac_in << (lead_zeros + 1'b1);
      if (exp_in == '1) begin
        exp_out  = '1;
        frac_out = {frac_in, FP32_FRAC_PAD'(0)};
      end else if (exp_in != '0) begin
        exp_out  = FP64_EXP_W'(exp_in) + FP64_EXP_W'(FP32_REBIAS);
        frac_out = {frac_in, FP32_FRAC_PAD'(0)};
      end else if (frac_in == '0 || widen_ftz_i) begin
        exp_out  = '0;
        frac_out = '0;
      end else begin
        exp_out  = FP64_EXP_W'(FP32_REBIAS) - FP64_EXP_W'(lead_zeros);
        frac_out = {frac_norm, FP32_FRAC_PAD'(0)};
      end
      from_fp32[i*FP64_W+:FP64_W] = {sign, exp_out, frac_out};
    end
  end

  // FP16 and BF16 to FP32
  always_comb begin
    for (int i = 0; i < NUM_HALF; i++) begin
      logic sign;
      logic [FP16_EXP_W-1:0] exp_in;
      logic [FP16_FRAC_W-1:0] frac_in;
      logic [LEAD_ZEROS_W-1:0] lead_zeros;
      logic [FP16_FRAC_W-1:0] frac_norm;
      logic [FP32_EXP_W-1:0] exp_out;
      logic [FP32_FRAC_W-1:0] frac_out;
      logic [BF16_W-1:0] bf16;

      {sign, exp_in, frac_in} = widen_narrow_i[i*FP16_W+:FP16_W];
      lead_zeros = fraction_lead_zeros({frac_in, FP16_FRAC_PAD'(0)});
      frac_norm = frac_in << (lead_zeros + 1'b1);
      if (exp_in == '1) begin
        exp_out  = '1;
        frac_out = {frac_in, FP16_FRAC_PAD'(0)};
      end else if (exp_in != '0) begin
        exp_out  = FP32_EXP_W'(exp_in) + FP32_EXP_W'(FP16_REBIAS);
        frac_out = {frac_in, FP16_FRAC_PAD'(0)};
      end else if (frac_in == '0 || widen_ftz_i) begin
        exp_out  = '0;
        frac_out = '0;
      end else begin
        exp_out  = FP32_EXP_W'(FP16_REBIAS) - FP32_EXP_W'(lead_zeros);
        frac_out = {frac_norm, FP16_FRAC_PAD'(0)};
      end
      from_fp16[i*FP32_W+:FP32_W] = {sign, exp_out, frac_out};

      // BF16 shares the FP32 exponent range, so only a flush changes bits
      bf16 = widen_narrow_i[i*BF16_W+:BF16_W];
      if (widen_ftz_i && bf16[BF16_FRAC_W+:BF16_EXP_W] == '0) begin
        from_bf16[i*FP32_W+:FP32_W] = {bf16[BF16_W-1], (FP32_W - 1)'(0)};
      end else begin
        from_bf16[i*FP32_W+:FP32_W] = {bf16, (FP32_W - BF16_W)'(0)};
      end
    end
  end

  always_comb begin
    unique case (widen_fmt_i)
      FMT_FP16: widen_wide_o = from_fp16;
      FMT_BF16: widen_wide_o = from_bf16;
      default:  widen_wide_o = from_fp32;
    endcase
  end

endmodule
