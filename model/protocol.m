-- Miss, park, wake, fill, forwarding, writeback, hold and sweep protocol of one bank.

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
  REQS   : 2;   -- line requests and maintenance commands in a run, from any legal start
  MAINT  : 1;   -- of which maintenance commands (clean or clean+invalidate by address)
  FAULTS : 2;   -- timeouts, lost messages and error responses in a run
  RQD    : 2;   -- result queue per port

-- RULES UNDER TEST
-- Each is 1 as the architecture states it. Setting one to 0 brings back the fault it fixes, and
-- the checker must then report it.
  FWD_PIN    : 1;   -- an entry named in a forwarding answer stays until the forward has read it
  EVENT_SEEN : 1;   -- write events from the query's match on reach the miss, not only once it waits

type
  Port  : scalarset(NPORT);
  Line  : scalarset(NLINE);
  Way   : 0..NWAY-1;
  Midx  : 0..NMSHR-1;
  Gen   : 0..NGEN-1;
  WbIdx : 0..NWB-1;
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
    byp     : boolean;   -- its allocation mask is empty here
    line    : Line;
    strb    : Strb;
    data    : Data;
    pm      : Midx;      -- parked on
    pg      : Gen;
    replay  : boolean;   -- outcome already concluded
    applied : boolean;   -- took effect at the bank, or was answered SLVERR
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
  -- M_ANS: query matched, answer registered next; M_REQ: asks again after a write-done event
  MshrSt : enum {M_FREE, M_ANS, M_REQ, M_WAITWB, M_FWD, M_AROUT, M_FILL, M_FILLERR};
  AnsKind : enum {A_NONE, A_DATA, A_WAIT, A_HELD};
  EvKind : enum {E_NONE, E_OK, E_ERR};
  MshrRec : record
    st     : MshrSt;
    gen    : Gen;
    line   : Line;
    way    : Way;
    pport  : Port;
    pslot  : Slot;
    pwrite : boolean;
    pstrb  : Strb;
    ans    : AnsKind;
    ae     : WbIdx;      -- entry the answer names
    ev     : EvKind;     -- event of that entry seen before the answer acted
  end;

  -- FILL BETWEEN ITS B3 AND B5
  -- The MSHR is freed at B3 after the fill buffer read and the fill's results leave at B5, so
  -- the MSHR may be taken again while its old wake is still in the bank.
  FillPipe : record
    valid : boolean;
    m     : Midx;
    g     : Gen;
    pport : Port;
    pslot : Slot;
    err   : boolean;
  end;

  -- WRITEBACK BUFFER
  -- B_DONE: B received, kept for a forward; B_HELD: write failed or timed out, address-only hold
  WbSt : enum {B_FREE, B_DATA, B_FLIGHT, B_DONE, B_HELD};
  WbRec : record
    st   : WbSt;
    line : Line;
    part : boolean;      -- bypass write with some strobes clear
    strb : Strb;
    data : Data;
    pin  : boolean;      -- named in a forwarding answer, line not yet read
    pm   : Midx;
    clean : boolean;     -- written back by a maintenance command
  end;

  -- MAINTENANCE COMMAND
  MaintRec : record
    valid : boolean;
    inv   : boolean;
    line  : Line;
  end;

  -- DOWNSTREAM CHANNELS
  RChSt : enum {C_NONE, C_AR};
  RChan : record
    st   : RChSt;
    line : Line;
  end;
  WChSt : enum {CW_NONE, CW_W};
  WChan : record
    st   : WChSt;
    line : Line;
    strb : Strb;
    data : Data;
  end;

var
  P       : array [Port] of PortRec;
  RQ      : array [Port] of RspQ;
  Ways    : array [Way] of WayRec;
  Plru    : Way;                        -- next PLRU victim
  M       : array [Midx] of MshrRec;
  FB      : array [Midx] of Data;       -- fill buffer line of each MSHR
  Pipe    : FillPipe;
  MC      : MaintRec;
  Orphan  : array [Midx] of array [Gen] of boolean;
  WB      : array [WbIdx] of WbRec;
  RC      : array [Midx] of array [Gen] of RChan;
  WC      : array [WbIdx] of WChan;
  Mem     : array [Line] of Data;
  Lost    : array [Line] of boolean;    -- exact lost-line record
  Ghost   : array [Line] of Data;       -- last value that took effect
  ErrSeen : boolean;                    -- a fault or an orphaned ID, so SLVERR may be due
  Faults  : 0..FAULTS;
  Budget  : 0..REQS;
  MBudget : 0..MAINT;

-- HELPERS
function WbFree(): boolean;
begin
  return exists e: WbIdx do WB[e].st = B_FREE endexists;
end;

function WbHas(l: Line): boolean;
begin
  return exists e: WbIdx do WB[e].st != B_FREE & WB[e].line = l endexists;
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
    if M[m].st != M_FREE then
      if M[m].way = w then r := m; endif;
    endif;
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
  assert !err | ErrSeen "SLVERR with no fault behind it";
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
    assert d[w] = Ghost[l][w] "read returned stale data";
  endfor;
end;

procedure ApplyWrite(l: Line; st: Strb; d: Data);
begin
  for w: Word do
    if st[w] then Ghost[l][w] := d[w]; endif;
  endfor;
end;

procedure FreeWb(e: WbIdx);
begin
  undefine WB[e];
  WB[e].st := B_FREE;
  WB[e].pin := false;
end;

procedure Evict(v: Way);
begin
  if Ways[v].st = W_VALID & Ways[v].dirty then
    for e: WbIdx do
      if WB[e].st = B_FREE then
        WB[e].st := B_DATA;
        WB[e].line := Ways[v].line;
        WB[e].part := false;
        for w: Word do WB[e].strb[w] := true; endfor;
        WB[e].data := Ways[v].data;
        WB[e].pin := false;
        WB[e].clean := false;
        return;
      endif;
    endfor;
    error "no writeback entry for a granted dirty victim";
  endif;
end;

-- Forwarding query: the registered allocation request, matched in B3 beside the allocation.
-- A DATA answer pins its entry from the match on.
procedure Match(m: Midx);
var l: Line;
begin
  l := M[m].line;
  M[m].ans := A_NONE;
  undefine M[m].ae;
  M[m].ev := E_NONE;
  for e: WbIdx do
    if WB[e].st != B_FREE then
      if WB[e].line = l then
        if WB[e].st = B_HELD then
          M[m].ans := A_HELD;
          undefine M[m].ae;
        elsif WB[e].part then
          M[m].ans := A_WAIT;
          M[m].ae := e;
        else
          assert !WB[e].pin "writeback entry named by two misses";
          assert WB[e].st != B_DONE "forwarding answer from a finished entry";
          M[m].ans := A_DATA;
          M[m].ae := e;
          WB[e].pin := true;
          WB[e].pm := m;
        endif;
      endif;
    endif;
  endfor;
  -- The registered answer acts next cycle. A DATA answer has already pinned its entry, and the
  -- forward waits for the line however long it takes, so it goes to wait at once.
  switch M[m].ans
  case A_DATA: M[m].st := M_FWD;
  case A_HELD: M[m].st := M_FILLERR;
  else         M[m].st := M_ANS;
  endswitch;
  if M[m].st != M_ANS then
    undefine M[m].ans;
    undefine M[m].ev;
  endif;
  if M[m].st = M_FILLERR then undefine M[m].ae; endif;
end;

-- Write-done or write-failed event of entry e to the misses that wait for it
procedure Notify(e: WbIdx; ok: boolean);
begin
  for m: Midx do
    if M[m].st = M_WAITWB | (M[m].st = M_ANS & EVENT_SEEN = 1) then
      if M[m].ans = A_WAIT then
        if M[m].ae = e then
          if M[m].st = M_WAITWB then
            if ok then M[m].st := M_REQ; else M[m].st := M_FILLERR; endif;
          else
            if ok then M[m].ev := E_OK; else M[m].ev := E_ERR; endif;
          endif;
        endif;
      endif;
    endif;
  endfor;
end;

-- The write's data is dropped on a failure unless a forward has still to read it.
procedure Hold(e: WbIdx);
begin
  WB[e].st := B_HELD;
  if !WB[e].pin then
    undefine WB[e].strb;
    undefine WB[e].data;
    undefine WB[e].part;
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
    anyuse: boolean; g: Gen; full: boolean; needwb: boolean; r: Req; fe: WbIdx;
begin
  r := P[p].slot[s];
  l := r.line;
  hit := false; hw := 0;
  for w: Way do
    if Ways[w].st != W_INV & Ways[w].line = l then hit := true; hw := w; endif;
  endfor;
  P[p].slot[s].st := RQ_RESULT;

  if hit & Ways[hw].st = W_VALID then
    CheckOrder(p, s);
    if r.isw then
      for w: Word do
        if r.strb[w] then Ways[hw].data[w] := r.data[w]; endif;
      endfor;
      Ways[hw].dirty := true;
      ApplyWrite(l, r.strb, r.data);
    else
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

  elsif Lost[l] then
    -- matches an exact lost-line record: answered SLVERR, a write is not applied
    CheckOrder(p, s);
    P[p].slot[s].applied := true;
    PushRes(p, RS_DONE, s, true, 0, 0, false);

  elsif r.isw & r.byp then
    -- bypass write: a strobed entry, answered once the buffer accepts it
    if !WbFree() then
      PushRes(p, RS_RETRY, s, false, 0, 0, false);
    else
      CheckOrder(p, s);
      fe := 0;
      for e: WbIdx do
        if WB[e].st = B_FREE then fe := e; endif;
      endfor;
      WB[fe].st := B_DATA;
      WB[fe].line := l;
      WB[fe].part := !(forall w: Word do r.strb[w] endforall);
      WB[fe].strb := r.strb;
      WB[fe].data := r.data;
      WB[fe].pin := false;
      WB[fe].clean := false;
      ApplyWrite(l, r.strb, r.data);
      P[p].slot[s].applied := true;
      PushRes(p, RS_DONE, s, false, 0, 0, false);
    endif;

  else
    -- no second MSHR for a line that the set does not hold
    for x: Midx do
      if M[x].st != M_FREE then
        assert M[x].line != l "MSHR holds a line the set does not hold";
      endif;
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
          undefine M[m];
          M[m].gen := g;
          M[m].line := l;
          M[m].way := v;
          M[m].pport := p;
          M[m].pslot := s;
          M[m].pwrite := r.isw;
          if r.isw then M[m].pstrb := r.strb; endif;
          Match(m);
          if !r.replay then Touch(v); endif;
          P[p].slot[s].replay := true;
          PushRes(p, RS_MISS, s, false, m, g, true);
        endif;
      endif;
    endif;
  endif;
end;

-- PORT RULES
-- A bypass partition's writes are partial only here; full ones behave as victims do.
ruleset p: Port; isw: boolean; l: Line; k: 0..1; v: Val; byp: boolean do
  rule "accept"
    Budget > 0 & (exists s: Slot do !P[p].used[s] endexists) &
    (isw | (k = 0 & v = 0 & !byp)) & !(byp & k = 1)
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
    P[p].slot[s].byp := byp;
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

-- MSHR UNIT
ruleset m: Midx do
  -- B4: the registered answer gates the AR in the cycle after the grant.
  rule "answer registered"
    M[m].st = M_ANS
  ==>
  var l: Line;
  begin
    l := M[m].line;
    switch M[m].ans
    case A_WAIT:
      switch M[m].ev
      case E_OK:  M[m].st := M_REQ;
      case E_ERR: M[m].st := M_FILLERR;
      else        M[m].st := M_WAITWB;
      endswitch;
    case A_NONE:
      -- the lost-line table is checked again at AR issue
      if Lost[l] then
        M[m].st := M_FILLERR;
      else
        assert !WbHas(l) "DRAM read of a line with a write in the buffer";
        assert RC[m][M[m].gen].st = C_NONE "read ID reused while a response is in flight";
        RC[m][M[m].gen].st := C_AR;
        RC[m][M[m].gen].line := l;
        M[m].st := M_AROUT;
      endif;
    endswitch;
    undefine M[m].ev;
    if M[m].st != M_WAITWB then
      undefine M[m].ans;
      undefine M[m].ae;
    endif;
  end;

  rule "query again after a write-done event"
    M[m].st = M_REQ
  ==>
  begin
    Match(m);
  end;

  rule "forward reads the line"
    M[m].st = M_FWD &
    (WB[M[m].ae].st = B_DATA | WB[M[m].ae].st = B_FLIGHT | WB[M[m].ae].st = B_DONE |
     (WB[M[m].ae].st = B_HELD & WB[M[m].ae].pin)) &
    (FWD_PIN = 0 | (WB[M[m].ae].pin & WB[M[m].ae].pm = m))
  ==>
  var e: WbIdx;
  begin
    e := M[m].ae;
    assert WB[e].line = M[m].line "forward read another line";
    FB[m] := WB[e].data;
    WB[e].pin := false;
    undefine WB[e].pm;
    if WB[e].st = B_DONE then FreeWb(e); endif;
    if WB[e].st = B_HELD then Hold(e); endif;
    M[m].st := M_FILL;
  end;

  -- B3 of the fill: the fill buffer is read, the way written and the MSHR freed. The results
  -- wait in the pipe until B5.
  rule "fill B3"
    (M[m].st = M_FILL | M[m].st = M_FILLERR) & !Pipe.valid
  ==>
  var w: Way; pp: Port; ps: Slot; g: Gen; d: Data;
  begin
    w := M[m].way;
    pp := M[m].pport;
    ps := M[m].pslot;
    assert Ways[w].st = W_PEND & Ways[w].line = M[m].line "fill into a way it does not own";
    assert P[pp].used[ps] & (P[pp].slot[ps].st = RQ_MISSED | P[pp].slot[ps].st = RQ_RESULT)
      "fill without its primary";
    CheckOrder(pp, ps);
    if M[m].st = M_FILL then
      d := FB[m];
      if M[m].pwrite then
        for x: Word do
          if !M[m].pstrb[x] then
            assert d[x] = Ghost[M[m].line][x] "fill merged a write into stale data";
          endif;
        endfor;
        Ways[w].data := d;
        for x: Word do
          if M[m].pstrb[x] then Ways[w].data[x] := P[pp].slot[ps].data[x]; endif;
        endfor;
        Ways[w].dirty := true;
        ApplyWrite(M[m].line, M[m].pstrb, Ways[w].data);
      else
        CheckRead(M[m].line, d);
        Ways[w].data := d;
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
    undefine FB[m];
  end;

  -- A lost response always times out. An early timeout of a slow response uses the budget.
  rule "read timeout"
    M[m].st = M_AROUT & (Faults > 0 | RC[m][M[m].gen].st = C_NONE)
  ==>
  begin
    if RC[m][M[m].gen].st != C_NONE then Faults := Faults - 1; endif;
    ErrSeen := true;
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
  assert !Pipe.err | ErrSeen "SLVERR with no fault behind it";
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
  -- No write of the line can reach DRAM while its read is out (checked at AR issue), so the
  -- line is read when the response is returned.
  rule "dram returns R"
    RC[m][g].st = C_AR
  ==>
  begin
    if M[m].st = M_AROUT & M[m].gen = g & !Orphan[m][g] then
      FB[m] := Mem[RC[m][g].line];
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
    ErrSeen := true;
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
    WB[e].st = B_DATA & WC[e].st = CW_NONE
  ==>
  begin
    WC[e].st := CW_W;
    WC[e].line := WB[e].line;
    WC[e].strb := WB[e].strb;
    WC[e].data := WB[e].data;
    WB[e].st := B_FLIGHT;
  end;

  rule "dram writes and returns B"
    WC[e].st = CW_W
  ==>
  begin
    for w: Word do
      if WC[e].strb[w] then Mem[WC[e].line][w] := WC[e].data[w]; endif;
    endfor;
    assert WB[e].st = B_FLIGHT | WB[e].st = B_HELD "B for an entry with no write";
    if WB[e].st = B_FLIGHT then
      Notify(e, true);
      if WB[e].pin & FWD_PIN = 1 then
        WB[e].st := B_DONE;
      else
        FreeWb(e);
      endif;
    endif;
    undefine WC[e];
    WC[e].st := CW_NONE;
  end;

  -- SLVERR or DECERR: DRAM keeps the older line.
  rule "dram refuses the write"
    WC[e].st = CW_W & Faults > 0
  ==>
  begin
    Faults := Faults - 1;
    ErrSeen := true;
    undefine WC[e];
    WC[e].st := CW_NONE;
    Hold(e);
    Notify(e, false);
  end;

  rule "dram loses a write"
    WC[e].st != CW_NONE & Faults > 0
  ==>
  begin
    undefine WC[e];
    WC[e].st := CW_NONE;
    Faults := Faults - 1;
    ErrSeen := true;
  end;

  rule "write timeout"
    WB[e].st = B_FLIGHT & (Faults > 0 | WC[e].st = CW_NONE)
  ==>
  begin
    if WC[e].st != CW_NONE then Faults := Faults - 1; endif;
    ErrSeen := true;
    Hold(e);
    Notify(e, false);
  end;
endruleset;

-- Firmware releases only writes the controller will never answer.
rule "firmware releases write holds"
  exists e: WbIdx do WB[e].st = B_HELD & !WB[e].pin & WC[e].st = CW_NONE endexists
==>
begin
  for e: WbIdx do
    if WB[e].st = B_HELD & !WB[e].pin & WC[e].st = CW_NONE then
      Lost[WB[e].line] := true;
      FreeWb(e);
    endif;
  endfor;
end;

-- MAINTENANCE
ruleset l: Line; inv: boolean do
  rule "firmware starts a clean by address"
    Budget > 0 & MBudget > 0 & !MC.valid
  ==>
  begin
    MC.valid := true;
    MC.inv := inv;
    MC.line := l;
    Budget := Budget - 1;
    MBudget := MBudget - 1;
  end;
endruleset;

-- Probe and writeback of the command's line as one op. A pending line is probed again after
-- its fill, and a dirty one waits for a writeback entry.
rule "maintenance op"
  MC.valid &
  !(exists w: Way do Ways[w].st = W_PEND & Ways[w].line = MC.line endexists) &
  !(!WbFree() & exists w: Way do
      Ways[w].st = W_VALID & Ways[w].line = MC.line & Ways[w].dirty endexists)
==>
var fe: WbIdx;
begin
  for w: Way do
    if Ways[w].st = W_VALID & Ways[w].line = MC.line then
      if Ways[w].dirty then
        fe := 0;
        for e: WbIdx do
          if WB[e].st = B_FREE then fe := e; endif;
        endfor;
        WB[fe].st := B_DATA;
        WB[fe].line := MC.line;
        WB[fe].part := false;
        for x: Word do WB[fe].strb[x] := true; endfor;
        WB[fe].data := Ways[w].data;
        WB[fe].pin := false;
        WB[fe].clean := true;
        Ways[w].dirty := false;
      endif;
      if MC.inv then
        undefine Ways[w];
        Ways[w].st := W_INV;
      endif;
    endif;
  endfor;
  undefine MC;
  MC.valid := false;
end;

rule "idle"
  Budget = 0 & !MC.valid & forall p: Port do forall s: Slot do !P[p].used[s] endforall endforall
==>
begin
end;

-- START
-- Any legal set contents. DRAM holds 0 and a dirty line 1, so a stale line, or a forward or
-- response matched to the wrong line, shows in the data.
ruleset v0: boolean; a0: Line; d0: boolean; v1: boolean; a1: Line; d1: boolean; pl: Way;
        o0: boolean do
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
    Lost[l] := false;
    for w: Word do
      Mem[l][w] := 0;
      Ghost[l][w] := 0;
    endfor;
  endfor;
  undefine Ways;
  for w: Way do Ways[w].st := W_INV; endfor;
  if v0 & !(v1 & a0 = a1) then
    Ways[0].st := W_VALID;
    Ways[0].line := a0;
    Ways[0].dirty := d0;
    for w: Word do
      if d0 then Ghost[a0][w] := 1; endif;
      Ways[0].data[w] := Ghost[a0][w];
    endfor;
  endif;
  if v1 then
    Ways[1].st := W_VALID;
    Ways[1].line := a1;
    Ways[1].dirty := d1;
    for w: Word do
      if d1 then Ghost[a1][w] := 1; endif;
      Ways[1].data[w] := Ghost[a1][w];
    endfor;
  endif;
  Plru := pl;
  undefine M;
  undefine FB;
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
  Orphan[0][1] := o0 & !v0 & !v1;
  ErrSeen := Orphan[0][1];
  undefine Pipe;
  Pipe.valid := false;
  undefine MC;
  MC.valid := false;
  undefine WB;
  undefine WC;
  for e: WbIdx do
    WB[e].st := B_FREE;
    WB[e].pin := false;
    WC[e].st := CW_NONE;
  endfor;
  Faults := FAULTS;
  Budget := REQS;
  MBudget := MAINT;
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

invariant "a named entry holds its miss's line"
  forall e: WbIdx do
    WB[e].pin -> (WB[e].st != B_FREE & (M[WB[e].pm].st = M_ANS | M[WB[e].pm].st = M_FWD) &
                  M[WB[e].pm].line = WB[e].line)
  endforall;

-- With nothing in flight, the last value of every line is in the set, the buffer or DRAM, unless
-- its loss was recorded.
invariant "no dirty byte lost"
  ((forall p: Port do RQ[p].n = 0 & forall s: Slot do !P[p].used[s] endforall endforall) &
   !Pipe.valid & (forall m: Midx do M[m].st = M_FREE endforall)) ->
  (forall w: Way do
     Ways[w].st = W_VALID -> forall x: Word do Ways[w].data[x] = Ghost[Ways[w].line][x] endforall
   endforall) &
  (forall l: Line do
     (!(exists w: Way do Ways[w].st = W_VALID & Ways[w].line = l endexists) & !Lost[l] &
      !(exists e: WbIdx do WB[e].st = B_HELD & WB[e].line = l endexists)) ->
       forall x: Word do
         (exists e: WbIdx do WB[e].st != B_FREE & WB[e].line = l & WB[e].strb[x] endexists) ->
           (forall e: WbIdx do
              (WB[e].st != B_FREE & WB[e].line = l & WB[e].strb[x]) -> WB[e].data[x] = Ghost[l][x]
            endforall)
       endforall &
       forall x: Word do
         !(exists e: WbIdx do WB[e].st != B_FREE & WB[e].line = l & WB[e].strb[x] endexists) ->
           Mem[l][x] = Ghost[l][x]
       endforall
   endforall);

-- Each collision the rules above are for must be reached, or the run fails.
cover "named entry's write done before the forward"
  exists e: WbIdx do WB[e].st = B_DONE endexists;

cover "named entry's write failed before the forward"
  exists e: WbIdx do WB[e].st = B_HELD & WB[e].pin endexists;

cover "write event between a WAIT match and its registered answer"
  exists m: Midx do M[m].st = M_ANS & M[m].ans = A_WAIT & M[m].ev != E_NONE endexists;

cover "miss asks again after the write it waited for"
  exists m: Midx do M[m].st = M_REQ endexists;

cover "miss answered SLVERR from a hold"
  exists m: Midx do M[m].st = M_FILLERR & !(exists g: Gen do Orphan[m][g] endexists) endexists;

cover "miss matches a lost-line record"
  exists l: Line do Lost[l] & exists w: Way do Ways[w].st = W_PEND & Ways[w].line = l endexists
  endexists;

cover "forward from a maintenance writeback"
  exists e: WbIdx do WB[e].pin & WB[e].clean endexists;

cover "line written again while its maintenance writeback is in the buffer"
  exists e: WbIdx do WB[e].st != B_FREE & WB[e].st != B_HELD & WB[e].clean &
    exists w: Way do Ways[w].st = W_VALID & Ways[w].line = WB[e].line & Ways[w].dirty endexists
  endexists;

cover "MSHR taken again while its last wake is in the bank"
  Pipe.valid & M[Pipe.m].st != M_FREE;
