package fk_rtree_pkg;
  import fk_pkg::*;

  localparam int unsigned NumWays = 4;
  localparam int unsigned CountW = BlockW + 1;
  localparam int unsigned WheelW = $clog2(2 * NumLookups);
  localparam int unsigned TokenW = 32;
  localparam int unsigned HdrOutW = 5;

  typedef logic [CountW-1:0] count_t;
  typedef logic [WheelW-1:0] wheel_t;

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

  typedef enum logic [3:0] {
    CtxIdle,
    CtxWait,
    CtxRead,
    CtxCompare,
    CtxAlloc,
    CtxAllocWait,
    CtxVerify,
    CtxVerifyWait,
    CtxInsert,
    CtxRetry,
    CtxRetryWait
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

  // slot wheel: lookup c reads the table at 2c, writes at 2c+31, uses the step port at 2c+3
  // (allocate and retry) and 2c+30 (acquire), and issues its verify read at 2c+9
  function automatic logic at_slot(wheel_t now, int unsigned ctx, int unsigned offset);
    return now == wheel_t'(2 * ctx + offset);
  endfunction

endpackage
