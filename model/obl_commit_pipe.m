-- Oberlin-LSU commit pipeline, cycle by cycle
--
-- Ops of core 0 enter C1 in groups and move one stage per cycle. Every table
-- the pipeline reads and later writes is here: SSBF (with the wrap sweep over
-- 5-bit SSNs), coherence stamp, store address log, store buffer and drain.
-- A second core writes memory between cycles; its write invalidates our L1
-- line and stamps it in the same step (the handshake is in obl_order_msg.m).
-- A load refetched after its own flush, and a load whose out-of-order access
-- faulted, are performed at commit as the oldest op and never compared.

const
  NOPS: 4;
  NC1: 2;
  NGRAN: 2;             -- X and Y, one line, own SSBF rows
  M: 32;                -- SSN modulus
  HALF: 16;
  S0: 29;               -- SSN_commit at start, so the program wraps
  SB_N: 2;
  LOG_N: 8;             -- store address log by SSN[2:0]
  MAXEVT: 3;
  MAXEVICT: 1;
  NVAL: 7;              -- 0 initial, 1..4 core 0 stores, 5..6 core 1
  NPROG: 8;
  SWEEP_P: 4;           -- sweep each time SSN_commit crosses a multiple
  SWEEP_AGE: 4;         -- clamp to SSN_commit - SWEEP_AGE
  SWEEP_STORES: 2;      -- store writes allowed before the sweep must finish
  KEEP: 10;             -- 2 * SWEEP_P + SWEEP_STORES

type
  OpIdx: 0..NOPS-1;
  Gran: 0..NGRAN-1;
  Val: 0..NVAL-1;
  Ssn: 0..M-1;
  Evt: 0..MAXEVT;
  Pos: 0..NOPS+NC1+1;
  Stage: 0..9;          -- 0 in the ROB, 1..8 in C1..C8, 9 retired
  SbIdx: 0..SB_N-1;
  SbCnt: 0..SB_N;
  Kind: enum {K_NONE, K_LDX, K_LDY, K_STX, K_STY, K_FENCE, K_LRY};

  Op: record
    kind: Kind;
    pred: 0..NOPS;                 -- 0 reads the cache, j+1 bypasses from op j
    stage: Stage;
    exec: boolean;
    val: Val;
    ref: Ssn;
    evt: Evt;
    reex: boolean;                 -- filter decision, from C4
    pv: Val;                       -- value as performed (C4 pass or C5 read)
    perf: boolean;                 -- verify point passed
    flush: boolean;                -- C5 miss or C7 mismatch, taken at C8
    deferred: boolean;             -- performed at commit, never compared
    flushed: boolean;              -- flushed once for its own value or miss
    drained: boolean;
    win: boolean;
    okv: array [Val] of boolean;
    passed: boolean;
  end;

  SbEnt: record
    g: Gran;
    v: Val;
    first: Ssn;
    last: Ssn;
  end;

  LogEnt: record
    g: Gran;
    e: Evt;
  end;

var
  ops: array [OpIdx] of Op;
  ssnC: Ssn;
  ssnD: Ssn;
  ssbf: array [Gran] of Ssn;
  logt: array [0..LOG_N-1] of LogEnt;
  stamp: Evt;
  evc: Evt;
  sb: array [SbIdx] of SbEnt;
  sbn: SbCnt;
  swOn: boolean;
  swRow: Gran;
  swVal: Ssn;
  swStores: 0..NOPS;

  lv: boolean;                     -- our L1 holds the line
  l1d: array [Gran] of Val;
  nevict: 0..MAXEVICT;

  prog1: array [0..NC1-1] of Kind;
  pc1: 0..NC1;

  refetchId: 0..NOPS;              -- NOPS: none

  fin: boolean;                    -- toggles once the program is done
  mem: array [Gran] of Val;
  pos: array [Val] of Pos;
  nw: Pos;

-- arithmetic on SSNs, by the sign of the difference

function Newer(a: Ssn; b: Ssn): boolean;
var d: 0..M-1;
begin
  d := (a + M - b) % M;
  return d >= 1 & d < HALF;
end;

function SsnAdd(a: Ssn; n: 0..M-1): Ssn;
begin
  return (a + n) % M;
end;

-- program helpers

function IsLoad(k: Kind): boolean;
begin
  return k = K_LDX | k = K_LDY | k = K_LRY;
end;

function IsStore(k: Kind): boolean;
begin
  return k = K_STX | k = K_STY;
end;

function IsFenceLike(k: Kind): boolean;
begin
  return k = K_FENCE | k = K_LRY;
end;

function GranOf(k: Kind): Gran;
begin
  if k = K_LDX | k = K_STX then return 0; else return 1; end;
end;

function StVal(i: OpIdx): Val;
begin
  return i + 1;
end;

-- a store's SSN is fixed at rename, and a refetch gets the same one
function SsnOf(i: OpIdx): Ssn;
var n: 0..NOPS;
begin
  n := 0;
  for j: OpIdx do
    if j <= i & IsStore(ops[j].kind) then n := n + 1; end;
  end;
  return SsnAdd(S0, n);
end;

function ValGran(v: Val): -1..NGRAN-1;
begin
  if v = 0 then return -1; end;
  if v <= NOPS then
    if IsStore(ops[v - 1].kind) then return GranOf(ops[v - 1].kind); end;
    return -1;
  end;
  if prog1[v - 5] = K_STX then return 0; end;
  if prog1[v - 5] = K_STY then return 1; end;
  return -1;
end;

function YoungestOlderStore(i: OpIdx; g: Gran): -1..NOPS-1;
var r: -1..NOPS-1;
begin
  r := -1;
  for j: OpIdx do
    if j < i & IsStore(ops[j].kind) & GranOf(ops[j].kind) = g then r := j; end;
  end;
  return r;
end;

function C1Done(): boolean;
begin
  return pc1 = NC1 | prog1[pc1] = K_NONE;
end;

function AllDone(): boolean;
begin
  return (forall i: OpIdx do ops[i].kind = K_NONE | ops[i].stage = 9 end)
         & sbn = 0 & C1Done() & !swOn;
end;

function SsnDrained(): Ssn;
begin
  if sbn = 0 then return ssnC; else return SsnAdd(sb[0].first, M - 1); end;
end;

-- reference

-- the window holds the memory value, and the youngest older store of this
-- core while it has not drained (it may be merged away in the SB)
procedure OpenWindow(i: OpIdx);
var k: -1..NOPS-1;
begin
  ops[i].win := true;
  for v: Val do ops[i].okv[v] := false; end;
  ops[i].okv[mem[GranOf(ops[i].kind)]] := true;
  k := YoungestOlderStore(i, GranOf(ops[i].kind));
  if k >= 0 then
    if !ops[k].drained then ops[i].okv[StVal(k)] := true; end;
  end;
end;

procedure MemWrite(g: Gran; v: Val);
begin
  mem[g] := v;
  assert isundefined(pos[v]) "value written to memory twice";
  pos[v] := nw;
  nw := nw + 1;
  for i: OpIdx do
    if ops[i].win & GranOf(ops[i].kind) = g then ops[i].okv[v] := true; end;
  end;
end;

procedure FencePoints();
var ok: boolean;
begin
  for f: OpIdx do
    if IsFenceLike(ops[f].kind) & !ops[f].passed then
      ok := true;
      for j: OpIdx do
        if j < f then
          if IsStore(ops[j].kind) & !ops[j].drained then ok := false; end;
          if IsLoad(ops[j].kind) & !ops[j].perf then ok := false; end;
        end;
      end;
      if ok then
        ops[f].passed := true;
        for j: OpIdx do
          if IsLoad(ops[j].kind) & (j > f | (j = f & ops[f].kind = K_LRY))
             & YoungestOlderStore(j, GranOf(ops[j].kind)) < f then
            if ops[j].perf then
              assert ops[j].pv = mem[GranOf(ops[j].kind)]
                "order: load after a fence returned a value overwritten before the fence completed";
            elsif ops[j].win then
              OpenWindow(j);
            end;
          end;
        end;
      end;
    end;
  end;
end;

procedure CheckRetire(i: OpIdx);
var k: -1..NOPS-1;
    g: Gran;
    v: Val;
begin
  g := GranOf(ops[i].kind);
  v := ops[i].val;
  k := YoungestOlderStore(i, g);
  if k >= 0 & !ops[k].drained then
    assert v = StVal(k) "data: load missed its youngest older store";
  else
    assert ops[i].okv[v] "data: value not held by memory between issue and retire";
    if k >= 0 then
      assert pos[v] >= pos[StVal(k)] "data: load older in coherence than its own older store";
    end;
  end;
end;

-- back to the ROB, to be fetched again
procedure Refetch(i: OpIdx);
begin
  ops[i].stage := 0;
  ops[i].exec := false;
  undefine ops[i].val;
  undefine ops[i].ref;
  undefine ops[i].evt;
  undefine ops[i].reex;
  undefine ops[i].pv;
  ops[i].flush := false;
  ops[i].deferred := false;
  ops[i].perf := false;
  ops[i].passed := false;
  ops[i].win := false;
  undefine ops[i].okv;
end;

-- programs: core 0 ops and core 1 writes

procedure SetProg(p: 0..NPROG-1);
begin
  for i: OpIdx do ops[i].kind := K_NONE; end;
  prog1[0] := K_NONE;
  prog1[1] := K_NONE;
  switch p
  case 0:   -- store buffering with fence (R4, second review 3)
    ops[0].kind := K_STX; ops[1].kind := K_FENCE; ops[2].kind := K_LDY;
    prog1[0] := K_STY;
  case 1:   -- store then LR.aqrl (second review 5)
    ops[0].kind := K_STX; ops[1].kind := K_LRY;
    prog1[0] := K_STY;
  case 2:   -- bypassed load and an invalidation (second review 1)
    ops[0].kind := K_STX; ops[1].kind := K_LDX; ops[2].kind := K_LDX;
    prog1[0] := K_STX;
  case 3:   -- spill and fill in one group (R2)
    ops[0].kind := K_STX; ops[1].kind := K_LDX; ops[2].kind := K_STX;
    ops[3].kind := K_LDX;
  case 4:   -- misspeculation with a store one group behind (R5)
    ops[0].kind := K_STY; ops[1].kind := K_LDX; ops[2].kind := K_STX;
    prog1[0] := K_STX;
  case 5:   -- coalescing against drain, wrap and sweep
    ops[0].kind := K_STX; ops[1].kind := K_STX; ops[2].kind := K_STY;
    ops[3].kind := K_LDX;
  case 6:   -- message passing with fence on the reader
    ops[0].kind := K_LDY; ops[1].kind := K_FENCE; ops[2].kind := K_LDX;
    prog1[0] := K_STX; prog1[1] := K_STY;
  case 7:   -- a counter that the other core keeps incrementing
    ops[0].kind := K_LDX; ops[1].kind := K_LDX;
    prog1[0] := K_STX; prog1[1] := K_STX;
  end;
end;

ruleset p: 0..NPROG-1; p1: 0..1; p2: 0..2; p3: 0..3; s0: 0..1; s1: 0..1 do
startstate "program"
begin
  SetProg(p);
  ops[0].pred := 0;
  ops[1].pred := p1;
  ops[2].pred := p2;
  ops[3].pred := p3;
  for i: OpIdx do
    ops[i].stage := 0;
    ops[i].exec := false;
    ops[i].flush := false;
    ops[i].deferred := false;
    ops[i].flushed := false;
    ops[i].perf := false;
    ops[i].drained := false;
    ops[i].win := false;
    ops[i].passed := false;
    if ops[i].kind = K_NONE then ops[i].pred := 0; ops[i].stage := 9; end;
  end;
  ssnC := S0;
  ssnD := S0;
  -- the sweep of the crossing just below S0 runs, and the SSBF holds what
  -- the sweep of the crossing before left
  ssbf[0] := SsnAdd(S0, M - 1 - 8 * s0);
  ssbf[1] := SsnAdd(S0, M - 1 - 8 * s1);
  stamp := 0;
  evc := 0;
  sbn := 0;
  swOn := true;
  swRow := 0;
  swVal := SsnAdd(S0 - S0 % SWEEP_P, M - SWEEP_AGE);
  swStores := S0 % SWEEP_P;
  -- only the wrap program starts with old history and a sweep under way
  if p != 5 then
    ssbf[0] := SsnAdd(S0, M - 1);
    ssbf[1] := SsnAdd(S0, M - 1);
    swOn := false;
    undefine swRow;
    undefine swVal;
    swStores := 0;
  end;
  lv := true;
  for g: Gran do l1d[g] := 0; mem[g] := 0; end;
  nevict := 0;
  pc1 := 0;
  refetchId := NOPS;
  pos[0] := 0;
  nw := 1;
  fin := false;
  FencePoints();
end;
end;

assume "bypass names an older store"
  forall i: OpIdx do
    ops[i].pred = 0 | ((ops[i].kind = K_LDX | ops[i].kind = K_LDY)
                       & ops[i].pred - 1 < i & IsStore(ops[ops[i].pred - 1].kind))
  end;

-- out-of-order load execution, at the start of a cycle

ruleset i: OpIdx do
  rule "load reads L1"
    ops[i].stage = 0 & !ops[i].exec & (ops[i].kind = K_LDX | ops[i].kind = K_LDY)
    & (ops[i].pred = 0 | ops[ops[i].pred - 1].stage = 9) & lv & refetchId != i
  ==>
  begin
    ops[i].pred := 0;
    ops[i].exec := true;
    ops[i].val := l1d[GranOf(ops[i].kind)];
    ops[i].ref := SsnDrained();
    ops[i].evt := evc;
    OpenWindow(i);
  end;

  rule "load bypasses at rename"
    ops[i].stage = 0 & !ops[i].exec & ops[i].pred != 0
    & ops[ops[i].pred - 1].stage != 9
  ==>
  begin
    ops[i].exec := true;
    ops[i].val := StVal(ops[i].pred - 1);
    OpenWindow(i);
  end;

  -- The DTLB faults in LD2 and the commit lookup later finds the page valid.
  -- A fault that is still there at commit is an exception, which the model
  -- leaves out.
  rule "load faults out of order"
    ops[i].stage = 0 & !ops[i].exec & (ops[i].kind = K_LDX | ops[i].kind = K_LDY)
    & (ops[i].pred = 0 | ops[ops[i].pred - 1].stage = 9) & refetchId != i
  ==>
  begin
    ops[i].pred := 0;
    ops[i].exec := true;
    ops[i].deferred := true;
  end;

  -- issued with the refetch id: no DTLB or L1 request
  rule "refetched load completes deferred"
    ops[i].stage = 0 & !ops[i].exec & refetchId = i
  ==>
  begin
    assert ops[i].kind = K_LDX | ops[i].kind = K_LDY "refetch id names no load";
    ops[i].exec := true;
    ops[i].deferred := true;
    refetchId := NOPS;
  end;
end;

-- outside world, between cycles

rule "core 1 writes"
  !C1Done()
==>
var g: Gran;
begin
  g := GranOf(prog1[pc1]);
  if lv then
    lv := false;
    undefine l1d;
    evc := evc + 1;
    stamp := evc;
  end;
  MemWrite(g, 5 + pc1);
  pc1 := pc1 + 1;
  FencePoints();
end;

rule "L1 evicts"
  lv & nevict < MAXEVICT
==>
begin
  lv := false;
  undefine l1d;
  evc := evc + 1;
  stamp := evc;
  nevict := nevict + 1;
end;

rule "L1 fills"
  !lv
==>
begin
  lv := true;
  l1d := mem;
end;

-- one clock cycle: n ops enter C1, d entries drain, sw grants the sweep a row

function Serial(i: OpIdx): boolean;
begin
  return ops[i].kind = K_FENCE | ops[i].kind = K_LRY | ops[i].deferred;
end;

function InPipe(i: OpIdx): boolean;
begin
  return ops[i].stage >= 1 & ops[i].stage <= 8;
end;

function Waiting(): 0..NOPS;
var c: 0..NOPS;
begin
  c := 0;
  for i: OpIdx do
    if ops[i].stage = 0 & ops[i].kind != K_NONE then c := c + 1; end;
  end;
  return c;
end;

ruleset n: 0..2; d: 0..2; sw: boolean do
rule "clock"
  n <= Waiting() & (d = 0 | (lv & d <= sbn)) & (!sw | swOn)
==>
var o: array [OpIdx] of Op;
    osb: array [SbIdx] of SbEnt;
    osbn: SbCnt;
    ossbf: array [Gran] of Ssn;
    ologt: array [0..LOG_N-1] of LogEnt;
    head: 0..NOPS;
    flushAt: 0..NOPS;             -- NOPS: no flush this cycle
    freeze7: boolean;             -- C1 to C7 hold
    freeze5: boolean;             -- C1 to C5 hold
    need: 0..2;
    gate: boolean;
    g: Gran;
    y: -1..NOPS-1;
    s: Ssn;
    hit: boolean;
    v: Val;
    nent: 0..SB_N;
    entered: 0..2;
    ok: boolean;
    oldC: Ssn;
    swWrite: boolean;
    merged: boolean;
    li: Ssn;
    lastg: Gran;
    delta: 0..M-1;
begin
  o := ops;
  osb := sb;
  osbn := sbn;
  ossbf := ssbf;
  ologt := logt;

  -- drain first: C7 sees what is left, and never merges into a leaving entry
  if !lv then d := 0; end;
  if d > osbn then d := osbn; end;
  for k: 0..1 do
    if k < d then
      assert sb[0].first = SsnAdd(ssnD, 1) "store buffer drains out of order";
      l1d[sb[0].g] := sb[0].v;
      for j: OpIdx do
        if IsStore(ops[j].kind)
           & (SsnOf(j) + M - sb[0].first) % M <= (sb[0].last + M - sb[0].first) % M then
          assert !ops[j].drained "store drains twice";
          ops[j].drained := true;
          if StVal(j) != sb[0].v then pos[StVal(j)] := nw; end;
        end;
      end;
      MemWrite(sb[0].g, sb[0].v);
      ssnD := sb[0].last;
      for q: SbIdx do
        if q + 1 < sbn then sb[q] := sb[q + 1]; end;
      end;
      sbn := sbn - 1;
      undefine sb[sbn];
    end;
  end;

  -- C8: a misspeculated or missing load flushes itself and everything younger
  flushAt := NOPS;
  for i: OpIdx do
    if o[i].stage = 8 & o[i].flush & flushAt = NOPS then flushAt := i; end;
  end;

  -- holds
  freeze7 := false;
  freeze5 := false;
  need := 0;
  for i: OpIdx do
    if o[i].stage = 7 & IsStore(o[i].kind) then need := need + 1; end;
  end;
  -- store writes stall while they would exceed the sweep's allowance
  if swOn & swStores + need > SWEEP_STORES then freeze7 := true; end;
  -- store lanes stall when the C7 stores cannot all find an entry in the
  -- buffer as this cycle's drain leaves it
  if need > 0 & flushAt = NOPS then
    nent := sbn;
    if sbn > 0 then lastg := sb[sbn - 1].g; end;
    for i: OpIdx do
      if o[i].stage = 7 & IsStore(o[i].kind) then
        g := GranOf(o[i].kind);
        if nent > 0 & lastg = g then
          -- merges into the youngest entry
        elsif nent < SB_N then
          nent := nent + 1;
          lastg := g;
        else
          freeze7 := true;
        end;
      end;
    end;
  end;
  -- a re-executing load that misses waits for the fill only when oldest
  for i: OpIdx do
    if o[i].stage = 5 & (o[i].kind = K_LDX | o[i].kind = K_LDY) & o[i].reex & !lv & flushAt = NOPS
       & !(exists j: OpIdx do j < i & InPipe(j) end) then
      freeze5 := true;
    end;
  end;
  if freeze7 then freeze5 := true; end;

  -- retire from C8
  for i: OpIdx do
    if o[i].stage = 8 then
      if flushAt != NOPS & i >= flushAt then
        -- leaves with the flush below
      elsif IsLoad(o[i].kind) then
        ops[i].stage := 9;
        CheckRetire(i);
        ops[i].win := false;
        undefine ops[i].okv;
        ops[i].deferred := false;
        ops[i].flushed := false;
      elsif IsStore(o[i].kind) then
        ops[i].stage := 9;
        oldC := ssnC;
        ssnC := SsnOf(i);
        delta := (ssnC + M - oldC) % M;
        if oldC % SWEEP_P + delta >= SWEEP_P then
          assert !swOn "wrap sweep still running at the next crossing";
          swOn := true;
          swRow := 0;
          swVal := SsnAdd(ssnC, M - SWEEP_AGE);
          swStores := 0;
        end;
      elsif o[i].kind = K_FENCE then
        -- the fence retires once every older store has drained
        if sbn = 0 then ops[i].stage := 9; end;
      else
        ops[i].stage := 9;
      end;
    end;
  end;

  -- C7: compare loads, write stores behind the flush gate
  gate := flushAt = NOPS;
  swWrite := false;
  if !freeze7 then
    for i: OpIdx do
      if o[i].stage = 7 & (flushAt = NOPS | i < flushAt) then
        if IsLoad(o[i].kind) & o[i].flush then
          gate := false;
        elsif IsLoad(o[i].kind) & o[i].reex & o[i].pv != o[i].val then
          ops[i].flush := true;
          gate := false;
        elsif IsStore(o[i].kind) & gate then
          g := GranOf(o[i].kind);
          s := SsnOf(i);
          ssbf[g] := s;
          logt[s % LOG_N].g := g;
          logt[s % LOG_N].e := evc;
          if swOn & swRow = g then swWrite := true; end;
          if swOn then swStores := swStores + 1; end;
          merged := false;
          if sbn > 0 then
            if sb[sbn - 1].g = g then merged := true; end;
          end;
          if merged then
            sb[sbn - 1].v := StVal(i);
            sb[sbn - 1].last := s;
          else
            assert sbn < SB_N "store written with the buffer full";
            sb[sbn].g := g;
            sb[sbn].v := StVal(i);
            sb[sbn].first := s;
            sb[sbn].last := s;
            sbn := sbn + 1;
          end;
        end;
      end;
    end;
  end;

  -- C5: re-execution reads L1 and the SB and merges older stores in C5 to C7
  if !freeze5 then
    for i: OpIdx do
      if o[i].stage = 5 & IsLoad(o[i].kind) & o[i].kind != K_LRY & o[i].reex
         & (flushAt = NOPS | i < flushAt) then
        if !lv then
          -- Not oldest: the flush is raised at C8 like a mismatch, so an
          -- older op that flushes in C6 to C8 still goes first.
          ops[i].flush := true;
        else
          g := GranOf(o[i].kind);
          v := l1d[g];
          for e: SbIdx do
            if e < osbn & osb[e].g = g then v := osb[e].v; end;
          end;
          for j: OpIdx do
            if j < i & IsStore(o[j].kind) & GranOf(o[j].kind) = g
               & o[j].stage >= 5 & o[j].stage <= 7 then
              v := StVal(j);
            end;
          end;
          ops[i].pv := v;
          ops[i].perf := true;
        end;
      end;
      -- LR reads through the same port
      if o[i].stage = 5 & o[i].kind = K_LRY & (flushAt = NOPS | i < flushAt) then
        if !lv then
          freeze5 := true;
        else
          g := GranOf(o[i].kind);
          v := l1d[g];
          for e: SbIdx do
            if e < osbn & osb[e].g = g then v := osb[e].v; end;
          end;
          OpenWindow(i);
          ops[i].val := v;
          ops[i].pv := v;
          ops[i].perf := true;
          ops[i].exec := true;
          ops[i].reex := false;
        end;
      end;
    end;
  end;

  -- C4: SSBF, stamp and log, forwarded from older stores of the own group
  -- and in C5 to C7
  if !freeze5 then
    for i: OpIdx do
      if o[i].stage = 4 & (o[i].kind = K_LDX | o[i].kind = K_LDY) & !o[i].deferred then
        g := GranOf(o[i].kind);
        y := -1;
        for j: OpIdx do
          if j < i & IsStore(o[j].kind) & GranOf(o[j].kind) = g
             & o[j].stage >= 4 & o[j].stage <= 7 then
            y := j;
          end;
        end;
        if y >= 0 then s := SsnOf(y); else s := ossbf[g]; end;
        if o[i].pred = 0 then
          ops[i].reex := Newer(s, o[i].ref) | stamp > o[i].evt;
        else
          -- bypass: SSBF names the store and its log entry covers the load
          li := SsnOf(o[i].pred - 1);
          if o[o[i].pred - 1].stage >= 4 & o[o[i].pred - 1].stage <= 7 then
            ok := s = li & GranOf(o[o[i].pred - 1].kind) = g;
          else
            ok := s = li & ologt[li % LOG_N].g = g & !(stamp > ologt[li % LOG_N].e);
          end;
          ops[i].reex := !ok;
        end;
        if !ops[i].reex then
          ops[i].pv := o[i].val;
          ops[i].perf := true;
        end;
      end;

      -- deferred load: reads as the oldest op with the SB empty, and waits
      -- for the fill on a miss
      if o[i].stage = 4 & o[i].deferred & !o[i].perf & osbn = 0 & lv
         & !(exists j: OpIdx do o[j].stage >= 5 & o[j].stage <= 8 end) then
        g := GranOf(o[i].kind);
        OpenWindow(i);
        ops[i].val := l1d[g];
        ops[i].pv := l1d[g];
        ops[i].reex := false;
        ops[i].perf := true;
      end;
    end;
  end;

  -- the flush: the load and younger ops refetch
  if flushAt != NOPS then
    for i: OpIdx do
      if i >= flushAt & ops[i].stage <= 8 & ops[i].stage >= 1 then
        Refetch(i);
      end;
    end;
    ops[flushAt].pred := 0;
    -- The other core writes at most twice, so without deferral the model can
    -- only reach the second flush of a load, not the endless refetch loop.
    assert !ops[flushAt].flushed "progress: load flushed again for its own value or miss";
    ops[flushAt].flushed := true;
    refetchId := flushAt;
  end;

  -- advance
  for i: OpIdx do
    if ops[i].stage >= 1 & ops[i].stage <= 7 & o[i].stage = ops[i].stage then
      if ops[i].stage = 7 & !freeze7 then ops[i].stage := 8;
      elsif ops[i].stage = 6 & !freeze7 then ops[i].stage := 7;
      elsif ops[i].stage = 4 & ops[i].deferred & !ops[i].perf then
        -- holds C1 to C4, which nothing else occupies
      elsif ops[i].stage <= 5 & !freeze5 then ops[i].stage := ops[i].stage + 1;
      end;
    end;
  end;

  -- C1 entry: up to n oldest ops, at most 2 loads and 2 stores, none behind
  -- a serializing op that still holds
  head := 0;
  while head < NOPS & ops[head].stage != 0 do head := head + 1; end;
  entered := 0;
  ok := !freeze5;
  for i: OpIdx do
    if ok & i >= head & entered < n & ops[i].stage = 0 & ops[i].kind != K_NONE then
      -- loads must have executed, except LR which executes at C5
      if (ops[i].kind = K_LDX | ops[i].kind = K_LDY) & !ops[i].exec then ok := false; end;
      -- nothing enters behind a serializing op until it has retired
      for j: OpIdx do
        if j < i & Serial(j) & ops[j].stage != 9 then ok := false; end;
      end;
      -- a deferred load is the first op of its group
      if ops[i].deferred & entered > 0 then ok := false; end;
      -- LR waits for every older store to drain
      if ops[i].kind = K_LRY then
        if sbn > 0 then ok := false; end;
        for k: OpIdx do
          if k < i & IsStore(ops[k].kind) & ops[k].stage >= 1 & ops[k].stage <= 8 then
            ok := false;
          end;
        end;
      end;
      if ok then
        ops[i].stage := 1;
        entered := entered + 1;
      end;
    end;
  end;

  -- wrap sweep: one row when granted, giving way to a store write
  if swOn & sw & !swWrite then
    if Newer(swVal, ssbf[swRow]) then ssbf[swRow] := swVal; end;
    if swRow = NGRAN - 1 then
      swOn := false;
      undefine swRow;
      undefine swVal;
      swStores := 0;
    else
      swRow := swRow + 1;
    end;
  end;

  FencePoints();
end;
end;

-- a finished run toggles a bit, so that it is neither stuck nor stuttering
rule "finished"
  AllDone()
==>
begin
  fin := !fin;
end;

invariant "coherence: same-address loads in order"
  AllDone() ->
  forall i: OpIdx do forall j: OpIdx do
    (i < j & IsLoad(ops[i].kind) & IsLoad(ops[j].kind)
     & GranOf(ops[i].kind) = GranOf(ops[j].kind))
    -> pos[ops[i].val] <= pos[ops[j].val]
  end end;

invariant "every committed store drained once"
  AllDone() -> forall i: OpIdx do IsStore(ops[i].kind) -> ops[i].drained end;

invariant "memory holds the last write"
  AllDone() -> forall v: Val do
    (v != 0 & ValGran(v) >= 0 & !isundefined(pos[v])) -> pos[v] <= pos[mem[ValGran(v)]]
  end;

invariant "wrap sweep keeps the SSBF in range"
  forall g: Gran do
    (ssnC + M - ssbf[g]) % M <= KEEP | (ssbf[g] + M - ssnC) % M <= 2
  end;

liveness "program completes"
  AllDone();
