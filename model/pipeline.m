-- Bank pipeline B0 to B5 of one set, cycle by cycle, with its tag, PLRU, MSHR and writeback tables.

-- SIZES
const
  NPORT : 2;
  NLINE : 3;
  NWAY  : 2;
  NMSHR : 2;
  NWORD : 2;
  REQS  : 2;    -- line requests all ports make in a run
  OTHERS : 2;   -- MSHRs and writeback entries other sets take in a run
  LAST  : 6;    -- oldest stage that forwards tags into B2 (B6: wrote tags during this op's B0 read)
  NSTG  : 7;    -- B0 to B5, and B6 for the op that left B5 last cycle

type
  Port  : 0..NPORT-1;
  Line  : 0..NLINE-1;
  Way   : 0..NWAY-1;
  Midx  : 0..NMSHR-1;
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

  OpKind : enum {K_RD, K_WR, K_FILL};
  Dec : enum {D_HIT, D_PHIT, D_MISS, D_FULLW, D_VICPEND, D_RETRY, D_FILL};
  Ans : enum {A_GRANT, A_PARK, A_RETRY};
  Op : record
    valid  : boolean;
    kind   : OpKind;
    port   : Port;
    line   : Line;
    full   : boolean;
    v      : Val;        -- written to word 0, and to word 1 when full
    replay : boolean;
    m      : Midx;       -- fill: its MSHR; park: MSHR waited on
    snap   : Tags;       -- tag read issued in B0
    plru   : Way;        -- PLRU read in B1
    dec    : Dec;
    way    : Way;
    needwb : boolean;
    vvalid : boolean;    -- victim way held a valid line
    vline  : Line;
    vdata  : Data;
    fdata  : Data;       -- line carried by a fill
    pport  : Port;       -- fill: its primary
    ans    : Ans;
    rdata  : Data;       -- array read at B3
    pwrite : boolean;    -- fill of a write primary
  end;

  PortSt : enum {P_IDLE, P_WANT, P_PIPE, P_PARKED, P_MISSED};
  PortRec : record
    st     : PortSt;
    isw    : boolean;
    line   : Line;
    full   : boolean;
    v      : Val;
    replay : boolean;
    m      : Midx;
  end;

  MshrSt : enum {M_FREE, M_WAIT, M_READY, M_FILLING, M_OTHER};
  MshrRec : record
    st     : MshrSt;
    line   : Line;
    way    : Way;
    pport  : Port;
    pwrite : boolean;
    data   : Data;
  end;

  WbSt : enum {WB_FREE, WB_OPEN, WB_DATA, WB_OTHER};
  WbRec : record
    st   : WbSt;
    line : Line;
    data : Data;
  end;

var
  S      : array [Stage] of Op;
  TagRam : Tags;
  Plru   : Way;
  Arr    : array [Way] of Data;
  M      : array [Midx] of MshrRec;
  WB     : WbRec;
  Pt     : array [Port] of PortRec;
  Mem    : array [Line] of Data;
  Ghost  : array [Line] of Data;
  Budget : 0..REQS;
  Other  : 0..OTHERS;

-- HELPERS
function OtherWay(w: Way): Way;
begin
  if w = 0 then return 1; else return 0; endif;
end;

function IsWrite(o: Op): boolean;
begin
  return o.kind = K_WR | (o.kind = K_FILL & o.pwrite);
end;

function Holds(o: Op): boolean;
begin
  return o.valid & IsWrite(o);
end;

procedure CheckRead(l: Line; d: Data);
begin
  for w: Word do
    assert d[w] = Ghost[l][w] "read returned stale data";
  endfor;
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
    if o.kind = K_WR then t[o.way].dirty := true; endif;
    if !o.replay then pl := OtherWay(o.way); endif;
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
    if M[m].st != M_FREE & M[m].st != M_OTHER & M[m].line = l then r := m; endif;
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
    if M[m].st != M_FREE & M[m].st != M_OTHER & M[m].way = w then r := m; endif;
  endfor;
  return r;
end;

function HasMshrOfWay(w: Way): boolean;
begin
  return exists m: Midx do M[m].st != M_FREE & M[m].st != M_OTHER & M[m].way = w endexists;
end;

-- B2 decision with tag and PLRU forwarding
procedure Decide(var o: Op);
var t: Tags; pl: Way; hit: boolean; hw: Way; inv: boolean; v: Way; retry: boolean;
begin
  t := o.snap;
  pl := o.plru;
  for k := LAST to 3 by -1 do
    Leave(S[k], t, pl, k >= 4);
  endfor;

  retry := false;
  if S[3].valid & (S[3].dec = D_MISS | S[3].dec = D_FULLW) then
    if S[3].line = o.line then retry := true; endif;
    if S[3].vvalid & S[3].vline = o.line then retry := true; endif;
  endif;

  if o.kind = K_FILL then
    o.dec := D_FILL;
    return;
  endif;
  if retry then
    o.dec := D_RETRY;
    return;
  endif;

  hit := false; hw := 0;
  for w: Way do
    if t[w].st != T_INV & t[w].line = o.line then hit := true; hw := w; endif;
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

-- B3 allocation in the MSHR unit and writeback buffer
procedure Allocate(var o: Op);
var ok: boolean; fm: Midx;
begin
  switch o.dec
  case D_PHIT:
    if HasMshrOfLine(o.line) then o.ans := A_PARK; o.m := MshrOfLine(o.line);
    else o.ans := A_RETRY; endif;
  case D_VICPEND:
    if HasMshrOfWay(o.way) then o.ans := A_PARK; o.m := MshrOfWay(o.way);
    else o.ans := A_RETRY; endif;
  case D_MISS, D_FULLW:
    ok := !(o.needwb & WB.st != WB_FREE);
    fm := 0;
    if o.dec = D_MISS then
      ok := ok & exists m: Midx do M[m].st = M_FREE endexists;
      for m: Midx do
        if M[m].st = M_FREE then fm := m; endif;
      endfor;
    endif;
    if ok then
      o.ans := A_GRANT;
      if o.needwb then
        WB.st := WB_OPEN;
        WB.line := o.vline;
      endif;
      if o.dec = D_MISS then
        assert !HasMshrOfLine(o.line) "second MSHR for a line";
        M[fm].st := M_WAIT;
        M[fm].line := o.line;
        M[fm].way := o.way;
        M[fm].pport := o.port;
        M[fm].pwrite := o.kind = K_WR;
        o.m := fm;
      endif;
    else
      o.ans := A_RETRY;
    endif;
  case D_FILL:
    assert M[o.m].st = M_FILLING "fill of an MSHR that is not filling";
    undefine M[o.m];
    M[o.m].st := M_FREE;
  else
  endswitch;
end;

-- B3 data array access
procedure ArrayB3(var o: Op);
begin
  switch o.dec
  case D_HIT:
    o.rdata := Arr[o.way];
    if o.kind = K_RD then CheckRead(o.line, o.rdata); endif;
  case D_MISS, D_FULLW:
    if o.needwb then o.vdata := Arr[o.way]; endif;
  case D_FILL:
    if o.pwrite then
      o.rdata := Arr[o.way];
    else
      Arr[o.way] := o.fdata;
      o.rdata := o.fdata;
      CheckRead(o.line, o.rdata);
    endif;
  else
  endswitch;
end;

-- B4 tag and PLRU write
procedure WriteB4(o: Op);
var t: Tags; pl: Way;
begin
  t := TagRam;
  pl := Plru;
  Leave(o, t, pl, true);
  TagRam := t;
  Plru := pl;
end;

-- B5 second data slot and result
procedure FinishB5(o: Op);
var p: Port; d: Data;
begin
  if o.kind = K_FILL then
    if o.pwrite then
      d := o.rdata;
      d[0] := o.rdata[0];
      for w: Word do
        if w != 0 then d[w] := o.fdata[w]; endif;
      endfor;
      Arr[o.way] := d;
      Ghost[o.line] := d;
    endif;
    p := o.pport;
    assert Pt[p].st = P_MISSED "fill without its primary";
    undefine Pt[p];
    Pt[p].st := P_IDLE;
    for q: Port do
      if Pt[q].st = P_PARKED then
        if Pt[q].m = o.m then Pt[q].st := P_WANT; endif;
      endif;
    endfor;
    return;
  endif;

  p := o.port;
  assert Pt[p].st = P_PIPE "result for a port with nothing in flight";
  if o.dec = D_HIT & o.kind = K_WR then
    Arr[o.way][0] := o.v;
    if o.full then Arr[o.way][1] := o.v; endif;
    Ghost[o.line] := Arr[o.way];
  endif;
  if o.dec = D_FULLW & o.ans = A_GRANT then
    for w: Word do Arr[o.way][w] := o.v; endfor;
    Ghost[o.line] := Arr[o.way];
  endif;
  if o.dec = D_MISS & o.ans = A_GRANT & o.kind = K_WR then
    Arr[o.way][0] := o.v;
  endif;
  if (o.dec = D_MISS | o.dec = D_FULLW) & o.ans = A_GRANT & o.needwb then
    assert WB.st = WB_OPEN & WB.line = o.vline "victim without its writeback entry";
    WB.st := WB_DATA;
    WB.data := o.vdata;
  endif;

  if o.dec = D_RETRY | ((o.dec = D_MISS | o.dec = D_FULLW | o.dec = D_PHIT | o.dec = D_VICPEND) &
                        o.ans = A_RETRY) then
    Pt[p].st := P_WANT;
  elsif (o.dec = D_PHIT | o.dec = D_VICPEND) & o.ans = A_PARK then
    Pt[p].st := P_PARKED;
    Pt[p].m := o.m;
    if o.dec = D_PHIT then Pt[p].replay := true; endif;
  elsif o.dec = D_MISS then
    Pt[p].st := P_MISSED;
  else
    undefine Pt[p];
    Pt[p].st := P_IDLE;
  endif;
end;

function SetHeld(): boolean;
begin
  return exists k: 0..5 do Holds(S[k]) endexists;
end;

function FillReady(): boolean;
begin
  return exists m: Midx do M[m].st = M_READY endexists;
end;

-- One clock. g = 0 grants nothing, g = 1 + p grants port p. A ready fill goes first.
procedure Clock(g: 0..NPORT);
var n: Op; fm: Midx; hasfill: boolean; p: Port; held: boolean;
begin
  held := SetHeld();
  if S[1].valid then S[1].plru := Plru; endif;
  assert !(S[5].valid & IsWrite(S[5]) & S[3].valid) "data array used by B3 and B5 in one cycle";

  -- B5, B4 and B3 work on this cycle's state
  if S[5].valid then FinishB5(S[5]); endif;
  if S[4].valid then WriteB4(S[4]); endif;
  if S[3].valid then
    Allocate(S[3]);
    ArrayB3(S[3]);
  endif;
  if S[2].valid then Decide(S[2]); endif;

  -- advance, dropping what later stages do not use
  for k := NSTG-1 to 1 by -1 do
    S[k] := S[k-1];
  endfor;
  if S[3].valid then
    undefine S[3].snap;
    undefine S[3].plru;
  endif;
  if S[4].valid then
    if S[4].kind != K_FILL | !S[4].pwrite then undefine S[4].rdata; endif;
    if !S[4].needwb then undefine S[4].vdata; endif;
  endif;
  if S[6].valid then
    undefine S[6].port;
    undefine S[6].full;
    undefine S[6].v;
    undefine S[6].m;
    undefine S[6].needwb;
    undefine S[6].vvalid;
    undefine S[6].vline;
    undefine S[6].vdata;
    undefine S[6].fdata;
    undefine S[6].pport;
    undefine S[6].rdata;
  endif;
  undefine S[0];
  S[0].valid := false;

  -- arbitration
  undefine n;
  n.valid := false;
  hasfill := false; fm := 0;
  for m: Midx do
    if M[m].st = M_READY then hasfill := true; fm := m; endif;
  endfor;
  if !held then
    if hasfill then
      n.valid := true;
      n.kind := K_FILL;
      n.line := M[fm].line;
      n.way := M[fm].way;
      n.m := fm;
      n.pwrite := M[fm].pwrite;
      n.pport := M[fm].pport;
      n.fdata := M[fm].data;
      n.replay := true;
      n.needwb := false;
      n.vvalid := false;
      M[fm].st := M_FILLING;
    elsif g > 0 then
      p := g - 1;
      if Pt[p].st = P_WANT then
        n.valid := true;
        if Pt[p].isw then n.kind := K_WR; else n.kind := K_RD; endif;
        n.port := p;
        n.line := Pt[p].line;
        n.full := Pt[p].full;
        n.v := Pt[p].v;
        n.replay := Pt[p].replay;
        n.pwrite := false;
        n.needwb := false;
        n.vvalid := false;
        Pt[p].st := P_PIPE;
      endif;
    endif;
  endif;
  S[0] := n;
  -- B0 tag read of the op granted last cycle sees this cycle's RAM before the B4 write
end;

-- RULES
-- The clock runs while there is work, so a request that can never finish leaves no rule enabled.
function Busy(): boolean;
begin
  return (exists k: Stage do S[k].valid endexists) |
         (exists p: Port do Pt[p].st = P_WANT endexists) | FillReady();
end;

ruleset g: 0..NPORT do
  rule "clock"
    Busy()
  ==>
  var t: Tags;
  begin
    t := TagRam;
    Clock(g);
    if S[1].valid then S[1].snap := t; endif;
  end;
endruleset;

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
    Pt[p].v := 1;
    Pt[p].replay := false;
    Budget := Budget - 1;
  end;
endruleset;

ruleset m: Midx do
  rule "dram responds"
    M[m].st = M_WAIT & !(WB.st = WB_OPEN & WB.line = M[m].line)
  ==>
  begin
    if WB.st = WB_DATA & WB.line = M[m].line then
      M[m].data := WB.data;
    else
      M[m].data := Mem[M[m].line];
    endif;
    M[m].st := M_READY;
  end;
endruleset;

rule "writeback drains"
  WB.st = WB_DATA
==>
begin
  Mem[WB.line] := WB.data;
  undefine WB;
  WB.st := WB_FREE;
end;

-- Other sets of the bank take and return MSHRs and writeback entries.
ruleset m: Midx do
  rule "other set takes an MSHR"
    M[m].st = M_FREE & Other > 0
  ==>
  begin
    M[m].st := M_OTHER;
    Other := Other - 1;
  end;

  rule "other set frees an MSHR"
    M[m].st = M_OTHER
  ==>
  begin
    M[m].st := M_FREE;
  end;
endruleset;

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
  WB.st := WB_FREE;
end;

-- Start from any legal set contents. A dirty line holds 1 and DRAM 0, so stale data shows.
ruleset a0: 0..NLINE; d0: boolean; a1: 0..NLINE; d1: boolean; pl: Way do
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
  if a0 < NLINE & (a0 != a1) then
    TagRam[0].st := T_VALID;
    TagRam[0].line := a0;
    TagRam[0].dirty := d0;
    if d0 then
      for x: Word do Arr[0][x] := 1; Ghost[a0][x] := 1; endfor;
    endif;
  endif;
  if a1 < NLINE then
    TagRam[1].st := T_VALID;
    TagRam[1].line := a1;
    TagRam[1].dirty := d1;
    if d1 then
      for x: Word do Arr[1][x] := 1; Ghost[a1][x] := 1; endfor;
    endif;
  endif;
  Plru := pl;
  undefine M;
  for m: Midx do M[m].st := M_FREE; endfor;
  undefine WB;
  WB.st := WB_FREE;
  undefine Pt;
  for p: Port do Pt[p].st := P_IDLE; endfor;
  Budget := REQS;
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

rule "idle"
  Budget = 0 & (forall p: Port do Pt[p].st = P_IDLE endforall) & !Busy()
==>
begin
end;
