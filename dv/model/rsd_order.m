const
  NUM_PC      : 2;
  NUM_COL     : 2;   -- columns per chunk
  NUM_HALF    : 2;   -- byte halves per column
  NUM_ID      : 2;
  RQ_DEPTH    : 2;
  RQ_RESERVED : 1;   -- top entries of the read queue
  WQ_DEPTH    : 2;
  MAX_REQ     : 4;
  MAX_WRITE   : 4;
  NUM_GLOBAL  : NUM_PC * RQ_DEPTH;

type
  Pc     : 0..NUM_PC-1;
  Col    : 0..NUM_COL-1;
  Half   : 0..NUM_HALF-1;
  Id     : 0..NUM_ID-1;
  REnt   : 0..RQ_DEPTH-1;
  WEnt   : 0..WQ_DEPTH-1;
  WPtr   : 0..WQ_DEPTH;        -- WQ_DEPTH means none
  GPtr   : 0..NUM_GLOBAL;      -- NUM_GLOBAL means none
  Ver    : 0..MAX_WRITE;
  Seq    : 0..MAX_REQ;
  Count  : 0..RQ_DEPTH * NUM_COL;   -- copies owed by one write

  Line   : array [Col] of array [Half] of Ver;
  Strobe : array [Col] of array [Half] of boolean;
  Mask   : array [Col] of boolean;

  RKind  : enum { R_FREE, R_READ, R_RMW };
  RCol   : enum { RC_NONE, RC_WAIT, RC_FWD, RC_READY, RC_DONE };
  WCol   : enum { WC_NONE, WC_FILL, WC_READY, WC_ISSUED };

  REntry : record
    kind   : RKind;
    id     : Id;
    seq    : Seq;
    owner  : WEnt;
    col    : array [Col] of RCol;
    src    : array [Col] of WPtr;
    data   : Line;
    expect : Line;              -- ghost, newest accepted write at acceptance
    head   : boolean;
    succ   : GPtr;
    link   : GPtr;              -- link message in flight to this predecessor
  end;

  WEntry : record
    valid  : boolean;
    col    : array [Col] of WCol;
    strobe : Strobe;
    data   : Line;
    war    : array [Col] of array [REnt] of boolean;
    waw    : array [Col] of array [WEnt] of boolean;
    older  : array [WEnt] of boolean;
    owed   : Count;
    closed : boolean;           -- no merge
    rmw    : boolean;           -- RMW read allocated
  end;

  Pcq : record
    rd  : array [REnt] of REntry;
    wr  : array [WEnt] of WEntry;
    mem : Line;                 -- DRAM
    ref : Line;                 -- ghost, newest accepted write
  end;

  ArReq : record
    valid : boolean;
    pc    : Pc;
    id    : Id;
    seq   : Seq;
    mask  : Mask;
  end;

  AwReq : record
    valid  : boolean;
    pc     : Pc;
    strobe : Strobe;
    ver    : Ver;
  end;

var
  q        : array [Pc] of Pcq;
  ar       : ArReq;
  aw       : AwReq;
  tail     : array [Id] of GPtr;
  ar_next  : array [Id] of Seq;
  r_next   : array [Id] of Seq;
  b_owed   : Seq;
  issued   : Seq;
  versions : Ver;

-- HELPERS

function Gidx(p : Pc; e : REnt) : GPtr;
begin
  return p * RQ_DEPTH + e;
end;

function GPc(g : GPtr) : Pc;
begin
  return g / RQ_DEPTH;
end;

function GEnt(g : GPtr) : REnt;
begin
  return g % RQ_DEPTH;
end;

function WPending(c : WCol) : boolean;
begin
  return c = WC_FILL | c = WC_READY;
end;

function RPending(c : RCol) : boolean;
begin
  return c = RC_WAIT | c = RC_FWD | c = RC_READY;
end;

function ColWhole(s : Strobe; c : Col) : boolean;
begin
  for h : Half do
    if !s[c][h] then return false; endif;
  endfor;
  return true;
end;

function ColAny(s : Strobe; c : Col) : boolean;
begin
  for h : Half do
    if s[c][h] then return true; endif;
  endfor;
  return false;
end;

function InRmw(p : Pc; w : WEnt) : boolean;
begin
  for c : Col do
    if q[p].wr[w].col[c] = WC_FILL then return true; endif;
  endfor;
  return false;
end;

function Youngest(p : Pc; cand : array [WEnt] of boolean) : WPtr;
var y : WPtr;
begin
  y := WQ_DEPTH;
  for x : WEnt do
    if cand[x] then
      if y = WQ_DEPTH then
        y := x;
      elsif q[p].wr[x].older[y] then
        y := x;
      endif;
    endif;
  endfor;
  return y;
end;

-- A read column either forwards from the youngest pending older write, waits
-- for its WR, or reads the DRAM at once.
procedure SetSource(p : Pc; e : REnt; c : Col; cand : array [WEnt] of boolean);
var y : WPtr;
begin
  y := Youngest(p, cand);
  q[p].rd[e].src[c] := y;
  if y = WQ_DEPTH then
    q[p].rd[e].col[c] := RC_READY;
  elsif q[p].wr[y].col[c] = WC_READY then
    q[p].rd[e].col[c] := RC_FWD;
    q[p].wr[y].owed := q[p].wr[y].owed + 1;
  else
    q[p].rd[e].col[c] := RC_WAIT;
  endif;
end;

function RmwCandidate(p : Pc; w : WEnt; x : WEnt; c : Col) : boolean;
begin
  return q[p].wr[w].waw[c][x];
end;

procedure ClearRead(p : Pc; e : REnt);
begin
  undefine q[p].rd[e];
  q[p].rd[e].kind := R_FREE;
end;

procedure ClearWrite(p : Pc; w : WEnt);
begin
  undefine q[p].wr[w];
  q[p].wr[w].valid := false;
  for x : WEnt do
    if q[p].wr[x].valid then q[p].wr[x].older[w] := false; endif;
  endfor;
end;

function WriteDone(p : Pc; w : WEnt) : boolean;
begin
  for c : Col do
    if WPending(q[p].wr[w].col[c]) then return false; endif;
  endfor;
  return q[p].wr[w].owed = 0;
end;

procedure TryFreeWrite(p : Pc; w : WEnt);
begin
  if WriteDone(p, w) then ClearWrite(p, w); endif;
end;

-- Column issue of a read (RD or copy) clears the WAR bits of later writes.
procedure ReadIssued(p : Pc; e : REnt; c : Col);
begin
  for x : WEnt do
    if q[p].wr[x].valid then q[p].wr[x].war[c][e] := false; endif;
  endfor;
end;

procedure WriteIssued(p : Pc; w : WEnt; c : Col);
begin
  for x : WEnt do
    if q[p].wr[x].valid then q[p].wr[x].waw[c][w] := false; endif;
  endfor;
  for e : REnt do
    if q[p].rd[e].kind != R_FREE then
      if q[p].rd[e].col[c] = RC_WAIT & q[p].rd[e].src[c] = w then
        q[p].rd[e].col[c] := RC_READY;
        q[p].rd[e].src[c] := WQ_DEPTH;
      endif;
    endif;
  endfor;
end;

function WriteBlocked(p : Pc; w : WEnt; c : Col) : boolean;
begin
  for e : REnt do
    if q[p].wr[w].war[c][e] then return true; endif;
  endfor;
  for x : WEnt do
    if q[p].wr[w].waw[c][x] then return true; endif;
  endfor;
  return false;
end;

function ReadComplete(p : Pc; e : REnt) : boolean;
begin
  for c : Col do
    if q[p].rd[e].col[c] != RC_NONE & q[p].rd[e].col[c] != RC_DONE then
      return false;
    endif;
  endfor;
  return true;
end;

function Quiet() : boolean;
begin
  if ar.valid | aw.valid | b_owed != 0 | issued != MAX_REQ then return false; endif;
  for p : Pc do
    for e : REnt do
      if q[p].rd[e].kind != R_FREE then return false; endif;
    endfor;
    for w : WEnt do
      if q[p].wr[w].valid then return false; endif;
    endfor;
  endfor;
  return true;
end;

function YoungestOpenWrite(p : Pc) : WPtr;
var cand : array [WEnt] of boolean;
begin
  for x : WEnt do cand[x] := q[p].wr[x].valid; endfor;
  return Youngest(p, cand);
end;

function CanMerge(p : Pc) : boolean;
var y : WPtr;
begin
  y := YoungestOpenWrite(p);
  if y = WQ_DEPTH then return false; endif;
  return !q[p].wr[y].closed & !InRmw(p, y);
end;

function FreeWrite(p : Pc) : WPtr;
begin
  for w : WEnt do
    if !q[p].wr[w].valid then return w; endif;
  endfor;
  return WQ_DEPTH;
end;

function FreeGeneralRead(p : Pc) : REnt;
begin
  for e : REnt do
    if e < RQ_DEPTH - RQ_RESERVED & q[p].rd[e].kind = R_FREE then return e; endif;
  endfor;
  return RQ_DEPTH - 1;
end;

function HasGeneralRead(p : Pc) : boolean;
begin
  for e : REnt do
    if e < RQ_DEPTH - RQ_RESERVED & q[p].rd[e].kind = R_FREE then return true; endif;
  endfor;
  return false;
end;

function HasAnyRead(p : Pc) : boolean;
begin
  for e : REnt do
    if q[p].rd[e].kind = R_FREE then return true; endif;
  endfor;
  return false;
end;

-- Reserved entries first, then the general pool.
function FreeRmwRead(p : Pc) : REnt;
var f : REnt;
begin
  f := 0;
  for e : REnt do
    if q[p].rd[e].kind = R_FREE then f := e; endif;
  endfor;
  return f;
end;

-- Fixed rule: grant RMW reads to the oldest partial write without one.
function RmwGrantOk(p : Pc; w : WEnt) : boolean;
begin
  for x : WEnt do
    if x != w & q[p].wr[x].valid & InRmw(p, x) & !q[p].wr[x].rmw & q[p].wr[w].older[x] then
      return false;
    endif;
  endfor;
  return true;
end;

-- Hazards of a new chunk against every valid entry.
procedure NewHazards(p : Pc; s : Strobe; skip : WPtr;
                     var war : array [Col] of array [REnt] of boolean;
                     var waw : array [Col] of array [WEnt] of boolean);
begin
  for c : Col do
    for e : REnt do
      war[c][e] := ColAny(s, c) & q[p].rd[e].kind != R_FREE & RPending(q[p].rd[e].col[c]);
    endfor;
    for x : WEnt do
      waw[c][x] := ColAny(s, c) & x != skip & q[p].wr[x].valid & WPending(q[p].wr[x].col[c]);
    endfor;
  endfor;
end;

-- Copies owed by a write, counted from the reads that wait for them.
function CopiesTo(p : Pc; w : WEnt) : Count;
var n : Count;
begin
  n := 0;
  for e : REnt do
    if q[p].rd[e].kind != R_FREE then
      for c : Col do
        if q[p].rd[e].col[c] = RC_FWD & q[p].rd[e].src[c] = w then n := n + 1; endif;
      endfor;
    endif;
  endfor;
  return n;
end;

-- INITIAL STATE

startstate
begin
  for p : Pc do
    for e : REnt do ClearRead(p, e); endfor;
    for w : WEnt do
      undefine q[p].wr[w];
      q[p].wr[w].valid := false;
    endfor;
    for c : Col do
      for h : Half do
        q[p].mem[c][h] := 0;
        q[p].ref[c][h] := 0;
      endfor;
    endfor;
  endfor;
  undefine ar;
  ar.valid := false;
  undefine aw;
  aw.valid := false;
  for i : Id do
    tail[i] := NUM_GLOBAL;
    ar_next[i] := 0;
    r_next[i] := 0;
  endfor;
  b_owed := 0;
  issued := 0;
  versions := 0;
end;

-- AXI MASTER

-- PC1 takes whole-chunk reads only, so it serves the reorder list.
ruleset p : Pc; i : Id; m0 : boolean; m1 : boolean do
  rule "master AR"
    issued < MAX_REQ & !ar.valid & (m0 | m1) & (p = 0 | (m0 & m1))
  ==>
  begin
    ar.valid := true;
    ar.pc := p;
    ar.id := i;
    ar.seq := ar_next[i];
    ar.mask[0] := m0;
    ar.mask[1] := m1;
    ar_next[i] := ar_next[i] + 1;
    issued := issued + 1;
  end;
endruleset;

-- Writes go to PC0 only, as whole columns or one half of column 0, which
-- covers every collision between a partial and a whole write.
ruleset k : 0..4 do
  rule "master AW"
    issued < MAX_REQ & !aw.valid & versions < MAX_WRITE
  ==>
  begin
    aw.valid := true;
    aw.pc := 0;
    aw.strobe[0][0] := k = 0 | k = 2 | k = 3;
    aw.strobe[0][1] := k = 0 | k = 2 | k = 4;
    aw.strobe[1][0] := k = 1 | k = 2;
    aw.strobe[1][1] := k = 1 | k = 2;
    versions := versions + 1;
    aw.ver := versions;
    issued := issued + 1;
  end;
endruleset;

rule "master B"
  b_owed > 0
==>
begin
  b_owed := b_owed - 1;
end;

-- QUEUE ACCEPTANCE

rule "accept read"
  ar.valid & HasGeneralRead(ar.pc)
==>
var p : Pc; e : REnt; g : GPtr; cand : array [WEnt] of boolean;
begin
  p := ar.pc;
  e := FreeGeneralRead(p);
  q[p].rd[e].kind := R_READ;
  q[p].rd[e].id := ar.id;
  q[p].rd[e].seq := ar.seq;
  q[p].rd[e].succ := NUM_GLOBAL;
  q[p].rd[e].link := NUM_GLOBAL;
  for c : Col do
    for h : Half do
      q[p].rd[e].data[c][h] := 0;
      q[p].rd[e].expect[c][h] := 0;
    endfor;
    if ar.mask[c] then
      for x : WEnt do
        cand[x] := q[p].wr[x].valid & WPending(q[p].wr[x].col[c]);
      endfor;
      SetSource(p, e, c, cand);
      for h : Half do q[p].rd[e].expect[c][h] := q[p].ref[c][h]; endfor;
    else
      q[p].rd[e].col[c] := RC_NONE;
      q[p].rd[e].src[c] := WQ_DEPTH;
    endif;
  endfor;

  -- a read closes every write of its chunk to merging
  for x : WEnt do
    if q[p].wr[x].valid then q[p].wr[x].closed := true; endif;
  endfor;

  -- reorder list
  g := Gidx(p, e);
  if tail[ar.id] = NUM_GLOBAL then
    q[p].rd[e].head := true;
  else
    q[p].rd[e].head := false;
    q[p].rd[e].link := tail[ar.id];
  endif;
  tail[ar.id] := g;

  undefine ar;
  ar.valid := false;
end;

rule "accept write"
  aw.valid & (CanMerge(aw.pc) | FreeWrite(aw.pc) != WQ_DEPTH)
==>
var p : Pc; w : WPtr; war : array [Col] of array [REnt] of boolean;
    waw : array [Col] of array [WEnt] of boolean;
begin
  p := aw.pc;
  if CanMerge(p) then
    w := YoungestOpenWrite(p);
    NewHazards(p, aw.strobe, w, war, waw);
    for c : Col do
      for e : REnt do
        q[p].wr[w].war[c][e] := q[p].wr[w].war[c][e] | war[c][e];
      endfor;
      for x : WEnt do
        q[p].wr[w].waw[c][x] := q[p].wr[w].waw[c][x] | waw[c][x];
      endfor;
    endfor;
  else
    w := FreeWrite(p);
    NewHazards(p, aw.strobe, WQ_DEPTH, war, waw);
    q[p].wr[w].valid := true;
    q[p].wr[w].war := war;
    q[p].wr[w].waw := waw;
    for x : WEnt do
      q[p].wr[w].older[x] := q[p].wr[x].valid & x != w;
    endfor;
    q[p].wr[w].owed := 0;
    q[p].wr[w].closed := false;
    q[p].wr[w].rmw := false;
    for c : Col do
      q[p].wr[w].col[c] := WC_NONE;
      for h : Half do
        q[p].wr[w].strobe[c][h] := false;
        q[p].wr[w].data[c][h] := 0;
      endfor;
    endfor;
  endif;

  -- merge data under the strobes
  for c : Col do
    if ColAny(aw.strobe, c) then
      for h : Half do
        if aw.strobe[c][h] then
          q[p].wr[w].strobe[c][h] := true;
          q[p].wr[w].data[c][h] := aw.ver;
          q[p].ref[c][h] := aw.ver;
        endif;
      endfor;
      if q[p].wr[w].col[c] = WC_NONE then
        if ColWhole(aw.strobe, c) then
          q[p].wr[w].col[c] := WC_READY;
        else
          q[p].wr[w].col[c] := WC_FILL;
        endif;
      endif;
    endif;
  endfor;

  b_owed := b_owed + 1;
  undefine aw;
  aw.valid := false;
end;

-- REORDER LIST

ruleset p : Pc; e : REnt do
  rule "link delivery"
    q[p].rd[e].kind = R_READ & q[p].rd[e].link != NUM_GLOBAL
  ==>
  var g : GPtr; pp : Pc; pe : REnt;
  begin
    g := q[p].rd[e].link;
    pp := GPc(g);
    pe := GEnt(g);
    assert q[pp].rd[pe].kind = R_READ "link to a free reorder entry";
    assert q[pp].rd[pe].id = q[p].rd[e].id & q[pp].rd[pe].succ = NUM_GLOBAL
      "unexpected link";
    q[pp].rd[pe].succ := Gidx(p, e);
    q[p].rd[e].link := NUM_GLOBAL;
  end;
endruleset;

ruleset p : Pc; e : REnt do
  rule "R drain"
    q[p].rd[e].kind = R_READ & q[p].rd[e].head & ReadComplete(p, e)
  ==>
  var i : Id; g : GPtr; s : GPtr;
  begin
    i := q[p].rd[e].id;
    g := Gidx(p, e);
    assert q[p].rd[e].seq = r_next[i] "R out of AR order";
    for c : Col do
      if q[p].rd[e].col[c] = RC_DONE then
        for h : Half do
          assert q[p].rd[e].data[c][h] = q[p].rd[e].expect[c][h] "read data is not the newest accepted write";
        endfor;
      endif;
    endfor;
    r_next[i] := r_next[i] + 1;

    s := q[p].rd[e].succ;
    if s != NUM_GLOBAL then
      q[GPc(s)].rd[GEnt(s)].head := true;
    elsif tail[i] = g then
      tail[i] := NUM_GLOBAL;
    else
      -- link in flight to this entry, the successor becomes head directly
      for pp : Pc do
        for ee : REnt do
          if q[pp].rd[ee].kind = R_READ then
            if q[pp].rd[ee].link = g then
              q[pp].rd[ee].head := true;
              q[pp].rd[ee].link := NUM_GLOBAL;
            endif;
          endif;
        endfor;
      endfor;
    endif;
    ClearRead(p, e);
  end;
endruleset;

-- READ-MERGE-WRITE

ruleset p : Pc; w : WEnt do
  rule "RMW read grant"
    q[p].wr[w].valid & InRmw(p, w) & !q[p].wr[w].rmw & HasAnyRead(p) & RmwGrantOk(p, w)
  ==>
  var e : REnt; cand : array [WEnt] of boolean;
  begin
    e := FreeRmwRead(p);
    q[p].rd[e].kind := R_RMW;
    q[p].rd[e].owner := w;
    for c : Col do
      for h : Half do
        q[p].rd[e].data[c][h] := 0;
      endfor;
      if q[p].wr[w].col[c] = WC_FILL then
        for x : WEnt do
          cand[x] := x != w & q[p].wr[x].valid & WPending(q[p].wr[x].col[c]) & RmwCandidate(p, w, x, c);
        endfor;
        SetSource(p, e, c, cand);
      else
        q[p].rd[e].col[c] := RC_NONE;
        q[p].rd[e].src[c] := WQ_DEPTH;
      endif;
    endfor;
    q[p].wr[w].rmw := true;
  end;
endruleset;

ruleset p : Pc; e : REnt; c : Col do
  rule "RMW fill"
    q[p].rd[e].kind = R_RMW & q[p].rd[e].col[c] = RC_DONE
  ==>
  var w : WEnt; last : boolean;
  begin
    w := q[p].rd[e].owner;
    assert q[p].wr[w].valid & q[p].wr[w].col[c] = WC_FILL "unexpected fill";
    for h : Half do
      if !q[p].wr[w].strobe[c][h] then
        q[p].wr[w].data[c][h] := q[p].rd[e].data[c][h];
      endif;
    endfor;
    q[p].wr[w].col[c] := WC_READY;
    q[p].rd[e].col[c] := RC_NONE;
    last := true;
    for cc : Col do
      if q[p].rd[e].col[cc] != RC_NONE then last := false; endif;
    endfor;
    if last then
      q[p].wr[w].rmw := false;
      ClearRead(p, e);
    endif;
  end;
endruleset;

-- COLUMN ISSUE AND DATA RETURN

ruleset p : Pc; e : REnt; c : Col do
  -- The DRAM returns the data of the RD in issue order, so the issue and the
  -- data message are one step.
  rule "RD issue"
    q[p].rd[e].kind != R_FREE & q[p].rd[e].col[c] = RC_READY
  ==>
  begin
    for h : Half do
      q[p].rd[e].data[c][h] := q[p].mem[c][h];
    endfor;
    q[p].rd[e].col[c] := RC_DONE;
    ReadIssued(p, e, c);
  end;

  rule "forwarding copy"
    q[p].rd[e].kind != R_FREE & q[p].rd[e].col[c] = RC_FWD
  ==>
  var w : WEnt;
  begin
    w := q[p].rd[e].src[c];
    assert q[p].wr[w].valid & q[p].wr[w].owed > 0 "copy from a write that owes none";
    for h : Half do
      q[p].rd[e].data[c][h] := q[p].wr[w].data[c][h];
    endfor;
    q[p].wr[w].owed := q[p].wr[w].owed - 1;
    q[p].rd[e].col[c] := RC_DONE;
    q[p].rd[e].src[c] := WQ_DEPTH;
    ReadIssued(p, e, c);
    TryFreeWrite(p, w);
  end;
endruleset;

ruleset p : Pc; w : WEnt; c : Col do
  rule "WR issue"
    q[p].wr[w].valid & q[p].wr[w].col[c] = WC_READY & !WriteBlocked(p, w, c)
  ==>
  begin
    for h : Half do
      q[p].mem[c][h] := q[p].wr[w].data[c][h];
    endfor;
    q[p].wr[w].col[c] := WC_ISSUED;
    q[p].wr[w].closed := true;
    WriteIssued(p, w, c);
    TryFreeWrite(p, w);
  end;
endruleset;

-- END OF TRAFFIC

rule "quiet"
  Quiet()
==>
begin
end;

-- PROPERTIES

invariant "DRAM holds the newest accepted write once quiet"
  Quiet() -> forall p : Pc do q[p].mem = q[p].ref endforall;

invariant "one head per non-empty reorder list"
  forall i : Id do
    tail[i] = NUM_GLOBAL |
    (exists p : Pc do exists e : REnt do
       q[p].rd[e].kind = R_READ & q[p].rd[e].id = i & q[p].rd[e].head endexists endexists)
  endforall;

invariant "at most one head per reorder list"
  forall p : Pc do forall e : REnt do forall pp : Pc do forall ee : REnt do
    (q[p].rd[e].kind = R_READ & q[pp].rd[ee].kind = R_READ &
     q[p].rd[e].head & q[pp].rd[ee].head & q[p].rd[e].id = q[pp].rd[ee].id)
    -> (p = pp & e = ee)
  endforall endforall endforall endforall;

invariant "a write owes exactly the copies that reads wait for"
  forall p : Pc do forall w : WEnt do
    q[p].wr[w].valid -> q[p].wr[w].owed = CopiesTo(p, w)
  endforall endforall;

invariant "a read forwards from or waits for a valid write only"
  forall p : Pc do forall e : REnt do forall c : Col do
    (q[p].rd[e].kind != R_FREE &
     (q[p].rd[e].col[c] = RC_FWD | q[p].rd[e].col[c] = RC_WAIT))
    -> q[p].wr[q[p].rd[e].src[c]].valid
  endforall endforall endforall;

invariant "RMW read entries serve partial writes only"
  forall p : Pc do forall e : REnt do
    q[p].rd[e].kind = R_RMW -> (q[p].wr[q[p].rd[e].owner].valid & q[p].wr[q[p].rd[e].owner].rmw)
  endforall endforall;

invariant "ordinary reads stay out of the reserved entries"
  forall p : Pc do forall e : REnt do
    (e >= RQ_DEPTH - RQ_RESERVED) -> q[p].rd[e].kind != R_READ
  endforall endforall;
