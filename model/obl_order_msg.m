-- Oberlin-LSU ordering protocol, message level
--
-- One core runs the engine (out-of-order loads, in-order commit, coalescing
-- store buffer, SSBF, store address log, coherence stamp). A second core
-- writes through a directory that invalidates the first core's L1 line. The
-- L1 reports every invalidation and eviction to the engine. Commit is one op
-- at a time here; the cycle-level pipeline is in obl_commit_pipe.m.

const
  NOPS: 3;              -- ops of core 0
  NC1: 2;               -- writes of core 1
  NGRAN: 2;             -- granules X and Y, one L1 line
  SSBF_N: 1;            -- SSBF rows: X and Y alias
  SB_N: 2;              -- store buffer entries
  MAXSSN: 3;
  MAXEVT: 3;
  MAXEVICT: 1;
  NVAL: 6;              -- 0 initial, 1..3 core 0 stores, 4..5 core 1
  QD: 2;                -- channel depth

type
  OpIdx: 0..NOPS-1;
  Gran: 0..NGRAN-1;
  Val: 0..NVAL-1;
  Ssn: 0..MAXSSN;
  Evt: 0..MAXEVT;
  Pos: 0..NOPS+NC1+1;
  SsbfIdx: 0..SSBF_N-1;
  SbIdx: 0..SB_N-1;
  SbCnt: 0..SB_N;
  QIdx: 0..QD-1;
  QCnt: 0..QD;
  Kind: enum {K_LDX, K_LDY, K_STX, K_STY, K_FENCE, K_LRY};
  C1Kind: enum {C1_NONE, C1_STX, C1_STY};
  OpState: enum {S_WAIT, S_EXEC, S_DONE};
  LState: enum {L_I, L_IS, L_S};
  DMsgT: enum {M_INV, M_DATA};
  CMsgT: enum {M_GETS, M_PUTS};

  Op: record
    kind: Kind;
    pred: 0..NOPS;                 -- 0 reads the cache, j+1 bypasses from op j
    st: OpState;
    val: Val;                      -- load value, once executed
    ref: Ssn;                      -- SSN_drained at the L1 read
    evt: Evt;                      -- event count at the L1 read
    ssn: Ssn;                      -- store, once committed
    drained: boolean;
    win: boolean;                  -- reference window of a load is open
    okv: array [Val] of boolean;   -- values memory held in the window
    passed: boolean;               -- fence point reached (FENCE, LR)
  end;

  SbEnt: record
    g: Gran;
    v: Val;
    first: Ssn;
    last: Ssn;
  end;

  DMsg: record
    t: DMsgT;
    d: array [Gran] of Val;
  end;

  LogEnt: record
    g: Gran;
    e: Evt;                        -- event count when the store committed
  end;

var
  ops: array [OpIdx] of Op;
  pc: 0..NOPS;                     -- next op to commit
  ssnC: Ssn;
  ssnD: Ssn;                       -- last drained SSN
  ssbf: array [SsbfIdx] of Ssn;
  logt: array [1..MAXSSN] of LogEnt;
  stamp: Evt;
  evc: Evt;
  sb: array [SbIdx] of SbEnt;
  sbn: SbCnt;

  lst: LState;
  l1d: array [Gran] of Val;
  ackPend: boolean;
  evPend: boolean;                 -- eviction notice waits for the report
  rep: boolean;                    -- event report waiting for the engine
  nevict: 0..MAXEVICT;

  d2c: array [QIdx] of DMsg;
  d2cn: QCnt;
  c2d: array [QIdx] of CMsgT;
  c2dn: QCnt;
  c2dAck: boolean;                 -- InvAck on the response channel

  sharer: boolean;
  busy: boolean;
  bg: Gran;
  bv: Val;
  prog1: array [0..NC1-1] of C1Kind;
  pc1: 0..NC1;

  fin: boolean;                    -- toggles once the program is done
  mem: array [Gran] of Val;
  pos: array [Val] of Pos;         -- coherence position of each value
  nw: Pos;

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

-- granule a value is written to, or -1 for a value of no write
function ValGran(v: Val): -1..NGRAN-1;
begin
  if v = 0 then return -1; end;
  if v <= NOPS then
    if IsStore(ops[v - 1].kind) then return GranOf(ops[v - 1].kind); end;
    return -1;
  end;
  switch prog1[v - 4]
  case C1_STX: return 0;
  case C1_STY: return 1;
  end;
  return -1;
end;

function SsbfOf(g: Gran): SsbfIdx;
begin
  return g % SSBF_N;
end;

function C1Done(): boolean;
begin
  return pc1 = NC1 | prog1[pc1] = C1_NONE;
end;

-- youngest store older than op i to granule g, or -1
function YoungestOlderStore(i: OpIdx; g: Gran): -1..NOPS-1;
var r: -1..NOPS-1;
begin
  r := -1;
  for j: OpIdx do
    if j < i & IsStore(ops[j].kind) & GranOf(ops[j].kind) = g then r := j; end;
  end;
  return r;
end;

function AllDone(): boolean;
begin
  return pc = NOPS & sbn = 0 & C1Done() & !busy & d2cn = 0 & c2dn = 0
         & !c2dAck & !rep & !ackPend & !evPend;
end;

-- memory and the reference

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
  for i: OpIdx do
    if ops[i].win & GranOf(ops[i].kind) = g then ops[i].okv[v] := true; end;
  end;
end;

-- A load in the successor set of a fence must return a value that memory
-- still held when every store and load older than the fence had performed.
procedure FencePoints();
var ok: boolean;
begin
  for f: OpIdx do
    if IsFenceLike(ops[f].kind) & !ops[f].passed then
      ok := true;
      for j: OpIdx do
        if j < f then
          if IsStore(ops[j].kind) & !ops[j].drained then ok := false; end;
          if IsLoad(ops[j].kind) & ops[j].st != S_DONE then ok := false; end;
        end;
      end;
      if ok then
        ops[f].passed := true;
        for j: OpIdx do
          if IsLoad(ops[j].kind) & (j > f | (j = f & ops[f].kind = K_LRY))
             & YoungestOlderStore(j, GranOf(ops[j].kind)) < f then
            if ops[j].st = S_DONE then
              assert ops[j].val = mem[GranOf(ops[j].kind)]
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

procedure CloseOp(i: OpIdx);
begin
  ops[i].st := S_WAIT;
  undefine ops[i].val;
  undefine ops[i].ref;
  undefine ops[i].evt;
  ops[i].win := false;
  undefine ops[i].okv;
end;

-- store buffer

function SsnDrained(): Ssn;
begin
  if sbn = 0 then return ssnC; else return sb[0].first - 1; end;
end;

function SbSearch(g: Gran; var v: Val): boolean;
var hit: boolean;
begin
  hit := false;
  for e: SbIdx do
    if e < sbn & sb[e].g = g then v := sb[e].v; hit := true; end;
  end;
  return hit;
end;

-- read through the commit port: store buffer over L1
function PortRead(g: Gran): Val;
var v: Val;
begin
  v := l1d[g];
  if SbSearch(g, v) then end;
  return v;
end;

-- channels

procedure SendD(t: DMsgT);
begin
  assert d2cn < QD "channel d2c overflow";
  d2c[d2cn].t := t;
  if t = M_DATA then
    for g: Gran do d2c[d2cn].d[g] := mem[g]; end;
  end;
  d2cn := d2cn + 1;
end;

procedure PopD();
begin
  for q: QIdx do
    if q + 1 < d2cn then d2c[q] := d2c[q + 1]; end;
  end;
  d2cn := d2cn - 1;
  undefine d2c[d2cn];
end;

procedure SendC(t: CMsgT);
begin
  assert c2dn < QD "channel c2d overflow";
  c2d[c2dn] := t;
  c2dn := c2dn + 1;
end;

procedure PopC();
begin
  for q: QIdx do
    if q + 1 < c2dn then c2d[q] := c2d[q + 1]; end;
  end;
  c2dn := c2dn - 1;
  undefine c2d[c2dn];
end;

procedure Squash(i: OpIdx);
begin
  for j: OpIdx do
    if j >= i then CloseOp(j); end;
  end;
  ops[i].pred := 0;
end;

-- start: every program of NOPS ops on core 0, every write pair on core 1,
-- every bypass prediction to an older store

ruleset k0: Kind; k1: Kind; k2: Kind; c0: C1Kind; c1: C1Kind;
        p1: 0..1; p2: 0..2 do
startstate "program"
begin
  ops[0].kind := k0;
  ops[1].kind := k1;
  ops[2].kind := k2;
  ops[0].pred := 0;
  ops[1].pred := p1;
  ops[2].pred := p2;
  for i: OpIdx do
    ops[i].st := S_WAIT;
    ops[i].drained := false;
    ops[i].win := false;
    ops[i].passed := false;
  end;
  prog1[0] := c0;
  prog1[1] := c1;
  pc := 0;
  ssnC := 0;
  ssnD := 0;
  for s: SsbfIdx do ssbf[s] := 0; end;
  stamp := 0;
  evc := 0;
  sbn := 0;
  lst := L_I;
  ackPend := false;
  evPend := false;
  rep := false;
  nevict := 0;
  d2cn := 0;
  c2dn := 0;
  c2dAck := false;
  sharer := false;
  busy := false;
  pc1 := 0;
  for g: Gran do mem[g] := 0; end;
  pos[0] := 0;
  nw := 1;
  fin := false;
  FencePoints();
end;
end;

-- prune: a bypass names an older store; core 1 writes X and Y in two orders
assume "bypass names an older store"
  forall i: OpIdx do
    ops[i].pred = 0 | (IsLoad(ops[i].kind) & ops[i].kind != K_LRY
                       & IsStore(ops[ops[i].pred - 1].kind))
  end;

assume "core 1 program"
  prog1[0] != C1_NONE & (prog1[1] = C1_NONE | prog1[1] != prog1[0]);

-- core 0: out-of-order execution

ruleset i: OpIdx do
  -- a load renamed after its predicted store committed reads the cache
  rule "load reads L1"
    ops[i].st = S_WAIT & (ops[i].kind = K_LDX | ops[i].kind = K_LDY)
    & (ops[i].pred = 0 | pc > ops[i].pred - 1) & lst = L_S
  ==>
  begin
    ops[i].pred := 0;
    ops[i].st := S_EXEC;
    ops[i].val := l1d[GranOf(ops[i].kind)];
    ops[i].ref := SsnDrained();
    ops[i].evt := evc;
    OpenWindow(i);
  end;

  -- rename takes the store's data register while the store is in flight
  rule "load bypasses"
    ops[i].st = S_WAIT & ops[i].pred != 0 & pc <= ops[i].pred - 1
  ==>
  begin
    ops[i].st := S_EXEC;
    ops[i].val := StVal(ops[i].pred - 1);
    OpenWindow(i);
  end;
end;

-- core 0: commit, one op at a time in order

rule "commit store"
  pc < NOPS & IsStore(ops[pc].kind)
  & (sbn < SB_N | (sbn > 0 & sb[sbn - 1].g = GranOf(ops[pc].kind)))
==>
var g: Gran;
begin
  g := GranOf(ops[pc].kind);
  ssnC := ssnC + 1;
  ops[pc].ssn := ssnC;
  ops[pc].st := S_DONE;
  ssbf[SsbfOf(g)] := ssnC;
  logt[ssnC].g := g;
  logt[ssnC].e := evc;
  if sbn > 0 & sb[sbn - 1].g = g then
    sb[sbn - 1].v := StVal(pc);
    sb[sbn - 1].last := ssnC;
  else
    sb[sbn].g := g;
    sb[sbn].v := StVal(pc);
    sb[sbn].first := ssnC;
    sb[sbn].last := ssnC;
    sbn := sbn + 1;
  end;
  pc := pc + 1;
  FencePoints();
end;

-- filter decision, then retire or re-execute and compare
rule "commit load"
  pc < NOPS & (ops[pc].kind = K_LDX | ops[pc].kind = K_LDY)
  & ops[pc].st = S_EXEC
==>
var g: Gran;
    reex: boolean;
    s: Ssn;
    v: Val;
begin
  g := GranOf(ops[pc].kind);
  if ops[pc].pred = 0 then
    reex := ssbf[SsbfOf(g)] > ops[pc].ref | stamp > ops[pc].evt;
  else
    s := ops[ops[pc].pred - 1].ssn;
    reex := ssbf[SsbfOf(g)] != s | logt[s].g != g
            | stamp > logt[s].e;
  end;
  if reex & lst != L_S then
    -- re-execution misses: the oldest op waits for the fill
  elsif reex & PortRead(g) != ops[pc].val then
    Squash(pc);
  else
    ops[pc].st := S_DONE;
    CheckRetire(pc);
    ops[pc].win := false;
    undefine ops[pc].okv;
    pc := pc + 1;
    FencePoints();
  end;
end;

rule "commit fence"
  pc < NOPS & ops[pc].kind = K_FENCE & sbn = 0
==>
begin
  ops[pc].st := S_DONE;
  pc := pc + 1;
  FencePoints();
end;

-- LR waits for the store buffer to drain, as AMO and SC do
rule "commit LR"
  pc < NOPS & ops[pc].kind = K_LRY & lst = L_S & sbn = 0
==>
begin
  OpenWindow(pc);
  ops[pc].val := PortRead(GranOf(ops[pc].kind));
  ops[pc].st := S_DONE;
  CheckRetire(pc);
  ops[pc].win := false;
  undefine ops[pc].okv;
  pc := pc + 1;
  FencePoints();
end;

-- store buffer drains its oldest entry into L1, in order
rule "drain"
  sbn > 0 & lst = L_S
==>
var e: SbEnt;
begin
  e := sb[0];
  assert e.first = ssnD + 1 "store buffer drains out of order";
  l1d[e.g] := e.v;
  MemWrite(e.g, e.v);
  for j: OpIdx do
    if IsStore(ops[j].kind) & ops[j].st = S_DONE
       & ops[j].ssn >= e.first & ops[j].ssn <= e.last then
      assert !ops[j].drained "store drains twice";
      assert isundefined(pos[StVal(j)]) "store value written twice";
      ops[j].drained := true;
      pos[StVal(j)] := nw;
    end;
  end;
  nw := nw + 1;
  ssnD := e.last;
  for q: SbIdx do
    if q + 1 < sbn then sb[q] := sb[q + 1]; end;
  end;
  sbn := sbn - 1;
  undefine sb[sbn];
  FencePoints();
end;

-- engine accepts an event report: count it and stamp the line
rule "engine takes event report"
  rep
==>
begin
  evc := evc + 1;
  stamp := evc;
  rep := false;
end;

-- L1 controller

rule "L1 requests fill"
  lst = L_I & !ackPend & !evPend
==>
begin
  SendC(M_GETS);
  lst := L_IS;
end;

-- the eviction notice leaves only after the engine took the report
rule "L1 evicts"
  lst = L_S & nevict < MAXEVICT & !rep
==>
begin
  lst := L_I;
  undefine l1d;
  rep := true;
  evPend := true;
  nevict := nevict + 1;
end;

rule "L1 sends eviction notice"
  evPend & !rep
==>
begin
  evPend := false;
  SendC(M_PUTS);
end;

-- the invalidation is acknowledged only after the engine took its report
rule "L1 acknowledges invalidation"
  ackPend & !rep
==>
begin
  ackPend := false;
  c2dAck := true;
end;

rule "L1 receives"
  d2cn > 0
==>
begin
  switch d2c[0].t
  case M_DATA:
    if lst = L_IS then
      lst := L_S;
      l1d := d2c[0].d;
      PopD();
    else
      error "L1: data in a state that did not request it";
    end;
  case M_INV:
    switch lst
    case L_S:
      if !rep & !ackPend then
        lst := L_I;
        undefine l1d;
        rep := true;
        ackPend := true;
        PopD();
      end;
    case L_I, L_IS:
      -- crossed an eviction notice: nothing cached, acknowledge once
      -- the eviction's own report has been taken
      if !ackPend & !c2dAck & !rep then
        c2dAck := true;
        PopD();
      end;
    end;
  end;
end;

-- directory and core 1

rule "directory receives request"
  c2dn > 0
==>
begin
  switch c2d[0]
  case M_GETS:
    if !busy then
      sharer := true;
      SendD(M_DATA);
      PopC();
    end;
  case M_PUTS:
    sharer := false;
    PopC();
  end;
end;

rule "directory receives InvAck"
  c2dAck
==>
begin
  if !busy then error "directory: InvAck with no write pending"; end;
  c2dAck := false;
  busy := false;
  sharer := false;
  MemWrite(bg, bv);
  pos[bv] := nw;
  nw := nw + 1;
  pc1 := pc1 + 1;
  FencePoints();
end;

rule "core 1 writes"
  !C1Done() & !busy
==>
var g: Gran;
    v: Val;
begin
  if prog1[pc1] = C1_STX then g := 0; else g := 1; end;
  v := 4 + pc1;
  if sharer then
    busy := true;
    bg := g;
    bv := v;
    SendD(M_INV);
  else
    MemWrite(g, v);
    pos[v] := nw;
    nw := nw + 1;
    pc1 := pc1 + 1;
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

-- same-address loads never go back in coherence order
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

liveness "program completes"
  AllDone();
