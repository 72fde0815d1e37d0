-- Miss, park, wake, retry, fill, eviction, forwarding and timeout protocol of one bank.

-- SIZES
const
  NPORT  : 2;
  NLINE  : 3;
  NWAY   : 2;
  NMSHR  : 2;
  NWB    : 1;
  NGEN   : 2;
  NWORD  : 2;
  NSLOT  : 2;   -- line requests a port keeps at once
  REQS   : 2;   -- line requests all ports make in a run, from any legal start
  FAULTS : 1;   -- timeouts and lost messages in a run; two run past five minutes
  RQD    : 2;   -- result queue per port

type
  Port  : scalarset(NPORT);
  Line  : 0..NLINE-1;
  Way   : 0..NWAY-1;
  Midx  : 0..NMSHR-1;
  Gen   : 0..NGEN-1;
  WbIdx : 0..NWB-1;
  WbAge : 0..NWB-1;
  Word  : 0..NWORD-1;
  Slot  : 0..NSLOT-1;
  Val   : 0..1;
  Data  : array [Word] of Val;
  Strb  : array [Word] of boolean;

  -- PORT
  ReqSt : enum {RQ_NEW, RQ_RESULT, RQ_RETRY, RQ_PARKED, RQ_WOKEN, RQ_MISSED};
  Req : record
    st      : ReqSt;
    isw     : boolean;
    line    : Line;
    strb    : Strb;
    data    : Data;
    pm      : Midx;      -- parked on
    pg      : Gen;
    replay  : boolean;   -- outcome already concluded
    applied : boolean;   -- took effect at the bank
  end;
  PortRec : record
    used   : array [Slot] of boolean;
    slot   : array [Slot] of Req;
    older  : Slot;
  end;

  -- RESULT STREAM
  ResKind : enum {RS_NONE, RS_DONE, RS_MISS, RS_PARK, RS_RETRY};
  Rsp : record
    kind : ResKind;
    slot : Slot;
    err  : boolean;
    m    : Midx;
    g    : Gen;
    wake : boolean;
    wm   : Midx;
    wg   : Gen;
    werr : boolean;
  end;
  RspQ : record
    q : array [0..RQD-1] of Rsp;
    n : 0..RQD;
  end;

  -- BANK
  WaySt : enum {W_INV, W_VALID, W_PEND};
  WayRec : record
    st    : WaySt;
    line  : Line;
    dirty : boolean;
    data  : Data;
  end;

  -- MSHR UNIT
  MshrSt : enum {M_FREE, M_WAITWB, M_AROUT, M_FILL, M_FILLERR};
  MshrRec : record
    st     : MshrSt;
    gen    : Gen;
    line   : Line;
    way    : Way;
    pport  : Port;
    pslot  : Slot;
    pwrite : boolean;
    pstrb  : Strb;
    data   : Data;
  end;

  -- FILL BETWEEN ITS B2 AND B5
  -- The MSHR is released at B2 and the fill's results leave at B5, so the MSHR may be taken
  -- again while its old wake is still in the bank.
  FillPipe : record
    valid : boolean;
    m     : Midx;
    g     : Gen;
    pport : Port;
    pslot : Slot;
    err   : boolean;
  end;

  -- WRITEBACK BUFFER
  WbSt : enum {B_FREE, B_DATA, B_FLIGHT, B_HELD};
  WbRec : record
    st   : WbSt;
    age  : WbAge;
    line : Line;
    data : Data;
  end;

  -- DOWNSTREAM CHANNELS
  RChSt : enum {C_NONE, C_AR, C_R};
  RChan : record
    st   : RChSt;
    line : Line;
    data : Data;
  end;
  WChSt : enum {CW_NONE, CW_W, CW_B};
  WChan : record
    st   : WChSt;
    line : Line;
    data : Data;
  end;

var
  P      : array [Port] of PortRec;
  RQ     : array [Port] of RspQ;
  Ways   : array [Way] of WayRec;
  Plru   : Way;                        -- next PLRU victim
  M      : array [Midx] of MshrRec;
  Pipe   : FillPipe;
  Orphan : array [Midx] of array [Gen] of boolean;
  WB     : array [WbIdx] of WbRec;
  RC     : array [Midx] of array [Gen] of RChan;
  WC     : array [WbIdx] of WChan;
  Mem    : array [Line] of Data;
  Ghost  : array [Line] of Data;       -- last value that took effect
  Known  : array [Line] of Strb;       -- false after a lost write
  Faults : 0..FAULTS;
  Budget : 0..REQS;

-- HELPERS
function WbBusy(): 0..NWB;
var n: 0..NWB;
begin
  n := 0;
  for e: WbIdx do
    if WB[e].st != B_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function WbFree(): boolean;
begin
  return exists e: WbIdx do WB[e].st = B_FREE endexists;
end;

function AllOrphan(m: Midx): boolean;
begin
  return forall g: Gen do Orphan[m][g] endforall;
end;

-- The generation after g that has no orphaned read
function NextGen(m: Midx): Gen;
var g: Gen;
begin
  g := (M[m].gen + 1) % NGEN;
  while Orphan[m][g] do g := (g + 1) % NGEN; end;
  return g;
end;

-- An MSHR is taken again under the generation of its fill's wake only once that wake has left
function Usable(m: Midx): boolean;
begin
  return M[m].st = M_FREE & !AllOrphan(m) &
         !(Pipe.valid & Pipe.m = m & NextGen(m) = Pipe.g);
end;

function Older(p: Port; o: Slot; s: Slot): boolean;
begin
  return o != s & P[p].used[o] & P[p].used[s] & P[p].older = o;
end;

function OwnerOf(w: Way): Midx;
var r: Midx;
begin
  r := 0;
  for m: Midx do
    if M[m].st != M_FREE & M[m].way = w then r := m; endif;
  endfor;
  return r;
end;

procedure Push(p: Port; r: Rsp);
begin
  assert RQ[p].n < RQD "result queue overflow";
  RQ[p].q[RQ[p].n] := r;
  RQ[p].n := RQ[p].n + 1;
end;

procedure PushRes(p: Port; k: ResKind; s: Slot; err: boolean; m: Midx; g: Gen; usemg: boolean);
var r: Rsp;
begin
  undefine r;
  r.kind := k;
  r.slot := s;
  r.err := err;
  if usemg then r.m := m; r.g := g; endif;
  r.wake := false;
  Push(p, r);
end;

procedure Touch(w: Way);
begin
  if w = 0 then Plru := 1; else Plru := 0; endif;
end;

-- Same-port order: nothing older of this port to the same line may still be waiting.
procedure CheckOrder(p: Port; s: Slot);
begin
  for o: Slot do
    if Older(p, o, s) then
      if P[p].slot[o].line = P[p].slot[s].line then
        assert P[p].slot[o].applied "same-port requests to one line out of order";
      endif;
    endif;
  endfor;
end;

procedure CheckRead(l: Line; d: Data);
begin
  for w: Word do
    if Known[l][w] then
      assert d[w] = Ghost[l][w] "read returned stale data";
    endif;
  endfor;
end;

procedure ApplyWrite(l: Line; st: Strb; d: Data);
begin
  for w: Word do
    if st[w] then Ghost[l][w] := d[w]; Known[l][w] := true; endif;
  endfor;
end;

procedure FreeWb(e: WbIdx);
begin
  for f: WbIdx do
    if WB[f].st != B_FREE & f != e & WB[f].age > WB[e].age then WB[f].age := WB[f].age - 1; endif;
  endfor;
  undefine WB[e];
  WB[e].st := B_FREE;
end;

procedure Evict(v: Way);
var age: WbAge;
begin
  if Ways[v].st = W_VALID & Ways[v].dirty then
    age := WbBusy();
    for e: WbIdx do
      if WB[e].st = B_FREE then
        WB[e].st := B_DATA;
        WB[e].age := age;
        WB[e].line := Ways[v].line;
        WB[e].data := Ways[v].data;
        return;
      endif;
    endfor;
    error "no writeback entry for a granted dirty victim";
  endif;
end;

-- Forwarding query of MSHR m to the writeback buffer
procedure FwdQuery(m: Midx);
var l: Line; held: boolean; flight: boolean; found: boolean; best: WbIdx;
begin
  l := M[m].line;
  held := false; flight := false; found := false; best := 0;
  for e: WbIdx do
    if WB[e].st != B_FREE & WB[e].line = l then
      if WB[e].st = B_HELD then held := true; endif;
      if WB[e].st = B_FLIGHT then flight := true; endif;
      if WB[e].st = B_DATA then
        if !found | WB[e].age > WB[best].age then best := e; endif;
        found := true;
      endif;
    endif;
  endfor;
  if held then
    M[m].st := M_FILLERR;
  elsif found then
    M[m].data := WB[best].data;
    M[m].st := M_FILL;
  elsif flight then
    M[m].st := M_WAITWB;
  else
    M[m].st := M_AROUT;
    assert RC[m][M[m].gen].st = C_NONE "read ID reused while a response is in flight";
    RC[m][M[m].gen].st := C_AR;
    RC[m][M[m].gen].line := l;
  endif;
end;

procedure Complete(p: Port; s: Slot);
var o: Slot;
begin
  undefine P[p].slot[s];
  P[p].used[s] := false;
  for x: Slot do
    if P[p].used[x] then o := x; P[p].older := o; endif;
  endfor;
end;

-- BANK LOOKUP OF A PORT REQUEST
procedure Lookup(p: Port; s: Slot);
var l: Line; hw: Way; hit: boolean; v: Way; inv: boolean; m: Midx; okm: boolean;
    anyuse: boolean; g: Gen; full: boolean; needwb: boolean; r: Req;
begin
  r := P[p].slot[s];
  l := r.line;
  hit := false; hw := 0;
  for w: Way do
    if Ways[w].st != W_INV & Ways[w].line = l then hit := true; hw := w; endif;
  endfor;
  P[p].slot[s].st := RQ_RESULT;

  if hit & Ways[hw].st = W_VALID then
    if r.isw then
      CheckOrder(p, s);
      for w: Word do
        if r.strb[w] then Ways[hw].data[w] := r.data[w]; endif;
      endfor;
      Ways[hw].dirty := true;
      ApplyWrite(l, r.strb, r.data);
    else
      CheckOrder(p, s);
      CheckRead(l, Ways[hw].data);
    endif;
    P[p].slot[s].applied := true;
    if !r.replay then Touch(hw); endif;
    PushRes(p, RS_DONE, s, false, 0, 0, false);

  elsif hit then
    m := OwnerOf(hw);
    if !r.replay then Touch(hw); endif;
    P[p].slot[s].replay := true;
    PushRes(p, RS_PARK, s, false, m, M[m].gen, true);

  else
    -- no second MSHR for a line that the set does not hold
    for x: Midx do
      assert !(M[x].st != M_FREE & M[x].line = l) "MSHR holds a line the set does not hold";
    endfor;
    inv := false; v := Plru;
    for w: Way do
      if Ways[w].st = W_INV & !inv then inv := true; v := w; endif;
    endfor;
    full := r.isw & (forall w: Word do r.strb[w] endforall);
    if Ways[v].st = W_PEND then
      -- victim pending: wait for its fill, then look up afresh
      m := OwnerOf(v);
      PushRes(p, RS_PARK, s, false, m, M[m].gen, true);
    else
      needwb := Ways[v].st = W_VALID & Ways[v].dirty;
      if full then
        if needwb & !WbFree() then
          PushRes(p, RS_RETRY, s, false, 0, 0, false);
        else
          Evict(v);
          CheckOrder(p, s);
          Ways[v].st := W_VALID;
          Ways[v].line := l;
          Ways[v].dirty := true;
          Ways[v].data := r.data;
          ApplyWrite(l, r.strb, r.data);
          P[p].slot[s].applied := true;
          if !r.replay then Touch(v); endif;
          PushRes(p, RS_DONE, s, false, 0, 0, false);
        endif;
      else
        anyuse := exists x: Midx do !AllOrphan(x) endexists;
        okm := false; m := 0;
        for x: Midx do
          if Usable(x) & !okm then okm := true; m := x; endif;
        endfor;
        if !anyuse then
          P[p].slot[s].applied := true;
          PushRes(p, RS_DONE, s, true, 0, 0, false);
        elsif !okm | (needwb & !WbFree()) then
          PushRes(p, RS_RETRY, s, false, 0, 0, false);
        else
          g := NextGen(m);
          Evict(v);
          undefine Ways[v];
          Ways[v].st := W_PEND;
          Ways[v].line := l;
          Ways[v].dirty := false;
          if r.isw then
            for w: Word do
              if r.strb[w] then Ways[v].data[w] := r.data[w]; endif;
            endfor;
          endif;
          undefine M[m];
          M[m].gen := g;
          M[m].line := l;
          M[m].way := v;
          M[m].pport := p;
          M[m].pslot := s;
          M[m].pwrite := r.isw;
          if r.isw then M[m].pstrb := r.strb; endif;
          M[m].st := M_WAITWB;
          FwdQuery(m);
          if !r.replay then Touch(v); endif;
          P[p].slot[s].replay := true;
          PushRes(p, RS_MISS, s, false, m, g, true);
        endif;
      endif;
    endif;
  endif;
end;

-- PORT RULES
ruleset p: Port; isw: boolean; l: Line; k: 0..1; v: Val do
  rule "accept"
    Budget > 0 & (exists s: Slot do !P[p].used[s] endexists) & (isw | (k = 0 & v = 0))
  ==>
  var s: Slot; other: boolean; o: Slot;
  begin
    other := false; o := 0;
    for x: Slot do
      if P[p].used[x] then other := true; o := x; endif;
    endfor;
    s := 0;
    for x: Slot do
      if !P[p].used[x] then s := x; endif;
    endfor;
    undefine P[p].slot[s];
    P[p].used[s] := true;
    P[p].slot[s].st := RQ_NEW;
    P[p].slot[s].isw := isw;
    P[p].slot[s].line := l;
    P[p].slot[s].replay := false;
    P[p].slot[s].applied := false;
    if isw then
      for w: Word do
        P[p].slot[s].strb[w] := (k = 1) | (w = 0);
        if (k = 1) | (w = 0) then P[p].slot[s].data[w] := v; endif;
      endfor;
    endif;
    if other then P[p].older := o; else P[p].older := s; endif;
    Budget := Budget - 1;
  end;
endruleset;

-- Issue in age order; nothing to the set while an older request is unresolved.
ruleset p: Port; s: Slot do
  rule "issue"
    P[p].used[s] &
    (P[p].slot[s].st = RQ_NEW | P[p].slot[s].st = RQ_RETRY | P[p].slot[s].st = RQ_WOKEN) &
    !(exists o: Slot do Older(p, o, s) & P[p].slot[o].st != RQ_MISSED endexists) &
    RQ[p].n < RQD
  ==>
  begin
    Lookup(p, s);
  end;
endruleset;

ruleset p: Port do
  rule "take result"
    RQ[p].n > 0
  ==>
  var h: Rsp; s: Slot;
  begin
    h := RQ[p].q[0];
    if h.kind != RS_NONE then
      s := h.slot;
      assert P[p].used[s] "result for an empty slot";
      switch h.kind
      case RS_DONE:
        assert P[p].slot[s].st = RQ_RESULT | P[p].slot[s].st = RQ_MISSED "unexpected DONE";
        Complete(p, s);
      case RS_MISS:
        assert P[p].slot[s].st = RQ_RESULT "unexpected MISS";
        P[p].slot[s].st := RQ_MISSED;
      case RS_PARK:
        assert P[p].slot[s].st = RQ_RESULT "unexpected PARK";
        P[p].slot[s].st := RQ_PARKED;
        P[p].slot[s].pm := h.m;
        P[p].slot[s].pg := h.g;
      case RS_RETRY:
        assert P[p].slot[s].st = RQ_RESULT "unexpected RETRY";
        P[p].slot[s].st := RQ_RETRY;
      endswitch;
    endif;
    if h.wake then
      for x: Slot do
        if P[p].used[x] then
          if P[p].slot[x].st = RQ_PARKED then
            if P[p].slot[x].pm = h.wm & P[p].slot[x].pg = h.wg then
              if h.werr then
                Complete(p, x);
              else
                P[p].slot[x].st := RQ_WOKEN;
              endif;
            endif;
          endif;
        endif;
      endfor;
    endif;
    for i: 0..RQD-1 do
      if i + 1 < RQ[p].n then RQ[p].q[i] := RQ[p].q[i + 1]; endif;
    endfor;
    RQ[p].n := RQ[p].n - 1;
    undefine RQ[p].q[RQ[p].n];
  end;
endruleset;

-- FILL OP
-- B2 to B4: the way is written, later lookups see the line, and the MSHR is released. The
-- results wait in the pipe until B5.
ruleset m: Midx do
  rule "fill B2"
    (M[m].st = M_FILL | M[m].st = M_FILLERR) & !Pipe.valid
  ==>
  var w: Way; pp: Port; ps: Slot; g: Gen;
  begin
    w := M[m].way;
    pp := M[m].pport;
    ps := M[m].pslot;
    assert Ways[w].st = W_PEND & Ways[w].line = M[m].line "fill into a way it does not own";
    assert P[pp].used[ps] & (P[pp].slot[ps].st = RQ_MISSED | P[pp].slot[ps].st = RQ_RESULT) "fill without its primary";
    if M[m].st = M_FILL then
      if M[m].pwrite then
        CheckOrder(pp, ps);
        for x: Word do
          if !M[m].pstrb[x] then Ways[w].data[x] := M[m].data[x]; endif;
        endfor;
        Ways[w].dirty := true;
        ApplyWrite(M[m].line, M[m].pstrb, Ways[w].data);
      else
        CheckOrder(pp, ps);
        Ways[w].data := M[m].data;
        CheckRead(M[m].line, Ways[w].data);
      endif;
      Ways[w].st := W_VALID;
    else
      undefine Ways[w];
      Ways[w].st := W_INV;
    endif;
    P[pp].slot[ps].applied := true;
    Pipe.valid := true;
    Pipe.m := m;
    Pipe.g := M[m].gen;
    Pipe.pport := pp;
    Pipe.pslot := ps;
    Pipe.err := M[m].st = M_FILLERR;
    g := M[m].gen;
    undefine M[m];
    M[m].gen := g;
    M[m].st := M_FREE;
  end;

  rule "forward query again"
    M[m].st = M_WAITWB &
    !(exists e: WbIdx do WB[e].st = B_FLIGHT & WB[e].line = M[m].line endexists)
  ==>
  begin
    FwdQuery(m);
  end;

  -- A lost response always times out. An early timeout of a slow response uses the budget.
  rule "read timeout"
    M[m].st = M_AROUT & (Faults > 0 | RC[m][M[m].gen].st = C_NONE)
  ==>
  begin
    if RC[m][M[m].gen].st != C_NONE then Faults := Faults - 1; endif;
    Orphan[m][M[m].gen] := true;
    M[m].st := M_FILLERR;
  end;
endruleset;

-- B5: the result to the primary and the wake to every port
rule "fill B5"
  Pipe.valid & (forall p: Port do RQ[p].n < RQD endforall)
==>
var r: Rsp;
begin
  for p: Port do
    undefine r;
    if p = Pipe.pport then
      r.kind := RS_DONE;
      r.slot := Pipe.pslot;
      r.err := Pipe.err;
    else
      r.kind := RS_NONE;
    endif;
    r.wake := true;
    r.wm := Pipe.m;
    r.wg := Pipe.g;
    r.werr := Pipe.err;
    Push(p, r);
  endfor;
  undefine Pipe;
  Pipe.valid := false;
end;

-- DRAM READS
ruleset m: Midx; g: Gen do
  rule "dram takes AR"
    RC[m][g].st = C_AR
  ==>
  begin
    RC[m][g].st := C_R;
    RC[m][g].data := Mem[RC[m][g].line];
  end;

  rule "dram returns R"
    RC[m][g].st = C_R
  ==>
  begin
    if M[m].st = M_AROUT & M[m].gen = g & !Orphan[m][g] then
      M[m].data := RC[m][g].data;
      M[m].st := M_FILL;
    elsif Orphan[m][g] then
      Orphan[m][g] := false;
    else
      error "read response for an ID that is neither live nor orphaned";
    endif;
    undefine RC[m][g];
    RC[m][g].st := C_NONE;
  end;

  rule "dram loses a read"
    RC[m][g].st != C_NONE & Faults > 0
  ==>
  begin
    undefine RC[m][g];
    RC[m][g].st := C_NONE;
    Faults := Faults - 1;
  end;
endruleset;

rule "firmware releases orphaned read IDs"
  (exists m: Midx do exists g: Gen do Orphan[m][g] endexists endexists) &
  (forall m: Midx do forall g: Gen do !Orphan[m][g] | RC[m][g].st = C_NONE endforall endforall)
==>
begin
  for m: Midx do
    for g: Gen do Orphan[m][g] := false; endfor;
  endfor;
end;

-- WRITEBACK BUFFER AND DRAM WRITES
ruleset e: WbIdx do
  rule "write issued"
    WB[e].st = B_DATA & WC[e].st = CW_NONE &
    !(exists f: WbIdx do f != e & WB[f].st != B_FREE & WB[f].line = WB[e].line &
                         WB[f].age < WB[e].age endexists)
  ==>
  begin
    assert !(exists f: WbIdx do f != e & (WB[f].st = B_FLIGHT | WB[f].st = B_HELD) &
                                WB[f].line = WB[e].line endexists) "two writes of one line";
    WC[e].st := CW_W;
    WC[e].line := WB[e].line;
    WC[e].data := WB[e].data;
    WB[e].st := B_FLIGHT;
    undefine WB[e].data;
  end;

  rule "dram takes W"
    WC[e].st = CW_W
  ==>
  begin
    Mem[WC[e].line] := WC[e].data;
    undefine WC[e];
    WC[e].st := CW_B;
  end;

  rule "dram returns B"
    WC[e].st = CW_B
  ==>
  begin
    assert WB[e].st = B_FLIGHT | WB[e].st = B_HELD "B for an entry with no write";
    FreeWb(e);
    undefine WC[e];
    WC[e].st := CW_NONE;
  end;

  rule "dram loses a write"
    WC[e].st != CW_NONE & Faults > 0
  ==>
  begin
    if WC[e].st = CW_W then
      for w: Word do Known[WC[e].line][w] := false; endfor;
    endif;
    undefine WC[e];
    WC[e].st := CW_NONE;
    Faults := Faults - 1;
  end;

  rule "write timeout"
    WB[e].st = B_FLIGHT & (Faults > 0 | WC[e].st = CW_NONE)
  ==>
  begin
    if WC[e].st != CW_NONE then Faults := Faults - 1; endif;
    WB[e].st := B_HELD;
  end;
endruleset;

rule "firmware releases write holds"
  (exists e: WbIdx do WB[e].st = B_HELD endexists) &
  (forall e: WbIdx do WB[e].st != B_HELD | WC[e].st = CW_NONE endforall)
==>
begin
  for e: WbIdx do
    if WB[e].st = B_HELD then FreeWb(e); endif;
  endfor;
end;

rule "idle"
  Budget = 0 & forall p: Port do forall s: Slot do !P[p].used[s] endforall endforall
==>
begin
end;

-- START
-- Any legal set contents. DRAM holds l mod 2 in line l and a dirty line holds the other value,
-- so a stale line or a response matched to the wrong line shows in the data.
ruleset a0: 0..NLINE; d0: boolean; a1: 0..NLINE; d1: boolean; pl: Way; o0: boolean do
startstate
begin
  undefine P;
  for p: Port do
    for s: Slot do P[p].used[s] := false; endfor;
    P[p].older := 0;
  endfor;
  undefine RQ;
  for p: Port do RQ[p].n := 0; endfor;
  for l: Line do
    for w: Word do
      Mem[l][w] := l % 2;
      Ghost[l][w] := l % 2;
      Known[l][w] := true;
    endfor;
  endfor;
  undefine Ways;
  for w: Way do Ways[w].st := W_INV; endfor;
  if a0 < NLINE & a0 != a1 then
    Ways[0].st := W_VALID;
    Ways[0].line := a0;
    Ways[0].dirty := d0;
    for w: Word do
      if d0 then Ghost[a0][w] := 1 - Mem[a0][w]; endif;
      Ways[0].data[w] := Ghost[a0][w];
    endfor;
  endif;
  if a1 < NLINE then
    Ways[1].st := W_VALID;
    Ways[1].line := a1;
    Ways[1].dirty := d1;
    for w: Word do
      if d1 then Ghost[a1][w] := 1 - Mem[a1][w]; endif;
      Ways[1].data[w] := Ghost[a1][w];
    endfor;
  endif;
  Plru := pl;
  undefine M;
  for m: Midx do
    M[m].st := M_FREE;
    M[m].gen := 0;
    for g: Gen do
      Orphan[m][g] := false;
      undefine RC[m][g];
      RC[m][g].st := C_NONE;
    endfor;
  endfor;
  -- An ID whose response is known lost and not yet released leaves MSHR 0 one generation. It is
  -- tried with empty ways only, to keep the run short.
  Orphan[0][1] := o0 & a0 = NLINE & a1 = NLINE;
  undefine Pipe;
  Pipe.valid := false;
  undefine WB;
  undefine WC;
  for e: WbIdx do WB[e].st := B_FREE; WC[e].st := CW_NONE; endfor;
  Faults := FAULTS;
  Budget := REQS;
end;
endruleset;

-- PROPERTIES
invariant "one MSHR per line"
  forall a: Midx do forall b: Midx do
    (a != b & M[a].st != M_FREE & M[b].st != M_FREE) -> M[a].line != M[b].line
  endforall endforall;

invariant "one copy per set"
  forall a: Way do forall b: Way do
    (a != b & Ways[a].st != W_INV & Ways[b].st != W_INV) -> Ways[a].line != Ways[b].line
  endforall endforall;

invariant "a pending way has exactly one MSHR"
  forall w: Way do
    Ways[w].st = W_PEND ->
      exists m: Midx do M[m].st != M_FREE & M[m].way = w & M[m].line = Ways[w].line endexists
  endforall;

invariant "a busy MSHR owns a pending way"
  forall m: Midx do
    M[m].st != M_FREE -> (Ways[M[m].way].st = W_PEND & Ways[M[m].way].line = M[m].line)
  endforall;

invariant "a wake in the bank names no live use of its MSHR"
  Pipe.valid -> !(M[Pipe.m].st != M_FREE & M[Pipe.m].gen = Pipe.g);

invariant "a read ID in flight is live or orphaned"
  forall m: Midx do forall g: Gen do
    RC[m][g].st != C_NONE -> (Orphan[m][g] | (M[m].st = M_AROUT & M[m].gen = g))
  endforall endforall;

-- Deadlock: with the run's requests and faults bounded, a request that can never be answered
-- leaves a state with no rule enabled, which the checker reports.
