// Bit-exact FP reference of the FP lanes, for DPI-C and ctypes
#ifndef FL_FP_REF_H
#define FL_FP_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Formats
#define FL_FMT_FP64 0
#define FL_FMT_FP32 1
#define FL_FMT_FP16 2
#define FL_FMT_BF16 3

// Rounding modes
#define FL_RM_RNE 0
#define FL_RM_RTZ 1
#define FL_RM_RDN 2
#define FL_RM_RUP 3
#define FL_RM_RMM 4

// Opcodes
#define FL_OP_FADD 16
#define FL_OP_FMIN 17
#define FL_OP_FMAX 18
#define FL_OP_FMINNUM 19
#define FL_OP_FMAXNUM 20

// Flag bits
#define FL_FLAG_NX 0x01
#define FL_FLAG_UF 0x02
#define FL_FLAG_OF 0x04
#define FL_FLAG_DZ 0x08
#define FL_FLAG_NV 0x10

// One direct op. ftz flushes subnormal inputs and tiny results.
uint64_t fl_fp_ref_op(int op, int fmt, int rm, int ftz, uint64_t a, uint64_t b, int *flags);

// Storage format to its wide format, exact. ftz flushes subnormal inputs.
uint64_t fl_fp_ref_widen(int fmt, int ftz, uint64_t x);

// Exact a + b of two wide values rounded once to narrow_fmt. With one valid
// input that input is converted; with none the result is 0. ftz acts on the
// result only.
uint64_t fl_fp_ref_narrow_add(int wide_fmt, int narrow_fmt, int rm, int ftz, uint64_t a,
                              int a_valid, uint64_t b, int b_valid, int *flags);

// One element of a datapath pass, with separate input and result flushing
uint64_t fl_fp_ref_element(int op, int fmt, int narrow, int narrow_fmt, int rm, int ftz_in,
                           int ftz_out, uint64_t a, int a_valid, uint64_t b, int b_valid,
                           int *flags);

// Array forms for the Python checks
void fl_fp_ref_op_array(int count, int op, int fmt, int rm, int ftz, const uint64_t *a,
                        const uint64_t *b, uint64_t *result, int32_t *flags);
void fl_fp_ref_narrow_add_array(int count, int wide_fmt, int narrow_fmt, int rm, int ftz,
                                const uint64_t *a, const uint8_t *a_valid, const uint64_t *b,
                                const uint8_t *b_valid, uint64_t *result, int32_t *flags);
void fl_fp_ref_widen_array(int count, int fmt, int ftz, const uint64_t *x, uint64_t *result);

#ifdef __cplusplus
}
#endif

#endif
