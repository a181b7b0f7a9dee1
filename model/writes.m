-- Oujda-VLSU write side: tracker, write watchdog and imprecise errors

const
  NST: 2;       -- stores dispatched per run
  NOP: 2;       -- stores in the op table
  NEL: 2;       -- line writes per store, in element order
  NTRK: 2;      -- write-tracker entries
  NLINE: 1;     -- physical lines
  NBYTE: 2;     -- bytes per line
  NTAG: 2;
  NLOG: 1;      -- error log entries
  NSEQ: 4;      -- NST x NEL

type
  OpIdx: scalarset(NOP);
  Count: 0..NOP;
  El: 0..NEL-1;
  ElCount: 0..NEL;
  Order: 0..NST-1;
  Trk: scalarset(NTRK);
  Line: scalarset(NLINE);
  Byte: scalarset(NBYTE);
  Tag: scalarset(NTAG);
  Seq: 0..NSEQ;        -- 0 before the run, else 1 + commit order x NEL + element
  Strobes: array [Byte] of boolean;

  Pass: enum { P_WAIT, P_RUN, P_END };
  Fence: enum { F_NONE, F_WAIT, F_DONE };

  -- C_DATA stands for log causes 4, 5 and 6 (store data, operand image,
  -- perform-pass translation), which all suppress the line
  Cause: enum { C_BRESP, C_TIMEOUT, C_DATA };

  WriteRec: record
    line: Line;
    strobe: Strobes;     -- all clear: the line has no active byte
  end;

  OpRec: record
    valid: boolean;
    rank: 0..NOP-1;
    tag: Tag;
    committed: boolean;
    doomed: boolean;
    order: Order;        -- commit order
    pass: Pass;
    next: ElCount;       -- next write of the perform pass
    inflight: ElCount;   -- writes in flight
    w: array [El] of WriteRec;
  end;

  -- valid covers the write from AW to B on the bus; hold is the tracker's
  -- own allocation, which blocks the ID and holds later writes
  TrkRec: record
    valid: boolean;
    hold: boolean;
    line: Line;
    strobe: Strobes;
    seq: Seq;
    owner: OpIdx;        -- undefined once timed out
    applied: boolean;    -- memory has taken the write
    timed_out: boolean;
    lost: boolean;       -- the B will never come
    logged: boolean;     -- ghost
  end;

var
  may_lose: boolean;     -- a timed-out write may never get its B
  op: array [OpIdx] of OpRec;
  nops: Count;
  budget: 0..NST;
  ncommit: 0..NST;
  kill_pending: boolean;
  may_kill: boolean;     -- one kill per run
  fence: Fence;
  trk: array [Trk] of TrkRec;
  mem: array [Line] of array [Byte] of Seq;
  last: array [Line] of array [Byte] of Seq;      -- ghost, last write sent
  clean: array [Line] of array [Byte] of boolean; -- ghost, no error on it
  log: array [0..NLOG-1] of Cause;
  nlog: 0..NLOG;
  overflow: boolean;
  irq_err: boolean;      -- IRQ_STATUS [0]
  irq_ovf: boolean;      -- IRQ_STATUS [1]

-- helpers

function has_bytes(s: Strobes): boolean;
begin
  return exists b: Byte do s[b] end;
end;

function common(a: Strobes; b: Strobes): boolean;
begin
  return exists x: Byte do a[x] & b[x] end;
end;

function older(i: OpIdx; j: OpIdx): boolean;
begin
  return op[i].valid & op[j].valid & op[i].rank < op[j].rank;
end;

function oldest_uncommitted(i: OpIdx): boolean;
begin
  return op[i].valid & !op[i].committed
       & forall j: OpIdx do
           !(op[j].valid & !op[j].committed & op[j].rank < op[i].rank)
         end;
end;

-- strobe overlap hold of the next write of i
function overlap_hold(i: OpIdx): boolean;
var k: El;
begin
  k := op[i].next;
  return exists t: Trk do
           trk[t].hold & trk[t].line = op[i].w[k].line
           & common(trk[t].strobe, op[i].w[k].strobe)
         end;
end;

function lost_hold(i: OpIdx): boolean;
var k: El;
begin
  k := op[i].next;
  return exists t: Trk do
           trk[t].hold & trk[t].lost
           & trk[t].line = op[i].w[k].line
           & common(trk[t].strobe, op[i].w[k].strobe)
         end;
end;

-- skip the lines with no active byte
procedure advance(i: OpIdx);
var k: El;
begin
  while op[i].next < NEL & !has_bytes(op[i].w[op[i].next].strobe) do
    k := op[i].next;
    undefine op[i].w[k];
    op[i].next := op[i].next + 1;
  end;
  if op[i].next = NEL then op[i].pass := P_END; end;
end;

procedure retire_write(i: OpIdx);
begin
  undefine op[i].w[op[i].next];
  op[i].next := op[i].next + 1;
  advance(i);
end;

procedure log_error(c: Cause);
begin
  if nlog < NLOG then
    log[nlog] := c;
    nlog := nlog + 1;
    irq_err := true;
  else
    overflow := true;
    irq_ovf := true;
  end;
end;

procedure log_write(t: Trk; c: Cause);
begin
  assert !trk[t].logged "write logged twice";
  trk[t].logged := true;
  for b: Byte do
    if trk[t].strobe[b] & last[trk[t].line][b] = trk[t].seq then
      clean[trk[t].line][b] := false;
    end;
  end;
  log_error(c);
end;

procedure free_entry(t: Trk);
begin
  undefine trk[t];
  trk[t].valid := false;
  trk[t].hold := false;
end;

procedure remove_op(i: OpIdx);
var r: Count;
begin
  r := op[i].rank;
  for j: OpIdx do
    if op[j].valid & op[j].rank > r then op[j].rank := op[j].rank - 1; end;
  end;
  undefine op[i];
  op[i].valid := false;
  nops := nops - 1;
end;

procedure init(lose: boolean);
begin
  may_lose := lose;
  for i: OpIdx do undefine op[i]; op[i].valid := false; end;
  nops := 0;
  budget := NST;
  ncommit := 0;
  kill_pending := false;
  may_kill := true;
  fence := F_NONE;
  for t: Trk do
    undefine trk[t];
    trk[t].valid := false;
    trk[t].hold := false;
  end;
  for l: Line do
    for b: Byte do
      mem[l][b] := 0;
      last[l][b] := 0;
      clean[l][b] := true;
    end;
  end;
  undefine log;
  nlog := 0;
  overflow := false;
  irq_err := false;
  irq_ovf := false;
end;

startstate "every B comes"
begin
  init(false);
end;

startstate "a timed-out B may never come"
begin
  init(true);
end;

-- core: dispatch, commit, kill, fence

-- each write is on line l0 or l1 with no byte (p = 0), byte b only (p = 1)
-- or both bytes (p = 2)
ruleset i: OpIdx; t: Tag;
        l0: Line; b0: Byte; p0: 0..2; l1: Line; b1: Byte; p1: 0..2 do
  rule "dispatch"
    !op[i].valid & budget > 0 & fence != F_WAIT
    & !exists j: OpIdx do op[j].valid & !op[j].committed & op[j].tag = t end
  ==>
  begin
    op[i].valid := true;
    op[i].rank := nops;
    op[i].tag := t;
    op[i].committed := false;
    op[i].doomed := kill_pending;   -- accepted in the kill cycle
    op[i].pass := P_WAIT;
    op[i].next := 0;
    op[i].inflight := 0;
    op[i].w[0].line := l0;
    op[i].w[1].line := l1;
    for b: Byte do
      op[i].w[0].strobe[b] := p0 = 2 | (p0 = 1 & b = b0);
      op[i].w[1].strobe[b] := p1 = 2 | (p1 = 1 & b = b1);
    end;
    for k: El do
      if !has_bytes(op[i].w[k].strobe) then undefine op[i].w[k].line; end;
    end;
    nops := nops + 1;
    budget := budget - 1;
  end;
endruleset;

-- capture and check are not modelled: a store has completed when dispatched
ruleset i: OpIdx do
  rule "commit"
    oldest_uncommitted(i) & !op[i].doomed
  ==>
  begin
    op[i].committed := true;
    op[i].order := ncommit;
    ncommit := ncommit + 1;
  end;
endruleset;

-- kill by tag: the uncommitted op of that tag and every younger op
ruleset t: Tag do
  rule "kill"
    may_kill & !kill_pending
    & exists i: OpIdx do op[i].valid & !op[i].committed & op[i].tag = t end
  ==>
  var r: 0..NOP-1;
  begin
    for i: OpIdx do
      if op[i].valid & !op[i].committed & op[i].tag = t then r := op[i].rank; end;
    end;
    for j: OpIdx do
      if op[j].valid & op[j].rank >= r then
        assert !op[j].committed "kill reaches a committed store";
        op[j].doomed := true;
      end;
    end;
    kill_pending := true;
    may_kill := false;
  end;
endruleset;

rule "kill apply"
  kill_pending
==>
begin
  for i: OpIdx do
    if op[i].valid & op[i].doomed then
      assert op[i].pass = P_WAIT & op[i].inflight = 0 "killed store performed";
      remove_op(i);
    end;
  end;
  kill_pending := false;
end;

rule "fence request"
  fence = F_NONE
==>
begin
  fence := F_WAIT;
end;

-- Outstanding means counted in a store's writes in flight, so a timed-out
-- write whose B has not come does not hold the fence.
rule "fence accept"
  fence = F_WAIT & nops = 0 & !kill_pending
==>
begin
  for t: Trk do
    if trk[t].valid then
      assert trk[t].timed_out "fence with a counted write in flight";
    end;
  end;
  fence := F_DONE;
end;

-- perform passes, one at a time in commit order

ruleset i: OpIdx do
  rule "perform start"
    op[i].valid & op[i].committed & op[i].pass = P_WAIT
    & !exists j: OpIdx do
        op[j].valid & op[j].committed & op[j].pass = P_RUN
      end
    & !exists j: OpIdx do
        older(j, i) & op[j].committed & op[j].pass = P_WAIT
      end
  ==>
  begin
    op[i].pass := P_RUN;
    advance(i);
  end;

  -- double-bit error in a data slot or operand image, or a fault on the
  -- perform-pass translation
  rule "suppress line"
    op[i].valid & op[i].pass = P_RUN
  ==>
  begin
    log_error(C_DATA);
    retire_write(i);
  end;
endruleset;

ruleset i: OpIdx; t: Trk do
  rule "aw w"
    op[i].valid & op[i].pass = P_RUN & !trk[t].hold
    & !overlap_hold(i)
  ==>
  var k: El; l: Line;
  begin
    assert op[i].committed & !op[i].doomed "write from an uncommitted store";
    assert !trk[t].valid "write ID reused before its B";
    k := op[i].next;
    l := op[i].w[k].line;
    trk[t].valid := true;
    trk[t].hold := true;
    trk[t].line := l;
    trk[t].strobe := op[i].w[k].strobe;
    trk[t].seq := op[i].order * NEL + k + 1;
    trk[t].owner := i;
    trk[t].applied := false;
    trk[t].timed_out := false;
    trk[t].lost := false;
    trk[t].logged := false;
    for b: Byte do
      if trk[t].strobe[b] then
        assert last[l][b] < trk[t].seq "writes sent out of order";
        last[l][b] := trk[t].seq;
        clean[l][b] := true;
      end;
    end;
    op[i].inflight := op[i].inflight + 1;
    retire_write(i);
  end;
endruleset;

-- memory side: a write is applied at any point between AW and its B

ruleset t: Trk do
  rule "memory applies"
    trk[t].valid & !trk[t].applied
  ==>
  var l: Line;
  begin
    l := trk[t].line;
    for b: Byte do
      if trk[t].strobe[b] then
        assert mem[l][b] < trk[t].seq "memory written out of order";
        mem[l][b] := trk[t].seq;
      end;
    end;
    trk[t].applied := true;
  end;

endruleset;

-- OKAY only after the write is applied; an error response may come with or
-- without it
ruleset t: Trk; okay: boolean do
  rule "b"
    trk[t].valid & !trk[t].lost & (!okay | trk[t].applied)
  ==>
  var i: OpIdx;
  begin
    if !trk[t].timed_out then
      i := trk[t].owner;
      op[i].inflight := op[i].inflight - 1;
      if !okay then log_write(t, C_BRESP); end;
    end;
    free_entry(t);
  end;
endruleset;

ruleset t: Trk do
  -- The store stops counting the write, so it can leave, but the entry and
  -- its strobes stay until the late B.
  rule "write timeout"
    trk[t].valid & !trk[t].timed_out
  ==>
  var i: OpIdx;
  begin
    i := trk[t].owner;
    op[i].inflight := op[i].inflight - 1;
    undefine trk[t].owner;
    trk[t].timed_out := true;
    log_write(t, C_TIMEOUT);
  end;

  rule "b lost"
    may_lose & trk[t].valid & trk[t].timed_out & !trk[t].lost
  ==>
  begin
    trk[t].lost := true;
  end;
endruleset;

ruleset i: OpIdx do
  rule "store leave"
    op[i].valid & op[i].committed & op[i].pass = P_END & op[i].inflight = 0
  ==>
  begin
    remove_op(i);
  end;
endruleset;

-- Software takes the interrupt in one step: it pops every entry, pops the
-- empty log to clear the overflow flag and writes ones to IRQ_STATUS.
rule "interrupt service"
  irq_err | irq_ovf
==>
begin
  undefine log;
  nlog := 0;
  overflow := false;
  irq_err := false;
  irq_ovf := false;
end;

-- properties

invariant "log entry without interrupt"
  nlog = 0 | irq_err;

invariant "overflow without interrupt"
  !overflow | irq_ovf;

function counted(i: OpIdx): ElCount;
var n: ElCount;
begin
  n := 0;
  for t: Trk do
    if trk[t].valid & !trk[t].timed_out then
      if trk[t].owner = i then n := n + 1; end;
    end;
  end;
  return n;
end;

invariant "writes in flight"
  forall i: OpIdx do !op[i].valid | op[i].inflight = counted(i) end;

-- Only the end of a run, or a perform pass held for good by a B that will
-- never come, may have no move.
function blocked_for_good(): boolean;
begin
  return exists i: OpIdx do
           op[i].valid & op[i].pass = P_RUN & lost_hold(i)
         end;
end;

function finished(): boolean;
begin
  return budget = 0 & nops = 0 & !kill_pending & fence = F_DONE
       & forall t: Trk do !trk[t].valid | trk[t].lost end;
end;

invariant "memory at the end"
  !finished()
  | forall l: Line do forall b: Byte do
      !clean[l][b] | mem[l][b] = last[l][b]
    end end;

rule "end"
  finished() | blocked_for_good()
==>
begin
end;
