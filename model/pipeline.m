--------------------------------------------------------------------------------
-- pipeline.m
-- Cycle model of the tag pipeline and tracker table
--------------------------------------------------------------------------------

const
  TRACKERS    : 2;
  BI_ENTRIES  : 1;
  ENTRIES     : TRACKERS + BI_ENTRIES;
  WAYS        : 1;
  WBB_ENTRIES : 2;
  LINES       : 3;
  SETS        : 2;
  BUDGET      : 5;

  -- Rule switches. Setting one selects the rule that a design review
  -- replaced, so that its counterexample can be reproduced. The OLD_NO_
  -- switches each leave out one part of the same-set pass rule.
  OLD_WBB_RELEASE       : false;
  OLD_SF_VICTIM_WAY     : false;
  OLD_BI_DIRTY_BIT      : false;
  OLD_NO_ROW_FORWARD    : false;
  OLD_NO_WAY_FORWARD    : false;
  OLD_NO_REMOVED_REPLAY : false;
  OLD_NO_VICTIM_REPLAY  : false;

type
  Line        : 0..LINES - 1;
  Set         : 0..SETS - 1;
  Way         : 0..WAYS - 1;
  WayOrNone   : -1..WAYS - 1;
  Entry       : 0..ENTRIES - 1;
  EntryOrNone : -1..ENTRIES - 1;
  Wbb         : 0..WBB_ENTRIES - 1;
  WbbOrNone   : -1..WBB_ENTRIES - 1;
  Stage       : 0..5;
  Slot        : 0..ENTRIES - 1;
  Depth       : 0..ENTRIES;
  Count       : 0..ENTRIES + WBB_ENTRIES;

  Opcode      : enum { READ_SHARED, READ_UNIQUE, WRITE_BACK };
  Phase       : enum { WAIT, SLEEP, PIPE, PASSED, BI_NEW, BI_WAIT };

  TagWay      : record
    valid : boolean;
    line  : Line;
    dirty : boolean;
  end;

  SfWay       : record
    valid  : boolean;
    line   : Line;
    unique : boolean;
  end;

  Row         : record
    tag : array [Way] of TagWay;
    sf  : SfWay;
  end;

  EntryRec    : record
    busy       : boolean;
    bi         : boolean;
    op         : Opcode;
    line       : Line;
    phase      : Phase;
    stage      : Stage;
    rd         : Row;
    mask       : array [Way] of boolean;
    match      : boolean;
    removed    : boolean;
    way        : WayOrNone;
    wbb        : WbbOrNone;
    dirtyMay   : boolean;
    memory     : boolean;
    victim     : boolean;
    victimWbb  : Wbb;
    victimLine : Line;
  end;

  WbbRec      : record
    valid    : boolean;
    line     : Line;
    data     : boolean;
    inFlight : boolean;
    pending  : boolean;
  end;

  -- rows, reserved ways and removed lines of a completed pass
  Forward     : record
    valid   : boolean;
    set     : Set;
    row     : Row;
    ways    : array [Way] of boolean;
    llcGone : array [Line] of boolean;
    sfGone  : array [Line] of boolean;
  end;

var
  row    : array [Set] of Row;
  entry  : array [Entry] of EntryRec;
  chain  : array [Line] of record
             depth : Depth;
             slot  : array [Slot] of Entry;
           end;
  wbb    : array [Wbb] of WbbRec;
  commit : Row;
  held   : Forward;
  budget : 0..BUDGET;

--------------------------------------------------------------------------------
-- Helpers
--------------------------------------------------------------------------------

-- lines 0 and 1 share set 0 and line 2 sits in set 1, both sets in one bank
function setOf(l : Line) : Set;
begin
  if l = LINES - 1 then
    return 1;
  end;
  return 0;
end;

function at(k : Stage) : EntryOrNone;
begin
  for e : Entry do
    if entry[e].busy & entry[e].phase = PIPE & entry[e].stage = k then
      return e;
    end;
  end;
  return -1;
end;

function isHead(e : Entry) : boolean;
begin
  return entry[e].busy
       & chain[entry[e].line].depth > 0
       & chain[entry[e].line].slot[0] = e;
end;

function eligible(e : Entry) : boolean;
begin
  return entry[e].busy & !entry[e].bi & entry[e].phase = WAIT & isHead(e);
end;

-- the pick skips the bank that P4 writes next cycle
function canPick() : boolean;
begin
  return at(4) = -1;
end;

function wbbOf(l : Line) : WbbOrNone;
begin
  for w : Wbb do
    if wbb[w].valid & wbb[w].line = l then
      return w;
    end;
  end;
  return -1;
end;

function freeWbbs() : Count;
var n : Count;
begin
  n := 0;
  for w : Wbb do
    if !wbb[w].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function pinned(w : Wbb) : boolean;
begin
  return exists e : Entry do
           entry[e].busy
           & (entry[e].wbb = w | (entry[e].victim & entry[e].victimWbb = w))
         end;
end;

function busyWay(s : Set; w : Way) : boolean;
begin
  return exists e : Entry do
           entry[e].busy & entry[e].way = w & setOf(entry[e].line) = s
         end;
end;

-- reservations reach the busy-way CAM in P5
function busyVisible(s : Set; w : Way) : boolean;
begin
  return exists e : Entry do
           entry[e].busy & entry[e].way = w & setOf(entry[e].line) = s
           & entry[e].phase != PIPE & entry[e].phase != BI_NEW
         end;
end;

-- the memory-port match sees an entry from the P5 of its reservation
function wbbVisible(l : Line) : boolean;
var w : WbbOrNone;
begin
  w := wbbOf(l);
  return w != -1 & !wbb[w].pending;
end;

function wayOf(s : Set; l : Line) : WayOrNone;
begin
  for w : Way do
    if row[s].tag[w].valid & row[s].tag[w].line = l then
      return w;
    end;
  end;
  return -1;
end;

function wayIn(r : Row; l : Line) : WayOrNone;
begin
  for w : Way do
    if r.tag[w].valid & r.tag[w].line = l then
      return w;
    end;
  end;
  return -1;
end;

function rowEqual(a : Row; b : Row) : boolean;
begin
  for w : Way do
    if a.tag[w].valid != b.tag[w].valid then
      return false;
    end;
    if a.tag[w].valid
     & (a.tag[w].line != b.tag[w].line | a.tag[w].dirty != b.tag[w].dirty) then
      return false;
    end;
  end;
  if a.sf.valid != b.sf.valid then
    return false;
  end;
  return !a.sf.valid | (a.sf.line = b.sf.line & a.sf.unique = b.sf.unique);
end;

function biResource() : EntryOrNone;
begin
  for b : Entry do
    if b >= TRACKERS & !entry[b].busy then
      return b;
    end;
  end;
  for t : Entry do
    if t < TRACKERS & !entry[t].busy then
      return t;
    end;
  end;
  return -1;
end;

--------------------------------------------------------------------------------
-- Pass decision, shared by the victim guard and P4
--------------------------------------------------------------------------------

-- LLC way of this pass's SF victim, or -1
function sfVictimWay(e : Entry) : WayOrNone;
begin
  if entry[e].op != WRITE_BACK & entry[e].rd.sf.valid
   & entry[e].rd.sf.line != entry[e].line then
    return wayIn(entry[e].rd, entry[e].rd.sf.line);
  end;
  return -1;
end;

function candidate(e : Entry; w : Way) : boolean;
begin
  return !entry[e].mask[w] & (OLD_SF_VICTIM_WAY | sfVictimWay(e) != w);
end;

-- the pass allocates a way and v is an allowed victim
function victimChoice(e : Entry; v : Way) : boolean;
begin
  return wayIn(entry[e].rd, entry[e].line) = -1 & candidate(e, v);
end;

function allocates(e : Entry) : boolean;
begin
  return exists w : Way do victimChoice(e, w) end;
end;

--------------------------------------------------------------------------------
-- Chains and entries
--------------------------------------------------------------------------------

procedure chainInsert(l : Line; pos : Slot; e : Entry);
var i : Depth;
begin
  assert chain[l].depth < ENTRIES "chain overflow";
  i := chain[l].depth;
  while i > pos do
    chain[l].slot[i] := chain[l].slot[i - 1];
    i := i - 1;
  end;
  chain[l].slot[pos] := e;
  chain[l].depth := chain[l].depth + 1;
end;

procedure chainPop(l : Line);
var i : Depth;
begin
  i := 0;
  while i + 1 < chain[l].depth do
    chain[l].slot[i] := chain[l].slot[i + 1];
    i := i + 1;
  end;
  chain[l].depth := chain[l].depth - 1;
  undefine chain[l].slot[chain[l].depth];
end;

procedure wake();
begin
  for e : Entry do
    if entry[e].busy & entry[e].phase = SLEEP then
      entry[e].phase := WAIT;
    end;
  end;
end;

procedure clearEntry(e : Entry);
begin
  undefine entry[e];
  entry[e].busy := false;
  entry[e].way  := -1;
  entry[e].wbb  := -1;
end;

-- a WBB entry with no data, no write in flight and no reservation is freed
procedure wbbRelease(w : Wbb);
begin
  if wbb[w].valid & !wbb[w].data & !wbb[w].inFlight & !pinned(w) then
    undefine wbb[w];
    wbb[w].valid := false;
    wake();
  end;
end;

procedure wbbReserve(l : Line; var w : WbbOrNone);
begin
  w := wbbOf(l);
  if w = -1 then
    for f : Wbb do
      if w = -1 & !wbb[f].valid then
        w := f;
      end;
    end;
    assert w != -1 "WBB reservation without a free entry";
    wbb[w].valid    := true;
    wbb[w].line     := l;
    wbb[w].data     := false;
    wbb[w].inFlight := false;
    wbb[w].pending  := true;
  end;
end;

procedure wbbWrite(w : Wbb; l : Line);
begin
  assert wbb[w].valid & wbb[w].line = l "WBB entry written with another line's data";
  wbb[w].data := true;
end;

-- data lands in a reserved LLC way
procedure wayWrite(l : Line; w : Way; dirty : boolean);
var s : Set;
begin
  s := setOf(l);
  assert row[s].tag[w].valid & row[s].tag[w].line = l "data written into a way of another line";
  if dirty then
    assert row[s].tag[w].dirty "dirty data written into a way with a clear dirty bit";
  end;
end;

procedure retire(e : Entry);
var l : Line;
begin
  l := entry[e].line;
  assert chain[l].depth > 0 & chain[l].slot[0] = e "retire of an inactive transaction";
  chainPop(l);
  clearEntry(e);
  wake();
end;

-- after the last tracker whose pass is done, or at the head
procedure placeBi(l : Line; b : Entry);
var h : Entry;
begin
  if chain[l].depth > 0 then
    h := chain[l].slot[0];
    assert !entry[h].bi "second BI for one line";
  end;
  if chain[l].depth > 0 & entry[h].phase = PASSED then
    chainInsert(l, 1, b);
  else
    chainInsert(l, 0, b);
  end;
end;

--------------------------------------------------------------------------------
-- P4: decision, reservation or replay
--------------------------------------------------------------------------------

procedure decide(e : Entry; v : Way);
var
  x       : Line;
  s       : Set;
  op      : Opcode;
  hit     : WayOrNone;
  sfHit   : boolean;
  uniq    : boolean;
  snoop   : boolean;
  dirtyMay: boolean;
  biNeed  : boolean;
  y       : Line;
  yUniq   : boolean;
  u       : WayOrNone;
  alloc   : boolean;
  zDirty  : boolean;
  z       : Line;
  xWbb    : boolean;
  yWbb    : boolean;
  need    : Count;
  b       : EntryOrNone;
  w       : WbbOrNone;
begin
  x     := entry[e].line;
  s     := setOf(x);
  op    := entry[e].op;
  hit   := wayIn(entry[e].rd, x);
  sfHit := entry[e].rd.sf.valid & entry[e].rd.sf.line = x;
  uniq  := sfHit & entry[e].rd.sf.unique;

  -- snoops and possibly dirty data
  snoop    := op != WRITE_BACK & sfHit & (op = READ_UNIQUE | uniq);
  dirtyMay := snoop & uniq;

  -- SF victim
  biNeed := op != WRITE_BACK & !sfHit & entry[e].rd.sf.valid;
  u      := -1;
  yUniq  := false;
  if biNeed then
    y     := entry[e].rd.sf.line;
    yUniq := entry[e].rd.sf.unique;
    if yUniq then
      u := sfVictimWay(e);
    end;
  end;
  yWbb := biNeed & yUniq & u = -1;

  -- LLC victim
  alloc  := hit = -1 & allocates(e);
  zDirty := false;
  if alloc then
    assert candidate(e, v) "victim outside the candidates";
    if entry[e].rd.tag[v].valid then
      z      := entry[e].rd.tag[v].line;
      zDirty := entry[e].rd.tag[v].dirty;
    end;
  end;
  xWbb := hit = -1 & !alloc & (op = WRITE_BACK | dirtyMay);

  -- resources: BI entry and WBB entries, else replay with no side effect
  b := -1;
  if biNeed then
    b := biResource();
  end;
  need := 0;
  if zDirty & wbbOf(z) = -1 then
    need := need + 1;
  end;
  if yWbb & wbbOf(y) = -1 then
    need := need + 1;
  end;
  if xWbb & wbbOf(x) = -1 then
    need := need + 1;
  end;

  -- a hit way that must be reserved and is busy also replays
  if (biNeed & b = -1) | need > freeWbbs()
   | (hit != -1 & (op = WRITE_BACK | dirtyMay) & entry[e].mask[hit]) then
    entry[e].phase := SLEEP;
    entry[e].stage := 0;
    undefine entry[e].rd;
    undefine entry[e].mask;
    undefine entry[e].match;
    undefine entry[e].removed;
  else
    -- a miss with no WBB match in P2 reads memory
    entry[e].memory := op != WRITE_BACK & hit = -1 & !entry[e].match;
    if entry[e].memory then
      w := wbbOf(x);
      assert (forall d : Way do
                !(row[s].tag[d].valid & row[s].tag[d].line = x & row[s].tag[d].dirty)
              end)
             & (w = -1 | (!wbb[w].data & !pinned(w)))
             "memory read of a line with newer data in the LLC or WBB";
    end;

    commit := entry[e].rd;
    entry[e].stage    := 5;
    entry[e].dirtyMay := dirtyMay;
    entry[e].victim   := zDirty;
    undefine entry[e].rd;
    undefine entry[e].mask;
    undefine entry[e].match;
    undefine entry[e].removed;

    -- LLC row
    if hit != -1 then
      if op = WRITE_BACK | dirtyMay then
        entry[e].way := hit;
        commit.tag[hit].dirty := true;
      end;
    elsif alloc then
      entry[e].way := v;
      commit.tag[v].valid := true;
      commit.tag[v].line  := x;
      commit.tag[v].dirty := op = WRITE_BACK | dirtyMay;
      if zDirty then
        wbbReserve(z, w);
        entry[e].victimWbb  := w;
        entry[e].victimLine := z;
      end;
    elsif xWbb then
      wbbReserve(x, w);
      entry[e].wbb := w;
    end;

    -- BI for the SF victim
    if biNeed then
      undefine entry[b];
      entry[b].busy     := true;
      entry[b].bi       := true;
      entry[b].line     := y;
      entry[b].phase    := BI_NEW;
      entry[b].dirtyMay := yUniq;
      entry[b].victim   := false;
      entry[b].way      := -1;
      entry[b].wbb      := -1;
      if u != -1 then
        entry[b].way := u;
        if !OLD_BI_DIRTY_BIT then
          commit.tag[u].dirty := true;
        end;
      elsif yWbb then
        wbbReserve(y, w);
        entry[b].wbb := w;
      end;
      placeBi(y, b);
    end;

    -- SF row
    switch op
    case READ_SHARED:
      if sfHit then
        commit.sf.unique := false;
      else
        commit.sf.valid  := true;
        commit.sf.line   := x;
        commit.sf.unique := true;
      end;
    case READ_UNIQUE:
      commit.sf.valid  := true;
      commit.sf.line   := x;
      commit.sf.unique := true;
    case WRITE_BACK:
      if uniq then
        undefine commit.sf;
        commit.sf.valid := false;
      end;
    end;
  end;
end;

--------------------------------------------------------------------------------
-- One clock cycle of P0 to P5
--------------------------------------------------------------------------------

procedure clock(pick : EntryOrNone; v : Way);
var
  e1, e2, e3, e4, e5 : EntryOrNone;
  s                  : Set;
  cur                : Forward;
  src                : Forward;
  found              : boolean;
begin
  e1 := at(1);
  e2 := at(2);
  e3 := at(3);
  e4 := at(4);
  e5 := at(5);
  undefine cur;
  cur.valid := false;

  -- P5: full-row write of tag and SF, kept one more cycle for forwarding
  if e5 != -1 then
    s := setOf(entry[e5].line);
    assert e1 = -1 "tag bank read and written in one cycle";
    cur.valid := true;
    cur.set   := s;
    cur.row   := commit;
    for w : Way do
      cur.ways[w] := entry[e5].way = w
                   | exists b : Entry do
                       entry[b].busy & entry[b].bi & entry[b].phase = BI_NEW
                       & entry[b].way = w
                     end;
    end;
    for l : Line do
      cur.llcGone[l] := wayOf(s, l) != -1 & wayIn(commit, l) = -1;
      cur.sfGone[l]  := exists b : Entry do
                          entry[b].busy & entry[b].bi & entry[b].phase = BI_NEW
                          & entry[b].line = l
                        end;
    end;
    row[s] := commit;
    undefine commit;
    for w : Wbb do
      if wbb[w].valid then
        wbb[w].pending := false;
      end;
    end;
    entry[e5].stage := 0;
    entry[e5].phase := PASSED;

    -- snoops, including the BI's, leave at P5
    for f : Entry do
      if entry[f].busy & entry[f].bi & entry[f].phase = BI_NEW then
        entry[f].phase := BI_WAIT;
      end;
    end;
  end;

  -- P4: decision on the row read or forwarded, replay of a removed line
  if e4 != -1 then
    s := setOf(entry[e4].line);
    assert rowEqual(entry[e4].rd, row[s]) "pass decided on a stale row";
    if entry[e4].removed then
      entry[e4].phase := WAIT;
      entry[e4].stage := 0;
      undefine entry[e4].rd;
      undefine entry[e4].mask;
      undefine entry[e4].match;
      undefine entry[e4].removed;
    else
      assert !exists f : Entry do
                entry[f].busy & entry[f].bi & entry[f].line = entry[e4].line
              end "pass overtakes a BI of its line";
      decide(e4, v);
    end;
  end;

  -- P3: forwarding from a completed pass two or three cycles ahead
  if e3 != -1 then
    s := setOf(entry[e3].line);
    found := false;
    if cur.valid & cur.set = s then
      src   := cur;
      found := true;
      cover "forward from two cycles ahead" true;
    elsif held.valid & held.set = s then
      src   := held;
      found := true;
      cover "forward from three cycles ahead" true;
    end;
    if found then
      cover "reserved way forwarded" exists w : Way do src.ways[w] & !entry[e3].mask[w] end;
      cover "line removed from the LLC ahead" src.llcGone[entry[e3].line];
      cover "line removed from the SF ahead" src.sfGone[entry[e3].line];
      if !OLD_NO_ROW_FORWARD then
        entry[e3].rd := src.row;
      end;
      if !OLD_NO_WAY_FORWARD then
        for w : Way do
          entry[e3].mask[w] := entry[e3].mask[w] | src.ways[w];
        end;
      end;
      entry[e3].removed := !OLD_NO_REMOVED_REPLAY
                         & ((src.llcGone[entry[e3].line] & !OLD_NO_VICTIM_REPLAY)
                            | src.sfGone[entry[e3].line]);
    end;
    entry[e3].stage := 4;
  end;

  -- P2
  if e2 != -1 then
    entry[e2].stage := 3;
  end;

  -- P1: same-set check against P2, else row read, busy-way and WBB match
  if e1 != -1 then
    s := setOf(entry[e1].line);
    if e2 != -1 & setOf(entry[e2].line) = s then
      entry[e1].phase := WAIT;
      entry[e1].stage := 0;
    else
      entry[e1].stage   := 2;
      entry[e1].rd      := row[s];
      entry[e1].match   := wbbVisible(entry[e1].line);
      entry[e1].removed := false;
      for w : Way do
        entry[e1].mask[w] := busyVisible(s, w);
      end;
    end;
  end;

  -- P0: pick
  if pick != -1 then
    entry[pick].phase := PIPE;
    entry[pick].stage := 1;
  end;

  held := cur;
end;

--------------------------------------------------------------------------------
-- Start state
--------------------------------------------------------------------------------

startstate "reset"
begin
  undefine row;
  undefine chain;
  undefine wbb;
  undefine commit;
  undefine held;
  held.valid := false;
  for s : Set do
    for w : Way do
      row[s].tag[w].valid := false;
    end;
    row[s].sf.valid := false;
  end;
  for e : Entry do
    clearEntry(e);
  end;
  for l : Line do
    chain[l].depth := 0;
  end;
  for w : Wbb do
    wbb[w].valid := false;
  end;
  budget := BUDGET;
end;

--------------------------------------------------------------------------------
-- Rules
--------------------------------------------------------------------------------

-- one successor per victim choice when the pass in P4 allocates
function victimOk(v : Way) : boolean;
var e : EntryOrNone;
begin
  e := at(4);
  if e = -1 then
    return v = 0;
  end;
  if allocates(e) then
    return victimChoice(e, v);
  end;
  return v = 0;
end;

-- the pick is round robin in the RTL, any eligible tracker here
ruleset pick : EntryOrNone; v : Way do
  rule "clock"
    victimOk(v)
    & ((pick = -1
        & (at(1) != -1 | at(2) != -1 | at(3) != -1 | at(4) != -1 | at(5) != -1)
        & !(canPick() & exists e : Entry do eligible(e) end))
       | (pick != -1 & canPick() & eligible(pick)))
  ==>
  begin
    clock(pick, v);
  end;
end;

ruleset l : Line; op : Opcode do
  rule "request"
    budget > 0 & exists t : Entry do t < TRACKERS & !entry[t].busy end
  ==>
  var n : EntryOrNone;
  begin
    n := -1;
    for t : Entry do
      if n = -1 & t < TRACKERS & !entry[t].busy then
        n := t;
      end;
    end;
    undefine entry[n];
    entry[n].busy   := true;
    entry[n].bi     := false;
    entry[n].op     := op;
    entry[n].line   := l;
    entry[n].phase  := WAIT;
    entry[n].stage  := 0;
    entry[n].way    := -1;
    entry[n].wbb    := -1;
    entry[n].victim := false;
    chainInsert(l, chain[l].depth, n);
    budget := budget - 1;
  end;
end;

-- Everything a transaction waits for after its pass (snoop responses,
-- memory data, victim read, data write) is taken as one step, clean or dirty.
ruleset e : Entry; dirty : boolean do

  rule "transaction completes"
    entry[e].busy & !entry[e].bi & entry[e].phase = PASSED
    & (!dirty | entry[e].dirtyMay)
    & !(entry[e].memory
        & exists w : Wbb do
            wbb[w].valid & wbb[w].line = entry[e].line & wbb[w].inFlight
          end)
  ==>
  var w : WbbOrNone; wb : boolean;
  begin
    wb := entry[e].op = WRITE_BACK;
    if entry[e].victim then
      wbbWrite(entry[e].victimWbb, entry[e].victimLine);
    end;
    if entry[e].way != -1 then
      wayWrite(entry[e].line, entry[e].way, wb | dirty);
    end;
    w := entry[e].wbb;
    if w != -1 & (wb | dirty) then
      wbbWrite(w, entry[e].line);
    end;
    retire(e);
    if w != -1 then
      wbbRelease(w);
    end;
  end;

  -- the BI snoops once it is the active transaction of its line
  rule "BI completes"
    entry[e].busy & entry[e].bi & entry[e].phase = BI_WAIT & isHead(e)
    & (!dirty | entry[e].dirtyMay)
  ==>
  var w : WbbOrNone;
  begin
    if dirty then
      if entry[e].way != -1 then
        wayWrite(entry[e].line, entry[e].way, true);
      end;
      if entry[e].wbb != -1 then
        wbbWrite(entry[e].wbb, entry[e].line);
      end;
    end;
    w := entry[e].wbb;
    retire(e);
    if w != -1 then
      wbbRelease(w);
    end;
  end;

end;

-- memory port
ruleset w : Wbb do
  rule "WBB write issued"
    wbb[w].valid & wbb[w].data & !wbb[w].inFlight
  ==>
  begin
    wbb[w].data     := false;
    wbb[w].inFlight := true;
  end;

  -- the old rule frees the entry even while a pass has reserved it
  rule "WBB write response"
    wbb[w].valid & wbb[w].inFlight
  ==>
  begin
    wbb[w].inFlight := false;
    if OLD_WBB_RELEASE & !wbb[w].data then
      undefine wbb[w];
      wbb[w].valid := false;
      wake();
    else
      wbbRelease(w);
    end;
  end;
end;

--------------------------------------------------------------------------------
-- Quiescence
--------------------------------------------------------------------------------

function quiescent() : boolean;
begin
  return (forall e : Entry do !entry[e].busy end)
       & (forall w : Wbb do !wbb[w].valid end);
end;

-- Once the request budget is spent, a quiescent state may have nothing left
-- to do. This rule keeps such a state from counting as a deadlock.
rule "quiescent"
  quiescent()
==>
begin
end;

--------------------------------------------------------------------------------
-- Properties
--------------------------------------------------------------------------------

-- a pass in P1 may meet one in P2 on its set, and is killed in that cycle
invariant "no two passes on one set in adjacent stages"
  forall e : Entry do
    forall f : Entry do
      (e != f & entry[e].busy & entry[f].busy
       & entry[e].phase = PIPE & entry[f].phase = PIPE
       & entry[e].stage >= 2 & entry[f].stage = entry[e].stage + 1)
      -> setOf(entry[e].line) != setOf(entry[f].line)
    end
  end;

invariant "no way double-booked"
  forall e : Entry do
    forall f : Entry do
      (e != f & entry[e].busy & entry[f].busy & entry[e].way != -1
       & entry[e].way = entry[f].way
       & setOf(entry[e].line) = setOf(entry[f].line))
      -> entry[e].line = entry[f].line
    end
  end;

invariant "no WBB entry double-booked"
  forall e : Entry do
    entry[e].busy
    -> ((entry[e].wbb = -1
         | (wbb[entry[e].wbb].valid & wbb[entry[e].wbb].line = entry[e].line))
        & (!entry[e].victim
           | (wbb[entry[e].victimWbb].valid
              & wbb[entry[e].victimWbb].line = entry[e].victimLine)))
  end;

invariant "reserved way holds its line"
  forall e : Entry do
    (entry[e].busy & entry[e].way != -1
     & (entry[e].bi | entry[e].phase = PASSED))
    -> (row[setOf(entry[e].line)].tag[entry[e].way].valid
        & row[setOf(entry[e].line)].tag[entry[e].way].line = entry[e].line)
  end;

invariant "one WBB entry per line"
  forall w : Wbb do
    forall x : Wbb do
      (w != x & wbb[w].valid & wbb[x].valid) -> wbb[w].line != wbb[x].line
    end
  end;

-- only the head of a chain has decided or done its pass; a pass in P2 or P3
-- behind a BI placed ahead of it replays in P4
invariant "one active transaction per line"
  forall e : Entry do
    (entry[e].busy & !entry[e].bi
     & (entry[e].phase = PASSED | (entry[e].phase = PIPE & entry[e].stage = 5)))
    -> isHead(e)
  end;

liveness "every transaction retires"
  quiescent();
