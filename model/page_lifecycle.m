-- Page lifecycle of fk_pgm, fk_rtree, fk_lru and the verify reads, at message level.
-- Two sequences (one per tenant, one sharing domain), three pages, two lookups of up to
-- two blocks, two distinct token blocks.

const
  NPAGES: PAGES;
  NSEQS: 2;
  NBLOCKS: 2;
  NLOOKUPS: 2;
  NTOKS: 2;
  NGENS: 2;
  NONE: NPAGES;

type
  page_t: 0..NPAGES-1;
  pagex_t: 0..NPAGES;
  seq_t: 0..NSEQS-1;
  blk_t: 0..NBLOCKS-1;
  len_t: 0..NBLOCKS;
  lk_t: 0..NLOOKUPS-1;
  tok_t: 0..NTOKS-1;
  gen_t: 0..NGENS-1;

  lk_state_t: enum { LK_IDLE, LK_STEP, LK_VERIFY, LK_DATA };

  page_r: record
    free: boolean;
    refs: 0..NSEQS;
    pins: 0..NSEQS;
    children: 0..NPAGES;
    tree: boolean;
    filled: boolean;
    gen: gen_t;
    parent: pagex_t;
    writes: 0..1;
    fill_pending: boolean;
  end;

  hdr_r: record
    valid: boolean;
    tok: tok_t;
  end;

  node_r: record
    valid: boolean;
    filled: boolean;
    parent: pagex_t;
    tok: tok_t;
    page: page_t;
    gen: gen_t;
  end;

  seq_r: record
    open: boolean;
    busy: boolean;
    spec: boolean;
    len: len_t;
    pinned: len_t;
    map: array[blk_t] of pagex_t;
  end;

  lk_r: record
    state: lk_state_t;
    seq: seq_t;
    blocks: len_t;
    blk: len_t;
    prompt: array[blk_t] of tok_t;
    parent: pagex_t;
    missed: boolean;
    stop_insert: boolean;
    node_page: page_t;
    node_gen: gen_t;
    data: hdr_r;
  end;

var
  pages: array[page_t] of page_r;
  hdrs: array[page_t] of hdr_r;
  nodes: array[page_t] of node_r;
  seqs: array[seq_t] of seq_r;
  lookups: array[lk_t] of lk_r;
  lru: array[page_t] of pagex_t;
  lru_len: 0..NPAGES;

-- LRU list

procedure lru_insert(p: page_t);
begin
  assert lru_len < NPAGES "lru overflow";
  lru[lru_len] := p;
  lru_len := lru_len + 1;
end;

procedure lru_unlink(p: page_t);
var found: boolean;
begin
  found := false;
  for i: page_t do
    if i < lru_len then
      if lru[i] = p then
        found := true;
      end;
      if found & i + 1 < lru_len then
        lru[i] := lru[i + 1];
      end;
    end;
  end;
  assert found "unlink of a page not on the list";
  lru_len := lru_len - 1;
  lru[lru_len] := NONE;
end;

function on_lru(p: page_t): boolean;
begin
  return exists i: page_t do i < lru_len & lru[i] = p end;
end;

-- page records

function take_free(p: page_t): boolean;
begin
  return pages[p].free;
end;

procedure allocate(p: page_t; parent: pagex_t);
begin
  assert pages[p].free "allocation of a page that is not free";
  assert pages[p].refs = 0 & pages[p].pins = 0 & pages[p].children = 0 & pages[p].writes = 0
    "allocation of a page in use";
  pages[p].free := false;
  pages[p].refs := 1;
  pages[p].tree := false;
  pages[p].filled := false;
  pages[p].parent := parent;
end;

procedure release(p: page_t);
begin
  assert pages[p].refs > 0 "release of an unreferenced page";
  pages[p].refs := pages[p].refs - 1;
  if pages[p].refs = 0 & pages[p].pins = 0 then
    if pages[p].tree then
      lru_insert(p);
    else
      assert pages[p].children = 0 "non-tree page with children";
      assert pages[p].writes = 0 "page freed with a write outstanding";
      pages[p].free := true;
      pages[p].parent := NONE;
    end;
  end;
end;

procedure pin(p: page_t);
begin
  if pages[p].pins = 0 & pages[p].refs = 0 then
    lru_unlink(p);
  end;
  pages[p].pins := pages[p].pins + 1;
end;

procedure unpin(p: page_t);
begin
  assert pages[p].pins > 0 "unpin of an unpinned page";
  pages[p].pins := pages[p].pins - 1;
  if pages[p].pins = 0 & pages[p].refs = 0 then
    if pages[p].tree then
      lru_insert(p);
    else
      pages[p].free := true;
      pages[p].parent := NONE;
    end;
  end;
end;

-- node table

function find_node(parent: pagex_t; tok: tok_t): pagex_t;
var found: pagex_t;
begin
  found := NONE;
  for n: page_t do
    if nodes[n].valid & nodes[n].parent = parent & nodes[n].tok = tok then
      found := n;
    end;
  end;
  return found;
end;

function free_slot(): pagex_t;
var slot: pagex_t;
begin
  slot := NONE;
  for n: page_t do
    if !nodes[n].valid then
      slot := n;
    end;
  end;
  return slot;
end;

-- sequences

function seq_writes(s: seq_t): boolean;
begin
  return exists b: blk_t do
    b < seqs[s].len & seqs[s].map[b] != NONE & pages[seqs[s].map[b]].writes > 0
  end;
end;

procedure set_pinned(s: seq_t; n: len_t);
begin
  for b: blk_t do
    if b >= n & b < seqs[s].pinned then
      unpin(seqs[s].map[b]);
    end;
  end;
  for b: blk_t do
    if b < n & b >= seqs[s].pinned then
      pin(seqs[s].map[b]);
    end;
  end;
  seqs[s].pinned := n;
end;

function mapping_count(p: page_t): 0..NSEQS * NBLOCKS;
var c: 0..NSEQS * NBLOCKS;
begin
  c := 0;
  for s: seq_t do
    for b: blk_t do
      if seqs[s].map[b] = p then
        c := c + 1;
      end;
    end;
  end;
  return c;
end;

function child_count(p: page_t): 0..NPAGES;
var c: 0..NPAGES;
begin
  c := 0;
  for q: page_t do
    if pages[q].tree & pages[q].parent = p then
      c := c + 1;
    end;
  end;
  return c;
end;

startstate "reset"
begin
  for p: page_t do
    pages[p].free := true;
    pages[p].refs := 0;
    pages[p].pins := 0;
    pages[p].children := 0;
    pages[p].tree := false;
    pages[p].filled := false;
    pages[p].gen := 0;
    pages[p].parent := NONE;
    pages[p].writes := 0;
    pages[p].fill_pending := false;
    hdrs[p].valid := false;
    undefine hdrs[p].tok;
    nodes[p].valid := false;
    nodes[p].filled := false;
    undefine nodes[p].parent;
    undefine nodes[p].tok;
    undefine nodes[p].page;
    undefine nodes[p].gen;
    lru[p] := NONE;
  end;
  lru_len := 0;
  -- sequences are taken as open; FREE empties them
  for s: seq_t do
    seqs[s].open := true;
    seqs[s].busy := false;
    seqs[s].spec := false;
    seqs[s].len := 0;
    seqs[s].pinned := 0;
    for b: blk_t do
      seqs[s].map[b] := NONE;
    end;
  end;
  for l: lk_t do
    lookups[l].state := LK_IDLE;
    undefine lookups[l].seq;
    undefine lookups[l].blocks;
    undefine lookups[l].blk;
    undefine lookups[l].prompt;
    undefine lookups[l].parent;
    undefine lookups[l].missed;
    undefine lookups[l].stop_insert;
    undefine lookups[l].node_page;
    undefine lookups[l].node_gen;
    undefine lookups[l].data;
  end;
end;

-- commands


-- each sequence runs its walks in lookup context s; token values are symmetric, so the
-- first sequence's prompt starts with token 0
ruleset s: seq_t; n: len_t; t0: tok_t; t1: tok_t do
  rule "prefix"
    seqs[s].open & !seqs[s].busy & seqs[s].len = 0 & n > 0 & lookups[s].state = LK_IDLE &
    (n = 2 | t1 = 0) & (s != 0 | t0 = 0) & (n = 1 | WITH_SEQUENCES = 0)
  ==>
  var l: lk_t;
  begin
    l := s;
    seqs[s].busy := true;
    lookups[l].state := LK_STEP;
    lookups[l].seq := s;
    lookups[l].blocks := n;
    lookups[l].blk := 0;
    lookups[l].prompt[0] := t0;
    if n = 2 then
      lookups[l].prompt[1] := t1;
    end;
    lookups[l].parent := NONE;
    lookups[l].missed := false;
    lookups[l].stop_insert := false;
  end;
end;

-- node step: read both candidate sets, compare, then either a verify read or a miss
ruleset l: lk_t do
  rule "step match"
    lookups[l].state = LK_STEP & !lookups[l].missed &
    find_node(lookups[l].parent, lookups[l].prompt[lookups[l].blk]) != NONE &
    nodes[find_node(lookups[l].parent, lookups[l].prompt[lookups[l].blk])].filled
  ==>
  var n: page_t;
  begin
    n := find_node(lookups[l].parent, lookups[l].prompt[lookups[l].blk]);
    lookups[l].node_page := nodes[n].page;
    lookups[l].node_gen := nodes[n].gen;
    lookups[l].state := LK_VERIFY;
  end;

  rule "verify read served"
    lookups[l].state = LK_VERIFY
  ==>
  begin
    lookups[l].data := hdrs[lookups[l].node_page];
    lookups[l].state := LK_DATA;
  end;

  rule "acquire"
    lookups[l].state = LK_DATA
  ==>
  var p: page_t;
  var s: seq_t;
  begin
    p := lookups[l].node_page;
    s := lookups[l].seq;
    if lookups[l].data.valid & lookups[l].data.tok = lookups[l].prompt[lookups[l].blk] &
       pages[p].gen = lookups[l].node_gen then
      -- a hit: the page must still be the node's page with the same tokens
      assert !pages[p].free "hit on a free page";
      assert pages[p].tree & pages[p].filled "hit on a page that is not a filled node";
      assert hdrs[p].valid & hdrs[p].tok = lookups[l].prompt[lookups[l].blk] "hit without a matching header";
      if pages[p].refs = 0 & pages[p].pins = 0 then
        lru_unlink(p);
      end;
      pages[p].refs := pages[p].refs + 1;
      seqs[s].map[lookups[l].blk] := p;
      lookups[l].parent := p;
      lookups[l].blk := lookups[l].blk + 1;
    else
      -- the same block is then allocated as a miss
      lookups[l].missed := true;
    end;
    if lookups[l].blk = lookups[l].blocks then
      seqs[s].len := lookups[l].blocks;
      seqs[s].busy := false;
      lookups[l].state := LK_IDLE;
      undefine lookups[l].seq;
      undefine lookups[l].blocks;
      undefine lookups[l].blk;
      undefine lookups[l].prompt;
      undefine lookups[l].parent;
      undefine lookups[l].missed;
      undefine lookups[l].stop_insert;
      undefine lookups[l].node_page;
      undefine lookups[l].node_gen;
      undefine lookups[l].data;
    else
      lookups[l].state := LK_STEP;
      undefine lookups[l].node_page;
      undefine lookups[l].node_gen;
      undefine lookups[l].data;
    end;
  end;
end;

-- a miss takes a free page from the lookup reserve, writes the header's token beat and
-- inserts a node while the chain is unbroken
ruleset l: lk_t; p: page_t do
  rule "step miss"
    lookups[l].state = LK_STEP & pages[p].free &
    (lookups[l].missed |
     find_node(lookups[l].parent, lookups[l].prompt[lookups[l].blk]) = NONE |
     !nodes[find_node(lookups[l].parent, lookups[l].prompt[lookups[l].blk])].filled)
  ==>
  var s: seq_t;
  var slot: pagex_t;
  var tok: tok_t;
  begin
    s := lookups[l].seq;
    tok := lookups[l].prompt[lookups[l].blk];
    lookups[l].missed := true;
    allocate(p, lookups[l].parent);
    hdrs[p].valid := true;
    hdrs[p].tok := tok;
    seqs[s].map[lookups[l].blk] := p;
    slot := free_slot();
    if !lookups[l].stop_insert & find_node(lookups[l].parent, tok) = NONE & slot != NONE then
      nodes[slot].valid := true;
      nodes[slot].filled := false;
      nodes[slot].parent := lookups[l].parent;
      nodes[slot].tok := tok;
      nodes[slot].page := p;
      nodes[slot].gen := pages[p].gen;
      pages[p].tree := true;
      if lookups[l].parent != NONE then
        assert pages[lookups[l].parent].tree "child inserted under a page that is not a node";
        pages[lookups[l].parent].children := pages[lookups[l].parent].children + 1;
      end;
    else
      lookups[l].stop_insert := true;
    end;
    lookups[l].parent := p;
    lookups[l].blk := lookups[l].blk + 1;
    if lookups[l].blk = lookups[l].blocks then
      seqs[s].len := lookups[l].blocks;
      seqs[s].busy := false;
      lookups[l].state := LK_IDLE;
      undefine lookups[l].seq;
      undefine lookups[l].blocks;
      undefine lookups[l].blk;
      undefine lookups[l].prompt;
      undefine lookups[l].parent;
      undefine lookups[l].missed;
      undefine lookups[l].stop_insert;
    end;
  end;
end;

-- an empty reserve ends the walk with NO_SPACE; the blocks mapped so far stay mapped
ruleset l: lk_t do
  rule "step no space"
    lookups[l].state = LK_STEP & (forall p: page_t do !pages[p].free end) &
    (lookups[l].missed |
     find_node(lookups[l].parent, lookups[l].prompt[lookups[l].blk]) = NONE |
     !nodes[find_node(lookups[l].parent, lookups[l].prompt[lookups[l].blk])].filled)
  ==>
  var s: seq_t;
  begin
    s := lookups[l].seq;
    seqs[s].len := lookups[l].blk;
    seqs[s].busy := false;
    lookups[l].state := LK_IDLE;
    undefine lookups[l].seq;
    undefine lookups[l].blocks;
    undefine lookups[l].blk;
    undefine lookups[l].prompt;
    undefine lookups[l].parent;
    undefine lookups[l].missed;
    undefine lookups[l].stop_insert;
  end;
end;

-- FILL of an unfilled node with one reference; the filled bit follows the write's response
ruleset s: seq_t; b: blk_t do
  rule "fill"
    seqs[s].open & !seqs[s].busy & b < seqs[s].len & seqs[s].map[b] != NONE &
    pages[seqs[s].map[b]].tree & !pages[seqs[s].map[b]].filled &
    pages[seqs[s].map[b]].refs = 1 & pages[seqs[s].map[b]].writes = 0
  ==>
  begin
#if WITH_SEQUENCES
    pages[seqs[s].map[b]].writes := 1;
    pages[seqs[s].map[b]].fill_pending := true;
#else
    pages[seqs[s].map[b]].filled := true;
    for n: page_t do
      if nodes[n].valid & nodes[n].page = seqs[s].map[b] & nodes[n].gen = pages[seqs[s].map[b]].gen then
        nodes[n].filled := true;
      end;
    end;
#endif
  end;

#if WITH_SEQUENCES
  rule "decode append write"
    seqs[s].open & !seqs[s].busy & b + 1 = seqs[s].len & seqs[s].map[b] != NONE &
    !pages[seqs[s].map[b]].tree & pages[seqs[s].map[b]].refs = 1 & pages[seqs[s].map[b]].writes = 0
  ==>
  begin
    pages[seqs[s].map[b]].writes := 1;
  end;
#endif
end;

#if WITH_SEQUENCES
ruleset p: page_t do
  rule "write response"
    pages[p].writes > 0
  ==>
  begin
    pages[p].writes := 0;
    if pages[p].fill_pending then
      pages[p].fill_pending := false;
      pages[p].filled := true;
      for n: page_t do
        if nodes[n].valid & nodes[n].page = p & nodes[n].gen = pages[p].gen then
          nodes[n].filled := true;
        end;
      end;
    end;
  end;
end;
#endif

#if WITH_SEQUENCES
-- speculative append of one draft block, then commit or roll back
ruleset s: seq_t; p: page_t do
  rule "append speculative"
    seqs[s].open & !seqs[s].busy & !seqs[s].spec & seqs[s].len < NBLOCKS & pages[p].free
  ==>
  begin
    allocate(p, NONE);
    seqs[s].map[seqs[s].len] := p;
    seqs[s].len := seqs[s].len + 1;
    seqs[s].spec := true;
  end;
end;

ruleset s: seq_t; keep: boolean do
  rule "commit"
    seqs[s].open & !seqs[s].busy & seqs[s].spec & !seq_writes(s)
  ==>
  var b: blk_t;
  begin
    if !keep then
      b := seqs[s].len - 1;
      if seqs[s].pinned > b then
        set_pinned(s, b);
      end;
      release(seqs[s].map[b]);
      seqs[s].map[b] := NONE;
      seqs[s].len := b;
    end;
    seqs[s].spec := false;
  end;
end;

ruleset src: seq_t; dst: seq_t do
  rule "fork"
    src != dst & seqs[src].open & seqs[dst].open & !seqs[src].busy & !seqs[dst].busy &
    !seqs[src].spec & seqs[dst].len = 0 & seqs[src].len > 0 & !seq_writes(src)
  ==>
  begin
    for b: blk_t do
      if b < seqs[src].len then
        pages[seqs[src].map[b]].refs := pages[seqs[src].map[b]].refs + 1;
        seqs[dst].map[b] := seqs[src].map[b];
      end;
    end;
    seqs[dst].len := seqs[src].len;
    seqs[dst].pinned := 0;
  end;
end;

#endif

ruleset s: seq_t do
  rule "free"
    seqs[s].open & !seqs[s].busy & !seq_writes(s) & seqs[s].len > 0
  ==>
  begin
    set_pinned(s, 0);
    for i: blk_t do
      if NBLOCKS - 1 - i < seqs[s].len then
        release(seqs[s].map[NBLOCKS - 1 - i]);
        seqs[s].map[NBLOCKS - 1 - i] := NONE;
      end;
    end;
    seqs[s].len := 0;
    seqs[s].spec := false;
  end;
end;

#if WITH_SEQUENCES
ruleset s: seq_t; n: len_t do
  rule "pin"

    seqs[s].open & !seqs[s].busy & n <= seqs[s].len & n != seqs[s].pinned
  ==>
  begin
    set_pinned(s, n);
  end;
end;
#endif

-- eviction pops the head, which must be a leaf, and moves the page's generation on.
-- The node is removed in the same step here; a walk that matched it before the eviction
-- still holds the old generation. Bound of the model: a page is not evicted again while a
-- walk holds the generation it would wrap to.
rule "evict"
  lru_len > 0 &
  !(exists l: lk_t do
      (lookups[l].state = LK_VERIFY | lookups[l].state = LK_DATA) &
      lookups[l].node_page = lru[0] & lookups[l].node_gen = (pages[lru[0]].gen + 1) % NGENS
    end)
==>
var p: page_t;
begin
  p := lru[0];
  assert pages[p].children = 0 "eviction of a page with children";
  assert pages[p].refs = 0 & pages[p].pins = 0 "eviction of a page in use";
  lru_unlink(p);
  pages[p].gen := (pages[p].gen + 1) % NGENS;
  if pages[p].parent != NONE then
    pages[pages[p].parent].children := pages[pages[p].parent].children - 1;
  end;
  pages[p].tree := false;
  pages[p].filled := false;
  pages[p].parent := NONE;
  pages[p].free := true;
  for n: page_t do
    if nodes[n].valid & nodes[n].page = p then
      nodes[n].valid := false;
      nodes[n].filled := false;
      undefine nodes[n].parent;
      undefine nodes[n].tok;
      undefine nodes[n].page;
      undefine nodes[n].gen;
    end;
  end;
end;

-- every page is in exactly one state
invariant "one state"
  forall p: page_t do
    (pages[p].free ->
       (pages[p].refs = 0 & pages[p].pins = 0 & pages[p].children = 0 & !pages[p].tree & !on_lru(p))) &
    (!pages[p].free & pages[p].pins > 0 -> !on_lru(p)) &
    (!pages[p].free & pages[p].pins = 0 & pages[p].refs > 0 -> !on_lru(p)) &
    (!pages[p].free & pages[p].pins = 0 & pages[p].refs = 0 -> (pages[p].tree & on_lru(p)))
  end;

invariant "references equal mappings"
  forall p: page_t do
    pages[p].refs = mapping_count(p)
  end;

invariant "child counts"
  forall p: page_t do
    pages[p].children = child_count(p)
  end;

invariant "every node's parent is a node"
  forall p: page_t do
    (pages[p].tree & pages[p].parent != NONE) -> pages[pages[p].parent].tree
  end;

invariant "pins cover a prefix"
  forall s: seq_t do
    forall b: blk_t do
      b < seqs[s].pinned -> (seqs[s].map[b] != NONE & pages[seqs[s].map[b]].pins > 0)
    end
  end;

invariant "lru head is a leaf"
  lru_len > 0 -> pages[lru[0]].children = 0;
