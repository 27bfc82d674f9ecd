#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fk_model.h"

static int g_passed;
static int g_failed;
static const char *g_case;

#define CHECK(cond)                                                                  \
  do {                                                                               \
    if (cond) {                                                                      \
      g_passed++;                                                                    \
    } else {                                                                         \
      g_failed++;                                                                    \
      printf("FAIL: %s: line %d: %s\n", g_case, __LINE__, #cond);                    \
    }                                                                                \
  } while (0)

#define CHECK_EQ(got, want)                                                          \
  do {                                                                               \
    long long got_value = (long long)(got);                                          \
    long long want_value = (long long)(want);                                        \
    if (got_value == want_value) {                                                   \
      g_passed++;                                                                    \
    } else {                                                                         \
      g_failed++;                                                                    \
      printf("FAIL: %s: line %d: %s is %lld, expected %lld\n", g_case, __LINE__, #got, \
             got_value, want_value);                                                 \
    }                                                                                \
  } while (0)

/* every operation is followed by the conservation and count checks */
static void invariants(int line) {
  int broken = fk_check_invariants();
  int sum = fk_pages(FK_PS_FREE) + fk_pages(FK_PS_REFERENCED) + fk_pages(FK_PS_EVICTABLE) + fk_pages(FK_PS_PINNED);

  if (broken == 0 && sum == fk_num_pages()) {
    g_passed++;
  } else {
    g_failed++;
    printf("FAIL: %s: line %d: %d invariants broken, last: %s\n", g_case, line, broken, fk_last_error());
  }
}

static int cmd_at(int line, int tenant, int opcode, int flags, int seq, int seq_dst, long long count) {
  int status = fk_cmd(tenant, opcode, flags, seq, seq_dst, count);
  invariants(line);
  return status;
}

#define CMD(tenant, opcode, flags, seq, dst, count) cmd_at(__LINE__, tenant, opcode, flags, seq, dst, count)
#define OPEN(tenant, seq) CMD(tenant, FK_OP_OPEN, 0, seq, 0, 0)
#define APPEND(tenant, seq, n) CMD(tenant, FK_OP_APPEND, 0, seq, 0, n)
#define DRAFT(tenant, seq, n) CMD(tenant, FK_OP_APPEND, FK_CMD_FLAG_SPECULATIVE, seq, 0, n)
#define COMMIT(tenant, seq, k) CMD(tenant, FK_OP_COMMIT, 0, seq, 0, k)
#define FORK(tenant, src, dst) CMD(tenant, FK_OP_FORK, 0, src, dst, 0)
#define FREE(tenant, seq) CMD(tenant, FK_OP_FREE, 0, seq, 0, 0)
#define PIN(tenant, seq, n) CMD(tenant, FK_OP_PIN, 0, seq, 0, n)
#define UNPIN(tenant, seq, n) CMD(tenant, FK_OP_UNPIN, 0, seq, 0, n)
#define PREFIX(tenant, seq, n) CMD(tenant, FK_OP_PREFIX, 0, seq, 0, n)

static void setup(const char *name, int build) {
  int t;

  g_case = name;
  fk_model_init(build);
  for (t = 0; t < fk_num_tenants(); t++) {
    fk_cfg_tenant(t, 1, fk_num_pages(), 0, t, fk_num_pages());
  }
  invariants(__LINE__);
}

/* prompt tokens: block b of prompt p */
static void stage_prompt(int prompt, int tokens) {
  int i;

  fk_tok_clear();
  for (i = 0; i < tokens; i++) {
    fk_tok_set(i, prompt * 100000 + i);
  }
}

static void fill_all(int tenant, int seq) {
  int block;

  for (block = 0; block < (fk_seq_spec_len(seq) + 15) / 16; block++) {
    fk_pkt_fill(tenant, seq, block);
  }
  invariants(__LINE__);
}

static void test_formats(void) {
  unsigned char text[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  unsigned char block[64];
  int i;

  g_case = "formats";
  CHECK_EQ((unsigned long long)fk_crc64(text, 9), 0x6C40DF5F0B497347ull);
  memset(block, 0, sizeof block);
  CHECK_EQ(fk_fingerprint_block(block), 0);
  for (i = 0; i < 16; i++) {
    block[4 * i] = (unsigned char)i;
  }
  CHECK_EQ((unsigned long long)fk_fingerprint_block(block), 0xCF331AD13929DFF8ull);
  fk_tok_clear();
  for (i = 0; i < 16; i++) {
    fk_tok_set(i, i);
  }
  CHECK_EQ((unsigned long long)fk_tok_fingerprint(0), 0xCF331AD13929DFF8ull);

  CHECK(fk_fp8_to_double(0x7e) == 448.0);
  CHECK(isnan(fk_fp8_to_double(0x7f)));
  CHECK(fk_fp8_to_double(0x01) == ldexp(1.0, -9));
  CHECK_EQ(fk_fp8_from_double(464.0), 0x7e);
  CHECK_EQ(fk_fp8_from_double(465.0), 0x7f);
  CHECK_EQ(fk_fp8_from_double_sat(1000.0), 0x7e);
  CHECK_EQ(fk_bf16_from_double(1.0 + ldexp(1.0, -8)), 0x3f80);
  CHECK_EQ(fk_bf16_from_double(1.0 + 3 * ldexp(1.0, -8)), 0x3f82);
  CHECK(fk_bf16_ulp(1.0) == ldexp(1.0, -7));
}

static void test_attention(void) {
  int dim;
  int token;

  g_case = "attention";

  /* fully masked row */
  fk_att_begin(0);
  fk_att_run();
  CHECK_EQ(fk_att_out_bf16(0, 0), 0);
  CHECK(fk_att_check(0, 0, 0) == 1);
  CHECK(fk_att_check(0, 0, 0x8000) == 0);

  /* one token returns its own scaled V */
  fk_att_begin(1);
  for (dim = 0; dim < FK_HEAD_DIM; dim++) {
    fk_att_set_q(0, dim, 0x3f80);
    fk_att_set_kv(0, dim, fk_fp8_from_double(1.0), fk_fp8_from_double(dim / 8.0));
  }
  fk_att_set_block_scales(0, 0x3f80, 0x4000);
  fk_att_run();
  CHECK(fk_att_out(0, 8) == 2.0);
  CHECK_EQ(fk_att_out_bf16(0, 8), 0x4000);

  /* two equal scores average the V rows */
  fk_att_begin(2);
  for (token = 0; token < 2; token++) {
    for (dim = 0; dim < FK_HEAD_DIM; dim++) {
      fk_att_set_kv(token, dim, 0, fk_fp8_from_double(token ? 4.0 : 2.0));
    }
  }
  fk_att_set_block_scales(0, 0x3f80, 0x3f80);
  fk_att_run();
  CHECK(fk_att_out(5, 100) == 3.0);
  CHECK(fk_att_check(5, 100, fk_bf16_from_double(3.0)) == 1);
  CHECK(fk_att_check(5, 100, fk_bf16_from_double(3.1)) == 0);
  CHECK_EQ(fk_att_errors(), 1);
}

static void test_lifecycle(void) {
  int page;

  setup("lifecycle", FK_BUILD_SMALL);
  CHECK_EQ(OPEN(0, 3), FK_ST_OK);
  CHECK_EQ(APPEND(0, 3, 40), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_REFERENCED), 3);
  CHECK_EQ(fk_tenant_usage(0), 3);
  CHECK_EQ(fk_seq_len(3), 40);
  CHECK_EQ(APPEND(0, 3, 8), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_REFERENCED), 3);
  CHECK_EQ(APPEND(0, 3, 1), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_REFERENCED), 4);
  page = fk_seq_page(3, 0);
  CHECK_EQ(fk_page_refs(page), 1);
  CHECK_EQ(FREE(0, 3), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), fk_num_pages());
  CHECK_EQ(fk_tenant_usage(0), 0);
  CHECK_EQ(fk_seq_open(3), 0);
  CHECK_EQ(fk_pages_never_used(), fk_num_pages() - 4);

  /* reset values refuse every charge */
  fk_model_init(FK_BUILD_SMALL);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(APPEND(0, 1, 1), FK_ST_QUOTA);
  CHECK_EQ(APPEND(0, 1, 0), FK_ST_OK);
  CHECK_EQ(PIN(0, 1, 0), FK_ST_OK);
}

static void test_status_codes(void) {
  setup("status codes", FK_BUILD_SMALL);
  CHECK_EQ(CMD(0, 0x09, 0, 0, 0, 0), FK_ST_BAD_OPCODE);
  CHECK_EQ(CMD(0, 0x00, 0, 0, 0, 0), FK_ST_BAD_OPCODE);
  CHECK_EQ(OPEN(0, 256), FK_ST_BAD_SEQ);
  CHECK_EQ(APPEND(0, 5, 1), FK_ST_BAD_SEQ);
  CHECK_EQ(OPEN(0, 5), FK_ST_OK);
  CHECK_EQ(OPEN(1, 5), FK_ST_BAD_STATE);
  CHECK_EQ(OPEN(0, 5), FK_ST_BAD_STATE);
  CHECK_EQ(APPEND(1, 5, 1), FK_ST_BAD_SEQ);
  CHECK_EQ(OPEN(0, 6), FK_ST_OK);
  CHECK_EQ(OPEN(1, 7), FK_ST_OK);
  CHECK_EQ(FORK(0, 5, 7), FK_ST_BAD_SEQ);
  CHECK_EQ(FORK(0, 5, 5), FK_ST_BAD_ARG);
  CHECK_EQ(PREFIX(0, 5, 0), FK_ST_BAD_ARG);
  fk_cmd_set_address(32);
  CHECK_EQ(PREFIX(0, 5, 16), FK_ST_BAD_ARG);
  CHECK_EQ(PREFIX(0, 5, 16385), FK_ST_BAD_LENGTH);
  CHECK_EQ(APPEND(0, 5, 16385), FK_ST_BAD_LENGTH);
  CHECK_EQ(APPEND(0, 5, 20), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 5, 16), FK_ST_BAD_STATE);
  CHECK_EQ(FORK(0, 6, 5), FK_ST_BAD_STATE);
  CHECK_EQ(FORK(0, 5, 5), FK_ST_BAD_STATE);
  CHECK_EQ(APPEND(0, 5, 16364), FK_ST_OK);
  CHECK_EQ(APPEND(0, 5, 1), FK_ST_BAD_LENGTH);
  CHECK_EQ(FREE(0, 5), FK_ST_OK);

  /* drafts */
  CHECK_EQ(OPEN(0, 5), FK_ST_OK);
  CHECK_EQ(APPEND(0, 5, 10), FK_ST_OK);
  CHECK_EQ(DRAFT(0, 5, 5), FK_ST_OK);
  CHECK_EQ(DRAFT(0, 5, 4), FK_ST_BAD_LENGTH);
  CHECK_EQ(DRAFT(0, 5, 3), FK_ST_OK);
  CHECK_EQ(APPEND(0, 5, 1), FK_ST_DRAFTS_PENDING);
  CHECK_EQ(FORK(0, 5, 6), FK_ST_DRAFTS_PENDING);
  CHECK_EQ(COMMIT(0, 5, 9), FK_ST_BAD_ARG);
  CHECK_EQ(COMMIT(0, 5, 8), FK_ST_OK);
  CHECK_EQ(fk_seq_len(5), 18);

  /* pins */
  CHECK_EQ(PIN(0, 5, 19), FK_ST_BAD_LENGTH);
  CHECK_EQ(PIN(0, 5, 17), FK_ST_OK);
  CHECK_EQ(PIN(0, 5, 16), FK_ST_BAD_ARG);
  CHECK_EQ(UNPIN(0, 5, 18), FK_ST_BAD_ARG);
  CHECK_EQ(fk_tenant_pinned(0), 2);
  fk_cfg_tenant(0, 1, fk_num_pages(), 0, 0, 2);
  CHECK_EQ(OPEN(0, 8), FK_ST_OK);
  CHECK_EQ(APPEND(0, 8, 16), FK_ST_OK);
  CHECK_EQ(PIN(0, 8, 1), FK_ST_PIN_BUDGET);

  /* quota and teardown */
  fk_cfg_tenant(0, 1, 4, 0, 0, 2);
  CHECK_EQ(APPEND(0, 8, 17), FK_ST_QUOTA);
  CHECK_EQ(APPEND(0, 8, 16), FK_ST_OK);
  CHECK_EQ(fk_tenant_usage(0), 4);
  fk_teardown_start(0);
  CHECK_EQ(APPEND(0, 8, 0), FK_ST_TORN_DOWN);
  CHECK_EQ(CMD(0, 0x0a, 0, 0, 0, 0), FK_ST_BAD_OPCODE);
  CHECK_EQ(fk_pkt_decode(0, 8, 0, 0, 1, 0), FK_ST_TORN_DOWN);
  CHECK_EQ(fk_teardown(0), 3);
  invariants(__LINE__);
  CHECK_EQ(fk_tenant_usage(0), 0);
  CHECK_EQ(fk_tenant_pinned(0), 0);
  CHECK_EQ(fk_pages(FK_PS_FREE), fk_num_pages());
  CHECK_EQ(OPEN(0, 8), FK_ST_OK);
}

static void test_packets(void) {
  setup("packets", FK_BUILD_SMALL);
  fk_cfg_global(2, 64, 128, 16);
  CHECK_EQ(fk_pkt_type(0x03), FK_ST_BAD_TYPE);
  CHECK_EQ(fk_pkt_type(FK_PKT_FILL), FK_ST_OK);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(APPEND(0, 1, 20), FK_ST_OK);
  CHECK_EQ(fk_pkt_decode(16, 1, 0, 0, 1, 0), FK_ST_BAD_ARG);
  CHECK_EQ(fk_pkt_decode(0, 1, 2, 0, 1, 0), FK_ST_BAD_ARG);
  CHECK_EQ(fk_pkt_decode(0, 2, 0, 0, 1, 0), FK_ST_BAD_SEQ);
  CHECK_EQ(fk_pkt_decode(1, 1, 0, 0, 1, 0), FK_ST_BAD_SEQ);
  CHECK_EQ(fk_pkt_decode(0, 1, 1, 19, 20, 0), FK_ST_OK);
  CHECK_EQ(fk_pkt_decode(0, 1, 1, 500, 0, 0), FK_ST_OK);
  CHECK_EQ(fk_pkt_decode(0, 1, 1, 0, 21, 0), FK_ST_BAD_LENGTH);
  CHECK_EQ(fk_pkt_decode(0, 1, 1, 20, 21, 1), FK_ST_BAD_POSITION);
  CHECK_EQ(fk_pkt_decode(0, 1, 1, 19, 19, 1), FK_ST_BAD_LENGTH);
  CHECK_EQ(fk_pkt_decode(0, 1, 1, 19, 20, 1), FK_ST_OK);
  CHECK_EQ(fk_pkt_fill(0, 1, 2), FK_ST_BAD_POSITION);
  CHECK_EQ(fk_pkt_fill(0, 1, 1), FK_ST_OK);
  CHECK_EQ(fk_pkt_fill(16, 1, 1), FK_ST_BAD_ARG);
}

static void test_prefix_reuse(void) {
  int pages[4];
  int block;

  setup("prefix reuse", FK_BUILD_SMALL);
  fk_cfg_tenant(2, 1, fk_num_pages(), 0, 0, fk_num_pages());
  stage_prompt(1, 64);
  CHECK_EQ(OPEN(0, 10), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 10, 64), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 0);
  CHECK_EQ(fk_cpl_anchor(), FK_NO_PAGE);
  CHECK_EQ(fk_tree_nodes(), 4);
  for (block = 0; block < 4; block++) {
    pages[block] = fk_seq_page(10, block);
    CHECK(fk_page_is_node(pages[block]));
    CHECK_EQ(fk_page_children(pages[block]), block < 3 ? 1 : 0);
  }

  /* unfilled nodes miss; the key exists, so nothing is inserted */
  CHECK_EQ(OPEN(0, 11), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 11, 64), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 0);
  CHECK_EQ(fk_tree_nodes(), 4);
  CHECK_EQ(FREE(0, 11), FK_ST_OK);

  /* after the FILL every block hits */
  fill_all(0, 10);
  CHECK_EQ(fk_page_filled(pages[3]), 1);
  CHECK_EQ(OPEN(0, 11), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 11, 64), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 4);
  CHECK_EQ(fk_cpl_anchor(), pages[3]);
  CHECK_EQ(fk_seq_anchor(11), pages[3]);
  CHECK_EQ(fk_page_refs(pages[0]), 2);
  CHECK_EQ(fk_tenant_usage(0), 4);
  CHECK_EQ(fk_cmd_check(FK_ST_OK, 4, 700), 0);
  CHECK_EQ(fk_dut_page(pages[3]), 700);

  /* partial hit: two blocks match, then a new block and a partial one */
  stage_prompt(1, 32);
  fk_tok_set(32, 5);
  fk_tok_set(40, 6);
  CHECK_EQ(OPEN(0, 12), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 12, 50), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 2);
  CHECK_EQ(fk_seq_anchor(12), pages[1]);
  CHECK_EQ(fk_tree_nodes(), 5);
  CHECK_EQ(fk_page_children(pages[1]), 2);
  CHECK_EQ(fk_page_is_node(fk_seq_page(12, 3)), 0);
  CHECK_EQ(fk_page_refs(pages[1]), 3);

  /* another domain never matches, the same domain does */
  stage_prompt(1, 64);
  CHECK_EQ(OPEN(1, 20), FK_ST_OK);
  CHECK_EQ(PREFIX(1, 20, 64), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 0);
  CHECK_EQ(fk_tree_nodes(), 9);
  CHECK_EQ(OPEN(2, 21), FK_ST_OK);
  CHECK_EQ(PREFIX(2, 21, 64), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 4);
  CHECK_EQ(fk_tenant_usage(2), 4);
  CHECK_EQ(fk_tenant_usage(0), 6);

  /* a header that does not match the tokens is a miss, and blocks insertion */
  CHECK_EQ(OPEN(2, 22), FK_ST_OK);
  fk_page_poison_header(pages[1]);
  CHECK_EQ(PREFIX(2, 22, 64), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 1);
  CHECK_EQ(fk_page_is_node(fk_seq_page(22, 1)), 0);
  CHECK_EQ(fk_page_is_node(fk_seq_page(22, 2)), 0);
  CHECK_EQ(fk_tree_nodes(), 9);
}

static void test_concurrent_prompts(void) {
  int seq;

  /* R2: the second identical prompt misses on the unfilled node and inserts nothing */
  setup("concurrent identical prompts", FK_BUILD_SMALL);
  fk_cfg_tenant(1, 1, fk_num_pages(), 0, 0, fk_num_pages());
  stage_prompt(7, 64);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(OPEN(1, 1), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 64), FK_ST_OK);
  CHECK_EQ(PREFIX(1, 1, 64), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 0);
  CHECK_EQ(fk_tree_nodes(), 4);
  for (seq = 0; seq < 4; seq++) {
    CHECK_EQ(fk_page_is_node(fk_seq_page(1, seq)), 0);
    CHECK_EQ(fk_page_children(fk_seq_page(1, seq)), 0);
  }
  fill_all(1, 1);
  fill_all(0, 0);
  CHECK_EQ(FREE(1, 1), FK_ST_OK);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 4);
  CHECK_EQ(fk_pages(FK_PS_FREE), fk_num_pages() - 4);
}

static void test_domain_split(void) {
  long long fingerprint = fk_tok_fingerprint(0);
  int bank;
  int split;

  /* the low DOMAIN_SPLIT bits of the domain select the upper set bits of both banks */
  setup("domain split", FK_BUILD_SMALL);
  for (bank = 0; bank < 2; bank++) {
    CHECK(fk_tree_set(bank, 5, FK_NO_PAGE, fingerprint) < 2048);
  }
  for (split = 1; split <= 6; split++) {
    fk_cfg_domain_split(split);
    for (bank = 0; bank < 2; bank++) {
      CHECK_EQ(fk_tree_set(bank, 37, 9, fingerprint) >> (11 - split), 37 & ((1 << split) - 1));
      if (split < 6) {
        CHECK_EQ(fk_tree_set(bank, 37 ^ (1 << split), 9, fingerprint) >> (11 - split),
                 37 & ((1 << split) - 1));
      }
    }
  }

  /* two domains in different parts both insert the same prompt */
  fk_cfg_domain_split(4);
  fk_cfg_tenant(1, 1, fk_num_pages(), 0, 6, fk_num_pages());
  stage_prompt(7, 64);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(OPEN(1, 1), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 64), FK_ST_OK);
  CHECK_EQ(PREFIX(1, 1, 64), FK_ST_OK);
  CHECK_EQ(fk_tree_nodes(), 8);
  invariants(__LINE__);
}

static void test_lru_and_eviction(void) {
  int pages[4];
  int block;
  int old_gen;

  setup("lru and eviction", FK_BUILD_SMALL);
  stage_prompt(2, 64);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 64), FK_ST_OK);
  fill_all(0, 0);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 1, 32), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 2);
  for (block = 0; block < 4; block++) {
    pages[block] = fk_seq_page(0, block);
  }

  /* releases run last block first, and shared parents go last */
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  CHECK_EQ(fk_lru_len(), 2);
  CHECK_EQ(fk_lru_at(0), pages[3]);
  CHECK_EQ(fk_lru_at(1), pages[2]);
  CHECK_EQ(FREE(0, 1), FK_ST_OK);
  CHECK_EQ(fk_lru_at(2), pages[1]);
  CHECK_EQ(fk_lru_at(3), pages[0]);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 4);

  /* a hit takes the page off the list */
  stage_prompt(2, 16);
  CHECK_EQ(OPEN(0, 2), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 2, 16), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 1);
  CHECK_EQ(fk_lru_len(), 3);
  CHECK_EQ(FREE(0, 2), FK_ST_OK);
  CHECK_EQ(fk_lru_at(3), pages[0]);

  /* background eviction from the head, leaves first */
  old_gen = fk_page_gen(pages[3]);
  fk_cfg_global(1, fk_num_pages(), fk_num_pages(), 16);
  CHECK_EQ(OPEN(0, 3), FK_ST_OK);
  CHECK_EQ(fk_lru_len(), 0);
  CHECK_EQ(fk_evictions(), 4);
  CHECK_EQ(fk_tree_nodes(), 0);
  CHECK_EQ(fk_page_gen(pages[3]), (old_gen + 1) & 0xff);
  CHECK_EQ(fk_pages(FK_PS_FREE), fk_num_pages());

  /* L1: the page comes back under another owner; the old prompt misses */
  fk_cfg_global(1, 64, 128, 16);
  CHECK_EQ(fk_hint_page(3, 0, pages[0]), 0);
  CHECK_EQ(APPEND(0, 3, 16), FK_ST_OK);
  CHECK_EQ(fk_seq_page(3, 0), pages[0]);
  CHECK_EQ(fk_model_errors(), 0);
  stage_prompt(2, 64);
  CHECK_EQ(OPEN(0, 4), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 4, 64), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 0);
  CHECK(fk_seq_page(4, 0) != pages[0]);
}

static void test_command_eviction(void) {
  int seq;

  /* a command takes free pages above the lookup reserve, then evicts, and never takes the 17 held pages */
  setup("command allocation", FK_BUILD_SMALL);
  fk_cfg_global(1, 0, 0, 16);
  fk_cfg_tenant(0, 1, fk_num_pages() + 10, 0, 0, 0);
  stage_prompt(3, 64);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 64), FK_ST_OK);
  fill_all(0, 0);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  for (seq = 1; seq <= 17; seq++) {
    CHECK_EQ(OPEN(0, seq), FK_ST_OK);
  }
  for (seq = 1; seq < 16; seq++) {
    CHECK_EQ(APPEND(0, seq, 16384), FK_ST_OK);
  }
  CHECK_EQ(APPEND(0, 16, 1000 * 16), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), 16 + 4);
  CHECK_EQ(APPEND(0, 16, 64), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), 16);
  CHECK_EQ(fk_evictions(), 0);
  CHECK_EQ(APPEND(0, 16, 32), FK_ST_OK);
  CHECK_EQ(fk_evictions(), 2);
  CHECK_EQ(fk_lru_len(), 2);
  CHECK_EQ(fk_pages(FK_PS_FREE), 16);
  CHECK_EQ(APPEND(0, 16, 16), FK_ST_OK);
  CHECK_EQ(fk_evictions(), 3);
  CHECK_EQ(fk_lru_len(), 1);
  CHECK_EQ(fk_pages(FK_PS_FREE), 16);
  CHECK_EQ(fk_tenant_usage(0), fk_num_pages() - 17);

  /* only the held pages left: refused at the start, and nothing changes */
  CHECK_EQ(APPEND(0, 17, 1), FK_ST_NO_SPACE);
  CHECK_EQ(fk_seq_spec_len(17), 0);
  CHECK_EQ(fk_tenant_usage(0), fk_num_pages() - 17);
  stage_prompt(4, 16);
  CHECK_EQ(PREFIX(0, 17, 16), FK_ST_NO_SPACE);
  CHECK_EQ(FREE(0, 1), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), 1040);
}

/* a FREE lists unfilled leaf nodes for eviction instead of removing them */
static void test_unfilled_release(void) {
  int pages[4];
  int block;

  setup("unfilled release", FK_BUILD_SMALL);
  fk_cfg_global(1, 0, 0, 0);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  stage_prompt(1, 64);
  CHECK_EQ(PREFIX(0, 1, 64), FK_ST_OK);
  for (block = 0; block < 4; block++) {
    pages[block] = fk_seq_page(1, block);
  }
  fk_pkt_fill(0, 1, 0);
  fk_pkt_fill(0, 1, 1);
  CHECK_EQ(FREE(0, 1), FK_ST_OK);
  invariants(__LINE__);
  CHECK_EQ(fk_tree_nodes(), 4);
  CHECK_EQ(fk_lru_len(), 4);
  CHECK_EQ(fk_page_state(pages[2]), FK_PS_EVICTABLE);
  CHECK_EQ(fk_page_state(pages[3]), FK_PS_EVICTABLE);
  CHECK_EQ(fk_page_state(pages[1]), FK_PS_EVICTABLE);
}

/* the engine evicts on its own; the model follows hints and counts */
static void test_lazy_eviction(void) {
  int seq;
  int first;
  int second;
  int third;

  setup("lazy eviction", FK_BUILD_SMALL);
  fk_cfg_global(1, 0, 0, 0);
  fk_cfg_eviction(1);
  for (seq = 0; seq < 3; seq++) {
    CHECK_EQ(OPEN(0, seq), FK_ST_OK);
    stage_prompt(seq + 1, 16);
    CHECK_EQ(PREFIX(0, seq, 16), FK_ST_OK);
    fill_all(0, seq);
  }
  first = fk_seq_page(0, 0);
  second = fk_seq_page(1, 0);
  third = fk_seq_page(2, 0);
  for (seq = 0; seq < 3; seq++) {
    CHECK_EQ(FREE(0, seq), FK_ST_OK);
  }
  CHECK_EQ(fk_lru_len(), 3);
  CHECK_EQ(fk_lru_at(0), first);

  /* a command that takes the second page evicts the first one too */
  CHECK_EQ(OPEN(0, 4), FK_ST_OK);
  fk_hint_page(4, 0, second);
  CHECK_EQ(APPEND(0, 4, 16), FK_ST_OK);
  CHECK_EQ(fk_seq_page(4, 0), second);
  CHECK_EQ(fk_page_state(first), FK_PS_FREE);
  CHECK_EQ(fk_lru_len(), 1);
  CHECK_EQ(fk_lru_at(0), third);

  /* counts from the engine */
  CHECK_EQ(fk_evict_to(fk_pages(FK_PS_FREE)), 0);
  CHECK_EQ(fk_evict_to(fk_pages(FK_PS_FREE) + 1), 0);
  CHECK_EQ(fk_page_state(third), FK_PS_FREE);
  CHECK_EQ(fk_evict_to(fk_pages(FK_PS_FREE) - 1), 1);
  CHECK_EQ(fk_evict_to(fk_pages(FK_PS_FREE) + 1), 1);
  invariants(__LINE__);
}

static void test_lookup_reserve_zero(void) {
  int seq;
  int node;

  /* misses take any free page, then evict the LRU head; background eviction is off here */
  setup("lookup reserve 0", FK_BUILD_SMALL);
  fk_cfg_global(1, 0, 0, 0);
  stage_prompt(4, 20 * 16);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 20 * 16), FK_ST_OK);
  fill_all(0, 0);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  for (seq = 1; seq <= 16; seq++) {
    CHECK_EQ(OPEN(0, seq), FK_ST_OK);
    CHECK_EQ(APPEND(0, seq, seq < 16 ? 16384 : 1002 * 16), FK_ST_OK);
  }
  CHECK_EQ(fk_pages(FK_PS_FREE), 2);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 20);
  stage_prompt(5, 16);
  CHECK_EQ(OPEN(0, 17), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 17, 16), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), 1);
  CHECK_EQ(fk_evictions(), 0);

  /* the second and third misses find the free list empty and evict */
  stage_prompt(6, 48);
  CHECK_EQ(OPEN(0, 18), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 18, 48), FK_ST_OK);
  CHECK_EQ(fk_seq_spec_len(18), 48);
  CHECK_EQ(fk_evictions(), 2);
  CHECK_EQ(fk_pages(FK_PS_FREE), 0);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 18);

  /* one more miss evicts, and the charge check then refuses a further PREFIX with 17 pages left */
  fk_cfg_tenant(0, 1, fk_num_pages() + 10, 0, 0, 0);
  stage_prompt(7, 16);
  CHECK_EQ(OPEN(0, 19), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 19, 16), FK_ST_OK);
  CHECK_EQ(fk_evictions(), 3);
  CHECK_EQ(fk_pages(FK_PS_FREE), 0);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 17);
  stage_prompt(8, 16);
  CHECK_EQ(OPEN(0, 20), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 20, 16), FK_ST_NO_SPACE);
  CHECK_EQ(fk_seq_spec_len(20), 0);
  node = fk_tree_find(0, FK_NO_PAGE, fk_tok_fingerprint(0));
  CHECK(node < 0);
  invariants(__LINE__);
}

static void test_pool_exhaustion_pinned(void) {
  int seq;

  /* every page pinned: an error completion, never a wait */
  setup("pool exhausted by pins", FK_BUILD_SMALL);
  fk_cfg_global(1, 64, 128, 0);
  fk_cfg_tenant(0, 1, fk_num_pages() + 10, 0, 0, fk_num_pages());
  for (seq = 0; seq < 16; seq++) {
    CHECK_EQ(OPEN(0, seq), FK_ST_OK);
    CHECK_EQ(APPEND(0, seq, seq < 15 ? 16384 : 1007 * 16), FK_ST_OK);
    CHECK_EQ(PIN(0, seq, seq < 15 ? 16384 : 1007 * 16), FK_ST_OK);
  }
  CHECK_EQ(fk_pages(FK_PS_PINNED), fk_num_pages() - 17);
  CHECK_EQ(OPEN(0, 16), FK_ST_OK);
  CHECK_EQ(APPEND(0, 16, 1), FK_ST_NO_SPACE);
  stage_prompt(5, 16);
  CHECK_EQ(PREFIX(0, 16, 16), FK_ST_NO_SPACE);
  CHECK_EQ(fk_seq_spec_len(16), 0);
  CHECK_EQ(FREE(0, 3), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), 1041);
}

static void test_pins(void) {
  int parent;
  int child;

  /* L2: pins cover a prefix and come off deepest first */
  setup("pins", FK_BUILD_SMALL);
  stage_prompt(6, 32);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 32), FK_ST_OK);
  fill_all(0, 0);
  parent = fk_seq_page(0, 0);
  child = fk_seq_page(0, 1);
  CHECK_EQ(PIN(0, 0, 32), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_PINNED), 2);
  CHECK_EQ(UNPIN(0, 0, 16), FK_ST_OK);
  CHECK_EQ(fk_page_pins(parent), 1);
  CHECK_EQ(fk_page_pins(child), 0);
  CHECK_EQ(fk_page_state(child), FK_PS_REFERENCED);
  CHECK_EQ(fk_tenant_pinned(0), 1);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  CHECK_EQ(fk_lru_at(0), child);
  CHECK_EQ(fk_lru_at(1), parent);
  CHECK_EQ(fk_tenant_pinned(0), 0);
  fk_cfg_global(1, fk_num_pages(), fk_num_pages(), 16);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(fk_evictions(), 2);
  CHECK_EQ(fk_model_errors(), 0);
}

static void test_pins_follow(void) {
  int p0;
  int p1;
  int p2;

  /* FORK does not copy the pinned length, and copy on write moves the pin */
  setup("pins follow fork and copy", FK_BUILD_SMALL);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(APPEND(0, 0, 20), FK_ST_OK);
  p0 = fk_seq_page(0, 0);
  p1 = fk_seq_page(0, 1);
  CHECK_EQ(PIN(0, 0, 20), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 1), FK_ST_OK);
  CHECK_EQ(fk_seq_pinned_len(1), 0);
  CHECK_EQ(fk_seq_len(1), 20);
  CHECK_EQ(fk_tenant_usage(0), 2);
  CHECK_EQ(UNPIN(0, 1, 0), FK_ST_OK);
  CHECK_EQ(fk_page_pins(p0), 1);
  CHECK_EQ(fk_page_pins(p1), 1);
  CHECK_EQ(APPEND(0, 0, 1), FK_ST_OK);
  p2 = fk_seq_page(0, 1);
  CHECK(p2 != p1);
  CHECK_EQ(fk_page_pins(p1), 0);
  CHECK_EQ(fk_page_pins(p2), 1);
  CHECK_EQ(fk_page_refs(p1), 1);
  CHECK_EQ(fk_tenant_usage(0), 3);
  CHECK_EQ(UNPIN(0, 0, 0), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_PINNED), 0);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  CHECK_EQ(FREE(0, 1), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), fk_num_pages());

  /* the rollback of a speculative copy moves the pin back */
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(APPEND(0, 0, 20), FK_ST_OK);
  p1 = fk_seq_page(0, 1);
  CHECK_EQ(PIN(0, 0, 20), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 1), FK_ST_OK);
  CHECK_EQ(DRAFT(0, 0, 8), FK_ST_OK);
  p2 = fk_seq_page(0, 1);
  CHECK(p2 != p1);
  CHECK_EQ(fk_page_pins(p2), 1);
  CHECK_EQ(fk_page_pins(p1), 0);
  CHECK_EQ(fk_page_refs(p1), 2);
  CHECK_EQ(COMMIT(0, 0, 0), FK_ST_OK);
  CHECK_EQ(fk_seq_page(0, 1), p1);
  CHECK_EQ(fk_page_pins(p1), 1);
  CHECK_EQ(fk_page_state(p2), FK_PS_FREE);
  CHECK_EQ(fk_seq_len(0), 20);
}

static void test_speculation(void) {
  int p0;
  int p1;
  int copy;

  setup("speculation", FK_BUILD_SMALL);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(APPEND(0, 0, 10), FK_ST_OK);

  /* drafts across a page boundary, partly accepted */
  CHECK_EQ(DRAFT(0, 0, 8), FK_ST_OK);
  CHECK_EQ(fk_seq_spec_len(0), 18);
  CHECK_EQ(fk_pages(FK_PS_REFERENCED), 2);
  CHECK_EQ(COMMIT(0, 0, 5), FK_ST_OK);
  CHECK_EQ(fk_seq_len(0), 15);
  CHECK_EQ(fk_pages(FK_PS_REFERENCED), 1);
  CHECK_EQ(fk_seq_page(0, 1), -1);

  /* accepted into the new page */
  CHECK_EQ(DRAFT(0, 0, 3), FK_ST_OK);
  CHECK_EQ(COMMIT(0, 0, 2), FK_ST_OK);
  CHECK_EQ(fk_seq_len(0), 17);
  CHECK_EQ(fk_pages(FK_PS_REFERENCED), 2);

  /* copy on write under speculation, then kept */
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 1), FK_ST_OK);
  p0 = fk_seq_page(0, 0);
  p1 = fk_seq_page(0, 1);
  CHECK_EQ(DRAFT(0, 0, 8), FK_ST_OK);
  copy = fk_seq_page(0, 1);
  CHECK(copy != p1);
  CHECK_EQ(fk_page_refs(p1), 2);
  CHECK_EQ(fk_tenant_usage(0), 3);
  CHECK_EQ(COMMIT(0, 0, 1), FK_ST_OK);
  CHECK_EQ(fk_page_refs(p1), 1);
  CHECK_EQ(fk_seq_page(0, 1), copy);
  CHECK_EQ(fk_seq_page(1, 1), p1);
  CHECK_EQ(fk_page_refs(p0), 2);

  /* drafts that roll back return their pages */
  CHECK_EQ(fk_seq_len(0), 18);
  CHECK_EQ(DRAFT(0, 0, 8), FK_ST_OK);
  CHECK_EQ(COMMIT(0, 0, 0), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_REFERENCED), 3);

  /* FREE rolls back outstanding drafts */
  CHECK_EQ(DRAFT(0, 0, 8), FK_ST_OK);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  CHECK_EQ(FREE(0, 1), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), fk_num_pages());
}

static void test_shared_page_writes(void) {
  int block;

  /* filled tree pages and shared pages are never written */
  setup("shared page writes", FK_BUILD_SMALL);
  stage_prompt(8, 64);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 64), FK_ST_OK);
  CHECK_EQ(fk_pkt_decode(0, 0, 0, 63, 64, 1), FK_ST_OK);
  fill_all(0, 0);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 1, 64), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 4);
  for (block = 0; block < 4; block++) {
    CHECK_EQ(fk_page_refs(fk_seq_page(1, block)), 1);
  }
  CHECK_EQ(fk_pkt_decode(0, 1, 0, 63, 64, 1), FK_ST_SHARED_PAGE);
  CHECK_EQ(fk_pkt_decode(0, 1, 0, 63, 64, 0), FK_ST_OK);
  CHECK_EQ(fk_pkt_fill(0, 1, 3), FK_ST_SHARED_PAGE);

  /* an unfilled node with one reference takes its FILL */
  stage_prompt(9, 40);
  CHECK_EQ(OPEN(0, 2), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 2, 40), FK_ST_OK);
  CHECK_EQ(fk_pkt_fill(0, 2, 1), FK_ST_OK);
  CHECK_EQ(fk_page_filled(fk_seq_page(2, 1)), 1);
  CHECK_EQ(fk_pkt_fill(0, 2, 1), FK_ST_SHARED_PAGE);
  CHECK_EQ(fk_pkt_fill(0, 2, 2), FK_ST_OK);
  CHECK_EQ(fk_pkt_decode(0, 2, 0, 39, 40, 1), FK_ST_OK);

  /* a private page shared by FORK */
  CHECK_EQ(OPEN(0, 3), FK_ST_OK);
  CHECK_EQ(FORK(0, 2, 3), FK_ST_OK);
  CHECK_EQ(fk_pkt_decode(0, 2, 0, 39, 40, 1), FK_ST_SHARED_PAGE);
  CHECK_EQ(fk_pkt_fill(0, 3, 2), FK_ST_SHARED_PAGE);
  CHECK_EQ(APPEND(0, 2, 0), FK_ST_OK);
  CHECK_EQ(fk_pkt_decode(0, 2, 0, 39, 40, 1), FK_ST_OK);
  CHECK_EQ(fk_pkt_decode(0, 3, 0, 39, 40, 1), FK_ST_OK);
}

static void test_charges(void) {
  int seq;

  /* one charge per distinct page */
  setup("distinct page charges", FK_BUILD_SMALL);
  stage_prompt(10, 240);
  fk_cfg_tenant(0, 1, 15 + 100, 0, 0, 0);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 240), FK_ST_OK);
  fill_all(0, 0);
  CHECK_EQ(fk_tenant_usage(0), 15);
  for (seq = 1; seq <= 100; seq++) {
    CHECK_EQ(OPEN(0, seq), FK_ST_OK);
    fk_cfg_tenant(0, 1, 15 + seq + 15, 0, 0, 0);
    CHECK_EQ(PREFIX(0, seq, 240), FK_ST_OK);
    CHECK_EQ(fk_cpl_hits(), 15);
    CHECK_EQ(APPEND(0, seq, 16), FK_ST_OK);
  }
  CHECK_EQ(fk_tenant_usage(0), 115);
  CHECK_EQ(fk_page_refs(fk_seq_page(0, 0)), 101);
  fk_cfg_tenant(0, 1, 115, 0, 0, 0);
  CHECK_EQ(OPEN(0, 101), FK_ST_OK);
  CHECK_EQ(FORK(0, 1, 101), FK_ST_OK);
  CHECK_EQ(fk_tenant_usage(0), 115);
  CHECK_EQ(APPEND(0, 101, 1), FK_ST_QUOTA);
  CHECK_EQ(PREFIX(0, 0, 16), FK_ST_BAD_STATE);
  for (seq = 0; seq <= 101; seq++) {
    CHECK_EQ(FREE(0, seq), FK_ST_OK);
  }
  CHECK_EQ(fk_tenant_usage(0), 0);
}

static void test_quota_isolation(void) {
  int seq;
  int pages = 16384;

  /* R3: B at its quota hits A's prompt; A's charges leave with A */
  setup("quota isolation", FK_BUILD_SMALL);
  fk_cfg_tenant(0, 1, 200, 0, 0, 0);
  fk_cfg_tenant(1, 1, 7, 0, 0, 0);
  stage_prompt(11, 128);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 128), FK_ST_OK);
  fill_all(0, 0);
  CHECK_EQ(OPEN(1, 1), FK_ST_OK);
  CHECK_EQ(PREFIX(1, 1, 128), FK_ST_QUOTA);
  fk_cfg_tenant(1, 1, 8, 0, 0, 0);
  CHECK_EQ(PREFIX(1, 1, 128), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 8);
  CHECK_EQ(fk_tenant_usage(1), 8);
  CHECK_EQ(fk_charge_pairs(), 16);
  CHECK_EQ(APPEND(1, 1, 1), FK_ST_QUOTA);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  CHECK_EQ(fk_tenant_usage(0), 0);
  CHECK_EQ(OPEN(0, 2), FK_ST_OK);
  CHECK_EQ(APPEND(0, 2, 200 * 16), FK_ST_OK);
  CHECK_EQ(FREE(0, 2), FK_ST_OK);
  CHECK_EQ(FREE(1, 1), FK_ST_OK);

  /* L4: B revives an evictable prompt inside the shared pool; A within its reserve still allocates */
  setup("reserve isolation", FK_BUILD_SMALL);
  fk_cfg_global(1, 0, 0, 16);
  fk_cfg_tenant(0, 1, pages, pages - 384, 0, 0);
  fk_cfg_tenant(1, 1, 1000, 0, 1, 0);
  stage_prompt(12, 64 * 16);
  CHECK_EQ(OPEN(1, 1), FK_ST_OK);
  CHECK_EQ(PREFIX(1, 1, 64 * 16), FK_ST_OK);
  fill_all(1, 1);
  CHECK_EQ(FREE(1, 1), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 64);
  CHECK_EQ(OPEN(1, 2), FK_ST_OK);
  CHECK_EQ(APPEND(1, 2, 303 * 16), FK_ST_OK);
  CHECK_EQ(OPEN(1, 1), FK_ST_OK);
  CHECK_EQ(PREFIX(1, 1, 64 * 16), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 64);
  CHECK_EQ(fk_tenant_usage(1), 367);
  CHECK_EQ(APPEND(1, 2, 16), FK_ST_NO_SPACE);
  CHECK_EQ(fk_tenant_usage(1), 367);
  for (seq = 10; seq < 25; seq++) {
    CHECK_EQ(OPEN(0, seq), FK_ST_OK);
    CHECK_EQ(APPEND(0, seq, 16384), FK_ST_OK);
  }
  CHECK_EQ(OPEN(0, 25), FK_ST_OK);
  CHECK_EQ(APPEND(0, 25, (pages - 384 - 15 * 1024 - 16) * 16), FK_ST_OK);

  /* with nothing evictable A reaches its own reserve exactly, and the 17 held pages stay free */
  CHECK_EQ(fk_pages(FK_PS_FREE), 33);
  CHECK_EQ(fk_lru_len(), 0);
  CHECK_EQ(fk_tenant_usage(0), pages - 384 - 16);
  CHECK_EQ(APPEND(0, 25, 16 * 16), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), 17);
  CHECK_EQ(fk_tenant_usage(0), pages - 384);
  CHECK_EQ(OPEN(0, 26), FK_ST_OK);
  CHECK_EQ(APPEND(0, 26, 1), FK_ST_NO_SPACE);
  CHECK_EQ(fk_tenant_usage(0), pages - 384);
  CHECK_EQ(fk_charge_pairs(), pages - 17);
}

static void test_prefix_failure(void) {
  int before;
  int seq;

  /* misses beyond the FREE pages evict, because the charges cover every page in use */
  setup("prefix failure", FK_BUILD_SMALL);
  fk_cfg_global(1, 0, 0, 0);
  stage_prompt(14, 40 * 16);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 40 * 16), FK_ST_OK);
  fill_all(0, 0);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  for (seq = 1; seq <= 16; seq++) {
    CHECK_EQ(OPEN(0, seq), FK_ST_OK);
    CHECK_EQ(APPEND(0, seq, seq < 16 ? 16384 : 964 * 16), FK_ST_OK);
  }
  CHECK_EQ(fk_pages(FK_PS_FREE), 20);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 40);
  before = fk_tenant_usage(0);
  stage_prompt(13, 30 * 16);
  CHECK_EQ(OPEN(0, 20), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 20, 30 * 16), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 0);
  CHECK_EQ(fk_tenant_usage(0), before + 30);
  CHECK_EQ(fk_evictions(), 10);
  CHECK_EQ(fk_tree_nodes(), 60);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 30);
  CHECK_EQ(fk_pages(FK_PS_FREE), 0);
  invariants(__LINE__);

  /* with background eviction the released walk is evicted to the high watermark */
  fk_cfg_global(1, 64, 128, 16);
  CHECK_EQ(FREE(0, 20), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_FREE), 60);
  CHECK_EQ(OPEN(0, 20), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 20, 30 * 16), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 0);
}

static void test_prefix_stop(void) {
  int pages[4];
  int node3;
  int node4;
  int block;

  /* a PREFIX stopped by a read error or teardown releases last block first, as FREE does */
  setup("prefix stopped", FK_BUILD_SMALL);
  stage_prompt(15, 64);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 64), FK_ST_OK);
  fill_all(0, 0);
  for (block = 0; block < 4; block++) {
    pages[block] = fk_seq_page(0, block);
  }
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  stage_prompt(15, 96);
  fk_tok_set(48, 7);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  fk_prefix_stop(5, FK_ST_MEM_ERROR);
  CHECK_EQ(PREFIX(0, 1, 96), FK_ST_MEM_ERROR);
  CHECK_EQ(fk_cmd_check(FK_ST_MEM_ERROR, 0, FK_NO_PAGE), 0);
  CHECK_EQ(fk_seq_open(1), 1);
  CHECK_EQ(fk_seq_spec_len(1), 0);
  CHECK_EQ(fk_seq_anchor(1), FK_NO_PAGE);
  CHECK_EQ(fk_tenant_usage(0), 0);
  CHECK_EQ(fk_tree_nodes(), 4);
  node3 = fk_tree_find(0, pages[2], fk_tok_fingerprint(3));
  node4 = fk_tree_find(0, node3, fk_tok_fingerprint(4));
  CHECK(node3 < 0 && node4 < 0);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 4);
  CHECK_EQ(fk_lru_at(0), pages[3]);
  CHECK_EQ(fk_lru_at(1), pages[2]);
  CHECK_EQ(fk_lru_at(2), pages[1]);
  CHECK_EQ(fk_lru_at(3), pages[0]);

  /* stopped among the hits, and before the first block */
  fk_prefix_stop(2, FK_ST_ABORTED);
  CHECK_EQ(PREFIX(0, 1, 96), FK_ST_ABORTED);
  CHECK_EQ(fk_lru_at(1), pages[2]);
  CHECK_EQ(fk_lru_at(2), pages[1]);
  CHECK_EQ(fk_lru_at(3), pages[0]);
  fk_prefix_stop(0, FK_ST_ABORTED);
  CHECK_EQ(PREFIX(0, 1, 96), FK_ST_ABORTED);
  CHECK_EQ(fk_pages(FK_PS_EVICTABLE), 4);

  /* the stop is dropped after a command that is not a PREFIX, and the prompt inserts again */
  fk_prefix_stop(0, FK_ST_ABORTED);
  CHECK_EQ(OPEN(0, 2), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 2, 96), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 3);
  CHECK_EQ(fk_tree_nodes(), 7);
  invariants(__LINE__);
}

/* charges held by a command in flight count in the checks of later commands */
static void test_held_charges(void) {
  setup("held charges", FK_BUILD_SMALL);
  fk_cfg_tenant(0, 1, 300, 0, 0, 0);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  fk_charge_hold(0, 200);
  CHECK_EQ(APPEND(0, 0, 150 * 16), FK_ST_QUOTA);
  fk_charge_hold(0, -200);
  CHECK_EQ(APPEND(0, 0, 150 * 16), FK_ST_OK);
  CHECK_EQ(fk_tenant_usage(0), 150);
  invariants(__LINE__);
}

static void test_commit(void) {
  int p1;
  int copy;
  int shared;

  /* COMMIT(k) keeps the first k drafts, block by block */
  setup("commit", FK_BUILD_SMALL);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(APPEND(0, 0, 28), FK_ST_OK);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 1), FK_ST_OK);
  p1 = fk_seq_page(0, 1);
  CHECK_EQ(DRAFT(0, 0, 8), FK_ST_OK);
  copy = fk_seq_page(0, 1);
  CHECK(copy != p1);
  CHECK(fk_seq_page(0, 2) >= 0);
  CHECK_EQ(fk_tenant_usage(0), 4);
  CHECK_EQ(COMMIT(0, 0, 3), FK_ST_OK);
  CHECK_EQ(fk_seq_len(0), 31);
  CHECK_EQ(fk_seq_spec_len(0), 31);
  CHECK_EQ(fk_seq_page(0, 1), copy);
  CHECK_EQ(fk_seq_page(0, 2), -1);
  CHECK_EQ(fk_page_refs(p1), 1);
  CHECK_EQ(fk_tenant_usage(0), 3);
  CHECK_EQ(DRAFT(0, 0, 5), FK_ST_OK);
  CHECK_EQ(COMMIT(0, 0, 5), FK_ST_OK);
  CHECK_EQ(fk_seq_len(0), 36);
  CHECK_EQ(fk_tenant_usage(0), 4);

  /* COMMIT(0) undoes a speculative copy-on-write */
  CHECK_EQ(OPEN(0, 2), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 2), FK_ST_OK);
  shared = fk_seq_page(0, 2);
  CHECK_EQ(DRAFT(0, 0, 4), FK_ST_OK);
  copy = fk_seq_page(0, 2);
  CHECK(copy != shared);
  CHECK_EQ(fk_tenant_usage(0), 5);
  CHECK_EQ(COMMIT(0, 0, 0), FK_ST_OK);
  CHECK_EQ(fk_seq_page(0, 2), shared);
  CHECK_EQ(fk_page_refs(shared), 2);
  CHECK_EQ(fk_page_state(copy), FK_PS_FREE);
  CHECK_EQ(fk_seq_len(0), 36);
  CHECK_EQ(fk_tenant_usage(0), 4);
}

static void test_free_with_pins(void) {
  int pages[3];
  int old;
  int block;
  int len;

  /* FREE drops the pins first; a page another sequence maps stays referenced */
  setup("free with pins", FK_BUILD_SMALL);
  stage_prompt(16, 48);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 0, 48), FK_ST_OK);
  fill_all(0, 0);
  for (block = 0; block < 3; block++) {
    pages[block] = fk_seq_page(0, block);
  }
  CHECK_EQ(PIN(0, 0, 48), FK_ST_OK);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 1), FK_ST_OK);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  CHECK_EQ(fk_seq_pinned_len(0), 0);
  CHECK_EQ(fk_tenant_pinned(0), 0);
  CHECK_EQ(fk_pages(FK_PS_PINNED), 0);
  CHECK_EQ(fk_pages(FK_PS_REFERENCED), 3);
  CHECK_EQ(FREE(0, 1), FK_ST_OK);
  CHECK_EQ(fk_lru_at(0), pages[2]);
  CHECK_EQ(fk_lru_at(2), pages[0]);

  /* the only holder: pinned pages reach the LRU list last block first */
  CHECK_EQ(OPEN(0, 2), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 2, 48), FK_ST_OK);
  CHECK_EQ(fk_cpl_hits(), 3);
  CHECK_EQ(PIN(0, 2, 40), FK_ST_OK);
  CHECK_EQ(FREE(0, 2), FK_ST_OK);
  CHECK_EQ(fk_lru_at(0), pages[2]);
  CHECK_EQ(fk_lru_at(1), pages[1]);
  CHECK_EQ(fk_lru_at(2), pages[0]);

  /* a pinned block under a speculative copy */
  CHECK_EQ(OPEN(0, 3), FK_ST_OK);
  CHECK_EQ(APPEND(0, 3, 20), FK_ST_OK);
  old = fk_seq_page(3, 1);
  CHECK_EQ(PIN(0, 3, 20), FK_ST_OK);
  CHECK_EQ(OPEN(0, 4), FK_ST_OK);
  CHECK_EQ(FORK(0, 3, 4), FK_ST_OK);
  CHECK_EQ(DRAFT(0, 3, 8), FK_ST_OK);
  CHECK_EQ(fk_page_pins(fk_seq_page(3, 1)), 1);
  len = fk_lru_len();
  CHECK_EQ(FREE(0, 3), FK_ST_OK);
  CHECK_EQ(fk_pages(FK_PS_PINNED), 0);
  CHECK_EQ(fk_page_pins(old), 0);
  CHECK_EQ(fk_page_refs(old), 1);
  CHECK_EQ(fk_tenant_pinned(0), 0);
  CHECK_EQ(fk_lru_len(), len);
  CHECK_EQ(fk_tenant_usage(0), 2);
}

static void test_fork_destination(void) {
  /* the destination must be open, of the same tenant and empty */
  setup("fork destination", FK_BUILD_SMALL);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(APPEND(0, 0, 20), FK_ST_OK);
  CHECK_EQ(PIN(0, 0, 20), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 1), FK_ST_BAD_SEQ);
  CHECK_EQ(OPEN(1, 1), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 1), FK_ST_BAD_SEQ);
  CHECK_EQ(FORK(0, 0, 256), FK_ST_BAD_SEQ);
  CHECK_EQ(OPEN(0, 2), FK_ST_OK);
  CHECK_EQ(APPEND(0, 2, 1), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 2), FK_ST_BAD_STATE);

  /* empty again after its drafts rolled back */
  CHECK_EQ(OPEN(0, 3), FK_ST_OK);
  CHECK_EQ(DRAFT(0, 3, 4), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 3), FK_ST_BAD_STATE);
  CHECK_EQ(COMMIT(0, 3, 0), FK_ST_OK);
  CHECK_EQ(FORK(0, 0, 3), FK_ST_OK);
  CHECK_EQ(fk_seq_len(3), 20);
  CHECK_EQ(fk_seq_pinned_len(3), 0);
  CHECK_EQ(fk_tenant_pinned(0), 2);
  CHECK_EQ(FORK(0, 3, 0), FK_ST_BAD_STATE);
}

static void test_teardown_order(void) {
  int seqs[3] = {9, 4, 6};
  int pages[3];
  int i;

  /* teardown frees in ascending sequence number, each as FREE */
  setup("teardown order", FK_BUILD_SMALL);
  for (i = 0; i < 3; i++) {
    stage_prompt(20 + i, 16);
    CHECK_EQ(OPEN(0, seqs[i]), FK_ST_OK);
    CHECK_EQ(PREFIX(0, seqs[i], 16), FK_ST_OK);
    fill_all(0, seqs[i]);
    pages[i] = fk_seq_page(seqs[i], 0);
  }
  CHECK_EQ(PIN(0, 4, 16), FK_ST_OK);
  fk_teardown_start(0);
  CHECK_EQ(fk_teardown(0), 3);
  invariants(__LINE__);
  CHECK_EQ(fk_lru_at(0), pages[1]);
  CHECK_EQ(fk_lru_at(1), pages[2]);
  CHECK_EQ(fk_lru_at(2), pages[0]);
  CHECK_EQ(fk_tenant_usage(0), 0);
  CHECK_EQ(fk_tenant_pinned(0), 0);
  CHECK_EQ(fk_pages(FK_PS_PINNED), 0);
  CHECK_EQ(fk_seq_open(4), 0);
}

static void test_binding(void) {
  int page;

  setup("binding", FK_BUILD_SMALL);
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  CHECK_EQ(APPEND(0, 0, 32), FK_ST_OK);
  page = fk_seq_page(0, 1);
  CHECK_EQ(fk_bind(0, 0, 900), 0);
  CHECK_EQ(fk_bind(0, 0, 900), 0);
  CHECK_EQ(fk_bind(0, 1, 900), 1);
  CHECK_EQ(fk_bind(0, 0, 901), 1);
  CHECK_EQ(fk_bind(0, 1, 901), 0);
  CHECK_EQ(fk_model_page(901), page);
  CHECK_EQ(fk_bind(0, 2, 902), 1);
  CHECK_EQ(FREE(0, 0), FK_ST_OK);
  CHECK_EQ(fk_dut_page(page), -1);
  CHECK_EQ(fk_model_page(901), -1);

  /* hinted pages are taken as the engine chose them */
  CHECK_EQ(OPEN(0, 0), FK_ST_OK);
  fk_hint_page(0, 0, 5000);
  fk_hint_page(0, 1, 17);
  CHECK_EQ(APPEND(0, 0, 20), FK_ST_OK);
  CHECK_EQ(fk_seq_page(0, 0), 5000);
  CHECK_EQ(fk_seq_page(0, 1), 17);
  CHECK_EQ(fk_dut_page(17), 17);
  CHECK_EQ(OPEN(0, 1), FK_ST_OK);
  fk_hint_page(1, 0, 17);
  CHECK_EQ(fk_cmd(0, FK_OP_APPEND, 0, 1, 0, 1), FK_ST_OK);
  CHECK_EQ(fk_model_errors(), 1);
}

static void test_shares(void) {
  int t;
  int pick;
  long long total = 0;

  g_case = "shares";
  fk_share_reset();
  fk_drr_reset(1024);
  for (t = 0; t < 8; t++) {
    fk_share_tenant(t, t + 1, 1);
    fk_drr_tenant(t, t + 1, 1000000);
  }
  CHECK(fabs(fk_share_expected(7) - 8.0 / 36.0) < 1e-12);
  for (pick = 0; pick < 36 * 100; pick++) {
    t = fk_drr_pick();
    CHECK(t >= 0 && t < 8);
  }
  for (t = 0; t < 8; t++) {
    total += fk_drr_bytes(t);
  }
  for (t = 0; t < 8; t++) {
    CHECK_EQ(fk_drr_bytes(t), 1024LL * 100 * (t + 1));
    CHECK(fk_share_check(t, fk_drr_bytes(t), total, 0.03));
  }
  CHECK(!fk_share_check(0, 2 * fk_drr_bytes(0), total, 0.03));
}

static void test_deficit_cap(void) {
  int pick;
  int run = 0;
  int longest = 0;

  g_case = "deficit cap";
  fk_drr_reset(1);
  fk_drr_tenant(0, 2, 1000);
  fk_drr_tenant(1, 1, 1000);

  /* tenant 0 waits through many turns, then issues at most four quanta in a row */
  fk_drr_wait(0, 1);
  for (pick = 0; pick < 20; pick++) {
    CHECK_EQ(fk_drr_pick(), 1);
  }
  /* the owed credit (capped at 16 quanta) comes back at up to three extra quanta a turn */
  fk_drr_wait(0, 0);
  for (pick = 0; pick < 40; pick++) {
    if (fk_drr_pick() == 0) {
      run++;
      longest = run > longest ? run : longest;
    } else {
      run = 0;
    }
  }
  CHECK_EQ(longest, 8);
  CHECK_EQ(fk_drr_bytes(0), 36);
  CHECK_EQ(fk_drr_bytes(0) + fk_drr_bytes(1), 60);
}

static void bind_identity(int seq) {
  int block;

  for (block = 0; block < (fk_seq_spec_len(seq) + 15) / 16; block++) {
    fk_bind(seq, block, fk_seq_page(seq, block));
  }
}

static void test_batch_fetches(void) {
  int seq;
  int block;

  setup("batch fetches", FK_BUILD_LARGE);
  stage_prompt(3, 2048);
  CHECK_EQ(OPEN(0, 20), FK_ST_OK);
  CHECK_EQ(PREFIX(0, 20, 2048), FK_ST_OK);
  fill_all(0, 20);
  for (seq = 21; seq < 25; seq++) {
    CHECK_EQ(OPEN(0, seq), FK_ST_OK);
    CHECK_EQ(PREFIX(0, seq, 2048), FK_ST_OK);
    CHECK_EQ(fk_seq_anchor_depth(seq), 128);
  }
  CHECK_EQ(APPEND(0, 21, 2048), FK_ST_OK);
  CHECK_EQ(APPEND(0, 22, 52), FK_ST_OK);
  CHECK_EQ(OPEN(0, 25), FK_ST_OK);
  CHECK_EQ(FORK(0, 24, 25), FK_ST_OK);
  CHECK_EQ(fk_seq_anchor_depth(25), 128);
  CHECK_EQ(fk_seq_anchor_depth(20), 0);
  for (seq = 20; seq < 26; seq++) {
    bind_identity(seq);
  }

  /* one batch of four, then a pair and a masked row alone */
  fk_fetch_reset();
  fk_batch_begin();
  CHECK_EQ(fk_batch_member(21, 4096), 0);
  CHECK_EQ(fk_batch_member(22, 2100), 0);
  CHECK_EQ(fk_batch_member(23, 100), 0);
  CHECK_EQ(fk_batch_member(24, 1), 0);
  CHECK_EQ(fk_batch_member(25, 1), 1);
  fk_batch_end();
  fk_batch_begin();
  CHECK_EQ(fk_batch_member(22, 2100), 0);
  CHECK_EQ(fk_batch_member(24, 0), 1);
  CHECK_EQ(fk_batch_member(20, 100), 1);
  CHECK_EQ(fk_batch_member(23, 100), 0);
  fk_batch_end();
  fk_batch_begin();
  CHECK_EQ(fk_batch_member(24, 0), 0);
  fk_batch_end();
  for (block = 0; block < 128; block++) {
    CHECK_EQ(fk_fetch_count(fk_seq_page(21, block)), 2);
  }
  for (block = 128; block < 256; block++) {
    CHECK_EQ(fk_fetch_count(fk_seq_page(21, block)), 1);
  }
  for (block = 128; block < 132; block++) {
    CHECK_EQ(fk_fetch_count(fk_seq_page(22, block)), 2);
  }
  CHECK_EQ(fk_fetch_groups(0), 2 * 128 + 128 + 2 * 4);
}

static void test_free_read_error(void) {
  setup("free after read errors", FK_BUILD_SMALL);
  CHECK_EQ(OPEN(0, 5), FK_ST_OK);
  CHECK_EQ(APPEND(0, 5, 40), FK_ST_OK);
  CHECK_EQ(PIN(0, 5, 16), FK_ST_OK);
  fk_free_read_error();
  CHECK_EQ(FREE(0, 5), FK_ST_MEM_ERROR);
  CHECK_EQ(fk_seq_open(5), 0);
  CHECK_EQ(fk_tenant_usage(0), 0);
  CHECK_EQ(fk_tenant_pinned(0), 0);
  CHECK_EQ(fk_pages(FK_PS_FREE), fk_num_pages());
  CHECK_EQ(OPEN(0, 5), FK_ST_OK);
  CHECK_EQ(FREE(0, 5), FK_ST_OK);
}

static unsigned g_random = 12345;

static int draw(int range) {
  g_random = g_random * 1103515245u + 12345u;
  return (int)((g_random >> 8) % (unsigned)range);
}

static void stage_random_prompt(int prompt, int tokens) {
  int i;

  /* prompts share their first blocks with lower-numbered ones */
  fk_tok_clear();
  for (i = 0; i < tokens; i++) {
    fk_tok_set(i, (i / 16 < prompt % 4 ? 0 : prompt) * 100000 + i);
  }
}

static void test_random(void) {
  int step;
  int t;

  setup("random operations", FK_BUILD_SMALL);
  fk_cfg_global(1, fk_num_pages() - 100, fk_num_pages() - 80, 16);
  for (t = 0; t < 4; t++) {
    fk_cfg_tenant(t, t + 1, 30 + 15 * t, 10, t / 2, 12);
  }
  for (step = 0; step < 4000; step++) {
    int seq = draw(32);
    int tenant = draw(10) ? seq % 4 : draw(4);
    int tokens;

    switch (draw(11)) {
      case 0:
        OPEN(tenant, seq);
        break;
      case 1:
      case 2:
        if (fk_seq_open(seq) && draw(2)) {
          FREE(tenant, seq);
          OPEN(tenant, seq);
        }
        tokens = 1 + draw(10 * 16);
        stage_random_prompt(draw(8), tokens);
        if (draw(8) == 0) {
          fk_prefix_stop(draw(12), draw(2) ? FK_ST_MEM_ERROR : FK_ST_ABORTED);
        }
        if (PREFIX(tenant, seq, tokens) == FK_ST_OK && draw(2)) {
          fill_all(tenant, seq);
        }
        break;
      case 3:
        APPEND(tenant, seq, draw(draw(4) ? 40 : 400));
        break;
      case 4:
        DRAFT(tenant, seq, 1 + draw(8));
        break;
      case 5:
        COMMIT(tenant, seq, draw(9));
        break;
      case 6:
        FORK(tenant, seq, tenant + 4 * draw(8));
        break;
      case 7:
        FREE(tenant, seq);
        OPEN(tenant, seq);
        break;
      case 8:
        if (draw(2)) {
          PIN(tenant, seq, draw(fk_seq_len(seq) + 1));
        } else {
          UNPIN(tenant, seq, draw(fk_seq_pinned_len(seq) + 1));
        }
        break;
      case 9:
        fk_pkt_fill(tenant, seq, draw(12));
        invariants(__LINE__);
        break;
      default:
        fk_pkt_decode(tenant, seq, 0, draw(200), draw(200), draw(2));
        break;
    }
  }
  CHECK(fk_evictions() > 0);
  CHECK_EQ(fk_model_errors(), 0);
  for (t = 0; t < 4; t++) {
    fk_teardown_start(t);
    fk_teardown(t);
  }
  invariants(__LINE__);
  CHECK_EQ(fk_pages(FK_PS_REFERENCED) + fk_pages(FK_PS_PINNED), 0);
}

int main(void) {
  test_formats();
  test_attention();
  test_lifecycle();
  test_status_codes();
  test_packets();
  test_prefix_reuse();
  test_concurrent_prompts();
  test_domain_split();
  test_lru_and_eviction();
  test_command_eviction();
  test_unfilled_release();
  test_lazy_eviction();
  test_lookup_reserve_zero();
  test_pool_exhaustion_pinned();
  test_pins();
  test_pins_follow();
  test_speculation();
  test_shared_page_writes();
  test_charges();
  test_quota_isolation();
  test_prefix_failure();
  test_prefix_stop();
  test_held_charges();
  test_commit();
  test_free_with_pins();
  test_fork_destination();
  test_teardown_order();
  test_binding();
  test_shares();
  test_deficit_cap();
  test_batch_fetches();
  test_free_read_error();
  test_random();
  printf("test_model: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
