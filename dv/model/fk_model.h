#ifndef FK_MODEL_H
#define FK_MODEL_H

/*
 * Every function uses plain C types so that it can be imported over DPI-C
 * as it stands: int is int, long long is longint, double is real. A
 * "const void *" argument is a 512-bit beat (64 bytes, byte 0 in bits 7:0)
 * and is imported as "input bit [511:0]", which the simulator passes as
 * an array of 32-bit words, least significant first.
 *
 * The engine may allocate any free page, so the model's page numbers are
 * its own unless the testbench passes the engine's choice by fk_hint_page.
 * Pages are otherwise compared through fk_bind and fk_dut_page.
 */

#ifdef __cplusplus
extern "C" {
#endif

/* builds */
#define FK_BUILD_LARGE 0
#define FK_BUILD_SMALL 1

#define FK_PAGE_TOKENS 16
#define FK_HEAD_DIM 128
#define FK_Q_HEADS 8
#define FK_MAX_BLOCKS 1024
#define FK_MAX_TOKENS (FK_MAX_BLOCKS * FK_PAGE_TOKENS)
#define FK_MAX_DRAFTS 8
#define FK_NO_PAGE 0xffff

/* status codes */
#define FK_ST_OK 0x00
#define FK_ST_BAD_OPCODE 0x01
#define FK_ST_BAD_SEQ 0x02
#define FK_ST_BAD_STATE 0x03
#define FK_ST_BAD_POSITION 0x04
#define FK_ST_BAD_LENGTH 0x05
#define FK_ST_SHARED_PAGE 0x06
#define FK_ST_QUOTA 0x07
#define FK_ST_PIN_BUDGET 0x08
#define FK_ST_NO_SPACE 0x09
#define FK_ST_MEM_ERROR 0x0a
#define FK_ST_ABORTED 0x0b
#define FK_ST_TORN_DOWN 0x0c
#define FK_ST_BAD_TYPE 0x0d
#define FK_ST_DRAFTS_PENDING 0x0e
#define FK_ST_BAD_ARG 0x0f

/* opcodes and packet types */
#define FK_OP_OPEN 0x01
#define FK_OP_PREFIX 0x02
#define FK_OP_APPEND 0x03
#define FK_OP_COMMIT 0x04
#define FK_OP_FORK 0x05
#define FK_OP_FREE 0x06
#define FK_OP_PIN 0x07
#define FK_OP_UNPIN 0x08
#define FK_CMD_FLAG_SPECULATIVE 0x01

#define FK_PKT_DECODE 0x01
#define FK_PKT_FILL 0x02

/* page states */
#define FK_PS_FREE 0
#define FK_PS_REFERENCED 1
#define FK_PS_EVICTABLE 2
#define FK_PS_PINNED 3

/* number formats */
double fk_fp8_to_double(int code);
int fk_fp8_from_double(double value);
int fk_fp8_from_double_sat(double value);
double fk_bf16_to_double(int code);
int fk_bf16_from_double(double value);
double fk_bf16_ulp(double value);

/*
 * fk_fp8_from_double rounds to nearest even and, like the E4M3FN type of
 * common ML libraries, turns a value of magnitude 464 or more into NaN.
 * fk_fp8_from_double_sat clamps to +-448 instead, for generating stimulus.
 */

/* fingerprints */
long long fk_crc64(const void *data, int bytes);
long long fk_fingerprint_block(const void *tokens);

/* token staging for PREFIX and fingerprints */
void fk_tok_clear(void);
void fk_tok_set(int index, int token_id);
int fk_tok_get(int index);
long long fk_tok_fingerprint(int block);

/* attention reference */
void fk_att_begin(int ctx_len);
void fk_att_set_q(int q_head, int dim, int bf16);
void fk_att_set_q_beat(int beat, const void *data);
void fk_att_set_kv(int token, int dim, int k_fp8, int v_fp8);
void fk_att_set_chunk(int token, int chunk, const void *data);
void fk_att_set_block_scales(int block, int k_scale_bf16, int v_scale_bf16);
void fk_att_run(void);
double fk_att_out(int q_head, int dim);
int fk_att_out_bf16(int q_head, int dim);
double fk_att_bound(int q_head, int dim);
int fk_att_check(int q_head, int dim, int got_bf16);
int fk_att_check_beat(int beat, const void *data);
int fk_att_errors(void);

/* saturation of the base-2 score, 2^23 - 2^-16 */
#define FK_SCORE_LIMIT (8388608.0 - 1.0 / 65536.0)

/*
 * fk_att_run computes softmax(q.k x k_scale / sqrt(128)) (v x v_scale) in
 * float64 over the quantized inputs. When any base-2 score u = s x log2(e)
 * lies beyond FK_SCORE_LIMIT, every u is clamped to +-FK_SCORE_LIMIT and
 * the weights are 2^(u - max u), as the engine's score range prescribes. fk_att_check returns 1 when got is
 * within max(2 BF16 ulps of the float64 result, 2^-12 x the row's largest
 * |v x v_scale|), and for context length 0 only when got is +0. Checks that
 * fail are counted by fk_att_errors until the next fk_att_begin.
 */

/* the same in one call, for scripts; out and out_bf16 hold 8 x 128 */
int fk_att_compute(int ctx_len, const unsigned short *q, const unsigned char *k, const unsigned char *v,
                   const unsigned short *k_scale, const unsigned short *v_scale, double *out,
                   unsigned short *out_bf16);

/* model state */
int fk_model_init(int build);
void fk_cfg_global(int heads, int low_watermark, int high_watermark, int lookup_reserve);
void fk_cfg_tenant(int tenant, int weight, int quota, int reserve, int domain, int pin_budget);
void fk_cfg_domain_split(int split);
void fk_cfg_eviction(int lazy);
int fk_evict_to(int free_pages);
int fk_num_pages(void);
int fk_num_seqs(void);
int fk_num_tenants(void);

/*
 * After fk_model_init every page is FREE, no sequence is open and the
 * settings hold their reset values: one head, watermarks 64 and 128, a
 * lookup reserve of 16, a domain split of 0, and for every tenant weight 1, quota 0, reserve 0,
 * domain equal to its index and pin budget 0. Settings passed to the model
 * are the active ones, so call it when an apply has taken effect.
 *
 * fk_cfg_eviction(1) stops the model's own background eviction, for
 * traffic in which the engine evicts while commands overlap. The model
 * then evicts only when the engine shows it: a hinted page that is
 * EVICTABLE in the model is reached by evicting from the LRU head, and
 * fk_evict_to evicts from the head until the model has as many FREE pages
 * as the engine reports. fk_evict_to returns 1 when the model already has
 * more FREE pages than that, or runs out of EVICTABLE ones, so eviction
 * out of LRU order shows up there. fk_model_init restores the default.
 */

/* commands, applied whole in the order the testbench sees them */
int fk_cmd(int tenant, int opcode, int flags, int seq, int seq_dst, long long count);
int fk_cpl_status(void);
int fk_cpl_hits(void);
int fk_cpl_anchor(void);
int fk_cmd_check(int status, int hits, int dut_anchor);
void fk_cmd_set_address(long long address);
void fk_prefix_stop(int block, int status);
int fk_hint_page(int seq, int block, int dut_page);
void fk_hint_clear(void);
void fk_teardown_start(int tenant);
int fk_teardown(int tenant);
void fk_free_read_error(void);
void fk_prefix_key_held(int block);
void fk_charge_hold(int tenant, int pages);

/*
 * fk_cmd returns the expected completion status and leaves hits and the
 * anchor (model page, or FK_NO_PAGE) for fk_cpl_hits and fk_cpl_anchor.
 * PREFIX takes its count tokens from the staging area, and its address
 * from fk_cmd_set_address (0 when not set). fk_cmd_check compares a
 * completion of the last command with the expected one, translating the
 * anchor through the page binding (it binds an unbound anchor), and
 * returns 0 on a match.
 *
 * fk_hint_page tells the model, before fk_cmd, which page the engine
 * mapped at a block that the command allocates (read from the block table
 * after the completion). The model then allocates that page, so its page
 * numbers are the engine's and node-table sets match. A hinted page that
 * is neither FREE nor the LRU head in the model counts in fk_model_errors.
 * Hints are dropped after every fk_cmd.
 *
 * fk_prefix_stop makes the next command, if it is a PREFIX, end with the
 * given status at its node step for the given block, before that block is
 * mapped, as a verify or token read error (MEM_ERROR) or teardown
 * (ABORTED) would. The PREFIX then removes the nodes it inserted, deepest
 * first, and releases the blocks it mapped, last first, as FREE does. A
 * PREFIX that ends with NO_SPACE does the same. The stop is dropped after
 * every fk_cmd.
 *
 * A lookup miss takes a free page, and evicts the LRU head when none is
 * free, so it ends with NO_SPACE only when no page is FREE or EVICTABLE.
 *
 * An unfilled node is never put on the LRU list as a leaf. A release that
 * leaves one without reference, pin or child removes it and frees its page
 * with a new generation, and so does the removal or eviction of its last
 * child while it has no reference or pin.
 *
 * fk_charge_hold adds pages (or takes them back, when negative) to the
 * charges that the tenant's commands in flight hold, which the charge
 * checks of later commands count with the usage. A testbench holds the
 * worst-case charge of a command that it has started and not yet given to
 * fk_cmd, and returns what the engine returns before the completion.
 *
 * fk_prefix_key_held makes the next command, if it is a PREFIX, find the
 * key of the given block still held in the node table, as the node of a
 * page that was evicted during the lookup holds it until the engine removes
 * it. From that block on nothing is inserted.
 *
 * fk_free_read_error makes the next command, if it is a FREE, complete with
 * MEM_ERROR, as a block-table read that failed and was repeated makes it.
 * The FREE still releases everything, so the state is that of a FREE that
 * completes with OK.
 *
 * fk_teardown_start marks the tenant as being torn down (packets and
 * commands get TORN_DOWN), and fk_teardown frees its open sequences in
 * ascending sequence order and ends the teardown.
 */

/*
 * Background eviction runs to completion after every command and after
 * every lookup miss, so page counts and the LRU list are compared when the
 * engine is idle. Commands are applied one at a time, so the charges that
 * overlapping commands reserve are modelled only as fk_charge_hold gives
 * them.
 *
 * A charge-table set with no free way is never predicted, because the
 * table's hash is the engine's own. fk_charge_pairs returns the number of
 * distinct (tenant, page) pairs charged. While it stays below a quarter of
 * the pool the model's status is expected exactly; beyond that a testbench
 * accepts NO_SPACE from an APPEND or PREFIX as well.
 */

/* packets */
int fk_pkt_decode(int tenant, int seq, int head, int position, int ctx_len, int append);
int fk_pkt_fill(int tenant, int seq, int block);
int fk_pkt_type(int pkt_type);

/*
 * These return the result status of a packet whose beat count is right,
 * from its header fields. A FILL that returns OK on a tree node fills the
 * node at once, as if its writes had been acknowledged.
 */

/* queries */
int fk_pages(int state);
int fk_pages_never_used(void);
int fk_page_state(int page);
int fk_page_refs(int page);
int fk_page_pins(int page);
int fk_page_children(int page);
int fk_page_gen(int page);
int fk_page_is_node(int page);
int fk_page_filled(int page);
int fk_seq_open(int seq);
int fk_seq_owner(int seq);
int fk_seq_len(int seq);
int fk_seq_spec_len(int seq);
int fk_seq_pinned_len(int seq);
int fk_seq_anchor(int seq);
int fk_seq_page(int seq, int block);
int fk_tenant_usage(int tenant);
int fk_tenant_pinned(int tenant);
int fk_charge_pairs(void);
int fk_lru_len(void);
int fk_lru_at(int index);
int fk_tree_nodes(void);
int fk_tree_find(int domain, int parent, long long fingerprint);
int fk_tree_set(int bank, int domain, int parent, long long fingerprint);
int fk_evictions(void);
int fk_check_invariants(void);
int fk_model_errors(void);
const char *fk_last_error(void);

/*
 * fk_tree_find and fk_tree_set take the parent page, or FK_NO_PAGE for the
 * root. fk_model_errors counts rules the model found broken inside itself
 * or in the hints. fk_check_invariants recomputes every count from the
 * page records and the block tables and returns the number of broken rules
 * (conservation, state counts, reference, pin and child counts, LRU
 * membership and order, usage) plus fk_model_errors, with the last one
 * found in fk_last_error.
 */

/* page binding between model and engine page numbers */
int fk_bind(int seq, int block, int dut_page);
int fk_bind_page(int page, int dut_page);
int fk_dut_page(int page);
int fk_model_page(int dut_page);

/*
 * fk_bind looks up the model page that the sequence maps at the block and
 * binds it to the engine's page, or checks an existing binding. It returns
 * 0 on a consistent binding and 1 when the block is unmapped, the model
 * page is bound to another engine page, or the engine page to another
 * model page. A binding ends when its model page becomes FREE.
 */

/* test hooks */
void fk_page_poison_header(int page);

/* scheduler shares */
void fk_share_reset(void);
void fk_share_tenant(int tenant, int weight, int backlogged);
double fk_share_expected(int tenant);
int fk_share_check(int tenant, long long bytes, long long total_bytes, double tolerance);
void fk_drr_reset(int unit_bytes);
void fk_drr_tenant(int tenant, int weight, long long backlog_groups);
int fk_drr_pick(void);
void fk_drr_wait(int tenant, int waiting);
long long fk_drr_bytes(int tenant);

/* fetches under batching */
#define FK_MAX_MEMBERS 4
void fk_fetch_reset(void);
void fk_batch_begin(void);
int fk_batch_member(int seq, int ctx_len);
void fk_batch_end(void);
int fk_fetch_count(int dut_page);
long long fk_fetch_groups(int tenant);
int fk_seq_anchor_depth(int seq);

/*
 * A batch is given member by member, leader first, then closed by
 * fk_batch_end, which adds its page-head fetches: the shared blocks 0 to
 * N - 1 once for the batch, with N the largest min(anchor depth,
 * ceil(ctx_len / 16)) of its members, and every member's private blocks
 * once. fk_batch_member returns 1, and adds nothing, for a job that cannot
 * join the leader's batch (another tenant, anchor or anchor depth, no
 * anchor, a context length of 0, or a full batch). A batch of one member is
 * a job alone. fk_fetch_count gives the fetches of the page-head block of an
 * engine page, through the page binding, and fk_fetch_groups the burst
 * groups charged to a tenant (one a page-head block in the large build,
 * four in the small build). fk_seq_anchor_depth is the number of blocks
 * that the sequence's PREFIX hit, copied by FORK.
 */

/*
 * fk_share_check returns 1 when bytes / total_bytes is within tolerance
 * (relative, 0.03 for 3%) of the tenant's weight over the sum of the
 * backlogged weights. The fk_drr_ functions replay weighted deficit round
 * robin with a quantum of weight x unit_bytes per round, one burst group
 * of unit_bytes per pick, and return the picked tenant or -1. A deficit is
 * at most four quanta after the increment at the start of a turn. A tenant
 * marked by fk_drr_wait stays backlogged but issues nothing, so it keeps
 * the quanta of the turns it passes, up to that limit.
 */

#ifdef __cplusplus
}
#endif

#endif
