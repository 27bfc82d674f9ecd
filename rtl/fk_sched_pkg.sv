package fk_sched_pkg;

  import fk_pkg::*;

  localparam int unsigned QbufBeats = QBeats + KvTokenBeats;
  localparam int unsigned FillHeadBeats = PageHeadBytes / (HbmDataW / 8);
  localparam int unsigned PktBeatW = 10;
  localparam int unsigned NumBlocksW = BlockW + 1;
  localparam int unsigned TaskCountW = 7;
  localparam int unsigned DeficitW = 11;

  typedef logic [PktBeatW-1:0] pkt_beat_t;
  typedef logic [NumBlocksW-1:0] num_blocks_t;

  // job fields kept for the life of a job slot
  typedef struct packed {
    logic fill;
    logic append;
    tenant_t tenant;
    seq_t seq;
    head_t head;
    pos_t position;
    len_t ctx_len;
    block_t block;
    tag_t tag;
    bf16_t k_scale;
    bf16_t v_scale;
    logic [MaxHeads-1:0] writes;
  } job_hdr_t;

  // end of ingress for a slot
  typedef struct packed {
    job_slot_t slot;
    logic release_slot;
    status_e status;
    page_t page;
  } ingress_done_t;

  typedef enum logic [2:0] {
    SLOT_FREE = 3'd0,
    SLOT_INGRESS = 3'd1,
    SLOT_READY = 3'd2,
    SLOT_ACTIVE = 3'd3,
    SLOT_FILL_WAIT = 3'd4,
    SLOT_RESULT = 3'd5,
    SLOT_DONE = 3'd6
  } slot_state_e;

  typedef enum logic [1:0] {
    CTX_FREE = 2'd0,
    CTX_RUN = 2'd1,
    CTX_FINISH = 2'd2,
    CTX_RESULT = 2'd3
  } ctx_state_e;

  typedef struct packed {
    ctx_state_e state;
    job_slot_t slot;
    tenant_t tenant;
    seq_t seq;
    head_t head;
    num_blocks_t blocks;
    num_blocks_t next_block;
    logic [1:0] next_group;
    logic [TokW:0] last_tokens;
    logic [TaskCountW-1:0] outstanding;
    logic error;
    logic qloaded;
    logic [1:0] settle;
    logic append;
    block_t append_block;
    logic [TokW-1:0] append_token;
    bf16_t k_scale;
    bf16_t v_scale;
  } ctx_rec_t;

endpackage
