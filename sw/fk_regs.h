#ifndef FK_REGS_H
#define FK_REGS_H

#include <stdint.h>

/* block identity */
#define FK_ID_VALUE 0x464B0100u
#define FK_BUILD_LARGE_VALUE 0x0A041040u
#define FK_BUILD_SMALL_VALUE 0x88010E10u

/* global registers */
#define FK_REG_ID 0x0000u
#define FK_REG_BUILD 0x0004u
#define FK_REG_STATUS 0x0008u
#define FK_REG_APPLY 0x000Cu
#define FK_REG_KV_BASE_LO 0x0010u
#define FK_REG_KV_BASE_HI 0x0014u
#define FK_REG_HDR_BASE_LO 0x0018u
#define FK_REG_HDR_BASE_HI 0x001Cu
#define FK_REG_BT_BASE_LO 0x0020u
#define FK_REG_BT_BASE_HI 0x0024u
#define FK_REG_HEADS 0x0028u
#define FK_REG_LOW_WATERMARK 0x002Cu
#define FK_REG_HIGH_WATERMARK 0x0030u
#define FK_REG_VERIFY_WAIT 0x0034u
#define FK_REG_LOOKUP_RESERVE 0x0038u
#define FK_REG_TEARDOWN 0x003Cu
#define FK_REG_ERR_STATUS 0x0040u
#define FK_REG_ERR_ENABLE 0x0044u
#define FK_REG_MEM_ERR_COUNT 0x0048u
#define FK_REG_WR_ERR_COUNT 0x004Cu
#define FK_REG_RING_FAULT_COUNT 0x0050u
#define FK_REG_PKT_ERR_COUNT 0x0054u
#define FK_REG_DOMAIN_SPLIT 0x0058u
#define FK_REG_PAGES_FREE 0x0060u
#define FK_REG_PAGES_REFERENCED 0x0064u
#define FK_REG_PAGES_EVICTABLE 0x0068u
#define FK_REG_PAGES_PINNED 0x006Cu

/* per-tenant registers */
#define FK_TENANT_BASE 0x2000u
#define FK_TENANT_STRIDE 0x80u
#define FK_TENANT_REG(t, offset) (FK_TENANT_BASE + (uint32_t)(t) * FK_TENANT_STRIDE + (offset))

#define FK_TEN_WEIGHT 0x00u
#define FK_TEN_QUOTA 0x04u
#define FK_TEN_RESERVE 0x08u
#define FK_TEN_DOMAIN 0x0Cu
#define FK_TEN_PIN_BUDGET 0x10u
#define FK_TEN_JOB_LIMIT 0x14u
#define FK_TEN_USAGE 0x18u
#define FK_TEN_PINNED 0x1Cu
#define FK_TEN_SQ_BASE_LO 0x40u
#define FK_TEN_SQ_BASE_HI 0x44u
#define FK_TEN_CQ_BASE_LO 0x48u
#define FK_TEN_CQ_BASE_HI 0x4Cu
#define FK_TEN_RING_SIZE 0x50u
#define FK_TEN_SQ_TAIL 0x54u
#define FK_TEN_SQ_HEAD 0x58u
#define FK_TEN_CQ_HEAD 0x5Cu
#define FK_TEN_CQ_TAIL 0x60u
#define FK_TEN_IRQ 0x64u
#define FK_TEN_RING_STATUS 0x68u
#define FK_TEN_CQ_HELD 0x6Cu

/* BUILD fields */
#define FK_BUILD_TENANTS_MASK 0x000000FFu
#define FK_BUILD_TENANTS_SHIFT 0u
#define FK_BUILD_PAGES_LOG2_MASK 0x0000FF00u
#define FK_BUILD_PAGES_LOG2_SHIFT 8u
#define FK_BUILD_LANES_MASK 0x000F0000u
#define FK_BUILD_LANES_SHIFT 16u
#define FK_BUILD_SEQS_LOG2_MASK 0x0F000000u
#define FK_BUILD_SEQS_LOG2_SHIFT 24u
#define FK_BUILD_SMALL 0x80000000u

/* STATUS fields */
#define FK_STATUS_SWEEP_DONE 0x00000001u
#define FK_STATUS_APPLY_PENDING 0x00000002u
#define FK_STATUS_TEARDOWN_BUSY 0x00000004u

/* APPLY fields */
#define FK_APPLY_PENDING 0x00000001u

/* base address fields; the high registers hold address bits 39:32 */
#define FK_KV_BASE_LO_MASK 0xFFFFF000u
#define FK_HDR_BASE_LO_MASK 0xFFFFFF80u
#define FK_BT_BASE_LO_MASK 0xFFFFF800u
#define FK_BASE_HI_MASK 0x000000FFu

/* global settings */
#define FK_HEADS_MASK 0x0000000Fu
#define FK_HEADS_MIN 1u
#define FK_HEADS_MAX 8u
#define FK_WATERMARK_MASK 0x0001FFFFu
#define FK_VERIFY_WAIT_MASK 0x000003FFu
#define FK_LOOKUP_RESERVE_MASK 0x0000001Fu
#define FK_DOMAIN_SPLIT_MASK 0x00000007u
#define FK_DOMAIN_SPLIT_MAX 6u

/* TEARDOWN fields */
#define FK_TEARDOWN_TENANT_MASK 0x0000003Fu
#define FK_TEARDOWN_START 0x00000100u
#define FK_TEARDOWN_BUSY 0x00000100u

/* ERR_STATUS and ERR_ENABLE bits */
#define FK_ERR_MEM_READ 0x00000001u
#define FK_ERR_MEM_WRITE 0x00000002u
#define FK_ERR_RING_FAULT 0x00000004u
#define FK_ERR_PACKET 0x00000008u
#define FK_ERR_TEARDOWN_DONE 0x00000010u
#define FK_ERR_ALL 0x0000001Fu

/* page counts and per-tenant counts */
#define FK_PAGE_COUNT_MASK 0x0001FFFFu

/* per-tenant settings */
#define FK_WEIGHT_MASK 0x000000FFu
#define FK_DOMAIN_MASK 0x0000003Fu
#define FK_JOB_LIMIT_MASK 0x0000003Fu

/* ring registers */
#define FK_RING_BASE_LO_MASK 0xFFFFFFC0u
#define FK_RING_SIZE_MASK 0x0000000Fu
#define FK_RING_SIZE_MIN 2u
#define FK_RING_SIZE_MAX 12u
#define FK_RING_INDEX_MASK 0x0000FFFFu
#define FK_IRQ_ENABLE 0x00000001u
#define FK_RING_STATUS_IDLE 0x00000001u
#define FK_RING_STATUS_FAULT 0x00000002u
#define FK_RING_STATUS_TEARDOWN 0x00000004u
#define FK_RING_STATUS_HOLD 0x00000008u
#define FK_CQ_HELD_MASK 0x0000007Fu

/*
 * A driver that sees RING_STATUS.FAULT waits for RING_STATUS.IDLE, consumes
 * the completions up to CQ_TAIL (not by phase bit), notes the descriptors
 * from SQ_HEAD to SQ_TAIL, which were not fetched, and writes RING_SIZE. The
 * CQ_HELD held completions then arrive first, at CQ indices from 0, and the
 * unfetched descriptors are submitted again. CQ_HEAD may be written for any
 * entry seen by its phase bit, before CQ_TAIL passes it.
 */

/* ring entries */
#define FK_DESC_BYTES 64u
#define FK_CPL_BYTES 16u
#define FK_TOKEN_BLOCK_BYTES 64u

/* opcodes */
#define FK_OP_OPEN 0x01u
#define FK_OP_PREFIX 0x02u
#define FK_OP_APPEND 0x03u
#define FK_OP_COMMIT 0x04u
#define FK_OP_FORK 0x05u
#define FK_OP_FREE 0x06u
#define FK_OP_PIN 0x07u
#define FK_OP_UNPIN 0x08u

#define FK_DESC_FLAG_SPECULATIVE 0x01u

/* status codes of completions and result packets */
#define FK_ST_OK 0x00u
#define FK_ST_BAD_OPCODE 0x01u
#define FK_ST_BAD_SEQ 0x02u
#define FK_ST_BAD_STATE 0x03u
#define FK_ST_BAD_POSITION 0x04u
#define FK_ST_BAD_LENGTH 0x05u
#define FK_ST_SHARED_PAGE 0x06u
#define FK_ST_QUOTA 0x07u
#define FK_ST_PIN_BUDGET 0x08u
#define FK_ST_NO_SPACE 0x09u
#define FK_ST_MEM_ERROR 0x0Au
#define FK_ST_ABORTED 0x0Bu
#define FK_ST_TORN_DOWN 0x0Cu
#define FK_ST_BAD_TYPE 0x0Du
#define FK_ST_DRAFTS_PENDING 0x0Eu
#define FK_ST_BAD_ARG 0x0Fu

#define FK_ANCHOR_NONE 0xFFFFu

/* stream packets */
#define FK_PKT_DECODE 0x01u
#define FK_PKT_FILL 0x02u
#define FK_PKT_FLAG_APPEND 0x01u

/* structures are little-endian in memory, as the engine reads them */
typedef struct {
  uint8_t opcode;
  uint8_t flags;
  uint16_t seq;
  uint16_t seq_dst;
  uint16_t reserved_lo;
  uint32_t count;
  uint32_t reserved_mid;
  uint64_t address;
  uint64_t user_tag;
  uint8_t reserved_hi[32];
} fk_desc_t;

#define FK_CPL_PHASE 0x01u

typedef struct {
  uint16_t ring_index;
  uint8_t status;
  uint8_t phase;
  uint16_t hits;
  uint16_t anchor;
  uint64_t user_tag;
} fk_cpl_t;

typedef struct {
  uint8_t type;
  uint8_t flags;
  uint8_t tenant;
  uint8_t head;
  uint16_t seq;
  uint16_t position;
  uint16_t ctx_len;
  uint16_t block;
  uint16_t tag;
  uint16_t k_scale;
  uint16_t v_scale;
  uint8_t reserved[46];
} fk_pkt_hdr_t;

typedef struct {
  uint8_t type;
  uint8_t status;
  uint8_t tenant;
  uint8_t head;
  uint16_t seq;
  uint16_t position;
  uint16_t ctx_len;
  uint16_t block;
  uint16_t tag;
  uint8_t reserved[50];
} fk_res_hdr_t;

/* layout checks without C11 */
typedef char fk_desc_size_check[(sizeof(fk_desc_t) == FK_DESC_BYTES) ? 1 : -1];
typedef char fk_cpl_size_check[(sizeof(fk_cpl_t) == FK_CPL_BYTES) ? 1 : -1];
typedef char fk_pkt_hdr_size_check[(sizeof(fk_pkt_hdr_t) == 64) ? 1 : -1];
typedef char fk_res_hdr_size_check[(sizeof(fk_res_hdr_t) == 64) ? 1 : -1];

#endif
