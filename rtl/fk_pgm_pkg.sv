package fk_pgm_pkg;

  import fk_pkg::*;

  // mappings of one tenant to one page, at most one per sequence
  localparam int unsigned ChargeCountW = SeqW + 1;
  localparam int unsigned ChargeWays = 4;

  // page record with the parent link that eviction needs and the charge pair of one tenant
  typedef struct packed {
    page_rec_t rec;
    logic has_parent;
    page_t parent;
    logic charge_valid;
    tenant_t charge_tenant;
    logic [ChargeCountW-1:0] charge_count;
  } pgm_rec_t;

  typedef struct packed {
    logic valid;
    tenant_t tenant;
    page_t page;
    logic [ChargeCountW-1:0] count;
  } charge_entry_t;

  typedef charge_entry_t [ChargeWays-1:0] charge_set_t;

  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_STEP = 2'd1,
    SRC_CMD  = 2'd2,
    SRC_REL  = 2'd3
  } uop_src_e;

  // one operation of the record pipeline on one page
  typedef struct packed {
    uop_src_e src;
    lookup_t lookup;
    page_t page;
    tenant_t tenant;
    gen_t gen;
    logic alloc;
    logic fresh;
    logic acquire;
    logic ref_inc;
    logic ref_dec;
    logic pin_inc;
    logic pin_dec;
    logic charge_inc;
    logic charge_dec;
    logic insert;
    logic child_inc;
    logic child_dec;
    logic set_filled;
    logic evict;
    logic pop;
    node_loc_t loc;
    logic has_parent;
    page_t parent;
    seq_t seq;
    block_t block;
  } uop_t;

  typedef struct packed {
    uop_src_e src;
    lookup_t lookup;
    page_t page;
    logic ok;
    logic charge_full;
    logic new_pair;
    page_rec_t rec;
  } uop_rsp_t;

  // The evict operation follows its pop by the pop's answer time through the pipeline and a
  // register, so its parent decrement, three cycles later, lands before the next unit's evict
  // operation reads the parent.
  localparam int unsigned RecEvictAfterPop = 2 * RecGroup - 2;

  // owner of a node-command cycle
  typedef enum logic [1:0] {
    NODE_CLASS_NONE = 2'd0,
    NODE_CLASS_SLOT = 2'd1,
    NODE_CLASS_UNIT = 2'd2,
    NODE_CLASS_REL  = 2'd3
  } node_class_e;

  typedef struct packed {
    node_class_e owner;
    lookup_t slot;
  } node_turn_t;

  typedef enum logic [1:0] {
    UNIT_SLOT = 2'd0,
    UNIT_BACK = 2'd1,
    UNIT_CMD  = 2'd2,
    UNIT_REL  = 2'd3
  } rec_unit_e;

  typedef enum logic [3:0] {
    TURN_IDLE       = 4'd0,
    TURN_POP        = 4'd1,
    TURN_EVICT      = 4'd2,
    TURN_SLOT_INC   = 4'd3,
    TURN_SLOT_DEC   = 4'd4,
    TURN_BACK_CHILD = 4'd5,
    TURN_FILL       = 4'd6,
    TURN_CMD_OP     = 4'd7,
    TURN_CMD_CHILD  = 4'd8,
    TURN_REL_OP     = 4'd9,
    TURN_REL_CHILD  = 4'd10
  } rec_turn_e;

  typedef struct packed {
    rec_turn_e kind;
    rec_unit_e unit;
    lookup_t slot;
  } rec_turn_t;

  // block walks of FREE, FORK, PIN and UNPIN
  typedef enum logic [1:0] {
    WALK_FREE  = 2'd0,
    WALK_FORK  = 2'd1,
    WALK_PIN   = 2'd2,
    WALK_UNPIN = 2'd3
  } walk_op_e;

  typedef struct packed {
    walk_op_e op;
    tenant_t tenant;
    seq_t seq;
    seq_t seq_dst;
    logic [BlockW:0] first;
    logic [BlockW:0] count;
    logic [BlockW:0] pinned_blocks;
    spec_entry_t [SpecEntries-1:0] spec;
    logic [SpecEntries-1:0] spec_valid;
  } walk_req_t;

  // next step of a command that passed the checks of its decode
  typedef enum logic [2:0] {
    DECODE_FINISH         = 3'd0,
    DECODE_RESERVE_PREFIX = 3'd1,
    DECODE_PROBE          = 3'd2,
    DECODE_FENCE_SPEC     = 3'd3,
    DECODE_FENCE_WALK     = 3'd4,
    DECODE_RESERVE_WALK   = 3'd5,
    DECODE_WALK           = 3'd6
  } decode_step_e;

  // what a packet check sees of a command that works on its sequence
  typedef enum logic [1:0] {
    HOLD_FREE   = 2'd0,
    HOLD_COMMIT = 2'd1,
    HOLD_FORK   = 2'd2
  } hold_kind_e;

  typedef struct packed {
    logic valid;
    hold_kind_e kind;
    seq_t seq;
    len_t len;
  } hold_t;

  function automatic page_state_e state_of(logic pinned, logic referenced, logic tree);
    if (pinned) begin
      return PS_PINNED;
    end else if (referenced) begin
      return PS_REFERENCED;
    end else if (tree) begin
      return PS_EVICTABLE;
    end
    return PS_FREE;
  endfunction

  // blocks that hold len tokens
  function automatic logic [BlockW:0] blocks_of(len_t len);
    return (BlockW + 1)'((32'(len) + PageTokens - 1) >> 4);
  endfunction

endpackage
