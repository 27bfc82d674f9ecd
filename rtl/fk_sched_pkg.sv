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
    logic [15:0] position;
    len_t ctx_len;
    block_t block;
    tag_t tag;
    bf16_t k_scale;
    bf16_t v_scale;
    logic [MaxHeads-1:0] writes;
  } job_hdr_t;

  // end of ingress for a slot, with the sequence's anchor and its depth for batching
  typedef struct packed {
    job_slot_t slot;
    logic release_slot;
    status_e status;
    page_t page;
    page_t anchor;
    num_blocks_t shared_blocks;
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

  // other members of a batch, kept by the context that drives its shared blocks; tokens_left
  // is the member's context length minus the tokens of the shared blocks issued so far
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    len_t tokens_left;
  } batch_member_t;

  localparam int unsigned OtherMembers = MaxMembers - 1;

  // blocks 0 to batch_end - 1 of the driving context are shared with its members; a member's
  // own blocks start at next_block and wait for shared_wait to clear, and shared_left counts
  // the shared tasks that will still carry it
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
    num_blocks_t batch_end;
    batch_member_t [OtherMembers-1:0] others;
    logic shared_wait;
    num_blocks_t shared_left;
  } ctx_rec_t;

  // shared blocks a job needs, bounded by the anchor's depth
  function automatic num_blocks_t shared_need(num_blocks_t blocks, num_blocks_t shared);
    return (blocks < shared) ? blocks : shared;
  endfunction

  // a batch while its members are admitted, one a cycle
  typedef struct packed {
    logic active;
    tenant_t tenant;
    head_t head;
    page_t anchor;
    num_blocks_t shared_blocks;
    logic [MemberW:0] count;
    logic [MemberW-1:0] driver;
    num_blocks_t driver_need;
    ctx_t [MaxMembers-1:0] ctx;
    len_t [MaxMembers-1:0] ctx_len;
  } batch_form_t;

endpackage
