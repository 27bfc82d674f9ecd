package fk_rtree_pkg;
  import fk_pkg::*;

  localparam int unsigned NumWays = 4;
  localparam int unsigned CountW = BlockW + 1;
  localparam int unsigned TokenW = 32;
  localparam int unsigned HdrOutW = 5;

  typedef logic [CountW-1:0] count_t;

  // low half of a token fetch address, which covers the longest prompt
  localparam int unsigned FetchLowW = 16;

  // the step period is VERIFY_WAIT + 2; the owned cycles of two slots meet below a period of
  // 40, and below NodePeriodMin the node-command cycles reach the lookups' table cycles
  localparam int unsigned MinVerifyWait = MinPeriod - 2;


  // cycles before a slot's next table read at which each late part of a node step is decided
  localparam int unsigned AheadStart = 1;
  localparam int unsigned AheadAdvance = 2;
  localparam int unsigned AheadRetry = AheadAdvance + PgmStepLat + 1;
  localparam int unsigned AheadInsert = AheadRetry + 1;
  localparam int unsigned AheadStep = AheadInsert + PgmStepLat + 2;

  typedef struct packed {
    domain_t domain;
    logic root;
    page_t parent;
  } node_key_t;

  typedef struct packed {
    logic valid;
    logic filled;
    node_key_t key;
    fingerprint_t fp;
    page_t page;
    gen_t gen;
  } node_entry_t;

  typedef enum logic [2:0] {
    CtxIdle,
    CtxWait,
    CtxRead,
    CtxCompare,
    CtxVerify,
    CtxVerifyWait,
    CtxStep,
    CtxDrain
  } ctx_state_e;

  typedef struct packed {
    cmd_id_t cmd;
    tenant_t tenant;
    domain_t domain;
    seq_t seq;
    count_t blocks;
    count_t full_blocks;
    logic [TokW-1:0] tail_tokens;
  } ctx_info_t;

  function automatic logic [2:0] count_free(logic [NumWays-1:0] valid);
    logic [2:0] free;
    free = '0;
    for (int w = 0; w < NumWays; w++) begin
      free += 3'(!valid[w]);
    end
    return free;
  endfunction

  function automatic logic [1:0] first_free(logic [NumWays-1:0] valid);
    logic [1:0] way;
    way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (!valid[w]) begin
        way = 2'(w);
      end
    end
    return way;
  endfunction

endpackage
