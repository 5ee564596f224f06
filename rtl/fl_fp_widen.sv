// Exact widening of 32 bytes of storage elements to a full line, FP32 to
// FP64 and FP16 or BF16 to FP32. Subnormals are normalized, or flushed to a
// signed zero when FTZ is set for the storage format. A NaN keeps its
// payload shifted up, so a signaling NaN stays signaling.
module fl_fp_widen
  import fl_pkg::*;
(
    input  fp_fmt_e    widen_fmt_i,
    input  logic       widen_ftz_i,
    input  beat_data_t widen_narrow_i,
    output line_data_t widen_wide_o
);

  localparam int unsigned NUM_WORD = BEAT_W / 32;
  localparam int unsigned NUM_HALF = BEAT_W / 16;

  line_data_t from_fp32;
  line_data_t from_fp16;
  line_data_t from_bf16;

  // Leading zeros of a subnormal fraction, left-aligned in 23 bits. We keep
  // this one small because the shared 128-bit count, used for 24 elements,
  // runs past the unroll limit of the Yosys elaboration.
  function automatic logic [7:0] fraction_lead_zeros(logic [22:0] fraction);
    logic [7:0] count;
    count = 8'd23;
    for (int b = 0; b < 23; b++) begin
      if (fraction[b]) begin
        count = 8'(22 - b);
      end
    end
    return count;
  endfunction

  // FP32 to FP64
  always_comb begin
    for (int i = 0; i < NUM_WORD; i++) begin
      logic sign;
      logic [7:0] exp_in;
      logic [22:0] frac_in;
      logic [7:0] lead_zeros;
      logic [22:0] frac_norm;
      logic [10:0] exp_out;
      logic [51:0] frac_out;

      {sign, exp_in, frac_in} = widen_narrow_i[i*32+:32];
      lead_zeros = fraction_lead_zeros(frac_in);
      frac_norm = frac_in << (lead_zeros + 8'd1);
      if (exp_in == 8'hFF) begin
        exp_out  = 11'h7FF;
        frac_out = {frac_in, 29'b0};
      end else if (exp_in != 8'h00) begin
        exp_out  = {3'b000, exp_in} + 11'd896;
        frac_out = {frac_in, 29'b0};
      end else if (frac_in == '0 || widen_ftz_i) begin
        exp_out  = '0;
        frac_out = '0;
      end else begin
        exp_out  = 11'd896 - {3'b000, lead_zeros};
        frac_out = {frac_norm, 29'b0};
      end
      from_fp32[i*64+:64] = {sign, exp_out, frac_out};
    end
  end

  // FP16 and BF16 to FP32
  always_comb begin
    for (int i = 0; i < NUM_HALF; i++) begin
      logic sign;
      logic [4:0] exp_in;
      logic [9:0] frac_in;
      logic [7:0] lead_zeros;
      logic [9:0] frac_norm;
      logic [7:0] exp_out;
      logic [22:0] frac_out;
      logic [15:0] bf16;

      {sign, exp_in, frac_in} = widen_narrow_i[i*16+:16];
      lead_zeros = fraction_lead_zeros({frac_in, 13'b0});
      frac_norm = frac_in << (lead_zeros + 8'd1);
      if (exp_in == 5'h1F) begin
        exp_out  = 8'hFF;
        frac_out = {frac_in, 13'b0};
      end else if (exp_in != 5'h00) begin
        exp_out  = {3'b000, exp_in} + 8'd112;
        frac_out = {frac_in, 13'b0};
      end else if (frac_in == '0 || widen_ftz_i) begin
        exp_out  = '0;
        frac_out = '0;
      end else begin
        exp_out  = 8'd112 - lead_zeros;
        frac_out = {frac_norm, 13'b0};
      end
      from_fp16[i*32+:32] = {sign, exp_out, frac_out};

      // BF16 shares the FP32 exponent range, so only a flush changes bits
      bf16 = widen_narrow_i[i*16+:16];
      if (widen_ftz_i && bf16[14:7] == 8'h00) begin
        from_bf16[i*32+:32] = {bf16[15], 31'b0};
      end else begin
        from_bf16[i*32+:32] = {bf16, 16'b0};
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
