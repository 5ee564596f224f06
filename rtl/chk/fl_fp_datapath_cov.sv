// Cover points of the FP lanes: flags per format and rounding mode, x + (-x)
// under RDN and signaling NaNs into the minimum and maximum operations
module fl_fp_datapath_cov
  import fl_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       lb_fp_valid_i,
    input fp_ctrl_t   lb_fp_ctrl_i,
    input line_data_t lb_fp_a_i,
    input line_data_t lb_fp_b_i,
    input byte_mask_t lb_fp_a_valid_i,
    input byte_mask_t lb_fp_b_valid_i,
    input logic       fp_lb_valid_o,
    input fp_flags_t  fp_lb_flags_o
);

  typedef struct packed {
    fp_fmt_e fmt;
    round_mode_e rm;
  } pass_t;

  pass_t pass_q[$];
  logic result_valid;
  pass_t result_pass;
  fp_flags_t result_flags;
  logic negated_pair;
  fp_fmt_e negated_fmt;
  logic [3:0] snan_in_op;

  function automatic int unsigned elem_width(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP64: return 64;
      FMT_FP32: return 32;
      default:  return 16;
    endcase
  endfunction

  function automatic int unsigned frac_width(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP64: return 52;
      FMT_FP32: return 23;
      FMT_FP16: return 10;
      default:  return 7;
    endcase
  endfunction

  function automatic logic [63:0] element(line_data_t line, fp_fmt_e fmt, int unsigned index);
    logic [63:0] value;
    value = 64'(line >> (index * elem_width(fmt)));
    if (elem_width(fmt) < 64) value &= (64'd1 << elem_width(fmt)) - 64'd1;
    return value;
  endfunction

  function automatic logic element_valid(byte_mask_t valid, fp_fmt_e fmt, int unsigned index);
    int unsigned bytes;
    bytes = elem_width(fmt) / 8;
    for (int unsigned b = 0; b < bytes; b++) begin
      if (!valid[index*bytes+b]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic exp_ones(logic [63:0] value, fp_fmt_e fmt);
    logic [63:0] exp_mask;
    exp_mask = ((64'd1 << (elem_width(fmt) - 1 - frac_width(fmt))) - 64'd1) << frac_width(fmt);
    return (value & exp_mask) == exp_mask;
  endfunction

  function automatic logic is_snan(logic [63:0] value, fp_fmt_e fmt);
    logic [63:0] frac;
    frac = value & ((64'd1 << frac_width(fmt)) - 64'd1);
    return exp_ones(value, fmt) && (frac != '0) && !frac[frac_width(fmt)-1];
  endfunction

  // Lanes, passes and results
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q.delete();
      result_valid <= 1'b0;
      result_pass <= '0;
      result_flags <= '0;
      negated_pair <= 1'b0;
      negated_fmt <= FMT_FP64;
      snan_in_op <= '0;
    end else begin
      automatic logic negated = 1'b0;
      automatic logic snan = 1'b0;
      automatic fp_fmt_e fmt = lb_fp_ctrl_i.fmt;

      if (lb_fp_valid_i) begin
        pass_q.push_back('{fmt: lb_fp_ctrl_i.narrow ? lb_fp_ctrl_i.narrow_fmt : fmt,
                           rm: lb_fp_ctrl_i.rm});
        for (int unsigned e = 0; e < LINE_W / elem_width(fmt); e++) begin
          automatic logic [63:0] a = element(lb_fp_a_i, fmt, e);
          automatic logic [63:0] b = element(lb_fp_b_i, fmt, e);
          automatic logic [63:0] sign = 64'd1 << (elem_width(fmt) - 1);
          automatic logic a_ok = element_valid(lb_fp_a_valid_i, fmt, e);
          automatic logic b_ok = element_valid(lb_fp_b_valid_i, fmt, e);
          if (a_ok && b_ok && (b == (a ^ sign)) && ((a & ~sign) != '0) && !exp_ones(a, fmt)) begin
            negated = 1'b1;
          end
          if ((a_ok && is_snan(a, fmt)) || (b_ok && is_snan(b, fmt))) snan = 1'b1;
        end
      end

      result_valid <= 1'b0;
      if (fp_lb_valid_o && pass_q.size() != 0) begin
        result_valid <= 1'b1;
        result_pass <= pass_q.pop_front();
        result_flags <= fp_lb_flags_o;
      end

      negated_pair <= lb_fp_valid_i && negated && (lb_fp_ctrl_i.opcode == OP_FADD) &&
                      !lb_fp_ctrl_i.narrow && (lb_fp_ctrl_i.rm == RM_RDN);
      negated_fmt <= fmt;
      snan_in_op <= '0;
      if (lb_fp_valid_i && snan) begin
        snan_in_op <= {lb_fp_ctrl_i.opcode == OP_FMAXNUM, lb_fp_ctrl_i.opcode == OP_FMINNUM,
                       lb_fp_ctrl_i.opcode == OP_FMAX, lb_fp_ctrl_i.opcode == OP_FMIN};
      end
    end
  end

  // Flags raised per result format and rounding mode
  covergroup cg_fp_flags @(posedge clk_i);
    result_fmt: coverpoint result_pass.fmt iff (rst_ni && result_valid) {
      bins fp64 = {FMT_FP64}; bins fp32 = {FMT_FP32}; bins fp16 = {FMT_FP16}; bins bf16 = {FMT_BF16};
    }
    result_rm: coverpoint result_pass.rm iff (rst_ni && result_valid) {
      bins rne = {RM_RNE}; bins rtz = {RM_RTZ}; bins rdn = {RM_RDN}; bins rup = {RM_RUP};
      bins rmm = {RM_RMM};
    }
    invalid: coverpoint result_flags.invalid iff (rst_ni && result_valid) {bins raised = {1'b1};}
    overflow: coverpoint result_flags.overflow iff (rst_ni && result_valid) {bins raised = {1'b1};}
    underflow: coverpoint result_flags.underflow iff (rst_ni && result_valid) {bins raised = {1'b1};}
    inexact: coverpoint result_flags.inexact iff (rst_ni && result_valid) {bins raised = {1'b1};}
    negated_fmt: coverpoint negated_fmt iff (rst_ni && negated_pair) {
      bins fp64 = {FMT_FP64}; bins fp32 = {FMT_FP32}; bins fp16 = {FMT_FP16}; bins bf16 = {FMT_BF16};
    }
    invalid_by_mode: cross result_fmt, result_rm, invalid;
    overflow_by_mode: cross result_fmt, result_rm, overflow;
    underflow_by_mode: cross result_fmt, result_rm, underflow;
    inexact_by_mode: cross result_fmt, result_rm, inexact;
  endgroup

  cg_fp_flags fp_flags = new;

  c_snan_fmin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snan_in_op[0]);

  c_snan_fmax :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snan_in_op[1]);

  c_snan_fminnum :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snan_in_op[2]);

  c_snan_fmaxnum :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snan_in_op[3]);

endmodule
