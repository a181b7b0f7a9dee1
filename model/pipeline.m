-- Oujda-VLSU op table, queue and AGU scheduling, one rule per clock cycle

const
  NOP: 3;      -- ops from dispatch to commit or leaving ord
  NQ: 1;       -- dispatch queue
  NTAB: 2;     -- op table
  NLINE: 2;    -- lines per pass
  NSLOT: 2;    -- store data slots, one per store
  NIMG: 1;     -- operand images, one per indexed store
  NTRK: 2;     -- write-tracker entries
  NID: 2;      -- read IDs
  NCRED: 2;    -- TLB credits
  NDISP: 4;    -- ops dispatched before the model starts over
  KILL_NEW: NOP + 1;  -- kill names the op dispatched in the same cycle

type
  OpIdx: 0..NOP-1;
  OpOpt: 0..NOP;        -- NOP means none
  Rank: 0..NOP-1;
  Line: 0..NLINE;
  Rid: 0..NID-1;
  RidOpt: 0..NID;
  Trk: 0..NTRK-1;
  TrkOpt: 0..NTRK;
  Cred: 0..NCRED;

  Kind: enum { LOAD, STORE, STORE_IDX };
  Place: enum { NONE, QUEUE, TABLE, WB };
  -- WAIT: not started; CHECK/PASS: AGU pass; READY: check ended;
  -- COMMITTED: waiting for its perform pass; PERFORM; DRAIN: writes in flight
  Stage: enum { WAIT, PASS, CHECK, READY, COMMITTED, PERFORM, DRAIN };

  OpRec: record
    place: Place;
    rank: Rank;
    kind: Kind;
    overlap: boolean;   -- load range meets every older store
    stage: Stage;
    committed: boolean;
    completed: boolean;
    inflight: 0..NLINE; -- reads or writes issued and not returned
    removed: boolean;   -- ghost, covered by a kill from the core
  end;

  PassRec: record
    op: OpOpt;
    left: Line;
  end;

  IdRec: record
    busy: boolean;
    owner: OpOpt;       -- NOP once discarded
  end;

  XlatRec: record
    op: OpOpt;          -- NOP once killed
  end;

var
  op: array [OpIdx] of OpRec;
  pass: PassRec;
  next: OpOpt;
  slots: 0..NSLOT;
  images: 0..NIMG;
  trk: array [Trk] of OpOpt;        -- owner or NOP when free
  rid: array [Rid] of IdRec;
  xlat: array [0..NCRED-1] of XlatRec;
  nxlat: Cred;
  kill_reg: OpOpt;
  may_kill: boolean;     -- cleared for the rest of the round by "no kill"
  budget: 0..NDISP;

-- helpers

function count_place(p: Place): 0..NOP;
var n: 0..NOP;
begin
  n := 0;
  for i: OpIdx do
    if op[i].place = p then n := n + 1; end;
  end;
  return n;
end;

function live(i: OpIdx): boolean;
begin
  return op[i].place != NONE;
end;

function older(a: OpIdx; b: OpIdx): boolean;
begin
  return live(a) & live(b) & op[a].rank < op[b].rank;
end;

function is_store(i: OpIdx): boolean;
begin
  return op[i].kind != LOAD;
end;

-- holds are decided before a pass and never stall one
function held(i: OpIdx): boolean;
begin
  return op[i].kind = LOAD
       & exists s: OpIdx do
           older(s, i) & op[s].place = TABLE & is_store(s)
           & (op[s].stage = WAIT | op[s].stage = CHECK | op[i].overlap)
         end;
end;

function eligible(i: OpIdx): boolean;
begin
  return op[i].place = TABLE & op[i].stage = WAIT & !held(i);
end;

function perform_ready(i: OpIdx): boolean;
begin
  return op[i].place = TABLE & op[i].stage = COMMITTED
       & !exists s: OpIdx do
           older(s, i) & op[s].place = TABLE
           & (op[s].stage = COMMITTED | op[s].stage = PERFORM)
         end;
end;

-- oldest committed store that still has to perform, else oldest op not held
function select_next(): OpOpt;
var best: OpOpt;
begin
  best := NOP;
  for i: OpIdx do
    if perform_ready(i) & (pass.op != i) then
      if best = NOP then best := i; elsif op[i].rank < op[best].rank then best := i; end;
    end;
  end;
  if best != NOP then return best; end;
  for i: OpIdx do
    if eligible(i) & (pass.op != i) then
      if best = NOP then best := i; elsif op[i].rank < op[best].rank then best := i; end;
    end;
  end;
  return best;
end;

function free_id(): RidOpt;
begin
  for r: Rid do
    if !rid[r].busy then return r; end;
  end;
  return NID;
end;

function free_trk(): TrkOpt;
begin
  for t: Trk do
    if trk[t] = NOP then return t; end;
  end;
  return NTRK;
end;

procedure drop(i: OpIdx);
var r: Rank;
begin
  r := op[i].rank;
  for j: OpIdx do
    if live(j) & op[j].rank > r then op[j].rank := op[j].rank - 1; end;
  end;
  undefine op[i];
  op[i].place := NONE;
end;

-- resources held by an op that leaves ord
procedure leave_table(i: OpIdx);
begin
  if is_store(i) then
    slots := slots - 1;
    if op[i].kind = STORE_IDX then images := images - 1; end;
  end;
end;

procedure start_pass(i: OpIdx);
begin
  pass.op := i;
  pass.left := NLINE;
  switch op[i].stage
    case WAIT:
      if is_store(i) then op[i].stage := CHECK; else op[i].stage := PASS; end;
    case COMMITTED:
      op[i].stage := PERFORM;
  end;
end;

procedure end_pass(i: OpIdx);
begin
  switch op[i].stage
    case CHECK:
      op[i].stage := READY;
    case PASS:
      leave_table(i);
      op[i].place := WB;
    case PERFORM:
      op[i].stage := DRAIN;
  end;
  pass.op := NOP;
  undefine pass.left;
end;

startstate
begin
  for i: OpIdx do undefine op[i]; op[i].place := NONE; end;
  pass.op := NOP;
  undefine pass.left;
  next := NOP;
  slots := 0;
  images := 0;
  for t: Trk do trk[t] := NOP; end;
  for r: Rid do rid[r].busy := false; rid[r].owner := NOP; end;
  for x: 0..NCRED-1 do xlat[x].op := NOP; end;
  nxlat := 0;
  kill_reg := NOP;
  may_kill := true;
  budget := NDISP;
end;

-- environment per cycle:
--   dispatch (0 none, 1 load, 2 load meeting older stores, 3 store,
--   4 indexed store), kill of an uncommitted op or of the op dispatched in
--   this cycle, commit of the oldest op, TLB reply, one R beat, one B
ruleset disp: 0..4; kill: 0..KILL_NEW; commit: boolean; reply: boolean;
        beat: 0..NID; bresp: 0..NTRK do
  rule "cycle"
    (kill = NOP
     | (may_kill & kill_reg = NOP
        & ((kill = KILL_NEW & disp != 0)
           | (kill < NOP & live(kill) & !op[kill].committed
              & !op[kill].removed))))
    & (!commit | exists i: OpIdx do
                   live(i) & !op[i].committed & op[i].completed
                   & !op[i].removed
                   & !exists j: OpIdx do
                       older(j, i) & !op[j].committed
                     end
                 end)
    & (!reply | nxlat > 0)
    & (beat = NID | rid[beat].busy)
    & (bresp = NTRK | trk[bresp] != NOP)
    & (disp = 0 | (count_place(NONE) > 0 & count_place(QUEUE) < NQ & budget > 0))
  ==>
  var boundary: Rank; i: OpIdx; r: RidOpt; t: TrkOpt; x: OpOpt; n: 0..NOP;
      credit: boolean; killed: OpOpt; named: OpIdx;
  begin
    -- TLB credit as of the start of the cycle
    credit := nxlat < NCRED;
    killed := kill_reg;

    -- registered kill from the previous cycle
    if kill_reg != NOP then
      boundary := op[kill_reg].rank;
      for j: OpIdx do
        if live(j) & !op[j].committed & op[j].rank >= boundary then
          for q: Rid do
            if rid[q].busy & rid[q].owner = j then rid[q].owner := NOP; end;
          end;
          for q: 0..NCRED-1 do
            if q < nxlat & xlat[q].op = j then xlat[q].op := NOP; end;
          end;
          if pass.op = j then pass.op := NOP; undefine pass.left; end;
          if next = j then next := NOP; end;
          if op[j].place = TABLE then leave_table(j); end;
        end;
      end;
      for j: OpIdx do
        if live(j) & !op[j].committed & op[j].rank >= boundary then
          drop(j);
        end;
      end;
      kill_reg := NOP;
    end;

    -- R beat, consumed by wb the same cycle; a discarded beat only frees
    if beat != NID then
      if rid[beat].owner != NOP then
        i := rid[beat].owner;
        assert !op[i].removed "read of a removed op counted";
        op[i].inflight := op[i].inflight - 1;
      end;
      rid[beat].busy := false;
      rid[beat].owner := NOP;
    end;

    -- B
    if bresp != NTRK then
      i := trk[bresp];
      op[i].inflight := op[i].inflight - 1;
      trk[bresp] := NOP;
    end;

    -- TLB reply in order, its credit free from the next cycle
    if reply then
      for q: 0..NCRED-2 do xlat[q] := xlat[q + 1]; end;
      xlat[NCRED - 1].op := NOP;
      nxlat := nxlat - 1;
    end;

    -- pass named during the previous pass starts without a bubble
    if pass.op = NOP & next != NOP then
      if op[next].place = TABLE
         & (op[next].stage = COMMITTED | (op[next].stage = WAIT & !held(next))) then
        start_pass(next);
      end;
      next := NOP;
    end;

    -- AGU, one line per cycle, stalls only on IDs, tracker entries, credits
    if pass.op != NOP then
      i := pass.op;
      assert !op[i].removed "line of a removed op";
      r := free_id();
      t := free_trk();
      if credit
         & (op[i].stage != PASS | r != NID)
         & (op[i].stage != PERFORM | t != NTRK) then
        xlat[nxlat].op := i;
        nxlat := nxlat + 1;
        if op[i].stage = PASS then
          rid[r].busy := true;
          rid[r].owner := i;
          op[i].inflight := op[i].inflight + 1;
        elsif op[i].stage = PERFORM then
          assert op[i].committed "write before commit";
          trk[t] := i;
          op[i].inflight := op[i].inflight + 1;
        end;
        pass.left := pass.left - 1;
        if pass.left = 0 then end_pass(i); end;
      end;
    end;

    -- next-op selection during a pass
    if next = NOP then
      next := select_next();
    end;

    -- check and capture end, store completes
    for j: OpIdx do
      if live(j) & op[j].stage = READY & !op[j].completed then
        assert !op[j].removed "completion of a removed op";
        op[j].completed := true;
      end;
      if live(j) & op[j].place = WB & op[j].inflight = 0 then
        assert !op[j].removed "completion of a removed op";
        op[j].completed := true;
      end;
    end;

    -- commit of the oldest op
    if commit then
      for j: OpIdx do
        if live(j) & !op[j].committed & op[j].completed & !op[j].removed
           & !exists m: OpIdx do older(m, j) & !op[m].committed end
           & (kill = NOP | kill = KILL_NEW | older(j, kill)) then
          op[j].committed := true;
          if op[j].kind = LOAD then
            drop(j);
          else
            op[j].stage := COMMITTED;
          end;
        end;
      end;
    end;

    -- a store leaves when its pass has ended and its writes are zero
    for j: OpIdx do
      if live(j) & op[j].place = TABLE & op[j].stage = DRAIN & op[j].inflight = 0 then
        leave_table(j);
        drop(j);
      end;
    end;

    -- queue to table, slots reserved at entry
    for j: OpIdx do
      if live(j) & op[j].place = QUEUE
         & !exists m: OpIdx do older(m, j) & op[m].place = QUEUE end
         & count_place(TABLE) < NTAB
         & (!is_store(j) | slots < NSLOT)
         & (op[j].kind != STORE_IDX | images < NIMG) then
        op[j].place := TABLE;
        if is_store(j) then slots := slots + 1; end;
        if op[j].kind = STORE_IDX then images := images + 1; end;
      end;
    end;

    -- Tag of this cycle's dispatch. The core reuses the tag killed in the
    -- previous cycle, so every dispatch right after a kill tests its release.
    x := NOP;
    if disp != 0 & count_place(QUEUE) < NQ then
      if killed != NOP then
        assert !live(killed) "killed tag still held in the next cycle";
        x := killed;
      else
        for j: OpIdx do
          if x = NOP & !live(j) then x := j; end;
        end;
      end;
    end;

    -- kill lookup, where the op being dispatched counts as held
    if kill != NOP then
      if kill = KILL_NEW then named := x; else named := kill; end;
      if named = x | live(named) then kill_reg := named; end;
    end;

    -- dispatch into the queue
    if x != NOP then
      n := 0;
      for j: OpIdx do
        if live(j) & j != x then n := n + 1; end;
      end;
      op[x].place := QUEUE;
      op[x].rank := n;
      op[x].kind := LOAD;
      if disp = 3 then op[x].kind := STORE; end;
      if disp = 4 then op[x].kind := STORE_IDX; end;
      op[x].overlap := disp = 2;
      op[x].stage := WAIT;
      op[x].committed := false;
      op[x].completed := false;
      op[x].inflight := 0;
      op[x].removed := false;
      budget := budget - 1;
    end;

    -- ops that the core counts as removed: the named op and every younger one
    if kill != NOP then
      boundary := op[named].rank;
      for j: OpIdx do
        if live(j) & !op[j].committed & op[j].rank >= boundary then
          op[j].removed := true;
        end;
      end;
    end;
  end;
endruleset;

-- A kill of the stuck op is otherwise always possible, so a stall would never
-- show as a deadlock.
rule "no kill"
  may_kill
==>
begin
  may_kill := false;
end;

-- slot, image, ID and tracker accounting

invariant "store slots"
  slots = (op[0].place = TABLE & op[0].kind != LOAD ? 1 : 0)
        + (op[1].place = TABLE & op[1].kind != LOAD ? 1 : 0)
        + (op[2].place = TABLE & op[2].kind != LOAD ? 1 : 0);

invariant "operand images"
  images = (op[0].place = TABLE & op[0].kind = STORE_IDX ? 1 : 0)
         + (op[1].place = TABLE & op[1].kind = STORE_IDX ? 1 : 0)
         + (op[2].place = TABLE & op[2].kind = STORE_IDX ? 1 : 0);

invariant "table size"
  count_place(TABLE) <= NTAB & count_place(QUEUE) <= NQ;

invariant "ID owner is live"
  forall r: Rid do
    !rid[r].busy | rid[r].owner = NOP | live(rid[r].owner)
  end;

invariant "tracker owner is a committed store"
  forall t: Trk do
    trk[t] = NOP | (live(trk[t]) & op[trk[t]].committed)
  end;

invariant "kill only before commit"
  kill_reg = NOP | (live(kill_reg) & !op[kill_reg].committed);

invariant "removed op gone or its kill pending"
  kill_reg != NOP
  | forall i: OpIdx do !live(i) | !op[i].removed end;

-- start over once drained, so a state with no move but stuttering is a deadlock
rule "drained"
  budget = 0 & kill_reg = NOP & nxlat = 0 & slots = 0 & images = 0
  & forall i: OpIdx do !live(i) end
  & forall r: Rid do !rid[r].busy end
  & forall t: Trk do trk[t] = NOP end
==>
begin
  budget := NDISP;
  may_kill := true;
end;
