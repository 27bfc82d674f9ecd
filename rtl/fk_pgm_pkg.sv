package fk_pgm_pkg;

  import fk_pkg::*;

  // mappings of one tenant to one page, at most one per sequence
  localparam int unsigned ChargeCountW = SeqW + 1;
  localparam int unsigned ChargeWays = 4;

  // page record with the parent link that eviction needs
  typedef struct packed {
    page_rec_t rec;
    logic has_parent;
    page_t parent;
  } pgm_rec_t;

  typedef struct packed {
    logic valid;
    tenant_t tenant;
    page_t page;
    logic [ChargeCountW-1:0] count;
  } charge_entry_t;

  typedef charge_entry_t [ChargeWays-1:0] charge_set_t;

  typedef enum logic [1:0] {
    SRC_NONE  = 2'd0,
    SRC_STEP  = 2'd1,
    SRC_CMD   = 2'd2,
    SRC_CHECK = 2'd3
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
