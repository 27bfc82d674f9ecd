"""ctypes binding of the reference model's shared object."""

import ctypes
import sys


def require_packages():
    try:
        import numpy  # noqa: F401
        import ml_dtypes  # noqa: F401
    except ImportError as error:
        print(f"FAIL: {error}; numpy and ml-dtypes are required", file=sys.stderr)
        sys.exit(1)


def load(path):
    lib = ctypes.CDLL(path)
    double = ctypes.c_double
    integer = ctypes.c_int
    pointer = ctypes.c_void_p

    lib.fk_fp8_to_double.argtypes = [integer]
    lib.fk_fp8_to_double.restype = double
    lib.fk_fp8_from_double.argtypes = [double]
    lib.fk_fp8_from_double.restype = integer
    lib.fk_fp8_from_double_sat.argtypes = [double]
    lib.fk_fp8_from_double_sat.restype = integer
    lib.fk_bf16_to_double.argtypes = [integer]
    lib.fk_bf16_to_double.restype = double
    lib.fk_bf16_from_double.argtypes = [double]
    lib.fk_bf16_from_double.restype = integer
    lib.fk_bf16_ulp.argtypes = [double]
    lib.fk_bf16_ulp.restype = double
    lib.fk_crc64.argtypes = [pointer, integer]
    lib.fk_crc64.restype = ctypes.c_longlong
    lib.fk_att_compute.argtypes = [integer] + [pointer] * 7
    lib.fk_att_compute.restype = integer
    lib.fk_att_check.argtypes = [integer, integer, integer]
    lib.fk_att_check.restype = integer
    lib.fk_att_bound.argtypes = [integer, integer]
    lib.fk_att_bound.restype = double
    lib.fk_att_errors.restype = integer
    return lib


def as_pointer(array):
    return array.ctypes.data_as(ctypes.c_void_p)


def summary(name, passed, failed):
    print(f"{name}: {passed} passed, {failed} failed")
    return 1 if failed else 0
