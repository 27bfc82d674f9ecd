/*
 * Float64 reference of decode attention for the array testbench.
 * Inputs are the quantized values the testbench drives: Q as BF16, K and V as
 * FP8 E4M3, scales as BF16. Softmax uses the full-precision scores, each
 * saturated at plus or minus 2^23 - 2^-16 in the base-2 domain.
 */
#include <math.h>
#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CONTEXTS 8
#define HEADS 8
#define DIM 128
#define MAX_TOKENS 1024

struct context {
    double q[HEADS * DIM];
    int tokens;
    double k[MAX_TOKENS][DIM];
    double v[MAX_TOKENS][DIM];
    double out[HEADS * DIM];
    double vmax;
};

static struct context contexts[CONTEXTS];
static double worst_ratio;

double am_bf16(int bits)
{
    int sign = (bits >> 15) & 1;
    int exponent = (bits >> 7) & 0xff;
    int mant = bits & 0x7f;
    double value;
    if (exponent == 0)
        value = ldexp((double)mant, -133);
    else
        value = ldexp((double)(128 + mant), exponent - 134);
    return sign ? -value : value;
}

double am_fp8(int bits)
{
    int sign = (bits >> 7) & 1;
    int exponent = (bits >> 3) & 0xf;
    int mant = bits & 0x7;
    double value;
    if (exponent == 0)
        value = ldexp((double)mant, -9);
    else
        value = ldexp((double)(8 + mant), exponent - 10);
    return sign ? -value : value;
}

void am_reset(int ctx)
{
    memset(&contexts[ctx], 0, sizeof(contexts[ctx]));
}

void am_q(int ctx, int index, int bits)
{
    contexts[ctx].q[index] = am_bf16(bits);
}

/* a token of one page: scales apply to every dimension */
int am_token(int ctx)
{
    struct context *c = &contexts[ctx];
    if (c->tokens >= MAX_TOKENS)
        return -1;
    return c->tokens++;
}

void am_kv(int ctx, int token, int dim, int k_bits, int v_bits, int k_scale, int v_scale)
{
    struct context *c = &contexts[ctx];
    c->k[token][dim] = am_fp8(k_bits) * am_bf16(k_scale);
    c->v[token][dim] = am_fp8(v_bits) * am_bf16(v_scale);
}

void am_compute(int ctx)
{
    struct context *c = &contexts[ctx];
    static double score[MAX_TOKENS];
    const double factor = log2(exp(1.0)) / sqrt((double)DIM);
    const double score_limit = ldexp(1.0, 23) - ldexp(1.0, -16);
    c->vmax = 0.0;
    for (int t = 0; t < c->tokens; t++)
        for (int d = 0; d < DIM; d++)
            if (fabs(c->v[t][d]) > c->vmax)
                c->vmax = fabs(c->v[t][d]);
    for (int h = 0; h < HEADS; h++) {
        double top = -INFINITY;
        for (int t = 0; t < c->tokens; t++) {
            double dot = 0.0;
            for (int d = 0; d < DIM; d++)
                dot += c->q[h * DIM + d] * c->k[t][d];
            score[t] = fmin(fmax(dot * factor, -score_limit), score_limit);
            if (score[t] > top)
                top = score[t];
        }
        double total = 0.0;
        for (int d = 0; d < DIM; d++)
            c->out[h * DIM + d] = 0.0;
        for (int t = 0; t < c->tokens; t++) {
            double p = exp2(score[t] - top);
            total += p;
            for (int d = 0; d < DIM; d++)
                c->out[h * DIM + d] += p * c->v[t][d];
        }
        for (int d = 0; d < DIM; d++)
            c->out[h * DIM + d] = c->tokens ? c->out[h * DIM + d] / total : 0.0;
    }
}

double am_result(int ctx, int index)
{
    return contexts[ctx].out[index];
}

/* 0 when got is within 2 BF16 ulps of the reference or 2^-12 of the largest |V|; the ulp is
   2^-133 below 2^-126, as BF16 spacing is */
int am_check(int ctx, int index, int got_bits)
{
    struct context *c = &contexts[ctx];
    double want = c->out[index];
    double got = am_bf16(got_bits);
    double ulp = 0.0;
    if (want != 0.0)
        ulp = ldexp(1.0, (ilogb(want) < -126 ? -126 : ilogb(want)) - 7);
    double bound = fmax(2.0 * ulp, ldexp(c->vmax, -12));
    double error = fabs(got - want);
    if (((got_bits >> 7) & 0xff) == 0xff)
        error = INFINITY;
    if (bound > 0.0 && error / bound > worst_ratio)
        worst_ratio = error / bound;
    if (error > bound || (bound == 0.0 && error != 0.0)) {
        printf("array model: ctx %d element %d got %.9g (0x%04x) want %.9g bound %.3g\n", ctx, index,
               got, got_bits & 0xffff, want, bound);
        return 1;
    }
    return 0;
}

/* the reference rounded to BF16, nearest even, with subnormals, as BF16 bits */
int am_nearest(int ctx, int index)
{
    double want = contexts[ctx].out[index];
    int sign = signbit(want) ? 0x8000 : 0;
    double mag = fabs(want);
    if (mag < ldexp(1.0, -126))
        return sign | (int)rint(ldexp(mag, 133));
    int exponent = ilogb(mag);
    int mant = (int)rint(ldexp(mag, 7 - exponent));
    if (mant == 256) {
        mant = 128;
        exponent++;
    }
    if (exponent > 127)
        return sign | 0x7f80;
    return sign | ((exponent + 127) << 7) | (mant - 128);
}

double am_worst_ratio(void)
{
    return worst_ratio;
}

#ifdef __cplusplus
}
#endif
