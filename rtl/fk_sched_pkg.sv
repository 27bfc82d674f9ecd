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

  // header bits above the job fields, kept only for the echo in the result
  localparam int unsigned EchoHeadW = 8 - HeadW;
  localparam int unsigned EchoLenW = 16 - LenW;
  localparam int unsigned EchoBlockW = 16 - BlockW;

  typedef struct packed {
    logic [EchoHeadW-1:0]  head;
    logic [EchoLenW-1:0]   ctx_len;
    logic [EchoBlockW-1:0] block;
  } job_echo_t;

  // end of ingress for a slot, with the sequence's anchor and its depth for batching;
  // ingress_result marks a packet refused after its header, whose result the ingress sends
  typedef struct packed {
    job_slot_t slot;
    logic ingress_result;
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
    SLOT_DONE = 3'd6,
    SLOT_SENT = 3'd7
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

  // a result packet that fk_pv has taken and that has not yet left att_out
  typedef struct packed {
    ctx_t ctx;
    job_slot_t slot;
  } result_sent_t;

  // a header-only result that has not yet left att_out, and the job slot that it holds if any
  typedef struct packed {
    logic held;
    job_slot_t slot;
  } err_sent_t;

  // what the input buffer decided for a header it took: its refusal or range status, and whether
  // the sequence table is asked
  typedef struct packed {
    status_e status;
    logic check;
  } hdr_decision_t;

  // header rules of q_in packets; the caller passes the torn-down bit of the header's tenant
  localparam int unsigned PacketMaxTokens = MaxBlocks * PageTokens;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic type_known(q_hdr_t hdr);
    return (hdr.pkt_type == PKT_DECODE) || (hdr.pkt_type == PKT_FILL);
  endfunction

  // rules 1 to 5 that the header settles alone, in check order
  function automatic status_e header_refusal(q_hdr_t hdr, logic last, logic [3:0] heads, logic torn,
                                             int unsigned tenants, int unsigned seqs);
    logic is_fill;
    is_fill = hdr.pkt_type == PKT_FILL;
    if (!type_known(hdr)) begin
      return ST_BAD_TYPE;
    end else if (last) begin
      return ST_BAD_LENGTH;
    end else if (32'(hdr.tenant) >= tenants) begin
      return ST_BAD_ARG;
    end else if (!is_fill && (32'(hdr.head) >= 32'(heads))) begin
      return ST_BAD_ARG;
    end else if (torn) begin
      return ST_TORN_DOWN;
    end else if (32'(hdr.seq) >= seqs) begin
      return ST_BAD_SEQ;
    end
    return ST_OK;
  endfunction

  // rules 6 and 7 broken for every sequence length; the sequence table may still answer an
  // earlier rule, so such a packet is checked but holds no slot
  function automatic status_e header_range(q_hdr_t hdr);
    logic is_fill;
    logic append;
    is_fill = hdr.pkt_type == PKT_FILL;
    append  = !is_fill && hdr.flags[HdrFlagAppend];
    if (is_fill) begin
      return (32'(hdr.block) >= MaxBlocks) ? ST_BAD_POSITION : ST_OK;
    end else if (append && (32'(hdr.position) >= PacketMaxTokens)) begin
      return ST_BAD_POSITION;
    end else if (append && (32'(hdr.ctx_len) != 32'(hdr.position) + 1)) begin
      return ST_BAD_LENGTH;
    end else if (!append && (32'(hdr.ctx_len) > PacketMaxTokens)) begin
      return ST_BAD_LENGTH;
    end
    return ST_OK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // position of a status in the check order; BAD_LENGTH here is rule 7, because rule 2 is
  // kept apart in len_bad
  function automatic logic [3:0] check_rank(status_e status);
    unique case (status)
      ST_BAD_TYPE: return 4'd1;
      ST_BAD_ARG: return 4'd3;
      ST_TORN_DOWN: return 4'd4;
      ST_BAD_SEQ: return 4'd5;
      ST_BAD_POSITION: return 4'd6;
      ST_BAD_LENGTH: return 4'd7;
      ST_SHARED_PAGE: return 4'd8;
      ST_MEM_ERROR: return 4'd9;
      ST_OK: return 4'd15;
      default: return 4'd10;
    endcase
  endfunction

endpackage
