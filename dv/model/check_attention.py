#!/usr/bin/env python3
"""Checks the model's attention against NumPy in float64 on the same quantized inputs."""

import math
import sys

import fk_model_lib

fk_model_lib.require_packages()

import ml_dtypes  # noqa: E402
import numpy as np  # noqa: E402

SEEDS = [1, 2, 3, 4, 5, 6, 7, 8]
CONTEXTS = [1, 2, 15, 16, 17, 100, 513, 2048]
HEADS = 8
DIM = 128
SCORE_LIMIT = 2.0 ** 23 - 2.0 ** -16
FAILURES = []
PASSED = [0]


def expect(condition, text):
    if condition:
        PASSED[0] += 1
    else:
        FAILURES.append(text)


def fp8_codes(rng, shape, spread):
    values = rng.standard_normal(shape) * spread
    codes = np.clip(values, -448.0, 448.0).astype(ml_dtypes.float8_e4m3fn).view(np.uint8)
    return np.where((codes & 0x7F) == 0x7F, codes & 0x80, codes).astype(np.uint8)


def bf16_codes(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


def reference(q, k, v, k_scale, v_scale, ctx):
    """Attention of every query head in float64 with NumPy."""
    if ctx == 0:
        return np.zeros((HEADS, DIM)), 0.0, 0.0
    qf = q.view(ml_dtypes.bfloat16).astype(np.float64).reshape(HEADS, DIM)
    kf = k.view(ml_dtypes.float8_e4m3fn).astype(np.float64).reshape(ctx, DIM)
    vf = v.view(ml_dtypes.float8_e4m3fn).astype(np.float64).reshape(ctx, DIM)
    block = np.arange(ctx) // 16
    ks = k_scale.view(ml_dtypes.bfloat16).astype(np.float64)[block]
    vs = v_scale.view(ml_dtypes.bfloat16).astype(np.float64)[block]
    scores = (qf @ kf.T) * ks[None, :] / math.sqrt(DIM)
    base2 = scores * math.log2(math.e)
    if np.any(np.abs(base2) > SCORE_LIMIT):
        base2 = np.clip(base2, -SCORE_LIMIT, SCORE_LIMIT)
        weights = np.exp2(base2 - base2.max(axis=1, keepdims=True))
    else:
        weights = np.exp(scores - scores.max(axis=1, keepdims=True))
    values = vf * vs[:, None]
    out = (weights @ values) / weights.sum(axis=1, keepdims=True)
    return out, float(np.abs(values).max()), float(np.abs(scores).max())


def run_model(lib, q, k, v, k_scale, v_scale, ctx):
    out = np.zeros(HEADS * DIM, dtype=np.float64)
    out_bf16 = np.zeros(HEADS * DIM, dtype=np.uint16)
    blocks = max(1, (ctx + 15) // 16)
    ks = np.ascontiguousarray(k_scale[:blocks], dtype=np.uint16)
    vs = np.ascontiguousarray(v_scale[:blocks], dtype=np.uint16)
    kk = np.ascontiguousarray(k, dtype=np.uint8)
    vv = np.ascontiguousarray(v, dtype=np.uint8)
    qq = np.ascontiguousarray(q, dtype=np.uint16)
    pointer = fk_model_lib.as_pointer
    status = lib.fk_att_compute(ctx, pointer(qq), pointer(kk), pointer(vv), pointer(ks), pointer(vs), pointer(out),
                                pointer(out_bf16))
    expect(status == 0, f"fk_att_compute returned {status} at context {ctx}")
    return out.reshape(HEADS, DIM), out_bf16.reshape(HEADS, DIM)


def compare(lib, name, q, k, v, k_scale, v_scale, ctx):
    ref, vmax, smax = reference(q, k, v, k_scale, v_scale, ctx)
    out, out_bf16 = run_model(lib, q, k, v, k_scale, v_scale, ctx)
    if ctx == 0:
        expect(not out.any() and not out_bf16.any(), f"{name}: masked row is not zero")
        expect(lib.fk_att_check(0, 0, 0) == 1, f"{name}: +0 refused for a masked row")
        expect(lib.fk_att_check(0, 0, 0x3F80) == 0, f"{name}: 1.0 accepted for a masked row")
        return
    scale = np.abs(ref) + vmax * 2.0 ** -12
    error = np.abs(out - ref) / scale
    # two float64 sums of a score of magnitude S differ by about S x 2^-52, and every weight moves with them
    tolerance = 1e-9 * max(1.0, smax * 2.0 ** -12)
    expect(error.max() < tolerance, f"{name}: model differs from NumPy by {error.max():.3g} of the bound")

    # the model's BF16 is the nearest BF16 of the NumPy result
    rounded = out_bf16.view(ml_dtypes.bfloat16).astype(np.float64)
    ulp = np.array([lib.fk_bf16_ulp(float(x)) for x in ref.ravel()]).reshape(ref.shape)
    expect(np.all(np.abs(rounded - ref) <= 0.5 * ulp * (1 + 1e-9)), f"{name}: BF16 output is not the nearest")

    # the accuracy check takes the model's own result and refuses one far off
    for head, dim in [(0, 0), (3, 77), (7, 127)]:
        code = int(out_bf16[head, dim])
        expect(lib.fk_att_check(head, dim, code) == 1, f"{name}: check refuses the model's own output")
        bound = lib.fk_att_bound(head, dim)
        far = float(ref[head, dim]) + 4 * bound + 4 * lib.fk_bf16_ulp(float(ref[head, dim]))
        far_code = int(bf16_codes([far])[0])
        expect(lib.fk_att_check(head, dim, far_code) == 0, f"{name}: check accepts {far} against {ref[head, dim]}")


def random_case(rng, ctx):
    q = bf16_codes(rng.standard_normal(HEADS * DIM) * rng.choice([0.25, 1.0, 4.0]))
    blocks = max(1, (ctx + 15) // 16)
    k = fp8_codes(rng, ctx * DIM, rng.choice([0.5, 2.0, 16.0]))
    v = fp8_codes(rng, ctx * DIM, rng.choice([0.5, 2.0, 16.0]))
    k_scale = bf16_codes(np.exp2(rng.uniform(-4.0, 2.0, blocks)))
    v_scale = bf16_codes(np.exp2(rng.uniform(-4.0, 2.0, blocks)) * rng.choice([-1.0, 1.0], blocks))
    return q, k, v, k_scale, v_scale


def directed_cases(rng):
    cases = []

    # cross-group cancellation: 4096 x 448 in group 0 against 4096 x -448 in group 1
    q = np.zeros(HEADS * DIM, dtype=np.float64)
    q[0] = 4096.0
    q[1] = 2.0 ** -5
    q[32] = 4096.0
    k = np.zeros((16, DIM))
    k[:, 0] = 448.0
    k[:, 1] = 1.0
    k[:, 32] = -448.0
    k[0, 1] = 0.0
    v = rng.standard_normal((16, DIM))
    cases.append(("cancellation", bf16_codes(q), fp8_from(k), fp8_from(v), bf16_codes([1.0]), bf16_codes([1.0]), 16))

    # large scores, so every weight but the top one underflows
    q = bf16_codes(np.full(HEADS * DIM, 64.0))
    k = rng.uniform(-448.0, 448.0, (64, DIM))
    v = rng.standard_normal((64, DIM))
    cases.append(("large scores", q, fp8_from(k), fp8_from(v), bf16_codes([4.0] * 4), bf16_codes([1.0] * 4), 64))

    # a later page far above the earlier ones
    q = bf16_codes(np.full(HEADS * DIM, 1.0))
    k = np.full((48, DIM), 0.01)
    k[32:, :] = 8.0
    v = rng.standard_normal((48, DIM))
    cases.append(("late maximum", q, fp8_from(k), fp8_from(v), bf16_codes([1.0, 1.0, 64.0]), bf16_codes([1.0] * 3), 48))

    # score range: a large common part in dimensions 0 to 63 and a small varied one above
    for name, sign, k_scale in [("scores inside the range", 1.0, 1.0), ("scores above the range", 1.0, 1.25),
                                ("scores below the range", -1.0, 1.25)]:
        q = np.concatenate([np.full(64, 2048.0 * sign), rng.uniform(0.5, 1.5, 64)])
        k = np.concatenate([np.full((32, 64), 448.0), rng.uniform(-2.0, 2.0, (32, 64))], axis=1)
        v = rng.standard_normal((32, DIM))
        cases.append((name, bf16_codes(np.tile(q, HEADS)), fp8_from(k), fp8_from(v), bf16_codes([k_scale] * 2),
                      bf16_codes([1.0] * 2), 32))

    # V scales at the bottom of BF16's range, so most outputs are subnormal
    for name, scale in [("subnormal outputs", 2.0 ** -130), ("smallest V scale", 2.0 ** -133)]:
        q, k, v, ks, vs = random_case(rng, 40)
        cases.append((name, q, k, v, ks, bf16_codes([scale] * 3), 40))

    # single token, partly filled last page, masked row
    q, k, v, ks, vs = random_case(rng, 1)
    cases.append(("single token", q, k, v, ks, vs, 1))
    q, k, v, ks, vs = random_case(rng, 37)
    cases.append(("partial page", q, k, v, ks, vs, 37))
    q, k, v, ks, vs = random_case(rng, 16)
    cases.append(("masked row", q, k, v, ks, vs, 0))
    return cases


def fp8_from(values):
    return np.clip(np.asarray(values, dtype=np.float32), -448.0, 448.0).astype(ml_dtypes.float8_e4m3fn).view(
        np.uint8).ravel()


def check_saturation(lib, rng):
    """Beyond the score range every token of a saturated row weighs the same."""
    q = bf16_codes(np.tile(np.concatenate([np.full(64, 2048.0), rng.uniform(0.5, 1.5, 64)]), HEADS))
    k = fp8_from(np.concatenate([np.full((32, 64), 448.0), rng.uniform(-2.0, 2.0, (32, 64))], axis=1))
    v = fp8_from(rng.standard_normal((32, DIM)))
    out, _ = run_model(lib, q, k, v, bf16_codes([1.25] * 2), bf16_codes([1.0] * 2), 32)
    mean = v.view(ml_dtypes.float8_e4m3fn).astype(np.float64).reshape(32, DIM).mean(axis=0)
    expect(np.allclose(out, mean[None, :], rtol=1e-12, atol=1e-15), "saturated row is not the mean of V")
    out, _ = run_model(lib, q, k, v, bf16_codes([1.0] * 2), bf16_codes([1.0] * 2), 32)
    expect(not np.allclose(out, mean[None, :], rtol=1e-3), "row inside the range came out as the mean of V")


def main():
    lib = fk_model_lib.load(sys.argv[1])
    check_saturation(lib, np.random.default_rng(98))
    for seed in SEEDS:
        rng = np.random.default_rng(seed)
        for ctx in CONTEXTS:
            compare(lib, f"seed {seed} context {ctx}", *random_case(rng, ctx), ctx)
    for case in directed_cases(np.random.default_rng(99)):
        compare(lib, case[0], *case[1:])
    for text in FAILURES[:20]:
        print("FAIL:", text)
    return fk_model_lib.summary("check_attention", PASSED[0], len(FAILURES))


if __name__ == "__main__":
    sys.exit(main())
