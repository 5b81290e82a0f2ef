const
  NUM_COL     : 2;   -- column positions of the chunk
  NUM_HALF    : 2;
  NUM_ID      : 2;
  RQ_DEPTH    : 3;
  RQ_RESERVED : 1;
  WQ_DEPTH    : 3;
  NUM_ENT     : 3;   -- entries of the larger queue
  NUM_CAND    : 2;   -- stage-2 candidates per bank group
  COPY_WAIT   : 2;   -- clocks a copy may lose its port before the hold
  NUM_KIND    : 12;
  NUM_SCEN    : 8;
  NUM_STEP    : 3;
  MAX_WRITE   : 3;

type
  Col    : 0..NUM_COL-1;
  Half   : 0..NUM_HALF-1;
  Id     : 0..NUM_ID-1;
  REnt   : 0..RQ_DEPTH-1;
  WEnt   : 0..WQ_DEPTH-1;
  RPtr   : 0..RQ_DEPTH;        -- RQ_DEPTH means none
  WPtr   : 0..WQ_DEPTH;        -- WQ_DEPTH means none
  Kind   : 0..NUM_KIND-1;
  Scen   : 0..NUM_SCEN-1;
  Step   : 0..NUM_STEP;
  Ver    : 0..MAX_WRITE;
  Count  : 0..RQ_DEPTH * NUM_COL;
  Ent    : 0..NUM_ENT-1;
  Wait   : 0..COPY_WAIT + RQ_DEPTH;

  Line   : array [Col] of array [Half] of Ver;
  Strobe : array [Col] of array [Half] of boolean;

  RCol   : enum { RC_NONE, RC_WAIT, RC_FWD, RC_READY, RC_DONE };
  WCol   : enum { WC_NONE, WC_FILL, WC_READY, WC_ISSUED };
  RKind  : enum { R_FREE, R_READ, R_RMW };

  REntry : record
    kind   : RKind;
    id     : Id;
    owner  : WEnt;
    col    : array [Col] of RCol;
    src    : array [Col] of WPtr;
    wait   : array [Col] of Wait;  -- clocks the copy has lost its port
    data   : Line;
    expect : Line;
    older  : array [REnt] of boolean;
    after  : array [WEnt] of boolean;  -- accepted after the chunks of that write
    head   : boolean;
    succ   : RPtr;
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
    closed : boolean;
    rmw    : boolean;
  end;

  -- a column command of this bank group, as stage 2 and 3 see it
  Cand : record
    valid : boolean;
    write : boolean;
    ent   : Ent;
    col   : Col;
  end;

var
  rd      : array [REnt] of REntry;
  wr      : array [WEnt] of WEntry;
  mem     : Line;
  ref     : Line;
  tail    : array [Id] of RPtr;
  r_next  : array [Id] of 0..NUM_STEP;
  r_seq   : array [REnt] of 0..NUM_STEP;   -- ghost AR order
  ar_next : array [Id] of 0..NUM_STEP;

  -- scheduler pipeline
  s1_ready : array [boolean] of array [Ent] of array [Col] of boolean;
  s1_rold  : array [REnt] of array [REnt] of boolean;
  s1_wold  : array [WEnt] of array [WEnt] of boolean;
  cand     : array [boolean] of array [0..NUM_CAND-1] of Cand;
  grant1   : Cand;       -- grant of the last clock
  grant2   : Cand;       -- grant two clocks ago
  hold     : array [Col] of boolean;

  scen     : Scen;
  step     : Step;
  versions : Ver;

-- STIMULUS

-- A step is one of these chunks, or a write and a read that reach the
-- queues in one clock (the write older).
--
--   kind  write             read
--   0     column 1 low      column 1, ID 0
--   1     column 0 low      column 1, ID 0
--   2     column 0 high     -
--   3     column 1 whole    column 1, ID 0
--   4     -                 both, ID 0
--   5     column 1 whole    -
--   6     column 0 whole    -
--   7     -                 column 0, ID 0
--   8     -                 column 1, ID 0
--   9     -                 both, ID 1
--   10    both whole        -
--   11    column 0 low      -

-- Write codes: 0 none, 1 column 0 whole, 2 column 1 whole, 3 both whole,
-- 4 column 0 low half, 5 column 0 high half, 6 column 1 low half.
function StepWrite(k : Kind) : 0..6;
begin
  switch k
  case 0:  return 6;
  case 1:  return 4;
  case 2:  return 5;
  case 3:  return 2;
  case 5:  return 2;
  case 6:  return 1;
  case 10: return 3;
  case 11: return 4;
  endswitch;
  return 0;
end;

-- Read codes: 0 none, 1 column 0, 2 column 1, 3 both.
function StepRead(k : Kind) : 0..3;
begin
  switch k
  case 0, 1, 3, 8: return 2;
  case 4, 9:       return 3;
  case 7:          return 1;
  endswitch;
  return 0;
end;

-- Scenarios, three steps each
--   0  O1, an RMW read allocated after a younger partial write
--   1  O2, forwarding copies starved by other traffic
--   2  O3, a merge that adds a column with hazards
--   3  O5, three reads on two IDs
--   4  grant staleness with a write of both columns
--   5  an RMW read that forwards from an older whole write
--   6  two copies owed at one column position
--   7  partial writes to one column around a read
function ScenKind(s : Scen; i : Step) : Kind;
begin
  switch s
  case 0: if i = 0 then return 0; elsif i = 1 then return 1; else return 2; endif;
  case 1: if i = 0 then return 3; elsif i = 1 then return 4; else return 5; endif;
  case 2: if i = 0 then return 4; elsif i = 1 then return 6; else return 5; endif;
  case 3: if i = 0 then return 7; elsif i = 1 then return 8; else return 9; endif;
  case 4: if i = 0 then return 10; elsif i = 1 then return 4; else return 6; endif;
  case 5: if i = 0 then return 6; elsif i = 1 then return 4; else return 11; endif;
  case 6: if i = 0 then return 3; elsif i = 1 then return 0; else return 3; endif;
  case 7: if i = 0 then return 11; elsif i = 1 then return 7; else return 2; endif;
  endswitch;
  return 0;
end;

function StepId(k : Kind) : Id;
begin
  if k = 9 then return 1; endif;
  return 0;
end;

-- HELPERS

function WPending(c : WCol) : boolean;
begin
  return c = WC_FILL | c = WC_READY;
end;

function RPending(c : RCol) : boolean;
begin
  return c = RC_WAIT | c = RC_FWD | c = RC_READY;
end;

function InRmw(w : WEnt) : boolean;
begin
  for c : Col do
    if wr[w].col[c] = WC_FILL then return true; endif;
  endfor;
  return false;
end;

function Youngest(cand : array [WEnt] of boolean) : WPtr;
var y : WPtr;
begin
  y := WQ_DEPTH;
  for x : WEnt do
    if cand[x] then
      if y = WQ_DEPTH then
        y := x;
      elsif wr[x].older[y] then
        y := x;
      endif;
    endif;
  endfor;
  return y;
end;

procedure SetSource(e : REnt; c : Col; cand : array [WEnt] of boolean);
var y : WPtr;
begin
  y := Youngest(cand);
  rd[e].src[c] := y;
  if y = WQ_DEPTH then
    rd[e].col[c] := RC_READY;
  elsif wr[y].col[c] = WC_READY then
    rd[e].col[c] := RC_FWD;
    wr[y].owed := wr[y].owed + 1;
  else
    rd[e].col[c] := RC_WAIT;
  endif;
end;

function RmwCandidate(w : WEnt; x : WEnt; c : Col) : boolean;
begin
  return wr[w].waw[c][x];
end;

procedure ClearRead(e : REnt);
begin
  undefine rd[e];
  rd[e].kind := R_FREE;
  r_seq[e] := 0;
  for x : REnt do
    if rd[x].kind != R_FREE then rd[x].older[e] := false; endif;
  endfor;
end;

procedure ClearWrite(w : WEnt);
begin
  undefine wr[w];
  wr[w].valid := false;
  for x : WEnt do
    if wr[x].valid then wr[x].older[w] := false; endif;
  endfor;
  for e : REnt do
    if rd[e].kind != R_FREE then rd[e].after[w] := false; endif;
  endfor;
end;

function WriteDone(w : WEnt) : boolean;
begin
  for c : Col do
    if WPending(wr[w].col[c]) then return false; endif;
  endfor;
  return wr[w].owed = 0;
end;

procedure ReadIssued(e : REnt; c : Col);
begin
  for x : WEnt do
    if wr[x].valid then wr[x].war[c][e] := false; endif;
  endfor;
end;

procedure WriteIssued(w : WEnt; c : Col);
begin
  for x : WEnt do
    if wr[x].valid then wr[x].waw[c][w] := false; endif;
  endfor;
  for e : REnt do
    if rd[e].kind != R_FREE then
      if rd[e].col[c] = RC_WAIT & rd[e].src[c] = w then
        rd[e].col[c] := RC_READY;
        rd[e].src[c] := WQ_DEPTH;
      endif;
    endif;
  endfor;
end;

function WriteBlocked(w : WEnt; c : Col) : boolean;
begin
  for e : REnt do
    if wr[w].war[c][e] then return true; endif;
  endfor;
  for x : WEnt do
    if wr[w].waw[c][x] then return true; endif;
  endfor;
  return false;
end;

function ReadComplete(e : REnt) : boolean;
begin
  for c : Col do
    if rd[e].col[c] != RC_NONE & rd[e].col[c] != RC_DONE then return false; endif;
  endfor;
  return true;
end;

function YoungestWrite() : WPtr;
var cand : array [WEnt] of boolean;
begin
  for x : WEnt do cand[x] := wr[x].valid; endfor;
  return Youngest(cand);
end;

function CanMerge() : boolean;
var y : WPtr;
begin
  y := YoungestWrite();
  if y = WQ_DEPTH then return false; endif;
  return !wr[y].closed & !InRmw(y);
end;

function FreeWrite() : WPtr;
begin
  for w : WEnt do
    if !wr[w].valid then return w; endif;
  endfor;
  return WQ_DEPTH;
end;

function FreeGeneralRead() : RPtr;
begin
  for e : REnt do
    if e < RQ_DEPTH - RQ_RESERVED & rd[e].kind = R_FREE then return e; endif;
  endfor;
  return RQ_DEPTH;
end;

function FreeRmwRead() : RPtr;
var f : RPtr;
begin
  f := RQ_DEPTH;
  for e : REnt do
    if rd[e].kind = R_FREE then f := e; endif;
  endfor;
  return f;
end;

function RmwGrantOk(w : WEnt) : boolean;
begin
  for x : WEnt do
    if x != w & wr[x].valid & InRmw(x) & !wr[x].rmw & wr[w].older[x] then
      return false;
    endif;
  endfor;
  return true;
end;

procedure MakeStrobe(k : 0..6; var s : Strobe);
begin
  s[0][0] := k = 1 | k = 3 | k = 4;
  s[0][1] := k = 1 | k = 3 | k = 5;
  s[1][0] := k = 2 | k = 3 | k = 6;
  s[1][1] := k = 2 | k = 3;
end;

function Same(a : Cand; b : Cand) : boolean;
begin
  return a.valid & b.valid & a.write = b.write & a.ent = b.ent & a.col = b.col;
end;

-- Stage 3 skips a candidate that matches a grant the pipeline has not yet
-- seen. A grant reaches the candidates three clocks later.
function Stale(x : Cand) : boolean;
begin
  return Same(x, grant1) | Same(x, grant2);
end;

function CopiesTo(w : WEnt) : Count;
var n : Count;
begin
  n := 0;
  for e : REnt do
    if rd[e].kind != R_FREE then
      for c : Col do
        if rd[e].col[c] = RC_FWD & rd[e].src[c] = w then n := n + 1; endif;
      endfor;
    endif;
  endfor;
  return n;
end;

-- An RMW read takes the age of its write, so it is older than every read
-- accepted after the write's chunks and younger than every read before them.
function RmwOlder(y : WEnt; z : REnt) : boolean;
begin
  if rd[z].kind = R_RMW then return wr[y].older[rd[z].owner]; endif;
  return !rd[z].after[y];
end;

-- Stage 2 order: age.
function Rank(d : boolean; x : Ent) : 0..2 * NUM_ENT - 1;
var r : 0..2 * NUM_ENT - 1;
begin
  r := 0;
  if d then
    if x >= WQ_DEPTH then return 2 * NUM_ENT - 1; endif;
    for z : WEnt do
      if s1_wold[x][z] then r := r + 1; endif;
    endfor;
  else
    if x >= RQ_DEPTH then return 2 * NUM_ENT - 1; endif;
    for z : REnt do
      if s1_rold[x][z] then r := r + 1; endif;
    endfor;
  endif;
  return r;
end;

function Quiet() : boolean;
begin
  if step != NUM_STEP then return false; endif;
  for e : REnt do
    if rd[e].kind != R_FREE then return false; endif;
  endfor;
  for w : WEnt do
    if wr[w].valid then return false; endif;
  endfor;
  return true;
end;

-- INITIAL STATE

ruleset s : Scen do
  startstate
  begin
    for e : REnt do
      undefine rd[e];
      rd[e].kind := R_FREE;
      r_seq[e] := 0;
    endfor;
    for w : WEnt do
      undefine wr[w];
      wr[w].valid := false;
    endfor;
    for c : Col do
      for h : Half do
        mem[c][h] := 0;
        ref[c][h] := 0;
      endfor;
      hold[c] := false;
    endfor;
    for i : Id do
      tail[i] := RQ_DEPTH;
      r_next[i] := 0;
      ar_next[i] := 0;
    endfor;
    for d : boolean do
      for e : Ent do
        for c : Col do s1_ready[d][e][c] := false; endfor;
      endfor;
      for k : 0..NUM_CAND-1 do
        undefine cand[d][k];
        cand[d][k].valid := false;
      endfor;
    endfor;
    for e : REnt do
      for x : REnt do s1_rold[e][x] := false; endfor;
    endfor;
    for w : WEnt do
      for x : WEnt do s1_wold[w][x] := false; endfor;
    endfor;
    undefine grant1;
    grant1.valid := false;
    undefine grant2;
    grant2.valid := false;
    scen := s;
    step := 0;
    versions := 0;
  end;
endruleset;

-- ONE CLOCK

-- Inputs: send the next step of the scenario if the queues take it, the write
-- direction for stage 2, and a column command of another bank group at
-- position 0 or 1 (2 means none, 3 means stage 3's recheck drops our pick).
ruleset send : boolean; wmode : boolean; other : 0..3 do
  rule "clock"
    !Quiet()
  ==>
  var g : Cand; kind : Kind;
      kw : 0..6; kr : 0..3; s : Strobe; w : WPtr; e : RPtr; y : WPtr;
      war : array [Col] of array [REnt] of boolean;
      waw : array [Col] of array [WEnt] of boolean;
      wcand : array [WEnt] of boolean;
      drain : RPtr; drain_succ : RPtr; cmd : array [Col] of boolean;
      n_ready : array [boolean] of array [Ent] of array [Col] of boolean;
      n_cand : array [boolean] of array [0..NUM_CAND-1] of Cand;
      found : 0..NUM_CAND;
      older_r : array [REnt] of array [REnt] of boolean;
      older_w : array [WEnt] of array [WEnt] of boolean;
  begin
    -- STAGE 1 SNAPSHOT, taken before this clock's updates
    for d : boolean do
      for x : Ent do
        for c : Col do
          n_ready[d][x][c] := false;
          if d & x < WQ_DEPTH then
            if wr[x].valid then
              n_ready[d][x][c] := wr[x].col[c] = WC_READY & !WriteBlocked(x, c);
            endif;
          elsif !d & x < RQ_DEPTH then
            if rd[x].kind != R_FREE then
              n_ready[d][x][c] := rd[x].col[c] = RC_READY;
            endif;
          endif;
        endfor;
      endfor;
    endfor;
    for x : REnt do
      for z : REnt do
        older_r[x][z] := false;
        if rd[x].kind != R_FREE then older_r[x][z] := rd[x].older[z]; endif;
      endfor;
    endfor;
    for x : WEnt do
      for z : WEnt do
        older_w[x][z] := false;
        if wr[x].valid then older_w[x][z] := wr[x].older[z]; endif;
      endfor;
    endfor;

    -- STAGE 2 from the registered snapshot: the two oldest ready pairs of
    -- each direction
    for d : boolean do
      for j : 0..NUM_CAND-1 do
        undefine n_cand[d][j];
        n_cand[d][j].valid := false;
      endfor;
      found := 0;
      for rank : 0..2 * NUM_ENT - 1 do
        for x : Ent do
          if Rank(d, x) = rank then
            for c : Col do
              if s1_ready[d][x][c] & found < NUM_CAND then
                n_cand[d][found].valid := true;
                n_cand[d][found].write := d;
                n_cand[d][found].ent := x;
                n_cand[d][found].col := c;
                found := found + 1;
              endif;
            endfor;
          endif;
        endfor;
      endfor;
    endfor;

    -- STAGE 3
    for c : Col do cmd[c] := false; endfor;
    undefine g;
    g.valid := false;
    for j : 0..NUM_CAND-1 do
      if !g.valid & cand[wmode][j].valid then
        if !Stale(cand[wmode][j]) & !hold[cand[wmode][j].col] then
          g := cand[wmode][j];
        endif;
      endif;
    endfor;
    if g.valid & other = 3 then
      undefine g;
      g.valid := false;
    endif;
    if g.valid then
      cmd[g.col] := true;
      if g.write then
        assert wr[g.ent].valid & wr[g.ent].col[g.col] = WC_READY "WR issued twice";
        assert !WriteBlocked(g.ent, g.col) "WR issued while blocked";
        for h : Half do mem[g.col][h] := wr[g.ent].data[g.col][h]; endfor;
        wr[g.ent].col[g.col] := WC_ISSUED;
        wr[g.ent].closed := true;
        WriteIssued(g.ent, g.col);
      else
        assert rd[g.ent].kind != R_FREE & rd[g.ent].col[g.col] = RC_READY "RD issued twice";
        for h : Half do rd[g.ent].data[g.col][h] := mem[g.col][h]; endfor;
        rd[g.ent].col[g.col] := RC_DONE;
        ReadIssued(g.ent, g.col);
      endif;
    endif;
    if other < 2 then
      if !cmd[other] & !hold[other] then cmd[other] := true; endif;
    endif;

    -- FORWARDING COPIES, one per column position and only where no column
    -- command takes the ports this clock. The copy that has waited longest
    -- goes first, so the held clock serves the copy that asked for it.
    for c : Col do
      hold[c] := false;
      e := RQ_DEPTH;
      if !cmd[c] then
        for x : REnt do
          if rd[x].kind != R_FREE then
            if rd[x].col[c] = RC_FWD then
              if e = RQ_DEPTH then
                e := x;
              elsif rd[x].wait[c] > rd[e].wait[c] then
                e := x;
              endif;
            endif;
          endif;
        endfor;
      endif;
      for x : REnt do
        if rd[x].kind != R_FREE then
          if rd[x].col[c] = RC_FWD then
            if x = e then
              cmd[c] := true;
              w := rd[x].src[c];
              assert wr[w].valid & wr[w].owed > 0 "copy from a write that owes none";
              for h : Half do rd[x].data[c][h] := wr[w].data[c][h]; endfor;
              wr[w].owed := wr[w].owed - 1;
              rd[x].col[c] := RC_DONE;
              rd[x].src[c] := WQ_DEPTH;
              rd[x].wait[c] := 0;
              ReadIssued(x, c);
            else
              rd[x].wait[c] := rd[x].wait[c] + 1;
              if rd[x].wait[c] >= COPY_WAIT then hold[c] := true; endif;
            endif;
          endif;
        endif;
      endfor;
    endfor;

    -- RMW FILL
    for x : REnt do
      if rd[x].kind = R_RMW then
        for c : Col do
          if rd[x].col[c] = RC_DONE then
            w := rd[x].owner;
            assert wr[w].valid & wr[w].col[c] = WC_FILL "unexpected fill";
            for h : Half do
              if !wr[w].strobe[c][h] then wr[w].data[c][h] := rd[x].data[c][h]; endif;
            endfor;
            wr[w].col[c] := WC_READY;
            rd[x].col[c] := RC_NONE;
          endif;
        endfor;
        if rd[x].col[0] = RC_NONE & rd[x].col[1] = RC_NONE then
          wr[rd[x].owner].rmw := false;
          ClearRead(x);
        endif;
      endif;
    endfor;

    -- R DRAIN of one complete head entry
    drain := RQ_DEPTH;
    drain_succ := RQ_DEPTH;
    for x : REnt do
      if drain = RQ_DEPTH & rd[x].kind = R_READ then
        if rd[x].head & ReadComplete(x) then
          drain := x;
          drain_succ := rd[x].succ;
        endif;
      endif;
    endfor;
    if drain != RQ_DEPTH then
      assert r_seq[drain] = r_next[rd[drain].id] "R out of AR order";
      for c : Col do
        if rd[drain].col[c] = RC_DONE then
          for h : Half do
            assert rd[drain].data[c][h] = rd[drain].expect[c][h] "read data is not the newest accepted write";
          endfor;
        endif;
      endfor;
      r_next[rd[drain].id] := r_next[rd[drain].id] + 1;
    endif;

    -- RMW READ GRANT, to the oldest partial write without one
    e := FreeRmwRead();
    if e != RQ_DEPTH then
      y := WQ_DEPTH;
      for x : WEnt do
        if y = WQ_DEPTH & wr[x].valid then
          if InRmw(x) & !wr[x].rmw & RmwGrantOk(x) then y := x; endif;
        endif;
      endfor;
      if y != WQ_DEPTH then
        rd[e].kind := R_RMW;
        rd[e].owner := y;
        rd[e].head := false;
        rd[e].succ := RQ_DEPTH;
        for x : WEnt do rd[e].after[x] := false; endfor;
        for z : REnt do
          rd[e].older[z] := false;
          if rd[z].kind != R_FREE & z != e then
            rd[e].older[z] := RmwOlder(y, z);
            rd[z].older[e] := !RmwOlder(y, z);
          endif;
        endfor;
        for c : Col do
          rd[e].wait[c] := 0;
          for h : Half do rd[e].data[c][h] := 0; rd[e].expect[c][h] := 0; endfor;
          if wr[y].col[c] = WC_FILL then
            for x : WEnt do
              wcand[x] := x != y & wr[x].valid & WPending(wr[x].col[c]) & RmwCandidate(y, x, c);
            endfor;
            SetSource(e, c, wcand);
          else
            rd[e].col[c] := RC_NONE;
            rd[e].src[c] := WQ_DEPTH;
          endif;
        endfor;
        wr[y].rmw := true;
      endif;
    endif;

    -- QUEUE ACCEPTANCE, the write of a step older than its read. Allocation
    -- compares against the state after this clock's issues.
    if send & step < NUM_STEP then
      kind := ScenKind(scen, step);
      kw := StepWrite(kind);
      kr := StepRead(kind);
      if (kw = 0 | CanMerge() | FreeWrite() != WQ_DEPTH) & (kr = 0 | FreeGeneralRead() != RQ_DEPTH) then
        if kw != 0 then
          MakeStrobe(kw, s);
          versions := versions + 1;
          if CanMerge() then
            w := YoungestWrite();
          else
            w := FreeWrite();
          endif;
          for c : Col do
            for x : REnt do
              war[c][x] := (s[c][0] | s[c][1]) & rd[x].kind != R_FREE & RPending(rd[x].col[c]);
            endfor;
            for x : WEnt do
              waw[c][x] := (s[c][0] | s[c][1]) & x != w & wr[x].valid & WPending(wr[x].col[c]);
            endfor;
          endfor;
          if wr[w].valid then
            for c : Col do
              for x : REnt do wr[w].war[c][x] := wr[w].war[c][x] | war[c][x]; endfor;
              for x : WEnt do wr[w].waw[c][x] := wr[w].waw[c][x] | waw[c][x]; endfor;
            endfor;
          else
            wr[w].valid := true;
            wr[w].war := war;
            wr[w].waw := waw;
            for x : WEnt do wr[w].older[x] := wr[x].valid & x != w; endfor;
            wr[w].owed := 0;
            wr[w].closed := false;
            wr[w].rmw := false;
            for c : Col do
              wr[w].col[c] := WC_NONE;
              for h : Half do
                wr[w].strobe[c][h] := false;
                wr[w].data[c][h] := 0;
              endfor;
            endfor;
          endif;
          for c : Col do
            if s[c][0] | s[c][1] then
              for h : Half do
                if s[c][h] then
                  wr[w].strobe[c][h] := true;
                  wr[w].data[c][h] := versions;
                  ref[c][h] := versions;
                endif;
              endfor;
              if wr[w].col[c] = WC_NONE then
                if s[c][0] & s[c][1] then
                  wr[w].col[c] := WC_READY;
                else
                  wr[w].col[c] := WC_FILL;
                endif;
              endif;
            endif;
          endfor;
        endif;

        if kr != 0 then
          e := FreeGeneralRead();
          rd[e].kind := R_READ;
          rd[e].id := StepId(kind);
          r_seq[e] := ar_next[rd[e].id];
          ar_next[rd[e].id] := ar_next[rd[e].id] + 1;
          rd[e].succ := RQ_DEPTH;
          for z : REnt do rd[e].older[z] := rd[z].kind != R_FREE & z != e; endfor;
          for x : WEnt do rd[e].after[x] := wr[x].valid; endfor;
          for c : Col do
            rd[e].wait[c] := 0;
            for h : Half do rd[e].data[c][h] := 0; rd[e].expect[c][h] := 0; endfor;
            if kr = c + 1 | kr = 3 then
              for x : WEnt do wcand[x] := wr[x].valid & WPending(wr[x].col[c]); endfor;
              SetSource(e, c, wcand);
              for h : Half do rd[e].expect[c][h] := ref[c][h]; endfor;
            else
              rd[e].col[c] := RC_NONE;
              rd[e].src[c] := WQ_DEPTH;
            endif;
          endfor;
          for x : WEnt do
            if wr[x].valid then wr[x].closed := true; endif;
          endfor;

          -- link behind the tail, or become head when the tail drains now
          if tail[rd[e].id] = RQ_DEPTH then
            rd[e].head := true;
          elsif tail[rd[e].id] = drain then
            rd[e].head := true;
          else
            rd[e].head := false;
            rd[tail[rd[e].id]].succ := e;
          endif;
          tail[rd[e].id] := e;
        endif;
        step := step + 1;
      endif;
    endif;

    -- FREE the drained read and every finished write
    if drain != RQ_DEPTH then
      if drain_succ != RQ_DEPTH then
        rd[drain_succ].head := true;
      elsif tail[rd[drain].id] = drain then
        tail[rd[drain].id] := RQ_DEPTH;
      endif;
      ClearRead(drain);
    endif;
    for x : WEnt do
      if wr[x].valid then
        if WriteDone(x) then ClearWrite(x); endif;
      endif;
    endfor;

    -- REGISTERS
    cand := n_cand;
    s1_ready := n_ready;
    s1_rold := older_r;
    s1_wold := older_w;
    grant2 := grant1;
    grant1 := g;
  end;
endruleset;

rule "quiet"
  Quiet()
==>
begin
end;

-- PROPERTIES

invariant "DRAM holds the newest accepted write once quiet"
  Quiet() -> mem = ref;

invariant "one head per non-empty reorder list"
  forall i : Id do
    tail[i] = RQ_DEPTH |
    exists e : REnt do rd[e].kind = R_READ & rd[e].id = i & rd[e].head endexists
  endforall;

invariant "a write owes exactly the copies that reads wait for"
  forall w : WEnt do wr[w].valid -> wr[w].owed = CopiesTo(w) endforall;

invariant "a read forwards from or waits for a valid write only"
  forall e : REnt do forall c : Col do
    (rd[e].kind != R_FREE & (rd[e].col[c] = RC_FWD | rd[e].col[c] = RC_WAIT))
    -> wr[rd[e].src[c]].valid
  endforall endforall;

invariant "RMW read entries serve partial writes only"
  forall e : REnt do
    rd[e].kind = R_RMW -> (wr[rd[e].owner].valid & wr[rd[e].owner].rmw)
  endforall;

invariant "ordinary reads stay out of the reserved entries"
  forall e : REnt do
    (e >= RQ_DEPTH - RQ_RESERVED) -> rd[e].kind != R_READ
  endforall;

invariant "copy wait is bounded"
  forall e : REnt do forall c : Col do
    rd[e].kind != R_FREE -> (rd[e].col[c] != RC_FWD | rd[e].wait[c] <= COPY_WAIT + RQ_DEPTH - 1)
  endforall endforall;

liveness "traffic drains"
  Quiet();
