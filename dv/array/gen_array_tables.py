#!/usr/bin/env python3
"""Print the constant tables of the attention array as SystemVerilog case items.

The output is pasted into rtl/fk_smx_exp2.sv (exp2), rtl/fk_pv_recip.sv (reciprocal)
and rtl/fk_qk.sv (score constant).
"""
import math

EXP2_INDEX_BITS = 6
EXP2_FRAC_BITS = 21
RECIP_INDEX_BITS = 6
RECIP_FRAC_BITS = 16
SCORE_CONST_SHIFT = 34


def main():
    print("// exp2: 2^(k/64) in 2.21 fixed point, k = 0..64")
    for k in range(2 ** EXP2_INDEX_BITS + 1):
        value = round(2.0 ** (k / 2 ** EXP2_INDEX_BITS) * 2 ** EXP2_FRAC_BITS)
        print(f"      7'd{k}: value = 23'd{value};")
    print("// reciprocal seed: 1 / (1 + (i + 0.5) / 64) in 0.16 fixed point")
    for i in range(2 ** RECIP_INDEX_BITS):
        x = 1.0 + (i + 0.5) / 2 ** RECIP_INDEX_BITS
        print(f"      6'd{i}: value = 17'd{round(2 ** RECIP_FRAC_BITS / x)};")
    score_const = math.log2(math.e) / math.sqrt(128.0)
    print("// score constant: log2(e) / sqrt(128) x 2^34")
    print(f"  localparam logic [31:0] ScoreConst = 32'd{round(score_const * 2 ** SCORE_CONST_SHIFT)};")


if __name__ == "__main__":
    main()
