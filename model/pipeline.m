-- Bank pipeline of one set, cycle by cycle, with the tables it reads and writes.

-- SIZES
const
  NPORT    : 2;
  NLINE    : 3;
  NWAY     : 2;
  NMSHR    : 2;
  NWORD    : 2;
  REQS     : 2;   -- line requests and error unit ops in a run
  INTERNAL : 1;   -- of which error unit ops (correction or injection)
  OTHERS   : 2;   -- MSHRs and writeback entries other sets take in a run
  LAST     : 6;   -- oldest stage forwarding tags into B2 (B6 wrote them during this op's B0 read)
  NSTG     : 7;   -- B0 to B5, and B6 for the op that left B5 last cycle

-- RULES UNDER TEST
-- Each is 1 as the architecture states it. Setting one to 0 brings back the fault it fixes, and
-- the checker must then report it.
  FILL_HOLD  : 1;   -- a fill that merges a write primary at B5 holds its set like any RMW op
  CORR_DROP  : 1;   -- a correction or injection whose row is pending at B2 drops its write
  CLAIM_RETRY: 1;   -- an op that relied on a refused miss's claim is answered RETRY
  FWD_PIN    : 1;   -- an entry named in a forwarding answer stays until the forward has read it

type
  Port  : scalarset(NPORT);
  Line  : scalarset(NLINE);
  Way   : 0..NWAY-1;
  Midx  : 0..NMSHR-1;
  Gen   : 0..1;
  Word  : 0..NWORD-1;
  Stage : 0..NSTG-1;
  Val   : 0..1;
  Data  : array [Word] of Val;

  TagSt : enum {T_INV, T_VALID, T_PEND};
  TagE : record
    st    : TagSt;
    line  : Line;
    dirty : boolean;
  end;
  Tags : array [Way] of TagE;

  OpKind : enum {K_RD, K_WR, K_FILL, K_CORR, K_INJ};
  Dec : enum {D_HIT, D_PHIT, D_MISS, D_FULLW, D_VICPEND, D_RETRY, D_FILL, D_CORR, D_DROP};
  Ans : enum {A_GRANT, A_PARK, A_RETRY};
  Op : record
    valid   : boolean;
    kind    : OpKind;
    port    : Port;
    line    : Line;
    full    : boolean;
    replay  : boolean;
    m       : Midx;       -- fill: its MSHR; miss: MSHR granted; park: MSHR waited on
    g       : Gen;
    snap    : Tags;       -- tag read issued in B0
    plru    : Way;        -- PLRU read in B1
    dec     : Dec;
    way     : Way;
    word    : Word;       -- correction and injection
    relied  : boolean;    -- decided while an undecided miss ahead claimed its way
    needwb  : boolean;
    vvalid  : boolean;    -- victim way held a valid line
    vline   : Line;
    vdata   : Data;
    fdata   : Data;       -- fill buffer output register
    pport   : Port;       -- fill: its primary
    pwrite  : boolean;    -- fill of a write primary
    ans     : Ans;
    rdata   : Data;       -- array read at B3
    touched : boolean;    -- row written between a correction's read and its write
  end;

  PortSt : enum {P_IDLE, P_WANT, P_PIPE, P_PARKED, P_MISSED};
  PortRec : record
    st     : PortSt;
    isw    : boolean;
    line   : Line;
    full   : boolean;
    replay : boolean;
    m      : Midx;
    g      : Gen;
  end;

  -- M_ANS: granted at B3, the forwarding answer is registered and acts at B4
  MshrSt : enum {M_FREE, M_ANS, M_AR, M_FWD, M_READY, M_ISSUED, M_OTHER};
  MshrRec : record
    st     : MshrSt;
    gen    : Gen;
    line   : Line;
    way    : Way;
    pport  : Port;
    pwrite : boolean;
    fwd    : boolean;     -- answer named the writeback entry
  end;

  -- WB_OPEN: granted with a miss, victim line still to come at its B5
  -- WB_DONE: B received while a forward still has to read the line
  WbSt : enum {WB_FREE, WB_OPEN, WB_DATA, WB_FLIGHT, WB_DONE, WB_OTHER};
  WbRec : record
    st   : WbSt;
    line : Line;
    data : Data;
    pin  : boolean;
    pm   : Midx;
  end;

  IntRec : record
    valid : boolean;
    inj   : boolean;
    way   : Way;
    word  : Word;
  end;

var
  S       : array [Stage] of Op;
  TagRam  : Tags;
  Plru    : Way;
  Arr     : array [Way] of Data;
  M       : array [Midx] of MshrRec;
  FB      : array [Midx] of Data;
  WB      : WbRec;
  Pt      : array [Port] of PortRec;
  IQ      : IntRec;             -- error unit op waiting for a slot
  AnnR    : boolean;            -- this cycle was announced for a fill last cycle
  Mem     : array [Line] of Data;
  Ghost   : array [Line] of Data;
  Budget  : 0..REQS;
  IBudget : 0..INTERNAL;
  Other   : 0..OTHERS;

-- HELPERS
function OtherWay(w: Way): Way;
begin
  if w = 0 then return 1; else return 0; endif;
end;

-- Uses the data array again at B5
function Second(o: Op): boolean;
begin
  return o.valid & (o.kind = K_WR | o.kind = K_CORR | o.kind = K_INJ |
                    (o.kind = K_FILL & o.pwrite));
end;

function Holds(o: Op): boolean;
begin
  return Second(o) & (o.kind != K_FILL | FILL_HOLD = 1);
end;

function Claims(o: Op): boolean;
begin
  return o.valid & (o.dec = D_MISS | o.dec = D_FULLW);
end;

procedure CheckRead(l: Line; d: Data);
begin
  for x: Word do
    assert d[x] = Ghost[l][x] "read returned stale data";
  endfor;
end;

-- Every array write marks a correction that has read the row and not yet written it.
procedure ArrWord(w: Way; x: Word; v: Val);
begin
  Arr[w][x] := v;
  if S[4].valid then
    if (S[4].kind = K_CORR | S[4].kind = K_INJ) & S[4].way = w then S[4].touched := true; endif;
  endif;
end;

procedure ArrLine(w: Way; d: Data);
begin
  for x: Word do ArrWord(w, x, d[x]); endfor;
end;

-- Tag and PLRU state that an older op leaves in the set.
procedure Leave(o: Op; var t: Tags; var pl: Way; known: boolean);
begin
  if !o.valid then return; endif;
  switch o.dec
  case D_FILL:
    t[o.way].st := T_VALID;
    t[o.way].line := o.line;
    t[o.way].dirty := o.pwrite;
  case D_HIT:
    if !known | o.ans = A_GRANT then
      if o.kind = K_WR then t[o.way].dirty := true; endif;
      if !o.replay then pl := OtherWay(o.way); endif;
    endif;
  case D_PHIT:
    if !o.replay & (!known | o.ans = A_PARK) then pl := OtherWay(o.way); endif;
  case D_MISS, D_FULLW:
    if !known | o.ans = A_GRANT then
      t[o.way].line := o.line;
      if o.dec = D_MISS then
        t[o.way].st := T_PEND;
        t[o.way].dirty := false;
      else
        t[o.way].st := T_VALID;
        t[o.way].dirty := true;
      endif;
      if !o.replay then pl := OtherWay(o.way); endif;
    endif;
  else
  endswitch;
end;

function MshrOfLine(l: Line): Midx;
var r: Midx;
begin
  r := 0;
  for m: Midx do
    if M[m].st != M_FREE & M[m].st != M_OTHER then
      if M[m].line = l then r := m; endif;
    endif;
  endfor;
  return r;
end;

function HasMshrOfLine(l: Line): boolean;
begin
  return exists m: Midx do M[m].st != M_FREE & M[m].st != M_OTHER & M[m].line = l endexists;
end;

function MshrOfWay(w: Way): Midx;
var r: Midx;
begin
  r := 0;
  for m: Midx do
    if M[m].st != M_FREE & M[m].st != M_OTHER then
      if M[m].way = w then r := m; endif;
    endif;
  endfor;
  return r;
end;

function HasMshrOfWay(w: Way): boolean;
begin
  return exists m: Midx do M[m].st != M_FREE & M[m].st != M_OTHER & M[m].way = w endexists;
end;

function WbHas(l: Line): boolean;
begin
  return WB.st != WB_FREE & WB.st != WB_OTHER & WB.line = l;
end;

procedure FreeWb();
begin
  undefine WB;
  WB.st := WB_FREE;
  WB.pin := false;
end;

-- B2 DECISION WITH TAG AND PLRU FORWARDING
procedure Decide(var o: Op);
var t: Tags; pl: Way; hit: boolean; hw: Way; inv: boolean; v: Way; claim: boolean;
begin
  t := o.snap;
  pl := o.plru;
  for k := LAST to 3 by -1 do
    Leave(S[k], t, pl, k >= 4);
  endfor;
  claim := Claims(S[3]);
  o.relied := false;

  switch o.kind
  case K_FILL:
    assert t[o.way].st = T_PEND & t[o.way].line = o.line "fill into a way it does not own";
    o.dec := D_FILL;
    return;
  case K_CORR, K_INJ:
    if t[o.way].st = T_PEND & CORR_DROP = 1 then o.dec := D_DROP; else o.dec := D_CORR; endif;
    return;
  else
  endswitch;

  if claim then
    if S[3].line = o.line then
      o.dec := D_RETRY;
      return;
    endif;
  endif;
  o.relied := claim & CLAIM_RETRY = 1;

  hit := false; hw := 0;
  for w: Way do
    if t[w].st != T_INV then
      if t[w].line = o.line then hit := true; hw := w; endif;
    endif;
  endfor;
  if hit then
    o.way := hw;
    if t[hw].st = T_VALID then o.dec := D_HIT; else o.dec := D_PHIT; endif;
    return;
  endif;

  inv := false; v := pl;
  for w: Way do
    if t[w].st = T_INV & !inv then inv := true; v := w; endif;
  endfor;
  o.way := v;
  if t[v].st = T_PEND then
    o.dec := D_VICPEND;
    return;
  endif;
  o.needwb := t[v].st = T_VALID & t[v].dirty;
  o.vvalid := t[v].st = T_VALID;
  if t[v].st = T_VALID then o.vline := t[v].line; endif;
  if o.kind = K_WR & o.full then o.dec := D_FULLW; else o.dec := D_MISS; endif;
end;

-- B3 ALLOCATION, FORWARDING QUERY AND MSHR RELEASE
procedure Allocate(var o: Op);
var ok: boolean; found: boolean; fm: Midx;
begin
  -- The claimant ahead is in B4 now, with its answer registered.
  if o.relied then
    if S[4].ans != A_GRANT then
      o.ans := A_RETRY;
      return;
    endif;
  endif;

  switch o.dec
  case D_HIT:
    o.ans := A_GRANT;
  case D_PHIT:
    if HasMshrOfLine(o.line) then
      o.ans := A_PARK;
      o.m := MshrOfLine(o.line);
      o.g := M[o.m].gen;
    else
      o.ans := A_RETRY;
    endif;
  case D_VICPEND:
    if HasMshrOfWay(o.way) then
      o.ans := A_PARK;
      o.m := MshrOfWay(o.way);
      o.g := M[o.m].gen;
    else
      o.ans := A_RETRY;
    endif;
  case D_MISS, D_FULLW:
    ok := !(o.needwb & WB.st != WB_FREE);
    found := false; fm := 0;
    if o.dec = D_MISS then
      for m: Midx do
        if M[m].st = M_FREE & !found then found := true; fm := m; endif;
      endfor;
      ok := ok & found;
    endif;
    if ok then
      o.ans := A_GRANT;
      if o.dec = D_MISS then
        assert !HasMshrOfLine(o.line) "second MSHR for a line";
        M[fm].st := M_ANS;
        M[fm].gen := 1 - M[fm].gen;
        M[fm].line := o.line;
        M[fm].way := o.way;
        M[fm].pport := o.port;
        M[fm].pwrite := o.kind = K_WR;
        -- The registered request is the forwarding query, matched beside the allocation.
        M[fm].fwd := false;
        if WbHas(o.line) then
          assert !WB.pin "writeback entry named by two misses";
          assert WB.st != WB_DONE "forwarding answer from a finished entry";
          M[fm].fwd := true;
          WB.pin := true;
          WB.pm := fm;
        endif;
        o.m := fm;
        o.g := M[fm].gen;
      endif;
      if o.needwb then
        WB.st := WB_OPEN;
        WB.line := o.vline;
        WB.pin := false;
      endif;
    else
      o.ans := A_RETRY;
    endif;
  case D_FILL:
    -- The fill buffer was read at its fixed distance and the MSHR is free from this cycle.
    assert M[o.m].st = M_ISSUED & M[o.m].gen = o.g "fill of an MSHR that did not issue it";
    o.fdata := FB[o.m];
    undefine M[o.m].line;
    undefine M[o.m].way;
    undefine M[o.m].pport;
    undefine M[o.m].pwrite;
    undefine M[o.m].fwd;
    M[o.m].st := M_FREE;
    undefine FB[o.m];
  else
  endswitch;
end;

-- B3 DATA ARRAY
procedure ArrayB3(var o: Op);
begin
  switch o.dec
  case D_HIT:
    if o.ans = A_GRANT & o.kind = K_RD then
      o.rdata := Arr[o.way];
      CheckRead(o.line, o.rdata);
    endif;
  case D_MISS, D_FULLW:
    if o.ans = A_GRANT & o.needwb then o.vdata := Arr[o.way]; endif;
  case D_FILL:
    CheckRead(o.line, o.fdata);
    if o.pwrite then
      o.rdata := Arr[o.way];
    else
      ArrLine(o.way, o.fdata);
    endif;
  case D_CORR:
    o.rdata := Arr[o.way];
    o.touched := false;
  else
  endswitch;
end;

-- B4 TAG AND PLRU WRITE, ALLOCATION ANSWER
procedure WriteB4(o: Op);
var t: Tags; pl: Way;
begin
  t := TagRam;
  pl := Plru;
  Leave(o, t, pl, true);
  TagRam := t;
  Plru := pl;

  -- The answer gates the AR in the cycle after the grant.
  if o.dec = D_MISS & o.ans = A_GRANT then
    assert M[o.m].st = M_ANS "allocation answer without its MSHR";
    if M[o.m].fwd then
      M[o.m].st := M_FWD;
    else
      assert !WbHas(o.line) "DRAM read of a line whose write is in the buffer";
      M[o.m].st := M_AR;
    endif;
    undefine M[o.m].fwd;
  endif;
end;

-- B5 SECOND DATA SLOT AND RESULT
procedure FinishB5(o: Op);
var p: Port; d: Data;
begin
  switch o.kind
  case K_FILL:
    if o.pwrite then
      d := o.fdata;
      d[0] := o.rdata[0];
      ArrLine(o.way, d);
      Ghost[o.line] := d;
    endif;
    p := o.pport;
    assert Pt[p].st = P_MISSED "fill without its primary";
    undefine Pt[p];
    Pt[p].st := P_IDLE;
    for q: Port do
      if Pt[q].st = P_PARKED then
        if Pt[q].m = o.m then
          assert Pt[q].g = o.g "wake of another use of the MSHR";
          Pt[q].st := P_WANT;
          undefine Pt[q].m;
          undefine Pt[q].g;
        endif;
      endif;
    endfor;
    return;
  case K_CORR, K_INJ:
    if o.dec = D_CORR then
      assert !o.touched "correction or injection wrote a row that changed after its read";
      ArrWord(o.way, o.word, o.rdata[o.word]);
    elsif o.kind = K_INJ then
      IQ.valid := true;
      IQ.inj := true;
      IQ.way := o.way;
      IQ.word := o.word;
    endif;
    return;
  else
  endswitch;

  p := o.port;
  assert Pt[p].st = P_PIPE "result for a port with nothing in flight";
  if o.dec != D_RETRY then
    if o.ans = A_GRANT then
      if o.dec = D_HIT & o.kind = K_WR then
        ArrWord(o.way, 0, 1);
        if o.full then ArrWord(o.way, 1, 1); endif;
        Ghost[o.line] := Arr[o.way];
      endif;
      if o.dec = D_FULLW then
        for x: Word do ArrWord(o.way, x, 1); endfor;
        Ghost[o.line] := Arr[o.way];
      endif;
      if o.dec = D_MISS & o.kind = K_WR then
        ArrWord(o.way, 0, 1);
      endif;
      if (o.dec = D_MISS | o.dec = D_FULLW) & o.needwb then
        assert WB.st = WB_OPEN & WB.line = o.vline "victim without its writeback entry";
        WB.st := WB_DATA;
        WB.data := o.vdata;
      endif;
    endif;
  endif;

  if o.dec = D_RETRY then
    Pt[p].st := P_WANT;
  elsif o.ans = A_RETRY then
    Pt[p].st := P_WANT;
  elsif (o.dec = D_PHIT | o.dec = D_VICPEND) & o.ans = A_PARK then
    Pt[p].st := P_PARKED;
    Pt[p].m := o.m;
    Pt[p].g := o.g;
    if o.dec = D_PHIT then Pt[p].replay := true; endif;
  elsif o.dec = D_MISS then
    Pt[p].st := P_MISSED;
  else
    undefine Pt[p];
    Pt[p].st := P_IDLE;
  endif;
end;

-- CLOCK
-- Ops to a held set wait at B0, fills do not.
function SetHeld(): boolean;
begin
  return exists k: 0..5 do Holds(S[k]) endexists;
end;

-- The slot whose B3 meets the second data slot of the op granted two cycles ago stays empty.
function Reserved(): boolean;
begin
  return Second(S[1]);
end;

function Work(): boolean;
begin
  return (exists k: Stage do S[k].valid endexists) |
         (exists p: Port do Pt[p].st = P_WANT endexists) |
         (exists m: Midx do M[m].st = M_READY endexists) | IQ.valid;
end;

-- One cycle of B1 to B5; the caller fills B0.
procedure Advance();
begin
  if S[1].valid then S[1].plru := Plru; endif;
  assert !(Second(S[5]) & S[3].valid) "data array used by B3 and B5 in one cycle";

  if S[5].valid then FinishB5(S[5]); endif;
  if S[4].valid then WriteB4(S[4]); endif;
  if S[3].valid then
    Allocate(S[3]);
    ArrayB3(S[3]);
  endif;
  if S[2].valid then Decide(S[2]); endif;

  -- Announced from registers: the op granted last cycle decides whether the next B3 is free.
  AnnR := !Second(S[0]);

  for k := NSTG-1 to 1 by -1 do
    S[k] := S[k-1];
  endfor;
  undefine S[0];
  S[0].valid := false;

  -- drop what later stages do not read
  if S[3].valid then
    undefine S[3].snap;
    undefine S[3].plru;
  endif;
  if S[5].valid then undefine S[5].relied; endif;
  if S[4].valid then
    if S[4].kind != K_FILL & S[4].dec != D_CORR then undefine S[4].rdata; endif;
    if S[4].kind = K_FILL & !S[4].pwrite then undefine S[4].rdata; endif;
    if !(Claims(S[4]) & S[4].ans = A_GRANT & S[4].needwb) then undefine S[4].vdata; endif;
  endif;
  if S[6].valid then
    undefine S[6].port;
    undefine S[6].full;
    undefine S[6].m;
    undefine S[6].g;
    undefine S[6].word;
    undefine S[6].needwb;
    undefine S[6].vvalid;
    undefine S[6].vline;
    undefine S[6].vdata;
    undefine S[6].fdata;
    undefine S[6].pport;
    undefine S[6].rdata;
    undefine S[6].touched;
    undefine S[6].relied;
    if S[6].dec != D_HIT & S[6].dec != D_PHIT & S[6].dec != D_MISS & S[6].dec != D_FULLW then
      undefine S[6].ans;
      undefine S[6].replay;
    endif;
    if S[6].dec = D_RETRY | S[6].dec = D_VICPEND | S[6].dec = D_CORR | S[6].dec = D_DROP then
      undefine S[6].way;
      undefine S[6].line;
      undefine S[6].kind;
      undefine S[6].pwrite;
    endif;
  endif;
end;

-- The B0 tag read of the op granted last cycle sees this cycle's RAM, before the B4 write.
procedure Snap(t: Tags);
begin
  if S[1].valid then S[1].snap := t; endif;
end;

rule "clock, nothing granted"
  Work()
==>
var t: Tags;
begin
  t := TagRam;
  Advance();
  Snap(t);
end;

ruleset p: Port do
  rule "clock, port granted"
    Pt[p].st = P_WANT & !SetHeld() & !Reserved()
  ==>
  var t: Tags;
  begin
    t := TagRam;
    Advance();
    S[0].valid := true;
    if Pt[p].isw then S[0].kind := K_WR; else S[0].kind := K_RD; endif;
    S[0].port := p;
    S[0].line := Pt[p].line;
    S[0].full := Pt[p].full;
    S[0].replay := Pt[p].replay;
    S[0].pwrite := false;
    Pt[p].st := P_PIPE;
    Snap(t);
  end;
endruleset;

rule "clock, error unit op granted"
  IQ.valid & !SetHeld() & !Reserved()
==>
var t: Tags;
begin
  t := TagRam;
  Advance();
  S[0].valid := true;
  if IQ.inj then S[0].kind := K_INJ; else S[0].kind := K_CORR; endif;
  S[0].way := IQ.way;
  S[0].word := IQ.word;
  S[0].replay := true;
  S[0].pwrite := false;
  undefine IQ;
  IQ.valid := false;
  Snap(t);
end;

-- The fill unit issues only into an announced slot, and the arbiter takes it without condition.
ruleset m: Midx do
  rule "clock, fill issued"
    AnnR & M[m].st = M_READY
  ==>
  var t: Tags;
  begin
    assert !Reserved() "fill announced into a reserved slot";
    t := TagRam;
    Advance();
    S[0].valid := true;
    S[0].kind := K_FILL;
    S[0].line := M[m].line;
    S[0].way := M[m].way;
    S[0].m := m;
    S[0].g := M[m].gen;
    S[0].pwrite := M[m].pwrite;
    S[0].pport := M[m].pport;
    S[0].replay := true;
    M[m].st := M_ISSUED;
    Snap(t);
  end;
endruleset;

-- PORTS AND ERROR UNIT
-- Writes store 1. Lines start at 0 in DRAM and at 1 when dirty, so a lost or stale value shows.
ruleset p: Port; isw: boolean; l: Line; full: boolean do
  rule "accept"
    Budget > 0 & Pt[p].st = P_IDLE & (isw | !full)
  ==>
  begin
    Pt[p].st := P_WANT;
    Pt[p].isw := isw;
    Pt[p].line := l;
    Pt[p].full := isw & full;
    Pt[p].replay := false;
    Budget := Budget - 1;
  end;
endruleset;

ruleset w: Way; x: Word; inj: boolean do
  rule "error unit queues an op"
    IBudget > 0 & Budget > 0 & !IQ.valid
  ==>
  begin
    IQ.valid := true;
    IQ.inj := inj;
    IQ.way := w;
    IQ.word := x;
    IBudget := IBudget - 1;
    Budget := Budget - 1;
  end;
endruleset;

-- MSHR UNIT, WRITEBACK BUFFER AND DRAM
ruleset m: Midx do
  rule "dram returns the line"
    M[m].st = M_AR
  ==>
  begin
    FB[m] := Mem[M[m].line];
    M[m].st := M_READY;
  end;

  rule "forward reads the line"
    M[m].st = M_FWD & (WB.st = WB_DATA | WB.st = WB_FLIGHT | WB.st = WB_DONE) &
    (FWD_PIN = 0 | (WB.pin & WB.pm = m))
  ==>
  begin
    assert WB.line = M[m].line "forward read another line";
    FB[m] := WB.data;
    WB.pin := false;
    undefine WB.pm;
    if WB.st = WB_DONE then FreeWb(); endif;
    M[m].st := M_READY;
  end;

  rule "other set takes an MSHR"
    M[m].st = M_FREE & Other > 0
  ==>
  begin
    M[m].st := M_OTHER;
    M[m].gen := 1 - M[m].gen;
    Other := Other - 1;
  end;

  rule "other set frees an MSHR"
    M[m].st = M_OTHER
  ==>
  begin
    M[m].st := M_FREE;
  end;
endruleset;

rule "write issued"
  WB.st = WB_DATA
==>
begin
  Mem[WB.line] := WB.data;
  WB.st := WB_FLIGHT;
end;

rule "write done"
  WB.st = WB_FLIGHT
==>
begin
  if WB.pin & FWD_PIN = 1 then
    WB.st := WB_DONE;
  else
    FreeWb();
  endif;
end;

rule "other set takes the writeback entry"
  WB.st = WB_FREE & Other > 0
==>
begin
  WB.st := WB_OTHER;
  Other := Other - 1;
end;

rule "other set frees the writeback entry"
  WB.st = WB_OTHER
==>
begin
  FreeWb();
end;

rule "idle"
  Budget = 0 & (forall p: Port do Pt[p].st = P_IDLE endforall) & !Work()
==>
begin
end;

-- START
-- Any legal set contents. A dirty line holds 1 and DRAM 0, so stale data shows.
ruleset v0: boolean; a0: Line; d0: boolean; v1: boolean; a1: Line; d1: boolean; pl: Way do
startstate
begin
  undefine S;
  for k: Stage do S[k].valid := false; endfor;
  for l: Line do
    for x: Word do Mem[l][x] := 0; Ghost[l][x] := 0; endfor;
  endfor;
  for w: Way do
    undefine TagRam[w];
    TagRam[w].st := T_INV;
    for x: Word do Arr[w][x] := 0; endfor;
  endfor;
  if v0 & !(v1 & a0 = a1) then
    TagRam[0].st := T_VALID;
    TagRam[0].line := a0;
    TagRam[0].dirty := d0;
    if d0 then
      for x: Word do Arr[0][x] := 1; Ghost[a0][x] := 1; endfor;
    endif;
  endif;
  if v1 then
    TagRam[1].st := T_VALID;
    TagRam[1].line := a1;
    TagRam[1].dirty := d1;
    if d1 then
      for x: Word do Arr[1][x] := 1; Ghost[a1][x] := 1; endfor;
    endif;
  endif;
  Plru := pl;
  undefine M;
  for m: Midx do M[m].st := M_FREE; M[m].gen := 0; endfor;
  undefine FB;
  FreeWb();
  undefine Pt;
  for p: Port do Pt[p].st := P_IDLE; endfor;
  undefine IQ;
  IQ.valid := false;
  AnnR := true;
  Budget := REQS;
  IBudget := INTERNAL;
  Other := OTHERS;
end;
endruleset;

-- PROPERTIES
invariant "one copy per set"
  forall a: Way do forall b: Way do
    (a != b & TagRam[a].st != T_INV & TagRam[b].st != T_INV) -> TagRam[a].line != TagRam[b].line
  endforall endforall;

invariant "one MSHR per line"
  forall a: Midx do forall b: Midx do
    (a != b & M[a].st != M_FREE & M[b].st != M_FREE & M[a].st != M_OTHER & M[b].st != M_OTHER) ->
      M[a].line != M[b].line
  endforall endforall;

invariant "a busy MSHR owns one way"
  forall a: Midx do forall b: Midx do
    (a != b & M[a].st != M_FREE & M[b].st != M_FREE & M[a].st != M_OTHER & M[b].st != M_OTHER) ->
      M[a].way != M[b].way
  endforall endforall;

invariant "a named entry holds its miss's line"
  WB.pin -> (WB.st != WB_FREE & WB.st != WB_OTHER &
             (M[WB.pm].st = M_ANS | M[WB.pm].st = M_FWD) & M[WB.pm].line = WB.line);

-- Checked once the pipeline is empty, as fills and full-line writes set the tag before the data.
invariant "a valid way holds its line's last value"
  (forall k: Stage do !S[k].valid endforall) ->
  forall w: Way do
    TagRam[w].st = T_VALID -> forall x: Word do Arr[w][x] = Ghost[TagRam[w].line][x] endforall
  endforall;

invariant "no dirty byte lost"
  (forall k: Stage do !S[k].valid endforall) ->
  forall l: Line do
    (forall w: Way do TagRam[w].st = T_INV | TagRam[w].line != l endforall) ->
      ((WB.st = WB_DATA & WB.line = l) ->
         forall x: Word do WB.data[x] = Ghost[l][x] endforall) &
      (!(WB.st = WB_DATA & WB.line = l) ->
         forall x: Word do Mem[l][x] = Ghost[l][x] endforall)
  endforall;

-- Each collision the rules above are for must be reached, or the run fails.
cover "fill issued into a held set"
  S[0].valid & S[0].kind = K_FILL & exists k: 1..5 do Holds(S[k]) endexists;

cover "correction dropped for a pending row"
  S[3].valid & S[3].dec = D_DROP & S[3].kind = K_CORR;

cover "injection dropped for a pending row"
  S[3].valid & S[3].dec = D_DROP & S[3].kind = K_INJ;

cover "RETRY for the refused claim of the miss ahead"
  S[4].valid & S[4].relied & S[4].ans = A_RETRY;

cover "forwarding answer names an entry whose line is still to come"
  WB.pin & WB.st = WB_OPEN;

cover "forward from an entry whose write is in flight"
  WB.pin & WB.st = WB_FLIGHT;

cover "named entry's write done before the forward"
  WB.st = WB_DONE;

cover "MSHR taken again while its fill is past B3"
  exists k: 4..5 do S[k].valid & S[k].kind = K_FILL & M[S[k].m].st != M_FREE endexists;
