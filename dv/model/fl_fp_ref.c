/* Bit-exact FP reference: add, min and max, widening and the narrowing add */
#include "fl_fp_ref.h"

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

typedef unsigned __int128 fl_u128;

struct fl_format {
  int exp_bits;
  int frac_bits;
  int width;
};

static const struct fl_format fl_formats[4] = {
  {11, 52, 64},
  {8, 23, 32},
  {5, 10, 16},
  {8, 7, 16},
};

enum fl_class { CLS_ZERO, CLS_FINITE, CLS_INF, CLS_QNAN, CLS_SNAN };

/* A finite value is sig * 2^exp with bit 63 of sig set */
struct fl_value {
  int cls;
  int sign;
  uint64_t sig;
  int exp;
  uint64_t bits;
};

static int fl_bias(int fmt) { return (1 << (fl_formats[fmt].exp_bits - 1)) - 1; }

static uint64_t fl_exp_ones(int fmt) { return (1ull << fl_formats[fmt].exp_bits) - 1; }

static uint64_t fl_sign_bit(int fmt, int sign) {
  return (uint64_t)(sign & 1) << (fl_formats[fmt].width - 1);
}

static uint64_t fl_canonical_nan(int fmt) {
  int frac = fl_formats[fmt].frac_bits;
  return (fl_exp_ones(fmt) << frac) | (1ull << (frac - 1));
}

static uint64_t fl_infinity(int fmt, int sign) {
  return fl_sign_bit(fmt, sign) | (fl_exp_ones(fmt) << fl_formats[fmt].frac_bits);
}

static uint64_t fl_max_finite(int fmt, int sign) {
  return fl_infinity(fmt, sign) - 1;
}

static uint64_t fl_width_mask(int fmt) {
  int width = fl_formats[fmt].width;
  return width == 64 ? ~0ull : (1ull << width) - 1;
}

static int fl_bit_length(fl_u128 x) {
  uint64_t high = (uint64_t)(x >> 64);
  uint64_t low = (uint64_t)x;
  if (high) return 128 - __builtin_clzll(high);
  if (low) return 64 - __builtin_clzll(low);
  return 0;
}

/* Unpack */
static struct fl_value fl_unpack(int fmt, uint64_t bits, int ftz) {
  struct fl_value value;
  int frac_bits = fl_formats[fmt].frac_bits;
  uint64_t frac_mask = (1ull << frac_bits) - 1;
  uint64_t exp_field;
  uint64_t frac;

  bits &= fl_width_mask(fmt);
  exp_field = (bits >> frac_bits) & fl_exp_ones(fmt);
  frac = bits & frac_mask;
  value.sign = (int)(bits >> (fl_formats[fmt].width - 1)) & 1;
  value.sig = 0;
  value.exp = 0;
  value.bits = bits;

  if (exp_field == fl_exp_ones(fmt)) {
    if (frac == 0)
      value.cls = CLS_INF;
    else
      value.cls = ((frac >> (frac_bits - 1)) & 1) ? CLS_QNAN : CLS_SNAN;
    return value;
  }
  if (exp_field == 0 && (frac == 0 || ftz)) {
    value.cls = CLS_ZERO;
    value.bits = fl_sign_bit(fmt, value.sign);
    return value;
  }

  value.cls = CLS_FINITE;
  if (exp_field == 0) {
    value.sig = frac;
    value.exp = 1 - fl_bias(fmt) - frac_bits;
  } else {
    value.sig = frac | (1ull << frac_bits);
    value.exp = (int)exp_field - fl_bias(fmt) - frac_bits;
  }
  {
    int shift = __builtin_clzll(value.sig);
    value.sig <<= shift;
    value.exp -= shift;
  }
  return value;
}

static int fl_is_nan(const struct fl_value *value) {
  return value->cls == CLS_QNAN || value->cls == CLS_SNAN;
}

/*
 * Round mag * 2^exp to a multiple of 2^quantum. Returns the multiple. The
 * caller keeps quantum - exp small enough on the exact side that the result
 * fits.
 */
static fl_u128 fl_round_to(fl_u128 mag, int exp, int quantum, int sign, int rm, int *inexact) {
  int shift = quantum - exp;
  fl_u128 kept;
  fl_u128 rest;
  int versus_half;
  int up = 0;

  if (shift <= 0) {
    *inexact = 0;
    return mag << -shift;
  }
  if (shift > 128) {
    kept = 0;
    rest = mag;
    versus_half = -1;
  } else if (shift == 128) {
    fl_u128 half = (fl_u128)1 << 127;
    kept = 0;
    rest = mag;
    versus_half = rest > half ? 1 : (rest == half ? 0 : -1);
  } else {
    fl_u128 half = (fl_u128)1 << (shift - 1);
    kept = mag >> shift;
    rest = mag & (((fl_u128)1 << shift) - 1);
    versus_half = rest > half ? 1 : (rest == half ? 0 : -1);
  }

  *inexact = rest != 0;
  switch (rm) {
    case FL_RM_RNE: up = versus_half > 0 || (versus_half == 0 && (kept & 1)); break;
    case FL_RM_RTZ: up = 0; break;
    case FL_RM_RDN: up = sign && rest != 0; break;
    case FL_RM_RUP: up = !sign && rest != 0; break;
    default: up = versus_half >= 0; break;
  }
  return kept + (up ? 1 : 0);
}

/* Round a nonzero exact value (-1)^sign * mag * 2^exp into fmt */
static uint64_t fl_round_pack(int fmt, int sign, fl_u128 mag, int exp, int rm, int ftz,
                              int *flags) {
  int frac_bits = fl_formats[fmt].frac_bits;
  int precision = frac_bits + 1;
  int emin = 1 - fl_bias(fmt);
  int top = exp + fl_bit_length(mag) - 1;
  int quantum = top - precision + 1;
  int inexact;
  int tiny = 0;
  fl_u128 kept;
  uint64_t exp_field;
  uint64_t frac;

  if (quantum < emin - frac_bits) quantum = emin - frac_bits;
  kept = fl_round_to(mag, exp, quantum, sign, rm, &inexact);
  if (kept >> precision) {
    kept >>= 1;
    quantum++;
  }

  /* Tininess after rounding, judged with an unbounded exponent */
  if (top < emin) {
    int unbounded_quantum = top - precision + 1;
    int ignored;
    fl_u128 unbounded = fl_round_to(mag, exp, unbounded_quantum, sign, rm, &ignored);
    tiny = fl_bit_length(unbounded) - 1 + unbounded_quantum < emin;
  }

  if (tiny && ftz) {
    *flags |= FL_FLAG_UF | FL_FLAG_NX;
    return fl_sign_bit(fmt, sign);
  }
  if (tiny && inexact) *flags |= FL_FLAG_UF;
  if (inexact) *flags |= FL_FLAG_NX;

  if (kept >> frac_bits) {
    exp_field = (uint64_t)(quantum + frac_bits + fl_bias(fmt));
    frac = (uint64_t)kept & ((1ull << frac_bits) - 1);
  } else {
    exp_field = 0;
    frac = (uint64_t)kept;
  }

  if (exp_field >= fl_exp_ones(fmt)) {
    *flags |= FL_FLAG_OF | FL_FLAG_NX;
    switch (rm) {
      case FL_RM_RTZ: return fl_max_finite(fmt, sign);
      case FL_RM_RDN: return sign ? fl_infinity(fmt, 1) : fl_max_finite(fmt, 0);
      case FL_RM_RUP: return sign ? fl_max_finite(fmt, 1) : fl_infinity(fmt, 0);
      default: return fl_infinity(fmt, sign);
    }
  }
  return fl_sign_bit(fmt, sign) | (exp_field << frac_bits) | frac;
}

/* Exact x + y rounded once into out_fmt */
static uint64_t fl_add_values(int out_fmt, struct fl_value x, struct fl_value y, int rm, int ftz,
                              int *flags) {
  int distance;
  int exp;
  int sign;
  fl_u128 big;
  fl_u128 small;
  fl_u128 mag;

  if (fl_is_nan(&x) || fl_is_nan(&y)) {
    if (x.cls == CLS_SNAN || y.cls == CLS_SNAN) *flags |= FL_FLAG_NV;
    return fl_canonical_nan(out_fmt);
  }
  if (x.cls == CLS_INF && y.cls == CLS_INF && x.sign != y.sign) {
    *flags |= FL_FLAG_NV;
    return fl_canonical_nan(out_fmt);
  }
  if (x.cls == CLS_INF) return fl_infinity(out_fmt, x.sign);
  if (y.cls == CLS_INF) return fl_infinity(out_fmt, y.sign);
  if (x.cls == CLS_ZERO && y.cls == CLS_ZERO)
    return fl_sign_bit(out_fmt, x.sign == y.sign ? x.sign : rm == FL_RM_RDN);
  if (x.cls == CLS_ZERO) return fl_round_pack(out_fmt, y.sign, y.sig, y.exp, rm, ftz, flags);
  if (y.cls == CLS_ZERO) return fl_round_pack(out_fmt, x.sign, x.sig, x.exp, rm, ftz, flags);

  if (x.exp < y.exp) {
    struct fl_value swap = x;
    x = y;
    y = swap;
  }

  /*
   * Past a distance of 62 the smaller value stays below the grid that both
   * the larger value and every rounding boundary sit on, so we replace it by
   * one unit in the last place. Closer values are added exactly.
   */
  distance = x.exp - y.exp;
  if (distance <= 62) {
    big = (fl_u128)x.sig << distance;
    small = y.sig;
    exp = y.exp;
  } else {
    big = (fl_u128)x.sig << 62;
    small = 1;
    exp = x.exp - 62;
  }

  if (x.sign == y.sign) {
    mag = big + small;
    sign = x.sign;
  } else if (big > small) {
    mag = big - small;
    sign = x.sign;
  } else if (small > big) {
    mag = small - big;
    sign = y.sign;
  } else {
    return fl_sign_bit(out_fmt, rm == FL_RM_RDN);
  }
  return fl_round_pack(out_fmt, sign, mag, exp, rm, ftz, flags);
}

/* Rounded conversion of one value into out_fmt */
static uint64_t fl_convert_value(int out_fmt, struct fl_value x, int rm, int ftz, int *flags) {
  switch (x.cls) {
    case CLS_SNAN: *flags |= FL_FLAG_NV; return fl_canonical_nan(out_fmt);
    case CLS_QNAN: return fl_canonical_nan(out_fmt);
    case CLS_INF: return fl_infinity(out_fmt, x.sign);
    case CLS_ZERO: return fl_sign_bit(out_fmt, x.sign);
    default: return fl_round_pack(out_fmt, x.sign, x.sig, x.exp, rm, ftz, flags);
  }
}

/* Order of non-NaN encodings, with -0 below +0 */
static int64_t fl_order_key(int fmt, uint64_t bits) {
  uint64_t magnitude = bits & (fl_width_mask(fmt) >> 1);
  int sign = (int)(bits >> (fl_formats[fmt].width - 1)) & 1;
  return sign ? -(int64_t)magnitude - 1 : (int64_t)magnitude;
}

static uint64_t fl_min_max(int op, int fmt, struct fl_value x, struct fl_value y, int *flags) {
  int number_form = op == FL_OP_FMINNUM || op == FL_OP_FMAXNUM;
  int take_min = op == FL_OP_FMIN || op == FL_OP_FMINNUM;
  int64_t key_x;
  int64_t key_y;

  if (x.cls == CLS_SNAN || y.cls == CLS_SNAN) *flags |= FL_FLAG_NV;
  if (fl_is_nan(&x) && fl_is_nan(&y)) return fl_canonical_nan(fmt);
  if (fl_is_nan(&x) || fl_is_nan(&y)) {
    if (!number_form) return fl_canonical_nan(fmt);
    return fl_is_nan(&x) ? y.bits : x.bits;
  }

  key_x = fl_order_key(fmt, x.bits);
  key_y = fl_order_key(fmt, y.bits);
  if (take_min) return key_x <= key_y ? x.bits : y.bits;
  return key_x >= key_y ? x.bits : y.bits;
}

/* Public entry points */
uint64_t fl_fp_ref_op(int op, int fmt, int rm, int ftz, uint64_t a, uint64_t b, int *flags) {
  struct fl_value x = fl_unpack(fmt, a, ftz);
  struct fl_value y = fl_unpack(fmt, b, ftz);
  int raised = 0;
  uint64_t result;

  if (op == FL_OP_FADD)
    result = fl_add_values(fmt, x, y, rm, ftz, &raised);
  else
    result = fl_min_max(op, fmt, x, y, &raised);
  *flags = raised;
  return result;
}

static int fl_wide_format(int fmt) { return fmt == FL_FMT_FP32 ? FL_FMT_FP64 : FL_FMT_FP32; }

uint64_t fl_fp_ref_widen(int fmt, int ftz, uint64_t x) {
  int wide = fl_wide_format(fmt);
  int shift = fl_formats[wide].frac_bits - fl_formats[fmt].frac_bits;
  struct fl_value value = fl_unpack(fmt, x, ftz);
  uint64_t frac = value.bits & ((1ull << fl_formats[fmt].frac_bits) - 1);
  int ignored = 0;

  switch (value.cls) {
    case CLS_QNAN:
    case CLS_SNAN: return fl_infinity(wide, value.sign) | (frac << shift);
    case CLS_INF: return fl_infinity(wide, value.sign);
    case CLS_ZERO: return fl_sign_bit(wide, value.sign);
    default: return fl_round_pack(wide, value.sign, value.sig, value.exp, FL_RM_RNE, 0, &ignored);
  }
}

uint64_t fl_fp_ref_element(int op, int fmt, int narrow, int narrow_fmt, int rm, int ftz_in,
                           int ftz_out, uint64_t a, int a_valid, uint64_t b, int b_valid,
                           int *flags) {
  struct fl_value x = fl_unpack(fmt, a, ftz_in);
  struct fl_value y = fl_unpack(fmt, b, ftz_in);
  int raised = 0;
  uint64_t result;

  if (a_valid && b_valid) {
    if (narrow)
      result = fl_add_values(narrow_fmt, x, y, rm, ftz_out, &raised);
    else if (op == FL_OP_FADD)
      result = fl_add_values(fmt, x, y, rm, ftz_out, &raised);
    else
      result = fl_min_max(op, fmt, x, y, &raised);
  } else if (a_valid || b_valid) {
    if (narrow)
      result = fl_convert_value(narrow_fmt, a_valid ? x : y, rm, ftz_out, &raised);
    else
      result = (a_valid ? a : b) & fl_width_mask(fmt);
  } else {
    result = narrow ? 0 : a & fl_width_mask(fmt);
  }
  *flags = raised;
  return result;
}

uint64_t fl_fp_ref_narrow_add(int wide_fmt, int narrow_fmt, int rm, int ftz, uint64_t a,
                              int a_valid, uint64_t b, int b_valid, int *flags) {
  return fl_fp_ref_element(FL_OP_FADD, wide_fmt, 1, narrow_fmt, rm, 0, ftz, a, a_valid, b,
                           b_valid, flags);
}

/* Array forms */
void fl_fp_ref_op_array(int count, int op, int fmt, int rm, int ftz, const uint64_t *a,
                        const uint64_t *b, uint64_t *result, int32_t *flags) {
  for (int i = 0; i < count; i++) {
    int raised;
    result[i] = fl_fp_ref_op(op, fmt, rm, ftz, a[i], b[i], &raised);
    flags[i] = raised;
  }
}

void fl_fp_ref_narrow_add_array(int count, int wide_fmt, int narrow_fmt, int rm, int ftz,
                                const uint64_t *a, const uint8_t *a_valid, const uint64_t *b,
                                const uint8_t *b_valid, uint64_t *result, int32_t *flags) {
  for (int i = 0; i < count; i++) {
    int raised;
    result[i] = fl_fp_ref_narrow_add(wide_fmt, narrow_fmt, rm, ftz, a[i], a_valid[i], b[i],
                                      b_valid[i], &raised);
    flags[i] = raised;
  }
}

void fl_fp_ref_widen_array(int count, int fmt, int ftz, const uint64_t *x, uint64_t *result) {
  for (int i = 0; i < count; i++) result[i] = fl_fp_ref_widen(fmt, ftz, x[i]);
}

#ifdef __cplusplus
}
#endif
