#include "fk_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define LOG2_E 1.4426950408889634074
#define MAX_PAGES 65536
#define MAX_SEQS 1024
#define MAX_TENANTS 64
#define MAX_SETS 8192
#define WAYS 4
#define NIL (-1)
#define ROOT (-1)
#define SPEC_ENTRIES 2
#define MAX_HINTS 2048

typedef struct {
  int refs;
  int pins;
  int children;
  int owner;
  int gen;
  int node;
  int filled;
  int domain;
  int parent;
  uint64_t fingerprint;
  int bank;
  int set;
  int way;
  int on_lru;
  int lru_prev;
  int lru_next;
  int poisoned;
  uint32_t tokens[FK_PAGE_TOKENS];
} page_rec_t;

typedef struct {
  int valid;
  int block;
  int new_page;
  int old_page;
  int old_valid;
} spec_entry_t;

typedef struct {
  int open;
  int owner;
  int len;
  int spec_len;
  int pinned_len;
  int anchor;
  int anchor_depth;
  spec_entry_t spec[SPEC_ENTRIES];
  int bt[FK_MAX_BLOCKS];
} seq_rec_t;

typedef struct {
  int weight;
  int quota;
  int reserve;
  int domain;
  int pin_budget;
} tenant_cfg_t;

/* geometry and settings */
static int g_build;
static int g_pages;
static int g_seqs;
static int g_tenants;
static int g_sets;
static int g_set_bits;
static int g_domain_split;
static int g_heads;
static int g_low_watermark;
static int g_high_watermark;
static int g_lookup_reserve;
static int g_lazy_eviction;
static tenant_cfg_t g_cfg[MAX_TENANTS];
static int g_teardown[MAX_TENANTS];

/* pages */
static page_rec_t g_page[MAX_PAGES];
static int g_state[MAX_PAGES];
static int g_count[4];
static int g_free_list[MAX_PAGES];
static int g_free_pos[MAX_PAGES];
static int g_free_len;
static int g_touched[MAX_PAGES];
static int g_touched_count;
static int g_lru_head;
static int g_lru_tail;
static int g_lru_len;
static int g_table[2][MAX_SETS][WAYS];
static int g_nodes;
static int g_evictions;

/* sequences and tenants */
static seq_rec_t g_seq[MAX_SEQS];
static int g_usage[MAX_TENANTS];
static int g_tenant_pins[MAX_TENANTS];
static int g_held_charges[MAX_TENANTS];
static uint16_t g_charge[MAX_TENANTS][MAX_PAGES];

/* binding to engine pages, and pages the engine allocated */
static int g_m2d[MAX_PAGES];
static int g_d2m[MAX_PAGES];
static int g_hint_seq[MAX_HINTS];
static int g_hint_block[MAX_HINTS];
static int g_hint_page[MAX_HINTS];
static int g_hints;

/* last command */
static long long g_cmd_address;
static int g_stop_block = NIL;
static int g_stop_status = FK_ST_OK;
static int g_free_read_error;
static int g_held_block = NIL;
static int g_cpl_status;
static int g_cpl_hits;
static int g_cpl_anchor;
static int g_cpl_opcode;

static char g_error[256];
static int g_internal_errors;

/* token staging */
static uint32_t g_tok[FK_MAX_TOKENS];

static void set_error(const char *text, int a, int b) {
  snprintf(g_error, sizeof g_error, "%s (%d, %d)", text, a, b);
}

static void internal_error(const char *text, int a, int b) {
  g_internal_errors++;
  set_error(text, a, b);
}

static int blocks_of(int tokens) { return (tokens + FK_PAGE_TOKENS - 1) / FK_PAGE_TOKENS; }

/* number formats */

static double quantize(double mag, int mant_bits, int min_exp) {
  int exp2;
  double quantum;

  frexp(mag, &exp2);
  exp2 -= 1;
  if (exp2 < min_exp) {
    exp2 = min_exp;
  }
  quantum = ldexp(1.0, exp2 - mant_bits);
  return rint(mag / quantum) * quantum;
}

double fk_fp8_to_double(int code) {
  int sign = (code >> 7) & 1;
  int exp_field = (code >> 3) & 0xf;
  int mant = code & 7;
  double mag;

  if (exp_field == 0xf && mant == 7) {
    return sign ? -NAN : NAN;
  }
  if (exp_field == 0) {
    mag = ldexp((double)mant, -9);
  } else {
    mag = ldexp(8.0 + mant, exp_field - 10);
  }
  return sign ? -mag : mag;
}

static int fp8_encode(double value, int saturate) {
  int sign = signbit(value) ? 0x80 : 0;
  double mag = fabs(value);
  double rounded;
  int exp2;
  int mant;

  if (isnan(value)) {
    return sign | 0x7f;
  }
  if (isinf(value)) {
    return saturate ? (sign | 0x7e) : (sign | 0x7f);
  }
  rounded = quantize(mag, 3, -6);
  if (rounded > 448.0) {
    return saturate ? (sign | 0x7e) : (sign | 0x7f);
  }
  if (rounded == 0.0) {
    return sign;
  }
  if (rounded < ldexp(1.0, -6)) {
    return sign | (int)ldexp(rounded, 9);
  }
  frexp(rounded, &exp2);
  exp2 -= 1;
  mant = (int)ldexp(rounded, 3 - exp2) - 8;
  return sign | ((exp2 + 7) << 3) | mant;
}

int fk_fp8_from_double(double value) { return fp8_encode(value, 0); }

int fk_fp8_from_double_sat(double value) { return fp8_encode(value, 1); }

double fk_bf16_to_double(int code) {
  int sign = (code >> 15) & 1;
  int exp_field = (code >> 7) & 0xff;
  int mant = code & 0x7f;
  double mag;

  if (exp_field == 0xff) {
    if (mant != 0) {
      return sign ? -NAN : NAN;
    }
    mag = INFINITY;
  } else if (exp_field == 0) {
    mag = ldexp((double)mant, -133);
  } else {
    mag = ldexp(128.0 + mant, exp_field - 134);
  }
  return sign ? -mag : mag;
}

int fk_bf16_from_double(double value) {
  int sign = signbit(value) ? 0x8000 : 0;
  double mag = fabs(value);
  double rounded;
  int exp2;
  int mant;

  if (isnan(value)) {
    return sign | 0x7fc0;
  }
  if (isinf(value)) {
    return sign | 0x7f80;
  }
  rounded = quantize(mag, 7, -126);
  if (rounded >= ldexp(1.0, 128)) {
    return sign | 0x7f80;
  }
  if (rounded == 0.0) {
    return sign;
  }
  if (rounded < ldexp(1.0, -126)) {
    return sign | (int)ldexp(rounded, 133);
  }
  frexp(rounded, &exp2);
  exp2 -= 1;
  mant = (int)ldexp(rounded, 7 - exp2) - 128;
  return sign | ((exp2 + 127) << 7) | mant;
}

double fk_bf16_ulp(double value) {
  double mag = fabs(value);
  int exp2;

  if (isnan(mag) || isinf(mag)) {
    return INFINITY;
  }
  if (mag < ldexp(1.0, -126)) {
    return ldexp(1.0, -133);
  }
  frexp(mag, &exp2);
  return ldexp(1.0, exp2 - 1 - 7);
}

/* fingerprints: CRC-64 with the ECMA-182 polynomial, MSB first, zero init */

long long fk_crc64(const void *data, int bytes) {
  const uint64_t poly = 0x42F0E1EBA9EA3693ull;
  const unsigned char *byte = (const unsigned char *)data;
  uint64_t crc = 0;
  int i;
  int bit;

  for (i = 0; i < bytes; i++) {
    crc ^= (uint64_t)byte[i] << 56;
    for (bit = 0; bit < 8; bit++) {
      crc = (crc & 0x8000000000000000ull) ? (crc << 1) ^ poly : (crc << 1);
    }
  }
  return (long long)crc;
}

long long fk_fingerprint_block(const void *tokens) { return fk_crc64(tokens, 64); }

void fk_tok_clear(void) { memset(g_tok, 0, sizeof g_tok); }

void fk_tok_set(int index, int token_id) {
  if (index >= 0 && index < FK_MAX_TOKENS) {
    g_tok[index] = (uint32_t)token_id;
  }
}

int fk_tok_get(int index) {
  if (index < 0 || index >= FK_MAX_TOKENS) {
    return 0;
  }
  return (int)g_tok[index];
}

static void block_bytes(int block, unsigned char *bytes) {
  int i;
  uint32_t token;

  for (i = 0; i < FK_PAGE_TOKENS; i++) {
    token = g_tok[block * FK_PAGE_TOKENS + i];
    bytes[4 * i] = (unsigned char)(token & 0xff);
    bytes[4 * i + 1] = (unsigned char)((token >> 8) & 0xff);
    bytes[4 * i + 2] = (unsigned char)((token >> 16) & 0xff);
    bytes[4 * i + 3] = (unsigned char)((token >> 24) & 0xff);
  }
}

long long fk_tok_fingerprint(int block) {
  unsigned char bytes[64];

  if (block < 0 || block >= FK_MAX_BLOCKS) {
    return 0;
  }
  block_bytes(block, bytes);
  return fk_crc64(bytes, 64);
}

/* attention */

static int g_att_ctx;
static uint16_t g_att_q[FK_Q_HEADS][FK_HEAD_DIM];
static uint8_t g_att_k[FK_MAX_TOKENS][FK_HEAD_DIM];
static uint8_t g_att_v[FK_MAX_TOKENS][FK_HEAD_DIM];
static uint16_t g_att_k_scale[FK_MAX_BLOCKS];
static uint16_t g_att_v_scale[FK_MAX_BLOCKS];
static double g_att_out[FK_Q_HEADS][FK_HEAD_DIM];
static uint16_t g_att_out_bf16[FK_Q_HEADS][FK_HEAD_DIM];
static double g_att_vmax;
static int g_att_errors;
static double g_score[FK_MAX_TOKENS];
static double g_fp8_value[256];
static int g_fp8_ready;

static double fp8_value(int code) {
  int i;

  if (!g_fp8_ready) {
    for (i = 0; i < 256; i++) {
      g_fp8_value[i] = fk_fp8_to_double(i);
    }
    g_fp8_ready = 1;
  }
  return g_fp8_value[code & 0xff];
}

void fk_att_begin(int ctx_len) {
  if (ctx_len < 0) {
    ctx_len = 0;
  }
  if (ctx_len > FK_MAX_TOKENS) {
    ctx_len = FK_MAX_TOKENS;
  }
  g_att_ctx = ctx_len;
  g_att_errors = 0;
  g_att_vmax = 0.0;
  memset(g_att_q, 0, sizeof g_att_q);
  memset(g_att_out, 0, sizeof g_att_out);
  memset(g_att_out_bf16, 0, sizeof g_att_out_bf16);
}

void fk_att_set_q(int q_head, int dim, int bf16) {
  if (q_head >= 0 && q_head < FK_Q_HEADS && dim >= 0 && dim < FK_HEAD_DIM) {
    g_att_q[q_head][dim] = (uint16_t)bf16;
  }
}

void fk_att_set_q_beat(int beat, const void *data) {
  const unsigned char *byte = (const unsigned char *)data;
  int i;
  int element;

  if (beat < 0 || beat >= 32) {
    return;
  }
  for (i = 0; i < 32; i++) {
    element = beat * 32 + i;
    g_att_q[element / FK_HEAD_DIM][element % FK_HEAD_DIM] = (uint16_t)(byte[2 * i] | (byte[2 * i + 1] << 8));
  }
}

void fk_att_set_kv(int token, int dim, int k_fp8, int v_fp8) {
  if (token >= 0 && token < FK_MAX_TOKENS && dim >= 0 && dim < FK_HEAD_DIM) {
    g_att_k[token][dim] = (uint8_t)k_fp8;
    g_att_v[token][dim] = (uint8_t)v_fp8;
  }
}

void fk_att_set_chunk(int token, int chunk, const void *data) {
  const unsigned char *byte = (const unsigned char *)data;
  int i;

  if (token < 0 || token >= FK_MAX_TOKENS || chunk < 0 || chunk >= 4) {
    return;
  }
  for (i = 0; i < 32; i++) {
    g_att_k[token][32 * chunk + i] = byte[i];
    g_att_v[token][32 * chunk + i] = byte[32 + i];
  }
}

void fk_att_set_block_scales(int block, int k_scale_bf16, int v_scale_bf16) {
  if (block >= 0 && block < FK_MAX_BLOCKS) {
    g_att_k_scale[block] = (uint16_t)k_scale_bf16;
    g_att_v_scale[block] = (uint16_t)v_scale_bf16;
  }
}

/* compensated sum, so the reference does not depend on the order of terms */
static double sum_neumaier(const double *term, int count, int stride) {
  double sum = 0.0;
  double comp = 0.0;
  double t;
  int i;

  for (i = 0; i < count; i++) {
    double x = term[(long)i * stride];
    t = sum + x;
    if (fabs(sum) >= fabs(x)) {
      comp += (sum - t) + x;
    } else {
      comp += (x - t) + sum;
    }
    sum = t;
  }
  return sum + comp;
}

void fk_att_run(void) {
  static double prod[FK_HEAD_DIM];
  static double weight[FK_MAX_TOKENS];
  static double k_scale[FK_MAX_BLOCKS];
  static double v_scale[FK_MAX_BLOCKS];
  const double inv_sqrt_dim = 1.0 / sqrt((double)FK_HEAD_DIM);
  double qval[FK_HEAD_DIM];
  double kval;
  double top;
  double denom;
  int saturated;
  int head;
  int token;
  int dim;

  for (token = 0; token < blocks_of(g_att_ctx); token++) {
    k_scale[token] = fk_bf16_to_double(g_att_k_scale[token]);
    v_scale[token] = fk_bf16_to_double(g_att_v_scale[token]);
  }

  /* row bound */
  g_att_vmax = 0.0;
  for (token = 0; token < g_att_ctx; token++) {
    for (dim = 0; dim < FK_HEAD_DIM; dim++) {
      double value = fabs(fp8_value(g_att_v[token][dim]) * v_scale[token / FK_PAGE_TOKENS]);
      if (value > g_att_vmax) {
        g_att_vmax = value;
      }
    }
  }

  for (head = 0; head < FK_Q_HEADS; head++) {
    if (g_att_ctx == 0) {
      for (dim = 0; dim < FK_HEAD_DIM; dim++) {
        g_att_out[head][dim] = 0.0;
        g_att_out_bf16[head][dim] = 0;
      }
      continue;
    }

    /* scores */
    for (dim = 0; dim < FK_HEAD_DIM; dim++) {
      qval[dim] = fk_bf16_to_double(g_att_q[head][dim]);
    }
    top = -INFINITY;
    for (token = 0; token < g_att_ctx; token++) {
      for (dim = 0; dim < FK_HEAD_DIM; dim++) {
        kval = fp8_value(g_att_k[token][dim]);
        prod[dim] = qval[dim] * kval;
      }
      g_score[token] = sum_neumaier(prod, FK_HEAD_DIM, 1) * k_scale[token / FK_PAGE_TOKENS] * inv_sqrt_dim;
      if (g_score[token] > top) {
        top = g_score[token];
      }
    }

    /* softmax weights, over saturated base-2 scores once any score leaves the range */
    saturated = 0;
    for (token = 0; token < g_att_ctx; token++) {
      if (fabs(g_score[token] * LOG2_E) > FK_SCORE_LIMIT) {
        saturated = 1;
      }
    }
    if (saturated) {
      top = -INFINITY;
      for (token = 0; token < g_att_ctx; token++) {
        g_score[token] = fmax(-FK_SCORE_LIMIT, fmin(FK_SCORE_LIMIT, g_score[token] * LOG2_E));
        top = fmax(top, g_score[token]);
      }
      for (token = 0; token < g_att_ctx; token++) {
        weight[token] = exp2(g_score[token] - top);
      }
    } else {
      for (token = 0; token < g_att_ctx; token++) {
        weight[token] = exp(g_score[token] - top);
      }
    }
    denom = sum_neumaier(weight, g_att_ctx, 1);

    /* output */
    for (dim = 0; dim < FK_HEAD_DIM; dim++) {
      static double term[FK_MAX_TOKENS];
      for (token = 0; token < g_att_ctx; token++) {
        term[token] = weight[token] * (fp8_value(g_att_v[token][dim]) * v_scale[token / FK_PAGE_TOKENS]);
      }
      g_att_out[head][dim] = sum_neumaier(term, g_att_ctx, 1) / denom;
      g_att_out_bf16[head][dim] = (uint16_t)fk_bf16_from_double(g_att_out[head][dim]);
    }
  }
}

double fk_att_out(int q_head, int dim) {
  if (q_head < 0 || q_head >= FK_Q_HEADS || dim < 0 || dim >= FK_HEAD_DIM) {
    return NAN;
  }
  return g_att_out[q_head][dim];
}

int fk_att_out_bf16(int q_head, int dim) {
  if (q_head < 0 || q_head >= FK_Q_HEADS || dim < 0 || dim >= FK_HEAD_DIM) {
    return 0x7fc0;
  }
  return g_att_out_bf16[q_head][dim];
}

double fk_att_bound(int q_head, int dim) {
  double ulp_bound;
  double row_bound;

  if (q_head < 0 || q_head >= FK_Q_HEADS || dim < 0 || dim >= FK_HEAD_DIM) {
    return NAN;
  }
  if (g_att_ctx == 0) {
    return 0.0;
  }
  ulp_bound = 2.0 * fk_bf16_ulp(g_att_out[q_head][dim]);
  row_bound = ldexp(g_att_vmax, -12);
  return ulp_bound > row_bound ? ulp_bound : row_bound;
}

int fk_att_check(int q_head, int dim, int got_bf16) {
  double got;
  double ref;
  int pass;

  if (q_head < 0 || q_head >= FK_Q_HEADS || dim < 0 || dim >= FK_HEAD_DIM) {
    g_att_errors++;
    return 0;
  }
  if (g_att_ctx == 0) {
    pass = (got_bf16 & 0xffff) == 0;
  } else {
    got = fk_bf16_to_double(got_bf16 & 0xffff);
    ref = g_att_out[q_head][dim];
    pass = !isnan(got) && !isnan(ref) && fabs(got - ref) <= fk_att_bound(q_head, dim);
  }
  if (!pass) {
    g_att_errors++;
  }
  return pass;
}

int fk_att_check_beat(int beat, const void *data) {
  const unsigned char *byte = (const unsigned char *)data;
  int failures = 0;
  int i;
  int element;

  if (beat < 0 || beat >= 32) {
    g_att_errors++;
    return 32;
  }
  for (i = 0; i < 32; i++) {
    element = beat * 32 + i;
    if (!fk_att_check(element / FK_HEAD_DIM, element % FK_HEAD_DIM, byte[2 * i] | (byte[2 * i + 1] << 8))) {
      failures++;
    }
  }
  return failures;
}

int fk_att_errors(void) { return g_att_errors; }

int fk_att_compute(int ctx_len, const unsigned short *q, const unsigned char *k, const unsigned char *v,
                   const unsigned short *k_scale, const unsigned short *v_scale, double *out,
                   unsigned short *out_bf16) {
  int token;
  int dim;
  int head;

  if (ctx_len < 0 || ctx_len > FK_MAX_TOKENS) {
    return 1;
  }
  fk_att_begin(ctx_len);
  for (head = 0; head < FK_Q_HEADS; head++) {
    for (dim = 0; dim < FK_HEAD_DIM; dim++) {
      g_att_q[head][dim] = q[head * FK_HEAD_DIM + dim];
    }
  }
  for (token = 0; token < ctx_len; token++) {
    for (dim = 0; dim < FK_HEAD_DIM; dim++) {
      g_att_k[token][dim] = k[token * FK_HEAD_DIM + dim];
      g_att_v[token][dim] = v[token * FK_HEAD_DIM + dim];
    }
  }
  for (token = 0; token < blocks_of(ctx_len); token++) {
    g_att_k_scale[token] = k_scale[token];
    g_att_v_scale[token] = v_scale[token];
  }
  fk_att_run();
  for (head = 0; head < FK_Q_HEADS; head++) {
    for (dim = 0; dim < FK_HEAD_DIM; dim++) {
      if (out) {
        out[head * FK_HEAD_DIM + dim] = g_att_out[head][dim];
      }
      if (out_bf16) {
        out_bf16[head * FK_HEAD_DIM + dim] = g_att_out_bf16[head][dim];
      }
    }
  }
  return 0;
}

/* page states */

static int derive_state(int page) {
  const page_rec_t *rec = &g_page[page];

  if (rec->pins > 0) {
    return FK_PS_PINNED;
  }
  if (rec->refs > 0) {
    return FK_PS_REFERENCED;
  }
  if (rec->on_lru) {
    return FK_PS_EVICTABLE;
  }
  return FK_PS_FREE;
}

static void restate(int page) {
  int state = derive_state(page);

  if (state != g_state[page]) {
    g_count[g_state[page]]--;
    g_count[state]++;
    g_state[page] = state;
  }
}

/* lru list */
static void lru_insert(int page) {
  page_rec_t *rec = &g_page[page];

  if (rec->on_lru) {
    internal_error("lru insert of a listed page", page, 0);
    return;
  }
  rec->on_lru = 1;
  rec->lru_prev = g_lru_tail;
  rec->lru_next = NIL;
  if (g_lru_tail != NIL) {
    g_page[g_lru_tail].lru_next = page;
  } else {
    g_lru_head = page;
  }
  g_lru_tail = page;
  g_lru_len++;
}

/* an unfilled leaf that a command leaves unreferenced goes to the head, to be evicted next */
static void lru_insert_head(int page) {
  page_rec_t *rec = &g_page[page];

  if (rec->on_lru) {
    internal_error("lru insert of a listed page", page, 0);
    return;
  }
  rec->on_lru = 1;
  rec->lru_prev = NIL;
  rec->lru_next = g_lru_head;
  if (g_lru_head != NIL) {
    g_page[g_lru_head].lru_prev = page;
  } else {
    g_lru_tail = page;
  }
  g_lru_head = page;
  g_lru_len++;
}

static void lru_unlink(int page) {
  page_rec_t *rec = &g_page[page];

  if (!rec->on_lru) {
    return;
  }
  if (rec->lru_prev != NIL) {
    g_page[rec->lru_prev].lru_next = rec->lru_next;
  } else {
    g_lru_head = rec->lru_next;
  }
  if (rec->lru_next != NIL) {
    g_page[rec->lru_next].lru_prev = rec->lru_prev;
  } else {
    g_lru_tail = rec->lru_prev;
  }
  rec->on_lru = 0;
  rec->lru_prev = NIL;
  rec->lru_next = NIL;
  g_lru_len--;
}

/* node table: two banks of 4-way sets */
static uint32_t node_key(int domain, int parent) {
  uint32_t key = (uint32_t)(domain & 0x3f) << 17;

  return parent == ROOT ? key | (1u << 16) : key | (uint32_t)(parent & 0xffff);
}

/* the key folded below the domain's part, the low DOMAIN_SPLIT bits of the domain on top */
static int fold(uint32_t value) {
  int width = g_set_bits - g_domain_split;
  uint32_t result = 0;
  int shift;

  for (shift = 0; shift < 32; shift += width) {
    result ^= (value >> shift) & ((1u << width) - 1);
  }
  return (int)result;
}

static void node_sets(int domain, int parent, uint64_t fingerprint, int *set) {
  uint32_t key = node_key(domain, parent);
  int width = g_set_bits - g_domain_split;
  int part = (domain & ((1 << g_domain_split) - 1)) << width;

  set[0] = part | fold((uint32_t)fingerprint ^ key);
  set[1] = part | fold((uint32_t)(fingerprint >> 32) ^ (key << 9));
}

static int node_matches(int page, int domain, int parent, uint64_t fingerprint) {
  const page_rec_t *rec = &g_page[page];
  return rec->node && rec->domain == domain && rec->parent == parent && rec->fingerprint == fingerprint;
}

static int node_find(int domain, int parent, uint64_t fingerprint) {
  int set[2];
  int bank;
  int way;
  int page;

  node_sets(domain, parent, fingerprint, set);
  for (bank = 0; bank < 2; bank++) {
    for (way = 0; way < WAYS; way++) {
      page = g_table[bank][set[bank]][way];
      if (page != NIL && node_matches(page, domain, parent, fingerprint)) {
        return page;
      }
    }
  }
  return NIL;
}

static int free_ways(int bank, int set) {
  int way;
  int count = 0;

  for (way = 0; way < WAYS; way++) {
    if (g_table[bank][set][way] == NIL) {
      count++;
    }
  }
  return count;
}

static int node_insert(int page, int domain, int parent, uint64_t fingerprint) {
  page_rec_t *rec = &g_page[page];
  int set[2];
  int free0;
  int free1;
  int bank;
  int way;

  node_sets(domain, parent, fingerprint, set);
  free0 = free_ways(0, set[0]);
  free1 = free_ways(1, set[1]);
  if (free0 == 0 && free1 == 0) {
    return 0;
  }
  bank = free1 > free0 ? 1 : 0;
  for (way = 0; g_table[bank][set[bank]][way] != NIL; way++) {
  }
  g_table[bank][set[bank]][way] = page;
  rec->node = 1;
  rec->filled = 0;
  rec->domain = domain;
  rec->parent = parent;
  rec->fingerprint = fingerprint;
  rec->bank = bank;
  rec->set = set[bank];
  rec->way = way;
  if (parent != ROOT) {
    g_page[parent].children++;
  }
  g_nodes++;
  return 1;
}

static void node_remove(int page) {
  page_rec_t *rec = &g_page[page];

  if (g_table[rec->bank][rec->set][rec->way] != page) {
    internal_error("node missing from the table", page, 0);
  } else {
    g_table[rec->bank][rec->set][rec->way] = NIL;
  }
  if (rec->parent != ROOT) {
    g_page[rec->parent].children--;
  }
  rec->node = 0;
  rec->filled = 0;
  rec->parent = ROOT;
  g_nodes--;
}

/* free pages */
static void unbind(int page) {
  if (g_m2d[page] != NIL) {
    g_d2m[g_m2d[page]] = NIL;
    g_m2d[page] = NIL;
  }
}

static void free_add(int page) {
  g_free_pos[page] = g_free_len;
  g_free_list[g_free_len++] = page;
}

static void free_remove(int page) {
  int pos = g_free_pos[page];
  int last = g_free_list[--g_free_len];

  g_free_list[pos] = last;
  g_free_pos[last] = pos;
  g_free_pos[page] = NIL;
}

static void free_push(int page) {
  page_rec_t *rec = &g_page[page];

  if (rec->refs || rec->pins || rec->children || rec->node || rec->on_lru) {
    internal_error("page freed while in use", page, rec->refs);
  }
  free_add(page);
  rec->poisoned = 0;
  memset(rec->tokens, 0, sizeof rec->tokens);
  unbind(page);
  restate(page);
}

/* set while a failed PREFIX releases its blocks, the only release that removes unfilled nodes */
static int g_release_removes;

/* an unfilled node never hits, so a release that leaves one without reference, pin or child
   removes it; its parent is not removed with it */
static void unfilled_remove(int page) {
  page_rec_t *rec;

  if (page == ROOT) {
    return;
  }
  rec = &g_page[page];
  if (!rec->node || rec->filled || rec->refs || rec->pins || rec->children) {
    return;
  }
  lru_unlink(page);
  node_remove(page);
  rec->gen = (rec->gen + 1) & 0xff;
  free_push(page);
}

static void evict_head(void) {
  int page = g_lru_head;
  page_rec_t *rec;

  if (page == NIL) {
    return;
  }
  rec = &g_page[page];
  if (rec->children != 0) {
    internal_error("lru head is not a leaf", page, rec->children);
  }
  lru_unlink(page);
  if (rec->node) {
    node_remove(page);
  }
  rec->gen = (rec->gen + 1) & 0xff;
  g_evictions++;
  free_push(page);
}

/* the watermarks give hysteresis; the lookup reserve is a floor kept at all times */
static void background_evict(void) {
  int target = g_free_len < g_low_watermark ? g_high_watermark : 0;

  if (g_lazy_eviction) {
    return;
  }

  if (target < g_lookup_reserve) {
    target = g_lookup_reserve;
  }
  while (g_free_len < target && g_lru_len > 0) {
    evict_head();
  }
}

/* engine pages given by the testbench for the command about to be applied */
static int hint_for(int seq, int block) {
  int i;

  for (i = 0; i < g_hints; i++) {
    if (g_hint_seq[i] == seq && g_hint_block[i] == block) {
      return g_hint_page[i];
    }
  }
  return NIL;
}

/* the slots' staged pages and the command spare, never given to commands */
#define HELD_PAGES 17

/* pages a command can still obtain, by taking or by evicting */
static int command_pages(void) {
  int pages = g_free_len + g_lru_len - HELD_PAGES;
  return pages > 0 ? pages : 0;
}

static int take_page(int page, int tenant) {
  page_rec_t *rec = &g_page[page];

  free_remove(page);
  if (!g_touched[page]) {
    g_touched[page] = 1;
    g_touched_count++;
  }
  rec->refs = 1;
  rec->pins = 0;
  rec->children = 0;
  rec->owner = tenant;
  rec->node = 0;
  rec->filled = 0;
  rec->poisoned = 0;
  restate(page);
  return page;
}

static int alloc_page(int tenant, int seq, int block, int lookup) {
  int hint = hint_for(seq, block);

  /* the engine's background eviction has already reached the hinted page */
  if (g_lazy_eviction && hint >= 0 && hint < g_pages && g_page[hint].on_lru) {
    while (g_page[hint].on_lru) {
      evict_head();
    }
  }
  if (g_free_len + g_lru_len == 0) {
    return NIL;
  }
  if (hint >= 0 && hint < g_pages) {
    if (g_state[hint] != FK_PS_FREE && hint == g_lru_head) {
      evict_head();
    }
    if (g_state[hint] == FK_PS_FREE) {
      take_page(hint, tenant);
      unbind(hint);
      if (g_d2m[hint] != NIL) {
        unbind(g_d2m[hint]);
      }
      g_m2d[hint] = hint;
      g_d2m[hint] = hint;
      return hint;
    }
    internal_error("engine allocated a page that is not free in the model", hint, g_state[hint]);
  }
  /* a command leaves the lookup reserve alone while it can evict, and a miss evicts once nothing is free */
  if ((g_free_len == 0 || (!lookup && g_free_len <= g_lookup_reserve)) && g_lru_len > 0) {
    evict_head();
  }
  if (g_free_len == 0) {
    internal_error("allocation with no page available", tenant, 0);
    return NIL;
  }
  return take_page(g_free_list[g_free_len - 1], tenant);
}

/* a page whose last reference and pin have gone */
static void release_check(int page) {
  page_rec_t *rec = &g_page[page];

  if (rec->refs < 0 || rec->pins < 0) {
    internal_error("reference or pin count below zero", page, rec->refs);
  }
  if (rec->refs == 0 && rec->pins == 0) {
    if (g_release_removes && rec->node && !rec->filled && rec->children == 0) {
      unfilled_remove(page);
    } else if (rec->node && !rec->filled && rec->children == 0) {
      lru_insert_head(page);
      restate(page);
    } else if (rec->node) {
      lru_insert(page);
      restate(page);
    } else {
      free_push(page);
    }
  } else {
    restate(page);
  }
}

static void page_ref(int page) {
  g_page[page].refs++;
  lru_unlink(page);
  restate(page);
}

static void page_deref(int page) {
  g_page[page].refs--;
  release_check(page);
}

static void page_pin(int page) {
  g_page[page].pins++;
  lru_unlink(page);
  restate(page);
}

static void page_unpin(int page) {
  g_page[page].pins--;
  release_check(page);
}

/* usage charges, once per distinct tenant and page */
static void charge_add(int tenant, int page) {
  if (g_charge[tenant][page]++ == 0) {
    g_usage[tenant]++;
  }
}

static void charge_sub(int tenant, int page) {
  if (g_charge[tenant][page] == 0) {
    internal_error("charge below zero", tenant, page);
    return;
  }
  if (--g_charge[tenant][page] == 0) {
    g_usage[tenant]--;
  }
}

static int charge_check(int tenant, int charge) {
  long long over = 0;
  long long reserves = 0;
  int t;

  if (charge <= 0) {
    return FK_ST_OK;
  }
  if ((long long)g_usage[tenant] + g_held_charges[tenant] + charge > g_cfg[tenant].quota) {
    return FK_ST_QUOTA;
  }
  for (t = 0; t < g_tenants; t++) {
    long long usage = g_usage[t] + g_held_charges[t] + (t == tenant ? charge : 0);
    reserves += g_cfg[t].reserve;
    if (usage > g_cfg[t].reserve) {
      over += usage - g_cfg[t].reserve;
    }
  }
  return over <= (long long)g_pages - HELD_PAGES - reserves ? FK_ST_OK : FK_ST_NO_SPACE;
}

/* block-table mappings */
static void map_block(seq_rec_t *seq, int block, int page) {
  seq->bt[block] = page;
  charge_add(seq->owner, page);
}

static int pinned_blocks(const seq_rec_t *seq) { return blocks_of(seq->pinned_len); }

/* remap a block to a page that already holds its reference; the pin follows */
static void remap_block(seq_rec_t *seq, int block, int page) {
  int old = seq->bt[block];

  seq->bt[block] = page;
  if (block < pinned_blocks(seq)) {
    page_pin(page);
    if (old != NIL) {
      page_unpin(old);
    }
  }
}

/* setup */

int fk_model_init(int build) {
  int page;
  int t;
  int bank;
  int set;
  int way;

  g_build = build == FK_BUILD_SMALL ? FK_BUILD_SMALL : FK_BUILD_LARGE;
  g_pages = g_build == FK_BUILD_LARGE ? 65536 : 16384;
  g_seqs = g_build == FK_BUILD_LARGE ? 1024 : 256;
  g_tenants = g_build == FK_BUILD_LARGE ? 64 : 16;
  g_sets = g_pages / 8;
  g_set_bits = g_build == FK_BUILD_LARGE ? 13 : 11;
  g_domain_split = 0;
  g_heads = 1;
  g_low_watermark = 64;
  g_high_watermark = 128;
  g_lookup_reserve = 16;
  g_lazy_eviction = 0;

  memset(g_page, 0, sizeof g_page);
  g_free_len = 0;
  for (page = MAX_PAGES - 1; page >= 0; page--) {
    g_page[page].parent = ROOT;
    g_page[page].lru_prev = NIL;
    g_page[page].lru_next = NIL;
    g_state[page] = FK_PS_FREE;
    g_m2d[page] = NIL;
    g_d2m[page] = NIL;
    g_touched[page] = 0;
    g_free_pos[page] = NIL;
    if (page < g_pages) {
      free_add(page);
    }
  }
  memset(g_count, 0, sizeof g_count);
  g_count[FK_PS_FREE] = g_pages;
  g_touched_count = 0;
  g_lru_head = NIL;
  g_lru_tail = NIL;
  g_lru_len = 0;
  for (bank = 0; bank < 2; bank++) {
    for (set = 0; set < MAX_SETS; set++) {
      for (way = 0; way < WAYS; way++) {
        g_table[bank][set][way] = NIL;
      }
    }
  }
  g_nodes = 0;
  g_evictions = 0;

  memset(g_seq, 0, sizeof g_seq);
  for (t = 0; t < MAX_SEQS; t++) {
    g_seq[t].anchor = FK_NO_PAGE;
    for (page = 0; page < FK_MAX_BLOCKS; page++) {
      g_seq[t].bt[page] = NIL;
    }
  }
  memset(g_usage, 0, sizeof g_usage);
  memset(g_tenant_pins, 0, sizeof g_tenant_pins);
  memset(g_held_charges, 0, sizeof g_held_charges);
  memset(g_charge, 0, sizeof g_charge);
  memset(g_teardown, 0, sizeof g_teardown);
  for (t = 0; t < MAX_TENANTS; t++) {
    g_cfg[t].weight = 1;
    g_cfg[t].quota = 0;
    g_cfg[t].reserve = 0;
    g_cfg[t].domain = t;
    g_cfg[t].pin_budget = 0;
  }
  g_hints = 0;
  g_cmd_address = 0;
  g_stop_block = NIL;
  g_stop_status = FK_ST_OK;
  g_cpl_status = FK_ST_OK;
  g_cpl_hits = 0;
  g_cpl_anchor = FK_NO_PAGE;
  g_cpl_opcode = 0;
  g_error[0] = 0;
  g_internal_errors = 0;
  return 0;
}

void fk_cfg_global(int heads, int low_watermark, int high_watermark, int lookup_reserve) {
  g_heads = heads;
  g_low_watermark = low_watermark;
  g_high_watermark = high_watermark;
  g_lookup_reserve = lookup_reserve;
}

void fk_cfg_domain_split(int split) { g_domain_split = split; }

void fk_cfg_eviction(int lazy) { g_lazy_eviction = lazy != 0; }

int fk_evict_to(int free_pages) {
  while (g_free_len < free_pages && g_lru_len > 0) {
    evict_head();
  }
  if (g_free_len != free_pages) {
    set_error("free pages after eviction differ from the engine", g_free_len, free_pages);
    return 1;
  }
  return 0;
}

void fk_cfg_tenant(int tenant, int weight, int quota, int reserve, int domain, int pin_budget) {
  if (tenant < 0 || tenant >= MAX_TENANTS) {
    return;
  }
  g_cfg[tenant].weight = weight;
  g_cfg[tenant].quota = quota;
  g_cfg[tenant].reserve = reserve;
  g_cfg[tenant].domain = domain;
  g_cfg[tenant].pin_budget = pin_budget;
}

int fk_num_pages(void) { return g_pages; }

int fk_num_seqs(void) { return g_seqs; }

int fk_num_tenants(void) { return g_tenants; }

/* commands */

static int drafts_of(const seq_rec_t *seq) { return seq->spec_len - seq->len; }

static void spec_add(seq_rec_t *seq, int block, int new_page, int old_page, int old_valid) {
  int i;

  for (i = 0; i < SPEC_ENTRIES; i++) {
    if (!seq->spec[i].valid) {
      seq->spec[i].valid = 1;
      seq->spec[i].block = block;
      seq->spec[i].new_page = new_page;
      seq->spec[i].old_page = old_page;
      seq->spec[i].old_valid = old_valid;
      return;
    }
  }
  internal_error("speculative record full", block, new_page);
}

static int copy_needed(const seq_rec_t *seq) {
  int last = seq->spec_len / FK_PAGE_TOKENS;
  return seq->spec_len % FK_PAGE_TOKENS != 0 && g_page[seq->bt[last]].refs > 1;
}

static int append_charge(const seq_rec_t *seq, long long count) {
  return blocks_of(seq->spec_len + (int)count) - blocks_of(seq->spec_len) + copy_needed(seq);
}

static int cmd_append(seq_rec_t *seq, int seq_index, int tenant, int count, int speculative) {
  int old_len = seq->spec_len;
  int new_len = old_len + count;
  int last_block = old_len / FK_PAGE_TOKENS;
  int block;
  int page;

  if (command_pages() < append_charge(seq, count)) {
    return FK_ST_NO_SPACE;
  }

  /* copy on write of a shared, partly filled last page */
  if (copy_needed(seq)) {
    int old = seq->bt[last_block];
    page = alloc_page(tenant, seq_index, last_block, 0);
    memcpy(g_page[page].tokens, g_page[old].tokens, sizeof g_page[page].tokens);
    charge_add(seq->owner, page);
    remap_block(seq, last_block, page);
    if (speculative) {
      spec_add(seq, last_block, page, old, 1);
    } else {
      charge_sub(seq->owner, old);
      page_deref(old);
    }
  }

  /* new blocks */
  for (block = blocks_of(old_len); block < blocks_of(new_len); block++) {
    page = alloc_page(tenant, seq_index, block, 0);
    map_block(seq, block, page);
    if (speculative) {
      spec_add(seq, block, page, NIL, 0);
    }
  }

  seq->spec_len = new_len;
  if (!speculative) {
    seq->len = new_len;
  }
  return FK_ST_OK;
}

static void cmd_commit(seq_rec_t *seq, int count) {
  int new_len = seq->len + count;
  int i;

  for (i = 0; i < SPEC_ENTRIES; i++) {
    spec_entry_t *entry = &seq->spec[i];
    int first = entry->block * FK_PAGE_TOKENS;
    int kept;

    if (!entry->valid) {
      continue;
    }

    /* a block is kept when it holds an accepted draft */
    kept = new_len > (seq->len > first ? seq->len : first);
    if (kept) {
      if (entry->old_valid) {
        charge_sub(seq->owner, entry->old_page);
        page_deref(entry->old_page);
      }
    } else {
      if (entry->old_valid) {
        remap_block(seq, entry->block, entry->old_page);
      } else {
        seq->bt[entry->block] = NIL;
      }
      charge_sub(seq->owner, entry->new_page);
      page_deref(entry->new_page);
    }
    entry->valid = 0;
  }
  seq->len = new_len;
  seq->spec_len = new_len;
}

/* drop the pins, roll back the drafts, then release from the last block to the first; the sequence stays open */
static void release_blocks(seq_rec_t *seq) {
  int block;
  int page;

  for (block = pinned_blocks(seq) - 1; block >= 0; block--) {
    g_page[seq->bt[block]].pins--;
    g_tenant_pins[seq->owner]--;
    restate(seq->bt[block]);
  }
  seq->pinned_len = 0;
  cmd_commit(seq, 0);
  for (block = blocks_of(seq->spec_len) - 1; block >= 0; block--) {
    page = seq->bt[block];
    if (page == NIL) {
      internal_error("unmapped block inside the length", block, 0);
      continue;
    }
    seq->bt[block] = NIL;
    charge_sub(seq->owner, page);
    page_deref(page);
  }
  seq->len = 0;
  seq->spec_len = 0;
  seq->anchor = FK_NO_PAGE;
  seq->anchor_depth = 0;
}

static void release_sequence(seq_rec_t *seq) {
  release_blocks(seq);
  seq->open = 0;
}

static void cmd_fork(const seq_rec_t *src, seq_rec_t *dst) {
  int block;

  for (block = 0; block < blocks_of(src->spec_len); block++) {
    map_block(dst, block, src->bt[block]);
    page_ref(src->bt[block]);
  }
  dst->len = src->len;
  dst->spec_len = src->spec_len;
  dst->pinned_len = 0;
  dst->anchor = src->anchor;
  dst->anchor_depth = src->anchor_depth;
}

static void cmd_pin(seq_rec_t *seq, int tenant, int count) {
  int old_blocks = pinned_blocks(seq);
  int new_blocks = blocks_of(count);
  int block;

  for (block = old_blocks - 1; block >= new_blocks; block--) {
    page_unpin(seq->bt[block]);
    g_tenant_pins[tenant]--;
  }
  for (block = old_blocks; block < new_blocks; block++) {
    page_pin(seq->bt[block]);
    g_tenant_pins[tenant]++;
  }
  seq->pinned_len = count;
}

static int header_matches(int page, int block) {
  int i;

  if (g_page[page].poisoned) {
    return 0;
  }
  for (i = 0; i < FK_PAGE_TOKENS; i++) {
    if (g_page[page].tokens[i] != g_tok[block * FK_PAGE_TOKENS + i]) {
      return 0;
    }
  }
  return 1;
}

/* the deepest inserted node first, so each removed node has no child left */
static void prefix_unwind(seq_rec_t *seq, const int *inserted, int count) {
  while (count > 0) {
    node_remove(inserted[--count]);
  }
  g_release_removes = 1;
  release_blocks(seq);
  g_release_removes = 0;
}

static int cmd_prefix(seq_rec_t *seq, int seq_index, int tenant, int tokens) {
  static int inserted[FK_MAX_BLOCKS];
  int inserts = 0;
  int domain = g_cfg[tenant].domain;
  int full = tokens / FK_PAGE_TOKENS;
  int total = blocks_of(tokens);
  int hits = 0;
  int parent = ROOT;
  int inserting = 1;
  int block;
  int page;
  int i;

  /* hits up to the first miss */
  for (block = 0; block < full; block++) {
    if (block == g_stop_block) {
      g_release_removes = 1;
      release_blocks(seq);
      g_release_removes = 0;
      return g_stop_status;
    }
    page = node_find(domain, parent, (uint64_t)fk_tok_fingerprint(block));
    if (page == NIL || !g_page[page].filled || !header_matches(page, block)) {
      break;
    }
    page_ref(page);
    map_block(seq, block, page);
    seq->len = block * FK_PAGE_TOKENS + FK_PAGE_TOKENS;
    seq->spec_len = seq->len;
    parent = page;
    hits++;
  }
  seq->anchor = hits > 0 ? parent : FK_NO_PAGE;
  seq->anchor_depth = hits;

  /* misses allocate, and insert until the first block that cannot be */
  for (block = hits; block < total; block++) {
    page = block == g_stop_block ? NIL : alloc_page(tenant, seq_index, block, 1);
    if (page == NIL) {
      prefix_unwind(seq, inserted, inserts);
      return block == g_stop_block ? g_stop_status : FK_ST_NO_SPACE;
    }
    for (i = 0; i < FK_PAGE_TOKENS; i++) {
      int index = block * FK_PAGE_TOKENS + i;
      g_page[page].tokens[i] = index < tokens ? g_tok[index] : 0;
    }
    map_block(seq, block, page);
    seq->spec_len = block * FK_PAGE_TOKENS + FK_PAGE_TOKENS;
    seq->len = seq->spec_len;
    if (inserting && block < full) {
      uint64_t fingerprint = (uint64_t)fk_tok_fingerprint(block);
      if (block == g_held_block || node_find(domain, parent, fingerprint) != NIL ||
          !node_insert(page, domain, parent, fingerprint)) {
        inserting = 0;
      } else {
        inserted[inserts++] = page;
        parent = page;
      }
    } else {
      inserting = 0;
    }
    background_evict();
  }

  seq->len = tokens;
  seq->spec_len = tokens;
  g_cpl_hits = hits;
  g_cpl_anchor = seq->anchor;
  return FK_ST_OK;
}

static int seq_owned(int tenant, int seq) {
  return seq >= 0 && seq < g_seqs && g_seq[seq].open && g_seq[seq].owner == tenant;
}

static int do_cmd(int tenant, int opcode, int flags, int seq, int seq_dst, long long count) {
  int speculative = (flags & FK_CMD_FLAG_SPECULATIVE) != 0;
  seq_rec_t *rec;
  seq_rec_t *dst = 0;
  int status;

  /* checks, first failure wins */
  if (tenant < 0 || tenant >= g_tenants) {
    return FK_ST_BAD_ARG;
  }
  if (opcode < FK_OP_OPEN || opcode > FK_OP_UNPIN) {
    return FK_ST_BAD_OPCODE;
  }
  if (g_teardown[tenant]) {
    return FK_ST_TORN_DOWN;
  }
  if (seq < 0 || seq >= g_seqs) {
    return FK_ST_BAD_SEQ;
  }
  rec = &g_seq[seq];
  if (opcode != FK_OP_OPEN && !seq_owned(tenant, seq)) {
    return FK_ST_BAD_SEQ;
  }
  if (opcode == FK_OP_FORK) {
    if (!seq_owned(tenant, seq_dst)) {
      return FK_ST_BAD_SEQ;
    }
    dst = &g_seq[seq_dst];
  }
  if ((opcode == FK_OP_OPEN && rec->open) || (opcode == FK_OP_PREFIX && rec->spec_len > 0) ||
      (opcode == FK_OP_FORK && dst->spec_len > 0)) {
    return FK_ST_BAD_STATE;
  }
  if ((opcode == FK_OP_COMMIT && (count < 0 || count > drafts_of(rec))) ||
      (opcode == FK_OP_PIN && count < rec->pinned_len) ||
      (opcode == FK_OP_UNPIN && (count < 0 || count > rec->pinned_len)) ||
      (opcode == FK_OP_PREFIX && (count == 0 || g_cmd_address % 64 != 0)) ||
      (opcode == FK_OP_FORK && seq_dst == seq)) {
    return FK_ST_BAD_ARG;
  }
  if (drafts_of(rec) > 0 &&
      (opcode == FK_OP_PREFIX || (opcode == FK_OP_APPEND && !speculative) || opcode == FK_OP_FORK)) {
    return FK_ST_DRAFTS_PENDING;
  }
  if ((opcode == FK_OP_APPEND && (count < 0 || rec->spec_len + count > FK_MAX_TOKENS ||
                                  (speculative && drafts_of(rec) + count > FK_MAX_DRAFTS))) ||
      (opcode == FK_OP_PREFIX && (count < 0 || count > FK_MAX_TOKENS)) ||
      (opcode == FK_OP_PIN && count > rec->len)) {
    return FK_ST_BAD_LENGTH;
  }
  if (opcode == FK_OP_PIN &&
      g_tenant_pins[tenant] + blocks_of((int)count) - pinned_blocks(rec) > g_cfg[tenant].pin_budget) {
    return FK_ST_PIN_BUDGET;
  }
  if (opcode == FK_OP_PREFIX) {
    status = charge_check(tenant, blocks_of((int)count));
  } else if (opcode == FK_OP_APPEND) {
    status = charge_check(tenant, append_charge(rec, count));
  } else {
    status = FK_ST_OK;
  }
  if (status != FK_ST_OK) {
    return status;
  }

  /* effects */
  switch (opcode) {
    case FK_OP_OPEN:
      memset(rec->spec, 0, sizeof rec->spec);
      rec->open = 1;
      rec->owner = tenant;
      rec->len = 0;
      rec->spec_len = 0;
      rec->pinned_len = 0;
      rec->anchor = FK_NO_PAGE;
      rec->anchor_depth = 0;
      return FK_ST_OK;
    case FK_OP_PREFIX:
      return cmd_prefix(rec, seq, tenant, (int)count);
    case FK_OP_APPEND:
      return cmd_append(rec, seq, tenant, (int)count, speculative);
    case FK_OP_COMMIT:
      cmd_commit(rec, (int)count);
      return FK_ST_OK;
    case FK_OP_FORK:
      cmd_fork(rec, dst);
      return FK_ST_OK;
    case FK_OP_FREE:
      release_sequence(rec);
      return g_free_read_error ? FK_ST_MEM_ERROR : FK_ST_OK;
    default:
      cmd_pin(rec, tenant, (int)count);
      return FK_ST_OK;
  }
}

int fk_cmd(int tenant, int opcode, int flags, int seq, int seq_dst, long long count) {
  g_cpl_hits = 0;
  g_cpl_anchor = FK_NO_PAGE;
  g_cpl_opcode = opcode;
  g_cpl_status = do_cmd(tenant, opcode, flags, seq, seq_dst, count);
  if (g_cpl_status != FK_ST_OK) {
    g_cpl_hits = 0;
    g_cpl_anchor = FK_NO_PAGE;
  }
  background_evict();
  g_hints = 0;
  g_cmd_address = 0;
  g_stop_block = NIL;
  g_free_read_error = 0;
  g_held_block = NIL;
  return g_cpl_status;
}

void fk_charge_hold(int tenant, int pages) {
  if (tenant >= 0 && tenant < MAX_TENANTS) {
    g_held_charges[tenant] += pages;
    if (g_held_charges[tenant] < 0) {
      internal_error("held charges below zero", tenant, g_held_charges[tenant]);
      g_held_charges[tenant] = 0;
    }
  }
}

void fk_prefix_key_held(int block) { g_held_block = block >= 0 ? block : NIL; }

void fk_free_read_error(void) { g_free_read_error = 1; }

void fk_cmd_set_address(long long address) { g_cmd_address = address; }

void fk_prefix_stop(int block, int status) {
  g_stop_block = block >= 0 ? block : NIL;
  g_stop_status = status;
}

int fk_hint_page(int seq, int block, int dut_page) {
  if (g_hints >= MAX_HINTS) {
    return 1;
  }
  g_hint_seq[g_hints] = seq;
  g_hint_block[g_hints] = block;
  g_hint_page[g_hints] = dut_page;
  g_hints++;
  return 0;
}

void fk_hint_clear(void) { g_hints = 0; }

int fk_cpl_status(void) { return g_cpl_status; }

int fk_cpl_hits(void) { return g_cpl_hits; }

int fk_cpl_anchor(void) { return g_cpl_anchor; }

int fk_cmd_check(int status, int hits, int dut_anchor) {
  if (status != g_cpl_status) {
    set_error("completion status differs", status, g_cpl_status);
    return 1;
  }
  if (hits != g_cpl_hits) {
    set_error("completion hits differ", hits, g_cpl_hits);
    return 1;
  }
  if (g_cpl_anchor == FK_NO_PAGE) {
    if (dut_anchor != FK_NO_PAGE) {
      set_error("completion anchor where none is expected", dut_anchor, 0);
      return 1;
    }
    return 0;
  }
  return fk_bind_page(g_cpl_anchor, dut_anchor);
}

void fk_teardown_start(int tenant) {
  if (tenant >= 0 && tenant < MAX_TENANTS) {
    g_teardown[tenant] = 1;
  }
}

int fk_teardown(int tenant) {
  int seq;
  int freed = 0;

  if (tenant < 0 || tenant >= MAX_TENANTS) {
    return 0;
  }
  for (seq = 0; seq < g_seqs; seq++) {
    if (g_seq[seq].open && g_seq[seq].owner == tenant) {
      release_sequence(&g_seq[seq]);
      freed++;
    }
  }
  g_teardown[tenant] = 0;
  background_evict();
  return freed;
}

/* packets */

int fk_pkt_type(int pkt_type) {
  return (pkt_type == FK_PKT_DECODE || pkt_type == FK_PKT_FILL) ? FK_ST_OK : FK_ST_BAD_TYPE;
}

static int page_protected(int page) {
  const page_rec_t *rec = &g_page[page];
  return (rec->node && rec->filled) || rec->refs > 1;
}

int fk_pkt_decode(int tenant, int seq, int head, int position, int ctx_len, int append) {
  const seq_rec_t *rec;
  int page;

  if (tenant < 0 || tenant >= g_tenants || head < 0 || head >= g_heads) {
    return FK_ST_BAD_ARG;
  }
  if (g_teardown[tenant]) {
    return FK_ST_TORN_DOWN;
  }
  if (!seq_owned(tenant, seq)) {
    return FK_ST_BAD_SEQ;
  }
  rec = &g_seq[seq];
  if (append && (position < 0 || position >= rec->spec_len)) {
    return FK_ST_BAD_POSITION;
  }
  if (append ? ctx_len != position + 1 : (ctx_len < 0 || ctx_len > rec->spec_len)) {
    return FK_ST_BAD_LENGTH;
  }
  if (append) {
    page = rec->bt[position / FK_PAGE_TOKENS];
    if (page == NIL) {
      internal_error("unmapped block inside the length", seq, position);
      return FK_ST_BAD_POSITION;
    }
    if (page_protected(page)) {
      return FK_ST_SHARED_PAGE;
    }
  }
  return FK_ST_OK;
}

int fk_pkt_fill(int tenant, int seq, int block) {
  const seq_rec_t *rec;
  int page;

  if (tenant < 0 || tenant >= g_tenants) {
    return FK_ST_BAD_ARG;
  }
  if (g_teardown[tenant]) {
    return FK_ST_TORN_DOWN;
  }
  if (!seq_owned(tenant, seq)) {
    return FK_ST_BAD_SEQ;
  }
  rec = &g_seq[seq];
  if (block < 0 || block >= blocks_of(rec->spec_len)) {
    return FK_ST_BAD_POSITION;
  }
  page = rec->bt[block];
  if (page_protected(page)) {
    return FK_ST_SHARED_PAGE;
  }
  if (g_page[page].node) {
    g_page[page].filled = 1;
  }
  return FK_ST_OK;
}

/* queries */

static int page_ok(int page) { return page >= 0 && page < g_pages; }

int fk_pages(int state) {
  if (state < 0 || state > 3) {
    return -1;
  }
  return g_count[state];
}

int fk_pages_never_used(void) { return g_pages - g_touched_count; }

int fk_page_state(int page) { return page_ok(page) ? g_state[page] : -1; }

int fk_page_refs(int page) { return page_ok(page) ? g_page[page].refs : -1; }

int fk_page_pins(int page) { return page_ok(page) ? g_page[page].pins : -1; }

int fk_page_children(int page) { return page_ok(page) ? g_page[page].children : -1; }

int fk_page_gen(int page) { return page_ok(page) ? g_page[page].gen : -1; }

int fk_page_is_node(int page) { return page_ok(page) ? g_page[page].node : 0; }

int fk_page_filled(int page) { return page_ok(page) ? g_page[page].filled : 0; }

static int seq_ok(int seq) { return seq >= 0 && seq < g_seqs; }

int fk_seq_open(int seq) { return seq_ok(seq) ? g_seq[seq].open : 0; }

int fk_seq_owner(int seq) { return seq_ok(seq) && g_seq[seq].open ? g_seq[seq].owner : -1; }

int fk_seq_len(int seq) { return seq_ok(seq) ? g_seq[seq].len : -1; }

int fk_seq_spec_len(int seq) { return seq_ok(seq) ? g_seq[seq].spec_len : -1; }

int fk_seq_pinned_len(int seq) { return seq_ok(seq) ? g_seq[seq].pinned_len : -1; }

int fk_seq_anchor(int seq) { return seq_ok(seq) ? g_seq[seq].anchor : FK_NO_PAGE; }

int fk_seq_page(int seq, int block) {
  if (!seq_ok(seq) || block < 0 || block >= FK_MAX_BLOCKS) {
    return NIL;
  }
  return g_seq[seq].bt[block];
}

int fk_tenant_usage(int tenant) { return tenant >= 0 && tenant < g_tenants ? g_usage[tenant] : -1; }

int fk_tenant_pinned(int tenant) { return tenant >= 0 && tenant < g_tenants ? g_tenant_pins[tenant] : -1; }

int fk_charge_pairs(void) {
  int pairs = 0;
  int t;

  for (t = 0; t < g_tenants; t++) {
    pairs += g_usage[t];
  }
  return pairs;
}

int fk_lru_len(void) { return g_lru_len; }

int fk_lru_at(int index) {
  int page = g_lru_head;

  while (page != NIL && index > 0) {
    page = g_page[page].lru_next;
    index--;
  }
  return index == 0 ? page : NIL;
}

int fk_tree_nodes(void) { return g_nodes; }

int fk_tree_find(int domain, int parent, long long fingerprint) {
  return node_find(domain, parent < 0 || parent == FK_NO_PAGE ? ROOT : parent, (uint64_t)fingerprint);
}

int fk_tree_set(int bank, int domain, int parent, long long fingerprint) {
  int set[2];

  node_sets(domain, parent < 0 || parent == FK_NO_PAGE ? ROOT : parent, (uint64_t)fingerprint, set);
  return set[bank & 1];
}

int fk_evictions(void) { return g_evictions; }

int fk_model_errors(void) { return g_internal_errors; }

const char *fk_last_error(void) { return g_error; }
/* invariants */

int fk_check_invariants(void) {
  static int refs[MAX_PAGES];
  static int pins[MAX_PAGES];
  static int children[MAX_PAGES];
  static int listed[MAX_PAGES];
  static uint16_t charge[MAX_TENANTS][MAX_PAGES];
  int count[4] = {0, 0, 0, 0};
  int usage[MAX_TENANTS];
  int tenant_pins[MAX_TENANTS];
  int broken = g_internal_errors;
  long long total_usage = 0;
  int seq;
  int block;
  int page;
  int t;
  int i;

  memset(refs, 0, sizeof refs);
  memset(pins, 0, sizeof pins);
  memset(children, 0, sizeof children);
  memset(listed, 0, sizeof listed);
  memset(usage, 0, sizeof usage);
  memset(tenant_pins, 0, sizeof tenant_pins);
  for (t = 0; t < g_tenants; t++) {
    memset(charge[t], 0, sizeof(uint16_t) * (size_t)g_pages);
  }

  /* mappings, pins and superseded pages */
  for (seq = 0; seq < g_seqs; seq++) {
    const seq_rec_t *rec = &g_seq[seq];
    int pinned = pinned_blocks(rec);
    if (!rec->open) {
      continue;
    }
    if (rec->len > rec->spec_len || rec->spec_len - rec->len > FK_MAX_DRAFTS || rec->pinned_len > rec->len) {
      broken++;
      set_error("sequence lengths out of order", seq, rec->len);
    }
    for (block = 0; block < FK_MAX_BLOCKS; block++) {
      page = rec->bt[block];
      if ((block < blocks_of(rec->spec_len)) != (page != NIL)) {
        broken++;
        set_error("block table does not match the length", seq, block);
      }
      if (page == NIL) {
        continue;
      }
      refs[page]++;
      charge[rec->owner][page]++;
      if (block < pinned) {
        pins[page]++;
        tenant_pins[rec->owner]++;
      }
    }
    for (i = 0; i < SPEC_ENTRIES; i++) {
      if (rec->spec[i].valid && rec->spec[i].old_valid) {
        refs[rec->spec[i].old_page]++;
        charge[rec->owner][rec->spec[i].old_page]++;
      }
    }
  }

  /* tree */
  for (page = 0; page < g_pages; page++) {
    if (g_page[page].node) {
      int parent = g_page[page].parent;
      if (parent != ROOT) {
        children[parent]++;
        if (!g_page[parent].node) {
          broken++;
          set_error("node whose parent is not a node", page, parent);
        }
      }
      if (node_find(g_page[page].domain, parent, g_page[page].fingerprint) != page ||
          g_table[g_page[page].bank][g_page[page].set][g_page[page].way] != page) {
        broken++;
        set_error("node not found under its key", page, 0);
      }
    }
  }

  /* lru list */
  i = 0;
  page = g_lru_head;
  while (page != NIL && i <= g_pages) {
    if (!g_page[page].on_lru) {
      broken++;
      set_error("listed page without its lru flag", page, 0);
    }
    listed[page]++;
    if (g_page[page].lru_next == NIL && page != g_lru_tail) {
      broken++;
      set_error("lru tail differs", page, g_lru_tail);
    }
    page = g_page[page].lru_next;
    i++;
  }
  if (i != g_lru_len) {
    broken++;
    set_error("lru length differs", i, g_lru_len);
  }
  if (g_lru_head != NIL && g_page[g_lru_head].children != 0) {
    broken++;
    set_error("lru head is not a leaf", g_lru_head, g_page[g_lru_head].children);
  }

  /* free list */
  for (i = 0; i < g_free_len; i++) {
    listed[g_free_list[i]] += 2;
  }

  /* every page in exactly one state */
  for (page = 0; page < g_pages; page++) {
    const page_rec_t *rec = &g_page[page];
    int state = derive_state(page);
    count[state]++;
    if (state != g_state[page]) {
      broken++;
      set_error("cached state differs", page, g_state[page]);
    }
    if (rec->refs != refs[page] || rec->pins != pins[page] || rec->children != children[page]) {
      broken++;
      set_error("page counts differ from the block tables", page, rec->refs);
    }
    if (rec->on_lru != (rec->node && rec->refs == 0 && rec->pins == 0)) {
      broken++;
      set_error("lru membership wrong", page, rec->on_lru);
    }
    if ((state == FK_PS_FREE) != (listed[page] == 2) || (state == FK_PS_EVICTABLE) != (listed[page] == 1)) {
      broken++;
      set_error("page listed wrongly for its state", page, listed[page]);
    }
    if (state == FK_PS_FREE && (rec->node || rec->children)) {
      broken++;
      set_error("free page still in the tree", page, 0);
    }
  }
  for (i = 0; i < 4; i++) {
    if (count[i] != g_count[i]) {
      broken++;
      set_error("state count differs", i, g_count[i]);
    }
  }
  if (count[0] + count[1] + count[2] + count[3] != g_pages) {
    broken++;
    set_error("states do not cover the pool", g_pages, 0);
  }

  /* usage, once per distinct page */
  for (t = 0; t < g_tenants; t++) {
    for (page = 0; page < g_pages; page++) {
      if (charge[t][page] != g_charge[t][page]) {
        broken++;
        set_error("charge differs", t, page);
      }
      if (charge[t][page]) {
        usage[t]++;
      }
    }
    if (usage[t] != g_usage[t]) {
      broken++;
      set_error("usage differs", t, g_usage[t]);
    }
    if (tenant_pins[t] != g_tenant_pins[t]) {
      broken++;
      set_error("tenant pin count differs", t, g_tenant_pins[t]);
    }
    total_usage += usage[t];
  }
  if (total_usage < count[FK_PS_REFERENCED] + count[FK_PS_PINNED]) {
    broken++;
    set_error("pages in use exceed the charges", (int)total_usage, count[FK_PS_REFERENCED] + count[FK_PS_PINNED]);
  }
  return broken;
}

/* binding */

int fk_bind_page(int page, int dut_page) {
  if (!page_ok(page) || dut_page < 0 || dut_page >= g_pages) {
    set_error("page out of range", page, dut_page);
    return 1;
  }
  if (g_state[page] == FK_PS_FREE) {
    set_error("binding a free model page", page, dut_page);
    return 1;
  }
  if (g_m2d[page] == dut_page) {
    return 0;
  }
  if (g_m2d[page] != NIL) {
    set_error("model page bound to another engine page", page, g_m2d[page]);
    return 1;
  }
  if (g_d2m[dut_page] != NIL) {
    set_error("engine page bound to another model page", dut_page, g_d2m[dut_page]);
    return 1;
  }
  g_m2d[page] = dut_page;
  g_d2m[dut_page] = page;
  return 0;
}

int fk_bind(int seq, int block, int dut_page) {
  int page = fk_seq_page(seq, block);

  if (page == NIL) {
    set_error("binding an unmapped block", seq, block);
    return 1;
  }
  return fk_bind_page(page, dut_page);
}

int fk_dut_page(int page) { return page_ok(page) ? g_m2d[page] : NIL; }

int fk_model_page(int dut_page) { return dut_page >= 0 && dut_page < MAX_PAGES ? g_d2m[dut_page] : NIL; }

void fk_page_poison_header(int page) {
  if (page_ok(page)) {
    g_page[page].poisoned = 1;
  }
}

/* scheduler shares */

static int g_share_weight[MAX_TENANTS];
static int g_share_backlogged[MAX_TENANTS];

void fk_share_reset(void) {
  memset(g_share_weight, 0, sizeof g_share_weight);
  memset(g_share_backlogged, 0, sizeof g_share_backlogged);
}

void fk_share_tenant(int tenant, int weight, int backlogged) {
  if (tenant >= 0 && tenant < MAX_TENANTS) {
    g_share_weight[tenant] = weight;
    g_share_backlogged[tenant] = backlogged;
  }
}

double fk_share_expected(int tenant) {
  long long total = 0;
  int t;

  if (tenant < 0 || tenant >= MAX_TENANTS || !g_share_backlogged[tenant]) {
    return 0.0;
  }
  for (t = 0; t < MAX_TENANTS; t++) {
    if (g_share_backlogged[t]) {
      total += g_share_weight[t];
    }
  }
  return total > 0 ? (double)g_share_weight[tenant] / (double)total : 0.0;
}

int fk_share_check(int tenant, long long bytes, long long total_bytes, double tolerance) {
  double expected = fk_share_expected(tenant);
  double seen;

  if (total_bytes <= 0 || expected <= 0.0) {
    return 0;
  }
  seen = (double)bytes / (double)total_bytes;
  return fabs(seen - expected) <= tolerance * expected;
}

/* a waiting tenant keeps at most four quanta after the increment of its turn, and owes itself up to 16 more */
#define DRR_QUANTA_CAP 4
#define DRR_OWED_CAP 16

static int g_drr_unit;
static int g_drr_current;
static int g_drr_weight[MAX_TENANTS];
static long long g_drr_backlog[MAX_TENANTS];
static long long g_drr_deficit[MAX_TENANTS];
static long long g_drr_owed[MAX_TENANTS];
static long long g_drr_bytes[MAX_TENANTS];
static int g_drr_waiting[MAX_TENANTS];

void fk_drr_reset(int unit_bytes) {
  g_drr_unit = unit_bytes > 0 ? unit_bytes : 1;
  g_drr_current = NIL;
  memset(g_drr_weight, 0, sizeof g_drr_weight);
  memset(g_drr_backlog, 0, sizeof g_drr_backlog);
  memset(g_drr_deficit, 0, sizeof g_drr_deficit);
  memset(g_drr_owed, 0, sizeof g_drr_owed);
  memset(g_drr_bytes, 0, sizeof g_drr_bytes);
  memset(g_drr_waiting, 0, sizeof g_drr_waiting);
}

void fk_drr_tenant(int tenant, int weight, long long backlog_groups) {
  if (tenant >= 0 && tenant < MAX_TENANTS) {
    g_drr_weight[tenant] = weight;
    g_drr_backlog[tenant] = backlog_groups;
  }
}

int fk_drr_pick(void) {
  int t;
  int visits;

  for (t = 0; t < MAX_TENANTS; t++) {
    if (g_drr_backlog[t] > 0 && g_drr_weight[t] > 0 && !g_drr_waiting[t]) {
      break;
    }
  }
  if (t == MAX_TENANTS) {
    return NIL;
  }
  for (visits = 0; visits <= 2 * MAX_TENANTS; visits++) {
    t = g_drr_current;
    if (t != NIL && g_drr_backlog[t] > 0 && !g_drr_waiting[t] && g_drr_deficit[t] >= g_drr_unit) {
      g_drr_deficit[t] -= g_drr_unit;
      g_drr_backlog[t]--;
      g_drr_bytes[t] += g_drr_unit;
      if (g_drr_backlog[t] == 0) {
        g_drr_deficit[t] = 0;
        g_drr_owed[t] = 0;
      }
      return t;
    }

    /* next backlogged tenant gets its quantum; a waiting one keeps it and passes the turn */
    do {
      t = (t + 1) % MAX_TENANTS;
    } while (g_drr_backlog[t] <= 0 || g_drr_weight[t] <= 0);
    g_drr_current = t;
    {
      long long quantum = (long long)g_drr_weight[t] * g_drr_unit;
      long long total = g_drr_deficit[t] + quantum + g_drr_owed[t];

      g_drr_deficit[t] = total < DRR_QUANTA_CAP * quantum ? total : DRR_QUANTA_CAP * quantum;
      total -= g_drr_deficit[t];
      g_drr_owed[t] = total < DRR_OWED_CAP * quantum ? total : DRR_OWED_CAP * quantum;
    }
  }
  return NIL;
}

void fk_drr_wait(int tenant, int waiting) {
  if (tenant >= 0 && tenant < MAX_TENANTS) {
    g_drr_waiting[tenant] = waiting != 0;
  }
}

long long fk_drr_bytes(int tenant) { return tenant >= 0 && tenant < MAX_TENANTS ? g_drr_bytes[tenant] : 0; }

/* fetches under batching */

static int g_fetch[MAX_PAGES];
static long long g_fetch_groups[MAX_TENANTS];
static int g_batch_seq[FK_MAX_MEMBERS];
static int g_batch_ctx[FK_MAX_MEMBERS];
static int g_batch_members;

void fk_fetch_reset(void) {
  memset(g_fetch, 0, sizeof g_fetch);
  memset(g_fetch_groups, 0, sizeof g_fetch_groups);
  g_batch_members = 0;
}

void fk_batch_begin(void) { g_batch_members = 0; }

int fk_batch_member(int seq, int ctx_len) {
  const seq_rec_t *rec;
  const seq_rec_t *leader;

  if (!seq_ok(seq) || !g_seq[seq].open || ctx_len < 0 || ctx_len > g_seq[seq].spec_len ||
      g_batch_members == FK_MAX_MEMBERS) {
    return 1;
  }
  rec = &g_seq[seq];
  if (g_batch_members > 0) {
    leader = &g_seq[g_batch_seq[0]];
    if (ctx_len == 0 || rec->anchor_depth == 0 || g_batch_ctx[0] == 0 || leader->anchor_depth == 0 ||
        rec->owner != leader->owner || rec->anchor != leader->anchor || rec->anchor_depth != leader->anchor_depth) {
      return 1;
    }
  }
  g_batch_seq[g_batch_members] = seq;
  g_batch_ctx[g_batch_members] = ctx_len;
  g_batch_members++;
  return 0;
}

static void fetch_block(const seq_rec_t *rec, int block) {
  int page = rec->bt[block];

  if (page == NIL) {
    internal_error("fetch of an unmapped block", block, 0);
    return;
  }
  g_fetch[page]++;
  g_fetch_groups[rec->owner] += g_build == FK_BUILD_LARGE ? 1 : 4;
}

void fk_batch_end(void) {
  const seq_rec_t *leader;
  int shared_depth;
  int shared_blocks = 0;
  int member;
  int block;

  if (g_batch_members == 0) {
    return;
  }
  leader = &g_seq[g_batch_seq[0]];
  shared_depth = g_batch_members > 1 ? leader->anchor_depth : 0;
  for (member = 0; member < g_batch_members; member++) {
    int own = blocks_of(g_batch_ctx[member]);
    if (own > shared_depth) {
      own = shared_depth;
    }
    if (own > shared_blocks) {
      shared_blocks = own;
    }
  }
  for (block = 0; block < shared_blocks; block++) {
    fetch_block(leader, block);
  }
  for (member = 0; member < g_batch_members; member++) {
    const seq_rec_t *rec = &g_seq[g_batch_seq[member]];
    int first = blocks_of(g_batch_ctx[member]) < shared_depth ? blocks_of(g_batch_ctx[member]) : shared_depth;
    for (block = first; block < blocks_of(g_batch_ctx[member]); block++) {
      fetch_block(rec, block);
    }
  }
  g_batch_members = 0;
}

int fk_fetch_count(int dut_page) {
  int page = fk_model_page(dut_page);
  return page_ok(page) ? g_fetch[page] : 0;
}

long long fk_fetch_groups(int tenant) {
  return tenant >= 0 && tenant < MAX_TENANTS ? g_fetch_groups[tenant] : 0;
}

int fk_seq_anchor_depth(int seq) { return seq_ok(seq) ? g_seq[seq].anchor_depth : 0; }
