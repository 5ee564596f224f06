// Top-level FP and accumulate-mode tests
package fl_fp_tests_pkg;
  import fl_pkg::*;
  import fl_ref_pkg::*;
  import fl_tb_pkg::*;
  import fl_top_tests_pkg::*;

  typedef enum int {
    FK_ZERO,
    FK_ONE,
    FK_INF,
    FK_QNAN,
    FK_SNAN,
    FK_MAX,
    FK_MIN_NORM,
    FK_MIN_SUB,
    FK_MAX_SUB
  } fp_kind_e;

  // Directed case with its expected result, written out by hand
  typedef struct {
    fp_fmt_e fmt;
    opcode_e op;
    round_mode_e rm;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] result;
    fp_flags_t flags;
    string what;
  } fp_case_t;

  localparam fp_flags_t FL_NV = 5'b10000;
  localparam fp_flags_t FL_OF = 5'b00100;
  localparam fp_flags_t FL_UF = 5'b00010;
  localparam fp_flags_t FL_NX = 5'b00001;
  localparam fp_flags_t FL_NONE = 5'b00000;

  // Reductions per line and accumulate lines per batch of the BF16 accuracy test
  localparam int unsigned BF16_LANES = LINE_BYTES / 2;
  localparam int unsigned ACC_BATCH = 8;

  localparam opcode_e FP_OPS[5] = '{OP_FADD, OP_FMIN, OP_FMAX, OP_FMINNUM, OP_FMAXNUM};

  // Encodings

  function automatic int unsigned exp_bits(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP64: return 11;
      FMT_FP16: return 5;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned man_bits(fp_fmt_e fmt);
    unique case (fmt)
      FMT_FP64: return 52;
      FMT_FP32: return 23;
      FMT_FP16: return 10;
      default: return 7;
    endcase
  endfunction

  function automatic int unsigned fp_width(fp_fmt_e fmt);
    return 1 + exp_bits(fmt) + man_bits(fmt);
  endfunction

  function automatic size_e fp_size(fp_fmt_e fmt);
    return fl_ref_model::fmt_size(fmt);
  endfunction

  function automatic logic [63:0] fp_keep(fp_fmt_e fmt);
    return fp_width(fmt) == 64 ? '1 : (64'd1 << fp_width(fmt)) - 64'd1;
  endfunction

  function automatic logic [63:0] fp_sign(fp_fmt_e fmt);
    return 64'd1 << (fp_width(fmt) - 1);
  endfunction

  function automatic logic [63:0] fp_const(fp_fmt_e fmt, fp_kind_e kind, bit negative = 1'b0);
    int unsigned e = exp_bits(fmt);
    int unsigned m = man_bits(fmt);
    logic [63:0] inf = ((64'd1 << e) - 64'd1) << m;
    logic [63:0] v;
    unique case (kind)
      FK_ZERO: v = '0;
      FK_ONE: v = ((64'd1 << (e - 1)) - 64'd1) << m;
      FK_INF: v = inf;
      FK_QNAN: v = inf | (64'd1 << (m - 1));
      FK_SNAN: v = inf | 64'd1;
      FK_MAX: v = (((64'd1 << e) - 64'd2) << m) | ((64'd1 << m) - 64'd1);
      FK_MIN_NORM: v = 64'd1 << m;
      FK_MIN_SUB: v = 64'd1;
      default: v = (64'd1 << m) - 64'd1;
    endcase
    return negative ? v | fp_sign(fmt) : v;
  endfunction

  // A value of every class, with normals near 1 so sums cancel and round often
  function automatic logic [63:0] fp_random(fp_fmt_e fmt);
    int unsigned e = exp_bits(fmt);
    int unsigned m = man_bits(fmt);
    logic [63:0] bits = {$urandom(), $urandom()};
    logic [63:0] fraction = bits & ((64'd1 << m) - 64'd1);
    logic [63:0] v;
    unique case ($urandom_range(0, 15))
      0: v = fp_const(fmt, FK_ZERO);
      1: v = fp_const(fmt, FK_INF);
      2: v = fp_const(fmt, FK_QNAN) | (fraction >> 1);
      3: v = fp_const(fmt, FK_INF) | (fraction >> 1) | 64'd1;
      4: v = fp_const(fmt, FK_MAX) ^ 64'($urandom_range(0, 3));
      5: v = fp_const(fmt, FK_MIN_NORM) | 64'($urandom_range(0, 3));
      6: v = fraction;
      7: v = fp_const(fmt, FK_ONE);
      8, 9, 10, 11, 12: begin
        int unsigned bias = (1 << (e - 1)) - 1;
        int unsigned exponent = bias + $urandom_range(0, 4) - 2;
        v = (64'(exponent) << m) | fraction;
      end
      default: v = bits;
    endcase
    if ($urandom_range(0, 1)) v ^= fp_sign(fmt);
    return v & fp_keep(fmt);
  endfunction

  // Second operand for a: its negation, a value of its exponent (half of such sums are
  // rounding ties), or any value
  function automatic logic [63:0] fp_partner(fp_fmt_e fmt, logic [63:0] a);
    logic [63:0] fraction = {$urandom(), $urandom()} & ((64'd1 << man_bits(fmt)) - 64'd1);
    unique case ($urandom_range(0, 3))
      0: return a ^ fp_sign(fmt);
      1: return (a & ~((64'd1 << man_bits(fmt)) - 64'd1)) | fraction;
      default: return fp_random(fmt);
    endcase
  endfunction

  function automatic fl_req make_fp(int unsigned rid, opcode_e op, bit fetch, fp_fmt_e fmt,
                                    round_mode_e rm, line_addr_t line, int unsigned element,
                                    logic [63:0] value, bit ordered = 1'b0);
    int unsigned bytes = 1 << fp_size(fmt);
    fl_req r = make_scalar(rid, op, fetch, fp_size(fmt), {line, 6'(element * bytes)},
                           128'(value & fp_keep(fmt)), '0, ordered);
    r.flit.fmt = fmt;
    r.flit.rm = rm;
    return r;
  endfunction

  function automatic fl_req make_fp_vec(int unsigned rid, opcode_e op, bit fetch, fp_fmt_e fmt,
                                        round_mode_e rm, line_addr_t line, byte_mask_t mask,
                                        line_data_t operand, bit ordered = 1'b0);
    fl_req r = make_vec(rid, op, fetch, fp_size(fmt), line, mask, operand, ordered);
    r.flit.fmt = fmt;
    r.flit.rm = rm;
    return r;
  endfunction

  function automatic line_data_t fp_image(fp_fmt_e fmt);
    line_data_t image;
    int unsigned bytes = 1 << fp_size(fmt);
    for (int i = 0; i < LINE_BYTES; i += bytes)
      image = fl_ref_model::put_bytes(image, i, bytes, 128'(fp_random(fmt)));
    return image;
  endfunction

  // A random well-formed FP op on a line, scalar or lane-wise
  function automatic fl_req random_fp_op(int unsigned rid, line_addr_t line, bit ordered,
                                         int unsigned vec_pct = 25);
    fp_fmt_e fmt = fp_fmt_e'($urandom_range(0, 3));
    opcode_e op = $urandom_range(0, 2) == 0 ? FP_OPS[$urandom_range(1, 4)] : OP_FADD;
    round_mode_e rm = round_mode_e'($urandom_range(0, 4));
    bit fetch = 1'($urandom_range(0, 1));
    int unsigned bytes = 1 << fp_size(fmt);
    fl_req r;
    if ($urandom_range(0, 99) < vec_pct)
      r = make_fp_vec(rid, op, fetch, fmt, rm, line, random_element_mask(fp_size(fmt)),
                      fp_image(fmt), ordered);
    else
      r = make_fp(rid, op, fetch, fmt, rm, line, $urandom_range(0, LINE_BYTES / bytes - 1),
                  fp_random(fmt), ordered);
    r.flit.arg = $urandom();
    if (!r.flit.vec) r.flit.mask = {$urandom(), $urandom()};
    return r;
  endfunction

  class fl_fp_tests extends fl_top_tests;
    function new(virtual fl_tb_if vif, bit has_fp, string test_name, longint max_cycles);
      super.new(vif, has_fp, test_name, max_cycles);
    endfunction

    // Common steps

    task set_ftz(logic [3:0] value);
      wait_idle();
      write_reg(REG_FTZ, {28'd0, value});
    endtask

    // Reads STICKY of each requester and compares it with the model. Call while idle.
    task check_sticky(int unsigned rids[$]);
      logic [31:0] value;
      foreach (rids[i]) begin
        write_reg(REG_STICKY_SEL, rids[i]);
        read_reg(REG_STICKY, value);
        if (value !== env.model.reg_expected(REG_STICKY))
          env.error($sformatf("STICKY of rid %0d reads 0x%02h, model 0x%02h", rids[i], value,
                              env.model.reg_expected(REG_STICKY)));
      end
    endtask

    task clear_sticky(int unsigned rid, logic [4:0] bits);
      write_reg(REG_STICKY_SEL, rid);
      write_reg(REG_STICKY, {27'd0, bits});
    endtask

    // Fills a line through integer swaps, which every variant executes
    task fill_line(int unsigned rid, line_addr_t line, line_data_t image);
      void'(submit(make_vec(rid, OP_SWAP, 1'b0, SZ_8, line, '1, image)));
    endtask

    // A refusal in variant I, otherwise the status given
    task expect_fp_status(fl_req r, status_e status);
      expect_status(r, has_fp && features[0] ? status : ST_ERR_UNSUPPORTED);
    endtask

    // Directed cases: swap a into its own element, apply the FP fetch op with b, read back
    fp_case_t cases[$];

    function void add_case(fp_fmt_e fmt, opcode_e op, round_mode_e rm, logic [63:0] a,
                           logic [63:0] b, logic [63:0] result, fp_flags_t flags, string what);
      cases.push_back('{fmt, op, rm, a, b, result, flags, what});
    endfunction

    task run_cases(int unsigned rid, int unsigned line_base);
      fl_req ops[$];
      fl_req reads[$];
      int unsigned used[4] = '{0, 0, 0, 0};
      foreach (cases[i]) begin
        fp_case_t c = cases[i];
        int unsigned bytes = 1 << fp_size(c.fmt);
        int unsigned per_line = LINE_BYTES / bytes;
        int unsigned slot = used[c.fmt]++;
        line_addr_t line = line_at(line_base + 64 * int'(c.fmt) + slot / per_line);
        int unsigned element = slot % per_line;
        logic [47:0] addr = {line, 6'(element * bytes)};
        void'(submit(make_scalar(rid, OP_SWAP, 1'b0, fp_size(c.fmt), addr, 128'(c.a))));
        ops.push_back(submit(make_fp(rid, c.op, 1'b1, c.fmt, c.rm, line, element, c.b)));
        reads.push_back(submit(make_req(rid, OP_READ, 1'b1, fp_size(c.fmt), addr)));
        if (i % 16 == 15) wait_idle();
      end
      wait_idle();
      foreach (cases[i]) begin
        fp_case_t c = cases[i];
        string name = $sformatf("%s %s %s rm %0d a 0x%0h b 0x%0h", c.what, c.fmt.name(),
                                c.op.name(), c.rm, c.a, c.b);
        logic [63:0] old = ops[i].rsp_data[0][63:0] & fp_keep(c.fmt);
        logic [63:0] now = reads[i].rsp_data[0][63:0] & fp_keep(c.fmt);
        if (!ops[i].done || !reads[i].done) continue;
        if (!(has_fp && features[0])) begin
          expect_status(ops[i], ST_ERR_UNSUPPORTED);
          if (now != c.a) env.error($sformatf("%s: refused op changed the line to 0x%0h", name, now));
          continue;
        end
        expect_status(ops[i], ST_OK);
        if (old != c.a) env.error($sformatf("%s: fetched 0x%0h", name, old));
        if (now != c.result)
          env.error($sformatf("%s: result 0x%0h, expected 0x%0h", name, now, c.result));
        if (ops[i].rsp.flags != c.flags)
          env.error($sformatf("%s: flags 0x%02h, expected 0x%02h", name, ops[i].rsp.flags,
                              c.flags));
      end
      cases.delete();
    endtask

    // Requirement corner cases, every format

    task test_fp_corner();
      start_test();
      for (int f = 0; f < 4; f++) begin
        fp_fmt_e fmt = fp_fmt_e'(f);
        logic [63:0] zero = fp_const(fmt, FK_ZERO);
        logic [63:0] neg_zero = fp_const(fmt, FK_ZERO, 1'b1);
        logic [63:0] one = fp_const(fmt, FK_ONE);
        logic [63:0] neg_one = fp_const(fmt, FK_ONE, 1'b1);
        logic [63:0] qnan = fp_const(fmt, FK_QNAN);
        logic [63:0] snan = fp_const(fmt, FK_SNAN);
        logic [63:0] inf = fp_const(fmt, FK_INF);
        logic [63:0] max = fp_const(fmt, FK_MAX);
        logic [63:0] min_sub = fp_const(fmt, FK_MIN_SUB);
        logic [63:0] min_norm = fp_const(fmt, FK_MIN_NORM);
        logic [63:0] payload = fp_const(fmt, FK_QNAN, 1'b1) | 64'h5;
        logic [63:0] x = (one | 64'h3) + (64'd2 << man_bits(fmt));

        // x + (-x) and signed zeros
        for (int rm = 0; rm <= 4; rm++) begin
          logic [63:0] exact_zero = rm == RM_RDN ? neg_zero : zero;
          add_case(fmt, OP_FADD, round_mode_e'(rm), one, neg_one, exact_zero, FL_NONE, "1 + -1");
          add_case(fmt, OP_FADD, round_mode_e'(rm), x ^ fp_sign(fmt), x, exact_zero, FL_NONE,
                   "-x + x");
          add_case(fmt, OP_FADD, round_mode_e'(rm), min_sub, min_sub ^ fp_sign(fmt), exact_zero,
                   FL_NONE, "subnormal x + -x");
          add_case(fmt, OP_FADD, round_mode_e'(rm), zero, neg_zero, exact_zero, FL_NONE, "+0 + -0");
          add_case(fmt, OP_FADD, round_mode_e'(rm), neg_zero, zero, exact_zero, FL_NONE, "-0 + +0");
          add_case(fmt, OP_FADD, round_mode_e'(rm), neg_zero, neg_zero, neg_zero, FL_NONE,
                   "-0 + -0");
          add_case(fmt, OP_FADD, round_mode_e'(rm), zero, zero, zero, FL_NONE, "+0 + +0");
        end

        // Ties: 1 + (1 + ulp) lies halfway between 2 and its successor, which is odd, and
        // (1 + ulp) + (1 + 2 ulp) lies halfway between two and three ulps above 2
        for (int rm = 0; rm <= 4; rm++) begin
          logic [63:0] two = one + (64'd1 << man_bits(fmt));
          bit away = rm inside {RM_RUP, RM_RMM};
          bit away_negative = rm inside {RM_RDN, RM_RMM};
          add_case(fmt, OP_FADD, round_mode_e'(rm), one, one + 64'd1, away ? two + 64'd1 : two,
                   FL_NX, "tie to even below");
          add_case(fmt, OP_FADD, round_mode_e'(rm), one + 64'd1, one + 64'd2,
                   rm inside {RM_RTZ, RM_RDN} ? two + 64'd1 : two + 64'd2, FL_NX,
                   "tie to even above");
          add_case(fmt, OP_FADD, round_mode_e'(rm), neg_one, neg_one + 64'd1,
                   away_negative ? (two | fp_sign(fmt)) + 64'd1 : two | fp_sign(fmt), FL_NX,
                   "negative tie");
        end

        // Signaling and quiet NaNs, canonical results
        add_case(fmt, OP_FMIN, RM_RNE, snan, one, qnan, FL_NV, "minimum sNaN");
        add_case(fmt, OP_FMIN, RM_RTZ, one, snan, qnan, FL_NV, "minimum sNaN");
        add_case(fmt, OP_FMAX, RM_RNE, snan, one, qnan, FL_NV, "maximum sNaN");
        add_case(fmt, OP_FMINNUM, RM_RNE, snan, one, one, FL_NV, "minimumNumber sNaN");
        add_case(fmt, OP_FMINNUM, RM_RUP, neg_one, snan, neg_one, FL_NV, "minimumNumber sNaN");
        add_case(fmt, OP_FMAXNUM, RM_RNE, one, snan, one, FL_NV, "maximumNumber sNaN");
        add_case(fmt, OP_FMINNUM, RM_RNE, payload, one, one, FL_NONE, "minimumNumber qNaN");
        add_case(fmt, OP_FMAXNUM, RM_RNE, neg_one, payload, neg_one, FL_NONE, "maximumNumber qNaN");
        add_case(fmt, OP_FMINNUM, RM_RNE, payload, qnan, qnan, FL_NONE, "minimumNumber two NaNs");
        add_case(fmt, OP_FMAXNUM, RM_RNE, snan, payload, qnan, FL_NV, "maximumNumber two NaNs");
        add_case(fmt, OP_FMIN, RM_RNE, payload, one, qnan, FL_NONE, "minimum qNaN");
        add_case(fmt, OP_FMAX, RM_RDN, one, payload, qnan, FL_NONE, "maximum qNaN");
        add_case(fmt, OP_FADD, RM_RNE, payload, one, qnan, FL_NONE, "add qNaN");
        add_case(fmt, OP_FADD, RM_RNE, snan, one, qnan, FL_NV, "add sNaN");
        add_case(fmt, OP_FADD, RM_RMM, payload, snan, qnan, FL_NV, "add qNaN sNaN");
        add_case(fmt, OP_FADD, RM_RNE, inf, inf ^ fp_sign(fmt), qnan, FL_NV, "inf + -inf");

        // Minimum and maximum of signed zeros, both orders
        foreach (FP_OPS[o]) begin
          bit low = FP_OPS[o] inside {OP_FMIN, OP_FMINNUM};
          if (FP_OPS[o] == OP_FADD) continue;
          add_case(fmt, FP_OPS[o], RM_RNE, zero, neg_zero, low ? neg_zero : zero, FL_NONE,
                   "signed zeros");
          add_case(fmt, FP_OPS[o], RM_RDN, neg_zero, zero, low ? neg_zero : zero, FL_NONE,
                   "signed zeros");
        end

        // Overflow, subnormals and inexact sums
        add_case(fmt, OP_FADD, RM_RNE, max, max, inf, FL_OF | FL_NX, "overflow");
        add_case(fmt, OP_FADD, RM_RTZ, max, max, max, FL_OF | FL_NX, "overflow");
        add_case(fmt, OP_FADD, RM_RDN, max, max, max, FL_OF | FL_NX, "overflow");
        add_case(fmt, OP_FADD, RM_RUP, max, max, inf, FL_OF | FL_NX, "overflow");
        add_case(fmt, OP_FADD, RM_RMM, max, max, inf, FL_OF | FL_NX, "overflow");
        add_case(fmt, OP_FADD, RM_RUP, max ^ fp_sign(fmt), max ^ fp_sign(fmt), max ^ fp_sign(fmt),
                 FL_OF | FL_NX, "negative overflow");
        add_case(fmt, OP_FADD, RM_RDN, max ^ fp_sign(fmt), max ^ fp_sign(fmt), inf ^ fp_sign(fmt),
                 FL_OF | FL_NX, "negative overflow");
        add_case(fmt, OP_FADD, RM_RNE, min_sub, min_sub, min_sub << 1, FL_NONE, "subnormal sum");
        add_case(fmt, OP_FADD, RM_RNE, min_norm, min_sub ^ fp_sign(fmt),
                 fp_const(fmt, FK_MAX_SUB), FL_NONE, "normal to subnormal");
        add_case(fmt, OP_FADD, RM_RNE, fp_const(fmt, FK_MAX_SUB), min_sub, min_norm, FL_NONE,
                 "subnormal to normal");
        add_case(fmt, OP_FADD, RM_RNE, one, min_sub, one, FL_NX, "inexact");
        add_case(fmt, OP_FADD, RM_RUP, one, min_sub, one + 64'd1, FL_NX, "inexact");
        add_case(fmt, OP_FADD, RM_RDN, neg_one, min_sub ^ fp_sign(fmt), neg_one + 64'd1, FL_NX,
                 "inexact");
        add_case(fmt, OP_FADD, RM_RTZ, neg_one, min_sub ^ fp_sign(fmt), neg_one, FL_NX, "inexact");
        add_case(fmt, OP_FMIN, RM_RNE, min_sub ^ fp_sign(fmt), zero, min_sub ^ fp_sign(fmt),
                 FL_NONE, "subnormal minimum");
      end
      run_cases(1, 5000);
      finish_test();
    endtask

    // Flush-to-zero per format, with the other formats left alone
    task test_fp_ftz();
      start_test();
      for (int on = 0; on < 4; on++) begin
        fp_fmt_e flushed = fp_fmt_e'(on);
        set_ftz(4'b0001 << on);
        for (int f = 0; f < 4; f++) begin
          fp_fmt_e fmt = fp_fmt_e'(f);
          bit ftz = fmt == flushed;
          logic [63:0] zero = fp_const(fmt, FK_ZERO);
          logic [63:0] neg_zero = fp_const(fmt, FK_ZERO, 1'b1);
          logic [63:0] one = fp_const(fmt, FK_ONE);
          logic [63:0] min_sub = fp_const(fmt, FK_MIN_SUB);
          logic [63:0] neg_sub = min_sub | fp_sign(fmt);
          logic [63:0] min_norm = fp_const(fmt, FK_MIN_NORM);
          logic [63:0] max_sub = fp_const(fmt, FK_MAX_SUB);
          add_case(fmt, OP_FADD, RM_RNE, min_norm, neg_sub, ftz ? min_norm : max_sub, FL_NONE,
                   "subnormal operand");
          add_case(fmt, OP_FADD, RM_RNE, neg_sub, min_norm, ftz ? min_norm : max_sub, FL_NONE,
                   "subnormal line value");
          add_case(fmt, OP_FADD, RM_RNE, min_norm | 64'd1, min_norm | fp_sign(fmt),
                   ftz ? zero : min_sub, ftz ? FL_UF | FL_NX : FL_NONE, "tiny result");
          add_case(fmt, OP_FADD, RM_RUP, min_norm | fp_sign(fmt) | 64'd1, min_norm,
                   ftz ? neg_zero : neg_sub, ftz ? FL_UF | FL_NX : FL_NONE, "negative tiny result");
          add_case(fmt, OP_FADD, RM_RNE, min_sub, min_sub, ftz ? zero : min_sub << 1, FL_NONE,
                   "two subnormals");
          add_case(fmt, OP_FMIN, RM_RNE, neg_sub, one, ftz ? neg_zero : neg_sub, FL_NONE,
                   "minimum of a negative subnormal");
          add_case(fmt, OP_FMAXNUM, RM_RNE, max_sub, zero, ftz ? zero : max_sub, FL_NONE,
                   "maximumNumber of a subnormal");
          add_case(fmt, OP_FADD, RM_RTZ, one, max_sub, one, ftz ? FL_NONE : FL_NX,
                   "normal plus subnormal");
        end
        run_cases(1 + on, 6000 + 300 * on);
      end

      // All four at once, then off again, with random traffic checked by the model
      for (int pass = 0; pass < 3; pass++) begin
        set_ftz(pass == 0 ? 4'hF : pass == 1 ? 4'($urandom_range(0, 15)) : 4'h0);
        for (int i = 0; i < 300; i++)
          void'(submit(random_fp_op(1 + i % 3, line_at(7000 + i % 6), 1'b0, 30)));
      end
      wait_idle();
      begin
        logic [31:0] value;
        write_reg(REG_FTZ, 32'hFFFF_FFF5);
        read_reg(REG_FTZ, value);
        if (value !== (has_fp ? 32'h5 : 32'h0))
          env.error($sformatf("FTZ reads 0x%08h after writing 0xFFFF_FFF5", value));
        write_reg(REG_FTZ, 32'h0);
      end
      finish_test();
    endtask

    // Tiny sums in every format and rounding mode, FTZ off then on. A sum of two values of
    // one format that is tiny is exact, so underflow and inexact come only from the flush.
    task test_fp_underflow_modes();
      start_test();
      for (int ftz = 0; ftz < 2; ftz++) begin
        set_ftz(ftz ? 4'hF : 4'h0);

        // Scalar fetch forms with hand-written results
        for (int f = 0; f < 4; f++) begin
          fp_fmt_e fmt = fp_fmt_e'(f);
          logic [63:0] sign = fp_sign(fmt);
          logic [63:0] zero = fp_const(fmt, FK_ZERO);
          logic [63:0] min_sub = fp_const(fmt, FK_MIN_SUB);
          logic [63:0] max_sub = fp_const(fmt, FK_MAX_SUB);
          logic [63:0] min_norm = fp_const(fmt, FK_MIN_NORM);
          logic [63:0] half_norm = 64'd1 << (man_bits(fmt) - 1);
          fp_flags_t flushed = ftz ? FL_UF | FL_NX : FL_NONE;
          for (int rm = 0; rm <= 4; rm++) begin
            round_mode_e mode = round_mode_e'(rm);
            add_case(fmt, OP_FADD, mode, min_norm | 64'd1, min_norm | sign,
                     ftz ? zero : min_sub, flushed, "tiny difference");
            add_case(fmt, OP_FADD, mode, min_norm | sign | 64'd1, min_norm,
                     ftz ? zero | sign : min_sub | sign, flushed, "negative tiny difference");
            add_case(fmt, OP_FADD, mode, min_norm | half_norm, min_norm | sign,
                     ftz ? zero : half_norm, flushed, "half of the smallest normal");
            add_case(fmt, OP_FADD, mode, min_norm << 1 | sign, min_norm | max_sub,
                     ftz ? zero | sign : min_sub | sign, flushed, "two exponents apart");
          end
        end
        run_cases(1, 9000 + 300 * ftz);

        // Lane-wise fetch forms, every lane tiny, checked by the model
        for (int f = 0; f < 4; f++) begin
          fp_fmt_e fmt = fp_fmt_e'(f);
          int unsigned bytes = 1 << fp_size(fmt);
          logic [63:0] sign = fp_sign(fmt);
          logic [63:0] min_norm = fp_const(fmt, FK_MIN_NORM);
          for (int rm = 0; rm <= 4; rm++) begin
            line_addr_t line = line_at(9700 + 20 * ftz + 5 * f + rm);
            line_data_t image = '0;
            line_data_t operand = '0;
            for (int i = 0; i < LINE_BYTES; i += bytes) begin
              int unsigned k = i / bytes;
              logic [63:0] a = min_norm | 64'(1 + k % 7);
              logic [63:0] b = min_norm | sign;
              if (k % 2 == 1) begin
                a ^= sign;
                b ^= sign;
              end
              image = fl_ref_model::put_bytes(image, i, bytes, 128'(a));
              operand = fl_ref_model::put_bytes(operand, i, bytes, 128'(b));
            end
            fill_line(1 + rm % 3, line, image);
            void'(submit(make_fp_vec(1 + rm % 3, OP_FADD, 1'b1, fmt, round_mode_e'(rm), line,
                                     '1, operand)));
            fill_line(1 + rm % 3, line, image);
            void'(submit(make_fp_vec(1 + rm % 3, OP_FADD, 1'b1, fmt, round_mode_e'(rm), line,
                                     random_element_mask(fp_size(fmt)), operand)));
          end
        end
        wait_idle();
      end
      set_ftz(4'h0);
      finish_test();
    endtask

    // Every format, rounding mode and op, scalar and lane-wise, fetch and store forms
    task test_fp_ops_sweep();
      start_test();
      for (int pass = 0; pass < 2; pass++) begin
        set_ftz(pass == 0 ? 4'h0 : 4'hF);
        for (int f = 0; f < 4; f++) begin
          fp_fmt_e fmt = fp_fmt_e'(f);
          int unsigned bytes = 1 << fp_size(fmt);
          line_addr_t line = line_at(8000 + 10 * f + pass);
          fill_line(1 + f, line, fp_image(fmt));
          foreach (FP_OPS[o])
            for (int rm = 0; rm <= 4; rm++)
              for (int form = 0; form < 4; form++) begin
                bit vec = form[1];
                bit fetch = form[0];
                if (vec) begin
                  void'(submit(make_fp_vec(1 + f, FP_OPS[o], fetch, fmt, round_mode_e'(rm), line,
                                           random_element_mask(fp_size(fmt)), fp_image(fmt))));
                end else begin
                  int unsigned element = $urandom_range(0, LINE_BYTES / bytes - 1);
                  logic [63:0] a = fp_random(fmt);
                  logic [63:0] b = fp_partner(fmt, a);
                  void'(submit(make_scalar(1 + f, OP_SWAP, 1'b0, fp_size(fmt),
                                           {line, 6'(element * bytes)}, 128'(a))));
                  void'(submit(make_fp(1 + f, FP_OPS[o], fetch, fmt, round_mode_e'(rm), line,
                                       element, b)));
                end
              end
        end
        wait_idle();
        check_sticky('{1, 2, 3, 4});
      end
      finish_test();
    endtask

    // Sticky flags per requester, through STICKY_SEL and STICKY
    task test_fp_sticky();
      logic [31:0] value;
      line_addr_t line = line_at(8100);
      fp_fmt_e fmt = FMT_FP32;
      logic [63:0] one = fp_const(fmt, FK_ONE);
      logic [63:0] max = fp_const(fmt, FK_MAX);
      logic [63:0] snan = fp_const(fmt, FK_SNAN);
      logic [31:0] expected[8] = '{0, 0, 0, 32'h01, 32'h05, 32'h10, 0, 0};
      bit fp_on;
      start_test();
      fp_on = has_fp && features[0];

      fill_line(3, line, '0);
      void'(submit(make_scalar(3, OP_SWAP, 1'b0, SZ_4, {line, 6'd0}, 128'(one))));
      void'(submit(make_scalar(3, OP_SWAP, 1'b0, SZ_4, {line, 6'd4}, 128'(max))));
      void'(submit(make_scalar(3, OP_SWAP, 1'b0, SZ_4, {line, 6'd24}, 128'(max))));
      wait_idle();

      // Inexact, overflow and invalid stores, flags on fetches, and a flagless store
      void'(submit(make_fp(3, OP_FADD, 1'b0, fmt, RM_RNE, line, 0, 64'h3000_0000)));
      void'(submit(make_fp(4, OP_FADD, 1'b0, fmt, RM_RNE, line, 1, max)));
      void'(submit(make_fp(5, OP_FMINNUM, 1'b0, fmt, RM_RNE, line, 2, snan)));
      void'(submit(make_fp(6, OP_FADD, 1'b1, fmt, RM_RNE, line, 3, snan)));
      void'(submit(make_fp(6, OP_FADD, 1'b1, fmt, RM_RNE, line, 6, max)));
      void'(submit(make_fp(7, OP_FMAX, 1'b0, fmt, RM_RNE, line, 5, one)));
      wait_idle();
      check_sticky('{1, 2, 3, 4, 5, 6, 7});
      for (int rid = 3; rid <= 7; rid++) begin
        write_reg(REG_STICKY_SEL, rid);
        read_reg(REG_STICKY, value);
        if (value !== (fp_on ? expected[rid] : 32'h0))
          env.error($sformatf("STICKY of rid %0d reads 0x%02h, expected 0x%02h", rid, value,
                              fp_on ? expected[rid] : 32'h0));
      end

      // Clearing one bit leaves the others
      clear_sticky(4, 5'b00100);
      read_reg(REG_STICKY, value);
      if (value !== (fp_on ? 32'h01 : 32'h0))
        env.error($sformatf("STICKY of rid 4 reads 0x%02h after clearing overflow", value));
      check_sticky('{3, 4, 5});
      clear_sticky(4, 5'h1F);
      clear_sticky(3, 5'h1F);
      check_sticky('{3, 4, 5});

      // New events after a clear, an error status raising nothing, and flush-to-zero
      env.force_poison[line_at(8101)] = 8'h01;
      void'(submit(make_fp(3, OP_FADD, 1'b0, fmt, RM_RNE, line_at(8101), 0, max)));
      void'(submit(make_fp(4, OP_FADD, 1'b0, fmt, RM_RUP, line, 0, 64'h0000_0001)));
      set_ftz(4'b0010);
      void'(submit(make_scalar(5, OP_SWAP, 1'b0, SZ_4, {line, 6'd8}, 128'h0080_0001)));
      void'(submit(make_fp(5, OP_FADD, 1'b0, fmt, RM_RNE, line, 2, 64'h8080_0000)));
      wait_idle();
      check_sticky('{3, 4, 5});
      write_reg(REG_STICKY_SEL, 3);
      read_reg(REG_STICKY, value);
      if (value !== 32'h0)
        env.error($sformatf("STICKY of rid 3 reads 0x%02h after a poisoned store", value));
      write_reg(REG_STICKY_SEL, 5);
      read_reg(REG_STICKY, value);
      if (value !== (fp_on ? 32'h13 : 32'h0))
        env.error($sformatf("STICKY of rid 5 reads 0x%02h after a flushed tiny sum", value));
      set_ftz(4'b0000);

      // Random stores from eight requesters
      for (int i = 0; i < 400; i++)
        void'(submit(random_fp_op(8 + i % 8, line_at(8110 + i % 5), 1'b0, 30)));
      wait_idle();
      check_sticky('{8, 9, 10, 11, 12, 13, 14, 15});

      // DRAIN_FLAGS stays 0 without accumulate mode
      read_reg(REG_DRAIN_FLAGS, value);
      if (!features[1] && value !== 32'h0) env.error($sformatf("DRAIN_FLAGS reads 0x%02h", value));
      finish_test();
    endtask

    // Malformed FP requests, refused and logged
    task test_fp_malformed();
      fl_req bad[$];
      fl_req maybe[$];
      fl_req first;
      fl_req r;
      line_addr_t line = line_at(8200);
      logic [31:0] value;
      start_test();
      fill_line(1, line, fp_image(FMT_FP16));
      wait_idle();

      // The first one alone, so the log captures it
      first = make_fp(2, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 1, 64'h3F80_0000);
      first.flit.size = SZ_8;
      void'(submit(first));
      wait_idle();
      expect_error_log(ERRC_UNSUPPORTED, 2, first.flit.txn, line, 1, 1'b0);

      for (int f = 0; f < 4; f++)
        for (int s = 0; s <= 6; s++) begin
          if (size_e'(s) == fp_size(fp_fmt_e'(f))) continue;
          r = make_fp(2, FP_OPS[s % 5], 1'(s % 2), fp_fmt_e'(f), RM_RNE, line, 0, '0);
          r.flit.size = size_e'(s);
          r.flit.addr[5:0] = '0;
          bad.push_back(r);
        end
      r = make_fp_vec(2, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, '1, '0);
      r.flit.size = SZ_2;
      bad.push_back(r);
      for (int rm = 5; rm <= 7; rm++)
        foreach (FP_OPS[o]) begin
          r = make_fp(2, FP_OPS[o], 1'(o % 2), fp_fmt_e'(o % 4), round_mode_e'(rm), line, 0, '0);
          bad.push_back(r);
        end
      bad.push_back(make_fp_vec(2, OP_FADD, 1'b1, FMT_FP16, RM_RNE, line, 64'h0000_0000_0000_0700,
                                '0));
      bad.push_back(make_fp_vec(2, OP_FMAX, 1'b0, FMT_FP64, RM_RNE, line, 64'h0000_0000_0000_00F0,
                                '0));
      bad.push_back(make_fp_vec(2, OP_FMINNUM, 1'b1, FMT_FP32, RM_RNE, line, '0, '0));
      r = make_fp_vec(2, OP_FMIN, 1'b1, FMT_BF16, RM_RNE, line, '1, '0);
      r.flit.addr[5:0] = 6'd32;
      bad.push_back(r);
      r = make_fp(2, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 0, '0);
      r.flit.addr[5:0] = 6'd2;
      bad.push_back(r);
      r = make_fp(2, OP_FMAX, 1'b1, FMT_FP64, RM_RNE, line, 0, '0);
      r.flit.addr[5:0] = 6'd4;
      bad.push_back(r);

      // Accumulate requests that are malformed in every build
      r = make_fp(3, OP_FADD, 1'b0, FMT_FP64, RM_RNE, line, 0, '0);
      r.flit.acc = 1'b1;
      bad.push_back(r);
      r = make_fp(3, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 0, '0);
      r.flit.acc = 1'b1;
      bad.push_back(r);
      r = make_fp(3, OP_FMAX, 1'b0, FMT_FP16, RM_RNE, line, 0, '0);
      r.flit.acc = 1'b1;
      bad.push_back(r);
      r = make_fp(3, OP_FADD, 1'b0, FMT_FP16, RM_RNE, line, 0, '0);
      r.flit.acc = 1'b1;
      r.flit.size = SZ_4;
      bad.push_back(r);

      // Format checks come before the poison check
      r = make_fp(3, OP_FADD, 1'b1, FMT_FP16, round_mode_e'(3'd6), line, 0, '0);
      r.poison[0] = 4'h1;
      bad.push_back(r);

      // Well formed, refused only while accumulate mode is missing
      r = make_fp(4, OP_FADD, 1'b0, FMT_BF16, RM_RNE, line, 3, 64'h3F80);
      r.flit.acc = 1'b1;
      maybe.push_back(r);
      maybe.push_back(make_req(4, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));

      foreach (bad[i]) void'(submit(bad[i]));
      foreach (maybe[i]) void'(submit(maybe[i]));
      wait_idle();
      foreach (bad[i]) expect_status(bad[i], ST_ERR_UNSUPPORTED);
      foreach (maybe[i]) expect_status(maybe[i], features[1] ? ST_OK : ST_ERR_UNSUPPORTED);
      expect_error_log(ERRC_UNSUPPORTED, 2, first.flit.txn, line,
                       1 + bad.size() + (features[1] ? 0 : maybe.size()), 1'b1);
      clear_error_log();

      // Well-formed FP ops still run
      void'(submit(make_fp(1, OP_FADD, 1'b1, FMT_FP16, RM_RNE, line, 4, 64'h3C00)));
      void'(submit(make_fp_vec(1, OP_FMAX, 1'b1, FMT_BF16, RM_RUP, line, 64'hFF00_0000_0000_00FF,
                               fp_image(FMT_BF16))));
      wait_idle();
      read_reg(REG_ERR_COUNT, value);
      if (value != (has_fp ? 0 : 2))
        env.error($sformatf("ERR_COUNT %0d after well-formed FP ops", value));
      finish_test();
    endtask

    // FP ops on a line with a poisoned chunk, and poisoned FP operands
    task test_fp_poison();
      fl_req hit[$];
      fl_req miss[$];
      fl_req r;
      line_addr_t line = line_at(8300);
      start_test();
      env.force_poison[line] = 8'b0000_0100;
      hit.push_back(submit(make_fp(1, OP_FADD, 1'b1, FMT_FP64, RM_RNE, line, 2, 64'h3FF0_0000_0000_0000)));
      hit.push_back(submit(make_fp(1, OP_FMIN, 1'b1, FMT_FP32, RM_RNE, line, 5, 64'h7F80_0001)));
      hit.push_back(submit(make_fp_vec(2, OP_FMAXNUM, 1'b1, FMT_FP16, RM_RNE, line,
                                       64'h0000_0000_00FF_0000, fp_image(FMT_FP16))));
      hit.push_back(submit(make_fp_vec(2, OP_FADD, 1'b0, FMT_BF16, RM_RDN, line,
                                       64'h0000_0000_0003_0003, fp_image(FMT_BF16))));
      hit.push_back(submit(make_fp(3, OP_FADD, 1'b0, FMT_FP32, RM_RNE, line, 4, 64'h7F7F_FFFF)));
      miss.push_back(submit(make_fp(1, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 0, 64'h3F80_0000)));
      miss.push_back(submit(make_fp_vec(2, OP_FMIN, 1'b1, FMT_FP16, RM_RNE, line,
                                        64'hFFFF_0000_FF00_FFFF, fp_image(FMT_FP16))));
      miss.push_back(submit(make_fp(3, OP_FADD, 1'b0, FMT_FP64, RM_RUP, line, 7, 64'h0000_0000_0000_0001)));
      hit.push_back(submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0})));

      // Poisoned operand beats
      r = make_fp(4, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line_at(8301), 0, 64'h3F80_0000);
      r.poison[0] = 4'b0001;
      hit.push_back(submit(r));
      r = make_fp_vec(4, OP_FMAX, 1'b1, FMT_FP64, RM_RNE, line_at(8301), '1, '0);
      r.poison[1] = 4'b1000;
      hit.push_back(submit(r));
      wait_idle();
      foreach (hit[i]) begin
        if (hit[i].flit.opcode == OP_READ) expect_status(hit[i], ST_ERR_POISON);
        else expect_fp_status(hit[i], ST_ERR_POISON);
        if (hit[i].rsp.flags != '0) env.error("flags on a poisoned FP request");
      end
      foreach (miss[i]) expect_fp_status(miss[i], ST_OK);
      check_sticky('{1, 2, 3});
      finish_test();
    endtask

    // Same-line pairs and triples with FP ops at every issue gap (DR-15, DR-1)
    task test_fp_dr15_gaps();
      line_addr_t line = line_at(8400);
      line_data_t image;
      for (int i = 0; i < LINE_BYTES; i += 4) image[i*8+:32] = 32'h3FC0_0000;
      start_test();
      fill_line(1, line, image);
      wait_idle();
      for (int gap = 0; gap <= 7; gap++)
        for (int pattern = 0; pattern < 10; pattern++) begin
          fl_req set[$];
          fill_line(1, line, image);
          wait_idle();
          unique case (pattern)
            0: begin
              set.push_back(make_fp(1, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 0, 64'h3F80_0000));
              set.push_back(make_vec(2, OP_XOR, 1'b1, SZ_8, line, 64'h0000_0000_0000_FF00, '1));
            end
            1: begin
              set.push_back(make_fp(1, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 0, 64'h3F80_0000));
              set.push_back(make_scalar(2, OP_ADD, 1'b1, SZ_4, {line, 6'd0}, 128'h1));
            end
            2: begin
              set.push_back(make_fp_vec(1, OP_FMAX, 1'b0, FMT_FP16, RM_RNE, line, '1, fp_image(FMT_FP16)));
              set.push_back(make_scalar(2, OP_SWAP, 1'b1, SZ_16, {line, 6'd48}, random_value(16)));
            end
            3: begin
              set.push_back(make_scalar(2, OP_XOR, 1'b1, SZ_4, {line, 6'd4}, 128'h0040_0000));
              set.push_back(make_fp(1, OP_FADD, 1'b1, FMT_FP32, RM_RUP, line, 1, 64'h3F80_0001));
            end
            4: begin
              set.push_back(make_scalar(2, OP_SET, 1'b0, SZ_8, {line, 6'd8}, 128'h1));
              set.push_back(make_fp(1, OP_FMIN, 1'b1, FMT_FP32, RM_RNE, line, 0, 64'hBF80_0000));
            end
            5: begin
              set.push_back(make_fp(1, OP_FADD, 1'b1, FMT_FP64, RM_RNE, line, 3, 64'h3FF0_0000_0000_0000));
              set.push_back(make_fp(2, OP_FMAXNUM, 1'b1, FMT_FP64, RM_RNE, line, 3, 64'h4000_0000_0000_0000));
            end
            6: begin
              set.push_back(make_fp_vec(1, OP_FADD, 1'b0, FMT_FP16, RM_RTZ, line, 64'h0000_0000_FFFF_0000,
                                        fp_image(FMT_FP16)));
              set.push_back(make_fp(2, OP_FADD, 1'b1, FMT_BF16, RM_RNE, line, 20, 64'h3F80));
            end
            7: begin
              set.push_back(make_fp(1, OP_FADD, 1'b0, FMT_FP32, RM_RNE, line, 6, 64'h3F80_0000));
              set.push_back(make_req(2, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
            end
            8: begin
              set.push_back(make_fp_vec(1, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, '1, image));
              set.push_back(make_scalar(2, OP_SWAP, 1'b1, SZ_4, {line, 6'd8}, 128'h4000_0000));
              set.push_back(make_fp(1, OP_FMINNUM, 1'b1, FMT_FP32, RM_RNE, line, 2, 64'h3F00_0000));
            end
            default: begin
              set.push_back(make_fp(1, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 0, 64'h3F80_0000));
              set.push_back(make_req(2, OP_READ, 1'b1, SZ_4, {line, 6'd0}));
              set.push_back(make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1));
            end
          endcase
          submit_spaced(set, gap);
        end
      finish_test();
    endtask

    // P3: FP ops to one element fewer than four cycles apart
    task test_fp_p3_fp_gap();
      line_addr_t line = line_at(8500);
      start_test();
      for (int f = 0; f < 4; f++) begin
        fp_fmt_e fmt = fp_fmt_e'(f);
        fill_line(1, line, fp_image(fmt));
        wait_idle();
        for (int gap = 0; gap <= 7; gap++)
          for (int vec = 0; vec <= 1; vec++) begin
            fl_req first;
            fl_req second;
            if (vec) begin
              first = make_fp_vec(1, OP_FADD, 1'b1, fmt, RM_RNE, line, '1, fp_image(fmt));
              second = make_fp_vec(2, OP_FADD, 1'b1, fmt, RM_RUP, line, '1, fp_image(fmt));
            end else begin
              first = make_fp(1, OP_FADD, 1'b1, fmt, RM_RNE, line, 1, fp_const(fmt, FK_ONE));
              second = make_fp(2, OP_FADD, 1'b1, fmt, RM_RNE, line, 1, fp_const(fmt, FK_ONE));
            end
            void'(submit(first));
            cycles(gap + 1);
            void'(submit(second));
            wait_idle();
          end
      end
      finish_test();
    endtask

    // P4: an FP op and an integer op to another line due in WB in the same cycle
    task test_fp_p4_wb_slots();
      start_test();
      for (int i = 0; i < 6; i++) fill_line(1, line_at(8600 + i), fp_image(FMT_FP32));
      wait_idle();
      for (int round = 0; round < 4; round++)
        for (int gap = 0; gap <= 7; gap++) begin
          line_addr_t x = line_at(8600 + round % 2);
          line_addr_t y = line_at(8602 + round);
          void'(submit(make_fp(1, OP_FADD, 1'b1, FMT_FP32, RM_RNE, x, gap, 64'h3F80_0000)));
          cycles(gap + 1);
          void'(submit(make_scalar(2, OP_ADD, 1'b1, SZ_8, {y, 6'(8 * (gap % 8))}, 128'h1)));
          wait_idle();
        end

      // Mixed streams on six lines with a three-cycle offset
      for (int i = 0; i < 200; i++) begin
        void'(submit(make_fp(1, OP_FADD, i % 2, FMT_FP32, RM_RNE, line_at(8600 + i % 3), i % 16,
                             64'h3F80_0000)));
        cycles(i % 2 == 0 ? 3 : 0);
        void'(submit(make_scalar(2, OP_XOR, 1'b1, SZ_4, {line_at(8603 + i % 3), 6'(4 * (i % 16))},
                                 128'(i))));
      end
      finish_test();
    endtask

    // Ops of one ordered stream that reached a line must be answered in stream order.
    // Refusals made at ingress may leave at any point.
    task expect_stream_order(fl_req set[$], string what);
      int last = -1;
      foreach (set[i]) begin
        if (!set[i].done || set[i].rsp.epoch == '0) continue;
        if (last >= 0 && set[i].t_done < set[last].t_done)
          env.error($sformatf("%s: ordered request %0d (%s) answered before request %0d (%s)", what,
                              i, set[i].flit.opcode.name(), last, set[last].flit.opcode.name()));
        last = i;
      end
    endtask

    // P5: an ordered integer op behind an ordered FP op to another line
    task test_fp_p5_ordered();
      line_addr_t x = line_at(8700);
      line_addr_t y = line_at(8701);
      start_test();
      fill_line(1, x, fp_image(FMT_FP64));
      fill_line(1, y, '0);
      wait_idle();
      for (int gap = 0; gap <= 7; gap++)
        for (int fetch = 0; fetch <= 1; fetch++) begin
          fl_req set[$];
          set.push_back(submit(make_fp(1, OP_FADD, fetch, FMT_FP64, RM_RNE, x, gap, 64'h3FF0_0000_0000_0000, 1'b1)));
          cycles(gap);
          set.push_back(submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {y, 6'(8 * gap)}, 128'h1, '0, 1'b1)));
          wait_idle();
          expect_stream_order(set, $sformatf("gap %0d", gap));
        end
      finish_test();
    endtask

    // Ordered FP add to A, ordered integer add to B, and an ordered op behind them
    task test_fp_r23_ordered_fp_then_int();
      line_addr_t a = line_at(8800);
      line_addr_t b = line_at(8801);
      line_addr_t c = line_at(8802);
      start_test();
      fill_line(1, a, fp_image(FMT_FP32));
      fill_line(1, b, '0);
      fill_line(1, c, '0);
      wait_idle();
      for (int trial = 0; trial < 24; trial++) begin
        fl_req set[$];
        int unsigned gap = trial % 4;
        set.push_back(submit(make_fp(1, OP_FADD, 1'(trial % 2), FMT_FP32, RM_RNE, a, trial % 16,
                                     64'h3F80_0000, 1'b1)));
        cycles(gap);
        set.push_back(submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {b, 6'd0}, 128'h1, '0, 1'b1)));
        cycles(gap);
        unique case ((trial / 4) % 3)
          0: set.push_back(submit(make_scalar(1, OP_ADD, 1'b1, SZ_8, {c, 6'd8}, 128'h1, '0, 1'b1)));
          1: set.push_back(submit(make_req(1, OP_READ, 1'b1, SZ_64, {a, 6'd0}, 1'b1)));
          default: set.push_back(submit(make_fp(1, OP_FMAX, 1'b1, FMT_FP32, RM_RNE, c, 4,
                                                64'h3F80_0000, 1'b1)));
        endcase

        // An unordered integer op from another requester on B in the middle
        if (trial >= 12) void'(submit(make_scalar(2, OP_XOR, 1'b1, SZ_8, {b, 6'd0}, 128'h2)));
        wait_idle();
        expect_stream_order(set, $sformatf("trial %0d", trial));
      end
      finish_test();
    endtask

    // DR-17: integer fetches to one line while FP ops issue every cycle to other lines
    task test_fp_dr17_int_beside_fp();
      line_addr_t hot = line_at(8900);
      longint worst = 0;
      longint total = 0;
      longint stream_start;
      int unsigned samples = 0;
      int unsigned passed = 0;
      int unsigned acquired = 0;
      real fp_rate;
      real bound;
      fl_req stream[$];
      fl_req probes[$];
      start_test();
      void'(submit(make_scalar(9, OP_ADD, 1'b0, SZ_8, {hot, 6'd0}, 128'h1)));
      for (int i = 0; i < 8; i++) fill_line(1, line_at(8910 + i), fp_image(FMT_FP32));
      wait_idle();
      for (int rid = 1; rid <= 4; rid++) env.requester(rid).window = 8;
      stream_start = env.now;
      for (int i = 0; i < 3000; i++)
        stream.push_back(submit(make_fp(1 + i % 4, OP_FADD, 1'(i % 3 == 0), FMT_FP32, RM_RNE,
                                        line_at(8910 + i % 8), i % 16, 64'h3F80_0000)));
      cycles(100);
      while (!stream[$].done && env.now < max_cycles - 50000) begin
        fl_req probe = submit(make_scalar(9, OP_ADD, 1'b1, SZ_8, {hot, 6'd8}, 128'h1));
        wait_done(probe, 5000);
        if (probe.done) begin
          longint latency = probe.t_done - probe.t_sent;
          if (latency > worst) worst = latency;
          total += latency;
          samples++;
          probes.push_back(probe);
        end
        cycles($urandom_range(1, 6));
      end
      wait_idle();

      // An FP op accepted after a probe and answered well before it was issued ahead of it.
      // Eight cycles cover the difference in depth and the data beat.
      // When the line slots cannot hold the hot line beside the eight FP lines, a probe whose
      // line was granted after it was sent waited for an acquire, and it is not counted.
      foreach (probes[p]) begin
        longint key = fl_ref_model::epoch_key(probes[p].era, probes[p].rsp.epoch);
        if (NUM_SLOT < 9 && env.model.epochs.exists(key) &&
            env.model.epochs[key].t_grant > probes[p].t_sent) begin
          acquired++;
          continue;
        end
        foreach (stream[i])
          if (stream[i].port_seq > probes[p].port_seq && stream[i].t_done + 8 < probes[p].t_done) begin
            passed++;
            break;
          end
      end

      // With oldest-first issue a probe waits for the FP ops already in trackers, up to 32 of
      // them at the rate the stream runs. A starved probe waits for the whole stream.
      fp_rate = real'(stream.size()) / real'(stream[$].t_done - stream_start);
      bound = 32.0 / fp_rate + 20.0;
      $display("fl_tb: %0d integer fetches beside %0.2f FP ops per cycle, mean %0.1f, worst %0d cycles, bound %0.0f, %0d passed over, %0d waited for an acquire",
               samples, fp_rate, samples ? real'(total) / real'(samples) : 0.0, worst, bound,
               passed, acquired);
      if (samples < 50) env.error($sformatf("only %0d integer fetches met the FP stream", samples));
      if (real'(worst) > bound)
        env.error($sformatf("an integer fetch waited %0d cycles beside FP traffic", worst));
      if (passed != 0)
        env.error($sformatf("%0d integer fetches were passed over by younger FP ops", passed));
      finish_test();
    endtask

    // Buffer-hit FP fetch latency from the request flit to the last data beat, scalar and
    // lane-wise. A lane-wise fetch has two operand beats and two data beats.
    task test_fp_target_latency();
      line_addr_t line = line_at(9000);
      longint worst_of[2] = '{0, 0};
      start_test();
      fill_line(1, line, fp_image(FMT_FP32));
      wait_idle();
      for (int k = 0; k < 40; k++) begin
        fp_fmt_e fmt = fp_fmt_e'(k % 4);
        fl_req r;
        cycles(10);
        if (k % 8 < 4) r = make_fp(1, FP_OPS[k % 5], 1'b1, fmt, RM_RNE, line, k % 4, fp_random(fmt));
        else r = make_fp_vec(1, FP_OPS[k % 5], 1'b1, fmt, RM_RNE, line, '1, fp_image(fmt));
        void'(submit(r));
        wait_idle();
        if (r.done && r.rsp.status == ST_OK && r.t_done - r.t_sent > worst_of[r.flit.vec])
          worst_of[r.flit.vec] = r.t_done - r.t_sent;
        if (!r.done || r.rsp.status != ST_OK)
          env.error($sformatf("latency probe %s did not complete", fl_ref_model::req_name(r)));
      end
      target("fp_fetch_latency", real'(worst_of[0]), 12.0, 1'b1);
      target("fp_vec_fetch_latency", real'(worst_of[1]), 12.0, 1'b1);
      finish_test();
    endtask

    // FP and integer ops on shared lines and bytes
    task random_mixed_traffic(int unsigned count, int unsigned requesters, int unsigned lines,
                              int unsigned line_base, int unsigned ordered_pct,
                              int unsigned fp_pct, int unsigned bad_pct);
      for (int i = 0; i < count; i++) begin
        int unsigned rid = 1 + $urandom_range(0, requesters - 1);
        line_addr_t line = line_at(line_base + $urandom_range(0, lines - 1));
        bit ordered = $urandom_range(0, 99) < ordered_pct;
        fl_req r;
        if ($urandom_range(0, 99) < bad_pct) make_bad(rid, line, r);
        else if ($urandom_range(0, 99) < fp_pct) r = random_fp_op(rid, line, ordered);
        else r = random_int_op(rid, line, ordered, 20, 10);
        void'(submit(r));
      end
    endtask

    task finish_random(int unsigned requesters);
      int unsigned rids[$];
      wait_idle();
      for (int rid = 1; rid <= requesters; rid++) rids.push_back(rid);
      check_sticky(rids);
      finish_test();
    endtask

    task test_fp_rand_mix();
      int unsigned requesters = $urandom_range(2, 8);
      start_test();
      set_ftz(4'($urandom_range(0, 15)));
      random_mixed_traffic(3000, requesters, $urandom_range(4, 48), 9100, $urandom_range(0, 50),
                           50, 3);
      random_knobs();
      env.core_rate_permille = $urandom_range(10, 60);
      finish_random(requesters);
    endtask

    task test_fp_rand_hot();
      start_test();
      set_ftz(4'($urandom_range(0, 15)));
      random_mixed_traffic(4000, 6, 2, 9200, 30, 50, 2);
      random_knobs();
      env.rsp_credit_pct = 100;
      env.dato_credit_pct = 100;
      env.core_rate_permille = $urandom_range(0, 8);
      finish_random(6);
    endtask

    task test_fp_rand_backpressure();
      start_test();
      random_mixed_traffic(1500, 4, 16, 9300, 30, 60, 3);
      random_knobs();
      env.rsp_credit_pct = $urandom_range(2, 10);
      env.dato_credit_pct = $urandom_range(2, 10);
      env.home_c_ready_pct = $urandom_range(10, 40);
      env.core_rate_permille = $urandom_range(20, 80);
      wait_idle(350000);
      finish_random(4);
    endtask

    // Accumulate mode, which needs FEATURES bit 1

    function fl_req make_acc(int unsigned rid, fp_fmt_e fmt, round_mode_e rm, line_addr_t line,
                             int unsigned element, logic [63:0] value);
      fl_req r = make_fp(rid, OP_FADD, 1'b0, fmt, rm, line, element, value);
      r.flit.acc = 1'b1;
      return r;
    endfunction

    function fl_req make_acc_vec(int unsigned rid, fp_fmt_e fmt, round_mode_e rm, line_addr_t line,
                                 byte_mask_t mask, line_data_t operand);
      fl_req r = make_fp_vec(rid, OP_FADD, 1'b0, fmt, rm, line, mask, operand);
      r.flit.acc = 1'b1;
      return r;
    endfunction

    task require_accumulate();
      if (!features[1]) env.error("accumulate mode is missing from this build");
    endtask

    // The example of the specification: four adds of 2^-30 to 1.0, one per partial
    task test_acc_example();
      line_addr_t line = line_at(9400);
      start_test();
      require_accumulate();
      for (int rm = 0; rm <= 4; rm++) begin
        fl_req drain;
        fl_req read;
        logic [31:0] want = rm == RM_RUP ? 32'h3F80_0001 : 32'h3F80_0000;
        void'(submit(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {line, 6'd8}, 128'h3F80_0000)));
        for (int i = 0; i < 4; i++)
          void'(submit(make_acc(1 + i % 2, FMT_FP32, round_mode_e'(rm), line, 2, 64'h3080_0000)));
        drain = submit(make_req(1, OP_DRAIN, 1'b0, SZ_4, {line, 6'd0}));
        read = submit(make_req(1, OP_READ, 1'b1, SZ_4, {line, 6'd8}));
        wait_idle();
        if (read.rsp_data[0][31:0] !== want)
          env.error($sformatf("rm %0d: accumulated 0x%08h, expected 0x%08h", rm,
                              read.rsp_data[0][31:0], want));
        if (drain.rsp.flags !== FL_NX)
          env.error($sformatf("rm %0d: DRAIN flags 0x%02h, expected inexact", rm, drain.rsp.flags));
      end

      // Four direct adds give 1 + 2^-21 under RUP
      begin
        fl_req read;
        void'(submit(make_scalar(1, OP_SWAP, 1'b0, SZ_4, {line, 6'd8}, 128'h3F80_0000)));
        for (int i = 0; i < 4; i++)
          void'(submit(make_fp(1, OP_FADD, 1'b0, FMT_FP32, RM_RUP, line, 2, 64'h3080_0000)));
        read = submit(make_req(1, OP_READ, 1'b1, SZ_4, {line, 6'd8}));
        wait_idle();
        if (read.rsp_data[0][31:0] !== 32'h3F80_0004)
          env.error($sformatf("direct adds gave 0x%08h, expected 0x3F80_0004",
                              read.rsp_data[0][31:0]));
      end
      finish_test();
    endtask

    // DR-4: bytes outside every mask keep their bits, and an exact zero sum stays +0
    task test_acc_dr04_foreign_bytes();
      line_addr_t line = line_at(9410);
      start_test();
      require_accumulate();
      for (int rm = 0; rm <= 4; rm++) begin
        line_data_t image = fp_image(FMT_FP32);
        fl_req read;
        image[32*2+:32] = 32'hFFFF_FFFF;
        image[32*9+:32] = 32'h0000_0000;
        fill_line(1, line, image);
        for (int i = 0; i < 6; i++)
          void'(submit(make_acc_vec(1 + i % 3, FMT_FP32, round_mode_e'(rm), line,
                                    64'hFFFF_FFFF_FFFF_F0FF, fp_image(FMT_FP32))));
        void'(submit(make_acc(2, FMT_FP32, round_mode_e'(rm), line, 9, 64'h4000_0000)));
        void'(submit(make_acc(3, FMT_FP32, round_mode_e'(rm), line, 9, 64'hC000_0000)));
        void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0})));
        read = submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
        wait_idle();
        if (read.rsp_data[0][32*2+:32] !== 32'hFFFF_FFFF)
          env.error($sformatf("rm %0d: word outside every mask reads 0x%08h", rm,
                              read.rsp_data[0][32*2+:32]));
      end
      finish_test();
    endtask

    task test_acc_dr04_signed_zero();
      line_addr_t line = line_at(9420);
      start_test();
      require_accumulate();
      for (int f = 1; f < 4; f++) begin
        fp_fmt_e fmt = fp_fmt_e'(f);
        for (int rm = 0; rm <= 4; rm++) begin
          fl_req read;
          logic [63:0] x = fp_const(fmt, FK_ONE);
          fill_line(1, line, '0);
          wait_idle();
          void'(submit(make_acc(1, fmt, round_mode_e'(rm), line, 1, x)));
          void'(submit(make_acc(2, fmt, round_mode_e'(rm), line, 1, x ^ fp_sign(fmt))));

          // Requesters 1 and 2 have no order between them, so the DRAIN waits for both adds
          wait_idle();
          void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0})));
          read = submit(make_req(1, OP_READ, 1'b1, fp_size(fmt), {line, 6'(1 << fp_size(fmt))}));
          wait_idle();

          // P0 + P1 is x + -x in RNE, and the empty P2 and P3 must not bring in a -0
          if ((read.rsp_data[0][63:0] & fp_keep(fmt)) !== fp_const(fmt, FK_ZERO))
            env.error($sformatf("%s rm %0d: x + -x accumulated to 0x%0h, expected +0", fmt.name(),
                                rm, read.rsp_data[0][63:0] & fp_keep(fmt)));
        end
      end
      finish_test();
    endtask

    // DR-5: more accumulate lines than slots, so slot evictions drain lines mid-stream
    task test_acc_dr05_slot_rotation();
      start_test();
      require_accumulate();
      for (int i = 0; i < 12; i++) fill_line(1, line_at(9500 + i), fp_image(FMT_BF16));
      wait_idle();
      for (int i = 0; i < 1200; i++) begin
        line_addr_t line = line_at(9500 + i % 12);
        if (i % 40 == 39) void'(submit(make_req(1 + i % 4, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
        else if ($urandom_range(0, 3) == 0)
          void'(submit(make_acc_vec(1 + i % 4, FMT_BF16, RM_RNE, line,
                                    random_element_mask(SZ_2), fp_image(FMT_BF16))));
        else
          void'(submit(make_acc(1 + i % 4, FMT_BF16, RM_RNE, line, $urandom_range(0, 31),
                                fp_random(FMT_BF16))));
      end
      wait_idle();
      check_sticky('{1, 2, 3, 4});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after the rotation");
      finish_test();
    endtask

    // Everything that ends accumulate mode, with the drain indices checked by the replay
    task test_acc_mode_changes();
      line_addr_t line = line_at(9600);
      logic [31:0] value;
      start_test();
      require_accumulate();
      fill_line(1, line, fp_image(FMT_FP16));
      wait_idle();
      for (int round = 0; round < 8; round++) begin
        for (int i = 0; i < 5; i++)
          void'(submit(make_acc(1, FMT_FP16, RM_RNE, line, i, fp_random(FMT_FP16))));
        unique case (round)
          0: void'(submit(make_scalar(2, OP_ADD, 1'b1, SZ_4, {line, 6'd32}, 128'h1)));
          1: void'(submit(make_acc(2, FMT_BF16, RM_RNE, line, 7, 64'h3F80)));
          2: void'(submit(make_acc(2, FMT_FP16, RM_RUP, line, 7, 64'h3C00)));
          3: void'(submit(make_req(2, OP_READ, 1'b1, SZ_8, {line, 6'd0})));
          4: void'(submit(make_fp(2, OP_FMIN, 1'b1, FMT_FP16, RM_RNE, line, 3, 64'hBC00)));
          5: void'(submit(make_req(2, OP_DRAIN, 1'b0, SZ_1, {line, 6'd0})));
          6: begin
            wait_idle();
            recall_line(line);
          end
          default: void'(submit(make_req(2, OP_DRAIN, 1'b0, SZ_1, {line, 6'd0})));
        endcase
        wait_idle();
      end

      // DRAIN of a line in normal mode, and FTZ written between opening and the drain
      void'(submit(make_req(2, OP_DRAIN, 1'b0, SZ_1, {line, 6'd0})));
      set_ftz(4'b0100);
      void'(submit(make_acc(1, FMT_FP16, RM_RNE, line, 0, 64'h0001)));
      set_ftz(4'b0000);
      void'(submit(make_acc(1, FMT_FP16, RM_RNE, line, 1, 64'h0001)));
      void'(submit(make_req(2, OP_DRAIN, 1'b0, SZ_1, {line, 6'd0})));

      // A refused first add leaves the line in normal mode
      env.force_poison[line_at(9601)] = 8'h01;
      void'(submit(make_acc(3, FMT_FP32, RM_RNE, line_at(9601), 0, 64'h3F80_0000)));
      void'(submit(make_scalar(3, OP_ADD, 1'b1, SZ_8, {line_at(9601), 6'd8}, 128'h1)));
      wait_idle();
      read_reg(REG_DRAIN_FLAGS, value);
      if (value !== env.model.reg_expected(REG_DRAIN_FLAGS))
        env.error($sformatf("DRAIN_FLAGS 0x%02h, model 0x%02h", value,
                            env.model.reg_expected(REG_DRAIN_FLAGS)));
      write_reg(REG_DRAIN_FLAGS, 32'h1F);
      read_reg(REG_DRAIN_FLAGS, value);
      if (value !== 32'h0) env.error($sformatf("DRAIN_FLAGS 0x%02h after clearing", value));
      finish_test();
    endtask

    // Hot FP32 accumulate line at one add per cycle, and integer fetches beside it (DR-17)
    task test_acc_target_hot_line();
      line_addr_t line = line_at(9700);
      line_addr_t other = line_at(9701);
      longint start;
      longint worst = 0;
      real rate;
      fl_req last;
      start_test();
      require_accumulate();
      fill_line(1, line, fp_image(FMT_FP32));
      void'(submit(make_scalar(5, OP_ADD, 1'b0, SZ_8, {other, 6'd0}, 128'h1)));
      wait_idle();
      for (int rid = 1; rid <= 4; rid++) env.requester(rid).window = 64;

      // Scalar FP32 adds alone, as the target is stated
      start = env.now;
      for (int i = 0; i < 2000; i++)
        last = submit(make_acc(1 + i % 4, FMT_FP32, RM_RNE, line, i % 16, fp_random(FMT_FP32)));
      wait_done(last, 50000);
      rate = 2000.0 / real'(last.t_done - start);
      target("hot_line_acc_fp32_rate", rate, 0.9, 1'b0);
      wait_idle();

      // Lane-wise adds for comparison, 32 bytes in one pass and 64 bytes in two. Each carries
      // two operand beats, so DAT in alone holds them to 0.5 per cycle.
      for (int half = 0; half < 2; half++) begin
        start = env.now;
        for (int i = 0; i < 1000; i++)
          last = submit(make_acc_vec(1 + i % 4, FMT_FP32, RM_RNE, line,
                                     half ? '1 : 64'h0000_0000_FFFF_FFFF, fp_image(FMT_FP32)));
        wait_done(last, 50000);
        rate = 1000.0 / real'(last.t_done - start);
        $display("fl_tb: lane-wise %0d-byte FP32 accumulate rate %0.3f requests, %0.2f adds per cycle",
                 half ? 64 : 32, rate, rate * (half ? 16.0 : 8.0));

        // No target covers lane-wise adds, so the 64-byte rate is only reported beside the
        // scalar one
        if (half) $display("TARGET hot_line_acc_fp32_vec64_rate %0.3f %0.3f INFO", rate, 0.9);
        wait_idle();
      end

      // The same stream with an integer fetch to another line every few cycles
      start = env.now;
      for (int i = 0; i < 2000; i++)
        last = submit(make_acc(1 + i % 4, FMT_FP32, RM_RNE, line, i % 16, fp_random(FMT_FP32)));
      while (!last.done && env.now < max_cycles - 50000) begin
        fl_req probe = submit(make_scalar(5, OP_ADD, 1'b1, SZ_8, {other, 6'd8}, 128'h1));
        wait_done(probe, 5000);
        if (probe.done && probe.t_done - probe.t_sent > worst) worst = probe.t_done - probe.t_sent;
        cycles(8);
      end
      wait_idle();
      rate = 2000.0 / real'(last.t_done - start);
      $display("fl_tb: accumulate FP32 rate beside integer fetches %0.3f per cycle", rate);
      $display("fl_tb: worst integer fetch beside the accumulate line %0d cycles", worst);
      if (worst > 40) env.error($sformatf("an integer fetch waited %0d cycles beside accumulate adds", worst));
      finish_test();
    endtask

    // Recall of a hot accumulate line at every offset from its last add's header
    task test_acc_recall_sweep();
      line_addr_t line = line_at(9800);
      int unsigned split = 0;
      int unsigned whole = 0;
      int unsigned recalls = env.cnt_recall;
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int rid = 1; rid <= 4; rid++) env.requester(rid).window = 64;
      for (int round = 0; round < 2; round++)
        for (int offset = -10; offset <= 12; offset++) begin
          fl_req run[$];
          longint t;
          round_mode_e rm = round == 0 ? RM_RNE : RM_RUP;
          if (!env.owned_lines.exists(line)) begin
            fill_line(1, line, fp_image(FMT_FP32));
            wait_idle();
          end

          // Opening accumulate mode takes far longer than an add, so one add opens the line
          // before the run and the run's adds then issue back to back
          void'(submit(make_acc(1, FMT_FP32, rm, line, 7, fp_random(FMT_FP32))));
          wait_idle();

          // Round 0 chains every add on one element, round 1 spreads them over three
          for (int i = 0; i < 16; i++)
            run.push_back(submit(make_acc(1 + i % 4, FMT_FP32, rm, line, round == 0 ? 5 : i % 3,
                                          fp_random(FMT_FP32))));
          if (offset < 0) begin
            wait_sent(run[run.size() - 1 + offset], t);
          end else begin
            wait_sent(run[run.size() - 1], t);
            wait_until(t + offset);
          end
          recall_line(line);
          wait_idle();
          wait_home_quiet();
          if (run[0].rsp.epoch != run[run.size() - 1].rsp.epoch) split++;
          else whole++;
        end
      recalls = env.cnt_recall - recalls;
      $display("fl_tb: %0d recalls, %0d split a run, worst recall %0d cycles", recalls, split,
               env.recall_worst);
      if (recalls < 46) env.error($sformatf("only %0d of 46 recalls reached the unit", recalls));
      if (split == 0 || whole == 0)
        env.error($sformatf("cover: %0d runs split by the recall, %0d whole", split, whole));
      finish_test();
    endtask

    // DR-18: eight accumulate lines recalled in eight consecutive cycles
    task test_acc_recall_eight();
      longint worst = 0;
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      for (int round = 0; round < 6; round++) begin
        fp_fmt_e fmt = fp_fmt_e'(1 + round % 3);
        int unsigned bytes = 1 << fp_size(fmt);
        int unsigned last_element = LINE_BYTES / bytes - 1;
        for (int y = 0; y < 8; y++) fill_line(1 + y, line_at(9850 + y), fp_image(fmt));
        wait_idle();

        // Lane-wise adds fill all four partials in both halves, and scalar adds touch the
        // first and last elements. Odd rounds recall while the adds are still arriving.
        for (int i = 0; i < 8; i++)
          for (int y = 0; y < 8; y++) begin
            line_addr_t line = line_at(9850 + y);
            if (i % 2 == 0)
              void'(submit(make_acc_vec(1 + y, fmt, round_mode_e'(round % 5), line, '1,
                                        fp_image(fmt))));
            else
              void'(submit(make_acc(1 + y, fmt, round_mode_e'(round % 5), line,
                                    i % 4 == 1 ? 0 : last_element, fp_random(fmt))));
          end
        if (round % 2 == 0) wait_idle();
        else cycles(4);
        env.recall_worst = 0;
        for (int y = 0; y < 8; y++) begin
          env.recall_request[line_at(9850 + y)] = 1'b1;
          cycles(1);
        end
        wait_idle();
        wait_home_quiet();
        $display("fl_tb: round %0d %s, worst recall %0d cycles", round, fmt.name(),
                 env.recall_worst);
        if (env.recall_worst > worst) worst = env.recall_worst;
      end
      $display("fl_tb: worst recall of eight accumulate lines %0d cycles, bound %0d", worst,
               RECALL_BOUND);
      if (worst > longint'(RECALL_BOUND))
        env.error($sformatf("worst recall %0d cycles exceeds %0d", worst, RECALL_BOUND));
      finish_test();
    endtask

    // BF16 reductions through accumulate mode and through direct adds. Terms come from a
    // xorshift generator per reduction, which the accuracy script mirrors to rebuild them.
    static function int unsigned xorshift(inout int unsigned state);
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    static function int unsigned reduction_seed(int unsigned seed, int unsigned index);
      int unsigned s = seed * 32'h9E37_79B1 + index * 32'h85EB_CA6B + 32'd1;
      return s == 0 ? 32'd1 : s;
    endfunction

    // Normal magnitudes in [2^-7, 2), all positive or of random sign
    static function logic [15:0] bf16_term(inout int unsigned state, input bit mixed);
      int unsigned r = xorshift(state);
      logic [7:0] exponent = 8'(127 - (r >> 7) % 8);
      return {mixed & r[10], exponent, r[6:0]};
    endfunction

    task test_acc_bf16_accuracy();
      int unsigned reductions = 256;
      int unsigned seed = 1;
      string out_path = "";
      int fd;
      int unsigned count[];
      bit mixed[];
      int unsigned state[];
      int unsigned by_count[int][$];
      int unsigned order[$];
      int unsigned written = 0;
      void'($value$plusargs("reductions=%d", reductions));
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("accuracy_out=%s", out_path));
      start_test();
      require_accumulate();
      if (out_path == "") env.error("no +accuracy_out file given");
      fd = out_path == "" ? 0 : $fopen(out_path, "w");
      if (out_path != "" && fd == 0) env.error($sformatf("cannot open %s", out_path));
      env.home_latency_min = 20;
      env.home_latency_max = 40;

      // Lengths first, then reductions of similar length share a line
      count = new[reductions];
      mixed = new[reductions];
      state = new[reductions];
      for (int i = 0; i < reductions; i++) begin
        state[i] = reduction_seed(seed, i);
        count[i] = 64 + xorshift(state[i]) % 4033;
        mixed[i] = xorshift(state[i]) & 1;
        by_count[count[i]].push_back(i);
      end
      foreach (by_count[c]) foreach (by_count[c][k]) order.push_back(by_count[c][k]);

      // Each batch runs up to eight lines in accumulate mode, which fit the slots, and as
      // many lines of direct adds with the same terms
      for (int first = 0; first < reductions; first += ACC_BATCH * BF16_LANES) begin
        int unsigned lanes_of[ACC_BATCH];
        int unsigned longest = 0;
        fl_req acc_read[ACC_BATCH];
        fl_req direct_read[ACC_BATCH];
        for (int g = 0; g < ACC_BATCH; g++) begin
          lanes_of[g] = 0;
          for (int l = 0; l < BF16_LANES; l++) begin
            int unsigned slot = first + g * BF16_LANES + l;
            if (slot >= reductions) break;
            lanes_of[g]++;
            if (count[order[slot]] > longest) longest = count[order[slot]];
          end
          if (lanes_of[g] == 0) continue;
          fill_line(1 + g, line_at(9900 + g), '0);
          fill_line(9 + g, line_at(9920 + g), '0);
        end
        wait_idle();

        for (int k = 0; k < longest; k++) begin
          for (int g = 0; g < ACC_BATCH; g++) begin
            line_data_t operand = '0;
            byte_mask_t mask = '0;
            for (int l = 0; l < lanes_of[g]; l++) begin
              int unsigned index = order[first + g * BF16_LANES + l];
              if (k >= count[index]) continue;
              operand[16*l+:16] = bf16_term(state[index], mixed[index]);
              mask[2*l+:2] = 2'b11;
            end
            if (mask == '0) continue;
            void'(submit(make_acc_vec(1 + g, FMT_BF16, RM_RNE, line_at(9900 + g), mask,
                                      operand)));
            void'(submit(make_fp_vec(9 + g, OP_FADD, 1'b0, FMT_BF16, RM_RNE, line_at(9920 + g),
                                     mask, operand)));
          end
          while (env.busy() > 1024) cycles(1);
        end
        for (int g = 0; g < ACC_BATCH; g++) begin
          if (lanes_of[g] == 0) continue;
          void'(submit(make_req(1 + g, OP_DRAIN, 1'b0, SZ_64, {line_at(9900 + g), 6'd0})));
          acc_read[g] = submit(make_req(1 + g, OP_READ, 1'b1, SZ_64, {line_at(9900 + g), 6'd0}));
          direct_read[g] = submit(make_req(9 + g, OP_READ, 1'b1, SZ_64,
                                           {line_at(9920 + g), 6'd0}));
        end
        wait_idle(2000000);

        // One row per reduction: index, seed, terms, sign mix, direct and accumulated sums
        for (int g = 0; g < ACC_BATCH; g++)
          for (int l = 0; l < lanes_of[g]; l++) begin
            int unsigned index = order[first + g * BF16_LANES + l];
            line_data_t acc_line = {acc_read[g].rsp_data[1], acc_read[g].rsp_data[0]};
            line_data_t direct_line = {direct_read[g].rsp_data[1], direct_read[g].rsp_data[0]};
            if (!acc_read[g].done || !direct_read[g].done) continue;
            if (fd != 0)
              $fdisplay(fd, "%0d %08h %0d %0d %04h %04h", index, reduction_seed(seed, index),
                        count[index], mixed[index], direct_line[16*l+:16], acc_line[16*l+:16]);
            written++;
          end
      end
      if (fd != 0) $fclose(fd);
      $display("fl_tb: %0d of %0d BF16 reductions written to %s", written, reductions, out_path);
      if (written != reductions)
        env.error($sformatf("only %0d of %0d reductions finished", written, reductions));
      finish_test();
    endtask

    // Accumulate-mode checks of commit indices and counters

    // Indices left for drains between two answered ops of one epoch, or -1 if they are not
    // comparable
    function int drains_between(fl_req first, fl_req second);
      if (!first.done || !second.done || first.rsp.epoch == '0 ||
          first.rsp.epoch != second.rsp.epoch)
        return -1;
      return int'(16'(second.rsp.cidx - first.rsp.cidx)) - 1;
    endfunction

    function void expect_drains(fl_req first, fl_req second, int want, string what);
      int seen = drains_between(first, second);
      if (seen != want)
        env.error($sformatf("%s: %0d drain indices between %s (%0d, %0d) and %s (%0d, %0d), expected %0d",
                            what, seen, first.flit.opcode.name(), first.rsp.epoch,
                            first.rsp.cidx, second.flit.opcode.name(), second.rsp.epoch,
                            second.rsp.cidx, want));
    endfunction

    task read_count(logic [11:0] addr, output int unsigned count);
      logic [31:0] value;
      read_reg(addr, value);
      count = value;
    endtask

    task expect_count_step(logic [11:0] addr, int unsigned start_count, int unsigned step,
                           string what);
      int unsigned now;
      read_count(addr, now);
      if (now - start_count != step)
        env.error($sformatf("%s: counter 0x%03h rose by %0d, expected %0d", what, addr,
                            now - start_count, step));
    endtask

    task expect_drain_flags(fp_flags_t want, string what);
      logic [31:0] value;
      read_reg(REG_DRAIN_FLAGS, value);
      if (value !== env.model.reg_expected(REG_DRAIN_FLAGS))
        env.error($sformatf("%s: DRAIN_FLAGS 0x%02h, model 0x%02h", what, value,
                            env.model.reg_expected(REG_DRAIN_FLAGS)));
      if (value !== {27'd0, want})
        env.error($sformatf("%s: DRAIN_FLAGS 0x%02h, expected 0x%02h", what, value, want));
    endtask

    // Recalls every owned line, so that every drain shows as a gap in the commit indices
    task recall_every_line();
      recall_all_lines("recall of every line", 1'b1);
      cycles(20);
    endtask

    task expect_sticky(int unsigned rid, fp_flags_t want, string what);
      logic [31:0] value;
      write_reg(REG_STICKY_SEL, rid);
      read_reg(REG_STICKY, value);
      if (value !== {27'd0, want})
        env.error($sformatf("%s: STICKY of rid %0d reads 0x%02h, expected 0x%02h", what, rid,
                            value, want));
    endtask

    function void expect_element(fl_req read, int unsigned element, fp_fmt_e fmt,
                                 logic [63:0] want, string what);
      int unsigned bytes = 1 << fp_size(fmt);
      line_data_t got = {read.rsp_data[1], read.rsp_data[0]};
      logic [63:0] value = 64'(fl_ref_model::get_bytes(got, element * bytes, bytes));
      if (!read.done || read.rsp.beats == 0) begin
        env.error($sformatf("%s: no data for element %0d", what, element));
        return;
      end
      if (value !== want)
        env.error($sformatf("%s: element %0d reads 0x%0h, expected 0x%0h", what, element, value,
                            want));
    endfunction

    function void expect_flags(fl_req r, fp_flags_t want, string what);
      if (!r.done) return;
      if (r.rsp.flags !== want)
        env.error($sformatf("%s: %s flags 0x%02h, expected 0x%02h", what, r.flit.opcode.name(),
                            r.rsp.flags, want));
    endfunction

    // Every row of the table of what ends accumulate mode, with the drain indices counted
    task test_acc_end_events();
      line_addr_t line = line_at(10000);
      start_test();
      require_accumulate();
      fill_line(1, line, fp_image(FMT_FP16));
      wait_idle();
      for (int row = 0; row < 12; row++) begin
        fl_req last;
        fl_req op;
        fl_req next;
        int unsigned drains;
        int before_op = 1;
        int before_next = 0;
        int unsigned step = 1;
        string what = $sformatf("row %0d", row);

        read_count(REG_CNT_DRAIN, drains);

        // One requester, so the adds and the ops behind them arrive in this order
        for (int i = 0; i < 5; i++)
          last = submit(make_acc(1, FMT_FP16, RM_RNE, line, i, fp_random(FMT_FP16)));
        unique case (row)
          0: begin
            op = submit(make_acc(1, FMT_FP16, RM_RNE, line, 6, fp_random(FMT_FP16)));
            before_op = 0;
            before_next = 1;
          end
          1: begin
            op = submit(make_req(1, OP_READ, 1'b1, SZ_8, {line, 6'd0}));
            before_op = 0;
            before_next = 1;
          end
          2: begin
            op = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
            before_op = 0;
          end
          3: begin
            op = submit(make_acc(1, FMT_BF16, RM_RNE, line, 7, fp_random(FMT_BF16)));
            before_next = 1;
            step = 2;
          end
          4: begin
            op = submit(make_acc(1, FMT_FP16, RM_RUP, line, 7, fp_random(FMT_FP16)));
            before_next = 1;
            step = 2;
          end
          5: op = submit(make_scalar(1, OP_ADD, 1'b1, SZ_4, {line, 6'd32}, 128'h1));
          6: op = submit(make_fp(1, OP_FMIN, 1'b1, FMT_FP16, RM_RNE, line, 3, fp_random(FMT_FP16)));
          7: op = submit(make_scalar(1, OP_CAS, 1'b1, SZ_8, {line, 6'd48}, 128'h1234_5678_9ABC_DEF1,
                                     128'h1));
          8: op = submit(make_vec(1, OP_SWAP, 1'b0, SZ_2, line, 64'hFF00_0000_0000_0000, '0));
          9: begin
            op = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
            before_op = 0;
          end
          10: begin
            wait_idle();
            recall_line(line);
            wait_home_quiet();
          end
          default: begin
            // Forty other lines push the accumulate line out of the buffer
            wait_idle();
            for (int i = 0; i < 40; i++)
              void'(submit(make_scalar(2 + i % 4, OP_ADD, 1'b0, SZ_8, {line_at(10010 + i), 6'd0},
                                       128'h1)));
            wait_idle();
            wait_home_quiet();
          end
        endcase
        if (row == 9) next = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
        else next = submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line, 6'd40}, 128'h1));
        wait_idle();

        if (row < 10) begin
          expect_drains(last, op, before_op, what);
          expect_drains(op, next, before_next, what);
        end else if (!next.done || next.rsp.epoch == last.rsp.epoch || next.rsp.cidx != '0) begin
          env.error($sformatf("%s: op after the release at (%0d, %0d), last add at (%0d, %0d)",
                              what, next.rsp.epoch, next.rsp.cidx, last.rsp.epoch,
                              last.rsp.cidx));
        end
        if (row == 7) expect_status(op, ST_CAS_FAIL);
        if (row == 9) expect_flags(next, FL_NONE, "DRAIN of a line in normal mode");
        expect_count_step(REG_CNT_DRAIN, drains, step, what);
      end
      finish_test();
    endtask

    // A ninth accumulate line drains the least recently used one, which stays owned
    task test_acc_nine_lines();
      fl_req opened[9];
      fl_req probe[9];
      fl_req again[9];
      int unsigned drains;
      start_test();
      require_accumulate();
      for (int i = 0; i < 9; i++) fill_line(1, line_at(10100 + i), fp_image(FMT_FP32));
      wait_idle();

      // Open lines 0 to 7 in turn, then use 1 to 7 again, so line 0 is the oldest
      for (int i = 0; i < 8; i++) begin
        opened[i] = submit(make_acc(1, FMT_FP32, RM_RNE, line_at(10100 + i), 0,
                                    fp_random(FMT_FP32)));
        wait_idle();
      end
      for (int i = 1; i < 8; i++) begin
        opened[i] = submit(make_acc(1, FMT_FP32, RM_RNE, line_at(10100 + i), 1,
                                    fp_random(FMT_FP32)));
        wait_idle();
      end
      read_count(REG_CNT_DRAIN, drains);
      opened[8] = submit(make_acc(1, FMT_FP32, RM_RNE, line_at(10108), 0, fp_random(FMT_FP32)));
      wait_idle();

      // READ probes leave accumulate mode alone
      for (int i = 0; i < 9; i++) begin
        probe[i] = submit(make_req(1, OP_READ, 1'b1, SZ_64, {line_at(10100 + i), 6'd0}));
        wait_idle();
      end
      for (int i = 0; i < 9; i++)
        expect_drains(opened[i], probe[i], i == 0 ? 1 : 0, $sformatf("line %0d after the ninth opened", i));
      expect_count_step(REG_CNT_DRAIN, drains, 1, "ninth line");
      foreach (probe[i])
        if (!env.owned_lines.exists(line_at(10100 + i)))
          env.error($sformatf("line %0d was released", i));

      // Line 0 opens again and line 1 is now the oldest
      read_count(REG_CNT_DRAIN, drains);
      again[0] = submit(make_acc(1, FMT_FP32, RM_RNE, line_at(10100), 2, fp_random(FMT_FP32)));
      wait_idle();
      for (int i = 1; i < 9; i++) begin
        again[i] = submit(make_req(1, OP_READ, 1'b1, SZ_4, {line_at(10100 + i), 6'd0}));
        wait_idle();
      end
      expect_drains(probe[0], again[0], 0, "line 0 opening again");
      for (int i = 1; i < 9; i++)
        expect_drains(probe[i], again[i], i == 1 ? 1 : 0, $sformatf("line %0d after line 0 opened again", i));
      expect_count_step(REG_CNT_DRAIN, drains, 1, "line 0 opening again");

      // Nine lines in rotation, so nearly every add drains another line
      for (int i = 0; i < 900; i++) begin
        line_addr_t line = line_at(10100 + i % 9);
        if (i % 50 == 49) void'(submit(make_req(1 + i % 4, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
        else if (i % 7 == 3)
          void'(submit(make_acc_vec(1 + i % 4, FMT_FP32, RM_RNE, line, random_element_mask(SZ_4),
                                    fp_image(FMT_FP32))));
        else
          void'(submit(make_acc(1 + i % 4, FMT_FP32, RM_RNE, line, $urandom_range(0, 15),
                                fp_random(FMT_FP32))));
      end
      wait_idle();
      for (int i = 0; i < 9; i++)
        void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line_at(10100 + i), 6'd0})));
      wait_idle();
      check_sticky('{1, 2, 3, 4});
      expect_drain_flags(env.model.drain_flags_expected(), "after the rotation");
      finish_test();
    endtask

    // Flush-to-zero at widening and at the final rounding, latched when the line opens
    task test_acc_ftz();
      start_test();
      require_accumulate();
      for (int f = 1; f < 4; f++) begin
        fp_fmt_e fmt = fp_fmt_e'(f);
        int unsigned bytes = 1 << fp_size(fmt);
        logic [3:0] bit_of_fmt = 4'b0001 << f;
        logic [63:0] tiny = fp_const(fmt, FK_MIN_SUB);
        logic [63:0] normal = fp_const(fmt, FK_MIN_NORM);
        logic [63:0] half_normal = normal >> 1;
        logic [63:0] normal_and_half = normal | half_normal;

        // Mode 0 flushes throughout and mode 1 never. Modes 2 and 3 write FTZ between
        // opening and the drain, which must not matter.
        for (int mode = 0; mode < 4; mode++) begin
          bit at_open = mode inside {0, 3};
          line_addr_t line = line_at(10200 + 4 * f + mode);
          line_data_t image = '0;
          fl_req drain;
          fl_req read;
          string what = $sformatf("%s FTZ mode %0d", fmt.name(), mode);
          image = fl_ref_model::put_bytes(image, 0, bytes, 128'(tiny));
          image = fl_ref_model::put_bytes(image, bytes, bytes, 128'(normal));
          image = fl_ref_model::put_bytes(image, 2 * bytes, bytes, 128'(normal_and_half));
          set_ftz(at_open ? bit_of_fmt : 4'b0000);
          fill_line(1, line, image);
          wait_idle();

          // A subnormal line value, a subnormal operand and a tiny exact sum
          void'(submit(make_acc(1, fmt, RM_RNE, line, 0, normal)));
          if (mode >= 2) set_ftz(at_open ? 4'b0000 : bit_of_fmt);
          void'(submit(make_acc(1, fmt, RM_RNE, line, 1, tiny)));
          void'(submit(make_acc(1, fmt, RM_RNE, line, 2, normal | fp_sign(fmt))));
          drain = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
          read = submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
          wait_idle();
          expect_element(read, 0, fmt, at_open ? normal : normal | 64'd1, what);
          expect_element(read, 1, fmt, at_open ? normal : normal | 64'd1, what);
          expect_element(read, 2, fmt, at_open ? 64'd0 : half_normal, what);
          expect_element(read, 3, fmt, 64'd0, what);
          expect_flags(drain, at_open ? FL_UF | FL_NX : FL_NONE, what);
        end
      end
      set_ftz(4'b0000);
      check_sticky('{1});
      expect_sticky(1, FL_NONE, "exact partial adds");
      finish_test();
    endtask

    // Flags of partial adds, of READ and DRAIN combines, and of drains without a response
    task test_acc_flags();
      line_addr_t line = line_at(10300);
      line_addr_t wide = line_at(10301);
      line_addr_t narrow = line_at(10302);
      logic [63:0] one = fp_const(FMT_FP32, FK_ONE);
      logic [63:0] tiny_term = 64'h2180_0000;
      line_data_t image = '0;
      fl_req reads[2];
      fl_req op;
      fl_req drain;
      start_test();
      require_accumulate();
      write_reg(REG_DRAIN_FLAGS, 32'h1F);
      image[32*0+:32] = one;
      image[32*1+:32] = fp_const(FMT_FP32, FK_INF);
      image[32*2+:32] = one;
      image[32*9+:32] = 32'h1234_5678;
      fill_line(1, line, image);
      wait_idle();

      // Adds 0 to 4 in partials 0 to 3 and 0 again. 1 + 2^-60 is inexact in FP64, an empty
      // partial takes a signaling NaN without a flag, and inf + -inf is invalid.
      void'(submit(make_acc(2, FMT_FP32, RM_RNE, line, 0, tiny_term)));
      wait_idle();
      void'(submit(make_acc(3, FMT_FP32, RM_RNE, line, 2, fp_const(FMT_FP32, FK_SNAN))));
      wait_idle();
      void'(submit(make_acc(4, FMT_FP32, RM_RNE, line, 3, one)));
      wait_idle();
      void'(submit(make_acc(4, FMT_FP32, RM_RNE, line, 3, tiny_term)));
      wait_idle();
      void'(submit(make_acc(3, FMT_FP32, RM_RNE, line, 1, fp_const(FMT_FP32, FK_INF, 1'b1))));
      wait_idle();
      expect_sticky(2, FL_NX, "inexact partial add");
      expect_sticky(3, FL_NV, "invalid partial add");
      expect_sticky(4, FL_NONE, "exact partial adds");
      check_sticky('{2, 3, 4});

      // A READ of one untouched word returns the flags of the whole combine, twice
      for (int i = 0; i < 2; i++) begin
        reads[i] = submit(make_req(5, OP_READ, 1'b1, SZ_4, {line, 6'd36}));
        wait_idle();
        expect_flags(reads[i], FL_NV | FL_NX, "READ snapshot");
        expect_element(reads[i], 0, FMT_FP32, 64'h1234_5678, "READ of an untouched word");
      end
      expect_drains(reads[0], reads[1], 0, "second READ");
      expect_drain_flags(FL_NONE, "after READ snapshots");

      // A recall drains without a response
      recall_line(line);
      wait_home_quiet();
      expect_drain_flags(FL_NV | FL_NX, "after the recall");
      write_reg(REG_DRAIN_FLAGS, 32'h01);
      expect_drain_flags(FL_NV, "after clearing inexact");
      write_reg(REG_DRAIN_FLAGS, 32'h1F);
      expect_drain_flags(FL_NONE, "after clearing all");

      // An integer op drains without a response, a DRAIN answers with the flags
      for (int k = 0; k < 2; k++) begin
        void'(submit(make_acc(2, FMT_FP32, RM_RNE, line, 0, tiny_term)));
        void'(submit(make_acc(2, FMT_FP32, RM_RNE, line, 0, tiny_term)));
        if (k == 0) op = submit(make_scalar(2, OP_ADD, 1'b1, SZ_4, {line, 6'd60}, 128'h1));
        else drain = submit(make_req(2, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
        wait_idle();
        expect_drain_flags(k == 0 ? FL_NX : FL_NONE, k == 0 ? "after an integer op" : "after DRAIN");
        write_reg(REG_DRAIN_FLAGS, 32'h1F);
      end
      expect_flags(op, FL_NONE, "integer op on an accumulate line");
      expect_flags(drain, FL_NX, "DRAIN");

      // FP32 partials overflow on BF16 maxima, and FP16 maxima overflow in the final rounding
      fill_line(1, wide, '0);
      fill_line(1, narrow, '0);
      wait_idle();
      void'(submit(make_scalar(6, OP_SWAP, 1'b0, SZ_2, {wide, 6'd0}, 128'h7F7F)));
      void'(submit(make_acc(6, FMT_BF16, RM_RNE, wide, 0, 64'h7F7F)));
      void'(submit(make_scalar(7, OP_SWAP, 1'b0, SZ_2, {narrow, 6'd0}, 128'h7BFF)));
      void'(submit(make_acc(7, FMT_FP16, RM_RNE, narrow, 0, 64'h7BFF)));
      wait_idle();
      expect_sticky(6, FL_OF | FL_NX, "BF16 partial overflow");
      expect_sticky(7, FL_NONE, "FP16 partial add");
      drain = submit(make_req(6, OP_DRAIN, 1'b0, SZ_64, {wide, 6'd0}));
      op = submit(make_req(7, OP_DRAIN, 1'b0, SZ_64, {narrow, 6'd0}));
      reads[0] = submit(make_req(6, OP_READ, 1'b1, SZ_2, {wide, 6'd0}));
      reads[1] = submit(make_req(7, OP_READ, 1'b1, SZ_2, {narrow, 6'd0}));
      wait_idle();
      expect_flags(drain, FL_NONE, "DRAIN of an infinite partial");
      expect_flags(op, FL_OF | FL_NX, "DRAIN overflowing FP16");
      expect_element(reads[0], 0, FMT_BF16, 64'h7F80, "BF16 overflow");
      expect_element(reads[1], 0, FMT_FP16, 64'h7C00, "FP16 overflow");
      check_sticky('{2, 3, 4, 5, 6, 7});
      finish_test();
    endtask

    // Poison on an accumulate line. Refused adds keep their index and leave n alone. Under
    // RUP the final element 0 shows which partial each later add used.
    task test_acc_poison();
      line_addr_t line = line_at(10400);
      logic [63:0] one = fp_const(FMT_FP32, FK_ONE);
      logic [63:0] tiny_term = 64'h2180_0000;
      byte_mask_t clean = 64'h00FF_FFFF_FFFF_FFFF;
      line_data_t image = '0;
      line_data_t operand = '0;
      fl_req refused[$];
      fl_req lane_wise;
      fl_req read;
      fl_req op;
      fl_req drain;
      fl_req after;
      start_test();
      require_accumulate();
      env.force_poison[line] = 8'h80;
      for (int e = 0; e < 14; e++) image[32*e+:32] = one;
      void'(submit(make_vec(1, OP_SWAP, 1'b0, SZ_4, line, clean, image)));
      wait_idle();
      write_reg(REG_DRAIN_FLAGS, 32'h1F);

      // n = 0 opens the line with an exact add to element 0
      void'(submit(make_acc(1, FMT_FP32, RM_RUP, line, 0, 64'h0)));
      refused.push_back(submit(make_acc_vec(1, FMT_FP32, RM_RUP, line, '1, fp_image(FMT_FP32))));
      refused.push_back(submit(make_acc(1, FMT_FP32, RM_RUP, line, 15, one)));

      // n = 1 spans both halves, so its wide partial takes two passes
      operand[31:0] = tiny_term;
      lane_wise = submit(make_acc_vec(1, FMT_FP32, RM_RUP, line, clean, operand));
      void'(submit(make_acc(1, FMT_FP32, RM_RUP, line, 3, one)));
      void'(submit(make_acc(1, FMT_FP32, RM_RUP, line, 3, one)));
      void'(submit(make_acc_vec(1, FMT_FP32, RM_RUP, line, clean, '0)));
      void'(submit(make_acc(1, FMT_FP32, RM_RUP, line, 2, tiny_term)));

      // A READ over the poisoned chunk combines a snapshot that no response carries
      read = submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
      wait_idle();
      foreach (refused[i]) begin
        expect_status(refused[i], ST_ERR_POISON);
        expect_flags(refused[i], FL_NONE, "refused add");
      end
      expect_drains(refused[1], lane_wise, 0, "add after refused adds");
      expect_status(read, ST_ERR_POISON);
      expect_drain_flags(FL_NX, "after a poisoned READ");
      expect_sticky(1, FL_NONE, "exact partial adds around poison");

      // An integer op on the poisoned chunk still drains first
      op = submit(make_scalar(1, OP_ADD, 1'b0, SZ_4, {line, 6'd56}, 128'h1));
      drain = submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
      after = submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0}));
      wait_idle();
      expect_status(op, ST_ERR_POISON);
      expect_drains(read, op, 1, "integer op on the poisoned chunk");
      expect_drains(op, drain, 0, "DRAIN after the drain");
      expect_flags(drain, FL_NONE, "DRAIN of a line in normal mode");
      expect_drain_flags(FL_NX, "after the drain");

      // P0 + P1 rounds 1 + 2^-60 to 1 in both elements, so nothing is left for RUP
      expect_element(after, 0, FMT_FP32, one, "element 0, one add after two refused");
      expect_element(after, 2, FMT_FP32, one, "element 2, one add after a two-pass add");
      check_sticky('{1});
      finish_test();
    endtask

    // DRAIN and READ meeting a fetch-form op of their line in the pipeline or in egress
    task test_acc_fetch_in_flight();
      line_addr_t line = line_at(10500);
      line_addr_t other = line_at(10501);
      start_test();
      require_accumulate();
      fill_line(1, line, fp_image(FMT_FP32));
      wait_idle();
      for (int kind = 0; kind < 6; kind++)
        for (int gap = 0; gap <= 7; gap++) begin
          fl_req last;
          fl_req fetch_op;
          fl_req probe;
          bit probe_first = kind >= 3;
          string what = $sformatf("kind %0d gap %0d", kind, gap);
          for (int i = 0; i < 4; i++)
            last = submit(make_acc(1, FMT_FP32, RM_RNE, line, i, fp_random(FMT_FP32)));
          wait_idle();
          unique case (kind % 3)
            0: fetch_op = make_scalar(2, OP_ADD, 1'b1, SZ_8, {line, 6'd40}, 128'h1);
            1: fetch_op = make_fp(2, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 5, fp_random(FMT_FP32));
            default: fetch_op = make_fp_vec(2, OP_FMAX, 1'b1, FMT_FP32, RM_RNE, line,
                                            64'hFFFF_FFFF_0000_0000, fp_image(FMT_FP32));
          endcase
          probe = make_req(2, kind % 2 ? OP_READ : OP_DRAIN, 1'b1, SZ_64, {line, 6'd0});
          if (probe_first) begin
            void'(submit(probe));
            cycles(gap);
            void'(submit(fetch_op));
          end else begin
            void'(submit(fetch_op));
            cycles(gap);
            void'(submit(probe));
          end
          wait_idle();
          if (probe_first) begin
            expect_drains(last, probe, 0, what);
            expect_drains(probe, fetch_op, probe.flit.opcode == OP_READ ? 1 : 0, what);
          end else begin
            expect_drains(last, fetch_op, 1, what);
            expect_drains(fetch_op, probe, 0, what);
            expect_flags(probe, FL_NONE, {what, ", line already drained"});
          end
        end

      // Responses held by egress while the line is recalled. The burst to another line uses
      // up the RSP credits the unit holds.
      for (int offset = 0; offset <= 12; offset += 3)
        for (int kind = 0; kind < 2; kind++) begin
          fl_req probe;
          if (!env.owned_lines.exists(line)) begin
            fill_line(1, line, fp_image(FMT_FP32));
            wait_idle();
          end
          env.rsp_credit_pct = 0;
          env.dato_credit_pct = 0;
          for (int i = 0; i < 72; i++)
            void'(submit(make_scalar(3, OP_ADD, 1'b0, SZ_8, {other, 6'd0}, 128'h1)));
          cycles(300);
          for (int i = 0; i < 4; i++)
            void'(submit(make_acc(1, FMT_FP32, RM_RDN, line, 8 + i, fp_random(FMT_FP32))));
          probe = submit(make_req(1, kind ? OP_READ : OP_DRAIN, 1'b1, SZ_64, {line, 6'd0}));
          void'(submit(make_fp(1, OP_FADD, 1'b1, FMT_FP32, RM_RNE, line, 12, fp_random(FMT_FP32))));
          cycles(40 + offset);
          recall_line(line);
          cycles(60);
          env.rsp_credit_pct = 100;
          env.dato_credit_pct = 100;
          wait_idle();
          wait_home_quiet();
        end
      finish_test();
    endtask

    // An accumulate line opening in the cycles around a recall or eviction of another line
    task test_acc_open_beside_release();
      line_addr_t opening = line_at(10600);
      line_addr_t leaving = line_at(10601);
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int round = 0; round < 2; round++)
        for (int offset = -6; offset <= 10; offset++) begin
          fl_req first;
          longint t;
          fill_line(1, opening, fp_image(FMT_FP16));
          fill_line(2, leaving, fp_image(FMT_FP16));
          wait_idle();

          // Round 1 recalls a line that is accumulating itself, with adds still arriving
          if (round == 1) begin
            void'(submit(make_acc(2, FMT_FP16, RM_RNE, leaving, 0, fp_random(FMT_FP16))));
            wait_idle();
            for (int i = 0; i < 6; i++)
              void'(submit(make_acc(2, FMT_FP16, RM_RNE, leaving, i, fp_random(FMT_FP16))));
          end
          if (offset < 0) begin
            env.recall_request[leaving] = 1'b1;
            cycles(-offset);
          end
          first = submit(make_acc(1, FMT_FP16, RM_RTZ, opening, 1, fp_random(FMT_FP16)));
          for (int i = 0; i < 3; i++)
            void'(submit(make_acc(1, FMT_FP16, RM_RTZ, opening, 2 + i, fp_random(FMT_FP16))));
          if (offset >= 0) begin
            wait_sent(first, t);
            wait_until(t + offset);
            env.recall_request[leaving] = 1'b1;
          end
          void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {opening, 6'd0})));
          wait_idle();
          cycles(2);
          wait_home_quiet();
        end

      // Forty lines through the 32-line buffer, one in five or one in four accumulating, so
      // evictions drain accumulate lines while others open
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < 40; i++) begin
          line_addr_t line = line_at(10610 + i);
          if (i % (round < 2 ? 5 : 4) == 0)
            void'(submit(make_acc(1 + i % 4, FMT_BF16, RM_RNE, line, $urandom_range(0, 31),
                                  fp_random(FMT_BF16))));
          else void'(submit(make_scalar(1 + i % 4, OP_ADD, 1'b0, SZ_8, {line, 6'd8}, 128'h1)));
        end
        cycles(20);
      end
      wait_idle();
      finish_test();
    endtask

    // Normal values of random sign in [0.125, 2), and one in four far smaller so that partial
    // sums round in the wide format
    function logic [63:0] acc_term(fp_fmt_e fmt);
      int unsigned m = man_bits(fmt);
      int unsigned small_drop = fmt == FMT_FP32 ? 35 : (fmt == FMT_FP16 ? 14 : 20);
      int unsigned drop = $urandom_range(0, 3) == 0 ? small_drop : $urandom_range(0, 3);
      logic [63:0] fraction = {$urandom(), $urandom()} & ((64'd1 << m) - 64'd1);
      logic [63:0] exponent = 64'((1 << (exp_bits(fmt) - 1)) - 1 - drop);
      logic [63:0] sign = $urandom_range(0, 1) ? fp_sign(fmt) : '0;
      return ((exponent << m) | fraction | sign) & fp_keep(fmt);
    endfunction

    // DR-16: a DRAIN, READ, other op or one more add arriving 0 to 7 cycles after the last of
    // a run of adds to one element, with the run ending in each of the four partials
    task test_acc_dr16_drain_gaps();
      line_addr_t line = line_at(10900);
      int unsigned seen_gap[int];
      start_test();
      require_accumulate();
      for (int kind = 0; kind < 6; kind++)
        for (int run = 13; run <= 16; run++)
          for (int gap = 0; gap <= 7; gap++) begin
            fp_fmt_e fmt = fp_fmt_e'(1 + (run + kind) % 3);
            fp_fmt_e other = fp_fmt_e'(1 + (run + kind + 1) % 3);
            round_mode_e rm = round_mode_e'((gap + kind) % 5);
            line_data_t image = '0;
            int unsigned bytes = 1 << fp_size(fmt);
            fl_req adds[$];
            fl_req last;
            fl_req probe;
            fl_req close;
            longint t = 0;
            string what = $sformatf("kind %0d run %0d gap %0d %s rm %0d", kind, run, gap,
                                    fmt.name(), rm);
            for (int e = 0; e < LINE_BYTES / bytes; e++)
              image = fl_ref_model::put_bytes(image, e * bytes, bytes, 128'(acc_term(fmt)));
            fill_line(1, line, image);
            wait_idle();

            // The opening add is slow, so it goes first and the run follows back to back
            void'(submit(make_acc(1, fmt, rm, line, 3, acc_term(fmt))));
            wait_idle();
            for (int i = 0; i < run; i++)
              adds.push_back(submit(make_acc(1 + i % 4, fmt, rm, line, 3, acc_term(fmt))));
            foreach (adds[i]) begin
              longint sent;
              wait_sent(adds[i], sent);
              if (sent > t) t = sent;
            end
            wait_until(t + gap);

            unique case (kind)
              0: probe = submit(make_req(5, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
              1: probe = submit(make_req(5, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
              2: probe = submit(make_scalar(5, OP_ADD, 1'b1, SZ_8, {line, 6'd8}, 128'h1));
              3: probe = submit(make_fp(5, OP_FADD, 1'b1, fmt, rm, line, 3, acc_term(fmt)));
              4: probe = submit(make_acc(5, other, rm, line, 3, acc_term(other)));
              default: probe = submit(make_acc(5, fmt, rm, line, 3, acc_term(fmt)));
            endcase
            close = submit(make_req(5, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
            wait_idle();

            // Four requesters feed the run, so the last add to commit need not be the last one
            // submitted
            last = adds[0];
            foreach (adds[i]) if (adds[i].rsp.cidx > last.rsp.cidx) last = adds[i];
            if (probe.sent) seen_gap[int'(probe.t_sent - t)]++;
            expect_drains(last, probe, kind inside {0, 1, 5} ? 0 : 1, what);
            expect_drains(probe, close, 0, what);
          end
      for (int gap = 1; gap <= 6; gap++)
        if (!seen_gap.exists(gap))
          env.error($sformatf("cover: no probe header arrived %0d cycles after the last add", gap));
      check_sticky('{1, 2, 3, 4, 5});
      finish_test();
    endtask

    // Random accumulate traffic beside direct FP and integer ops, under recalls and backpressure

    function fl_req random_acc_op(int unsigned rid, line_addr_t line, fp_fmt_e fmt,
                                  round_mode_e rm, bit ordered);
      int unsigned pick = $urandom_range(0, 99);
      fl_req r;
      if ($urandom_range(0, 99) < 6) begin
        fmt = fp_fmt_e'($urandom_range(1, 3));
        rm = round_mode_e'($urandom_range(0, 4));
      end
      if (pick < 65) begin
        r = make_acc(rid, fmt, rm, line, $urandom_range(0, LINE_BYTES / (1 << fp_size(fmt)) - 1),
                     fp_random(fmt));
      end else if (pick < 85) begin
        r = make_acc_vec(rid, fmt, rm, line, $urandom_range(0, 3) == 0 ? '1 :
                         random_element_mask(fp_size(fmt)), fp_image(fmt));
      end else if (pick < 94) begin
        size_e size = size_e'($urandom_range(0, 6));
        int unsigned bytes = 1 << size;
        r = make_req(rid, OP_READ, 1'b1, size, {line, 6'(($urandom_range(0, 63) / bytes) * bytes)});
      end else begin
        r = make_req(rid, OP_DRAIN, 1'b0, size_e'($urandom_range(0, 6)),
                     {line, 6'($urandom_range(0, 63))});
      end
      r.flit.ordered = ordered;
      return r;
    endfunction

    task test_acc_rand_mix();
      int unsigned requesters = $urandom_range(3, 8);
      int unsigned lines = $urandom_range(3, 20);
      fp_fmt_e line_fmt[];
      round_mode_e line_rm[];
      start_test();
      set_ftz(4'($urandom_range(0, 15)));
      line_fmt = new[lines];
      line_rm = new[lines];
      foreach (line_fmt[i]) begin
        line_fmt[i] = fp_fmt_e'($urandom_range(1, 3));
        line_rm[i] = round_mode_e'($urandom_range(0, 4));
      end
      for (int i = 0; i < 3000; i++) begin
        int unsigned rid = 1 + $urandom_range(0, requesters - 1);
        int unsigned pick = $urandom_range(0, 99);
        int unsigned index = $urandom_range(0, lines - 1);
        line_addr_t line = line_at(10700 + index);
        bit ordered = $urandom_range(0, 99) < 20;
        fl_req r;
        if (pick < 50) r = random_acc_op(rid, line, line_fmt[index], line_rm[index], ordered);
        else if (pick < 70) r = random_fp_op(rid, line, ordered);
        else if (pick < 98) r = random_int_op(rid, line, ordered, 20, 10);
        else make_bad(rid, line, r);
        void'(submit(r));
      end
      random_knobs();
      env.core_rate_permille = $urandom_range(10, 50);
      if ($urandom_range(0, 1)) begin
        env.rsp_credit_pct = $urandom_range(3, 15);
        env.dato_credit_pct = $urandom_range(3, 15);
      end
      $display("fl_tb: %0d requesters, %0d lines, RSP credits %0d%%, core %0d/1000", requesters,
               lines, env.rsp_credit_pct, env.core_rate_permille);
      wait_idle(400000);

      // We recall every line before comparing DRAIN_FLAGS, because a slot eviction after the
      // last op of a line leaves a drain that no response has revealed yet
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after random traffic");
      finish_random(requesters);
    endtask

    // More than 2^16 commits in one epoch, with accumulate drains across the wrap of cidx.
    // Variant I refuses the accumulate adds and DRAIN and still crosses the wrap.
    task test_acc_cidx_wrap();
      line_addr_t line = line_at(10800);
      fl_req first;
      fl_req adds[$];
      fl_req read;
      fl_req op;
      fl_req drain;
      fl_req tail;
      start_test();
      first = submit(make_vec(1, OP_SWAP, 1'b0, SZ_4, line, '1, '0));
      for (int rid = 1; rid <= 4; rid++) env.requester(rid).window = 64;
      for (int i = 0; i < 65525; i++)
        void'(submit(make_scalar(1 + i % 4, OP_ADD, 1'b0, SZ_8, {line, 6'(8 * (i % 4))}, 128'h1)));
      wait_idle(300000);

      // Sixteen accumulate adds take indices 65526 to 65541, all from one requester
      for (int i = 0; i < 16; i++)
        adds.push_back(submit(make_acc(5, FMT_FP32, RM_RNE, line, 8 + i % 8, fp_random(FMT_FP32))));
      read = submit(make_req(5, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
      op = submit(make_scalar(5, OP_ADD, 1'b1, SZ_8, {line, 6'd0}, 128'h1));
      for (int i = 0; i < 4; i++)
        void'(submit(make_acc(5, FMT_FP32, RM_RUP, line, 9, fp_random(FMT_FP32))));
      drain = submit(make_req(5, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0}));
      for (int i = 0; i < 40; i++)
        tail = submit(make_scalar(5, OP_ADD, 1'b0, SZ_8, {line, 6'd16}, 128'h1));
      wait_idle();
      if (first.rsp.epoch == '0 || tail.rsp.epoch != first.rsp.epoch || tail.rsp.cidx > 16'd100)
        env.error($sformatf("cover: first op at (%0d, %0d), last at (%0d, %0d), no wrap in one epoch",
                            first.rsp.epoch, first.rsp.cidx, tail.rsp.epoch, tail.rsp.cidx));
      if (has_fp) begin
        expect_drains(adds[$], read, 0, "READ across the wrap");
        expect_drains(read, op, 1, "integer op across the wrap");
        expect_drains(drain, tail, 39, "integer adds after the DRAIN");
      end else begin
        expect_drains(first, read, 65525, "READ after refused accumulate adds");
        expect_drains(read, op, 0, "integer op after READ");
        expect_drains(op, tail, 39, "integer adds across the wrap");
      end
      finish_test();
    endtask

    // P10: an add reaches RD in the cycle the add four ahead of it writes their partial. Runs
    // of nine adds have one header held back by 0 to 3 cycles, so the pairs of one partial
    // that straddle the gap arrive 4 to 7 cycles apart.

    // Small integers are exact in every storage format, so a lost add shows in the sum
    function logic [63:0] fp_from_int(fp_fmt_e fmt, int unsigned value);
      int unsigned m = man_bits(fmt);
      int unsigned top = 0;
      if (value == 0) return '0;
      for (int b = 0; b < 32; b++) if (value[b]) top = b;
      return (64'((1 << (exp_bits(fmt) - 1)) - 1 + top) << m) |
             ((64'(value) << m >> top) & ((64'd1 << m) - 64'd1));
    endfunction

    task test_acc_p10_landed_partial();
      line_addr_t line = line_at(11000);
      int unsigned spacing[int];
      start_test();
      require_accumulate();
      env.requester(1).window = 64;
      for (int round = 0; round < 3; round++)
        for (int f = 1; f <= 3; f++)
          for (int position = 1; position <= 8; position++)
            for (int bubble = 0; bubble <= 3; bubble++) begin
              fp_fmt_e fmt = fp_fmt_e'(f);
              round_mode_e rm = round_mode_e'((position + bubble + round) % 5);
              int unsigned sums[3] = '{0, 0, 0};
              string what = $sformatf("round %0d %s gap before add %0d of %0d cycles", round,
                                      fmt.name(), position, bubble);
              fl_req adds[$];
              fl_req read;
              fill_line(1, line, '0);
              wait_idle();

              // The opening add is slow, so it goes first on an element of its own
              void'(submit(make_acc(1, fmt, rm, line, 3, fp_const(fmt, FK_ONE))));
              wait_idle();

              // Round 0 spreads the adds over three elements, round 1 chains them on one, and
              // round 2 uses values that round in the wide format
              for (int i = 0; i < 9; i++) begin
                logic [63:0] value;
                int unsigned element = round == 0 ? i % 3 : 0;
                if (round == 2) value = acc_term(fmt);
                else value = fp_from_int(fmt, 1 << (i % 8));
                if (round == 0) sums[element] += 1 << (i % 8);
                if (i == position) cycles(bubble);
                adds.push_back(submit(make_acc(1, fmt, rm, line, element, value)));
                cycles(1);
              end
              read = submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0}));
              void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0})));
              wait_idle();

              for (int i = 0; i + 4 < adds.size(); i++)
                if (adds[i].sent && adds[i+4].sent) spacing[int'(adds[i+4].t_sent - adds[i].t_sent)]++;
              if (round == 0)
                for (int e = 0; e < 3; e++) expect_element(read, e, fmt, fp_from_int(fmt, sums[e]), what);
              if (round == 1) expect_element(read, 0, fmt, fp_from_int(fmt, 256), what);
            end

      foreach (spacing[d]) $display("fl_tb: adds four apart with headers %0d cycles apart: %0d", d,
                                    spacing[d]);
      for (int d = 4; d <= 6; d++)
        if (!spacing.exists(d) || spacing[d] < 20)
          env.error($sformatf("cover: fewer than 20 pairs of one partial with headers %0d cycles apart",
                              d));
      check_sticky('{1});

      // Four requesters and trickling RSP credits, so egress stalls break the runs at
      // random and adds of one partial meet at every spacing
      for (int rid = 1; rid <= 4; rid++) env.requester(rid).window = 64;
      for (int f = 1; f <= 3; f++)
        for (int run = 0; run < 4; run++) begin
          fp_fmt_e fmt = fp_fmt_e'(f);
          round_mode_e rm = round_mode_e'((f + run) % 5);
          int unsigned bytes = 1 << fp_size(fmt);
          void'(submit(make_acc(1, fmt, rm, line, 3, acc_term(fmt))));
          wait_idle();
          env.rsp_credit_pct = $urandom_range(20, 70);
          env.hdr_lag_pct = $urandom_range(0, 30);
          for (int i = 0; i < 60; i++)
            void'(submit(make_acc(1 + i % 4, fmt, rm, line, $urandom_range(0, LINE_BYTES / bytes - 1),
                                  acc_term(fmt))));
          void'(submit(make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0})));
          wait_idle();
          env.rsp_credit_pct = 100;
          env.hdr_lag_pct = 0;
          void'(submit(make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0})));
          wait_idle();
        end
      check_sticky('{1, 2, 3, 4});
      finish_test();
    endtask

    // A recall swept across the issue of FP ops and the integer ops held behind them on
    // other bytes of the line, so RACK_DATA must carry every op that issued
    task test_fp_recall_at_issue();
      line_addr_t line = line_at(11100);
      int unsigned split = 0;
      int unsigned whole = 0;
      start_test();
      env.home_latency_min = 20;
      env.home_latency_max = 20;
      for (int round = 0; round < 3; round++)
        for (int offset = 0; offset < 48; offset += 2) begin
          fp_fmt_e fmt = fp_fmt_e'((offset / 2 + round) % 4);
          fl_req burst[$];
          epoch_t first_epoch;
          bit two_epochs = 1'b0;
          longint start;
          if (!env.owned_lines.exists(line)) begin
            wait_done(submit(make_scalar(1, OP_ADD, 1'b0, SZ_8, {line, 6'd56}, 128'h1)));
            wait_idle();
          end

          // FP ops on bytes 0 to 31, integer ops on bytes 32 to 63, ordered in rounds 1 and 2
          for (int i = 0; i < 9; i++) begin
            int unsigned rid = 1 + (round > 0 ? i % 2 : 0);
            bit ordered = round > 0 && i % 2 == 1;
            if (i % 3 == 2)
              burst.push_back(submit(make_scalar(rid, OP_ADD, 1'b1, SZ_8, {line, 6'(32 + 8 * (i % 4))},
                                                 128'(offset * 16 + i + 1), '0, ordered)));
            else
              burst.push_back(submit(make_fp(rid, OP_FADD, 1'b1, fmt, round_mode_e'(i % 5), line,
                                             i % 4, fp_random(fmt), ordered)));
          end
          // Round 2 lets RSP credits trickle, so issue also waits for egress slots
          if (round == 2) env.rsp_credit_pct = 15;
          wait_sent(burst[0], start);
          wait_until(start + offset);
          recall_line(line);
          wait_idle();
          env.rsp_credit_pct = 100;
          wait_home_quiet();
          first_epoch = burst[0].rsp.epoch;
          foreach (burst[i]) if (burst[i].rsp.epoch != first_epoch) two_epochs = 1'b1;
          if (two_epochs) split++;
          else whole++;
        end

      // FP ops of one line issue four cycles apart, so the burst spans about 35 cycles
      $display("fl_tb: %0d of 72 recalls split a burst, worst recall %0d cycles", split,
               env.recall_worst);
      if (split < 6 || whole < 2)
        env.error($sformatf("cover: %0d recalls landed inside a burst and %0d after it", split,
                            whole));
      finish_test();
    endtask

    // Every change of mode that drains an accumulate line, made while the fabric withholds
    // RSP and DAT out credits. The drain and the ops behind it wait on egress, and in one of
    // the three holds the home recalls the line meanwhile.
    task test_acc_mode_change_held_egress();
      line_addr_t line = line_at(11200);
      line_addr_t other = line_at(11201);
      int unsigned recalled = 0;
      start_test();
      require_accumulate();
      env.home_latency_min = 20;
      env.home_latency_max = 40;
      env.requester(1).window = 96;
      env.requester(3).window = 96;
      wait_done(submit(make_scalar(3, OP_ADD, 1'b0, SZ_8, {other, 6'd0}, 128'h1)));
      for (int kind = 0; kind < 6; kind++)
        for (int hold = 0; hold < 3; hold++) begin
          fp_fmt_e fmt = fp_fmt_e'(1 + (kind + hold) % 3);
          fp_fmt_e next_fmt = fp_fmt_e'(1 + (kind + hold + 1) % 3);
          round_mode_e rm = round_mode_e'((kind + 2 * hold) % 5);
          int unsigned bytes = 1 << fp_size(fmt);
          string what = $sformatf("kind %0d hold %0d %s", kind, hold, fmt.name());
          line_data_t image = '0;
          fl_req adds[$];
          fl_req last;
          fl_req change;
          fl_req after;
          int unsigned epochs_before;
          for (int e = 0; e < LINE_BYTES / bytes; e++)
            image = fl_ref_model::put_bytes(image, e * bytes, bytes, 128'(acc_term(fmt)));
          fill_line(1, line, image);
          wait_idle();
          void'(submit(make_acc(1, fmt, rm, line, 0, acc_term(fmt))));
          wait_idle();
          epochs_before = env.cnt_grant;

          // Use up the output credits the unit holds
          env.rsp_credit_pct = 0;
          env.dato_credit_pct = 0;
          for (int i = 0; i < 72; i++)
            void'(submit(make_scalar(3, OP_ADD, 1'(i % 2), SZ_8, {other, 6'd0}, 128'h1)));
          cycles(300);

          for (int i = 0; i < 6; i++)
            adds.push_back(submit(make_acc(1, fmt, rm, line, 1 + i % 3, acc_term(fmt))));
          unique case (kind)
            0: change = make_scalar(1, OP_ADD, 1'b1, SZ_8, {line, 6'd56}, 128'h1);
            1: change = make_acc(1, next_fmt, rm, line, 2, acc_term(next_fmt));
            2: change = make_acc(1, fmt, round_mode_e'((rm + 1) % 5), line, 2, acc_term(fmt));
            3: change = make_fp(1, OP_FADD, 1'b1, fmt, rm, line, 4, acc_term(fmt));
            4: change = make_req(1, OP_DRAIN, 1'b0, SZ_64, {line, 6'd0});
            default: change = make_req(1, OP_READ, 1'b1, SZ_64, {line, 6'd0});
          endcase
          void'(submit(change));
          after = submit(make_acc(1, fmt, rm, line, 5, acc_term(fmt)));
          void'(submit(make_req(1, OP_READ, 1'b1, SZ_32, {line, 6'd0})));
          cycles(60);

          if (hold == 1) begin
            recall_line(line);
            cycles(100);
          end
          env.rsp_credit_pct = hold == 2 ? 5 : 100;
          env.dato_credit_pct = hold == 2 ? 5 : 100;
          wait_idle();
          wait_home_quiet();
          env.rsp_credit_pct = 100;
          env.dato_credit_pct = 100;

          // Without a recall the whole sequence is one epoch, and the drain indices show
          // where the line was combined
          last = adds[0];
          foreach (adds[i]) if (adds[i].rsp.cidx > last.rsp.cidx) last = adds[i];
          if (env.cnt_grant != epochs_before) begin
            recalled++;
          end else begin
            expect_drains(last, change, kind inside {4, 5} ? 0 : 1, what);
            expect_drains(change, after, kind inside {1, 2} ? 1 : 0, what);
          end
        end
      $display("fl_tb: %0d of 18 sequences crossed a recall", recalled);
      if (recalled < 3) env.error($sformatf("cover: only %0d recalls met a held change of mode",
                                            recalled));
      check_sticky('{1});
      recall_every_line();
      expect_drain_flags(env.model.drain_flags_expected(), "after the held changes of mode");
      finish_test();
    endtask

    virtual task run_test(string name);
      case (name)
        "fp_corner": test_fp_corner();
        "fp_ftz": test_fp_ftz();
        "fp_underflow_modes": test_fp_underflow_modes();
        "fp_ops_sweep": test_fp_ops_sweep();
        "fp_sticky": test_fp_sticky();
        "fp_malformed": test_fp_malformed();
        "fp_poison": test_fp_poison();
        "fp_dr15_gaps": test_fp_dr15_gaps();
        "fp_p3_fp_gap": test_fp_p3_fp_gap();
        "fp_p4_wb_slots": test_fp_p4_wb_slots();
        "fp_p5_ordered": test_fp_p5_ordered();
        "fp_r23_ordered_fp_then_int": test_fp_r23_ordered_fp_then_int();
        "fp_dr17_int_beside_fp": test_fp_dr17_int_beside_fp();
        "fp_target_latency": test_fp_target_latency();
        "fp_rand_mix": test_fp_rand_mix();
        "fp_rand_hot": test_fp_rand_hot();
        "fp_rand_backpressure": test_fp_rand_backpressure();
        "acc_example": test_acc_example();
        "acc_dr04_foreign_bytes": test_acc_dr04_foreign_bytes();
        "acc_dr04_signed_zero": test_acc_dr04_signed_zero();
        "acc_dr05_slot_rotation": test_acc_dr05_slot_rotation();
        "acc_mode_changes": test_acc_mode_changes();
        "acc_target_hot_line": test_acc_target_hot_line();
        "acc_recall_sweep": test_acc_recall_sweep();
        "acc_recall_eight": test_acc_recall_eight();
        "acc_bf16_accuracy": test_acc_bf16_accuracy();
        "acc_end_events": test_acc_end_events();
        "acc_nine_lines": test_acc_nine_lines();
        "acc_ftz": test_acc_ftz();
        "acc_flags": test_acc_flags();
        "acc_poison": test_acc_poison();
        "acc_fetch_in_flight": test_acc_fetch_in_flight();
        "acc_open_beside_release": test_acc_open_beside_release();
        "acc_dr16_drain_gaps": test_acc_dr16_drain_gaps();
        "acc_rand_mix": test_acc_rand_mix();
        "acc_cidx_wrap": test_acc_cidx_wrap();
        "acc_p10_landed_partial": test_acc_p10_landed_partial();
        "fp_recall_at_issue": test_fp_recall_at_issue();
        "acc_mode_change_held_egress": test_acc_mode_change_held_egress();
        default: super.run_test(name);
      endcase
    endtask
  endclass

endpackage
