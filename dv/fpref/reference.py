"""ctypes access to the C FP reference, one call per array."""

import array
import ctypes
import os
import pathlib

FP64, FP32, FP16, BF16 = 0, 1, 2, 3
RNE, RTZ, RDN, RUP, RMM = 0, 1, 2, 3, 4
FADD, FMIN, FMAX, FMINNUM, FMAXNUM = 16, 17, 18, 19, 20
NV, DZ, OF, UF, NX = 16, 8, 4, 2, 1

FORMAT_NAMES = {FP64: "FP64", FP32: "FP32", FP16: "FP16", BF16: "BF16"}
MODE_NAMES = {RNE: "RNE", RTZ: "RTZ", RDN: "RDN", RUP: "RUP", RMM: "RMM"}
OP_NAMES = {FADD: "FADD", FMIN: "FMIN", FMAX: "FMAX", FMINNUM: "FMINNUM", FMAXNUM: "FMAXNUM"}
WIDTH = {FP64: 64, FP32: 32, FP16: 16, BF16: 16}

_U64 = ctypes.POINTER(ctypes.c_uint64)
_I32 = ctypes.POINTER(ctypes.c_int32)
_U8 = ctypes.POINTER(ctypes.c_uint8)
_INT = ctypes.c_int


def default_library():
    build = os.environ.get("FPREF_LIB")
    if build:
        return pathlib.Path(build)
    return pathlib.Path(__file__).resolve().parents[2] / "build" / "fpref" / "libfl_fp_ref.so"


class Reference:
    def __init__(self, path=None):
        self.lib = ctypes.CDLL(str(path or default_library()))
        lib = self.lib
        lib.fl_fp_ref_op.restype = ctypes.c_uint64
        lib.fl_fp_ref_op.argtypes = [_INT] * 4 + [ctypes.c_uint64] * 2 + [ctypes.POINTER(_INT)]
        lib.fl_fp_ref_widen.restype = ctypes.c_uint64
        lib.fl_fp_ref_widen.argtypes = [_INT, _INT, ctypes.c_uint64]
        lib.fl_fp_ref_narrow_add.restype = ctypes.c_uint64
        lib.fl_fp_ref_narrow_add.argtypes = [_INT] * 4 + [ctypes.c_uint64, _INT] * 2 + [
            ctypes.POINTER(_INT)
        ]
        lib.fl_fp_ref_element.restype = ctypes.c_uint64
        lib.fl_fp_ref_element.argtypes = [_INT] * 7 + [ctypes.c_uint64, _INT] * 2 + [
            ctypes.POINTER(_INT)
        ]
        lib.fl_fp_ref_op_array.restype = None
        lib.fl_fp_ref_op_array.argtypes = [_INT] * 5 + [_U64, _U64, _U64, _I32]
        lib.fl_fp_ref_narrow_add_array.restype = None
        lib.fl_fp_ref_narrow_add_array.argtypes = [_INT] * 5 + [_U64, _U8, _U64, _U8, _U64, _I32]
        lib.fl_fp_ref_widen_array.restype = None
        lib.fl_fp_ref_widen_array.argtypes = [_INT] * 3 + [_U64, _U64]

    # Scalar calls
    def op(self, op, fmt, rm, ftz, a, b):
        flags = _INT()
        result = self.lib.fl_fp_ref_op(op, fmt, rm, ftz, a, b, ctypes.byref(flags))
        return result, flags.value

    def widen(self, fmt, ftz, x):
        return self.lib.fl_fp_ref_widen(fmt, ftz, x)

    def narrow_add(self, wide_fmt, narrow_fmt, rm, ftz, a, a_valid, b, b_valid):
        flags = _INT()
        result = self.lib.fl_fp_ref_narrow_add(
            wide_fmt, narrow_fmt, rm, ftz, a, a_valid, b, b_valid, ctypes.byref(flags)
        )
        return result, flags.value

    def element(self, op, fmt, narrow, narrow_fmt, rm, ftz_in, ftz_out, a, a_valid, b, b_valid):
        flags = _INT()
        result = self.lib.fl_fp_ref_element(
            op, fmt, narrow, narrow_fmt, rm, ftz_in, ftz_out, a, a_valid, b, b_valid,
            ctypes.byref(flags),
        )
        return result, flags.value

    # Array calls
    def op_array(self, op, fmt, rm, ftz, a_values, b_values):
        count = len(a_values)
        a = array.array("Q", a_values)
        b = array.array("Q", b_values)
        result = array.array("Q", bytes(8 * count))
        flags = array.array("i", bytes(4 * count))
        self.lib.fl_fp_ref_op_array(
            count, op, fmt, rm, ftz, _pointer(a, ctypes.c_uint64), _pointer(b, ctypes.c_uint64),
            _pointer(result, ctypes.c_uint64), _pointer(flags, ctypes.c_int32),
        )
        return result, flags

    def narrow_add_array(self, wide_fmt, narrow_fmt, rm, ftz, a_values, a_valid, b_values,
                         b_valid):
        count = len(a_values)
        a = array.array("Q", a_values)
        b = array.array("Q", b_values)
        av = array.array("B", a_valid)
        bv = array.array("B", b_valid)
        result = array.array("Q", bytes(8 * count))
        flags = array.array("i", bytes(4 * count))
        self.lib.fl_fp_ref_narrow_add_array(
            count, wide_fmt, narrow_fmt, rm, ftz, _pointer(a, ctypes.c_uint64),
            _pointer(av, ctypes.c_uint8), _pointer(b, ctypes.c_uint64),
            _pointer(bv, ctypes.c_uint8), _pointer(result, ctypes.c_uint64),
            _pointer(flags, ctypes.c_int32),
        )
        return result, flags

    def widen_array(self, fmt, ftz, values):
        count = len(values)
        x = array.array("Q", values)
        result = array.array("Q", bytes(8 * count))
        self.lib.fl_fp_ref_widen_array(
            count, fmt, ftz, _pointer(x, ctypes.c_uint64), _pointer(result, ctypes.c_uint64)
        )
        return result


def _pointer(buffer, ctype):
    if len(buffer) == 0:
        return ctypes.POINTER(ctype)()
    return ctypes.cast((ctype * len(buffer)).from_buffer(buffer), ctypes.POINTER(ctype))


def flag_text(flags):
    names = [(NV, "NV"), (DZ, "DZ"), (OF, "OF"), (UF, "UF"), (NX, "NX")]
    return "".join(name if flags & bit else "-" for bit, name in names)
