-- fk_pgm's read-modify-write pipeline over the page records, cycle by cycle.
-- Stage 0 issues the RAM read, stage 1 takes the read data and forwards from the word in
-- stage 2 (written this cycle) and the word written in the previous cycle, stage 2 writes.
-- The record RAM is built from single-port banks (page modulo BANKS). A read always takes its
-- bank; a write whose bank is read, or whose page is already parked, waits in a parking buffer
-- (updated in place), and every bank that is neither read nor written stores one parked word.
-- Reads forward from the buffer, so the RAM as a whole returns the old word when a read and a
-- write meet on one address. Every issue but a node step waits while more than HOLD words were
-- parked in the previous cycle. A stream that would still overflow the buffer is left out, as
-- the RTL asserts that it never occurs.
-- Reference counts stand for the whole record; the state counts follow the transitions.
-- A packet check reads the shared bit of one page (count above one) from a RAM written with
-- every record; it takes the data a cycle later and forwards from the same two words. It must
-- see every operation issued before its read cycle.

const
  NPAGES: 3;
  MAXREF: 2;
  BANKS: 2;
  PARKED: 2;
  HOLD: 0;

type
  page_t: 0..NPAGES-1;
  ref_t: 0..MAXREF;
  op_t: enum { OP_INC, OP_DEC };
  bank_t: 0..BANKS-1;
  slot_t: 0..PARKED-1;

  parked_r: record
    valid: boolean;
    page: page_t;
    value: ref_t;
  end;

  stage_r: record
    valid: boolean;
    page: page_t;
    op: op_t;
    expect: ref_t;
    value: ref_t;
  end;

var
  ram: array[page_t] of ref_t;
  parked: array[slot_t] of parked_r;
  rdata: ref_t;
  ram_shared: array[page_t] of boolean;
  ghost: array[page_t] of ref_t;
  s1: stage_r;
  s2: stage_r;
  w: stage_r;
  referenced: 0..NPAGES;
  chk_valid: boolean;
  chk_page: page_t;
  chk_expect: boolean;
  chk_rdata: boolean;
  hold: boolean;

-- idle stages hold one canonical value, so they add no states
procedure clear_stage(var s: stage_r);
begin
  s.valid := false;
  s.page := 0;
  s.op := OP_INC;
  s.expect := 0;
  s.value := 0;
end;

procedure clear_parked(var e: parked_r);
begin
  e.valid := false;
  e.page := 0;
  e.value := 0;
end;

function bank_of(p: page_t): bank_t;
begin
  return p % BANKS;
end;

-- word of a page as the banked RAM presents it: a parked write, else the bank
function word_of(p: page_t): ref_t;
begin
  for e: slot_t do
    if parked[e].valid & parked[e].page = p then
      return parked[e].value;
    end;
  end;
  return ram[p];
end;

function parked_slot(p: page_t): 0..PARKED;
begin
  for e: slot_t do
    if parked[e].valid & parked[e].page = p then
      return e;
    end;
  end;
  return PARKED;
end;

function free_slots(): 0..PARKED;
var n: 0..PARKED;
begin
  n := 0;
  for e: slot_t do
    if !parked[e].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- a write in stage 2 that would find the buffer full if this issue were taken
function would_overflow(issue: boolean; page: page_t): boolean;
begin
  return s2.valid & issue & bank_of(page) = bank_of(s2.page) & parked_slot(s2.page) = PARKED &
    free_slots() = 0;
end;

procedure clock(issue: boolean; page: page_t; op: op_t; check: boolean; check_page: page_t);
var old: ref_t;
var seen: boolean;
var next_s1: stage_r;
var next_s2: stage_r;
var next_w: stage_r;
var next_rdata: ref_t;
var hit: 0..PARKED;
var direct: boolean;
var direct_bank: bank_t;
var drained: boolean;
var next_parked: array[slot_t] of parked_r;
begin
  next_parked := parked;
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
    chk_rdata := ram_shared[check_page];
  end;

  -- stage 0: the read sees the RAM and the buffer before this cycle's write
  if issue then
    next_rdata := word_of(page);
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

  -- stage 2: write to the bank, or park it
  direct := false;
  direct_bank := 0;
  hit := PARKED;
  if s2.valid then
    ram_shared[s2.page] := s2.value > 1;
    next_w := s2;
    hit := parked_slot(s2.page);
    if hit != PARKED then
      next_parked[hit].value := s2.value;
    elsif issue & bank_of(page) = bank_of(s2.page) then
      assert free_slots() > 0 "parking buffer overflow";
      drained := false;
      for e: slot_t do
        if !drained & !parked[e].valid then
          next_parked[e].valid := true;
          next_parked[e].page := s2.page;
          next_parked[e].value := s2.value;
          drained := true;
        end;
      end;
    else
      direct := true;
      direct_bank := bank_of(s2.page);
      ram[s2.page] := s2.value;
    end;
  end;

  -- every idle bank stores one parked word, not the one written this cycle
  for b: bank_t do
    if !(issue & bank_of(page) = b) & !(direct & direct_bank = b) then
      drained := false;
      for e: slot_t do
        if !drained & parked[e].valid & bank_of(parked[e].page) = b & e != hit then
          ram[parked[e].page] := parked[e].value;
          clear_parked(next_parked[e]);
          drained := true;
        end;
      end;
    end;
  end;
  hold := PARKED - free_slots() > HOLD;
  parked := next_parked;

  s1 := next_s1;
  s2 := next_s2;
  w := next_w;
  rdata := next_rdata;
end;

startstate "reset"
begin
  for p: page_t do
    ram[p] := 0;
    ram_shared[p] := false;
    ghost[p] := 0;
  end;
  for e: slot_t do
    clear_parked(parked[e]);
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
  hold := false;
end;

rule "idle cycle"
  !would_overflow(false, 0)
==>
begin
  clock(false, 0, OP_INC, false, 0);
end;

ruleset c: page_t do
  rule "check alone"
    !would_overflow(false, 0)
  ==>
  begin
    clock(false, 0, OP_INC, true, c);
  end;
end;

ruleset p: page_t; op: op_t; step: boolean; check: boolean; c: page_t do
  rule "issue"
    ((op = OP_INC & ghost[p] < MAXREF) | (op = OP_DEC & ghost[p] > 0)) & (check | c = 0) &
    (step | !hold) & !would_overflow(true, p)
  ==>
  begin
    clock(true, p, op, check, c);
  end;
end;

invariant "drained pipeline matches the issue order"
  (!s1.valid & !s2.valid) -> forall p: page_t do word_of(p) = ghost[p] end;

invariant "state count matches the records"
  (!s1.valid & !s2.valid) ->
    referenced = (word_of(0) > 0 ? 1 : 0) + (word_of(1) > 0 ? 1 : 0) + (word_of(2) > 0 ? 1 : 0);

invariant "one parked word per page"
  forall e: slot_t do forall f: slot_t do
    (e != f & parked[e].valid & parked[f].valid) -> parked[e].page != parked[f].page
  end end;
