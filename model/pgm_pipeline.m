-- fk_pgm's read-modify-write pipeline over the page records, cycle by cycle.
-- Stage 0 issues the RAM read, stage 1 takes the read data and forwards from the word in
-- stage 2 (written this cycle) and the word written in the previous cycle, stage 2 writes.
-- The record RAM returns the old word when a read and a write meet on one address.
-- Reference counts stand for the whole record; the state counts follow the transitions.
-- A packet check reads the shared bit of one page (count above one) from a RAM written with
-- every record; it takes the data a cycle later and forwards from the same two words. It must
-- see every operation issued before its read cycle.

const
  NPAGES: 2;
  MAXREF: 3;

type
  page_t: 0..NPAGES-1;
  ref_t: 0..MAXREF;
  op_t: enum { OP_INC, OP_DEC };

  stage_r: record
    valid: boolean;
    page: page_t;
    op: op_t;
    expect: ref_t;
    value: ref_t;
  end;

var
  ram: array[page_t] of ref_t;
  rdata: ref_t;
  ghost: array[page_t] of ref_t;
  s1: stage_r;
  s2: stage_r;
  w: stage_r;
  referenced: 0..NPAGES;
  chk_valid: boolean;
  chk_page: page_t;
  chk_expect: boolean;
  chk_rdata: boolean;

-- idle stages hold one canonical value, so they add no states
procedure clear_stage(var s: stage_r);
begin
  s.valid := false;
  s.page := 0;
  s.op := OP_INC;
  s.expect := 0;
  s.value := 0;
end;

procedure clock(issue: boolean; page: page_t; op: op_t; check: boolean; check_page: page_t);
var old: ref_t;
var seen: boolean;
var next_s1: stage_r;
var next_s2: stage_r;
var next_w: stage_r;
var next_rdata: ref_t;
begin
  clear_stage(next_s1);
  clear_stage(next_s2);
  clear_stage(next_w);
  next_rdata := 0;

  -- stage 1: read data, forwarded
  if s1.valid then
    old := rdata;
    if w.valid & w.page = s1.page then
      old := w.value;
    end;
    if s2.valid & s2.page = s1.page then
      old := s2.value;
    end;
    next_s2 := s1;
    if s1.op = OP_INC then
      assert old < MAXREF "count overflow";
      next_s2.value := old + 1;
      if old = 0 then
        referenced := referenced + 1;
      end;
    else
      assert old > 0 "count underflow";
      next_s2.value := old - 1;
      if old = 1 then
        referenced := referenced - 1;
      end;
    end;
    assert next_s2.value = s1.expect "pipeline result differs from the issue order";
  end;

  -- check answer: RAM word, then the previous write, then the word in stage 2
  if chk_valid then
    seen := chk_rdata;
    if w.valid & w.page = chk_page then
      seen := w.value > 1;
    end;
    if s2.valid & s2.page = chk_page then
      seen := s2.value > 1;
    end;
    assert seen = chk_expect "check sees a stale shared bit";
  end;
  chk_valid := false;
  chk_page := 0;
  chk_expect := false;
  chk_rdata := false;
  if check then
    chk_valid := true;
    chk_page := check_page;
    chk_expect := ghost[check_page] > 1;
    chk_rdata := ram[check_page] > 1;
  end;

  -- stage 0: the read sees the RAM before this cycle's write
  if issue then
    next_rdata := ram[page];
    next_s1.valid := true;
    next_s1.page := page;
    next_s1.op := op;
    if op = OP_INC then
      ghost[page] := ghost[page] + 1;
    else
      ghost[page] := ghost[page] - 1;
    end;
    next_s1.expect := ghost[page];
  end;

  -- stage 2: write
  if s2.valid then
    ram[s2.page] := s2.value;
    next_w := s2;
  end;

  s1 := next_s1;
  s2 := next_s2;
  w := next_w;
  rdata := next_rdata;
end;

startstate "reset"
begin
  for p: page_t do
    ram[p] := 0;
    ghost[p] := 0;
  end;
  rdata := 0;
  chk_valid := false;
  chk_page := 0;
  chk_expect := false;
  chk_rdata := false;
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(w);
  referenced := 0;
end;

rule "idle cycle"
  true
==>
begin
  clock(false, 0, OP_INC, false, 0);
end;

ruleset c: page_t do
  rule "check alone"
    true
  ==>
  begin
    clock(false, 0, OP_INC, true, c);
  end;
end;

ruleset p: page_t; op: op_t; check: boolean; c: page_t do
  rule "issue"
    ((op = OP_INC & ghost[p] < MAXREF) | (op = OP_DEC & ghost[p] > 0)) & (check | c = 0)
  ==>
  begin
    clock(true, p, op, check, c);
  end;
end;

invariant "drained pipeline matches the issue order"
  (!s1.valid & !s2.valid) -> forall p: page_t do ram[p] = ghost[p] end;

invariant "state count matches the records"
  (!s1.valid & !s2.valid) ->
    referenced = (ram[0] > 0 ? 1 : 0) + (ram[1] > 0 ? 1 : 0);
