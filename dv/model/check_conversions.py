#!/usr/bin/env python3
"""Checks the model's FP8 E4M3 and BF16 conversions against ml-dtypes."""

import sys

import fk_model_lib

fk_model_lib.require_packages()

import ml_dtypes  # noqa: E402
import numpy as np  # noqa: E402

SEED = 20260
FAILURES = []
PASSED = [0]


def expect(condition, text):
    if condition:
        PASSED[0] += 1
    elif len(FAILURES) < 20:
        FAILURES.append(text)
    else:
        FAILURES.append(None)


def same_value(a, b):
    if np.isnan(a) or np.isnan(b):
        return bool(np.isnan(a) and np.isnan(b))
    return a == b and np.signbit(a) == np.signbit(b)


def fp8_code_same(got, want):
    # every NaN code counts as the same NaN
    nan_got = (got & 0x7F) == 0x7F
    nan_want = (want & 0x7F) == 0x7F
    return nan_got == nan_want if (nan_got or nan_want) else got == want


def bf16_code_same(got, want):
    nan_got = (got & 0x7F80) == 0x7F80 and (got & 0x7F) != 0
    nan_want = (want & 0x7F80) == 0x7F80 and (want & 0x7F) != 0
    return nan_got == nan_want if (nan_got or nan_want) else got == want


def bf16_round_bits(value):
    """Round-to-nearest-even of a float64 to BF16 on its bit pattern."""
    bits = int(np.float64(value).view(np.uint64))
    sign = (bits >> 63) << 15
    exponent = (bits >> 52) & 0x7FF
    fraction = bits & ((1 << 52) - 1)
    if exponent == 0x7FF:
        return sign | (0x7FC0 if fraction else 0x7F80)
    if exponent == 0:
        return sign
    significand = fraction | (1 << 52)
    unbiased = exponent - 1023
    shift = 45 + max(0, -126 - unbiased)
    if shift > 60:
        return sign
    kept = significand >> shift
    rest = significand & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and kept & 1):
        kept += 1
    if unbiased < -126:
        return sign | kept
    result = ((unbiased + 127) << 7) + kept - 128
    if result >= 0x7F80:
        return sign | 0x7F80
    return sign | result


def check_fp8(lib, rng):
    codes = np.arange(256, dtype=np.uint8)
    values = codes.view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    for code in range(256):
        got = lib.fk_fp8_to_double(code)
        expect(same_value(got, values[code]), f"fp8 {code:#04x} to double: {got} against {values[code]}")
        if not np.isnan(values[code]):
            back = lib.fk_fp8_from_double(float(values[code]))
            expect(back == code, f"fp8 {code:#04x} round trip gives {back:#04x}")

    # float32 inputs: neighbours, midpoints, limits and random values
    finite = np.unique(np.abs(values[~np.isnan(values)]))
    middles = (finite[1:] + finite[:-1]) / 2
    specials = np.array([0.0, -0.0, np.inf, -np.inf, np.nan, 447.0, 448.0, 449.0, 463.9, 464.0, 464.1,
                         479.0, 480.0, 500.0, 1e30, 2.0 ** -10, 2.0 ** -9, 1.5 * 2.0 ** -10, 3 * 2.0 ** -11])
    random = np.concatenate([
        rng.standard_normal(60000) * 50.0,
        np.ldexp(rng.uniform(1.0, 2.0, 60000), rng.integers(-14, 10, 60000)),
        rng.integers(0, 2 ** 32, 60000, dtype=np.uint64).astype(np.uint32).view(np.float32).astype(np.float64),
    ])
    inputs = np.concatenate([finite, -finite, middles, -middles, np.nextafter(middles, 0), np.nextafter(middles, 1e9),
                             specials, random]).astype(np.float32)
    want = inputs.astype(ml_dtypes.float8_e4m3fn).view(np.uint8)
    clipped = np.where(np.isnan(inputs), inputs, np.clip(inputs, -448.0, 448.0)).astype(np.float32)
    want_sat = clipped.astype(ml_dtypes.float8_e4m3fn).view(np.uint8)
    for value, code, code_sat in zip(inputs.astype(np.float64), want, want_sat):
        got = lib.fk_fp8_from_double(float(value))
        expect(fp8_code_same(got, int(code)), f"fp8 from {value!r}: {got:#04x} against {int(code):#04x}")
        got = lib.fk_fp8_from_double_sat(float(value))
        expect(fp8_code_same(got, int(code_sat)), f"saturating fp8 from {value!r}: {got:#04x} against {int(code_sat):#04x}")


def check_bf16(lib, rng):
    codes = np.arange(65536, dtype=np.uint32).astype(np.uint16)
    values = codes.view(ml_dtypes.bfloat16).astype(np.float64)
    for code in range(65536):
        got = lib.fk_bf16_to_double(code)
        expect(same_value(got, values[code]), f"bf16 {code:#06x} to double: {got} against {values[code]}")
        back = lib.fk_bf16_from_double(float(values[code]))
        expect(bf16_code_same(back, code), f"bf16 {code:#06x} round trip gives {back:#06x}")

    # float32 inputs, where ml-dtypes rounds exactly
    finite = values[np.isfinite(values)]
    middles = ((finite[1:] + finite[:-1]) / 2).astype(np.float32)
    random_bits = rng.integers(0, 2 ** 32, 300000, dtype=np.uint64).astype(np.uint32)
    ties = (random_bits & 0xFFFF0000) | 0x8000
    inputs = np.concatenate([random_bits.view(np.float32), ties.view(np.float32), middles,
                             np.array([0.0, -0.0, np.inf, -np.inf, np.nan, 3.4e38, -3.4e38, 1e-45, 1e-40],
                                      dtype=np.float32)])
    want = inputs.astype(ml_dtypes.bfloat16).view(np.uint16)
    for value, code in zip(inputs.astype(np.float64), want):
        got = lib.fk_bf16_from_double(float(value))
        expect(bf16_code_same(got, int(code)), f"bf16 from {value!r}: {got:#06x} against {int(code):#06x}")

    # float64 inputs, against rounding on the bit pattern
    inputs = np.concatenate([
        rng.integers(0, 2 ** 63, 100000, dtype=np.uint64).view(np.float64),
        np.ldexp(rng.uniform(-2.0, 2.0, 100000), rng.integers(-140, 130, 100000)),
        finite[:-1] + (finite[1:] - finite[:-1]) * 0.5 * (1 + 2.0 ** -40),
    ])
    for value in inputs:
        got = lib.fk_bf16_from_double(float(value))
        want = bf16_round_bits(value)
        expect(bf16_code_same(got, want), f"bf16 from float64 {value!r}: {got:#06x} against {want:#06x}")


def check_bf16_subnormal(lib):
    """Outputs at the bottom of the range round to nearest even into subnormals and never flush."""
    tiny = 2.0 ** -133
    produced = set()
    for sign in (1.0, -1.0):
        sign_bit = 0x8000 if sign < 0 else 0
        for m in range(129):
            exact = sign * m * tiny
            got = lib.fk_bf16_from_double(exact)
            expect(got == sign_bit | m, f"bf16 from {m} x 2^-133: {got:#06x} against {sign_bit | m:#06x}")
            if m == 128:
                continue
            middle = sign * (m + 0.5) * tiny
            even = m + (m & 1)
            inputs = [(middle, even), (np.nextafter(middle, 0.0), m), (np.nextafter(middle, sign), m + 1),
                      (sign * (m + 0.25) * tiny, m), (sign * (m + 0.75) * tiny, m + 1)]
            for value, want in inputs:
                want_code = sign_bit | want if want else (sign_bit if sign < 0 else 0)
                got = lib.fk_bf16_from_double(float(value))
                expect(got == want_code, f"bf16 from float64 {value!r}: {got:#06x} against {want_code:#06x}")
                expect(got == bf16_round_bits(value), f"bf16 from float64 {value!r}: {got:#06x} against the bit rounding")
                ml = int(np.array([value], dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)[0])
                if float(np.float32(value)) == value:
                    expect(got == ml, f"bf16 from float32 {value!r}: {got:#06x} against ml-dtypes {ml:#06x}")
                produced.add(got)
    # every subnormal code of both signs, and 2^-126 from below
    for code in list(range(0x0001, 0x0081)) + list(range(0x8001, 0x8081)):
        expect(code in produced, f"bf16 code {code:#06x} is not produced by rounding")
    # below half the smallest subnormal, and the smallest normal from just below
    for value, want in [(2.0 ** -134, 0x0000), (np.nextafter(2.0 ** -134, 1.0), 0x0001), (2.0 ** -140, 0x0000),
                        (-(2.0 ** -134), 0x8000), (np.nextafter(2.0 ** -126, 0.0), 0x0080),
                        (2.0 ** -126 - 2.0 ** -135, 0x0080), (2.0 ** -126 - 2.0 ** -134, 0x0080),
                        (2.0 ** -126 - 3 * 2.0 ** -135, 0x007F)]:
        got = lib.fk_bf16_from_double(float(value))
        expect(got == want, f"bf16 from float64 {value!r}: {got:#06x} against {want:#06x}")
    expect(lib.fk_bf16_ulp(2.0 ** -127) == tiny and lib.fk_bf16_ulp(2.0 ** -126) == tiny
           and lib.fk_bf16_ulp(2.0 ** -125) == 2.0 ** -132, "bf16 ulp at the bottom of the range")


def check_crc(lib):
    text = np.frombuffer(b"123456789", dtype=np.uint8).copy()
    got = lib.fk_crc64(fk_model_lib.as_pointer(text), 9) & (2 ** 64 - 1)
    expect(got == 0x6C40DF5F0B497347, f"crc-64 check value {got:#x}")


def main():
    lib = fk_model_lib.load(sys.argv[1])
    rng = np.random.default_rng(SEED)
    with np.errstate(invalid="ignore"):
        check_fp8(lib, rng)
        check_bf16(lib, rng)
        check_bf16_subnormal(lib)
    check_crc(lib)
    shown = [text for text in FAILURES if text]
    for text in shown:
        print("FAIL:", text)
    return fk_model_lib.summary("check_conversions", PASSED[0], len(FAILURES))


if __name__ == "__main__":
    sys.exit(main())
